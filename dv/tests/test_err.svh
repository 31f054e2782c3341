// ABORT OF A COMMAND IN EACH STATE
task automatic test_abort_states();
  int unsigned key;
  int unsigned abort_key;
  int unsigned cancels;
  int          tag;
  int unsigned keys      [$];
  bring_up();
  pm_err_journal(1);
  set_namespace(1, 1 << 16, 0, 0, 0, 0, 0);
  err_block_sq1();
  create_pair(2, 64);

  // not yet fetched: behind the full CQ 1
  media_fill(1, 0, 4);
  io_command(1, pln_pkg::OPC_NVM_READ, 1, 0, 4, key);
  wait_cycles(500);
  err_abort(1, cmds[key].cid, abort_key);
  wait_cycles(1000);
  if (cmds[abort_key].done) tb_fail("Abort of an unfetched command ended before the fetch");
  err_unblock_sq1();
  err_expect_outcome(key, abort_key, 1, "not yet fetched");

  // fetched and not yet at decode: the target's fetch is issued after the
  // Abort's and returns after the Abort is armed
  u_mem.read_latency_min = 300;
  u_mem.read_latency_max = 300;
  media_fill(1, 100, 2);
  io_command(2, pln_pkg::OPC_NVM_READ, 1, 100, 2, key, .ring(0));
  err_abort(2, cmds[key].cid, abort_key);
  wait_cycles(40);
  ring_sq(2);
  err_expect_outcome(key, abort_key, 1, "fetched, before decode");
  u_mem.read_latency_min = 20;
  u_mem.read_latency_max = 120;

  // waiting for a channel: eight long writes hold every channel
  cancels = u_be.desc_count[6];
  u_be.wr_ready_percent = 1;
  keys.delete();
  for (int unsigned i = 0; i < pln_pkg::NumChan; i++) begin
    io_command(2, pln_pkg::OPC_NVM_WRITE, 1, 1000 + 64 * i, 64, key);
    keys.push_back(key);
  end
  media_fill(1, 2000, 8);
  io_command(2, pln_pkg::OPC_NVM_WRITE, 1, 2000, 8, key);
  err_wait_backend_tag(1, 2000, tag);
  wait_cycles(50);
  err_abort(2, cmds[key].cid, abort_key);
  wait_cycles(500);
  if (cmds[key].done)
    tb_fail("the write waiting for a channel completed while every channel was held");
  u_be.wr_ready_percent = 85;
  err_expect_outcome(key, abort_key, 1, "waiting for a channel");
  if (u_be.desc_count[6] != cancels + 1)
    tb_fail($sformatf("%0d cancels for one aborted write", u_be.desc_count[6] - cancels));
  if (tag >= 0 && (!u_be.cmds[tag].cancelled || u_be.cmds[tag].received != 0))
    tb_fail($sformatf(
            "aborted write tag %0h: cancelled %0d, %0d blocks written",
            tag,
            u_be.cmds[tag].cancelled,
            u_be.cmds[tag].received
            ));
  foreach (keys[i]) wait_cmd(keys[i]);

  // moving data: a long read whose first block has reached the host
  u_be.latency_min = 200;
  u_be.latency_max = 300;
  media_fill(1, 3000, 64);
  io_command(2, pln_pkg::OPC_NVM_READ, 1, 3000, 64, key);
  err_wait_backend_tag(0, 3000, tag);
  for (int unsigned i = 0; i < 20000 && tag >= 0 && u_be.cmds[tag].sent == 0; i++) @(posedge clk);
  err_abort(2, cmds[key].cid, abort_key);
  err_expect_outcome(key, abort_key, 0, "moving data");
  u_be.latency_min = 10;
  u_be.latency_max = 80;

  // already completed
  media_fill(1, 4000, 1);
  io_command(2, pln_pkg::OPC_NVM_READ, 1, 4000, 1, key);
  wait_cmd(key);
  err_abort(2, cmds[key].cid, abort_key);
  err_wait_done(abort_key, 5000, "Abort of a completed command");
  if (cmds[abort_key].dw0 != 1) tb_fail("Abort of a completed command reported it aborted");

  // a CID that is not in use, an SQ that does not exist and one above NumIoq
  err_abort(2, 16'hBEEF, abort_key);
  err_wait_done(abort_key, 5000, "Abort of an unused CID");
  if (cmds[abort_key].dw0 != 1) tb_fail("Abort of an unused CID reported it aborted");
  err_abort(3, 0, abort_key);
  err_wait_done(abort_key, 5000, "Abort on an SQ that does not exist");
  if (cmds[abort_key].dw0 != 1) tb_fail("Abort on an SQ that does not exist reported it aborted");
  err_abort(NumIoq + 1, 0, abort_key);
  err_wait_done(abort_key, 5000, "Abort on an SQ above NumIoq");
  if (cmds[abort_key].dw0 != 1) tb_fail("Abort on an SQ above NumIoq reported it aborted");
  wait_idle();
  pm_err_journal(0);
endtask

// ABORT LIMIT
// Four Aborts wait for targets that cannot be fetched, and a fifth is refused.
task automatic test_abort_limit();
  int unsigned targets[$];
  int unsigned aborts[$];
  int unsigned key;
  int unsigned abort_key;
  bring_up();
  pm_err_journal(1);
  set_namespace(1, 1 << 16, 0, 0, 0, 0, 0);
  err_block_sq1();
  for (int unsigned i = 0; i < 6; i++) begin
    media_fill(1, 8 * i, 1);
    io_command(1, pln_pkg::OPC_NVM_READ, 1, 8 * i, 1, key);
    targets.push_back(key);
  end
  wait_cycles(300);
  for (int unsigned i = 0; i < 4; i++) begin
    err_abort(1, cmds[targets[i]].cid, abort_key);
    aborts.push_back(abort_key);
  end
  wait_cycles(1000);
  foreach (aborts[i]) if (cmds[aborts[i]].done) tb_fail($sformatf("armed Abort %0d completed", i));
  err_abort(1, cmds[targets[4]].cid, abort_key);
  err_wait_done(abort_key, 5000, "fifth Abort");
  if (cmds[abort_key].status != StAbortLimit)
    tb_fail($sformatf(
            "fifth Abort: %s, expected Abort Command Limit Exceeded",
            status_text(
                cmds[abort_key].status
            )
            ));

  err_unblock_sq1();
  foreach (aborts[i]) err_expect_outcome(targets[i], aborts[i], 1, $sformatf("armed Abort %0d", i));
  wait_cmd(targets[4]);
  if (cmds[targets[4]].status != StSuccess) tb_fail("the target of the refused Abort was aborted");
  wait_idle();

  // the entries are free again
  cq_hold[1] = 1;
  for (int unsigned i = 0; i < 3; i++) io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key);
  wait_cycles(2000);
  media_fill(1, 100, 1);
  io_command(1, pln_pkg::OPC_NVM_READ, 1, 100, 1, key);
  wait_cycles(300);
  err_abort(1, cmds[key].cid, abort_key);
  wait_cycles(300);
  err_unblock_sq1();
  err_expect_outcome(key, abort_key, 1, "Abort after the limit");
  wait_idle();
  pm_err_journal(0);
