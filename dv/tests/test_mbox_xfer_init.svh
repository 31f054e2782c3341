// FIRMWARE TRANSFER ENDED BY THE CONTROLLER RESET
// A 4 KiB transfer in a 64 KiB buffer, with host answers 300 to 600 cycles
// late, meets CC.EN cleared 0 to 200 cycles after its start. Firmware
// acknowledges at once, so the drain ends with the last host answer and the
// transfer's own end lands close to the clearing step. Whichever comes first,
// the transfer ends once, with BUSY 0 and nothing changing after RDY fell.
// A Get Log Page (to the host) or Firmware Image Download (from the host) of
// 64 KiB, described by one SGL data block or by PRP1 on a page boundary and a
// PRP list.
task automatic mbox_xfer_init_cmd(bit to_host, bit sgl, output int unsigned key);
  sqe_t sqe;
  longint unsigned buffer;
  longint unsigned prp1;
  longint unsigned prp2;
  int unsigned numd;
  numd = 65536 / 4 - 1;
  if (to_host) begin
    sqe_init(sqe, pln_pkg::OPC_ADM_GET_LOG, 'hFFFF_FFFF);
    sqe[10] = (numd[15:0] << 16) | 2;
    sqe[11] = numd[31:16];
  end else begin
    sqe_init(sqe, FwOpcImageDownload, 0);
    sqe[10] = numd;
    sqe[11] = 0;
  end
  if (sgl) begin
    buffer = alloc_pages(16);
    fill_random(buffer, 65536);
    sqe[6] = buffer[31:0];
    sqe[7] = buffer[63:32];
    sqe[8] = 65536;
    sqe[9] = 0;
    sqe[0] |= 1 << 14;
  end else begin
    build_prp(65536, 0, 0, prp1, prp2);
    sqe_prp(sqe, prp1, prp2);
  end
  submit(0, sqe, key);
endtask

task automatic test_mbox_xfer_init();
  int unsigned key;
  int unsigned cc;
  int unsigned csts;
  int unsigned status;
  int unsigned later;
  int unsigned irq;
  int unsigned cut;
  int unsigned finished;
  mbox_setup();
  reg_read(RegCc, cc);
  cc &= ~32'h1;
  u_mem.read_latency_min  = 300;
  u_mem.read_latency_max  = 600;
  u_mem.write_latency_min = 300;
  u_mem.write_latency_max = 600;
  cut = 0;
  finished = 0;
  fw_hold = 1;

  for (int unsigned delay = 0; delay <= 200; delay += 5) begin
    fw_cmd_t command;
    int unsigned polls;
    int unsigned offset;
    bit to_host;
    bit sgl;
    to_host = host_rng.chance(50);
    sgl = host_rng.chance(50);
    mbox_xfer_init_cmd(to_host, sgl, key);
    mbox_wait_held(1, "for the transfer");
    command = fw_held.pop_front();
    // A PRP transfer stays in the page of PRP1, so it needs no list read.
    offset = sgl ? host_rng.range(0, (65536 - 4096) / 4) * 4 : 0;
    fw_lock();
    fw_write(MbIrqStatus, IrqXfer);
    fw_write(MbXferTag, (command.epoch << 16) | command.tag);
    fw_write(MbXferOffset, offset);
    fw_write(MbXferLen, 4096);
    fw_write(MbXferBuflen, 65536);
    fw_write(MbXferCtrl, to_host);
    wait_cycles(delay);
    meet_write(RegCc, cc);
    reset_quiet_from = meet_bar_taken + MeetResetStop;
    fw_write(MbResetAck, 1);
    polls = 0;
    do begin
      reg_read(RegCsts, csts);
      polls++;
    end while (csts[0] && polls < 5000);
    if (csts[0]) tb_fail("RDY did not fall after the acknowledgement");

    // one end, and nothing after it
    fw_read(MbXferStatus, status);
    fw_read(MbIrqStatus, irq);
    if (status[0]) tb_fail($sformatf("delay %0d: XFER_STATUS %h after RDY fell", delay, status));
    if (!irq[2]) tb_fail($sformatf("delay %0d: no XFER interrupt for the ended transfer", delay));
    fw_write(MbIrqStatus, IrqXfer);
    wait_cycles(200);
    fw_read(MbXferStatus, later);
    fw_read(MbIrqStatus, irq);
    if (later != status)
      tb_fail($sformatf("delay %0d: XFER_STATUS %h changed to %h after RDY fell", delay, status,
                        later));
    if (irq[2]) tb_fail($sformatf("delay %0d: a second XFER interrupt after RDY fell", delay));
    if (status[1]) cut++;
    else finished++;
    if (verbose)
      $display("tb: delay %0d %s %s: CC write taken at %0d, XFER_STATUS %h", delay,
               sgl ? "SGL" : "PRP", to_host ? "to the host" : "from the host", meet_bar_taken, status);

    fw_write(MbResetCause, 'h7);
    fw_write(MbIrqStatus, 'hF);
    fw_unlock();
    reset_quiet_from = '1;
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
  end
  $display("tb: %0d transfers finished before the reset and %0d were cut short", finished, cut);
  if (cut == 0) tb_fail("no transfer was cut short");

  u_mem.read_latency_min  = 20;
  u_mem.read_latency_max  = 120;
  u_mem.write_latency_min = 4;
  u_mem.write_latency_max = 40;
  fw_hold = 0;
  mbox_identify(1, 0, key);
  wait_idle();
endtask
