// BINDER STRESS
localparam int unsigned StressHoldBlocks = 64;
localparam int unsigned StressWatchdog = 4000;

int unsigned     stress_queues;
longint unsigned stress_lba;
int unsigned     stress_descriptors;
int unsigned     stress_statuses;
longint unsigned stress_key_lba[int unsigned];

// BACKEND BALANCE
// Cancels ride on a live tag and never get a status of their own.
always @(posedge clk) begin
  if (rst_n) begin
    if (be_desc_valid && be_desc_ready && be_desc_op != 3'd6) stress_descriptors++;
    if (be_status_valid && be_status_ready) stress_statuses++;
  end
end

// CLOSE LOADS
// Channel loads one or two cycles apart show how often binds overlapped in
// the pipeline. The count is printed and not checked, because the block pipe
// frees channels at most once per block time.
int unsigned     stress_loads;
int unsigned     stress_gap[3];
longint unsigned stress_last_load;

`ifndef PLN_NETLIST
always @(posedge clk) begin
  if (rst_n && dut.u_xfer.load != '0) begin
    stress_loads++;
    if (stress_loads > 1 && cycle - stress_last_load <= 2) stress_gap[cycle-stress_last_load]++;
    stress_last_load = cycle;
  end
end
`endif

task automatic stress_report();
  $display("measure: %s %0d channel loads, %0d one cycle and %0d two cycles after the last",
           test_name, stress_loads, stress_gap[1], stress_gap[2]);
endtask

task automatic stress_balance(string when);
  wait_cycles(300);
  if (stress_descriptors != stress_statuses)
    tb_fail($sformatf("%s: %0d backend descriptors and %0d statuses", when, stress_descriptors,
                      stress_statuses));
  if (u_be.active_count() != 0)
    tb_fail($sformatf("%s: %0d backend tags still live", when, u_be.active_count()));
endtask

// SETUP
task automatic stress_latency();
  u_mem.read_latency_min = 2;
  u_mem.read_latency_max = 12;
  u_mem.write_latency_min = 2;
  u_mem.write_latency_max = 8;
  u_be.latency_min = 2;
  u_be.latency_max = 12;
endtask

task automatic stress_namespaces();
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  set_namespace(2, 1 << 20, 0, 8, 1, 1, 0);
  set_namespace(3, 1 << 20, 0, 16, 0, 3, 1);
endtask

task automatic stress_queues_up();
  for (int unsigned q = 1; q <= stress_queues; q++) create_pair(q, 64);
endtask

task automatic stress_start();
  bring_up();
  pm_feature("sgl", 1);
  sgl_cross_pages = 0;
  sgl_arena_next = 0;
  pm_err_journal(1);
  fw_configure(508);
  stress_namespaces();
  stress_latency();
  stress_queues = (NumIoq < 4) ? NumIoq : 4;
  stress_queues_up();
  stress_lba = 0;
  stress_descriptors = 0;
  stress_statuses = 0;
endtask

// SHORT COMMANDS
task automatic stress_command(int unsigned sqid, output int unsigned key, input bit plain = 0,
                              input bit ring = 1);
  int unsigned     nsid;
  int unsigned     blocks;
  int unsigned     opcode;
  int unsigned     extra;
  int unsigned     apptag;
  int unsigned     pick;
  longint unsigned lba;
  bit              host_pi;
  bit              sgl;
  nsid = plain ? 1 : host_rng.range(1, 3);
  blocks = (plain || host_rng.chance(50)) ? 1 : host_rng.range(1, 4);
  lba = stress_lba;
  stress_lba += 4;
  pick = plain ? 0 : host_rng.range(0, 9);
  opcode = (pick < 5) ? pln_pkg::OPC_NVM_READ :
           (pick < 8) ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_COMPARE;
  apptag = 16'h1234;
  extra = 0;
  host_pi = 0;
  if (ns_pit[nsid-1] != 0) begin
    extra = (int'(host_rng.chance(50)) << 29) | (host_rng.range(0, 7) << 26);
    host_pi = host_rng.chance(70);
  end

  if (opcode != pln_pkg::OPC_NVM_WRITE) begin
    if (ns_pit[nsid-1] != 0 && host_rng.chance(80)) media_fill_pi(nsid, lba, blocks, lba, apptag);
    else media_fill(nsid, lba, blocks);
  end
  sgl = !plain && host_rng.chance(40);
  if (sgl)
    sgl_io(sqid, opcode, nsid, lba, blocks, key, PsdtSglBuffer, 1, extra, lba, 'hFFFF_0000 | apptag,
           host_pi, ring);
  else
    io_command(sqid, opcode, nsid, lba, blocks, key, 'hFFFF_FFFF, 0, extra, ring, lba,
               'hFFFF_0000 | apptag, host_pi);
  stress_key_lba[key] = lba;
  if (verbose)
    $display("%0d stress SQ %0d CID %0h ns %0d LBA %0d blocks %0d CDW12 extra %h host PI %0d SGL %0d",
             cycle, sqid, cmds[key].cid, nsid, lba, blocks, extra, host_pi, sgl);
endtask

// A fixed host read latency makes the channels of one burst free within a few
// cycles of each other, so the commands behind them bind back to back.
task automatic stress_burst(int unsigned count, int unsigned first_queue,
                            output int unsigned keys[$]);
  keys.delete();
  if (host_rng.chance(50)) begin
    u_mem.read_latency_min = host_rng.range(150, 400);
    u_mem.read_latency_max = u_mem.read_latency_min;
  end else begin
    u_mem.read_latency_min = 2;
    u_mem.read_latency_max = 12;
  end

  // Groups of up to 16 entries are rung together, so decode hands the binder
  // a run of commands at once while channels are free.
  for (int unsigned i = 0; i < count; i += 16) begin
    bit rung[NumQ];
    for (int unsigned j = i; j < count && j < i + 16; j++) begin
      int unsigned key;
      int unsigned sqid;
      sqid = host_rng.range(first_queue, stress_queues);
      stress_command(sqid, key, 0, 0);
      rung[sqid] = 1;
      keys.push_back(key);
    end
    foreach (rung[q]) if (rung[q]) ring_sq(q);
  end
endtask

task automatic stress_round_traffic(string when);
  int unsigned keys[$];
  stress_burst(host_rng.range(60, 120), 1, keys);
  wait_idle();
  stress_balance(when);
endtask

// CHANNEL HOLD
// Long writes on SQ 1 take every channel while the backend takes write data
// at 1%, so the short commands behind them wait in the queue.
task automatic stress_hold(output int unsigned keys[$]);
  keys.delete();
  u_be.wr_ready_percent = 1;
  for (int unsigned i = 0; i < pln_pkg::NumChan; i++) begin
    int unsigned key;
    io_command(1, pln_pkg::OPC_NVM_WRITE, 1, stress_lba, StressHoldBlocks, key);
    stress_lba += StressHoldBlocks;
    keys.push_back(key);
  end
  wait_cycles(1500);
endtask

task automatic stress_release();
  u_be.wr_ready_percent = 85;
endtask

// ABORTS AROUND THE WAIT QUEUE
// Targets inside the queue and one that has just been rung are armed while
// every channel is held, so each must end aborted. Targets at the head are
// armed as the channels free, where either outcome is legal, and the Abort
// must agree with its target.
// A target counts as waiting for a channel once the backend holds its descriptor.
function automatic bit stress_decoded(int unsigned key);
  int unsigned op;
  op = (cmds[key].opcode == pln_pkg::OPC_NVM_READ) ? 0 :
       (cmds[key].opcode == pln_pkg::OPC_NVM_WRITE) ? 1 : 2;
  return err_backend_tag(op, stress_key_lba[key]) >= 0;
endfunction

task automatic stress_abort_pair(int unsigned target, output int unsigned abort_key);
  err_abort(cmds[target].sqid, cmds[target].cid, abort_key);
endtask

task automatic stress_check_pair(int unsigned target, int unsigned abort_key, int must,
                                 string what);
  err_wait_done(target, 40000, {what, ": target"});
  err_wait_done(abort_key, 40000, {what, ": Abort"});
  if (!cmds[target].done || !cmds[abort_key].done) return;
  if (cmds[abort_key].status != StSuccess)
    tb_fail($sformatf("%s: Abort %s", what, status_text(cmds[abort_key].status)));
  if ((cmds[abort_key].dw0 == 0) != (cmds[target].status == StAbortRequested))
    tb_fail($sformatf("%s: Abort DW0 %h and target %s disagree", what, cmds[abort_key].dw0,
                      status_text(cmds[target].status)));
  if (must >= 1 && cmds[abort_key].dw0 != 0)
    tb_fail($sformatf("%s: target waiting for a channel was not aborted", what));
endtask

task automatic stress_round_abort(string when);
  int unsigned holds[$];
  int unsigned keys[$];
  int unsigned targets[$];
  int unsigned aborts[$];
  int          musts[$];
  int unsigned key;
  int unsigned abort_key;
  int unsigned cancels;
  bit          waiting;
  cancels = u_be.desc_count[6];
  stress_hold(holds);
  stress_burst(host_rng.range(10, 16), 2, keys);
  wait_cycles(300);

  // inside the queue
  for (int unsigned i = 0; i < 2; i++) begin
    key = keys[host_rng.range(2 + 4 * i, 5 + 4 * i)];
    if (cmds[key].done || cmds[key].expect_status != StSuccess) continue;
    waiting = stress_decoded(key);
    stress_abort_pair(key, abort_key);
    targets.push_back(key);
    aborts.push_back(abort_key);
    musts.push_back(waiting ? 1 : -1);
  end

  // just entering
  stress_command(host_rng.range(2, stress_queues), key, 1);
  stress_abort_pair(key, abort_key);
  targets.push_back(key);
  aborts.push_back(abort_key);
  musts.push_back(2);
  wait_cycles(800);
  foreach (targets[i])
  if (musts[i] == 1 && cmds[targets[i]].done)
    tb_fail($sformatf(
            "%s: Abort target %0d waiting for a channel done with %s while every channel is held",
            when, i, status_text(cmds[targets[i]].status)));
  foreach (keys[i])
  if (cmds[keys[i]].done && cmds[keys[i]].expect_status == StSuccess) tb_fail($sformatf("%s: short command done while every channel is held", when));

  // just leaving, the oldest short command
  stress_release();
  wait_cycles(host_rng.range(0, 40));
  foreach (keys[i]) begin
    bit armed;
    armed = 0;
    foreach (targets[t]) if (targets[t] == keys[i]) armed = 1;
    if (!cmds[keys[i]].done && !armed && cmds[keys[i]].expect_status == StSuccess) begin
      stress_abort_pair(keys[i], abort_key);
      targets.push_back(keys[i]);
      aborts.push_back(abort_key);
      musts.push_back(-1);
      break;
    end
  end

  foreach (targets[i]) stress_check_pair(targets[i], aborts[i], musts[i], when);
  wait_idle();
  if (u_be.desc_count[6] - cancels > targets.size())
    tb_fail($sformatf("%s: %0d cancels for %0d Aborts", when, u_be.desc_count[6] - cancels,
                      targets.size()));
  stress_balance(when);
endtask

// MAILBOX JOBS
// Identify and host data for firmware move through the binder in requests of
// 508 bytes, between short commands on every I/O queue.
task automatic stress_round_mbox(string when);
  bit [7:0]    data  [];
  int unsigned keys  [$];
  int unsigned h2c_key;
  int unsigned key;
  bit          h2c_sent;
  h2c_sent = 0;
  for (int unsigned i = 0; i < 8; i++) begin
    stress_burst(host_rng.range(4, 10), 1, keys);
    if (!h2c_sent && host_rng.chance(30)) begin
      mbox_h2c(host_rng.range(0, stress_queues), host_rng.range(80, 400) * 4, h2c_key, data,
               .image_offset(host_rng.range(0, 1023)));
      h2c_sent = 1;
    end else begin
      if (host_rng.chance(50)) mbox_identify(1, 0, key);
      else mbox_identify(0, host_rng.range(1, 3), key);
    end
  end
  wait_idle();
  if (h2c_sent) begin
    mbox_expect_h2c(h2c_key, data, {when, ": host data for firmware"});
    mbox_check_received(data, {when, ": host data for firmware"});
  end
  stress_balance(when);
endtask

// SQ DELETION
// The commands of SQ 2 are fetched and wait for channels when the Delete
// arrives. They must finish normally before the Delete completes.
task automatic stress_round_delete(string when);
  int unsigned holds  [$];
  int unsigned victims[$];
  int unsigned others [$];
  int unsigned delete_key;
  int unsigned status;
  sqe_t        sqe;
  stress_hold(holds);
  for (int unsigned i = 0; i < 10; i++) begin
    int unsigned key;
    stress_command(2, key);
    victims.push_back(key);
  end
  if (stress_queues > 2) stress_burst(6, 3, others);
  wait_cycles(1500);

  sqe_init(sqe, pln_pkg::OPC_ADM_DELETE_SQ, 0);
  sqe[10] = 2;
  submit(0, sqe, delete_key);
  wait_cycles(600);
  if (cmds[delete_key].done) tb_fail($sformatf("%s: Delete I/O SQ done while its commands wait", when));
  stress_release();
  err_wait_done(delete_key, 60000, {when, ": Delete I/O SQ"});
  if (cmds[delete_key].done && cmds[delete_key].status != StSuccess)
    tb_fail($sformatf("%s: Delete I/O SQ %s", when, status_text(cmds[delete_key].status)));
  wait_cycles(2000);
  foreach (victims[i])
  if (!cmds[victims[i]].done) tb_fail($sformatf("%s: command %0d of SQ 2 not done after the Delete", when, i));
  sq_live[2] = 0;
  wait_idle();
  delete_queue(0, 2, status);
  if (status != StSuccess) tb_fail($sformatf("%s: Delete I/O CQ 2 %s", when, status_text(status)));
  create_pair(2, 64);
  stress_balance(when);
endtask

// FIRST ACCESS AFTER A RESET
// A read that never ends would hang the run, so it is bounded here.
task automatic stress_first_read(int unsigned addr, output int unsigned value, input string what);
  int unsigned waited;
  bit          ended;
  ended = 0;
  fork
    begin
      fork
        begin
          u_bar.read_now(addr, value, waited);
          ended = 1;
        end
        wait_cycles(StressWatchdog);
      join_any
      disable fork;
    end
  join
  if (!ended) begin
    tb_fail($sformatf("%s: first access after the reset did not end", what));
    report_and_finish(1);
  end
  $display("tb: %s: first access taken after %0d cycles", what, waited);
endtask

// CONTROLLER RESET
task automatic stress_round_cc_reset(string when);
  int unsigned     keys  [$];
  int unsigned     cc;
  int unsigned     csts;
  int unsigned     polls;
  longint unsigned quiet;
  stress_burst(host_rng.range(40, 80), 1, keys);
  wait_cycles(host_rng.range(0, 300));

  reg_read(RegCc, cc);
  u_be.abort_seen = 0;
  reg_write(RegCc, cc & ~32'h1);
  quiet = u_bar.cycle - u_bar.w_accept_cycle;
  u_mem.quiet_cycle = u_mem.cycle - quiet + ResetStopCycles;
  u_msix.quiet_cycle = u_msix.cycle - quiet + ResetStopCycles;
  u_bar.lock();
  stress_first_read(RegCsts, csts, when);
  u_bar.busy = 0;
  polls = 0;
  while (csts[0] && polls < 5000) begin
    reg_read(RegCsts, csts);
    polls++;
  end
  if (csts[0]) tb_fail($sformatf("%s: CSTS.RDY still set after CC.EN cleared", when));
  foreach (cq_live[q]) begin
    cq_live[q] = 0;
    sq_live[q] = 0;
  end
  $display("tb: %s: %0d commands outstanding at the reset", when, outstanding);
  u_mem.quiet_cycle = '1;
  u_msix.quiet_cycle = '1;
  forget_outstanding();
  pm_controller_reset();
  controller_enable(16, 16);
  fork
    cq_reaper(0);
  join_none
  stress_descriptors = 0;
  stress_statuses = 0;
  stress_queues_up();
  stress_round_traffic({when, ", after the reset"});
endtask

// RST_N ALONE
task automatic stress_round_rst(string when);
  int unsigned keys [$];
  int unsigned value;
  int unsigned waited;
  stress_burst(host_rng.range(40, 80), 1, keys);
  wait_cycles(host_rng.range(0, 300));

  u_bar.lock();
  u_fw.lock();
  fw_process.kill();
  @(posedge clk);
  rst_n <= 1'b0;
  wait_cycles(host_rng.range(2, 20));
  rst_n <= 1'b1;
  u_mem.quiet_cycle  = u_mem.cycle + 1;
  u_msix.quiet_cycle = u_msix.cycle + 1;
  foreach (cq_live[q]) begin
    cq_live[q] = 0;
    sq_live[q] = 0;
  end
  repeat (host_rng.range(0, 1)) @(posedge clk);
  stress_first_read(RegCsts, value, when);
  if (value != 0) tb_fail($sformatf("%s: CSTS %h right after rst_n", when, value));
  u_fw.read_now('h000, value, waited);
  if (value != 32'h504C_4E01) tb_fail($sformatf("%s: firmware ID %h after rst_n", when, value));
  u_bar.busy = 0;
  u_fw.busy  = 0;
  fw_requests.delete();
  wait_cycles(1000);
  u_mem.quiet_cycle  = '1;
  u_msix.quiet_cycle = '1;
  $display("tb: %s: %0d commands outstanding at rst_n", when, outstanding);
  forget_outstanding();

  // namespaces, features and the MSI-X table are lost with the block
  pm_reset();
  pm_config(NumIoq, NumIoCtx, NumVec, NumNs);
  pm_feature("sgl", 1);
  pm_err_journal(1);
  // The model forgot the host memory, so SGL pieces go to a fresh arena.
  sgl_arena_next = 0;
  firmware_restart();
  fw_configure(508);
  stress_namespaces();
  foreach (u_msix.table_mask[v]) u_msix.table_mask[v] = 1;
  msix_program(0);
  controller_enable(16, 16);
  fork
    cq_reaper(0);
  join_none
  stress_descriptors = 0;
  stress_statuses = 0;
  stress_queues_up();
  stress_round_traffic({when, ", after rst_n"});
endtask

// TESTS
task automatic test_bind_stress_reset();
  stress_start();
  stress_round_traffic("first traffic");
  stress_round_cc_reset("CC.EN cleared");
  stress_round_rst("rst_n");
  stress_round_cc_reset("CC.EN cleared again");
  stress_report();
endtask

task automatic test_bind_stress_abort();
  stress_start();
  for (int unsigned i = 0; i < 3; i++) stress_round_abort($sformatf("Abort round %0d", i));
  stress_report();
endtask

task automatic test_bind_stress_mbox();
  stress_start();
  for (int unsigned i = 0; i < 3; i++) stress_round_mbox($sformatf("mailbox round %0d", i));
  stress_report();
endtask

task automatic test_bind_stress_delete();
  stress_start();
  for (int unsigned i = 0; i < 2; i++) stress_round_delete($sformatf("Delete round %0d", i));
  stress_report();
endtask

task automatic test_bind_stress_mix();
  stress_start();
  for (int unsigned i = 0; i < 8; i++) begin
    string when;
    when = $sformatf("mix round %0d", i);
    case (host_rng.range(0, 5))
      0: stress_round_traffic(when);
      1: stress_round_abort(when);
      2: stress_round_mbox(when);
      3: stress_round_delete(when);
      4: stress_round_cc_reset(when);
      default: stress_round_rst(when);
    endcase
  end
  stress_report();
endtask
