// Weighted round robin with an urgent class, arbitration burst and weights
// from feature 01h, under random traffic on queues of every class.
task automatic test_io_wrr();
  int unsigned status;
  int unsigned dw0;
  int unsigned queues;
  longint unsigned lba;
  cc_ams = 1;
  bring_up();
  cc_ams = 0;
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  set_feature(pln_pkg::FID_ARBITRATION, (32'd3 << 24) | (32'd1 << 16) | (32'd0 << 8) | 32'd2,
              status, dw0);
  queues = (NumIoq < 8) ? NumIoq : 8;
  for (int unsigned q = 1; q <= queues; q++) begin
    msix_program(q % NumVec);
    create_cq(q, 32, q % NumVec, 1, status);
    create_sq(q, 32, q, q % 4, status);  // urgent, high, medium, low
  end
  lba = 0;
  for (int unsigned i = 0; i < 160; i++) begin
    int unsigned key;
    int unsigned blocks;
    blocks = host_rng.range(1, 16);
    media_fill(1, lba, blocks);
    io_command(host_rng.range(1, queues), host_rng.chance(50
               ) ? pln_pkg::OPC_NVM_READ : pln_pkg::OPC_NVM_WRITE, 1, lba, blocks, key);
    lba += blocks;
  end
  wait_idle();
endtask

// Coalescing: a message per THR + 1 CQEs or after TIME, never a lost one.
task automatic test_msix_coalesce();
  int unsigned status;
  int unsigned dw0;
  int unsigned messages;
  int unsigned vector;
  int unsigned direct;
  longint unsigned start;
  longint unsigned busy;
  bring_up();
  set_namespace(1, 65536, 0, 0, 0, 0, 0);
  create_pair(1, 64);
  create_pair(2, 64);
  vector = cq_vector[1];
  set_feature(pln_pkg::FID_INT_COALESCING, (32'd1 << 8) | 32'd3, status, dw0);
  // coalescing off for the vector of CQ 2
  set_feature(pln_pkg::FID_INT_VEC_CONFIG, (32'd1 << 16) | cq_vector[2], status, dw0);
  messages = u_msix.count[vector];
  direct = u_msix.count[cq_vector[2]];
  start = cycle;
  for (int unsigned i = 0; i < 41; i++) begin
    int unsigned key;
    media_fill(1, i, 1);
    io_command(1 + i % 2, pln_pkg::OPC_NVM_READ, 1, i, 1, key);
  end
  wait_idle();
  busy = cycle - start;
  // one TIME period, so the last partial group goes out
  wait_cycles(CoalTick + 2000);
  messages = u_msix.count[vector] - messages;
  $display("tb: %0d messages for 21 CQEs on a coalesced vector", messages);
  if (messages > 21) tb_fail($sformatf("%0d messages for 21 CQEs", messages));
  direct = u_msix.count[cq_vector[2]] - direct;
  // Back-to-back CQEs may share a message, so only the absence of
  // coalescing is checked (it would give at most 6).
  if (direct <= 6) tb_fail($sformatf("%0d messages for 20 CQEs with coalescing disabled", direct));
  // within one TIME period only the threshold and the final timeout send
  if (busy < CoalTick && messages != 6)
    tb_fail($sformatf("%0d messages for 21 CQEs in %0d cycles, expected 6", messages, busy));
endtask

// Delete I/O SQ while its CQ is full: the delete waits for room, every
// submitted command still completes once, aborted or not.
task automatic test_sq_delete_full();
  int unsigned status;
  int unsigned key;
  int unsigned delete_key;
  sqe_t        sqe;
  bring_up();
  set_namespace(1, 4096, 0, 0, 0, 0, 0);
  msix_program(1);
  create_cq(1, 4, 1, 1, status);
  create_sq(1, 32, 1, 0, status);
  cq_hold[1] = 1;
  for (int unsigned i = 0; i < 20; i++) io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key);
  wait_cycles(2000);

  // commands not yet fetched may complete as aborted by the deletion
  foreach (cmds[k]) if (cmds[k].sqid == 1 && !cmds[k].done) cmds[k].alt_status = 'h008;
  sqe_init(sqe, pln_pkg::OPC_ADM_DELETE_SQ, 0);
  sqe[10] = 1;
  submit(0, sqe, delete_key);
  wait_cycles(3000);
  if (cmds[delete_key].done) tb_fail("Delete I/O SQ completed while its CQ was full");
  cq_hold[1] = 0;
  wait_cmd(delete_key);
  drain_cqe_log();
  if (cq_posted[1] != 20)
    tb_fail($sformatf(
            "Delete I/O SQ completed with %0d of the 20 CQEs of its SQ posted", cq_posted[1]));
  sq_live[1] = 0;
  wait_idle();
  begin
    int unsigned dw0;
    sqe_init(sqe, pln_pkg::OPC_ADM_DELETE_CQ, 0);
    sqe[10] = 1;
    admin(sqe, status, dw0);
  end
endtask

// STAGING STARVATION
// Seven queues keep long writes of 520-byte blocks going while the backend
// takes write data on a quarter of the cycles, so staging stays full. An
// eighth queue writes 4,104-byte blocks, each of which needs 17 free pages
// at once. With reservations granted in order, a block waits at most for
// the 112 staging pages ahead of it and its own 257 beats to drain, so a
// command of 2 blocks must complete within twice that time at the backend's
// rate plus 4,000 cycles for fetch, host reads and status.
localparam int unsigned StarveReadyPercent = 25;
localparam int unsigned StarveBigBlocks = 2;
localparam int unsigned StarveBound = StarveBigBlocks * 2 * (112 * 16 + 257) * 100 /
    StarveReadyPercent + 4000;

bit starve_stop;
int unsigned starve_writers;

task automatic small_block_writer(int unsigned sqid);
  int unsigned     keys[$];
  int unsigned     key;
  longint unsigned lba;
  lba = longint'(sqid) << 20;
  while (!starve_stop) begin
    if (keys.size() == 2) wait_cmd(keys.pop_front());
    io_command(sqid, pln_pkg::OPC_NVM_WRITE, 1, lba, 16, key);
    keys.push_back(key);
    lba += 16;
  end
  starve_writers--;
endtask

task automatic test_stage_starvation();
  int unsigned     key;
  longint unsigned start;
  longint unsigned worst;
  bring_up();
  set_namespace(1, 1 << 24, 0, 8, 1, 0, 0);
  set_namespace(2, 1 << 16, 1, 8, 1, 0, 0);
  for (int unsigned q = 1; q <= 8; q++) create_pair(q, 8);
  u_be.wr_ready_percent = StarveReadyPercent;

  starve_stop = 0;
  starve_writers = 7;
  for (int unsigned q = 1; q <= 7; q++) begin
    fork
      automatic int unsigned sqid = q;
      small_block_writer(sqid);
    join_none
  end
  wait_cycles(4000);

  worst = 0;
  for (int unsigned i = 0; i < 4; i++) begin
    start = cycle;
    io_command(8, pln_pkg::OPC_NVM_WRITE, 2, StarveBigBlocks * i, StarveBigBlocks, key);
    while (!cmds[key].done && cycle - start < StarveBound) @(posedge clk);
    if (!cmds[key].done) begin
      tb_fail($sformatf(
              "4 KiB write %0d not complete %0d cycles after submission under 512-byte traffic",
              i,
              StarveBound
              ));
      break;
    end
    if (cycle - start > worst) worst = cycle - start;
  end
  $display("tb: slowest 4 KiB write %0d cycles, bound %0d, %0d small writes completed", worst,
           StarveBound, completed);

  starve_stop = 1;
  while (starve_writers != 0) @(posedge clk);
  wait_idle();
  u_be.wr_ready_percent = 85;
endtask
