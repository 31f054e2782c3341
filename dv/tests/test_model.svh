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