endtask

// ABORT WITH SQID 0
// Four outstanding AERs hold half of the admin contexts. Aborts aimed at them
// complete at once as not aborted, so the admin SQ keeps moving.
task automatic test_abort_admin();
  int unsigned aers[$];
  int unsigned key;
  int unsigned status;
  int unsigned dw0;
  bring_up();
  for (int unsigned i = 0; i < 4; i++) begin
    err_aer(key);
    aers.push_back(key);
  end
  wait_cycles(500);
  for (int unsigned round = 0; round < 3; round++) begin
    int unsigned aborts[$];
    aborts.delete();
    // five in one doorbell, so any that were armed would run into the limit
    for (int unsigned i = 0; i < 5; i++) begin
      err_abort(0, (i < 4) ? cmds[aers[i]].cid : 16'hABCD, key, .ring(0));
      aborts.push_back(key);
    end
    ring_sq(0);
    foreach (aborts[i]) begin
      err_wait_done(aborts[i], 5000, $sformatf("Abort %0d with SQID 0", i));
      if (cmds[aborts[i]].dw0 != 1) tb_fail($sformatf("Abort %0d with SQID 0 reported aborted", i));
    end
  end
  get_feature(pln_pkg::FID_ARBITRATION, 0, status, dw0);
  if (status != StSuccess) tb_fail("Get Features after the Aborts failed");
  create_pair(1, 16);
  foreach (aers[i]) begin
    if (cmds[aers[i]].done) tb_fail($sformatf("AER %0d completed with no event", i));
    err_forget(aers[i]);
  end
endtask

// DELETE I/O SQ OF AN ARMED ABORT'S SQ
// The target waits unfetched behind a full CQ. The Delete aborts it for the
// deletion, which is never a match, and the Abort ends as not aborted.
task automatic test_abort_delete_sq();
  int unsigned key;
  int unsigned abort_key;
  int unsigned delete_key;
  sqe_t        sqe;
  bring_up();
  set_namespace(1, 1 << 16, 0, 0, 0, 0, 0);
  err_block_sq1();
  io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key);
  cmds[key].expect_status = 'h008;
  wait_cycles(300);
  err_abort(1, cmds[key].cid, abort_key);
  wait_cycles(500);
  if (cmds[abort_key].done) tb_fail("the Abort ended before its unfetched target moved");

  sqe_init(sqe, pln_pkg::OPC_ADM_DELETE_SQ, 0);
  sqe[10] = 1;
  submit(0, sqe, delete_key);
  wait_cycles(500);
  err_unblock_sq1();
  err_wait_done(delete_key, 20000, "Delete I/O SQ");
  err_wait_done(key, 20000, "target");
  err_wait_done(abort_key, 20000, "Abort");
  if (cmds[delete_key].status != StSuccess)
    tb_fail($sformatf("Delete I/O SQ: %s", status_text(cmds[delete_key].status)));
  if (cmds[abort_key].dw0 != 1) tb_fail("the Abort of a deleted SQ reported its target aborted");
  sq_live[1] = 0;
