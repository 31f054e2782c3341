// CLOCK AND DUT
logic clk = 1'b0;
logic rst_n = 1'b0;
int unsigned now = 0;

always #1 clk = ~clk;
always @(posedge clk) now <= now + 1;

pln_ctrl_if ctrl_if ();
pln_xfer_if xfer_if ();
pln_ctx_if ctx_if ();
pln_mbox_if mbox_if ();
pln_dma_if dma_if ();
pln_stage_if stage_if ();
pln_pi_if pi_if ();
pln_be_if be_if ();
pln_err_if err_if ();

// Aborts are armed by CID alone, on SQ 0, and no mailbox transfers run in
// these testbenches.
logic [3:0]       arm_valid = '0;
logic [3:0][15:0] arm_cid = '0;
assign err_if.arm_valid = arm_valid;
assign err_if.arm_sqid = '0;
assign err_if.arm_cid = arm_cid;
assign mbox_if.xjob_valid = 1'b0;
assign mbox_if.xjob_ctx = '0;
assign mbox_if.xjob_to_host = 1'b0;
assign mbox_if.xjob_skip = '0;
assign mbox_if.xjob_len = '0;
assign mbox_if.xjob_buflen = '0;

pln_xfer #(
    .NumIoCtx(NumIoCtx)
) u_dut (
    .clk     (clk),
    .rst_n   (rst_n),
    .ctrl_if (ctrl_if),
    .xfer_if (xfer_if),
    .ctx_if  (ctx_if),
    .mbox_if (mbox_if),
    .dma_if  (dma_if),
    .stage_if(stage_if),
    .pi_if   (pi_if),
    .be_if   (be_if),
    .err_if  (err_if)
);

// MODEL STATE
typedef struct {
  longint unsigned addr;
  int unsigned     bytes;
  bit              last;
  bit              drop;
} seg_t;

typedef struct {
  int unsigned  due;
  int unsigned  chan;
  logic [127:0] data;
  bit           last;
  bit           err;
} beat_t;

typedef struct {
  int unsigned due;
  int unsigned chan;
  bit          err;
} event_t;

typedef struct {
  int unsigned due;
  pi_res_t     res;
} res_t;

typedef struct {
  int unsigned due;
  int unsigned ctx;
} answer_t;

sqe_t            sqes                                [NumIoCtx];
seg_t            expect_seg                          [NumIoCtx]         [$];
seg_t            got_seg                             [NumIoCtx]         [$];
int unsigned     job_blk                             [NumIoCtx];
bit              ev_seen                             [NumIoCtx];
status_t         ev_status                           [NumIoCtx];
int unsigned     ev_blk                              [NumIoCtx];
int unsigned     ev_at                               [NumIoCtx];
bit              cancel_seen                         [NumIoCtx];
int unsigned     credited                            [NumIoCtx];
longint unsigned hmem                                [longint unsigned];
longint unsigned bad_list                            [       $];
longint unsigned bad_data                            [       $];
longint unsigned bad_wdone                           [       $];
int              pi_fail_blk                         [NumIoCtx];
status_t         pi_fail_st                          [NumIoCtx];
bit              pipe_failed                         [NumIoCtx];
int              flag_blk                            [NumIoCtx];
bit              blk_bad                             [ NumChan];
longint unsigned next_page = PageBase;
int unsigned     dispatch_q                          [       $];
beat_t           list_q                              [       $];
event_t          stage_q                             [       $];
event_t          be_q                                [       $];
event_t          wdone_q                             [       $];
res_t            res_q                               [       $];
int unsigned     free_pages = StagePages;

// ZONE APPEND
// The allocation record of every context as pln_ctx keeps it, and the answer
// that the test gives each append: its ALBA, whether it fails and when it
// comes, counted in cycles from the grant of the entry read (-1: in the
// record before the bind, -2: in the grant cycle itself).
alloc_rec_t      alloc_rec                           [NumIoCtx];
longint unsigned ans_alba                            [NumIoCtx];
bit              ans_fail                            [NumIoCtx];
int              ans_delay                           [NumIoCtx];
bit              ans_given                           [NumIoCtx];
bit              bind_seen                           [NumIoCtx];
int unsigned     staged                              [NumIoCtx];  // write blocks whole in staging
int unsigned     bind_at                             [NumIoCtx];
answer_t         answer_q                            [       $];
int unsigned     errors = 0;
int unsigned     seed_val;

