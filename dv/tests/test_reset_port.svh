// HOST PORT HELD ACROSS A CONTROLLER RESET
// The ready of the port under test is held low from 5 to 40 cycles before
// the write of CC.EN 0 until 100 cycles after it. Once the held request is
// taken, the memory model's reset check fails any request presented after
// the 8 cycles of the reset's first step. Modes: 12 Reads of 16 blocks with
// awready held, 12 Writes of 16 blocks with arready held, and a 4 KiB
// firmware transfer started 30 cycles before the CC write with both held.
localparam int unsigned HeldRelease = 100;

task automatic held_wait_rdy_low(string what);
  int unsigned csts;
  int unsigned polls;
  polls = 0;
  do begin
    reg_read(RegCsts, csts);
    polls++;
  end while (csts[0] && polls < 5000);
  if (csts[0]) tb_fail($sformatf("%s: RDY did not fall", what));
  if (u_mem.outstanding_reads != 0 || u_mem.writes_pending() != 0 || u_msix.pending_b != 0)
    tb_fail($sformatf(
            "%s: %0d reads, %0d writes and %0d messages open when RDY read 0",
            what,
            u_mem.outstanding_reads,
            u_mem.writes_pending(),
            u_msix.pending_b
            ));
endtask

task automatic held_enable_again();
  forget_outstanding();
  foreach (cq_live[q]) begin
    cq_live[q] = 0;
    sq_live[q] = 0;
  end
  pm_controller_reset();
  controller_enable(16, 16);
  fork
    cq_reaper(0);
  join_none
endtask

