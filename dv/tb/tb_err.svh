// FIRMWARE REGISTERS OF THE ERROR UNIT
localparam int unsigned FwAerEvent = 'h200;
localparam int unsigned FwAerUnmask = 'h204;
localparam int unsigned FwErrorCount = 'h208;
localparam int unsigned FwErrorLog = 'h400;
localparam int unsigned ErrDoorbellLogMax = 64;  // cycles from an invalid doorbell to its entry

longint unsigned err_doorbell_cycle = 0;  // last invalid doorbell written

localparam int unsigned StAbortRequested = 'h007;
localparam int unsigned StAbortLimit = 'h4103;
localparam int unsigned StAerLimit = 'h4105;
localparam int unsigned EventDoorbellRegister = 'h0001_0000;
localparam int unsigned EventDoorbellValue = 'h0001_0100;

// BACKEND STATUSES BY TAG
longint unsigned err_status_cycle[512];
int unsigned err_status_code[512];

always @(posedge clk) begin
  if (be_status_valid && be_status_ready) begin
    err_status_cycle[be_status_tag] = cycle;
    err_status_code[be_status_tag]  = be_status_code;
  end
end

// ORDER-FREE OUTCOMES
// The model picks the legal outcome of an Abort race from what is seen, and
// insists that the Abort and its target agree.
function automatic void err_resolve(int unsigned key, int unsigned status, int unsigned dw0,
                                    bit phase);
  int expect_status;
  int expect_dw0;
  if (!pm_err_cqe(cmds[key].sqid, cmds[key].cid, status, dw0, phase, expect_status, expect_dw0))
    return;
  if (expect_status < 0)
    tb_fail($sformatf(
            "SQ %0d CID %0h opcode %02h completed, and the model expects no completion",
            cmds[key].sqid,
            cmds[key].cid,
            cmds[key].opcode
            ));
  cmds[key].expect_status = expect_status & 'h7FFF;
  cmds[key].alt_status = -1;
  cmds[key].expect_dw0 = expect_dw0;
endfunction