// Pacing. With eager set every request is taken in the cycle it is raised,
// and with perf each data path moves 16 bytes a cycle.
bit              eager = 1'b0;
bit              perf = 1'b0;
bit              pipe_hold = 1'b0;  // the block pipe takes no job
int unsigned     host_free_at = 0;
int unsigned     be_free_at = 0;
int unsigned     pipe_free_at = 0;

// An active namespace of 2^20 blocks.
function automatic ns_fmt_t ns_format(input logic lba4k, input logic [6:0] ms, input logic ext,
                                      input logic [1:0] pit);
  return '{
      active: 1'b1,
      nsze: 64'd1 << 20,
      lba4k: lba4k,
      ms: ms,
      ext: ext,
      pit: pit,
      pi_first: 1'b0,
      pi64: 1'b0,
      sts: '0,
      lbstm: '0,
      zoned: 1'b0,
      zse: '0
  };
endfunction

// PROTECTION REFERENCE
function automatic int unsigned pi_size_of(input ns_fmt_t f);
  return f.pi64 ? 16 : 8;
endfunction

// A Dataset Management range list moves as one plain write block of
// (NR + 1) x 16 bytes, whatever the namespace's format.
function automatic bit is_dsm(input sqe_t s);
  return s.opc == OPC_NVM_DSM;
endfunction

