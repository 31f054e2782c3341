// Register reset values, read back and the first access after reset.
task automatic expect_reg(int unsigned addr, int unsigned expected, string name);
  int unsigned value;
  reg_read(addr, value);
  if (value != expected) tb_fail($sformatf("%s reads %h, expected %h", name, value, expected));
endtask

task automatic expect_fw(int unsigned addr, int unsigned expected, string name);
  int unsigned value;
  fw_read(addr, value);
  if (value != expected)
    tb_fail($sformatf("firmware %s reads %h, expected %h", name, value, expected));
endtask

task automatic test_reg_reset();
  int unsigned value;
  reset_all();
  pm_reset();
  // first cycle after reset
  expect_reg(RegCap, 32'h1403_0FFF, "CAP low");
  expect_reg(RegCap + 4, 32'h0000_0020, "CAP high");
  expect_reg(RegVs, 32'h0001_0300, "VS");
  expect_reg(RegIntms, 0, "INTMS");
  expect_reg(RegIntmc, 0, "INTMC");
  expect_reg(RegCc, 0, "CC");
  expect_reg(RegCsts, 0, "CSTS");
  expect_reg(RegNssr, 0, "NSSR");
  expect_reg(RegAqa, 0, "AQA");
  expect_reg(RegAsq, 0, "ASQ low");
  expect_reg(RegAsq + 4, 0, "ASQ high");
  expect_reg(RegAcq, 0, "ACQ low");
  expect_reg(RegAcq + 4, 0, "ACQ high");
  expect_reg('h040, 0, "offset 040h");
  expect_reg('h1000, 0, "SQ 0 tail doorbell");
  expect_reg('h1004, 0, "CQ 0 head doorbell");
  expect_reg('h1500, 0, "offset 1500h");
  expect_reg(RegMsixPba, 0, "PBA");
  for (int unsigned v = 0; v < NumVec; v += (NumVec > 9 ? 16 : 1)) begin
    expect_reg(RegMsixTable + 16 * v, 0, "MSI-X address low");
    expect_reg(RegMsixTable + 16 * v + 4, 0, "MSI-X address high");
    expect_reg(RegMsixTable + 16 * v + 8, 0, "MSI-X data");
    expect_reg(RegMsixTable + 16 * v + 12, 1, "MSI-X vector control");
  end
  expect_fw('h000, 32'h504C_4E01, "ID");
  expect_fw('h004, (NumVec << 16) | (NumNs << 8) | NumIoq, "CFG");
  for (int unsigned n = 0; n < NumNs; n++) expect_fw('h108 + 16 * n, 0, "NS FMT");
  expect_reg(RegCsts, 0, "CSTS");
  value = 0;
endtask

task automatic test_reg_access();
  bit [1:0] resp;
  reset_all();
  pm_reset();
  reg_write(RegAqa, 32'hFFFF_FFFF);
  expect_reg(RegAqa, 32'h0FFF_0FFF, "AQA");
  reg_write(RegAsq, 32'hFFFF_FFFF);
  reg_write(RegAsq + 4, 32'h89AB_CDEF);
  expect_reg(RegAsq, 32'hFFFF_F000, "ASQ low");
  expect_reg(RegAsq + 4, 32'h89AB_CDEF, "ASQ high");
  reg_write(RegAcq + 4, 32'h0123_4567);
  reg_write(RegAcq, 32'h1234_5678);
  expect_reg(RegAcq, 32'h1234_5000, "ACQ low");
  expect_reg(RegAcq + 4, 32'h0123_4567, "ACQ high");

  // byte enables
  u_bar.write(RegAqa, 32'h0000_0123, 4'b0001, resp);
  expect_reg(RegAqa, 32'h0FFF_0F23, "AQA after a byte write");
  u_bar.write(RegAqa, 32'h0ABC_0000, 4'b1100, resp);
  expect_reg(RegAqa, 32'h0ABC_0F23, "AQA after a halfword write");

  // read-only and ignored offsets
  reg_write(RegIntms, 32'hFFFF_FFFF);
  reg_write(RegIntmc, 32'hFFFF_FFFF);
  reg_write(RegNssr, 32'h4E56_4D65);
  reg_write(RegCsts, 32'hFFFF_FFFF);
  reg_write(RegCap, 32'hFFFF_FFFF);
  reg_write(RegVs, 32'hFFFF_FFFF);
  expect_reg(RegIntms, 0, "INTMS");
  expect_reg(RegIntmc, 0, "INTMC");
  expect_reg(RegNssr, 0, "NSSR");
  expect_reg(RegCsts, 0, "CSTS");
  expect_reg(RegCap, 32'h1403_0FFF, "CAP low");
  expect_reg(RegVs, 32'h0001_0300, "VS");

  // CC fields are stored while disabled
  reg_write(RegCc, (4 << 20) | (6 << 16));
  expect_reg(RegCc, (4 << 20) | (6 << 16), "CC");
  expect_reg(RegCsts, 0, "CSTS");

  // MSI-X table read back
  msix_program(1, 1);
  expect_reg(RegMsixTable + 16 + 8, u_msix.table_data[1], "MSI-X data");
  expect_reg(RegMsixTable + 16, u_msix.table_addr[1][31:0], "MSI-X address low");
  expect_reg(RegMsixTable + 16 + 12, 1, "MSI-X vector control");

  // a doorbell while disabled is ignored
  reg_write(RegDoorbell, 1);
  wait_cycles(50);
  if (u_mem.read_bytes != 0) tb_fail("host memory read while the controller is disabled");
endtask

task automatic test_enable_disable();
  int unsigned key;
  int unsigned csts;
  bring_up();
  set_namespace(1, 1024, 0, 0, 0, 0, 0);
  create_pair(1, 16);
  media_fill(1, 0, 8);
  io_command(1, pln_pkg::OPC_NVM_READ, 1, 0, 8, key);
  wait_cmd(key);
  wait_idle();
  controller_disable();
  expect_reg(RegCsts, 0, "CSTS after disable");

  // enable again with new admin queues
  cmds.delete();
  controller_enable(8, 8);
  cq_live[0] = 1;
  fork
    cq_reaper(0);
  join_none
  create_pair(2, 8);
  media_fill(1, 64, 4);
  io_command(2, pln_pkg::OPC_NVM_READ, 1, 64, 4, key);
  wait_cmd(key);
  wait_idle();

  // an unsupported memory page size is a fatal status
  controller_disable();
  reg_write(RegCc, (4 << 20) | (6 << 16) | (1 << 7) | 1);
  wait_cycles(100);
  reg_read(RegCsts, csts);
  if (csts[0] || !csts[1]) tb_fail($sformatf("CC.MPS 1: CSTS %h, expected CFS and not RDY", csts));
  reg_write(RegCc, 0);
  for (int i = 0; i < 100 && csts[1:0] != 0; i++) begin
    wait_cycles(20);
    reg_read(RegCsts, csts);
  end
  if (csts[1:0] != 0) tb_fail($sformatf("CSTS %h after clearing CC.EN", csts));
endtask