endtask

// ABORT AGAINST ITS TARGET
// The Abort is taken at every offset around the doorbell of its target, from
// well before to after the target's completion. The target is a one-block
// Read, a Flush, or a Read past the namespace that completes at decode. Each
// pair must agree, and the Read and the Flush must each see both outcomes.
task automatic test_abort_meet();
  int unsigned aborted [3];
  int unsigned survived[3];
  bring_up();
  pm_err_journal(1);
  set_namespace(1, 1 << 16, 0, 0, 0, 0, 0);
  create_pair(1, 16);
  u_mem.read_latency_min = 40;
  u_mem.read_latency_max = 40;
  for (int unsigned kind = 0; kind < 3; kind++) begin
    aborted[kind]  = 0;
    survived[kind] = 0;
    for (int unsigned delay = 0; delay < 240; delay += 2) begin
      int unsigned key;
      int unsigned abort_key;
      case (kind)
        0: begin
          media_fill(1, delay, 1);
          io_command(1, pln_pkg::OPC_NVM_READ, 1, delay, 1, key, .ring(0));
        end
        1: io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key, .ring(0));
        default: io_command(1, pln_pkg::OPC_NVM_READ, 1, (1 << 16) - 1, 2, key, .ring(0));
      endcase
      err_abort(1, cmds[key].cid, abort_key, .ring(0));
      @(posedge clk);
      if (delay < 120) begin
        meet_write(RegDoorbell + 8, sq_tail[1]);
        wait_cycles(120 - delay);
        meet_write(RegDoorbell, sq_tail[0]);
      end else begin
        meet_write(RegDoorbell, sq_tail[0]);
        wait_cycles(delay - 120);
        meet_write(RegDoorbell + 8, sq_tail[1]);
      end
      err_wait_done(key, 10000, "target");
      err_wait_done(abort_key, 10000, "Abort");
      if (cmds[key].done && cmds[key].status == StAbortRequested) aborted[kind]++;
      else survived[kind]++;
      err_forget(key);
      err_forget(abort_key);
    end
    $display("tb: target kind %0d was aborted %0d times and completed %0d times", kind,
             aborted[kind], survived[kind]);
    if (kind < 2 && (aborted[kind] == 0 || survived[kind] == 0))
      tb_fail($sformatf("target kind %0d: the sweep did not cross the moment of the Abort", kind));
  end
  pm_err_journal(0);
