// SGL FAULT IN THE LAST BLOCK OF A READ
// The last block of a Read takes its first bytes from a data block and the
// rest from a Transport Data Block in the last segment, so it fails with SGL
// Descriptor Type Invalid. Every block is credited before the walk reaches
// the bad descriptor. With a fast backend the status of the whole command is
// in before the fault is found, and no cancel may follow it (the backend's
// late cancel check). With a slow one the controller cancels while the
// status is still out.
// A last block with one byte in its data block is completed by about 4,100
// one-byte filler segments, each a host write of its own, which takes some
// 40,000 cycles. The bound only has to tell that case from a hang.
localparam int unsigned SglCancelBound = 100000;
localparam int unsigned SglCancelStatus = 'h4011;  // SGL Descriptor Type Invalid, DNR

task automatic sgl_cancel_command(longint unsigned slba, int unsigned blocks, int unsigned short,
                                  bit slow);
  int unsigned     key;
  int unsigned     bytes;
  int unsigned     cancels;
  longint unsigned start;
  string           what;

  bytes = ns_host_bytes(1);
  sgl_plan_clear();
  sgl_add_data(blocks * bytes - short);
  sgl_add(sgl_arena(short), short, SglTransport);
  sgl_counts.push_back(1);
  sgl_counts.push_back(1);
  void'(sgl_build());

  if (slow) begin
    u_be.latency_min = 300;
    u_be.latency_max = 600;
  end else begin
    u_be.latency_min = 1;
    u_be.latency_max = 4;
  end

  media_fill(1, slba, blocks);
  cancels = u_be.desc_count[6];
  start = cycle;
  sgl_submit(1, pln_pkg::OPC_NVM_READ, 1, slba, blocks, PsdtSglBuffer, key);
  what = $sformatf("Read NLB %0d, data block %0d bytes short of the end, %s backend", blocks,
                   short, slow ? "slow" : "fast");
  if (cmds[key].expect_status != SglCancelStatus || pm_last_fail_block() != blocks - 1)
    tb_fail($sformatf("%s: the model expects %s at block %0d", what,
                      status_text(cmds[key].expect_status), pm_last_fail_block()));

  while (!cmds[key].done && cycle - start < SglCancelBound) @(posedge clk);
  if (!cmds[key].done) begin
    tb_fail($sformatf("%s: no CQE %0d cycles after submission", what, SglCancelBound));
    u_be.dump();
    report_and_finish(1);
  end
  if (verbose)
    $display("%0d sgl_cancel_done: %s, %0d cancel(s), CQE after %0d cycles", cycle, what,
             u_be.desc_count[6] - cancels, cycle - start);
endtask

task automatic test_sgl_cancel_done();
  longint unsigned lba;
  sgl_bring_up();
  set_namespace(1, 65536, 1, 8, 1, 0, 0);
  create_pair(1, 16);
  u_be.ready_percent = 100;
  u_be.wr_ready_percent = 100;
  u_be.valid_percent = 100;
  lba = 0;

  // the exact edges of the data block, then random ones
  for (int unsigned blocks = 2; blocks <= 8; blocks++) begin
    sgl_cancel_command(lba, blocks, 1, 0);
    lba += 8;
    sgl_cancel_command(lba, blocks, 4103, 0);
    lba += 8;
    sgl_cancel_command(lba, blocks, host_rng.range(2, 4102), 0);
    lba += 8;
  end
  for (int unsigned i = 0; i < 6; i++) begin
    sgl_cancel_command(lba, host_rng.range(2, 8), host_rng.range(1, 4103), 1);
    lba += 8;
  end

  // a clean Read after the faults
  u_be.latency_min = 10;
  u_be.latency_max = 80;
  sgl_plan_single(4 * ns_host_bytes(1));
  sgl_run(1, pln_pkg::OPC_NVM_READ, 1, lba, 4);
  wait_idle();
endtask
