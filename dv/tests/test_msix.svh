// Vector mask, function mask, PBA and delivery on unmask.
task automatic expect_pba(int unsigned vector, bit expected, string when);
  int unsigned pba;
  reg_read(RegMsixPba + 4 * (vector / 32), pba);
  if (pba[vector%32] != expected)
    tb_fail($sformatf("%s: PBA bit %0d is %0d, expected %0d", when, vector, pba[vector%32], expected
            ));
endtask

task automatic test_msix();
  int unsigned key;
  int unsigned vector;
  int unsigned sent_before;
  bring_up();
  set_namespace(1, 4096, 0, 0, 0, 0, 0);
  create_pair(1, 16);
  vector = cq_vector[1];
  media_fill(1, 0, 64);

  // vector mask: completions arrive by polling, no message, PBA set
  msix_mask(vector, 1);
  sent_before = u_msix.count[vector];
  for (int unsigned i = 0; i < 3; i++) io_command(1, pln_pkg::OPC_NVM_READ, 1, i, 1, key);
  wait_idle();
  wait_cycles(100);
  if (u_msix.count[vector] != sent_before) tb_fail("message sent on a masked vector");
  expect_pba(vector, 1, "masked vector after completions");

  // unmask: exactly one message for the pending events
  msix_mask(vector, 0);
  wait_cycles(200);
  if (u_msix.count[vector] != sent_before + 1)
    tb_fail($sformatf("%0d messages after unmask, expected 1", u_msix.count[vector] - sent_before));
  expect_pba(vector, 0, "after unmask");

  // function mask
  sent_before = u_msix.count[vector];
  cfg_msix_fmask <= 1'b1;
  wait_cycles(5);
  for (int unsigned i = 0; i < 2; i++) io_command(1, pln_pkg::OPC_NVM_READ, 1, 10 + i, 1, key);
  wait_idle();
  wait_cycles(100);
  if (u_msix.count[vector] != sent_before) tb_fail("message sent under function mask");
  expect_pba(vector, 1, "function mask after completions");
  cfg_msix_fmask <= 1'b0;
  wait_cycles(200);
  if (u_msix.count[vector] != sent_before + 1)
    tb_fail($sformatf(
            "%0d messages after the function mask cleared, expected 1",
            u_msix.count[vector] - sent_before
            ));
  expect_pba(vector, 0, "after the function mask cleared");

  // the admin vector masked, then a new address and data while pending
  sent_before = u_msix.count[0];
  msix_mask(0, 1);
  begin
    int unsigned status;
    int unsigned dw0;
    get_feature(pln_pkg::FID_ARBITRATION, 0, status, dw0);
  end
  expect_pba(0, 1, "masked admin vector");
  u_msix.table_data[0] = 32'h0006_0000;
  reg_write(RegMsixTable + 8, 32'h0006_0000);
  msix_mask(0, 0);
  wait_cycles(200);
  if (u_msix.count[0] != sent_before + 1) tb_fail("no message after the admin vector was unmasked");

  // traffic with interrupts only
  for (int unsigned i = 0; i < 20; i++) io_command(1, pln_pkg::OPC_NVM_READ, 1, 20 + i, 2, key);
  wait_idle();
endtask

// The MSI-X window past the last table entry and past the last PBA dword
// reads 0 and ignores writes, and neither access reaches a real entry.
task automatic test_msix_window_edges();
  int unsigned pba_words;
  int unsigned last;
  int unsigned offsets[$];
  reset_all();
  pm_reset();
  pba_words = (NumVec + 31) / 32;
  last = RegMsixTable + 16 * (NumVec - 1);
  reg_write(last, 32'hCAFE_0010);
  reg_write(last + 4, 32'h0000_0123);
  reg_write(last + 8, 32'h0BAD_F00D);

  offsets = '{
      RegMsixTable + 16 * NumVec,
      RegMsixTable + 16 * NumVec + 4,
      RegMsixTable + 16 * NumVec + 8,
      RegMsixTable + 16 * NumVec + 12,
      'h2FFC,
      RegMsixPba + 4 * pba_words,
      'h3FFC
  };
  foreach (offsets[i]) begin
    reg_write(offsets[i], 32'hFFFF_FFFF);
    expect_reg(offsets[i], 0, $sformatf("MSI-X window offset %h", offsets[i]));
  end

  expect_reg(last, 32'hCAFE_0010, "last MSI-X address low");
  expect_reg(last + 4, 32'h0000_0123, "last MSI-X address high");
  expect_reg(last + 8, 32'h0BAD_F00D, "last MSI-X data");
  expect_reg(last + 12, 1, "last MSI-X vector control");
  for (int unsigned w = 0; w < pba_words; w++) expect_reg(RegMsixPba + 4 * w, 0, "PBA");
endtask
