// ERROR LOG FIELDS OF WIDE LBAS
// One error at a time, each checked in order against the model. The failing
// blocks carry into the upper half of the LBA, reach past block 255 and sit
// under an SLBA with upper bits set.
task automatic err_log_one(int unsigned sqid, int unsigned opcode, int unsigned nsid,
                           longint unsigned slba, int unsigned blocks,
                           input int unsigned offset = 'hFFFF_FFFF);
  int unsigned key;
  io_command(sqid, opcode, nsid, slba, blocks, key, .offset(offset));
  wait_idle();
endtask

task automatic test_error_log_fields();
  longint unsigned big;
  sqe_t            sqe;
  int unsigned     key;
  bring_up();
  big = 64'h100_0000_0000;
  set_namespace(1, big, 0, 0, 0, 0, 0);
  create_pair(1, 16);

  // failing block carried into the upper half
  media_fill(1, 64'hFFFF_FFFC, 8);
  media_error(1, 64'h1_0000_0001, 1);
  err_log_one(1, pln_pkg::OPC_NVM_READ, 1, 64'hFFFF_FFFC, 8);

  // upper half set, no carry
  media_fill(1, 64'h12_3456_7000, 8);
  media_error(1, 64'h12_3456_7006, 1);
  err_log_one(1, pln_pkg::OPC_NVM_COMPARE, 1, 64'h12_3456_7000, 8);
  media_error(1, 64'h7_0000_0002, 2);
  err_log_one(1, pln_pkg::OPC_NVM_WRITE, 1, 64'h7_0000_0000, 4);

  // a failing block past 255, with a carry
  media_error(1, 64'h2_0000_0101, 2);
  err_log_one(1, pln_pkg::OPC_NVM_WRITE_ZEROES, 1, 64'h1_FFFF_FF00, 600);

  // failures at decode log the SLBA as written
  err_log_one(1, pln_pkg::OPC_NVM_READ, 5, 64'hABCD_0000_1234_5678, 1);
  err_log_one(1, pln_pkg::OPC_NVM_READ, 1, big - 1, 2);
  err_log_one(1, pln_pkg::OPC_NVM_READ, 1, 64'h3_0000_0040, 1, .offset(2));
  err_log_one(1, pln_pkg::OPC_NVM_READ, 1, 64'hFFFF_FFF0, 300);
  err_log_one(1, pln_pkg::OPC_NVM_FLUSH, 'hFFFF_FFFF, 0, 1);

  // firmware's I/O command and an admin check log no namespace or LBA
  err_log_one(1, 8'h7F, 1, 64'h5_0000_0000, 1);
  sqe_init(sqe, pln_pkg::OPC_ADM_SET_FEAT, 0);
  sqe[10] = pln_pkg::FID_NUM_QUEUES;
  sqe[11] = 'hFFFF_0003;
  submit(0, sqe, key);
  wait_idle();
  err_bad_doorbell(1, 0, 16 + 3);
  wait_idle();
  err_check_log("after the wide LBA errors", 1);
endtask
