// Doorbell writes that the controller must ignore.
task automatic test_doorbell_invalid();
  int unsigned key;
  bring_up();
  set_namespace(1, 4096, 0, 0, 0, 0, 0);
  create_pair(1, 8);
  media_fill(1, 0, 64);

  // SQ tail of the queue size or more
  for (int unsigned i = 0; i < 3; i++) begin
    io_command(1, pln_pkg::OPC_NVM_READ, 1, 4 * i, 4, key, 'hFFFF_FFFF, 0, 0, 0);
    reg_write(RegDoorbell + 8, sq_tail[1] + 8 * (i + 1));
    wait_cycles(2000);
    if (cmds[key].done)
      tb_fail($sformatf("command ran after SQ 1 tail doorbell %0d", sq_tail[1] + 8 * (i + 1)));
    ring_sq(1);
    wait_cmd(key);
  end
  wait_idle();

  // CQ head of the queue size or more, or past the last posted entry
  reg_write(RegDoorbell + 8 + 4, cq_head[1] + 8);
  reg_write(RegDoorbell + 8 + 4, (cq_head[1] + 1) % 8);
  reg_write(RegDoorbell + 8 + 4, (cq_head[1] + 5) % 8);

  // queues that do not exist
  reg_write(RegDoorbell + 8 * 5, 3);
  reg_write(RegDoorbell + 8 * 5 + 4, 3);
  reg_write(RegDoorbell + 8 * 127, 1);

  // traffic wraps the CQ several times, and a head taken from above would
  // let a CQE land in a full CQ
  for (int unsigned i = 0; i < 40; i++)
    io_command(1, (i % 2) ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_READ, 1, 100 + 2 * i, 2, key);
  wait_idle();
endtask