task automatic test_reset_held_port();
  int unsigned cc;
  int unsigned key;
  int unsigned held_count[3];
  bit [7:0] page[];
  mbox_setup();
  reg_read(RegCc, cc);
  cc &= ~32'h1;
  fw_identify_controller(page);
  held_count = '{0, 0, 0};

  for (int unsigned round = 0; round < 9; round++) begin
    int unsigned mode;
    int unsigned status;
    int unsigned waited;
    bit held;
    bit to_host;
    bit [7:0] data[];
    fw_cmd_t command;
    string what;
    mode = round % 3;
    to_host = (round / 3) % 2 == 0;
    what = $sformatf("round %0d", round);
    for (int unsigned q = 1; q <= 2; q++) create_pair(q, 32);

    // traffic on the port under test, then the hold
    if (mode < 2) begin
      for (int unsigned i = 0; i < 12; i++) begin
        longint unsigned lba;
        lba = 4096 * round + 16 * i;
        if (mode == 0) media_fill(1, lba, 16);
        io_command(1 + i % 2, (mode == 0) ? pln_pkg::OPC_NVM_READ : pln_pkg::OPC_NVM_WRITE, 1, lba,
                   16, key);
      end
      waited = 0;
      while ((mode == 0 ? u_mem.data_open : u_mem.outstanding_reads) == 0 && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      wait_cycles(host_rng.range(0, 200));
      if (mode == 0) u_mem.aw_hold = 1;
      else u_mem.ar_hold = 1;
      wait_cycles(host_rng.range(5, 40));
    end else begin
      fw_hold = 1;
      if (to_host) mbox_identify(1, 0, key);
      else mbox_h2c(1, 4096, key, data);
      mbox_wait_held(1, what);
      command = fw_held.pop_front();
      fw_lock();
      if (to_host)
        for (int unsigned i = 0; i < 4096; i += 4)
        fw_write(MbData + i, {page[i+3], page[i+2], page[i+1], page[i]});
      fw_write(MbXferTag, (command.epoch << 16) | command.tag);
      fw_write(MbXferOffset, 0);
      fw_write(MbXferLen, 4096);
      fw_write(MbXferBuflen, 4096);
      u_mem.ar_hold = 1;
      u_mem.aw_hold = 1;
      wait_cycles(host_rng.range(0, 10));
      fw_write(MbXferCtrl, to_host);
      wait_cycles(host_rng.range(20, 30));
    end

    // the reset meets the held request
    meet_write(RegCc, cc);
    held = (mode == 0) ? u_mem.stop_aw_held :
        (mode == 1) ? u_mem.stop_ar_held : (u_mem.stop_ar_held || u_mem.stop_aw_held);
    if (held) held_count[mode]++;
    while (cycle < meet_bar_taken + HeldRelease) @(posedge clk);
    u_mem.ar_hold = 0;
    u_mem.aw_hold = 0;
    if (mode == 2) fw_write(MbResetAck, 1);
    held_wait_rdy_low(what);

    // a transfer held at both ports cannot have finished
    if (mode == 2) begin
      fw_read(MbXferStatus, status);
      if (status[2:0] != 3'b010)
        tb_fail($sformatf("%s: XFER_STATUS %h once RDY read 0, expected ERROR alone", what, status
                ));
      fw_write(MbResetCause, 'h7);
      fw_write(MbIrqStatus, 'hF);
      fw_unlock();
      fw_hold = 0;
    end
    $display("tb: %s mode %0d: CC write taken at %0d, request held %0d, %0d commands in flight",
             what, mode, meet_bar_taken, held, outstanding);
    held_enable_again();
  end

  foreach (held_count[m])
    if (held_count[m] == 0) tb_fail($sformatf("mode %0d never held a request at the CC write", m));
  after_reset_traffic(2);
  mbox_identify(1, 0, key);
  wait_idle();
endtask

// STALE RESPONSES AFTER RST_N
// rst_n falls for 2 to 6 cycles while host reads (16 Writes, 200 to 400
// cycles of read latency) or host writes (Reads of 32 blocks, 200 to 400
// cycles of write response latency) are open. The memory keeps returning
// those responses after rst_n rises and raises m_axi_flush_ack 300 to 400
// cycles later. The block must drop them and work after a new enable.
// As a module task expanded in place, this body takes Verilator most of an
// hour to convert in the large build, and as a static method under a
// minute, so the test forwards to one.
class stale_resp_calls;

  static task automatic run();
    int unsigned queues;
    queues = 2;
    bring_up();
    set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
    for (int unsigned q = 1; q <= queues; q++) create_pair(q, 32);
    u_mem.stale_return = 1;

    for (int unsigned round = 0; round < 4; round++) begin
      bit writes_open;
      int unsigned key;
      int unsigned value;
      int unsigned waited;
      int unsigned open;
      int unsigned stale_before;
      writes_open = round % 2;
      if (writes_open) begin
        u_mem.write_latency_min = 200;
        u_mem.write_latency_max = 400;
      end else begin
        u_mem.read_latency_min = 200;
        u_mem.read_latency_max = 400;
      end
      for (int unsigned i = 0; i < (writes_open ? 8 : 16); i++) begin
        longint unsigned lba;
        lba = 8192 * round + 32 * i;
        if (writes_open) media_fill(1, lba, 32);
        io_command(1 + i % queues, writes_open ? pln_pkg::OPC_NVM_READ : pln_pkg::OPC_NVM_WRITE, 1,
                   lba, writes_open ? 32 : 16, key);
      end
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
        open = writes_open ? u_mem.writes_pending() : u_mem.outstanding_reads;
      end while (open < (writes_open ? 4 : 8) && waited < 50000);
      if (open < (writes_open ? 4 : 8))
        tb_fail($sformatf("round %0d: only %0d %s open", round, open, writes_open ? "writes" : "reads"
                ));

      // no BAR or firmware access may be in flight across the reset
      u_bar.lock();
      u_fw.lock();
      u_be.abort_seen = 0;
      u_bar.delay_percent = 0;
      stale_before = u_mem.stale_beats;
      @(posedge clk);
      rst_n <= 1'b0;
      wait_cycles(host_rng.range(2, 6));
      rst_n <= 1'b1;
      foreach (cq_live[q]) begin
        cq_live[q] = 0;
        sq_live[q] = 0;
      end
      u_bar.busy = 0;
      u_fw.busy  = 0;
      reg_read(RegCsts, value);
      if (value != 0) tb_fail($sformatf("CSTS %h right after the reset", value));
      u_bar.delay_percent = 30;
      fw_write(MbIrqEnable, IrqReset);
      $display("tb: round %0d: %0d %s open at the reset, %0d commands in flight", round, open,
               writes_open ? "writes" : "reads", outstanding);
      forget_outstanding();

      // namespaces and the MSI-X table are lost with the block
      pm_reset();
      pm_config(NumIoq, NumIoCtx, NumVec, NumNs);
      set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
      foreach (u_msix.table_mask[v]) u_msix.table_mask[v] = 1;
      msix_program(0);
      controller_enable(16, 16);
      if (!u_be.abort_seen) tb_fail("no backend abort after the reset");
      if (u_mem.stale_beats == stale_before)
        tb_fail($sformatf("round %0d: no response of an old transaction before the flush ack", round
                ));
      $display("tb: round %0d: %0d old responses taken before the flush ack", round,
               u_mem.stale_beats - stale_before);
      u_mem.read_latency_min  = 20;
      u_mem.read_latency_max  = 120;
      u_mem.write_latency_min = 4;
      u_mem.write_latency_max = 40;
      fork
        cq_reaper(0);
      join_none
      for (int unsigned q = 1; q <= queues; q++) create_pair(q, 32);
    end
    u_mem.stale_return = 0;
    start_traffic(queues, 40, 1 << 19);
    wait_idle();
  endtask

endclass

task automatic test_rst_stale_resp();
  stale_resp_calls::run();
endtask

// CONTROLLER RESET ENDS A FIRMWARE TRANSFER
// A forwarded vendor-specific write with a 64 KiB PRP or SGL buffer, a 4 KiB
// transfer at a random offset of it, and CC.EN cleared 0 to 200 cycles after
// the start. Two rounds in three go to the host with 300 to 600 cycles of
// write response latency, and the others come from the host with 300 to 600
// cycles of read latency, which also delays the list reads. Firmware
// acknowledges the reset at once or up to 800 cycles later.
// Once RDY reads 0, BUSY must be 0. ERROR set means the reset cut the
// transfer short, and ERROR clear means it ended on its own, with
// IRQ_STATUS.XFER set and, from the host, the region holding the data.
// XFER_STATUS must keep that outcome 1,000 cycles later and after the next
// enable.
localparam int unsigned XferEndRounds = 24;
localparam int unsigned XferEndBuffer = 65536;

task automatic test_mbox_xfer_reset_end();
  int unsigned cc;
  int unsigned cut;
  int unsigned finished;
  int unsigned key;
  bit [7:0] data[];
  mbox_setup(4096, SglsSupported);
  pm_feature("sgl", 1);
  create_pair(1, 16);
  reg_read(RegCc, cc);
  cc &= ~32'h1;
  cut = 0;
  finished = 0;
  fw_hold = 1;

  for (int unsigned round = 0; round < XferEndRounds; round++) begin
    int unsigned delay;
    int unsigned offset;
    int unsigned status;
    int unsigned later;
    int unsigned irq;
    int unsigned ack_delay;
    bit sgl;
    bit to_host;
    fw_cmd_t command;
    string what;
    delay = round * 200 / (XferEndRounds - 1);
    sgl = round % 2;
    to_host = round % 3 != 2;
    offset = host_rng.chance(25) ? 0 : host_rng.range(0, (XferEndBuffer - 4096) / 4) * 4;
    ack_delay = host_rng.chance(50) ? 0 : host_rng.range(1, 800);
    what = $sformatf(
        "round %0d (%s, %s, offset %0d, CC write %0d cycles after the start, ack %0d later)",
        round,
        sgl ? "SGL" : "PRP",
        to_host ? "to the host" : "from the host",
        offset,
        delay,
        ack_delay
    );
    if (to_host) begin
      u_mem.write_latency_min = 300;
      u_mem.write_latency_max = 600;
    end else begin
      u_mem.read_latency_min = 300;
      u_mem.read_latency_max = 600;
    end
    mbox_h2c(1, XferEndBuffer, key, data, .sgl(sgl));
    mbox_wait_held(1, what);
    command = fw_held.pop_front();

    fw_lock();
    fw_write(MbIrqStatus, 'hF);
    fw_write(MbXferTag, (command.epoch << 16) | command.tag);
    fw_write(MbXferOffset, offset);
    fw_write(MbXferLen, 4096);
    fw_write(MbXferBuflen, XferEndBuffer);
    fw_write(MbXferCtrl, to_host);
    wait_cycles(delay);
    meet_write(RegCc, cc);
    wait_cycles(ack_delay);
    fw_write(MbResetAck, 1);
    held_wait_rdy_low(what);

    // one outcome, kept
    fw_read(MbXferStatus, status);
    fw_read(MbIrqStatus, irq);
    if (status[0] || status[2])
      tb_fail($sformatf("%s: XFER_STATUS %h once RDY read 0", what, status));
    if (status[1]) cut++;
    else begin
      finished++;
      if (!irq[2]) tb_fail($sformatf("%s: transfer ended without ERROR and without XFER", what));
      for (int unsigned i = 0; i < 4096 && !to_host; i += 4) begin
        int unsigned word;
        fw_read(MbData + i, word);
        if (word != {data[offset+i+3], data[offset+i+2], data[offset+i+1], data[offset+i]}) begin
          tb_fail($sformatf("%s: transfer ended without ERROR, region byte %0d differs", what, i));
          break;
        end
      end
    end
    wait_cycles(1000);
    fw_read(MbXferStatus, later);
    if (later != status)
      tb_fail($sformatf(
              "%s: XFER_STATUS %h once RDY read 0, %h 1,000 cycles later", what, status, later));
    fw_write(MbResetCause, 'h7);
    fw_write(MbIrqStatus, 'hF);
    fw_unlock();
    $display("tb: %s: XFER_STATUS %h, IRQ_STATUS %h", what, status, irq);

    u_mem.read_latency_min  = 20;
    u_mem.read_latency_max  = 120;
    u_mem.write_latency_min = 4;
    u_mem.write_latency_max = 40;
    held_enable_again();
    fw_read(MbXferStatus, later);
    if (later != status)
      tb_fail($sformatf(
              "%s: XFER_STATUS %h once RDY read 0, %h after the next enable", what, status, later));
    create_pair(1, 16);
  end
  $display("tb: %0d transfers cut short by the reset and %0d finished", cut, finished);
  if (cut == 0) tb_fail("no transfer was cut short by the reset");

  // firmware and traffic after the last enable
  fw_hold = 0;
  mbox_h2c(1, 4096, key, data);
  wait_cmd(key);
  mbox_expect_h2c(key, data, "vendor-specific write after the resets");
  mbox_identify(1, 0, key);
  start_traffic(1, 20, 1 << 19);
  wait_idle();
endtask
