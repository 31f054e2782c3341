// AER AGAINST AN ADMIN PICK
// The admin CQ has one free entry and one AER is outstanding. An event and
// an admin doorbell are sent with a swept offset, so that for some offsets
// the event completion takes the last entry between the pick and its claim.
task automatic test_aer_grant_race();
  int unsigned aer;
  int unsigned key;
  int unsigned event_type;
  sqe_t        sqe;
  reset_all();
  pm_reset();
  pm_config(NumIoq, NumIoCtx, NumVec, NumNs);
  fork
    firmware_loop();
  join_none
  msix_program(0);
  controller_enable(16, 2);
  fork
    cq_reaper(0);
  join_none

  for (int offset = -24; offset <= 24; offset++) begin
    event_type = 1 + (offset & 1);
    err_aer(aer);
    wait_idle_but(aer);
    wait_cycles(100);

    cq_hold[0] = 1;
    sqe_init(sqe, pln_pkg::OPC_ADM_GET_FEAT, 0);
    sqe[10] = pln_pkg::FID_ARBITRATION;
    submit(0, sqe, key, 0);
    fork
      begin
        if (offset > 0) wait_cycles(offset);
        ring_sq(0);
      end
      begin
        if (offset < 0) wait_cycles(-offset);
        err_fw_event((offset & 'hFF) << 8 | event_type);
      end
    join
    wait_cycles(400);
    cq_hold[0] = 0;

    err_wait_done(aer, 10000, $sformatf("AER at offset %0d", offset));
    err_wait_done(key, 10000, $sformatf("Get Features at offset %0d", offset));
    err_unmask(event_type);
  end
  wait_idle();
endtask

// FLUSH AND UNKNOWN OPCODES ON EVERY FORMAT
task automatic test_opcode_formats();
  int unsigned key;
  int unsigned unknown[3] = '{'h03, 'h04, 'h7F};
  bring_up();
  create_pair(1, 16);
  for (int unsigned lba4k = 0; lba4k < 2; lba4k++) begin
    for (int unsigned meta = 0; meta < 3; meta++) begin
      for (int unsigned pit = 0; pit < 4; pit++) begin
        if (meta == 0 && pit != 0) continue;
        set_namespace(1, 4096, lba4k, meta == 0 ? 0 : 8, meta == 1, pit, 0);
        io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key);
        io_command(1, unknown[(lba4k+meta+pit)%3], 1, 0, 1, key);
        wait_idle();
      end
    end
  end
endtask

// COMPARE LAYOUTS
// Compare with PRP1 on a page boundary in each PRP layout, and Compare with
// only SGL1 under both PSDT values.
task automatic test_compare_layouts();
  int unsigned key;
  int unsigned blocks[4] = '{1, 16, 40, 40};
  sgl_bring_up();
  set_namespace(1, 65536, 0, 0, 0, 0, 0);
  set_namespace(2, 8192, 1, 0, 0, 0, 0);
  create_pair(1, 16);
  create_pair(2, 16);

  // PRP
  foreach (blocks[i]) begin
    media_fill(1, 100 * i, blocks[i]);
    io_command(1, pln_pkg::OPC_NVM_WRITE, 1, 100 * i, blocks[i], key, 0, i == 3);
    wait_cmd(key);
    io_command(1, pln_pkg::OPC_NVM_COMPARE, 1, 100 * i, blocks[i], key, 0, i == 3);
    wait_cmd(key);
    io_command(1, pln_pkg::OPC_NVM_COMPARE, 1, 100 * i + 50, blocks[i], key, 0, i == 3);
    wait_cmd(key);
  end

  // SGL1 alone
  for (int unsigned nsid = 1; nsid <= 2; nsid++) begin
    int unsigned bytes;
    bytes = 2 * ns_data_bytes(nsid);
    sgl_plan_single(bytes);
    sgl_run(1, pln_pkg::OPC_NVM_WRITE, nsid, 1000, 2);
    sgl_plan_single(bytes);
    sgl_run(2, pln_pkg::OPC_NVM_COMPARE, nsid, 1000, 2, PsdtSglBuffer);
    sgl_plan_single(bytes);
    sgl_run(2, pln_pkg::OPC_NVM_COMPARE, nsid, 1000, 2, PsdtSglDesc);
  end
  wait_idle();
endtask

