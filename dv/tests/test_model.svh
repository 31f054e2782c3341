// Two entries are fetched by one read, and the first fails its checks at
// decode. The read's beats come far apart, so the first command can complete
// before the second entry has returned. Its CQE must still report a head that
// has passed its own entry (check_cqe).
task automatic test_batch_head();
  int unsigned key;
  int unsigned status;
  int unsigned dw0;
  bring_up();
  set_feature(1, 7, status, dw0);  // no arbitration burst limit, so both entries go in one read
  set_namespace(1, 4096, 0, 0, 0, 0, 0);
  create_pair(1, 8);
  u_mem.valid_percent = 2;
  for (int unsigned i = 0; i < 6; i++) begin
    io_command(1, pln_pkg::OPC_NVM_READ, 5, 0, 1, key, .ring(0));  // invalid NSID
    io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key, .ring(0));
    ring_sq(1);
    wait_idle();
  end
endtask

// One Read at a time with slow write responses. A CQE write that starts while
// a data write of its command waits for its B fails in the host memory.
task automatic test_cqe_after_data();
  int unsigned key;
  bring_up();
  set_namespace(1, 1 << 16, 0, 0, 0, 0, 0);
  create_pair(1, 8);
  u_mem.write_latency_min = 150;
  u_mem.write_latency_max = 300;
  u_mem.cqe_after_data = 1;
  for (int unsigned i = 0; i < 12; i++) begin
    media_fill(1, 8 * i, 1 + i % 4);
    io_command(1, pln_pkg::OPC_NVM_READ, 1, 8 * i, 1 + i % 4, key);
    wait_cmd(key);
  end
  u_mem.cqe_after_data = 0;
endtask

// Two event completions meet the one free entry of a 2-entry admin CQ that
// the host does not reap, and CC.EN is then cleared. The second completion
// must wait on the pending list and not as a post, because a post would wait
// for a head doorbell that the reset drops. The gap between the events is
// swept.
task automatic test_reset_admin_cq_full();
  int unsigned aers[$];
  int unsigned key;
  int unsigned status;
  int unsigned dw0;
  reset_all();
  pm_reset();
  pm_config(NumIoq, NumIoCtx, NumVec, NumNs);
  fork
    firmware_loop();
  join_none
  msix_program(0);
  for (int unsigned gap = 0; gap < 16; gap += 3) begin
    controller_enable(16, 2);
    fork
      cq_reaper(0);
    join_none
    aers.delete();
    for (int unsigned i = 0; i < 2; i++) begin
      err_aer(key);
      aers.push_back(key);
    end
    wait_cycles(300);
    cq_hold[0] = 1;
    err_fw_event('h0001_0001);
    wait_cycles(gap);
    err_fw_event('h0002_0002);
    wait_cycles(300);
    if (!u_mem.cqe_write_count.exists(0))
      tb_fail($sformatf("gap %0d: no event completion reached the admin CQ", gap));
    drain_cqe_log();
    controller_disable();
    forget_outstanding();
    cq_hold[0] = 0;
  end
  controller_enable(16, 2);
  fork
    cq_reaper(0);
  join_none
  get_feature(pln_pkg::FID_ARBITRATION, 0, status, dw0);
  if (status != StSuccess) tb_fail("Get Features after the resets failed");
endtask
