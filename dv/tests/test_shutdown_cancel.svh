// CC.SHN written back to 00b before the shutdown has finished.
task automatic test_shutdown_cancel();
  int unsigned queues;
  int unsigned cc;
  int unsigned csts;
  bring_up();
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  queues = (NumIoq < 4) ? NumIoq : 4;
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 32);

  // cleared while fetched commands still run
  start_traffic(queues, 40, 0);
  wait_cycles(host_rng.range(50, 300));
  reg_read(RegCc, cc);
  reg_write(RegCc, (cc & ~(32'h3 << 14)) | (32'h1 << 14));
  reg_read(RegCsts, csts);
  if (csts[3:2] != 2'b01 && csts[3:2] != 2'b10)
    tb_fail($sformatf("CSTS.SHST %b after CC.SHN 01b", csts[3:2]));
  reg_write(RegCc, cc & ~(32'h3 << 14));
  reg_read(RegCsts, csts);
  if (csts[3:2] != 2'b00) tb_fail($sformatf("CSTS.SHST %b after CC.SHN 00b", csts[3:2]));

  // fetched commands complete, and fetching stays stopped
  wait_cycles(20000);
  foreach (cmds[k]) begin
    if (!cmds[k].done && cmds[k].seq < sq_seq_head[cmds[k].sqid])
      tb_fail($sformatf("SQ %0d CID %0h was fetched and did not complete", cmds[k].sqid,
                        cmds[k].cid));
  end
  reg_read(RegCsts, csts);
  if (csts[3:2] != 2'b00) tb_fail($sformatf("CSTS.SHST %b after the commands ran", csts[3:2]));
  $display("tb: %0d commands not fetched after the shutdown", outstanding);
  controller_disable();
  forget_outstanding();
  controller_enable(16, 16);
  fork
    cq_reaper(0);
  join_none
  after_reset_traffic(queues);

  // cleared while the flush-all waits for the backend
  u_be.ready_percent = 0;
  reg_read(RegCc, cc);
  reg_write(RegCc, (cc & ~(32'h3 << 14)) | (32'h1 << 14));
  wait_cycles(500);
  reg_read(RegCsts, csts);
  if (csts[3:2] != 2'b01)
    tb_fail($sformatf("CSTS.SHST %b with the flush-all held by the backend", csts[3:2]));
  reg_write(RegCc, cc & ~(32'h3 << 14));
  reg_read(RegCsts, csts);
  if (csts[3:2] != 2'b00) tb_fail($sformatf("CSTS.SHST %b after CC.SHN 00b", csts[3:2]));
  u_be.ready_percent = 85;
  wait_cycles(500);
  reg_read(RegCsts, csts);
  if (csts[3:2] != 2'b00) tb_fail($sformatf("CSTS.SHST %b after the flush-all", csts[3:2]));

  // a controller reset starts fetching again
  controller_disable();
  forget_outstanding();
  controller_enable(16, 16);
  fork
    cq_reaper(0);
  join_none
  after_reset_traffic(queues);
endtask