function automatic int unsigned dsm_bytes(input sqe_t s);
  return (int'(s.cdw10[7:0]) + 1) * 16;
endfunction

// A Zone Append on a zoned namespace moves its data as a Write does. With
// PIREMAP and type 1 or 2 its PI carries the remapped reference tag.
function automatic bit is_append(input sqe_t s, input ns_fmt_t f);
  return (s.opc == OPC_ZNS_APPEND) && f.zoned;
endfunction

function automatic bit is_remap(input sqe_t s, input ns_fmt_t f);
  return is_append(s, f) && s.cdw12[PiremapBit] && (f.pit == 1 || f.pit == 2) && f.ms != 0;
endfunction

function automatic bit to_media_of(input sqe_t s, input ns_fmt_t f);
  return (s.opc == OPC_NVM_WRITE) || (s.opc == OPC_NVM_COMPARE) || is_append(s, f);
endfunction

function automatic pi_op_e ref_op(input sqe_t s, input ns_fmt_t f);
  automatic bit write = to_media_of(s, f);
  automatic bit pract = s.cdw12[29];
  if (is_dsm(s) || f.pit == 0 || f.ms == 0) return PI_OP_NONE;
  if (!pract) return is_remap(s, f) ? PI_OP_REMAP : PI_OP_CHECK;
  if (f.ms == pi_size_of(f)) return write ? PI_OP_INSERT : PI_OP_STRIP;
  return write ? PI_OP_OVWR : PI_OP_CHECK;
endfunction

// The tag field of block blk is the storage tag over a reference tag of R
// bits, which counts modulo 2^R for types 1 and 2.
function automatic logic [47:0] ref_srtag(input sqe_t s, input ns_fmt_t f, input int unsigned blk);
  automatic longint unsigned field = f.pi64 ? {s.rsvd2[47:32], s.cdw14} : s.cdw14;
  automatic int unsigned r = f.pi64 ? 48 - f.sts : 32;
  automatic longint unsigned span = 64'd1 << r;
  automatic longint unsigned ref_tag = field % span;
  if (is_dsm(s)) return '0;
  if (f.pit != 2'd3) ref_tag = (ref_tag + blk) % span;
  return 48'(field - (field % span) + ref_tag);
endfunction

// The remapped tag field of block blk: the reference tag is
// ILBRT + (ALBA - ZSLBA) + blk modulo 2^R, with ZSLBA the first LBA of the
// ALBA's zone, and the storage tag is kept.
function automatic logic [47:0] ref_rtag(input sqe_t s, input ns_fmt_t f, input int unsigned blk,
                                         input longint unsigned alba);
  automatic longint unsigned field = f.pi64 ? {s.rsvd2[47:32], s.cdw14} : s.cdw14;
  automatic int unsigned r = f.pi64 ? 48 - f.sts : 32;
  automatic longint unsigned span = 64'd1 << r;
  automatic longint unsigned zone = 64'd1 << f.zse;
  automatic longint unsigned ref_tag = (field % span + alba % zone + blk) % span;
  return 48'(field - (field % span) + ref_tag);
endfunction

// Storage tag bit k is checked at bit 48 - STS + k when LBSTM bit k is set.
function automatic logic [47:0] ref_stag_mask(input sqe_t s, input ns_fmt_t f);
  automatic logic [47:0] mask = '0;
  if (is_dsm(s)) return mask;
  if (f.pit == 0 || f.ms == 0 || !f.pi64 || !s.cdw12[24] || !s.cdw12[27]) return mask;
  for (int unsigned k = 0; k < f.sts; k++) mask[48-f.sts+k] = f.lbstm[k];
  return mask;
endfunction

function automatic longint unsigned alloc_page();
  automatic longint unsigned page = next_page;
  next_page += 64'h3000;
  return page;
endfunction

function automatic int unsigned stage_pages_of(input bit to_media, input logic lba4k,
                                               input logic [6:0] ms, input pi_op_e op);
  automatic int unsigned bytes = lba4k ? 4096 : 512;
  if (!to_media) bytes += ms;
  else if (op != PI_OP_INSERT) bytes += ms;
  return (bytes + 255) / 256;
endfunction

// Model state of a new command. The caller sets sqes and expect_seg.
function automatic void clear_cmd(input int unsigned ctx);
  job_blk[ctx]     = 0;
  staged[ctx]      = 0;
  credited[ctx]    = 0;
  ev_seen[ctx]     = 1'b0;
  pi_fail_blk[ctx] = -1;
  flag_blk[ctx]    = -1;
endfunction

task automatic go(input int unsigned ctx);
  dispatch_q.push_back(ctx);
endtask

// ENTRY READS AND ALLOCATION ANSWERS
// A read returns the record as it was before its grant cycle. An answer
// comes at most one a cycle and writes the record as it is pulsed. A delay of
// 0 pulses in the cycle after the grant, so delays up to about 4 land while
// the bind is in the binder's stages.
logic              pulse_valid = 1'b0;
logic [CtxW-1:0]   pulse_ctx;
logic              grant_answer;
logic [CtxW-1:0]   grant_ctx;

assign grant_ctx = ctx_if.xrd_ctx;
assign grant_answer = rst_n && ctx_if.xrd_valid && ctx_if.xrd_ready && !pulse_valid &&
    (ans_delay[grant_ctx] == -2) && !ans_given[grant_ctx];
assign ctx_if.alloc_valid = pulse_valid || grant_answer;
assign ctx_if.alloc_ctx = pulse_valid ? pulse_ctx : grant_ctx;
assign ctx_if.alloc_ok = !ans_fail[ctx_if.alloc_ctx];
assign ctx_if.alloc_lba = ans_alba[ctx_if.alloc_ctx][47:0];

function automatic void give_answer(input int unsigned c);
  alloc_rec[c] = '{done: 1'b1, ok: !ans_fail[c], lba: ans_alba[c][47:0]};
  ans_given[c] = 1'b1;
endfunction

always @(posedge clk) begin
  ctx_if.xrd_rvalid <= ctx_if.xrd_valid && ctx_if.xrd_ready;
  if (ctx_if.xrd_valid && ctx_if.xrd_ready) begin
    automatic int unsigned c = ctx_if.xrd_ctx;
    ctx_if.xrd_sqe   <= sqes[c];
    ctx_if.xrd_alloc <= alloc_rec[c];
    bind_seen[c] = 1'b1;
    bind_at[c]   = now;
    if (grant_answer) begin
      give_answer(c);
    end else if (is_append(sqes[c], mbox_if.ns_fmt[sqes[c].nsid-1]) && !ans_given[c] &&
                 ans_delay[c] != -1) begin
      answer_t a;
      a.due = (ans_delay[c] < 0) ? now : now + ans_delay[c];
      a.ctx = c;
      answer_q.push_back(a);
    end
  end
  if (pulse_valid) give_answer(pulse_ctx);
  pulse_valid <= 1'b0;
  if (rst_n) begin
    automatic int pick = -1;
    foreach (answer_q[i]) if (pick < 0 && answer_q[i].due <= now) pick = i;
    if (pick >= 0) begin
      pulse_valid <= 1'b1;
      pulse_ctx   <= answer_q[pick].ctx;
      answer_q.delete(pick);
    end
  end
end
assign ctx_if.xrd_ready = 1'b1;

// Set up the answer of an append. A negative delay puts it in the record
// before the bind.
function automatic void set_answer(input int unsigned ctx, input longint unsigned alba,
                                   input bit fail, input int delay);
  ans_alba[ctx]  = alba;
  ans_fail[ctx]  = fail;
  ans_delay[ctx] = delay;
  ans_given[ctx] = delay == -1;
  alloc_rec[ctx] = (delay == -1) ? '{done: 1'b1, ok: !fail, lba: alba[47:0]} : '0;
endfunction