endtask

// ABORT OF A WRITE WAITING FOR A CHANNEL, WITH A LATE STATUS
// The cancel must reach the backend, no data of the write may follow, and
// the context may not be reused before the backend's status.
task automatic test_abort_write_cancel();
  int unsigned     key;
  int unsigned     abort_key;
  int unsigned     cancels;
  int unsigned     keys         [$];
  int              tag;
  longint unsigned cancel_cycle;
  bring_up();
  pm_err_journal(1);
  set_namespace(1, 1 << 16, 0, 0, 0, 0, 0);
  create_pair(1, 64);
  create_pair(2, 64);
  cancels = u_be.desc_count[6];
  u_be.wr_ready_percent = 1;
  for (int unsigned i = 0; i < pln_pkg::NumChan; i++) begin
    io_command(1, pln_pkg::OPC_NVM_WRITE, 1, 1000 + 64 * i, 64, key);
    keys.push_back(key);
  end
  media_fill(1, 2000, 8);
  io_command(1, pln_pkg::OPC_NVM_WRITE, 1, 2000, 8, key);
  err_wait_backend_tag(1, 2000, tag);
  wait_cycles(50);

  // The write leaves the wait queue once a channel frees, and from then on
  // statuses come back late.
  err_abort(1, cmds[key].cid, abort_key);
  wait_cycles(500);
  if (u_be.desc_count[6] != cancels) tb_fail("a cancel while every channel was held");
  u_be.latency_min = 3000;
  u_be.latency_max = 3000;
  u_be.wr_ready_percent = 85;
  for (int unsigned i = 0; i < 50000 && u_be.desc_count[6] == cancels; i++) @(posedge clk);
  cancel_cycle = cycle;
  if (u_be.desc_count[6] != cancels + 1) tb_fail("no cancel for the aborted write");

  // traffic on SQ 2 keeps claiming contexts while the status is late
  for (int unsigned i = 0; i < 40; i++) begin
    int unsigned other;
    io_command(2, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, other);
    keys.push_back(other);
  end
  err_expect_outcome(key, abort_key, 1, "write waiting for a channel");
  if (tag >= 0) begin
    if (u_be.cmds[tag].received != 0)
      tb_fail($sformatf(
              "%0d blocks of the aborted write reached the backend", u_be.cmds[tag].received));
    if (err_status_cycle[tag] < cancel_cycle || err_status_cycle[tag] > cmds[key].done_cycle)
      tb_fail($sformatf(
              "aborted write completed at cycle %0d, its backend status was taken at cycle %0d",
              cmds[key].done_cycle,
              err_status_cycle[tag]
              ));
    if (cmds[key].done_cycle < cancel_cycle + 2000)
      tb_fail("the aborted write completed before its late status could have returned");
  end
  u_be.latency_min = 10;
  u_be.latency_max = 80;
  foreach (keys[i]) wait_cmd(keys[i]);
  wait_idle();
  pm_err_journal(0);
endtask

