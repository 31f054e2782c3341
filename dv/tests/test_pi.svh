// End-to-end protection: insert, strip, overwrite, check and pass for types
// 1 to 3, with the PI first or last and metadata that straddles beats.
task automatic pi_round(int unsigned sqid, int unsigned nsid, longint unsigned lba,
                        int unsigned blocks);
  int unsigned key;
  int unsigned n;
  int unsigned base;
  int unsigned check;
  int unsigned tag[6];
  n = nsid - 1;
  base = host_rng.next32();
  check = 32'h7 << 26;
  // the initial reference tag of the command at lba + k * blocks
  for (int k = 0; k < 6; k++) tag[k] = (ns_pit[n] == 1) ? lba + k * blocks : base + k * blocks;

  // insert or overwrite on write, strip or check on read
  io_command(sqid, pln_pkg::OPC_NVM_WRITE, nsid, lba, blocks, key, 'hFFFF_FFFF, 0,
             (1 << 29) | check, 1, tag[0], 16'h5A5A);
  wait_cmd(key);
  io_command(sqid, pln_pkg::OPC_NVM_READ, nsid, lba, blocks, key, 'hFFFF_FFFF, 0, (1 << 29) | check,
             1, tag[0], (32'hFFFF << 16) | 16'h5A5A);
  wait_cmd(key);
  io_command(sqid, pln_pkg::OPC_NVM_READ, nsid, lba, blocks, key, 'hFFFF_FFFF, 0, check, 1, tag[0],
             (32'hFFFF << 16) | 16'h5A5A);
  wait_cmd(key);

  // a checked and passed write from a host stream with valid PI
  if (ns_ext[n]) begin
    io_command(sqid, pln_pkg::OPC_NVM_WRITE, nsid, lba + blocks, blocks, key, 'hFFFF_FFFF, 0, check,
               1, tag[1], (32'hFFFF << 16) | 16'h0123, 1);
    wait_cmd(key);
  end

  // wrong reference tag with the application tag masked, then check disable
  media_fill_pi(nsid, lba + 2 * blocks, blocks, tag[2] + 7, 16'hABCD);
  io_command(sqid, pln_pkg::OPC_NVM_READ, nsid, lba + 2 * blocks, blocks, key, 'hFFFF_FFFF, 0,
             check, 1, tag[2], (32'h00F0 << 16) | 16'hAB0D);
  wait_cmd(key);
  media_fill_pi(nsid, lba + 3 * blocks, blocks, 32'hFFFF_FFFF, 16'hFFFF);
  io_command(sqid, pln_pkg::OPC_NVM_READ, nsid, lba + 3 * blocks, blocks, key, 'hFFFF_FFFF, 0,
             check, 1, tag[3], (32'hFFFF << 16) | 16'h1111);
  wait_cmd(key);

  // Compare with inserted PI, Write Zeroes with generated PI
  media_fill(nsid, lba + 4 * blocks, blocks);
  io_command(sqid, pln_pkg::OPC_NVM_COMPARE, nsid, lba + 4 * blocks, blocks, key, 'hFFFF_FFFF, 0,
             (1 << 29) | check, 1, tag[4], 16'h5A5A);
  wait_cmd(key);
  io_command(sqid, pln_pkg::OPC_NVM_WRITE_ZEROES, nsid, lba + 5 * blocks, blocks, key, 'hFFFF_FFFF,
             0, 1 << 29, 1, tag[5], 16'h7777);
  wait_cmd(key);
endtask

task automatic test_pi(int unsigned pit);
  bring_up();
  set_namespace(1, 65536, 0, 8, 1, pit, 0);
  set_namespace(2, 65536, 0, 16, 1, pit, 0);
  set_namespace(3, 8192, 1, 8, 0, pit, 1);
  set_namespace(4, 8192, 0, 20, 1, pit, 0);
  create_pair(1, 16);
  for (int unsigned nsid = 1; nsid <= 4; nsid++) pi_round(1, nsid, 64 * nsid, 3);
  wait_idle();
endtask

// Type 2 write whose initial reference tag mismatches, with LBATM clearing
// application tag bits, and a Type 1 ILBRT that is not the SLBA.
task automatic test_pi_corner();
  int unsigned key;
  bring_up();
  set_namespace(1, 65536, 0, 8, 1, 2, 0);
  set_namespace(2, 65536, 0, 8, 1, 1, 0);
  set_namespace(3, 65536, 0, 32, 1, 1, 0);
  create_pair(1, 16);
  io_command(1, pln_pkg::OPC_NVM_WRITE, 1, 100, 4, key, 'hFFFF_FFFF, 0, 32'h7 << 26, 1, 32'h1000,
             (32'hFF0F << 16) | 16'h00A0, 1);
  wait_cmd(key);
  io_command(1, pln_pkg::OPC_NVM_WRITE, 1, 200, 4, key, 'hFFFF_FFFF, 0, 32'h7 << 26, 1, 32'h2000,
             (32'hFF0F << 16) | 16'h00A0);
  wait_cmd(key);
  io_command(1, pln_pkg::OPC_NVM_READ, 2, 300, 2, key, 'hFFFF_FFFF, 0, 32'h7 << 26, 1, 301, 0);
  wait_cmd(key);
  // guard covers the metadata before a PI placed last in 32 bytes
  io_command(1, pln_pkg::OPC_NVM_WRITE, 3, 400, 3, key, 'hFFFF_FFFF, 0, 32'h7 << 26, 1, 400,
             (32'hFFFF << 16) | 16'h4242, 1);
  wait_cmd(key);
  io_command(1, pln_pkg::OPC_NVM_READ, 3, 400, 3, key, 'hFFFF_FFFF, 0, 32'h7 << 26, 1, 400,
             (32'hFFFF << 16) | 16'h4242);
  wait_idle();
endtask
