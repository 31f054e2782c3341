// Resets in mid-traffic. Commands in flight at a reset get no completion and
// leave their buffers and blocks undefined, so the scoreboard forgets them and
// the traffic after the reset uses new buffers and blocks.
task automatic forget_outstanding();
  cmds.delete();
  outstanding = 0;
  check_pages.delete();
  media_check_ns.delete();
  media_check_lba.delete();
  media_check_count.delete();
  pm_host_clear_dontcare();
  pm_media_clear_dontcare();
  // a message for a CQE written just before the reset may be dropped with it
  u_mem.cqe_write_count.delete();
  u_mem.cqe_write_cycle.delete();
endtask

task automatic start_traffic(int unsigned queues, int unsigned count, longint unsigned lba_base);
  for (int unsigned i = 0; i < count; i++) begin
    int unsigned key;
    longint unsigned lba;
    lba = lba_base + 8 * i;
    media_fill(1, lba, 8);
    io_command(1 + i % queues, (i % 3 == 0) ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_READ, 1,
               lba, host_rng.range(1, 8), key);
  end
endtask

task automatic after_reset_traffic(int unsigned queues);
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 32);
  start_traffic(queues, 40, 1 << 19);
  wait_idle();
endtask

// CC.EN cleared with as many commands in flight as the build allows.
task automatic test_cc_reset_traffic();
  int unsigned queues;
  int unsigned cc;
  int unsigned csts;
  int unsigned waited;
  longint unsigned quiet;
  bring_up();
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  queues = (NumIoq < 4) ? NumIoq : 4;
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 64);
  start_traffic(queues, (NumIoCtx < 200) ? NumIoCtx + 16 : 200, 0);
  wait_cycles(host_rng.range(50, 400));

  reg_read(RegCc, cc);
  u_be.abort_seen = 0;
  reg_write(RegCc, cc & ~32'h1);
  quiet = u_bar.cycle - u_bar.w_accept_cycle;
  u_mem.quiet_cycle = u_mem.cycle - quiet;
  u_msix.quiet_cycle = u_msix.cycle - quiet;
  waited = 0;
  do begin
    reg_read(RegCsts, csts);
    waited++;
  end while (csts[0] && waited < 5000);
  if (csts[0]) tb_fail("CSTS.RDY still set after CC.EN cleared");
  if (!u_be.abort_seen) tb_fail("no backend abort during the controller reset");
  foreach (cq_live[q]) begin
    cq_live[q] = 0;
    sq_live[q] = 0;
  end
  u_mem.quiet_cycle  = '1;
  u_msix.quiet_cycle = '1;
  $display("tb: %0d commands in flight at the reset", outstanding);
  forget_outstanding();
  pm_controller_reset();
  controller_enable(16, 16);
  fork
    cq_reaper(0);
  join_none
  after_reset_traffic(queues);
endtask

// rst_n alone in mid-traffic, the peers keep running, and the first access
// comes in the first cycle after the reset.
task automatic test_block_reset();
  int unsigned queues;
  int unsigned value;
  bring_up();
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  queues = (NumIoq < 4) ? NumIoq : 4;
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 64);
  start_traffic(queues, 60, 0);
  wait_cycles(host_rng.range(100, 600));

  // no BAR or firmware access may be in flight across the reset
  foreach (cq_live[q]) begin
    cq_live[q] = 0;
    sq_live[q] = 0;
  end
  u_bar.lock();
  u_fw.lock();
  u_be.abort_seen = 0;
  u_bar.delay_percent = 0;
  @(posedge clk);
  rst_n <= 1'b0;
  wait_cycles(host_rng.range(2, 20));
  rst_n <= 1'b1;
  u_bar.busy = 0;
  u_fw.busy  = 0;
  reg_read(RegCsts, value);
  if (value != 0) tb_fail($sformatf("CSTS %h right after the reset", value));
  u_bar.delay_percent = 30;
  fw_write('h00C, 32'h2);
  $display("tb: %0d commands in flight at the reset", outstanding);
  forget_outstanding();

  // namespaces and the MSI-X table are lost with the block
  pm_reset();
  pm_config(NumIoq, NumIoCtx, NumVec, NumNs);
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  foreach (u_msix.table_mask[v]) u_msix.table_mask[v] = 1;
  msix_program(0);
  controller_enable(16, 16);
  if (!u_be.abort_seen) tb_fail("no backend abort after the reset");
  fork
    cq_reaper(0);
  join_none
  after_reset_traffic(queues);
endtask

// Shutdown notification under traffic: commands already fetched finish, a
// flush-all goes to the backend and SHST reaches 10b.
task automatic test_shutdown();
  int unsigned queues;
  int unsigned cc;
  int unsigned csts;
  int unsigned flushes;
  bring_up();
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  queues = (NumIoq < 4) ? NumIoq : 4;
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 32);
  start_traffic(queues, 40, 0);
  wait_cycles(host_rng.range(50, 300));
  flushes = u_be.desc_count[5];
  reg_read(RegCc, cc);
  reg_write(RegCc, (cc & ~(32'h3 << 14)) | (32'h1 << 14));
  for (int i = 0; i < 2000; i++) begin
    reg_read(RegCsts, csts);
    if (csts[3:2] == 2'b10) break;
    if (csts[3:2] != 2'b01) tb_fail($sformatf("CSTS.SHST %b during the shutdown", csts[3:2]));
    wait_cycles(20);
  end
  if (csts[3:2] != 2'b10)
    tb_fail($sformatf("CSTS.SHST %b, the shutdown did not finish", csts[3:2]));
  if (u_be.desc_count[5] != flushes + 1)
    tb_fail($sformatf("%0d flush-all descriptors, expected 1", u_be.desc_count[5] - flushes));

  // every command fetched before the shutdown completed, and the rest never will
  wait_cycles(500);
  foreach (cmds[k]) begin
    if (!cmds[k].done && cmds[k].seq < sq_seq_head[cmds[k].sqid])
      tb_fail($sformatf("SQ %0d CID %0h was fetched and did not complete", cmds[k].sqid, cmds[k].cid
              ));
  end
  $display("tb: %0d commands not fetched at the shutdown", outstanding);

  reg_write(RegCc, cc & ~(32'h3 << 14));
  reg_read(RegCsts, csts);
  if (csts[3:2] != 2'b00) tb_fail($sformatf("CSTS.SHST %b after CC.SHN 00b", csts[3:2]));
  controller_disable();
  forget_outstanding();
  controller_enable(16, 16);
  fork
    cq_reaper(0);
  join_none
  after_reset_traffic(queues);
endtask
