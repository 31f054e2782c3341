// SHORT COMMANDS
// One-block Reads and Writes of 512 bytes over four queues with a short host
// latency, so the channels turn over quickly. Besides the data rate the test
// counts channel loads and the cycles in which a command waits at the head of
// the wait queue while a channel is not busy.
bit          bind_count_on;
int unsigned bind_loads;
int unsigned bind_wait_cycles;

// A netlist keeps no unit hierarchy, so the probes are left out there.
`ifndef PLN_NETLIST
always @(posedge clk) begin
  if (bind_count_on) begin
    if (dut.u_xfer.load != '0) bind_loads++;
    if (dut.u_xfer.u_bind.q_valid && dut.u_xfer.busy != '1) bind_wait_cycles++;
  end
end
`endif

task automatic test_perf_short();
  int unsigned     total;
  int unsigned     queues;
  int unsigned     per_queue;
  int unsigned     submitted [5];
  longint unsigned start;
  longint unsigned stop;
  real             rate;
  real             target;
  bring_up();
  set_namespace(1, 1 << 16, 0, 0, 0, 0, 0);
  queues = (NumIoq < 4) ? NumIoq : 4;
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 64);
  perf_settings(20);
  u_mem.write_latency_min = 10;
  u_mem.write_latency_max = 10;
  total = plusarg_int("commands", 800);
  per_queue = ((NumIoCtx < 64) ? NumIoCtx : 64) / queues;
  media_fill(1, 0, total);
  foreach (submitted[q]) submitted[q] = 0;

  bind_loads = 0;
  bind_wait_cycles = 0;
  bind_count_on = 1;
  start = cycle;
  for (int unsigned i = 0; i < total; i++) begin
    int unsigned key;
    int unsigned q;
    int unsigned opcode;
    q = 1 + i % queues;
    opcode = host_rng.range(0, 1) ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_READ;
    while (submitted[q] - cq_reaped[q] >= per_queue) @(posedge clk);
    io_command(q, opcode, 1, i, 1, key);
    submitted[q]++;
  end
  wait_idle();
  stop = cycle;
  bind_count_on = 0;

  rate = real'(total) * 512.0 / real'(stop - start);
  target = 0.85 * 16.0;
  $display("measure: %s %0d commands %0d cycles %.2f bytes per cycle, %.1f%% of 16 (target 85%%)",
           test_name, total, stop - start, rate, rate * 100.0 / 16.0);
  $display("measure: %s %0d loads, %0d cycles with a command waiting and a channel not busy",
           test_name, bind_loads, bind_wait_cycles);
  if (bind_loads != total)
    tb_fail($sformatf("%0d channel loads for %0d commands", bind_loads, total));
  if (rate < target) tb_fail($sformatf("%.2f bytes per cycle, target %.2f", rate, target));
endtask

// LIST ERROR ON A CHANNEL THAT WAS USED BEFORE
// Short reads first bind and release the channels. Then a Read and a Write
// each lose their first PRP list page, and the model gives their status. A
// walker that no longer raises its list failure leaves the command waiting,
// so the wait is bounded well below the watchdog.
task automatic wait_cmd_bounded(int unsigned key, int unsigned limit);
  for (int unsigned waited = 0; waited < limit; waited++) begin
    if (!cmds.exists(key) || cmds[key].done) return;
    @(posedge clk);
  end
  tb_fail($sformatf("command %0h still open after %0d cycles", key, limit));
endtask

task automatic test_chan_list_err();
  int unsigned key;
  bring_up();
  set_namespace(1, 65536, 0, 0, 0, 0, 0);
  create_pair(1, 16);
  create_pair(2, 16);
  media_fill(1, 0, 4096);

  for (int unsigned round = 0; round < 4; round++) begin
    for (int unsigned i = 0; i < 10; i++) begin
      io_command(1 + i % 2, pln_pkg::OPC_NVM_READ, 1, 16 * i, 1, key);
    end
    wait_idle();
    io_command(1, pln_pkg::OPC_NVM_READ, 1, 1000 + 100 * round, 64, key, 'hFFFF_FFFF, 0, 0, 1, 0, 0,
               0, ErrListFirst);
    wait_cmd_bounded(key, 20000);
    io_command(2, pln_pkg::OPC_NVM_WRITE, 1, 2000 + 100 * round, 64, key, 'hFFFF_FFFF, 0, 0, 1, 0,
               0, 0, ErrListFirst);
    wait_cmd_bounded(key, 20000);
  end
  wait_idle();
endtask

// ABORT AFTER MAILBOX TRANSFERS
// Mailbox jobs load channels without leaving the wait queue, so they must not
// count as wait queue exits. An Abort of a command that has already completed
// then ends once its two waits pass, as not aborted.
task automatic test_abort_after_mbox();
  int unsigned key;
  int unsigned abort_key;
  mbox_setup();
  pm_err_journal(1);
  create_pair(1, 16);
  for (int unsigned i = 0; i < 3; i++) begin
    mbox_identify(1, 0, key);
    wait_cmd(key);
  end
  media_fill(1, 0, 1);
  io_command(1, pln_pkg::OPC_NVM_READ, 1, 0, 1, key);
  wait_cmd(key);

  err_abort(1, cmds[key].cid, abort_key);
  err_wait_done(abort_key, 5000, "Abort after mailbox transfers");
  if (cmds[abort_key].done && cmds[abort_key].dw0 != 1)
    tb_fail($sformatf("Abort after mailbox transfers: DW0 %h, expected 1", cmds[abort_key].dw0));
  wait_idle();
  pm_err_journal(0);
endtask
