// Error responses on host memory and injected media errors.
task automatic test_slverr_data();
  int unsigned key;
  bring_up();
  set_namespace(1, 65536, 0, 0, 0, 0, 0);
  set_namespace(2, 8192, 1, 0, 0, 0, 0);
  create_pair(1, 16);
  create_pair(2, 16);

  // write: a host read of the data fails
  for (int unsigned i = 0; i < 4; i++) begin
    int unsigned nsid;
    int unsigned blocks;
    nsid   = 1 + i % 2;
    blocks = (nsid == 1) ? 24 : 6;
    media_fill(nsid, 100 * i, blocks);
    io_command(1, pln_pkg::OPC_NVM_WRITE, nsid, 100 * i, blocks, key, 'hFFFF_FFFF, 0, 0, 1, 0, 0, 0,
               ErrDataLine);
    wait_cmd(key);
  end

  // read: a host write of the data fails
  for (int unsigned i = 0; i < 4; i++) begin
    int unsigned nsid;
    int unsigned blocks;
    nsid   = 1 + i % 2;
    blocks = (nsid == 1) ? 24 : 6;
    media_fill(nsid, 1000 + 100 * i, blocks);
    io_command(2, pln_pkg::OPC_NVM_READ, nsid, 1000 + 100 * i, blocks, key, 'hFFFF_FFFF, 0, 0, 1, 0,
               0, 0, ErrDataLine);
    wait_cmd(key);
  end

  // commands on other buffers still run
  media_fill(1, 5000, 16);
  io_command(1, pln_pkg::OPC_NVM_READ, 1, 5000, 16, key);
  io_command(2, pln_pkg::OPC_NVM_WRITE, 1, 6000, 16, key);
  wait_idle();
endtask

// A PRP list page that fails in mid-command, for reads and writes. The list
// chains, and the error is on its second page.
task automatic test_list_err(bit write);
  int unsigned key;
  int unsigned opcode;
  bring_up();
  set_namespace(1, 65536, 0, 0, 0, 0, 0);
  create_pair(1, 16);
  opcode = write ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_READ;
  for (int unsigned i = 0; i < 3; i++) begin
    media_fill(1, 300 * i, 200);
    io_command(1, opcode, 1, 300 * i, 200, key, host_rng.range(0, 1023) * 4, 1, 0, 1, 0, 0, 0,
               ErrListSecond);
    wait_cmd(key);
  end
  // the first list page fails
  media_fill(1, 3000, 64);
  io_command(1, opcode, 1, 3000, 64, key, 'hFFFF_FFFF, 0, 0, 1, 0, 0, 0, ErrListFirst);
  wait_cmd(key);
  io_command(1, pln_pkg::OPC_NVM_WRITE, 1, 9000, 64, key);
  wait_idle();
endtask

// An SQ fetch or a CQE write that fails sets CSTS.CFS. The command caught in
// it never completes, so it is taken off the scoreboard.
task automatic test_slverr_fatal(bit on_cqe);
  int unsigned key;
  int unsigned csts;
  int unsigned waited;
  bring_up();
  set_namespace(1, 4096, 0, 0, 0, 0, 0);
  create_pair(1, 8);
  media_fill(1, 0, 8);
  io_command(1, pln_pkg::OPC_NVM_READ, 1, 0, 4, key);
  wait_cmd(key);
  if (on_cqe) err_window(cq_base[1] + 16 * cq_post_slot[1], 16, 1);
  else err_window(sq_base[1] + 64 * sq_tail[1], 64, 1);
  // a Flush, so that a command the controller never ran changes no data
  io_command(1, on_cqe ? pln_pkg::OPC_NVM_READ : pln_pkg::OPC_NVM_FLUSH, 1, 4, 4, key);
  waited = 0;
  do begin
    wait_cycles(50);
    reg_read(RegCsts, csts);
    waited++;
  end while (!csts[1] && waited < 200);
  if (!csts[1]) tb_fail($sformatf("CSTS.CFS not set, CSTS %h", csts));
  wait_cycles(500);
  if (!on_cqe && cmds[key].done) tb_fail("a command whose fetch failed completed");
  if (!cmds[key].done) begin
    cmds.delete(key);
    outstanding--;
  end
  controller_disable();
  reg_read(RegCsts, csts);
  if (csts[1]) tb_fail("CSTS.CFS still set after the controller reset");
  err_window(on_cqe ? cq_base[1] : sq_base[1], on_cqe ? 16 : 64, 0);
endtask

// Unrecovered read errors, write faults and compare failures from the backend.
task automatic test_media_errors();
  int unsigned key;
  bring_up();
  set_namespace(1, 65536, 0, 0, 0, 0, 0);
  set_namespace(2, 4096, 1, 0, 0, 0, 0);
  create_pair(1, 16);
  for (int unsigned i = 0; i < 4; i++) begin
    int unsigned nsid;
    longint unsigned lba;
    nsid = 1 + i % 2;
    lba  = 100 * i;
    media_fill(nsid, lba, 16);
    media_error(nsid, lba + host_rng.range(0, 15), 1);
    io_command(1, pln_pkg::OPC_NVM_READ, nsid, lba, 16, key);
    wait_cmd(key);
    media_error(nsid, lba + 20 + host_rng.range(0, 7), 2);
    io_command(1, pln_pkg::OPC_NVM_WRITE, nsid, lba + 20, 8, key);
    wait_cmd(key);
    media_fill(nsid, lba + 40, 8);
    io_command(1, pln_pkg::OPC_NVM_COMPARE, nsid, lba + 40, 8, key);
    wait_cmd(key);
    media_error(nsid, lba + 60 + host_rng.range(0, 7), 2);
    io_command(1, pln_pkg::OPC_NVM_WRITE_ZEROES, nsid, lba + 60, 8, key);
    wait_cmd(key);
    media_fill(nsid, lba + 80, 8);
    media_error(nsid, lba + 80 + host_rng.range(0, 7), 1);
    io_command(1, pln_pkg::OPC_NVM_COMPARE, nsid, lba + 80, 8, key);
    wait_cmd(key);
  end
  wait_idle();
endtask