// AER LIMIT
task automatic test_aer_limit();
  int unsigned aers[$];
  int unsigned key;
  bring_up();
  for (int unsigned i = 0; i < 4; i++) begin
    err_aer(key);
    aers.push_back(key);
  end
  wait_cycles(500);
  err_aer(key);
  err_wait_done(key, 5000, "fifth AER");
  if (cmds[key].status != StAerLimit)
    tb_fail($sformatf(
            "fifth AER: %s, expected Asynchronous Event Request Limit Exceeded",
            status_text(
                cmds[key].status
            )
            ));
  foreach (aers[i])
    if (cmds[aers[i]].done) tb_fail($sformatf("AER %0d completed with no event", i));

  // events of four types complete the four in order
  for (int unsigned i = 0; i < 4; i++) err_fw_event('h0003_0000 | (i << 8) | (i + 1));
  foreach (aers[i]) err_wait_done(aers[i], 5000, $sformatf("AER %0d", i));
  err_aer(key);
  wait_cycles(500);
  if (cmds[key].done) tb_fail("an AER completed with no event after the limit");
  err_fw_event('h0003_0005);
  err_wait_done(key, 5000, "AER after the limit");
endtask

// EVENTS FROM INVALID DOORBELLS
task automatic test_aer_doorbell();
  int unsigned key;
  int unsigned aers[$];
  bring_up();
  set_namespace(1, 1 << 16, 0, 0, 0, 0, 0);
  create_pair(1, 8);
  for (int unsigned i = 0; i < 2; i++) begin
    err_aer(key);
    aers.push_back(key);
  end
  wait_cycles(300);

  // a doorbell of a queue that does not exist
  err_bad_doorbell(5, 0, 1);
  err_wait_done(aers[0], 5000, "AER for an invalid doorbell register");

  // masked until firmware unmasks Error Status, then the kept event is reported
  err_bad_doorbell(1, 0, 8);
  wait_cycles(1000);
  if (cmds[aers[1]].done) tb_fail("a masked event completed an AER");
  err_unmask(0);
  err_wait_done(aers[1], 5000, "AER for an invalid doorbell value");

  // with no request outstanding the first event waits, and the next AER takes it
  err_unmask(0);
  err_bad_doorbell(1, 1, 8);
  err_bad_doorbell(NumIoq + 3, 1, 0);
  wait_cycles(300);
  err_aer(key);
  err_wait_done(key, 5000, "AER for a kept event");

  // an invalid CQ head past the last posted entry, and the queue still works
  err_unmask(0);
  err_aer(key);
  wait_cycles(300);
  err_bad_doorbell(1, 1, (cq_head[1] + 1) % 8);
  err_wait_done(key, 5000, "AER for a CQ head past the posted entries");
  for (int unsigned i = 0; i < 20; i++) io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key);
  wait_idle();
  err_check_log("after the doorbell events");
endtask

// EVENTS FROM FIRMWARE
task automatic test_aer_firmware();
  int unsigned key;
  int unsigned other;
  bring_up();

  // an event per type, including 0h, each reported once
  for (int unsigned event_type = 0; event_type < 8; event_type++) begin
    err_aer(key);
    wait_cycles(200);
    err_fw_event('hA500_00F8 | (event_type << 16) | ((event_type * 16 + 3) << 8) | event_type);
    err_wait_done(key, 5000, $sformatf("AER for event type %0d", event_type));
  end

  // every type is masked now, so the next events wait, the first of each type kept
  err_aer(key);
  wait_cycles(200);
  err_fw_event('h0002_1106);
  err_fw_event('h0002_2206);
  err_fw_event('h0004_3302);
  wait_cycles(500);
  if (cmds[key].done) tb_fail("an AER completed with every type masked");
  err_unmask(6);
  err_wait_done(key, 5000, "AER after unmasking type 6");

  // lowest pending type first once both are unmasked
  err_unmask(5);
  err_fw_event('h0001_4405);
  err_unmask(2);
  err_aer(key);
  err_wait_done(key, 5000, "AER with two types pending");
  err_aer(other);
  err_wait_done(other, 5000, "AER for the second pending type");

  // an unmask of a type that is not masked changes nothing
  err_unmask(7);
  err_unmask(7);
  err_aer(key);
  wait_cycles(500);
  if (cmds[key].done) tb_fail("an AER completed with no event");
  err_fw_event('h0000_0007);
  err_wait_done(key, 5000, "AER after a repeated unmask");
endtask

// AERS AND A SMALL ADMIN CQ
// Outstanding requests are left out of the admin CQ's eligibility count, and
// event completions wait while the admin CQ is full.
task automatic wait_idle_but(int unsigned key);
  while (outstanding > (cmds[key].done ? 0 : 1)) @(posedge clk);
endtask

task automatic aer_small_admin_cq(int unsigned acq_entries);
  int unsigned aers   [$];
  int unsigned key;
  int unsigned status;
  sqe_t        sqe;
  controller_enable(16, acq_entries);
  fork
    cq_reaper(0);
  join_none
  for (int unsigned i = 0; i < 4; i++) begin
    err_aer(key);
    aers.push_back(key);
  end
  wait_cycles(300);
  create_pair(1, 16);
  create_pair(2, 16);
  delete_queue(1, 2, status);
  if (status != StSuccess) tb_fail("Delete I/O SQ 2 failed");

  // events and a command arrive while the host does not reap the admin CQ
  cq_hold[0] = 1;
  err_fw_event('h0001_0001);
  err_fw_event('h0002_0002);
  err_fw_event('h0003_0003);
  sqe_init(sqe, pln_pkg::OPC_ADM_GET_FEAT, 0);
  sqe[10] = pln_pkg::FID_ARBITRATION;
  submit(0, sqe, key);
  wait_cycles(2000);
  cq_hold[0] = 0;
  for (int unsigned i = 0; i < 3; i++)
    err_wait_done(aers[i], 10000, $sformatf("AER %0d with %0d admin CQ entries", i, acq_entries));
  err_wait_done(key, 10000, "Get Features behind the event completions");
  io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key);
  delete_queue(0, 2, status);
  if (status != StSuccess) tb_fail("Delete I/O CQ 2 failed");
  wait_idle_but(aers[3]);
  err_forget(aers[3]);
endtask

task automatic test_aer_admin_cq();
  reset_all();
  pm_reset();
  pm_config(NumIoq, NumIoCtx, NumVec, NumNs);
  fork
    firmware_loop();
  join_none
  msix_program(0);
  set_namespace(1, 1 << 16, 0, 0, 0, 0, 0);
  aer_small_admin_cq(2);
  controller_disable();
  forget_outstanding();
  aer_small_admin_cq(4);
endtask

// SHUTDOWN WITH AERS AND ARMED ABORTS
// SHST reaches 10b, the flush-all goes out, armed Aborts complete as not
// aborted and the AERs stay outstanding, even when an event comes.
task automatic test_shutdown_err();
  int unsigned aers[$];
  int unsigned aborts[$];
  int unsigned targets[$];
  int unsigned key;
  int unsigned cc;
  int unsigned csts;
  int unsigned flushes;
  bring_up();
  pm_err_journal(1);
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  err_block_sq1();
  for (int unsigned i = 0; i < 3; i++) begin
    err_aer(key);
    aers.push_back(key);
  end
  for (int unsigned i = 0; i < 2; i++) begin
    media_fill(1, 8 * i, 1);
    io_command(1, pln_pkg::OPC_NVM_READ, 1, 8 * i, 1, key);
    targets.push_back(key);
  end
  wait_cycles(300);
  foreach (targets[i]) begin
    err_abort(1, cmds[targets[i]].cid, key);
    aborts.push_back(key);
  end
  wait_cycles(500);
  foreach (aborts[i]) if (cmds[aborts[i]].done) tb_fail("an armed Abort completed before shutdown");

  flushes = u_be.desc_count[5];
  pm_err_shutdown();
  reg_read(RegCc, cc);
  reg_write(RegCc, (cc & ~(32'h3 << 14)) | (32'h1 << 14));
  for (int i = 0; i < 2000; i++) begin
    reg_read(RegCsts, csts);
    if (csts[3:2] == 2'b10) break;
    wait_cycles(20);
  end
  if (csts[3:2] != 2'b10)
    tb_fail($sformatf("CSTS.SHST %b with AERs and Aborts outstanding", csts[3:2]));
  if (u_be.desc_count[5] != flushes + 1)
    tb_fail($sformatf("%0d flush-all descriptors, expected 1", u_be.desc_count[5] - flushes));
  foreach (aborts[i]) begin
    err_wait_done(aborts[i], 5000, "armed Abort at shutdown");
    if (cmds[aborts[i]].dw0 != 1) tb_fail("an armed Abort reported aborted at shutdown");
  end
  err_fw_event('h0002_0001);
  wait_cycles(2000);
  foreach (aers[i])
    if (cmds[aers[i]].done) tb_fail($sformatf("AER %0d completed after shutdown", i));
  foreach (targets[i])
    if (cmds[targets[i]].done) tb_fail("an unfetched target completed after shutdown");

  reg_write(RegCc, cc & ~(32'h3 << 14));
  controller_disable();
  forget_outstanding();
  controller_enable(16, 16);
  fork
    cq_reaper(0);
  join_none
  after_reset_traffic(2);
  pm_err_journal(0);
endtask

// ERROR LOG AFTER RANDOM ERROR TRAFFIC
longint unsigned err_read_lba = 64;
longint unsigned err_media_lba = 4096;

task automatic err_random_error(int unsigned sqid);
  int unsigned key;
  sqe_t        sqe;
  case (host_rng.range(
      0, 10
  ))
    0: io_command(sqid, pln_pkg::OPC_NVM_READ, 1, (1 << 16) - 1, 2, key);
    1: io_command(sqid, pln_pkg::OPC_NVM_READ, 9, 0, 1, key);
    2: io_command(sqid, 8'h7F, 1, 0, 1, key);
    3: io_command(sqid, pln_pkg::OPC_NVM_READ, 1, 0, 300, key);
    4: err_bad_doorbell(NumIoq + 1 + host_rng.range(0, 126 - NumIoq), host_rng.range(0, 1), 1);
    5: err_bad_doorbell(sqid, 0, 16 + host_rng.range(0, 100));
    6: begin
      sqe_init(sqe, pln_pkg::OPC_ADM_DELETE_SQ, 0);
      sqe[10] = NumIoq + 1;
      submit(0, sqe, key);
    end
    7: begin
      // an unrecovered block inside the command, logged at its own LBA
      err_media_lba += 8;
      media_fill(1, err_media_lba, 8);
      media_error(1, err_media_lba + host_rng.range(1, 7), 1);
      io_command(sqid, pln_pkg::OPC_NVM_READ, 1, err_media_lba, 8, key);
    end
    8: begin
      sqe_init(sqe, pln_pkg::OPC_ADM_CREATE_CQ, 0);
      sqe[10] = NumIoq;
      sqe[11] = 1;
      submit(0, sqe, key);
    end
    9: begin
      sqe_init(sqe, pln_pkg::OPC_ADM_SET_FEAT, 0);
      sqe[10] = 7;
      sqe[11] = 'hFFFF_0000;
      submit(0, sqe, key);
    end
    default: begin
      err_read_lba++;
      media_fill(1, err_read_lba, 1);
      io_command(sqid, pln_pkg::OPC_NVM_READ, 1, err_read_lba, 1, key);
    end
  endcase
endtask

task automatic test_error_log();
  bring_up();
  set_namespace(1, 1 << 16, 0, 0, 0, 0, 0);
  create_pair(1, 16);
  create_pair(2, 16);
  err_check_log("after enable");

  // one at a time, the log keeps the order of the completions
  for (int unsigned i = 0; i < 10; i++) begin
    err_random_error(1);
    wait_idle();
  end
  err_check_log("after serial errors", 1);

  // from both queues at once, past the end of the ring several times
  for (int unsigned i = 0; i < 70; i++) err_random_error(1 + i % 2);
  wait_idle();
  err_check_log("after the ring wrapped");

  // a controller reset keeps the log
  controller_disable();
  forget_outstanding();
  controller_enable(16, 16);
  fork
    cq_reaper(0);
  join_none
  err_check_log("after a controller reset");
  create_pair(1, 16);
  for (int unsigned i = 0; i < 5; i++) err_random_error(1);
  wait_idle();
  err_check_log("after errors following the reset");
endtask

// RESETS WITH ABORTS AND AERS OUTSTANDING
// Neither gets a completion after the reset, the error unit starts empty, and
// after rst_n the first access is accepted and the log is clear.
task automatic err_outstanding(output int unsigned aers[$], output int unsigned aborts[$]);
  int unsigned key;
  int unsigned targets[$];
  aers.delete();
  aborts.delete();
  err_block_sq1();
  for (int unsigned i = 0; i < 4; i++) begin
    err_aer(key);
    aers.push_back(key);
    io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key);
    targets.push_back(key);
  end
  wait_cycles(300);
  foreach (targets[i]) begin
    err_abort(1, cmds[targets[i]].cid, key);
    aborts.push_back(key);
  end
  err_fw_event('h0004_0001);
  err_wait_done(aers[0], 5000, "AER before the reset");
  wait_cycles(500);
endtask

// Four new requests and four new Aborts fit, and no event or mask was kept.
// The queues, requests and masks are gone again at the end.
task automatic err_fresh_after_reset();
  int unsigned aers[$];
  int unsigned aborts[$];
  int unsigned status;
  err_outstanding(aers, aborts);
  if (cmds[aers[1]].done) tb_fail("an event from before the reset completed an AER");
  foreach (aborts[i]) if (cmds[aborts[i]].done) tb_fail("an Abort after the reset was refused");
  err_unblock_sq1();
  foreach (aborts[i]) wait_cmd(aborts[i]);
  for (int unsigned i = 1; i < 4; i++) begin
    err_fw_event('h0004_0001 + i);
    err_wait_done(aers[i], 5000, $sformatf("AER %0d after the reset", i));
  end
  for (int unsigned event_type = 1; event_type < 5; event_type++) err_unmask(event_type);
  wait_idle();
  delete_queue(1, 1, status);
  delete_queue(0, 1, status);
  if (status != StSuccess) tb_fail("Delete I/O CQ 1 failed");
endtask

task automatic test_err_reset();
  int unsigned aers  [$];
  int unsigned aborts[$];
  int unsigned count;
  bring_up();
  pm_err_journal(1);
  set_namespace(1, 1 << 16, 0, 0, 0, 0, 0);

  // CC.EN cleared
  err_outstanding(aers, aborts);
  controller_disable();
  forget_outstanding();
  wait_cycles(2000);
  controller_enable(16, 16);
  fork
    cq_reaper(0);
  join_none
  err_fresh_after_reset();
  wait_idle();
  err_check_log("after the controller reset");

  // rst_n alone, and the first access in the cycle after
  err_outstanding(aers, aborts);
  first_access_after_rst_n(1);
  u_bar.delay_percent = 30;
  foreach (cq_live[q]) begin
    cq_live[q] = 0;
    sq_live[q] = 0;
  end
  forget_outstanding();
  fw_write('h00C, 32'h2);
  fw_read(FwErrorCount, count);
  if (count != 0) tb_fail($sformatf("ERROR_COUNT %0d after rst_n", count));
  pm_reset();
  pm_config(NumIoq, NumIoCtx, NumVec, NumNs);
  pm_err_journal(1);
  set_namespace(1, 1 << 16, 0, 0, 0, 0, 0);
  foreach (u_msix.table_mask[v]) u_msix.table_mask[v] = 1;
  msix_program(0);
  controller_enable(16, 16);
  fork
    cq_reaper(0);
  join_none
  wait_cycles(2000);
  err_fresh_after_reset();
  wait_idle();
  err_check_log("after rst_n");
  pm_err_journal(0);
endtask
