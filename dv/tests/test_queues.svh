// A small SQ kept full at long host latency with commands that finish at
// once, so every slot is reused as soon as a reported head allows. A head
// reported before the fetch's data returns lets the host overwrite an entry
// still being read, which shows as a wrong completion.
task automatic test_sq_full_head();
  int unsigned key;
  bring_up();
  set_namespace(1, 4096, 0, 0, 0, 0, 0);
  create_pair(1, 8);
  u_mem.read_latency_min = 300;
  u_mem.read_latency_max = 300;
  for (int unsigned i = 0; i < 120; i++) begin
    case (i % 3)
      0: io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key);
      1: io_command(1, pln_pkg::OPC_NVM_READ, 5, 0, 1, key);  // fails its checks at once
      default: io_command(1, pln_pkg::OPC_NVM_READ, 1, 4095, 2, key);
    endcase
  end
  wait_idle();
  if (sq_full_waits[1] < 30)
    tb_fail($sformatf("SQ 1 was found full by %0d of 120 submissions", sq_full_waits[1]));
endtask

// One CQ is not reaped while the other queues run. Its SQ must stall without
// overflowing the CQ, and the others must finish.
task automatic test_cq_unreaped();
  int unsigned key;
  int unsigned queues;
  longint unsigned lba;
  bring_up();
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  queues = (NumIoq < 4) ? NumIoq : 4;
  msix_program(1);
  begin
    int unsigned status;
    create_cq(1, 4, 1, 1, status);
    create_sq(1, 16, 1, 0, status);
  end
  for (int unsigned q = 2; q <= queues; q++) create_pair(q, 8);
  cq_hold[1] = 1;
  lba = 0;
  for (int unsigned i = 0; i < 15; i++) begin
    media_fill(1, lba, 4);
    io_command(1, pln_pkg::OPC_NVM_READ, 1, lba, 4, key);
    lba += 4;
  end
  for (int unsigned i = 0; i < 60; i++) begin
    media_fill(1, lba, 4);
    io_command(2 + i % (queues - 1), pln_pkg::OPC_NVM_READ, 1, lba, 4, key);
    lba += 4;
  end
  for (int unsigned q = 2; q <= queues; q++)
    while (cq_reaped[q] < 60 / (queues - 1)) @(posedge clk);
  if (cq_post_slot[1] != cq_size[1] - 1)
    tb_fail($sformatf(
            "CQ 1 holds %0d entries, expected %0d while unreaped", cq_post_slot[1], cq_size[1] - 1
            ));
  cq_hold[1] = 0;
  wait_idle();
endtask