// EVENTS
bit xev_ready_rnd;
always @(posedge clk) xev_ready_rnd <= perf || (($urandom % 4) != 0);
assign ctx_if.xev_ready = eager || xev_ready_rnd;

always @(posedge clk) begin
  if (rst_n && ctx_if.xev_valid && ctx_if.xev_ready) begin
    automatic int unsigned c = ctx_if.xev.ctx;
    if (ev_seen[c]) begin
      $error("ctx %0d: second xfer event", c);
      errors++;
    end
    ev_seen[c]   = 1'b1;
    ev_status[c] = ctx_if.xev.status;
    ev_blk[c]    = ctx_if.xev.blk;
    ev_at[c]     = now;
  end
end

// DISPATCH
always @(posedge clk) begin
  if (!rst_n) begin
    xfer_if.cmd_valid <= 1'b0;
  end else if (!xfer_if.cmd_valid || xfer_if.cmd_ready) begin
    if (dispatch_q.size() != 0) begin
      xfer_if.cmd_valid <= 1'b1;
      xfer_if.cmd_ctx   <= dispatch_q.pop_front();
    end else begin
      xfer_if.cmd_valid <= 1'b0;
    end
  end
end

// HOST READS
// Like pln_dma, the models take no request under halt.
bit xrd_ready_rnd;
always @(posedge clk) xrd_ready_rnd <= perf || (($urandom % 5) != 0);
assign dma_if.xrd_ready = (eager || xrd_ready_rnd) && !ctrl_if.halt;

always @(posedge clk) begin
  if (rst_n && dma_if.xrd_valid && dma_if.xrd_ready) begin
    if (dma_if.xrd_list) begin
      automatic int unsigned beats = dma_if.xrd_bytes / 16;
      automatic int unsigned due = now + ListLat;
      if (dma_if.xrd_addr[3:0] != 0 || dma_if.xrd_bytes == 0 || dma_if.xrd_bytes > 64 ||
          (dma_if.xrd_bytes % 16) != 0 ||
          ((dma_if.xrd_addr % 4096) + dma_if.xrd_bytes) > 4096) begin
        $error("bad list read %h %0d", dma_if.xrd_addr, dma_if.xrd_bytes);
        errors++;
      end
      if (list_q.size() != 0 && list_q[$].due > due) due = list_q[$].due;
      for (int unsigned b = 0; b < beats; b++) begin
        beat_t bt;
        automatic longint unsigned a = dma_if.xrd_addr + b * 16;
        bt.due = due + b;
        bt.chan = dma_if.xrd_chan;
        bt.data = {
          hmem.exists(a + 8) ? hmem[a+8] : 64'hDEAD_BEEF_DEAD_BEEF,
          hmem.exists(a) ? hmem[a] : 64'hDEAD_BEEF_DEAD_BEEF
        };
        bt.last = (b == beats - 1);
        bt.err = 1'b0;
        foreach (bad_list[i]) if (bad_list[i] == a) bt.err = 1'b1;
        list_q.push_back(bt);
      end
    end else begin
      seg_t   s;
      event_t ev;
      s.addr  = dma_if.xrd_addr;
      s.bytes = dma_if.xrd_bytes;
      s.last  = dma_if.xrd_blk_last;
      got_seg[dma_if.xrd_ctx].push_back(s);
      foreach (bad_data[i]) if (bad_data[i] == dma_if.xrd_addr) blk_bad[dma_if.xrd_chan] = 1'b1;
      if (perf) begin
        host_free_at = ((host_free_at > now + DataLat) ? host_free_at : now + DataLat) +
            (dma_if.xrd_bytes + 15) / 16;
      end
      if (dma_if.xrd_blk_last) begin
        ev.due  = perf ? host_free_at : now + DataLat;
        ev.chan = dma_if.xrd_chan;
        ev.err  = blk_bad[dma_if.xrd_chan];
        if (stage_q.size() != 0 && stage_q[$].due > ev.due) ev.due = stage_q[$].due;
        stage_q.push_back(ev);
        blk_bad[dma_if.xrd_chan] = 1'b0;
      end
    end
  end
end

always @(posedge clk) begin
  if (!rst_n) begin
    dma_if.lrsp_valid <= 1'b0;
  end else begin
    dma_if.lrsp_valid <= 1'b0;
    if (list_q.size() != 0 && list_q[0].due <= now) begin
      automatic beat_t bt = list_q.pop_front();
      dma_if.lrsp_valid <= 1'b1;
      dma_if.lrsp_chan  <= bt.chan;
      dma_if.lrsp_data  <= bt.data;
      dma_if.lrsp_last  <= bt.last;
      dma_if.lrsp_err   <= bt.err;
    end
  end