// WRAPS OF LARGE QUEUES
// Admin and I/O queues of 128 entries, each wrapped twice.
task automatic test_wrap_large();
  int unsigned key;
  int unsigned status;
  int unsigned dw0;
  bring_up(128);
  set_namespace(1, 4096, 0, 0, 0, 0, 0);
  for (int unsigned i = 0; i < 260; i++) begin
    sqe_t sqe;
    sqe_init(sqe, pln_pkg::OPC_ADM_GET_FEAT, 0);
    sqe[10] = pln_pkg::FID_ARBITRATION;
    submit(0, sqe, key);
  end
  wait_idle();

  create_pair(1, 128);
  media_fill(1, 0, 64);
  for (int unsigned i = 0; i < 260; i++) io_command(1, pln_pkg::OPC_NVM_READ, 1, i % 64, 1, key);
  wait_idle();
  get_feature(pln_pkg::FID_ARBITRATION, 0, status, dw0);
endtask

// MSI-X WITH BOTH MASKS AND WITH MSI-X DISABLED
task automatic expect_messages(int unsigned vector, int unsigned sent_before, int unsigned expected,
                               string when);
  if (u_msix.count[vector] != sent_before + expected)
    tb_fail($sformatf(
            "%s: %0d messages, expected %0d", when, u_msix.count[vector] - sent_before, expected));
endtask

task automatic test_msix_states();
  int unsigned key;
  int unsigned vector;
  int unsigned sent_before;
  bring_up();
  set_namespace(1, 4096, 0, 0, 0, 0, 0);
  create_pair(1, 16);
  vector = cq_vector[1];
  media_fill(1, 0, 64);

  // vector and function mask together
  sent_before = u_msix.count[vector];
  msix_mask(vector, 1);
  cfg_msix_fmask <= 1'b1;
  wait_cycles(5);
  for (int unsigned i = 0; i < 3; i++) io_command(1, pln_pkg::OPC_NVM_READ, 1, i, 1, key);
  wait_idle();
  wait_cycles(100);
  expect_messages(vector, sent_before, 0, "both masks set");
  expect_pba(vector, 1, "both masks set");
  cfg_msix_fmask <= 1'b0;
  wait_cycles(200);
  expect_messages(vector, sent_before, 0, "function mask cleared, vector still masked");
  msix_mask(vector, 0);
  wait_cycles(200);
  expect_messages(vector, sent_before, 1, "both masks cleared");
  expect_pba(vector, 0, "both masks cleared");

  // MSI-X disabled, alone and with the vector masked
  sent_before = u_msix.count[vector];
  cfg_msix_en <= 1'b0;
  wait_cycles(5);
  for (int unsigned i = 0; i < 2; i++) io_command(1, pln_pkg::OPC_NVM_READ, 1, 10 + i, 1, key);
  wait_idle();
  msix_mask(vector, 1);
  io_command(1, pln_pkg::OPC_NVM_READ, 1, 20, 1, key);
  wait_idle();
  wait_cycles(100);
  expect_messages(vector, sent_before, 0, "MSI-X disabled");
  msix_mask(vector, 0);
  wait_cycles(200);
  expect_messages(vector, sent_before, 0, "MSI-X disabled, vector unmasked");
  cfg_msix_en <= 1'b1;
  wait_cycles(200);
  expect_messages(vector, sent_before, 1, "MSI-X enabled again");

  for (int unsigned i = 0; i < 8; i++) io_command(1, pln_pkg::OPC_NVM_READ, 1, 30 + i, 2, key);
  wait_idle();
endtask

// FIRMWARE STATUS ON THE ADMIN QUEUE
// The controller never aborts an admin command, so Command Abort Requested
// reaches the admin CQ only when firmware completes a forwarded command with
// it. The CQE must carry the status that firmware wrote.
task automatic test_admin_fw_abort();
  int unsigned key;
  int unsigned status;
  int unsigned dw0;
  fw_cmd_t     command;
  sqe_t        sqe;
  bring_up();
  fw_hold = 1;
  sqe_init(sqe, 'hC1, 0);
  submit(0, sqe, key);
  mbox_wait_held(1, "for the vendor command");
  command = fw_held.pop_front();
  cmds[key].expect_status = StAbortRequested;
  cmds[key].alt_status = -1;
  cmds[key].expect_dw0 = 0;
  fw_lock();
  fw_finish(command, StAbortRequested, 0);
  fw_unlock();
  fw_hold = 0;
  err_wait_done(key, 5000, "vendor command completed by firmware");

  get_feature(pln_pkg::FID_ARBITRATION, 0, status, dw0);
  if (status != StSuccess) tb_fail("Get Features failed after the firmware completion");
  sqe_init(sqe, 'hC1, 0);
  submit(0, sqe, key);
  wait_idle();
endtask
