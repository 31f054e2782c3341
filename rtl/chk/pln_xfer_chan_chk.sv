// Ordering of the block counters and the block tags of one DMA channel.
module pln_xfer_chan_chk
  import pln_pkg::*;
#(
    localparam int unsigned CntW = BlkW + 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   init,
    input logic                   load,
    input ns_fmt_t                ld_fmt,
    input pi_tags_t               ld_tags,
    input logic     [ SrTagW-1:0] ld_stag_mask,
    input logic                   busy,
    input logic                   write,
    input logic     [   CntW-1:0] seg_cnt,
    input logic                   seg_open,
    input logic     [   CntW-1:0] rsv_cnt,
    input logic     [   CntW-1:0] iss_cnt,
    input logic                   iss_room,
    input logic     [   CntW-1:0] cred_cnt,
    input logic     [   CntW-1:0] stg_cnt,
    input logic     [   CntW-1:0] job_cnt,
    input logic     [   CntW-1:0] res_cnt,
    input logic     [   CntW-1:0] total,
    input logic                   stg_blk,
    input logic                   stg_err,
    input logic                   job_take,
    input pi_job_t                job,
    input logic                   res_valid,
    input logic                   rsv_grant,
    input logic                   rsv_pend,
    input logic                   list_failed,
    input logic                   fail_partial,
    input logic     [   CntW-1:0] fail_blk,
    input logic                   ld_append,
    input logic     [ SrTagW-1:0] ld_rtag,
    input logic                   ld_rgen,
    input logic                   append,
    input logic                   alloc,
    input logic                   alloc_fail,
    input logic                   ready,
    input logic                   rgen,
    input logic     [ SrTagW-1:0] srtag,
    input logic     [ SrTagW-1:0] ref_mask,
    input logic                   ans_set,
    input logic                   base_wr,
    input logic     [ SrTagW-1:0] base,
    input logic     [ SrTagW-1:0] rtag,
    input logic     [SrTagW-17:0] rtag_hi_inc,
    input logic                   rtag_wrap,
    input logic     [SrTagW-17:0] srtag_hi_inc,
    input logic                   srtag_wrap,
    input logic                   ready_arm,
    input logic                   cancel_take,
    input logic                   xev_take
);

  // MODEL
  // Blocks that the walk engine has opened for reservation.
  logic [CntW-1:0] open_cnt;

  always_ff @(posedge clk) begin
    if (!rst_n || init || !busy) open_cnt <= '0;
    else if (seg_open) open_cnt <= open_cnt + 1'b1;
  end

  // The first block that staging reports with a failed host read.
  logic            err_seen;
  logic [CntW-1:0] err_blk;

  always_ff @(posedge clk) begin
    if (!rst_n || init || !busy) begin
      err_seen <= 1'b0;
      err_blk  <= '0;
    end else if (stg_err && !err_seen) begin
      err_seen <= 1'b1;
      err_blk  <= stg_cnt;
    end
  end

  // The format and tags of the bound command, and the tag field of its
  // blocks counted from the load.
  ns_fmt_t              cmd_fmt;
  logic    [SrTagW-1:0] cmd_srtag;
  logic    [SrTagW-1:0] cmd_stag_mask;
  logic    [SrTagW-1:0] ref_bits;
  logic    [SrTagW-1:0] want_srtag;

  always_ff @(posedge clk) begin
    if (load) begin
      cmd_fmt       <= ld_fmt;
      cmd_srtag     <= ld_tags.srtag;
      cmd_stag_mask <= ld_stag_mask;
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < SrTagW; k++) begin
      ref_bits[k] = cmd_fmt.pi64 ? (k < SrTagW - 32'(cmd_fmt.sts)) : (k < 32);
    end
    want_srtag = cmd_srtag;
    if (cmd_fmt.pit != 2'd3) begin
      want_srtag = (cmd_srtag & ~ref_bits) | ((cmd_srtag + SrTagW'(job_cnt)) & ref_bits);
    end
  end

  // The remapped tag field of block 0, from the load or from the base, and
  // the tag field of the block counted from it.
  logic [SrTagW-1:0] cmd_rtag;
  logic [SrTagW-1:0] want_rtag;

  always_ff @(posedge clk) begin
    if (load) cmd_rtag <= ld_rtag;
    else if (base_wr) cmd_rtag <= (srtag & ~ref_mask) | (base & ref_mask);
  end

  assign want_rtag = (cmd_rtag & ~ref_bits) | ((cmd_rtag + SrTagW'(job_cnt)) & ref_bits);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || init); a_rsv_after_seg :
  assert property (busy |-> rsv_cnt <= open_cnt);
  a_open_bound :
  assert property (busy |-> open_cnt - rsv_cnt <= CntW'(9));
  a_open_ahead_one :
  assert property (busy |-> (open_cnt == seg_cnt) || (open_cnt == seg_cnt + 1'b1));
  a_seg_bound :
  assert property (busy |-> seg_cnt <= total);
  a_stage_after_rsv :
  assert property (busy |-> stg_cnt <= rsv_cnt);
  a_credit_after_rsv :
  assert property (busy && !write |-> cred_cnt <= rsv_cnt);
  a_jobs_bound :
  assert property (busy |-> job_cnt <= rsv_cnt + 1'b1);
  a_iss_room :
  assert property (iss_room == (iss_cnt != rsv_cnt));
  a_res_after_job :
  assert property (busy |-> res_cnt <= job_cnt);
  a_blk_while_busy :
  assert property (stg_blk |-> busy);
  a_res_while_busy :
  assert property (res_valid |-> busy);
  a_grant_pending :
  assert property (rsv_grant |-> rsv_pend);
  a_err_with_blk :
  assert property (stg_err |-> stg_blk && write);
  a_err_blk_flagged :
  assert property (job_take && err_seen && (job_cnt == err_blk) |-> job.flag && !job.nodata);
  a_job_format :
  assert property (job_take |-> (job.pi64 == cmd_fmt.pi64) && (job.sts == cmd_fmt.sts) &&
                   (job.ms == cmd_fmt.ms) && (job.pit == cmd_fmt.pit));
  a_job_stag_mask :
  assert property (job_take |-> job.stag_mask == cmd_stag_mask);
  a_job_storage_tag :
  assert property (job_take |-> (job.srtag & ~ref_bits) == (cmd_srtag & ~ref_bits));
  a_job_ref_tag :
  assert property (job_take && !rgen |-> job.srtag == want_srtag);
  a_job_range_list :
  assert property (job_take && job.dsm |-> job.to_media && job.first && job.last &&
                   (job.blk == '0) && (job.frame_beats != '0) && (job.op == PI_OP_NONE) &&
                   (job.ms == '0) && (job.prchk == '0) && (job.stag_mask == '0));
  // A flagged block is read whole from staging, so a discard is flagged only
  // once its block is there.
  a_flag_discard_staged :
  assert property (job_take && job.discard && job.flag |-> stg_cnt > job_cnt);
  a_flag_after_err :
  assert property (job_take && job.flag && !job.nodata && !job.discard |->
                   (err_seen && (job_cnt == err_blk)) ||
                   (list_failed && fail_partial && (job_cnt == fail_blk)));

  // ZONE APPEND
  // No job of an append before its answer and base, and after a failed
  // answer only discards: staged blocks flagged (read and dropped), others
  // plain. No cancel of an append before a successful answer.
  a_append_gate :
  assert property (job_take && append |-> alloc && ready);
  a_append_fail_drop :
  assert property (job_take && alloc_fail |-> job.discard && !job.nodata && job.to_media);
  a_append_fail_flag :
  assert property (job_take && alloc_fail |-> job.flag == (stg_cnt > job_cnt));
  a_append_cancel :
  assert property (cancel_take && append |-> alloc && !alloc_fail);
  a_append_fail_ready :
  assert property (alloc_fail |-> alloc && (ready || ready_arm) && append);
  a_append_bits_unbound :
  assert property (!busy |-> !append && !alloc && !alloc_fail && !ready);
  a_append_bits_release :
  assert property (xev_take |=> !append && !alloc && !alloc_fail && !ready);
  a_ready_other :
  assert property (busy && !append |-> ready || ready_arm);
  a_answer_once :
  assert property (ans_set |-> busy && append && !alloc && (job_cnt == '0));
  a_base_once :
  assert property (base_wr |-> busy && append && alloc && !alloc_fail && !ready && !ready_arm &&
                   (job_cnt == '0));
  a_append_load :
  assert property (load && ld_append |=> write);
  a_rgen_append :
  assert property (load && ld_rgen |-> ld_append);
  a_job_rgen_tag :
  assert property (job_take && rgen |-> job.srtag == want_rtag);
  a_job_remap_tag :
  assert property (job_take |-> job.remap == ((job.op == PI_OP_REMAP) ? want_rtag : '0));
  a_job_remap_append :
  assert property (job_take && (job.op == PI_OP_REMAP) |-> append);
  a_arm_unbound :
  assert property (!busy |-> !ready_arm);

  // The stepped copies of the high tag parts are one cycle behind them, so
  // no job leaves in the cycle after a load or a base, and a carry into a
  // high part always finds its copy stepped.
  a_tag_settled :
  assert property (job_take |-> !$past(load) && !$past(base_wr));
  a_srtag_carry :
  assert property (job_take && srtag_wrap |->
                   srtag_hi_inc == ((srtag[SrTagW-1:16] & ~ref_mask[SrTagW-1:16]) |
                                    ((srtag[SrTagW-1:16] + 1'b1) & ref_mask[SrTagW-1:16])));
  a_rtag_carry :
  assert property (job_take && rtag_wrap |->
                   rtag_hi_inc == ((rtag[SrTagW-1:16] & ~ref_mask[SrTagW-1:16]) |
                                   ((rtag[SrTagW-1:16] + 1'b1) & ref_mask[SrTagW-1:16])));

endmodule

bind pln_xfer_chan pln_xfer_chan_chk u_pln_xfer_chan_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .init        (init),
    .load        (load),
    .ld_fmt      (ld_fmt),
    .ld_tags     (ld_tags),
    .ld_stag_mask(ld_stag_mask),
    .busy        (busy),
    .write       (write),
    .seg_cnt     (seg_cnt),
    .seg_open    (seg_open),
    .rsv_cnt     (rsv_cnt),
    .iss_cnt     (iss_cnt),
    .iss_room    (iss_room),
    .cred_cnt    (cred_cnt),
    .stg_cnt     (stg_cnt),
    .job_cnt     (job_cnt),
    .res_cnt     (res_cnt),
    .total       (total),
    .stg_blk     (stg_blk),
    .stg_err     (stg_err),
    .job_take    (job_take),
    .job         (job),
    .res_valid   (res_valid),
    .rsv_grant   (rsv_grant),
    .rsv_pend    (rsv_pend),
    .list_failed (list_failed),
    .fail_partial(fail_partial),
    .fail_blk    (fail_blk),
    .ld_append   (ld_append),
    .ld_rtag     (ld_rtag),
    .ld_rgen     (ld_rgen),
    .append      (append),
    .alloc       (alloc),
    .alloc_fail  (alloc_fail),
    .ready       (ready),
    .rgen        (rgen),
    .srtag       (srtag),
    .ref_mask    (ref_mask),
    .ans_set     (ans_set),
    .base_wr     (base_wr),
    .base        (base),
    .rtag        (rtag),
    .rtag_hi_inc (rtag_hi_inc),
    .rtag_wrap   (rtag_wrap),
    .srtag_hi_inc(srtag_hi_inc),
    .srtag_wrap  (srtag_wrap),
    .ready_arm   (ready_arm),
    .cancel_take (cancel_take),
    .xev_take    (xev_take)
);