end

// HOST WRITES
bit xwr_ready_rnd;
always @(posedge clk) xwr_ready_rnd <= perf || (($urandom % 3) != 0);
assign dma_if.xwr_ready = (eager || xwr_ready_rnd) && !ctrl_if.halt;

always @(posedge clk) begin
  if (rst_n && dma_if.xwr_valid && dma_if.xwr_ready) begin
    seg_t   s;
    event_t ev;
    s.addr  = dma_if.xwr_addr;
    s.bytes = dma_if.xwr_bytes;
    s.last  = dma_if.xwr_blk_last;
    s.drop  = dma_if.xwr_drop;
    got_seg[dma_if.xwr_ctx].push_back(s);
    ev.due  = now + WdoneLat;
    ev.chan = dma_if.xwr_chan;
    ev.err  = 1'b0;
    foreach (bad_wdone[i]) if (bad_wdone[i] == dma_if.xwr_addr) ev.err = 1'b1;
    if (wdone_q.size() != 0 && wdone_q[$].due > ev.due) ev.due = wdone_q[$].due;
    // A dropped request writes nothing and has no wdone.
    if (!dma_if.xwr_drop) wdone_q.push_back(ev);
  end
end

always @(posedge clk) begin
  if (!rst_n) begin
    dma_if.wdone_valid <= 1'b0;
  end else begin
    dma_if.wdone_valid <= 1'b0;
    if (wdone_q.size() != 0 && wdone_q[0].due <= now) begin
      automatic event_t ev = wdone_q.pop_front();
      dma_if.wdone_valid <= 1'b1;
      dma_if.wdone_chan  <= ev.chan;
      dma_if.wdone_err   <= ev.err;
    end
  end
end

// STAGING
// Like pln_stage, the model grants nothing while init_req clears it.
// stage_hold withholds every grant, as a staging full of other commands'
// pages would.
logic stage_clr_q;
bit   stage_hold = 1'b0;
always @(posedge clk) stage_clr_q <= ctrl_if.init_req;
assign stage_if.rsv_ready = stage_if.rsv_valid && (stage_if.rsv_pages <= free_pages) &&
    !ctrl_if.init_req && !stage_clr_q && !stage_hold;

always @(posedge clk) begin
  if (rst_n && stage_if.rsv_valid && stage_if.rsv_ready) free_pages -= stage_if.rsv_pages;
end

// A block whose host reads failed is reported with blk_err, in order with
// the other blocks of its channel.
always @(posedge clk) begin
  if (!rst_n) begin
    stage_if.blk_valid <= 1'b0;
    stage_if.blk_err   <= 1'b0;
  end else begin
    stage_if.blk_valid <= 1'b0;
    stage_if.blk_err   <= 1'b0;
    if (stage_q.size() != 0 && stage_q[0].due <= now) begin
      automatic event_t ev = stage_q.pop_front();
      stage_if.blk_valid <= 1'b1;
      stage_if.blk_chan  <= ev.chan;
      stage_if.blk_err   <= ev.err;
      staged[xfer_if.chan_ctx[ev.chan]]++;
    end else if (be_q.size() != 0 && be_q[0].due <= now) begin
      automatic event_t ev = be_q.pop_front();
      stage_if.blk_valid <= 1'b1;
      stage_if.blk_chan  <= ev.chan;
    end
  end
end

// BACKEND
bit credit_ready_rnd;
always @(posedge clk) credit_ready_rnd <= perf || (($urandom % 4) != 0);
assign be_if.credit_ready = eager || credit_ready_rnd;
assign be_if.cancel_ready = 1'b1;

