// Write then read back, on a few queues, with every PRP layout.
task automatic test_io_basic(bit lba4k);
  int unsigned key;
  int unsigned bytes;
  longint unsigned lba;
  bring_up();
  set_namespace(1, 65536, lba4k, 0, 0, 0, 0);
  create_pair(1, 16);
  create_pair(2, 16);
  bytes = lba4k ? 4096 : 512;
  lba   = 0;

  // PRP1 only, PRP1 and PRP2, list and chained list, each write read back
  for (int unsigned pass = 0; pass < 2; pass++) begin
    int unsigned sizes[6];
    sizes = '{1, 4096 / bytes + 1, 3 * 4096 / bytes, 16 * 4096 / bytes, 131072 / bytes, 2};
    foreach (sizes[i]) begin
      int unsigned blocks;
      int unsigned offset;
      blocks = sizes[i];
      offset = (i == 0) ? 0 : host_rng.range(0, 1023) * 4;
      io_command(1 + pass, pln_pkg::OPC_NVM_WRITE, 1, lba, blocks, key, offset, i == 4);
      wait_cmd(key);
      io_command(2 - pass, pln_pkg::OPC_NVM_READ, 1, lba, blocks, key, host_rng.range(0, 1023) * 4,
                 i == 3);
      wait_cmd(key);
      lba += blocks;
    end
  end

  // reads of media the host never wrote
  media_fill(1, 5000, 40);
  for (int unsigned i = 0; i < 8; i++)
    io_command(1 + i % 2, pln_pkg::OPC_NVM_READ, 1, 5000 + 5 * i, 5, key);
  wait_idle();
endtask

// PRP lists that chain at their last entry, at random offsets, in both directions.
task automatic test_io_prp();
  int unsigned key;
  longint unsigned lba;
  bring_up();
  set_namespace(1, 65536, 0, 0, 0, 0, 0);
  set_namespace(2, 8192, 1, 0, 0, 0, 0);
  create_pair(1, 32);
  lba = 0;
  for (int unsigned i = 0; i < 12; i++) begin
    int unsigned nsid;
    int unsigned blocks;
    nsid   = 1 + i % 2;
    blocks = (nsid == 1) ? host_rng.range(17, 256) : host_rng.range(3, 32);
    media_fill(nsid, lba, blocks);
    io_command(1, (i % 4 < 2) ? pln_pkg::OPC_NVM_READ : pln_pkg::OPC_NVM_WRITE, nsid, lba, blocks,
               key, host_rng.range(0, 1023) * 4, 1);
    lba += blocks;
  end
  wait_idle();
endtask

// Flush, Write Zeroes and Compare that matches and that fails.
task automatic test_io_other();
  int unsigned key;
  bring_up();
  set_namespace(1, 4096, 0, 0, 0, 0, 0);
  set_namespace(2, 1024, 1, 0, 0, 0, 0);
  create_pair(1, 16);
  io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key);
  wait_cmd(key);
  media_fill(1, 10, 20);
  io_command(1, pln_pkg::OPC_NVM_WRITE_ZEROES, 1, 12, 4, key);
  wait_cmd(key);
  io_command(1, pln_pkg::OPC_NVM_READ, 1, 10, 20, key);
  wait_cmd(key);
  io_command(1, pln_pkg::OPC_NVM_WRITE, 2, 0, 4, key);
  wait_cmd(key);
  // compare the same buffer contents back: the model decides match or mismatch
  io_command(1, pln_pkg::OPC_NVM_COMPARE, 2, 0, 4, key);
  wait_cmd(key);
  media_fill(2, 100, 3);
  io_command(1, pln_pkg::OPC_NVM_COMPARE, 2, 100, 3, key);
  wait_cmd(key);
  io_command(1, pln_pkg::OPC_NVM_FLUSH, 2, 0, 1, key);
  wait_idle();
endtask

