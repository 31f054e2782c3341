// SGL FAULT AND ERROR RESPONSE IN ONE BLOCK
// A data piece inside block B answers with an error response, and a later
// piece that starts in block B has a descriptor type fault. The SGL status
// must win, whichever of the two the controller meets first, so the segment
// cuts, the host latency and both positions vary from command to command.
localparam int unsigned SglPrecCommands = 32;
localparam int unsigned SglPrecStatus = 'h4011;  // SGL Descriptor Type Invalid, DNR

task automatic sgl_prec_command(bit write, longint unsigned slba);
  int unsigned     key;
  int unsigned     block;
  int unsigned     window_piece;
  int unsigned     fault_piece;
  int unsigned     later[$];
  int unsigned     kinds[5];
  longint unsigned window;
  sgl_desc_t       desc;

  // pieces of at most 160 bytes, so three or more start in every block
  block = host_rng.range(1, 6);
  sgl_cross_pages = host_rng.chance(30);
  sgl_plan_even(8 * 512, host_rng.range(96, 160), host_rng.range(1, 6));
  void'(sgl_build());

  window_piece = 0;
  while (sgl_piece_start[window_piece] < 512 * block) window_piece++;
  for (int unsigned p = window_piece + 1; p < sgl_pieces.size(); p++)
    if (sgl_piece_start[p] < 512 * (block + 1)) later.push_back(p);
  fault_piece = later[host_rng.range(0, later.size() - 1)];

  // The window keeps 16 bytes from the start of its piece and 32 from its
  // end, so no beat of a neighbouring piece reaches it.
  window = sgl_pieces[window_piece].addr +
      host_rng.range(16, sgl_pieces[window_piece].len - 48);
  err_window(window, 16, 1);

  kinds = '{SglKeyed, SglTransport, SglReserved, SglVendor, SglDataBlock | 1};
  desc = sgl_pieces[fault_piece];
  desc.kind = kinds[host_rng.range(0, 4)];
  sgl_write_desc(sgl_piece_addr[fault_piece], desc);

  // host timing
  u_mem.read_latency_min = host_rng.range(4, 60);
  u_mem.read_latency_max = u_mem.read_latency_min + host_rng.range(0, 300);
  u_mem.write_latency_min = host_rng.range(2, 20);
  u_mem.write_latency_max = u_mem.write_latency_min + host_rng.range(0, 200);
  u_mem.ready_percent = host_rng.range(40, 100);
  u_mem.valid_percent = host_rng.range(40, 100);

  media_fill(1, slba, 8);
  sgl_submit(1, write ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_READ, 1, slba, 8,
             PsdtSglBuffer, key);
  if (cmds[key].expect_status != SglPrecStatus || pm_last_fail_block() != block)
    tb_fail($sformatf("block %0d: the model expects %s at block %0d", block,
                      status_text(cmds[key].expect_status), pm_last_fail_block()));
  if (verbose)
    $display("%0d sgl_prec: %s, block %0d, window in piece %0d at %h, fault in piece %0d of %0d",
             cycle, write ? "write" : "read", block, window_piece, window, fault_piece,
             sgl_pieces.size());
  wait_cmd(key);
  err_window(window, 16, 0);
endtask

task automatic test_sgl_prec();
  longint unsigned lba;
  sgl_bring_up();
  set_namespace(1, 65536, 0, 0, 0, 0, 0);
  create_pair(1, 16);
  lba = 0;
  for (int unsigned i = 0; i < SglPrecCommands; i++) begin
    sgl_prec_command(i % 2, lba);
    lba += 8;
  end

  // a clean command after the faults
  u_mem.read_latency_min = 20;
  u_mem.read_latency_max = 120;
  u_mem.write_latency_min = 4;
  u_mem.write_latency_max = 40;
  u_mem.ready_percent = 80;
  u_mem.valid_percent = 85;
  sgl_cross_pages = 0;
  sgl_plan_even(8 * 512, 300, 5);
  sgl_run(1, pln_pkg::OPC_NVM_WRITE, 1, lba, 8);
  wait_idle();
endtask
