// Resets in mid-traffic. Commands in flight at a reset get no completion and
// leave their buffers and blocks undefined, so the scoreboard forgets them and
// the traffic after the reset uses new buffers and blocks.
task automatic forget_outstanding();
  cmds.delete();
  outstanding = 0;
  check_pages.delete();
  media_check_ns.delete();
  media_check_lba.delete();
  media_check_count.delete();
  pm_host_clear_dontcare();
  pm_media_clear_dontcare();
  // a message for a CQE written just before the reset may be dropped with it
  u_mem.cqe_write_count.delete();
  u_mem.cqe_write_cycle.delete();
  u_mem.cqe_resp_cycle.delete();
endtask

task automatic start_traffic(int unsigned queues, int unsigned count, longint unsigned lba_base);
  for (int unsigned i = 0; i < count; i++) begin
    int unsigned key;
    longint unsigned lba;
    lba = lba_base + 8 * i;
    media_fill(1, lba, 8);
    io_command(1 + i % queues, (i % 3 == 0) ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_READ, 1,
               lba, host_rng.range(1, 8), key);
  end
endtask

task automatic after_reset_traffic(int unsigned queues);
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 32);
  start_traffic(queues, 40, 1 << 19);
  wait_idle();
endtask

// CC.EN cleared with as many commands in flight as the build allows.
localparam int unsigned ResetStopCycles = 8;
localparam int unsigned ResetInFlight = (NumIoCtx < 200) ? NumIoCtx : 200;

// The backend holds every status, so a command whose descriptor was accepted
// keeps its context until the reset. Fetched entries minus CQEs would also
// count entries that wait for a context, so the count is taken on be_desc.
task automatic test_cc_reset_traffic();
  int unsigned queues;
  int unsigned cc;
  int unsigned csts;
  int unsigned waited;
  int unsigned in_flight;
  longint unsigned quiet;
  bring_up();
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  queues = (NumIoq < 4) ? NumIoq : 4;
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 64);
  u_be.status_hold = 1;
  start_traffic(queues, ResetInFlight + 16, 0);
  waited = 0;
  while (u_be.active_count() < ResetInFlight && waited < 200_000) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(host_rng.range(0, 100));

  // With every status held the count can only grow until the write is taken.
  reg_read(RegCc, cc);
  u_be.abort_seen = 0;
  in_flight = u_be.active_count();
  reg_write(RegCc, cc & ~32'h1);
  // Writes and messages may still start up to ResetStopCycles after the CC
  // write is taken.
  quiet = u_bar.cycle - u_bar.w_accept_cycle;
  u_mem.quiet_cycle = u_mem.cycle - quiet + ResetStopCycles;
  u_msix.quiet_cycle = u_msix.cycle - quiet + ResetStopCycles;
  $display("tb: %0d commands hold a context at the reset (descriptors minus statuses)", in_flight);
  if (in_flight < ResetInFlight)
    tb_fail($sformatf(
            "%0d commands in flight at the reset, expected at least %0d", in_flight, ResetInFlight
            ));
  waited = 0;
  do begin
    reg_read(RegCsts, csts);
    waited++;
  end while (csts[0] && waited < 5000);
  if (csts[0]) tb_fail("CSTS.RDY still set after CC.EN cleared");
  if (!u_be.abort_seen) tb_fail("no backend abort during the controller reset");
  u_be.status_hold = 0;
  foreach (cq_live[q]) begin
    cq_live[q] = 0;
    sq_live[q] = 0;
  end
  u_mem.quiet_cycle  = '1;
  u_msix.quiet_cycle = '1;
  forget_outstanding();
  pm_controller_reset();
  controller_enable(16, 16);
  fork
    cq_reaper(0);
  join_none
  after_reset_traffic(queues);
endtask

// rst_n alone in mid-traffic, the peers keep running, and the first access
// comes in the first cycle after the reset.
task automatic test_block_reset();
  int unsigned queues;
  int unsigned value;
  bring_up();
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  queues = (NumIoq < 4) ? NumIoq : 4;
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 64);
  start_traffic(queues, 60, 0);
  wait_cycles(host_rng.range(100, 600));

  // no BAR or firmware access may be in flight across the reset
  u_bar.lock();
  u_fw.lock();
  u_be.abort_seen = 0;
  u_bar.delay_percent = 0;
  @(posedge clk);
  rst_n <= 1'b0;
  wait_cycles(host_rng.range(2, 20));
  rst_n <= 1'b1;

  // A CQE taken before rst_n fell may still land in the cycle after, so the
  // queues are forgotten only now.
  foreach (cq_live[q]) begin
    cq_live[q] = 0;
    sq_live[q] = 0;
  end
  u_bar.busy = 0;
  u_fw.busy  = 0;
  reg_read(RegCsts, value);
  if (value != 0) tb_fail($sformatf("CSTS %h right after the reset", value));
  u_bar.delay_percent = 30;
  fw_write('h00C, 32'h2);
  $display("tb: %0d commands in flight at the reset", outstanding);
  forget_outstanding();

  // namespaces and the MSI-X table are lost with the block
  pm_reset();
  pm_config(NumIoq, NumIoCtx, NumVec, NumNs);
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  foreach (u_msix.table_mask[v]) u_msix.table_mask[v] = 1;
  msix_program(0);
  controller_enable(16, 16);
  if (!u_be.abort_seen) tb_fail("no backend abort after the reset");
  fork
    cq_reaper(0);
  join_none
  after_reset_traffic(queues);