// Commands that fail their checks complete at once with DNR set.
task automatic test_io_errors();
  int unsigned key;
  sqe_t sqe;
  bring_up();
  set_namespace(1, 1000, 0, 0, 0, 0, 0);
  set_namespace(2, 64, 1, 0, 0, 0, 0, 0);
  create_pair(1, 32);
  io_command(1, pln_pkg::OPC_NVM_READ, 3, 0, 1, key);  // namespace never set up
  io_command(1, pln_pkg::OPC_NVM_READ, 2, 0, 1, key);  // inactive
  io_command(1, pln_pkg::OPC_NVM_READ, 0, 0, 1, key);
  io_command(1, pln_pkg::OPC_NVM_WRITE, NumNs + 1, 0, 1, key);
  io_command(1, pln_pkg::OPC_NVM_READ, 1, 999, 2, key);  // LBA out of range
  io_command(1, pln_pkg::OPC_NVM_WRITE_ZEROES, 1, 990, 11, key);
  io_command(1, pln_pkg::OPC_NVM_READ, 1, 0, 257, key);  // above MDTS
  io_command(1, pln_pkg::OPC_NVM_FLUSH, 'hFFFF_FFFF, 0, 1, key);
  io_command(1, 8'h7F, 1, 0, 1, key);  // unknown opcode
  io_command(1, pln_pkg::OPC_NVM_READ, 1, 64'hFFFF_FFFF_FFFF_FFF0, 32, key);  // overflow
  // PRP1 not dword aligned
  sqe_init(sqe, pln_pkg::OPC_NVM_READ, 1);
  sqe_lba(sqe, 0, 1);
  sqe_prp(sqe, data_page() + 2, 0);
  submit(1, sqe, key);
  // FUSE and PSDT set
  sqe_init(sqe, pln_pkg::OPC_NVM_READ, 1);
  sqe[0] |= 1 << 8;
  sqe_lba(sqe, 0, 1);
  sqe_prp(sqe, data_page(), 0);
  submit(1, sqe, key);
  sqe_init(sqe, pln_pkg::OPC_NVM_WRITE, 1);
  sqe[0] |= 3 << 14;
  sqe_lba(sqe, 0, 1);
  sqe_prp(sqe, data_page(), 0);
  submit(1, sqe, key);
  sqe_init(sqe, pln_pkg::OPC_NVM_WRITE, 1);
  sqe[0] |= 1 << 14;
  sqe_lba(sqe, 0, 1);
  sqe_prp(sqe, data_page(), 0);
  submit(1, sqe, key);
  wait_idle();
endtask

// A CQ of 4 entries wraps many times, so the phase tag flips.
task automatic test_cq_wrap();
  int unsigned key;
  bring_up(4);
  set_namespace(1, 4096, 0, 0, 0, 0, 0);
  create_pair(1, 3);
  media_fill(1, 0, 64);
  for (int unsigned i = 0; i < 40; i++) io_command(1, pln_pkg::OPC_NVM_READ, 1, i, 1, key);
  for (int unsigned i = 0; i < 10; i++) begin
    int unsigned status;
    int unsigned dw0;
    get_feature(pln_pkg::FID_ARBITRATION, 0, status, dw0);
  end
  wait_idle();
endtask

// Random mix over several queues, with disjoint LBAs and buffers for every
// command in flight.
task automatic test_io_random();
  int unsigned     queues;
  int unsigned     count;
  longint unsigned lba;
  bring_up();
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  set_namespace(2, 1 << 18, 1, 0, 0, 0, 0);
  queues = (NumIoq < 4) ? NumIoq : 4;
  // odd queues use interrupts, even ones are polled
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, host_rng.range(4, 64), q % 2);
  u_mem.ready_percent = 60;
  u_mem.valid_percent = 70;
  u_be.ready_percent = 60;
  u_be.wr_ready_percent = 60;
  u_be.valid_percent = 70;
  count = plusarg_int("commands", 120);
  lba = 0;
  for (int unsigned i = 0; i < count; i++) begin
    int unsigned key;
    int unsigned nsid;
    int unsigned blocks;
    int unsigned opcode;
    int unsigned pick;
    nsid   = host_rng.chance(70) ? 1 : 2;
    blocks = (nsid == 1) ? host_rng.range(1, 64) : host_rng.range(1, 8);
    pick   = host_rng.range(0, 99);
    if (pick < 40) opcode = pln_pkg::OPC_NVM_READ;
    else if (pick < 80) opcode = pln_pkg::OPC_NVM_WRITE;
    else if (pick < 88) opcode = pln_pkg::OPC_NVM_COMPARE;
    else if (pick < 95) opcode = pln_pkg::OPC_NVM_WRITE_ZEROES;
    else opcode = pln_pkg::OPC_NVM_FLUSH;
    if (opcode == pln_pkg::OPC_NVM_READ || opcode == pln_pkg::OPC_NVM_COMPARE)
      media_fill(nsid, lba, blocks);
    io_command(host_rng.range(1, queues), opcode, nsid, lba, blocks, key, 'hFFFF_FFFF,
               host_rng.chance(30));
    lba += blocks;
    if (host_rng.chance(10)) wait_cycles(host_rng.range(1, 300));
  end
  wait_idle();
endtask
