// CC.EN 1 WRITTEN DURING A CONTROLLER RESET
localparam int unsigned EnableHoldCycles = 1200;
localparam int unsigned EnableResetBound = 1000;  // idle reset without the peers' answers
localparam int unsigned EnableRdyBound = 20;

longint unsigned enable_ack_rise;
logic enable_ack_q = 1'b0;

always @(posedge clk) begin
  if (be_abort_ack && !enable_ack_q) enable_ack_rise = cycle;
  enable_ack_q <= be_abort_ack;
end

task automatic reset_enable_round(int unsigned cc, int unsigned offset, output bit during);
  int unsigned     csts;
  int unsigned     value;
  int unsigned     waited;
  longint unsigned cleared;
  longint unsigned enabled;
  longint unsigned bound;

  // The admin registers take effect at the next enable, so they are written first.
  new_admin_queues(16);
  u_be.abort_seen = 0;
  u_be.abort_hold = 1;
  enable_ack_rise = '1;
  foreach (cq_live[q]) begin
    cq_live[q] = 0;
    sq_live[q] = 0;
  end
  meet_write(RegCc, cc & ~32'h1);
  cleared = meet_bar_taken;

  fork
    begin
      wait_cycles(EnableHoldCycles);
      u_be.abort_hold = 0;
    end
    begin
      u_bar.lock();
      csts = 1;
      if (offset != 0) begin
        while (cycle + 4 < cleared + offset) @(posedge clk);
        u_bar.read_now(RegCsts, csts, waited);
      end
      u_bar.write_now(RegCc, cc | 32'h1);
      enabled = meet_bar_taken;
      u_bar.read_now(RegCc, value, waited);
      u_bar.busy = 0;
      during = csts[0] || enable_ack_rise == '1 || enabled <= enable_ack_rise;
      if (value != (cc | 32'h1))
        tb_fail($sformatf("CC %h right after CC.EN 1, expected %h", value, cc | 32'h1));
    end
  join

  // RDY stays 1 until the reset ends and rises again soon after, so it is
  // read once, at the latest cycle the enable may take.
  while (enable_ack_rise == '1 && cycle < cleared + EnableHoldCycles + 10_000) @(posedge clk);
  if (!u_be.abort_seen || enable_ack_rise == '1)
    tb_fail("no backend abort during the controller reset");
  bound = enable_ack_rise + EnableResetBound + EnableRdyBound;
  if (enabled + EnableRdyBound > bound) bound = enabled + EnableRdyBound;
  while (cycle < bound) @(posedge clk);
  reg_read(RegCsts, csts);
  if (!csts[0] || csts[1])
    tb_fail($sformatf(
            "CSTS %h %0d cycles after the acknowledgement, CC.EN 1 written %0d cycles after CC.EN 0",
            csts,
            cycle - enable_ack_rise,
            enabled - cleared
            ));
  $display("tb: CC.EN 1 taken %0d cycles after CC.EN 0, acknowledgement after %0d%s",
           enabled - cleared, enable_ack_rise - cleared, during ? ", during the reset" : "");

  // The new admin queues serve, and I/O queue 1 is created again, so the reset took place.
  pm_controller_reset();
  pm_admin_queues(15, 15, sq_base[0], cq_base[0]);
  queue_state_init(0, 16, 0, 16, 0, 1);
  fork
    cq_reaper(0);
  join_none
  create_pair(1, 16);
  start_traffic(1, 4, (1 << 18) + 64 * offset);
  wait_idle();
endtask

// The backend holds its abort acknowledgement, so the reset cannot end before
// the release. The write of CC.EN 1 is swept from right behind the write of
// CC.EN 0, through the hold and the release, to the clearing of the units.
// It must read back at once and be acted on when the reset ends.
task automatic test_reset_enable_early();
  int unsigned cc;
  int unsigned offsets[$];
  int unsigned count;
  bit          during;
  bring_up(16);
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  create_pair(1, 16);
  start_traffic(1, 8, 0);
  wait_idle();
  reg_read(RegCc, cc);

  offsets = '{
      0,
      6,
      12,
      40,
      300,
      EnableHoldCycles - 10,
      EnableHoldCycles,
      EnableHoldCycles + 10,
      EnableHoldCycles + 30,
      EnableHoldCycles + 60,
      EnableHoldCycles + 120,
      EnableHoldCycles + 180,
      EnableHoldCycles + 250,
      EnableHoldCycles + 350,
      EnableHoldCycles + 500,
      EnableHoldCycles + 900
  };
  count = 0;
  foreach (offsets[i]) begin
    reset_enable_round(cc, offsets[i], during);
    if (during) count++;
  end
  $display("tb: %0d of %0d writes of CC.EN 1 came during the reset", count, offsets.size());
  if (count < 6) tb_fail($sformatf("only %0d writes of CC.EN 1 came during the reset", count));
endtask