endtask

// Shutdown notification under traffic: commands already fetched finish, a
// flush-all goes to the backend and SHST reaches 10b.
task automatic test_shutdown();
  int unsigned queues;
  int unsigned cc;
  int unsigned csts;
  int unsigned flushes;
  bring_up();
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  queues = (NumIoq < 4) ? NumIoq : 4;
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 32);
  start_traffic(queues, 40, 0);
  wait_cycles(host_rng.range(50, 300));
  flushes = u_be.desc_count[5];
  reg_read(RegCc, cc);
  reg_write(RegCc, (cc & ~(32'h3 << 14)) | (32'h1 << 14));
  for (int i = 0; i < 2000; i++) begin
    reg_read(RegCsts, csts);
    if (csts[3:2] == 2'b10) break;
    if (csts[3:2] != 2'b01) tb_fail($sformatf("CSTS.SHST %b during the shutdown", csts[3:2]));
    wait_cycles(20);
  end
  if (csts[3:2] != 2'b10)
    tb_fail($sformatf("CSTS.SHST %b, the shutdown did not finish", csts[3:2]));
  if (u_be.desc_count[5] != flushes + 1)
    tb_fail($sformatf("%0d flush-all descriptors, expected 1", u_be.desc_count[5] - flushes));

  // every command fetched before the shutdown completed, and the rest never will
  wait_cycles(500);
  foreach (cmds[k]) begin
    if (!cmds[k].done && cmds[k].seq < sq_seq_head[cmds[k].sqid])
      tb_fail($sformatf("SQ %0d CID %0h was fetched and did not complete", cmds[k].sqid, cmds[k].cid
              ));
  end
  $display("tb: %0d commands not fetched at the shutdown", outstanding);

  reg_write(RegCc, cc & ~(32'h3 << 14));
  reg_read(RegCsts, csts);
  if (csts[3:2] != 2'b00) tb_fail($sformatf("CSTS.SHST %b after CC.SHN 00b", csts[3:2]));
  controller_disable();
  forget_outstanding();
  controller_enable(16, 16);
  fork
    cq_reaper(0);
  join_none
  after_reset_traffic(queues);
endtask

// SQ 1 holds unfetched entries behind a full CQ when its Delete arrives, and
// the shutdown then fails the Delete with Command Sequence Error.
task automatic test_shutdown_delete_sq();
  int unsigned status;
  int unsigned key;
  int unsigned delete_key;
  int unsigned cc;
  int unsigned csts;
  int unsigned flushes;
  int unsigned admin_posted;
  int unsigned io_keys[$];
  sqe_t        sqe;
  bring_up();
  set_namespace(1, 1 << 16, 0, 0, 0, 0, 0);
  msix_program(1);
  create_cq(1, 4, 1, 1, status);
  create_sq(1, 32, 1, 0, status);
  cq_hold[1] = 1;

  // Three reads fill the CQ, and the ten flushes behind them cannot be
  // fetched. They are flushes because the model executes every command at
  // submission, and these never run.
  for (int unsigned i = 0; i < 13; i++) begin
    if (i < 3) begin
      media_fill(1, 8 * i, 1);
      io_command(1, pln_pkg::OPC_NVM_READ, 1, 8 * i, 1, key);
    end else begin
      io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key);
    end
    io_keys.push_back(key);
  end
  wait_cycles(3000);
  if (cq_posted[1] != 3)
    tb_fail($sformatf("%0d CQEs on CQ 1 of 4 entries, expected 3", cq_posted[1]));

  sqe_init(sqe, pln_pkg::OPC_ADM_DELETE_SQ, 0);
  sqe[10] = 1;
  submit(0, sqe, delete_key);
  // The specification gives Command Sequence Error without saying whether DNR is set.
  cmds[delete_key].expect_status = 'h00C;
  cmds[delete_key].alt_status = 'h400C;
  wait_cycles(2000);
  if (cmds[delete_key].done) tb_fail("Delete I/O SQ completed while its SQ could not drain");

  drain_cqe_log();
  admin_posted = cq_posted[0];
  flushes = u_be.desc_count[5];
  reg_read(RegCc, cc);
  reg_write(RegCc, (cc & ~(32'h3 << 14)) | (32'h1 << 14));
  for (int i = 0; i < 1000; i++) begin
    reg_read(RegCsts, csts);
    if (csts[3:2] == 2'b10) break;
    if (csts[3:2] != 2'b01) tb_fail($sformatf("CSTS.SHST %b during the shutdown", csts[3:2]));
    wait_cycles(20);
  end
  drain_cqe_log();
  if (csts[3:2] != 2'b10)
    tb_fail($sformatf("CSTS.SHST %b, the shutdown did not finish", csts[3:2]));
  if (cq_posted[0] != admin_posted + 1)
    tb_fail($sformatf(
            "%0d admin CQEs posted before SHST 10b, expected the Delete's",
            cq_posted[0] - admin_posted));
  if (u_be.desc_count[5] != flushes + 1)
    tb_fail($sformatf("%0d flush-all descriptors, expected 1", u_be.desc_count[5] - flushes));
  wait_cmd(delete_key);

  // The SQ stays, so freeing CQ room must not release its entries as aborted.
  cq_hold[1] = 0;
  reap(1);
  wait_cycles(3000);
  drain_cqe_log();
  if (cq_posted[1] != 3)
    tb_fail($sformatf("%0d CQEs on CQ 1 after the shutdown, expected 3", cq_posted[1]));
  foreach (io_keys[i]) begin
    if (i < 3 && !cmds[io_keys[i]].done) tb_fail($sformatf("read %0d did not complete", i));
    if (i >= 3 && cmds[io_keys[i]].done) tb_fail($sformatf("unfetched read %0d completed", i));
  end
  check_host_memory();
  check_media();

  reg_write(RegCc, cc & ~(32'h3 << 14));
  controller_disable();
  forget_outstanding();
  controller_enable(16, 16);
  fork
    cq_reaper(0);
  join_none
  after_reset_traffic(2);
endtask

// A BAR0 access that starts in each of the first cycles after rst_n rises.
// delay 0 raises the valid together with the reset release, when the block
// must not accept it yet.
task automatic first_access_after_rst_n(int unsigned delay);
  int unsigned value;
  int unsigned waited;
  u_bar.lock();
  u_fw.lock();
  @(posedge clk);
  rst_n <= 1'b0;
  wait_cycles(6);
  rst_n <= 1'b1;
  repeat (delay) @(posedge clk);
  case (delay)
    0: begin
      u_bar.read_now(RegCap, value, waited);
      if (value != 32'h1403_0FFF) tb_fail($sformatf("CAP low %h in the first access", value));
    end
    1: begin
      u_bar.read_now(RegVs, value, waited);
      if (value != 32'h0001_0300) tb_fail($sformatf("VS %h in the first access", value));
    end
    2: begin
      u_bar.write_now(RegAqa, 32'h000F_0007);
      u_bar.read_now(RegAqa, value, waited);
      if (value != 32'h000F_0007) tb_fail($sformatf("AQA %h after a first-cycle write", value));
    end
    default: begin
      u_fw.read_now('h000, value, waited);
      if (value != 32'h504C_4E01) tb_fail($sformatf("firmware ID %h in the first access", value));
      u_bar.read_now(RegCsts, value, waited);
      if (value != 0) tb_fail($sformatf("CSTS %h in the first access", value));
    end
  endcase
  $display("tb: access %0d cycles after the reset release accepted after %0d cycles", delay, waited
           );
  u_bar.busy = 0;
  u_fw.busy  = 0;
endtask

// New admin queues are placed while CC.EN is 0. Their SQ entries carry CID
// FFFFh, so an entry fetched before the host submits it is reported as a
// completion that is not outstanding.
task automatic new_admin_queues(int unsigned entries);
  sq_base[0] = alloc_pages((entries * 64 + 4095) / 4096);
  cq_base[0] = alloc_pages((entries * 16 + 4095) / 4096);
  for (int unsigned i = 0; i < entries; i++) begin
    fill_zero(sq_base[0] + 64 * i, 64);
    host_write32(sq_base[0] + 64 * i, 32'hFFFF_0000);
  end
  fill_zero(cq_base[0], entries * 16);
  reg_write(RegAqa, ((entries - 1) << 16) | (entries - 1));
  reg_write(RegAsq, sq_base[0][31:0]);
  reg_write(RegAsq + 4, sq_base[0][63:32]);
  reg_write(RegAcq, cq_base[0][31:0]);
  reg_write(RegAcq + 4, cq_base[0][63:32]);
endtask

// CC.EN cleared on a running controller. As soon as CSTS.RDY reads 0, the
// doorbells of the old queues are written (with doorbells 1) and CC.EN is set
// again. RDY must be back 20 cycles after the enable.
task automatic controller_reset_first_access(bit doorbells);
  int unsigned cc;
  int unsigned csts;
  int unsigned polls;
  reg_read(RegCc, cc);
  foreach (cq_live[q]) begin
    cq_live[q] = 0;
    sq_live[q] = 0;
  end
  reg_write(RegCc, cc & ~32'h1);
  new_admin_queues(16);
  u_bar.delay_percent = 0;
  polls = 0;
  do begin
    reg_read(RegCsts, csts);
    polls++;
  end while (csts[0] && polls < 5000);
  if (csts[0]) tb_fail("CSTS.RDY still set after CC.EN cleared");
  if (doorbells) begin
    reg_write(RegDoorbell, 4);
    reg_write(RegDoorbell + 8, 5);
    reg_write(RegDoorbell + 12, 3);
  end
  reg_write(RegCc, cc | 32'h1);
  wait_cycles(20);
  reg_read(RegCsts, csts);
  if (!csts[0] || csts[1])
    tb_fail($sformatf("CSTS %h 20 cycles after CC.EN set right after the reset", csts));
  polls = 0;
  while (!csts[0] && polls < 2000) begin
    reg_read(RegCsts, csts);
    polls++;
  end
  u_bar.delay_percent = 30;

  pm_controller_reset();
  pm_admin_queues(15, 15, sq_base[0], cq_base[0]);
  queue_state_init(0, 16, 0, 16, 0, 1);
  fork
    cq_reaper(0);
  join_none
  create_pair(1, 16);
  start_traffic(1, 20, 1 << 18);
  wait_idle();
endtask

task automatic test_reset_first_access();
  reset_all();
  pm_reset();
  pm_config(NumIoq, NumIoCtx, NumVec, NumNs);
  for (int unsigned delay = 0; delay < 4; delay++) first_access_after_rst_n(delay);

  fork
    firmware_loop();
  join_none
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  msix_program(0);
  controller_enable(16, 16);
  fork
    cq_reaper(0);
  join_none
  create_pair(1, 16);
  start_traffic(1, 20, 0);
  wait_idle();
  controller_reset_first_access(1);
  controller_reset_first_access(0);
endtask