always @(posedge clk) begin
  // Under halt the backend drops credits and the blocks it has not sent.
  if (ctrl_if.halt) be_q.delete();
  if (rst_n && be_if.credit_valid && be_if.credit_ready && !ctrl_if.halt) begin
    event_t ev;
    automatic bit found = 1'b0;
    for (int unsigned c = 0; c < NumChan; c++) begin
      if (xfer_if.chan_busy[c] && xfer_if.chan_ctx[c] == be_if.credit_tag) begin
        ev.chan = c;
        found   = 1'b1;
      end
    end
    if (!found) begin
      $error("credit for unbound ctx %0d", be_if.credit_tag);
      errors++;
    end
    // After a cancel the backend starts no other block of the command, so a
    // later credit is never answered.
    if (cancel_seen[be_if.credit_tag]) begin
      $error("ctx %0d: credit after the cancel", be_if.credit_tag);
      errors++;
      found = 1'b0;
    end
    credited[be_if.credit_tag]++;
    ev.due = now + BeLat;
    if (perf) begin
      be_free_at = ((be_free_at > now + BeLat) ? be_free_at : now + BeLat) + 256;
      ev.due = be_free_at;
    end
    ev.err = 1'b0;
    if (be_q.size() != 0 && be_q[$].due > ev.due) ev.due = be_q[$].due;
    if (found) be_q.push_back(ev);
  end
  if (rst_n && be_if.cancel_valid && be_if.cancel_ready) begin
    automatic int unsigned c = be_if.cancel_tag;
    cancel_seen[c] = 1'b1;
    // The cancel of an append waits for a successful answer.
    if (is_append(sqes[c], mbox_if.ns_fmt[sqes[c].nsid-1]) && (!ans_given[c] || ans_fail[c])) begin
      $error("ctx %0d: cancel of an append, answer given %0d failed %0d", c, ans_given[c],
             ans_fail[c]);
      errors++;
    end
    // A read whose every block is credited ends at the backend, which may
    // have returned its status and reused the tag by now.
    if (credited[c] != 0 && credited[c] == sqes[c].cdw12[15:0] + 1) begin
      $error("ctx %0d: cancel after every block is credited", c);
      errors++;
    end
    // After a cancel the backend starts no block of the command, credited or not.
    for (int i = be_q.size() - 1; i >= 0; i--) begin
      if (xfer_if.chan_ctx[be_q[i].chan] == be_if.cancel_tag) be_q.delete(i);
    end
  end
end

// BLOCK PIPE
bit job_ready_rnd;
always @(posedge clk) job_ready_rnd <= ($urandom % 3) != 0;
assign pi_if.job_ready = !pipe_hold && (eager || (perf ? (pipe_free_at <= now) : job_ready_rnd));