// COMMANDS
task automatic err_abort(int unsigned sqid, int unsigned cid, output int unsigned key,
                         input bit ring = 1);
  sqe_t sqe;
  sqe_init(sqe, pln_pkg::OPC_ADM_ABORT, 0);
  sqe[10] = (cid << 16) | (sqid & 'hFFFF);
  submit(0, sqe, key, ring);
endtask

task automatic err_aer(output int unsigned key, input bit ring = 1);
  sqe_t sqe;
  sqe_init(sqe, pln_pkg::OPC_ADM_ASYNC_EV, 0);
  submit(0, sqe, key, ring);
endtask

// An AER that stays outstanding at the end of a test is not a missing completion.
function automatic void err_forget(int unsigned key);
  if (!cmds.exists(key)) return;
  if (!cmds[key].done) outstanding--;
  cmds.delete(key);
endfunction

task automatic err_wait_done(int unsigned key, int unsigned bound, string what);
  for (int unsigned i = 0; i < bound && !cmds[key].done; i++) @(posedge clk);
  if (!cmds[key].done) tb_fail($sformatf("%s did not complete within %0d cycles", what, bound));
endtask

// Target and Abort both complete, with the outcome the state decides.
task automatic err_expect_outcome(int unsigned target, int unsigned abort_key, bit aborted,
                                  string what);
  err_wait_done(target, 20000, {what, ": target"});
  err_wait_done(abort_key, 20000, {what, ": Abort"});
  if (!cmds[target].done || !cmds[abort_key].done) return;
  if (aborted && cmds[target].status != StAbortRequested)
    tb_fail(
        $sformatf(
        "%s: target %s, expected Command Abort Requested", what, status_text(cmds[target].status)));
  if (!aborted && cmds[target].status == StAbortRequested)
    tb_fail($sformatf("%s: target aborted, expected to complete normally", what));
  if (cmds[abort_key].status != StSuccess || cmds[abort_key].dw0 != (aborted ? 0 : 1))
    tb_fail($sformatf(
            "%s: Abort %s DW0 %h, expected DW0 %0d",
            what,
            status_text(
                cmds[abort_key].status
            ),
            cmds[abort_key].dw0,
            aborted ? 0 : 1
            ));
endtask

// FIRMWARE EVENTS
// The model hears of an event before the controller, so a request the
// controller completes at once is already expected when its CQE lands.
task automatic err_fw_event(int unsigned dw0);
  pm_err_event(dw0);
  fw_write(FwAerEvent, dw0);
endtask

task automatic err_unmask(int unsigned event_type);
  pm_err_unmask(event_type);
  fw_write(FwAerUnmask, event_type);
endtask

// INVALID DOORBELLS
// The host driver's view of the head stays as it was, because the controller
// ignores the write.
task automatic err_bad_doorbell(int unsigned qid, bit cq, int unsigned value);
  bit          exists;
  int unsigned head;
  exists = 0;
  if (qid < NumQ) begin
    exists = cq ? cq_live[qid] : sq_live[qid];
    head   = cq_db_head[qid];
  end
  pm_err_doorbell(qid, cq, exists);
  reg_write(RegDoorbell + 8 * qid + 4 * cq, value);
  err_doorbell_cycle = cycle;
  if (qid < NumQ) cq_db_head[qid] = head;
endtask

task automatic err_wait_doorbell_entries();
  while (cycle < err_doorbell_cycle + ErrDoorbellLogMax) @(posedge clk);
endtask

// ERROR LOG
// Every written slot must hold the newest count that maps to it and an error
// the model has seen, and every other slot reads 0. With in_order set the
// errors must also be logged in the order the host reaped them. The entry of
// an invalid doorbell may land after the write response, so the log is read
// once the bound of the last one has passed.
task automatic err_check_log(string when, bit in_order = 0);
  int unsigned count;
  int unsigned expected;
  int          entry    [16];
  err_wait_doorbell_entries();
  fw_read(FwErrorCount, count);
  expected = pm_err_log_count();
  if (count != expected)
    tb_fail($sformatf("%s: ERROR_COUNT %0d, expected %0d", when, count, expected));
  pm_err_log_unmatch();
  for (int unsigned i = 0; i < 16; i++) begin
    int unsigned want;
    int          index;
    for (int unsigned j = 0; j < 16; j++) begin
      int unsigned word;
      fw_read(FwErrorLog + 64 * i + 4 * j, word);
      entry[j] = word;
    end
    if (expected <= i) begin
      foreach (entry[j])
      if (entry[j] != 0)
        tb_fail($sformatf("%s: unwritten error log entry %0d dword %0d is %h", when, i, j, entry[j]
                ));
      continue;
    end
    want = expected - ((expected - 1 - i) % 16);
    if (entry[0] != want || entry[1] != 0) begin
      tb_fail(
          $sformatf(
          "%s: error log entry %0d has count %h_%h, expected %0d", when, i, entry[1], entry[0], want
          ));
      continue;
    end
    index = pm_err_log_match(entry);
    if (index < 0) tb_fail($sformatf("%s: error log entry %0d: %s", when, i, pm_err_log_text()));
    else if (in_order && index != want - 1)
      tb_fail($sformatf(
              "%s: error log entry %0d with count %0d records error %0d", when, i, want, index + 1
              ));
  end
endtask

// QUEUE STAGING
// CQ 1 of 4 entries is filled by three flushes and not reaped, so entries
// rung on SQ 1 after that are not fetched.
task automatic err_block_sq1();
  int unsigned status;
  int unsigned key;
  msix_program(1);
  create_cq(1, 4, 1, 1, status);
  if (status != StSuccess) tb_fail("Create I/O CQ 1 failed");
  create_sq(1, 32, 1, 0, status);
  if (status != StSuccess) tb_fail("Create I/O SQ 1 failed");
  cq_hold[1] = 1;
  for (int unsigned i = 0; i < 3; i++) io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key);
  for (int unsigned i = 0; i < 5000 && cq_posted[1] < 3; i++) @(posedge clk);
  if (cq_posted[1] != 3) tb_fail($sformatf("%0d CQEs on CQ 1, expected 3", cq_posted[1]));
endtask

task automatic err_unblock_sq1();
  cq_hold[1] = 0;
  reap(1);
endtask

// Tag of the active backend command of an operation at an LBA, or -1.
function automatic int err_backend_tag(int unsigned op, longint unsigned slba);
  foreach (u_be.cmds[t])
  if (u_be.cmds[t].active && u_be.cmds[t].op == op && u_be.cmds[t].slba == slba) return t;
  return -1;
endfunction

task automatic err_wait_backend_tag(int unsigned op, longint unsigned slba, output int tag);
  tag = -1;
  for (int unsigned i = 0; i < 20000 && tag < 0; i++) begin
    @(posedge clk);
    tag = err_backend_tag(op, slba);
  end
  if (tag < 0) tb_fail($sformatf("no backend descriptor of op %0d at LBA %0d", op, slba));
endtask
