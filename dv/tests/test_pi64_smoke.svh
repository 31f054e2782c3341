// 64-bit guard smoke: Type 1 on 4 KiB blocks with 16 bytes of extended
// metadata, so PRACT inserts and strips the whole PI. STS 16 puts a storage
// tag in CDW3 above a 32-bit reference tag in CDW14.
task automatic test_pi64_smoke();
  int unsigned     key;
  longint unsigned slba;
  int unsigned     blocks;
  int unsigned     stag;
  int unsigned     check;
  int unsigned     stc;
  bring_up();
  set_namespace(1, 65536, 1, 16, 1, 1, 0, 1, 2, 16, 48'h0000_FFFF);
  create_pair(1, 16);
  slba   = 40;
  blocks = 4;
  stag   = 16'hC35A;
  check  = 32'h7 << 26;
  stc    = 1 << 24;

  // insert on write
  io_command(1, pln_pkg::OPC_NVM_WRITE, 1, slba, blocks, key, 'hFFFF_FFFF, 0, (1 << 29) | check, 1,
             slba[31:0], (32'hFFFF << 16) | 16'h5A5A, 0, ErrNone, stag);
  wait_cmd(key);

  // check and strip, then check and pass
  io_command(1, pln_pkg::OPC_NVM_READ, 1, slba, blocks, key, 'hFFFF_FFFF, 0,
             (1 << 29) | check | stc, 1, slba[31:0], (32'hFFFF << 16) | 16'h5A5A, 0, ErrNone, stag);
  wait_cmd(key);
  io_command(1, pln_pkg::OPC_NVM_READ, 1, slba, blocks, key, 'hFFFF_FFFF, 0, check | stc, 1,
             slba[31:0], (32'hFFFF << 16) | 16'h5A5A, 0, ErrNone, stag);
  wait_cmd(key);

  // generated PI of Write Zeroes, read back with every check
  io_command(1, pln_pkg::OPC_NVM_WRITE_ZEROES, 1, slba + blocks, blocks, key, 'hFFFF_FFFF, 0,
             1 << 29, 1, slba[31:0] + blocks, 16'h7777, 0, ErrNone, stag);
  wait_cmd(key);
  io_command(1, pln_pkg::OPC_NVM_READ, 1, slba + blocks, blocks, key, 'hFFFF_FFFF, 0, check | stc,
             1, slba[31:0] + blocks, (32'hFFFF << 16) | 16'h7777, 0, ErrNone, stag);
  wait_cmd(key);
  wait_idle();
endtask
