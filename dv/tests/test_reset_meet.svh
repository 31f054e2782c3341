localparam int unsigned MeetResetStop = 8;

// RESET MONITOR
// After reset_quiet_from, no fetch AR, host write AW or message AW may rise.
longint unsigned reset_quiet_from = '1;
int unsigned     reset_window = 0;  // starts within the 8 cycles after the write
longint unsigned reset_last_rise = 0;  // last start of any of the three
int unsigned     reset_fetches = 0;  // fetch ARs of any SQ
int unsigned     reset_writes = 0;  // host write AWs
int unsigned     reset_msgs = 0;  // message AWs
bit reset_ar_busy = 0, reset_aw_busy = 0, reset_msix_busy = 0;

function automatic void reset_start(string what);
  reset_last_rise = cycle;
  if (cycle + MeetResetStop > reset_quiet_from && cycle <= reset_quiet_from) reset_window++;
  if (cycle > reset_quiet_from)
    tb_fail($sformatf("%s %0d cycles after the write of CC.EN 0", what,
                      cycle - reset_quiet_from + MeetResetStop));
endfunction

always @(posedge clk) begin
  if (m_axi_arvalid && !reset_ar_busy && m_axi_arid[IdW-1-:2] == 2'd1) begin
    reset_fetches++;
    reset_start("fetch AR");
  end
  reset_ar_busy = m_axi_arvalid && !m_axi_arready;
  if (m_axi_awvalid && !reset_aw_busy) begin
    reset_writes++;
    reset_start($sformatf("AW id %h", m_axi_awid));
  end
  reset_aw_busy = m_axi_awvalid && !m_axi_awready;
  if (m_msix_awvalid && !reset_msix_busy) begin
    reset_msgs++;
    reset_start("message AW");
  end
  reset_msix_busy = m_msix_awvalid && !m_msix_awready;
end

// Waits for the next event of a kind: 0 fetch AR, 1 host write AW, 2 message AW.
task automatic reset_wait_event(int unsigned kind, int unsigned bound);
  int unsigned seen;
  seen = (kind == 0) ? reset_fetches : (kind == 1) ? reset_writes : reset_msgs;
  for (int unsigned i = 0; i < bound; i++) begin
    @(posedge clk);
    if (((kind == 0) ? reset_fetches : (kind == 1) ? reset_writes : reset_msgs) != seen) return;
  end
endtask

// New admin queues, enable at once and the admin reaper. RDY must be set
// 20 cycles after the write of CC.EN.
task automatic reset_enable_now(int unsigned cc);
  int unsigned csts;
  new_admin_queues(16);
  meet_write(RegCc, cc | 32'h1);
  wait_cycles(20);
  reg_read(RegCsts, csts);
  if (!csts[0] || csts[1]) tb_fail($sformatf("CSTS %h 20 cycles after CC.EN set", csts));
  for (int i = 0; i < 2000 && !csts[0]; i++) reg_read(RegCsts, csts);
  pm_controller_reset();
  pm_admin_queues(15, 15, sq_base[0], cq_base[0]);
  queue_state_init(0, 16, 0, 16, 0, 1);
  fork
    cq_reaper(0);
  join_none
endtask

// A new SQ must not be fetched before the host rings it, whatever its
// doorbell was written to before the reset.
task automatic reset_new_pair_quiet(int unsigned qid);
  create_pair(qid, 16);
  meet_fetch_rises.delete();
  meet_sq_tail = 0;
  meet_sq_line = 0;
  meet_sq = qid;
  wait_cycles(300);
  if (meet_fetch_rises.size() != 0) tb_fail($sformatf("SQ %0d fetched before its first doorbell", qid));
  meet_sq = 0;
endtask

// CC.EN CLEARED AGAINST WORK IN FLIGHT
// The write of CC.EN 0 is taken 0 to 3 cycles after a fetch AR, a host write
// AW or a message AW. No fetch, host write or message may start more than 8
// cycles after it. Doorbells of the old queues are written back to back
// until RDY falls, and must not act after the new enable.
task automatic test_reset_cc_sweep();
  int unsigned cc;
  int unsigned csts;
  int unsigned waited;
  int unsigned polls;
  int unsigned met;
  bring_up(16);
  met = 0;
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  reg_read(RegCc, cc);
  cc &= ~32'h1;

  for (int unsigned round = 0; round < 12; round++) begin
    int unsigned kind;
    kind = round % 3;
    for (int unsigned q = 1; q <= 2; q++) create_pair(q, 32);
    start_traffic(2, 40, 512 * round);
    wait_cycles(host_rng.range(100, 400));
    reset_wait_event(kind, 2000);
    wait_cycles(round / 3);

    u_be.abort_seen = 0;
    meet_write(RegCc, cc);
    reset_quiet_from = meet_bar_taken + MeetResetStop;
    if (meet_bar_taken <= reset_last_rise + MeetResetStop) met++;

    // old doorbells until RDY reads 0
    polls = 0;
    do begin
      int unsigned value;
      case (polls % 3)
        0: meet_write(RegDoorbell, 1 + polls % 15);
        1: meet_write(RegDoorbell + 8, 1 + polls % 31);
        default: meet_write(RegDoorbell + 12, 1 + polls % 31);
      endcase
      u_bar.lock();
      u_bar.read_now(RegCsts, csts, waited);
      u_bar.busy = 0;
      polls++;
    end while (csts[0] && polls < 3000);
    if (csts[0]) tb_fail("CSTS.RDY still set after CC.EN cleared");
    if (u_mem.outstanding_reads != 0 || u_mem.writes_pending() != 0)
      tb_fail($sformatf("%0d reads and %0d writes open when RDY fell", u_mem.outstanding_reads,
                        u_mem.writes_pending()));
    if (!u_be.abort_seen) tb_fail("no backend abort during the controller reset");
    foreach (cq_live[q]) begin
      cq_live[q] = 0;
      sq_live[q] = 0;
    end
    $display("tb: round %0d, event kind %0d: %0d commands in flight, %0d doorbells in the reset",
             round, kind, outstanding, polls);
    reset_quiet_from = '1;
    forget_outstanding();

    reset_enable_now(cc);
    reset_new_pair_quiet(1);
    create_pair(2, 32);
    start_traffic(2, 10, (1 << 18) + 512 * round);
    wait_idle();
    if (round != 11) begin
      controller_disable();
      forget_outstanding();
      reset_enable_now(cc);
    end
  end
  $display("tb: %0d of 12 writes of CC.EN 0 within 8 cycles of a start, %0d starts after them",
           met, reset_window);
  if (met < 6) tb_fail($sformatf("only %0d writes of CC.EN 0 met a start", met));
endtask

// RST_N WITH THE PEERS' ANSWERS HELD
// rst_n falls in mid-traffic and CC.EN 1 is written in the first cycles
// after it, while the bridge, the MSI-X path and the backend hold their
// acknowledgements. RDY must stay 0 and CC must read back as written until
// all three have answered, and rise within 620 cycles of the last one.
// Doorbells written meanwhile must not fetch the new admin entries, whose
// CID FFFFh no command uses.
localparam int unsigned MeetEnableBound = 620;

task automatic test_reset_rst_hold();
  int unsigned value;
  int unsigned waited;
  longint unsigned released;
  int unsigned order[$];
  bring_up();
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  for (int unsigned q = 1; q <= 2; q++) create_pair(q, 32);
  start_traffic(2, 40, 0);
  wait_cycles(host_rng.range(100, 400));

  u_bar.lock();
  u_fw.lock();
  u_mem.flush_hold = 1;
  u_msix.flush_hold = 1;
  u_be.abort_hold = 1;
  u_be.abort_seen = 0;
  @(posedge clk);
  rst_n <= 1'b0;
  wait_cycles(host_rng.range(2, 10));
  rst_n <= 1'b1;

  // A CQE taken before rst_n fell may still land in the cycle after, so the
  // queues are forgotten only now.
  foreach (cq_live[q]) begin
    cq_live[q] = 0;
    sq_live[q] = 0;
  end

  // admin queues and the enable, starting in the first cycle after the reset
  sq_base[0] = alloc_pages(1);
  cq_base[0] = alloc_pages(1);
  fill_zero(cq_base[0], 16 * 16);
  for (int unsigned i = 0; i < 16; i++) begin
    fill_zero(sq_base[0] + 64 * i, 64);
    host_write32(sq_base[0] + 64 * i, 32'hFFFF_0000);
  end
  u_bar.write_now(RegAqa, (15 << 16) | 15);
  u_bar.write_now(RegAsq, sq_base[0][31:0]);
  u_bar.write_now(RegAsq + 4, sq_base[0][63:32]);
  u_bar.write_now(RegAcq, cq_base[0][31:0]);
  u_bar.write_now(RegAcq + 4, cq_base[0][63:32]);
  u_bar.write_now(RegCc, (4 << 20) | (6 << 16) | 1);

  // doorbells while RDY is 0 are ignored
  u_bar.write_now(RegDoorbell, 3);
  u_bar.write_now(RegDoorbell + 8, 2);
  u_bar.busy = 0;
  u_fw.busy  = 0;
  $display("tb: %0d commands in flight at the reset", outstanding);
  forget_outstanding();

  order = '{0, 1, 2};
  order.shuffle();
  for (int unsigned peer = 0; peer < 3; peer++) begin
    for (int unsigned i = 0; i < 20; i++) begin
      reg_read(RegCsts, value);
      if (value[0]) tb_fail($sformatf("CSTS.RDY set with %0d of 3 peers answered", peer));
      wait_cycles(10);
    end
    reg_read(RegCc, value);
    if (value != ((4 << 20) | (6 << 16) | 1)) tb_fail($sformatf("CC %h while the peers are held", value));
    case (order[peer])
      0: u_mem.flush_hold = 0;
      1: u_msix.flush_hold = 0;
      default: u_be.abort_hold = 0;
    endcase
  end
  released = cycle;
  do reg_read(RegCsts, value); while (!value[0] && cycle < released + 3000);
  if (!value[0]) tb_fail("CSTS.RDY not set after the peers answered");
  else if (cycle > released + MeetEnableBound)
    tb_fail($sformatf("CSTS.RDY set %0d cycles after the last peer answered", cycle - released));
  if (!u_be.abort_seen) tb_fail("no backend abort after the reset");

  // namespaces and the MSI-X table are lost with the block
  pm_reset();
  pm_config(NumIoq, NumIoCtx, NumVec, NumNs);
  pm_admin_queues(15, 15, sq_base[0], cq_base[0]);
  queue_state_init(0, 16, 0, 16, 0, 1);
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  fw_write('h00C, 32'h2);
  foreach (u_msix.table_mask[v]) u_msix.table_mask[v] = 1;
  msix_program(0);
  fork
    cq_reaper(0);
  join_none
  after_reset_traffic(2);
endtask

// SHUTDOWN ON AN IDLE CONTROLLER
// SHST goes 01b then 10b with one flush-all. A doorbell written as soon as
// SHST reads 10b, and again after SHN 00b, must not start a fetch. A
// controller reset then brings the queues back.
task automatic test_reset_shutdown_idle();
  int unsigned key;
  int unsigned cc;
  int unsigned csts;
  int unsigned waited;
  int unsigned flushes;
  bring_up();
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  create_pair(1, 16);
  start_traffic(1, 10, 0);
  wait_idle();
  wait_cycles(200);

  flushes = u_be.desc_count[5];
  reg_read(RegCc, cc);
  meet_write(RegCc, (cc & ~(32'h3 << 14)) | (32'h1 << 14));
  u_bar.lock();
  for (int i = 0; i < 5000; i++) begin
    u_bar.read_now(RegCsts, csts, waited);
    if (csts[3:2] == 2'b10) break;
    if (csts[3:2] != 2'b01) tb_fail($sformatf("CSTS.SHST %b during the shutdown", csts[3:2]));
  end
  u_bar.busy = 0;
  if (csts[3:2] != 2'b10) tb_fail($sformatf("CSTS.SHST %b, the shutdown did not finish", csts[3:2]));
  if (u_be.desc_count[5] != flushes + 1)
    tb_fail($sformatf("%0d flush-all descriptors, expected 1", u_be.desc_count[5] - flushes));

  // doorbells right after the shutdown and after SHN 00b
  meet_fetch_rises.delete();
  meet_sq_tail = sq_tail[1];
  meet_sq_line = sq_tail[1] * 4;
  meet_sq = 1;
  io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key, .ring(0));
  meet_write(RegDoorbell + 8, sq_tail[1]);
  wait_cycles(1000);
  meet_write(RegCc, cc & ~(32'h3 << 14));
  reg_read(RegCsts, csts);
  if (csts[3:2] != 2'b00) tb_fail($sformatf("CSTS.SHST %b after CC.SHN 00b", csts[3:2]));
  io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key, .ring(0));
  meet_write(RegDoorbell + 8, sq_tail[1]);
  wait_cycles(1000);
  if (meet_fetch_rises.size() != 0)
    tb_fail($sformatf("%0d fetches of SQ 1 after the shutdown", meet_fetch_rises.size()));
  meet_sq = 0;
  if (outstanding != 2) tb_fail($sformatf("%0d commands completed after the shutdown", 2 - outstanding));

  controller_disable();
  forget_outstanding();
  controller_enable(16, 16);
  fork
    cq_reaper(0);
  join_none
  after_reset_traffic(2);
endtask