always @(posedge clk) begin
  if (rst_n && pi_if.job_valid && pi_if.job_ready) begin
    automatic pi_job_t j = pi_if.job;
    res_t r;
    automatic int unsigned c = j.ctx;
    automatic ns_fmt_t f = mbox_if.ns_fmt[sqes[c].nsid-1];
    automatic bit dsm = is_dsm(sqes[c]);
    automatic bit app = is_append(sqes[c], f);
    if (dsm) f = '0;
    if (app && !ans_given[c]) begin
      $error("ctx %0d: append block %0d before its allocation answer", c, j.blk);
      errors++;
    end
    // A staged block of a failed append is read and dropped (a flagged
    // discard), and a block without host reads is freed unread.
    if (app && ans_fail[c] && (!j.discard || j.nodata || (j.flag != (j.blk < staged[c])))) begin
      $error("ctx %0d: block %0d of a failed append: discard %0d nodata %0d flag %0d, %0d staged",
             c, j.blk, j.discard, j.nodata, j.flag, staged[c]);
      errors++;
    end
    if (!app && j.discard && j.flag) begin
      $error("ctx %0d: flagged discard of block %0d", c, j.blk);
      errors++;
    end
    if (j.blk != job_blk[c]) begin
      $error("ctx %0d: job block %0d, expected %0d", c, j.blk, job_blk[c]);
      errors++;
    end
    if (j.first != (j.blk == 0) || j.to_media != (to_media_of(sqes[c], f) || dsm)) begin
      $error("ctx %0d: job flags", c);
      errors++;
    end
    if (j.ns != sqes[c].nsid - 1 || j.dsm != dsm) begin
      $error("ctx %0d: job namespace %0d dsm %0d", c, j.ns, j.dsm);
      errors++;
    end
    if (dsm ? (j.frame_beats != dsm_bytes(sqes[c]) / 16 || !j.last || j.lba4k || j.ms != 0 ||
               j.pit != 0 || j.prchk != 0 || j.lbat != 0 || j.lbatm != 0) :
              (j.frame_beats != 0)) begin
      $error("ctx %0d: job frame of %0d beats, last %0d ms %0d pit %0d prchk %0d", c,
             j.frame_beats, j.last, j.ms, j.pit, j.prchk);
      errors++;
    end
    if (j.nodata && !j.flag) begin
      $error("ctx %0d: block %0d without data is not flagged", c, j.blk);
      errors++;
    end
    if (j.op != ref_op(sqes[c], f) || j.pi64 != f.pi64 || j.sts != f.sts) begin
      $error("ctx %0d: operation %s pi64 %0d sts %0d, expected %s", c, j.op.name(), j.pi64, j.sts,
             ref_op(sqes[c], f).name());
      errors++;
    end
    if (app && ans_fail[c]) begin
      // The tags of a dropped block do not matter.
    end else if (is_remap(sqes[c], f) && sqes[c].cdw12[29]) begin
      if (j.srtag != ref_rtag(sqes[c], f, j.blk, ans_alba[c]) || j.remap != '0) begin
        $error("ctx %0d block %0d: generated tag field %h remap %h, expected %h", c, j.blk,
               j.srtag, j.remap, ref_rtag(sqes[c], f, j.blk, ans_alba[c]));
        errors++;
      end
    end else if (j.srtag != ref_srtag(sqes[c], f, j.blk)) begin
      $error("ctx %0d block %0d: tag field %h, expected %h", c, j.blk, j.srtag,
             ref_srtag(sqes[c], f, j.blk));
      errors++;
    end else if (j.remap != ((j.op == PI_OP_REMAP) ? ref_rtag(sqes[c], f, j.blk, ans_alba[c]) : '0)) begin
      $error("ctx %0d block %0d: remapped tag field %h, expected %h", c, j.blk, j.remap,
             ref_rtag(sqes[c], f, j.blk, ans_alba[c]));
      errors++;
    end
    if (j.stag_mask != ref_stag_mask(sqes[c], f)) begin
      $error("ctx %0d: storage tag mask %h, expected %h", c, j.stag_mask, ref_stag_mask(sqes[c], f));
      errors++;
    end
    job_blk[c]++;
    if (perf) pipe_free_at = now + (j.lba4k ? 256 : 32);
    if (!j.nodata) begin
      free_pages += dsm ? (dsm_bytes(sqes[c]) + 255) / 256 :
          stage_pages_of(j.to_media, j.lba4k, j.ms, j.op);
    end
    if (j.flag && !j.nodata && !j.discard) flag_blk[c] = j.blk;
    r.due         = now + ResLat;
    r.res.chan    = j.chan;
    r.res.blk     = j.blk;
    r.res.dropped = j.to_media && pipe_failed[c];
    r.res.status  = ST_SUCCESS;
    if (!r.res.dropped && !j.discard && pi_fail_blk[c] == int'(j.blk)) r.res.status = pi_fail_st[c];
    if (j.to_media && (j.flag || r.res.status != ST_SUCCESS)) pipe_failed[c] = 1'b1;
    res_q.push_back(r);
  end
end

always @(posedge clk) begin
  if (!rst_n) begin
    pi_if.res_valid <= 1'b0;
  end else begin
    pi_if.res_valid <= 1'b0;
    if (res_q.size() != 0 && res_q[0].due <= now) begin
      automatic res_t r = res_q.pop_front();
      pi_if.res_valid <= 1'b1;
      pi_if.res       <= r.res;
    end
  end
end

// TRACE
always @(posedge clk) begin
  if ($test$plusargs("trace") && rst_n) begin
    if (ctx_if.xrd_valid && ctx_if.xrd_ready) $display("%0d bind ctx %0d", now, ctx_if.xrd_ctx);
    if (stage_if.rsv_valid && stage_if.rsv_ready)
      $display("%0d rsv chan %0d pages %0d", now, stage_if.rsv_chan, stage_if.rsv_pages);
    if (dma_if.xrd_valid && dma_if.xrd_ready)
      $display(
          "%0d xrd list %0d chan %0d addr %h bytes %0d last %0d",
          now,
          dma_if.xrd_list,
          dma_if.xrd_chan,
          dma_if.xrd_addr,
          dma_if.xrd_bytes,
          dma_if.xrd_blk_last
      );
    if (dma_if.lrsp_valid)
      $display(
          "%0d lrsp chan %0d data %h err %0d",
          now,
          dma_if.lrsp_chan,
          dma_if.lrsp_data,
          dma_if.lrsp_err
      );
    if (dma_if.xwr_valid && dma_if.xwr_ready)
      $display(
          "%0d xwr chan %0d addr %h bytes %0d last %0d",
          now,
          dma_if.xwr_chan,
          dma_if.xwr_addr,
          dma_if.xwr_bytes,
          dma_if.xwr_blk_last
      );
    if (stage_if.blk_valid)
      $display("%0d blk chan %0d err %0d", now, stage_if.blk_chan, stage_if.blk_err);
    if (pi_if.job_valid && pi_if.job_ready)
      $display(
          "%0d job chan %0d ctx %0d blk %0d nodata %0d flag %0d",
          now,
          pi_if.job.chan,
          pi_if.job.ctx,
          pi_if.job.blk,
          pi_if.job.nodata,
          pi_if.job.flag
      );
    if (be_if.credit_valid && be_if.credit_ready)
      $display("%0d credit %0d", now, be_if.credit_tag);
    if (ctx_if.xev_valid && ctx_if.xev_ready)
      $display(
          "%0d xev ctx %0d status %h blk %0d",
          now,
          ctx_if.xev.ctx,
          ctx_if.xev.status,
          ctx_if.xev.blk
      );
  end
end

// CONTROL
initial begin
  ctrl_if.init_req = 1'b0;
  ctrl_if.halt     = 1'b0;
  ctrl_if.run      = 1'b1;
end

// RESET AND INIT
// The seed applies to the calling process only, so the random ready patterns of
// the models leave the scenario's numbers alone.
task automatic start_unit();
  if (!$value$plusargs("seed=%d", seed_val)) seed_val = 1;
  void'($urandom(seed_val));
  repeat (4) @(posedge clk);
  rst_n = 1'b1;
  @(posedge clk);
  init_unit();
  wait (ctrl_if.xfer_init_done);
endtask

task automatic init_unit();
  ctrl_if.init_req = 1'b1;
  @(posedge clk);
  ctrl_if.init_req = 1'b0;
endtask

// COMPLETION CHECKS
task automatic wait_events(input int unsigned count, input int unsigned limit, input string what);
  fork
    begin
      for (int unsigned i = 0; i < count; i++) wait (ev_seen[i]);
      repeat (50) @(posedge clk);
    end
    begin
      repeat (limit) @(posedge clk);
      $error("%s", what);
      errors++;
    end
  join_any
  disable fork;
endtask

// Without prefix the segments must match exactly. With prefix the unit may
// stop early, but only at the end of a block.
function automatic void check_segs(input int unsigned ctx, input bit prefix);
  if (prefix && got_seg[ctx].size() <= expect_seg[ctx].size()) begin
    for (int unsigned k = 0; k < got_seg[ctx].size(); k++) begin
      if (got_seg[ctx][k] != expect_seg[ctx][k]) begin
        $error("ctx %0d seg %0d differs", ctx, k);
        errors++;
      end
    end
    if (got_seg[ctx].size() != 0 && !got_seg[ctx][$].last) begin
      $error("ctx %0d: reads stop inside a block", ctx);
      errors++;
    end
  end else if (got_seg[ctx].size() != expect_seg[ctx].size()) begin
    $error("ctx %0d: %0d segments, expected %0d", ctx, got_seg[ctx].size(),
           expect_seg[ctx].size());
    errors++;
  end else begin
    for (int unsigned k = 0; k < got_seg[ctx].size(); k++) begin
      if (got_seg[ctx][k] != expect_seg[ctx][k]) begin
        $error("ctx %0d seg %0d: %h/%0d/%0d, expected %h/%0d/%0d", ctx, k, got_seg[ctx][k].addr,
               got_seg[ctx][k].bytes, got_seg[ctx][k].last, expect_seg[ctx][k].addr,
               expect_seg[ctx][k].bytes, expect_seg[ctx][k].last);
        errors++;
      end
    end
  end
endfunction

// Outcome of one command against what the test expects of it.
function automatic void check_cmd_outcome(input int unsigned ctx, input status_t status,
                                          input int unsigned blk, input int flag,
                                          input bit cancel, input bit prefix);
  if (!ev_seen[ctx]) begin
    $error("ctx %0d: no xfer event", ctx);
    errors++;
    return;
  end
  if (ev_status[ctx] != status || ev_blk[ctx] != blk) begin
    $error("ctx %0d: status %h blk %0d, expected %h blk %0d", ctx, ev_status[ctx], ev_blk[ctx],
           status, blk);
    errors++;
  end
  if (flag_blk[ctx] != flag) begin
    $error("ctx %0d: flagged block %0d, expected %0d", ctx, flag_blk[ctx], flag);
    errors++;
  end
  if (cancel != cancel_seen[ctx]) begin
    $error("ctx %0d: cancel %0d, expected %0d", ctx, cancel_seen[ctx], cancel);
    errors++;
  end
  check_segs(ctx, prefix);
endfunction

function automatic void check_idle();
  if (free_pages != StagePages) begin
    $error("staging pages leaked: %0d free", free_pages);
    errors++;
  end
  if (!ctrl_if.xfer_idle) begin
    $error("not idle at the end");
    errors++;
  end
endfunction

task automatic report(input string name);
  if (errors == 0) $display("PASS %s", name);
  else $display("FAIL %s: %0d errors", name, errors);
  $finish;
endtask
