// Block accounting of one DMA channel: reservations, issue, jobs, completions and the first error.
module pln_xfer_chan
  import pln_pkg::*;
#(
    parameter int unsigned Index      = 0,
    parameter int unsigned AheadLarge = 2,  // blocks reserved ahead of the pipe, 4 KiB format
    parameter int unsigned AheadSmall = 8   // blocks reserved ahead of the pipe, 512-byte format
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     init,
    input  logic                     halt,
    // COMMAND LOAD
    input  logic                     load,
    input  logic     [     CtxW-1:0] ld_ctx,
    input  logic                     ld_write,
    input  logic     [     BlkW-1:0] ld_nblk,
    // Size, state and layout fields of the format are used at bind only.
    // verilator lint_off UNUSEDSIGNAL
    input  ns_fmt_t                  ld_fmt,
    // verilator lint_on UNUSEDSIGNAL
    input  pi_op_e                   ld_op,
    // The binder folds the storage tag check bit into ld_stag_mask.
    // verilator lint_off UNUSEDSIGNAL
    input  pi_tags_t                 ld_tags,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [   SrTagW-1:0] ld_stag_mask,
    input  logic     [BlkPagesW-1:0] ld_pages,
    input  logic                     ld_mbox,
    input  logic                     ld_dsm,         // the block is a Deallocate range list
    input  logic     [      NsW-1:0] ld_ns,
    input  logic     [     LenW-1:0] ld_prp_bytes,   // mailbox job or range list length
    input  logic                     ld_abort,       // aborted in the wait queue: cancel only
    input  logic                     ld_append,
    input  logic                     ld_rgen,        // PRACT 1 generates the remapped tag
    input  logic                     ld_alloc_done,
    input  logic                     ld_alloc_ok,
    input  logic                     ld_ready,       // block 0 may enter the pipe
    input  logic     [   SrTagW-1:0] ld_rtag,
    output logic                     busy,
    output logic                     mbox,
    output logic     [     CtxW-1:0] ctx,
    output logic                     write,
    output logic     [BlkPagesW-1:0] pages,
    // ZONE APPEND
    output logic                     append,
    output logic     [   SrTagW-1:0] tag_field,      // the tag field of block 0 until the first job
    output logic     [          5:0] zse,
    input  logic                     ans_set,        // the answer of this channel's command
    input  logic                     ans_ok,
    input  logic                     base_wr,        // the remap base, added for this channel
    input  logic     [   SrTagW-1:0] base,
    // WALK ENGINE
    input  logic                     seg_open,       // a block may be reserved
    input  logic                     seg_blk,
    input  logic                     list_fail,
    input  status_t                  list_status,    // with list_fail
    input  logic                     list_partial,   // with list_fail: the block is completed
    input  logic                     list_quiet,
    input  logic                     seg_left,       // the segment queue still holds segments
    output logic                     seg_flush,
    output logic                     list_stop,
    output logic                     sgl_stop,
    // RESERVATION
    output logic                     rsv_req,
    input  logic                     rsv_push,
    input  logic                     rsv_grant,
    // DATA READ ISSUE
    output logic                     iss_ok,
    input  logic                     iss_seg,
    input  logic                     iss_last,
    // CREDITS
    output logic                     credit_req,
    input  logic                     credit_take,
    // STAGING
    input  logic                     stg_blk,
    input  logic                     stg_err,        // the block had a failed host read
    // JOBS
    output logic                     job_req,
    output pi_job_t                  job,
    input  logic                     job_take,
    input  logic                     res_valid,
    input  logic     [     BlkW-1:0] res_blk,
    input  logic                     res_dropped,
    input  status_t                  res_status,
    // HOST WRITES
    input  logic                     xwr_issue,
    input  logic                     xwr_last,
    input  logic                     xwr_drop,       // the request has no wdone
    output logic                     wr_quiet,       // every host write has its wdone
    input  logic                     wdone_valid,
    input  logic                     wdone_last,
    input  logic                     wdone_err,
    // CANCEL
    output logic                     cancel_req,
    input  logic                     cancel_take,
    // DATA PART DONE
    output logic                     xev_req,
    output status_t                  xev_status,
    output logic     [     BlkW-1:0] xev_blk,
    input  logic                     xev_take
);

  localparam int unsigned CntW = BlkW + 1;
  localparam int unsigned AheadW = 5;
  localparam int unsigned OutW = 7;
  // An opened block keeps a segment in the channel's queue until it is
  // reserved, so at most eight blocks are open and not reserved.
  localparam int unsigned OpenW = 5;
  localparam int unsigned LoW = 16;  // low part of the remapped tag step

  // COMMAND
  logic    [      BlkW-1:0] nblk;
  logic    [      CntW-1:0] total;  // nblk + 1, kept in a register off the cancel path
  logic                     lba4k;
  logic    [           6:0] ms;
  logic    [           1:0] pit;
  logic                     pi_first;
  logic                     pi64;
  logic    [           5:0] sts;
  pi_op_e                   op;
  logic    [           2:0] prchk;
  logic    [          15:0] lbat;
  logic    [          15:0] lbatm;
  logic    [    SrTagW-1:0] srtag;
  logic    [    SrTagW-1:0] rtag;  // remapped tag field of the next job
  logic    [    SrTagW-1:0] rtag_step;
  logic    [    SrTagW-1:0] srtag_step;
  logic    [SrTagW-LoW-1:0] srtag_hi_inc;  // the high part stepped, one cycle behind it
  logic                     srtag_wrap;
  logic    [SrTagW-LoW-1:0] rtag_hi_inc;  // the high part stepped, one cycle behind it
  logic                     rtag_wrap;  // the next step carries into the high part
  logic                     ready_arm;  // set ready in the next cycle
  logic                     rgen;
  logic                     ready;  // the next job may enter the pipe
  logic                     alloc;  // the allocation answer is in
  logic                     alloc_fail;  // and it failed
  logic    [    SrTagW-1:0] stag_mask;
  logic    [    SrTagW-1:0] ref_mask;
  logic    [    AheadW-1:0] ahead;
  logic    [           8:0] frame_beats;
  logic                     dsm;
  logic    [       NsW-1:0] ns;

  // PROGRESS
  logic    [      CntW-1:0] seg_cnt;
  logic    [     OpenW-1:0] open_left;  // blocks that may be reserved and are not yet
  logic    [      CntW-1:0] rsv_cnt;
  logic    [      CntW-1:0] iss_cnt;
  logic                     iss_room;  // iss_cnt != rsv_cnt
  logic    [      CntW-1:0] cred_cnt;
  logic    [      CntW-1:0] stg_cnt;
  logic    [      CntW-1:0] job_cnt;
  logic    [      CntW-1:0] res_cnt;
  logic    [      CntW-1:0] wd_blk;
  logic    [    AheadW-1:0] inflight;
  logic    [    AheadW-1:0] xwr_blocks;  // read jobs with host writes still to issue
  logic    [      OutW-1:0] xwr_out;  // host writes without wdone
  logic                     rsv_pend;
  logic                     partial;

  // ERRORS
  logic                     data_stop;
  logic                     list_failed;
  logic                     fail_partial;  // the failing block is sent with its data, flagged
  logic                     fail_rsv;  // every block up to the failure is reserved
  logic                     fail_rsv_now;
  logic    [      CntW-1:0] fail_blk;
  logic                     flag_valid;
  logic    [      CntW-1:0] flag_blk;
  logic                     nodata_sent;
  logic                     cancel_pend;
  logic                     err_valid;
  status_t                  err_status;
  logic    [      BlkW-1:0] err_blk;
  logic                     done_q;
  logic                     fail_flight;  // a failure not yet merged
  logic                     aborted;
  logic                     abort_cancel;
  logic                     stop;  // no new block: a data error or a failed allocation
  logic                     cancel_ok;

  // JOB READINESS
  logic                     in_stage;
  logic                     drain;
  logic                     nodata_now;
  logic    [      CntW-1:0] jobs_target;
  logic                     no_more_rsv;
  logic                     finished;
  logic                     finished_core;
  logic                     res_fail;
  logic                     mbox_grant;
  logic                     rsv_step;
  logic                     iss_step;
  logic    [      CntW-1:0] rsv_cnt_inc;
  logic    [      CntW-1:0] iss_cnt_inc;
  logic    [      CntW-1:0] cred_cnt_inc;

  // Under halt no request leaves the channel. What was issued still counts in
  // when it returns, and init_req clears the rest.
  // A failed allocation stops the channel as a data error does, and its
  // blocks are dropped in the pipe.
  assign stop = data_stop || alloc_fail;
  assign list_stop = stop || aborted || !busy || halt;
  // An SGL block is reserved before all its segments are known, so after a
  // write failure the walk engine still delivers the segments of the block
  // whose reads are under way. A block whose reads have not started gets
  // none, and the walk stops even when it owes that block filler segments.
  assign sgl_stop = (stop && !partial) || aborted || !busy || halt;

  assign rsv_req = busy && !mbox && !halt && !aborted && !rsv_pend && !stop && (open_left != '0) &&
      (inflight < ahead);
  // A mailbox block has fixed pages in the region, so it is granted as soon
  // as it may be reserved.
  assign mbox_grant = busy && mbox && !halt && (open_left != '0);
  assign iss_ok = busy && !halt && write && iss_room && (!stop || partial);
  assign credit_req = busy && !mbox && !halt && !write && (cred_cnt != rsv_cnt);

  // Blocks reserved after a write failure whose reads never started are sent
  // to the pipe as discard jobs, so staging frees their pages unread.
  // A mailbox block to the host is in the region already, and a mailbox block
  // from the host ends in the region and has no job.
  assign in_stage = mbox ? (!write && (rsv_cnt > job_cnt)) : (stg_cnt > job_cnt);
  assign drain = write && stop && !partial && (job_cnt >= iss_cnt) && (job_cnt < rsv_cnt);
  assign nodata_now = write && !mbox && list_failed && !fail_partial && !stop && !nodata_sent &&
      (job_cnt == fail_blk) && (rsv_cnt == fail_blk) && !rsv_pend;
  // An append sends no job before its allocation answer and remap base.
  assign job_req = busy && !halt && ready && (in_stage || drain || nodata_now);

  always_comb begin
    job = '0;
    job.chan = ChanW'(Index);
    job.ctx = ctx;
    job.to_media = write;
    job.first = (job_cnt == '0);
    job.last = (job_cnt == CntW'(nblk)) || nodata_now;
    job.nodata = nodata_now && !in_stage;
    // The pipe reads a flagged block whole from staging, so only a staged
    // block is flagged. A drain discard stays plain, also when the SGL failed
    // inside it, because its pages were never written. After a failed
    // allocation every staged block is flagged and dropped.
    job.flag = (nodata_now && !in_stage) || (write && in_stage && (alloc_fail ||
        (flag_valid && (flag_blk == job_cnt)) || (fail_partial && (fail_blk == job_cnt))));
    job.discard = drain || alloc_fail;
    job.blk = job_cnt[BlkW-1:0];
    job.lba4k = lba4k;
    job.ms = ms;
    job.pit = pit;
    job.pi_first = pi_first;
    job.pi64 = pi64;
    job.sts = sts;
    job.op = op;
    job.prchk = prchk;
    job.srtag = rgen ? rtag : srtag;
    job.stag_mask = stag_mask;
    job.lbat = lbat;
    job.lbatm = lbatm;
    job.frame_beats = frame_beats;
    job.dsm = dsm;
    job.ns = ns;
    job.remap = (op == PI_OP_REMAP) ? rtag : '0;
  end

  // The backend drops credited blocks that it has not started when the cancel
  // arrives, so the cancel waits until every credited block is in staging.
  // A read whose every block is credited ends at the backend without a
  // cancel, and its status may then come at any time, so its pending cancel
  // is dropped at the last credit.
  // The cancel of an append waits for a successful allocation answer, because
  // a failed one ends the command on its own and must never meet a cancel.
  assign cancel_ok = !append || (alloc && !alloc_fail);
  assign cancel_req = busy && !halt && (cancel_pend || abort_cancel) && cancel_ok && no_more_rsv &&
      (cred_cnt == rsv_cnt) && (stg_cnt == cred_cnt);

  // COMPLETION
  assign jobs_target = (mbox && write) ? '0 :
      (write && list_failed && !fail_partial && (!stop || nodata_sent)) ? rsv_cnt + 1'b1 : rsv_cnt;
  assign no_more_rsv = !rsv_pend && (stop || aborted || (rsv_cnt == total) ||
      (list_failed && fail_rsv));
  // Segments left after a failure are popped before the channel is released.
  assign finished_core = busy && no_more_rsv && (job_cnt == jobs_target) && (res_cnt == job_cnt) &&
      (xwr_blocks == '0) && (xwr_out == '0) && !cancel_pend && !abort_cancel && list_quiet &&
      !partial &&
      (write || mbox || (cred_cnt == rsv_cnt)) && !(mbox && write && (stg_cnt != rsv_cnt)) &&
      !fail_flight;
  assign finished = finished_core && !seg_left;
  assign seg_flush = finished_core && seg_left;

  // An append that an Abort caught in the wait queue reports Command Abort
  // Requested even when its allocation then failed, and pln_ctx keeps that
  // status over the failed allocation. Otherwise the status of a failed
  // allocation is fixed by pln_ctx, and the data part reports success.
  assign xev_req = busy && done_q;
  assign xev_status = aborted ? ST_ABORT_REQUESTED : alloc_fail ? ST_SUCCESS :
      err_valid ? err_status : ST_SUCCESS;
  assign xev_blk = (err_valid && !aborted && !alloc_fail) ? err_blk : '0;

  // ABORT IN THE WAIT QUEUE
  // The command holds the channel only to cancel its descriptor and report.
  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      aborted      <= 1'b0;
      abort_cancel <= 1'b0;
    end else if (load) begin
      aborted      <= ld_abort;
      abort_cancel <= ld_abort;
    end else if (cancel_take || alloc_fail) begin
      abort_cancel <= 1'b0;
    end
  end

  assign wr_quiet = (xwr_out == '0);

  assign res_fail = res_valid && !res_dropped && (res_status != ST_SUCCESS);

  // COMMAND REGISTERS
  assign ref_mask = pi_ref_mask(pi64, sts);

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      busy        <= 1'b0;
      ctx         <= '0;
      write       <= 1'b0;
      pages       <= '0;
      nblk        <= '0;
      total       <= '0;
      lba4k       <= 1'b0;
      ms          <= '0;
      pit         <= '0;
      pi_first    <= 1'b0;
      pi64        <= 1'b0;
      sts         <= '0;
      op          <= PI_OP_NONE;
      prchk       <= '0;
      lbat        <= '0;
      lbatm       <= '0;
      srtag       <= '0;
      rtag        <= '0;
      rgen        <= 1'b0;
      zse         <= '0;
      stag_mask   <= '0;
      ahead       <= '0;
      mbox        <= 1'b0;
      frame_beats <= '0;
      dsm         <= 1'b0;
      ns          <= '0;
    end else if (load) begin
      busy        <= 1'b1;
      ctx         <= ld_ctx;
      write       <= ld_write;
      pages       <= ld_pages;
      nblk        <= ld_nblk;
      total       <= CntW'(ld_nblk) + 1'b1;
      lba4k       <= ld_fmt.lba4k;
      ms          <= ld_fmt.ms;
      pit         <= ld_fmt.pit;
      pi_first    <= ld_fmt.pi_first;
      pi64        <= ld_fmt.pi64;
      sts         <= ld_fmt.sts;
      op          <= ld_op;
      prchk       <= ld_tags.prchk;
      lbat        <= ld_tags.lbat;
      lbatm       <= ld_tags.lbatm;
      srtag       <= ld_tags.srtag;
      rtag        <= ld_rtag;
      rgen        <= ld_rgen;
      zse         <= ld_fmt.zse;
      stag_mask   <= ld_stag_mask;
      ahead       <= ld_fmt.lba4k ? AheadW'(AheadLarge) : AheadW'(AheadSmall);
      mbox        <= ld_mbox;
      frame_beats <= (ld_mbox || ld_dsm) ? 9'((ld_prp_bytes + LenW'(15)) >> 4) : '0;
      dsm         <= ld_dsm;
      ns          <= ld_ns;
    end else begin
      if (xev_take) busy <= 1'b0;
      // The reference tag wraps within its R bits, and the storage tag above
      // it never changes.
      if (job_take && (pit != 2'd3)) srtag <= srtag_step;
      if (base_wr) rtag <= (srtag & ~ref_mask) | (base & ref_mask);
      else if (job_take && (pit != 2'd3)) rtag <= rtag_step;
    end
  end

  // TAG STEPS
  // The low 16 bits step at every job, and the high part takes its stepped
  // copy when they wrap. The copy is registered from the high part, so it is
  // one cycle late after a load or a base, and the ready bit is set a cycle
  // after both to cover it. Within a command the low bits wrap at most once,
  // because a command has at most 256 blocks.
  assign srtag_wrap = ref_mask[LoW] && (srtag[LoW-1:0] == '1);
  assign srtag_step[LoW-1:0] = (srtag[LoW-1:0] & ~ref_mask[LoW-1:0]) |
      ((srtag[LoW-1:0] + 1'b1) & ref_mask[LoW-1:0]);
  assign srtag_step[SrTagW-1:LoW] = srtag_wrap ? srtag_hi_inc : srtag[SrTagW-1:LoW];

  assign rtag_wrap = ref_mask[LoW] && (rtag[LoW-1:0] == '1);
  assign rtag_step[LoW-1:0] = (rtag[LoW-1:0] & ~ref_mask[LoW-1:0]) |
      ((rtag[LoW-1:0] + 1'b1) & ref_mask[LoW-1:0]);
  assign rtag_step[SrTagW-1:LoW] = rtag_wrap ? rtag_hi_inc : rtag[SrTagW-1:LoW];

  always_ff @(posedge clk) begin
    srtag_hi_inc <= (srtag[SrTagW-1:LoW] & ~ref_mask[SrTagW-1:LoW]) |
        ((srtag[SrTagW-1:LoW] + 1'b1) & ref_mask[SrTagW-1:LoW]);
    rtag_hi_inc <= (rtag[SrTagW-1:LoW] & ~ref_mask[SrTagW-1:LoW]) |
        ((rtag[SrTagW-1:LoW] + 1'b1) & ref_mask[SrTagW-1:LoW]);
  end

  assign tag_field = srtag;

  // ZONE APPEND
  // The answer is either in the record at the load or comes later for the
  // bound channel. A failed answer lets the channel drop its blocks at once,
  // and a successful one waits for its remap base. Other commands are ready
  // in the cycle after the load.
  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      append     <= 1'b0;
      alloc      <= 1'b0;
      alloc_fail <= 1'b0;
      ready      <= 1'b0;
      ready_arm  <= 1'b0;
    end else if (load) begin
      append     <= ld_append;
      alloc      <= ld_append && ld_alloc_done;
      alloc_fail <= ld_append && ld_alloc_done && !ld_alloc_ok;
      ready      <= 1'b0;
      ready_arm  <= ld_ready;
    end else if (xev_take) begin
      append     <= 1'b0;
      alloc      <= 1'b0;
      alloc_fail <= 1'b0;
      ready      <= 1'b0;
      ready_arm  <= 1'b0;
    end else begin
      if (ans_set && append) begin
        alloc      <= 1'b1;
        alloc_fail <= !ans_ok;
        if (!ans_ok) ready <= 1'b1;
      end
      ready_arm <= base_wr && append;
      if (ready_arm) ready <= 1'b1;
    end
  end

  // PROGRESS COUNTERS
  assign rsv_step = rsv_grant || mbox_grant;
  assign iss_step = iss_seg && iss_last;
  assign rsv_cnt_inc = rsv_cnt + 1'b1;
  assign iss_cnt_inc = iss_cnt + 1'b1;
  assign cred_cnt_inc = cred_cnt + 1'b1;

  // The issue grant comes back late from the scheduler's arbiter, and the
  // reservation grant late from staging, so the compare behind iss_ok is
  // registered. It is formed for each outcome of the two grants from the
  // counters alone, and the grants only select one. Both steps together
  // leave the compare as it is.
  always_ff @(posedge clk) begin
    if (!rst_n || init || load) iss_room <= 1'b0;
    else if (rsv_step && !iss_step) iss_room <= iss_cnt != rsv_cnt_inc;
    else if (iss_step && !rsv_step) iss_room <= iss_cnt_inc != rsv_cnt;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || init || load) begin
      seg_cnt     <= '0;
      open_left   <= '0;
      rsv_cnt     <= '0;
      iss_cnt     <= '0;
      cred_cnt    <= '0;
      stg_cnt     <= '0;
      job_cnt     <= '0;
      res_cnt     <= '0;
      wd_blk      <= '0;
      inflight    <= '0;
      xwr_blocks  <= '0;
      xwr_out     <= '0;
      rsv_pend    <= 1'b0;
      partial     <= 1'b0;
      nodata_sent <= 1'b0;
      done_q      <= 1'b0;
    end else begin
      if (seg_blk) seg_cnt <= seg_cnt + 1'b1;
      open_left <= open_left + OpenW'(seg_open) - OpenW'(rsv_step);
      if (rsv_push) rsv_pend <= 1'b1;
      if (rsv_grant) rsv_pend <= 1'b0;
      if (rsv_step) rsv_cnt <= rsv_cnt_inc;
      if (iss_seg) begin
        partial <= !iss_last;
        if (iss_last) iss_cnt <= iss_cnt_inc;
      end
      if (credit_take) cred_cnt <= cred_cnt_inc;
      if (stg_blk) stg_cnt <= stg_cnt + 1'b1;
      if (job_take) job_cnt <= job_cnt + 1'b1;
      if (job_take && nodata_now) nodata_sent <= 1'b1;
      inflight <= inflight + AheadW'(rsv_step) - AheadW'(job_take && !nodata_now);
      xwr_blocks <= xwr_blocks + AheadW'(job_take && !write) - AheadW'(xwr_issue && xwr_last);
      xwr_out <= xwr_out + OutW'(xwr_issue && !xwr_drop) - OutW'(wdone_valid);
      if (res_valid) res_cnt <= res_cnt + 1'b1;
      if ((wdone_valid && wdone_last) || (xwr_issue && xwr_drop && xwr_last)) begin
        wd_blk <= wd_blk + 1'b1;
      end
      done_q <= finished && !xev_take;
    end
  end

  // ERROR STATE
  // Failures are registered, paired and then merged into the first error,
  // one step a cycle. The completion check waits until no failure is on its
  // way. The lowest block wins, and a data transfer error wins over a
  // protection error of the same block.
  typedef struct packed {
    logic            valid;
    status_t         status;
    logic [BlkW-1:0] blk;
  } fail_t;

  logic  derr_now;
  logic  list_now;
  fail_t f_derr;
  fail_t f_list;
  fail_t f_wdone;
  fail_t f_res;
  fail_t f_cur;
  fail_t f_pair_a;
  fail_t f_pair_b;
  fail_t f_new;
  fail_t f_next;

  assign derr_now = stg_err && write && busy;
  assign list_now = list_fail && busy;

  // Reservations end with the failing block when it is completed, and before
  // it otherwise. The blocks before it are still reserved after the failure.
  assign fail_rsv_now = list_partial ?
      ((rsv_cnt > seg_cnt) || (rsv_step && (rsv_cnt == seg_cnt))) :
      ((rsv_cnt >= seg_cnt) || (rsv_step && (rsv_cnt_inc == seg_cnt)));

  // Within one block an SGL error wins over a data transfer error, and both
  // over a protection or range list error, whichever arrives first.
  function automatic fail_t pick(input fail_t a, input fail_t b);
    logic b_first;
    b_first = !a.valid || (b.blk < a.blk) ||
        ((b.blk == a.blk) && (status_rank(b.status) < status_rank(a.status)));
    return (b.valid && b_first) ? b : a;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || init || load) begin
      f_derr   <= '0;
      f_list   <= '0;
      f_wdone  <= '0;
      f_res    <= '0;
      f_pair_a <= '0;
      f_pair_b <= '0;
      f_new    <= '0;
    end else begin
      f_pair_a <= pick(f_derr, f_list);
      f_pair_b <= pick(f_wdone, f_res);
      f_new <= pick(f_pair_a, f_pair_b);
      f_derr <= '{valid: derr_now, status: ST_DATA_XFER_ERROR, blk: stg_cnt[BlkW-1:0]};
      f_list <= '{valid: list_now, status: list_status, blk: seg_cnt[BlkW-1:0]};
      f_wdone <= '{
          valid: wdone_valid && wdone_err,
          status: ST_DATA_XFER_ERROR,
          blk: wd_blk[BlkW-1:0]
      };
      f_res <= '{valid: res_fail, status: res_status, blk: res_blk};
    end
  end

  assign f_cur = '{valid: err_valid, status: err_status, blk: err_blk};
  assign fail_flight = f_derr.valid || f_list.valid || f_wdone.valid || f_res.valid ||
      f_pair_a.valid || f_pair_b.valid || f_new.valid;
  assign f_next = pick(f_cur, f_new);

  always_ff @(posedge clk) begin
    if (!rst_n || init || load) begin
      err_valid    <= 1'b0;
      err_status   <= ST_SUCCESS;
      err_blk      <= '0;
      data_stop    <= 1'b0;
      list_failed  <= 1'b0;
      fail_partial <= 1'b0;
      fail_rsv     <= 1'b0;
      fail_blk     <= '0;
      flag_valid   <= 1'b0;
      flag_blk     <= '0;
      cancel_pend  <= 1'b0;
    end else begin
      err_valid  <= f_next.valid;
      err_status <= f_next.status;
      err_blk    <= f_next.blk;
      if (derr_now || (res_fail && write)) data_stop <= 1'b1;
      if (derr_now && !flag_valid) begin
        flag_valid <= 1'b1;
        flag_blk   <= stg_cnt;
      end
      if (list_now) begin
        list_failed  <= 1'b1;
        fail_partial <= list_partial;
        fail_blk     <= seg_cnt;
        fail_rsv     <= fail_rsv_now;
        if (!write && !mbox && (cred_cnt != total)) cancel_pend <= 1'b1;
      end
      // The compares are kept off the reservation paths by this flag.
      if (list_failed && rsv_step &&
          (fail_partial ? (rsv_cnt == fail_blk) : (rsv_cnt_inc == fail_blk))) begin
        fail_rsv <= 1'b1;
      end
      if (cancel_take || (credit_take && (cred_cnt_inc == total))) cancel_pend <= 1'b0;
    end
  end

endmodule
