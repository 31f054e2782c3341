// Data transfer engine: wait queue, eight DMA channels with PRP walkers, and the block scheduler.
module pln_xfer
  import pln_pkg::*;
#(
    parameter int unsigned NumIoCtx = 256
) (
    input logic             clk,
    input logic             rst_n,
          pln_ctrl_if.xfer  ctrl_if,
          pln_xfer_if.xfer  xfer_if,
          pln_ctx_if.xfer   ctx_if,
          pln_mbox_if.xfer  mbox_if,
          pln_dma_if.xfer   dma_if,
          pln_stage_if.xfer stage_if,
          pln_pi_if.xfer    pi_if,
          pln_be_if.xfer    be_if
);

  localparam int unsigned EntW = 20;

  logic                                    init;

  // COMMAND LOAD
  logic     [  NumChan-1:0]                load;
  logic     [     CtxW-1:0]                ld_ctx;
  logic                                    ld_write;
  logic     [     BlkW-1:0]                ld_nblk;
  ns_fmt_t                                 ld_fmt;
  pi_op_e                                  ld_op;
  pi_tags_t                                ld_tags;
  logic     [BlkPagesW-1:0]                ld_pages;
  logic     [    AddrW-1:0]                ld_prp1;
  logic     [    AddrW-1:0]                ld_prp2;
  logic     [    AddrW-1:0]                ld_mptr;
  logic     [     EntW-1:0]                ld_entries;
  logic     [     LenW-1:0]                ld_prp_bytes;
  logic     [          6:0]                ld_meta_bytes;
  logic                                    bind_idle;

  // CHANNEL STATE
  logic     [  NumChan-1:0]                busy;
  logic     [  NumChan-1:0][     CtxW-1:0] ctx;
  logic     [  NumChan-1:0]                write;
  logic     [  NumChan-1:0][BlkPagesW-1:0] pages;
  logic     [  NumChan-1:0]                release_chan;
  logic     [  NumChan-1:0]                walker_clr;

  // WALKERS
  logic     [  NumChan-1:0]                lrd_req;
  logic     [  NumChan-1:0]                lrd_take;
  logic     [  NumChan-1:0][    AddrW-1:0] lrd_addr;
  logic     [  NumChan-1:0][     LenW-1:0] lrd_bytes;
  logic     [  NumChan-1:0]                lrsp_valid;
  logic     [  NumChan-1:0]                list_quiet;
  logic     [  NumChan-1:0]                list_stop;
  logic     [  NumChan-1:0]                list_fail;
  logic     [  NumChan-1:0]                seg_valid;
  logic     [  NumChan-1:0]                seg_pop;
  logic     [  NumChan-1:0]                seg_flush;
  logic     [  NumChan-1:0][    AddrW-1:0] seg_addr;
  logic     [  NumChan-1:0][     LenW-1:0] seg_bytes;
  logic     [  NumChan-1:0]                seg_last;
  logic     [  NumChan-1:0]                seg_blk;

  // BLOCK FLOW
  logic     [  NumChan-1:0]                rsv_req;
  logic     [  NumChan-1:0]                rsv_push;
  logic     [  NumChan-1:0]                rsv_grant;
  logic     [  NumChan-1:0]                iss_ok;
  logic     [  NumChan-1:0]                iss_seg;
  logic                                    iss_last;
  logic     [  NumChan-1:0]                derr;
  logic     [  NumChan-1:0]                credit_req;
  logic     [  NumChan-1:0]                credit_take;
  logic     [  NumChan-1:0]                cancel_req;
  logic     [  NumChan-1:0]                cancel_take;
  logic     [  NumChan-1:0]                stg_blk;
  logic     [  NumChan-1:0]                job_req;
  pi_job_t  [  NumChan-1:0]                job;
  logic     [  NumChan-1:0]                job_take;
  logic     [  NumChan-1:0]                res_valid;
  logic     [  NumChan-1:0]                xwr_issue;
  logic                                    xwr_last;
  logic     [  NumChan-1:0]                wdone_valid;
  logic                                    wdone_last;
  logic     [  NumChan-1:0]                xev_req;
  status_t  [  NumChan-1:0]                xev_status;
  logic     [  NumChan-1:0][     BlkW-1:0] xev_blk;
  logic     [  NumChan-1:0]                xev_take;

  // The soft reset is registered once here because it fans out to every
  // control flop of the unit.
  always_ff @(posedge clk) begin
    if (!rst_n) init <= 1'b0;
    else init <= ctrl_if.init_req;
  end

  // INIT AND IDLE
  logic init_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_seen              <= 1'b0;
      ctrl_if.xfer_init_done <= 1'b0;
    end else begin
      init_seen <= init;
      if (ctrl_if.init_req || init) ctrl_if.xfer_init_done <= 1'b0;
      else if (init_seen) ctrl_if.xfer_init_done <= 1'b1;
    end
  end

  assign ctrl_if.xfer_idle = (busy == '0) && bind_idle;
  assign xfer_if.chan_busy = busy;
  assign xfer_if.chan_ctx  = ctx;

  // WAIT QUEUE AND BINDING
  pln_xfer_bind #(
      .NumIoCtx(NumIoCtx)
  ) u_bind (
      .clk          (clk),
      .rst_n        (rst_n),
      .init         (init),
      .halt         (ctrl_if.halt),
      .cmd_valid    (xfer_if.cmd_valid),
      .cmd_ready    (xfer_if.cmd_ready),
      .cmd_ctx      (xfer_if.cmd_ctx),
      .xrd_valid    (ctx_if.xrd_valid),
      .xrd_ready    (ctx_if.xrd_ready),
      .xrd_ctx      (ctx_if.xrd_ctx),
      .xrd_rvalid   (ctx_if.xrd_rvalid),
      .xrd_sqe      (ctx_if.xrd_sqe),
      .ns_fmt       (mbox_if.ns_fmt),
      .busy         (busy),
      .load         (load),
      .ld_ctx       (ld_ctx),
      .ld_write     (ld_write),
      .ld_nblk      (ld_nblk),
      .ld_fmt       (ld_fmt),
      .ld_op        (ld_op),
      .ld_tags      (ld_tags),
      .ld_pages     (ld_pages),
      .ld_prp1      (ld_prp1),
      .ld_prp2      (ld_prp2),
      .ld_mptr      (ld_mptr),
      .ld_entries   (ld_entries),
      .ld_prp_bytes (ld_prp_bytes),
      .ld_meta_bytes(ld_meta_bytes),
      .idle         (bind_idle)
  );

  // CHANNELS
  for (genvar c = 0; c < NumChan; c++) begin : g_chan
    assign walker_clr[c]   = init || release_chan[c];
    assign release_chan[c] = xev_take[c];

    pln_xfer_prp u_prp (
        .clk       (clk),
        .rst_n     (rst_n),
        .clr       (walker_clr[c]),
        .load      (load[c]),
        .prp1      (ld_prp1),
        .prp2      (ld_prp2),
        .mptr      (ld_mptr),
        .entries   (ld_entries),
        .prp_bytes (ld_prp_bytes),
        .meta_bytes(ld_meta_bytes),
        .nblk      (ld_nblk),
        .stop      (list_stop[c]),
        .lrd_req   (lrd_req[c]),
        .lrd_take  (lrd_take[c]),
        .lrd_addr  (lrd_addr[c]),
        .lrd_bytes (lrd_bytes[c]),
        .lrsp_valid(lrsp_valid[c]),
        .lrsp_data (dma_if.lrsp_data),
        .lrsp_err  (dma_if.lrsp_err),
        .quiet     (list_quiet[c]),
        .seg_valid (seg_valid[c]),
        .seg_pop   (seg_pop[c]),
        .seg_addr  (seg_addr[c]),
        .seg_bytes (seg_bytes[c]),
        .seg_last  (seg_last[c]),
        .seg_blk   (seg_blk[c]),
        .list_fail (list_fail[c])
    );

    pln_xfer_chan #(
        .Index(c)
    ) u_chan (
        .clk        (clk),
        .rst_n      (rst_n),
        .init       (init),
        .load       (load[c]),
        .ld_ctx     (ld_ctx),
        .ld_write   (ld_write),
        .ld_nblk    (ld_nblk),
        .ld_fmt     (ld_fmt),
        .ld_op      (ld_op),
        .ld_tags    (ld_tags),
        .ld_pages   (ld_pages),
        .busy       (busy[c]),
        .ctx        (ctx[c]),
        .write      (write[c]),
        .pages      (pages[c]),
        .seg_blk    (seg_blk[c]),
        .list_fail  (list_fail[c]),
        .list_quiet (list_quiet[c]),
        .seg_left   (seg_valid[c]),
        .seg_flush  (seg_flush[c]),
        .list_stop  (list_stop[c]),
        .rsv_req    (rsv_req[c]),
        .rsv_push   (rsv_push[c]),
        .rsv_grant  (rsv_grant[c]),
        .iss_ok     (iss_ok[c]),
        .iss_seg    (iss_seg[c]),
        .iss_last   (iss_last),
        .derr       (derr[c]),
        .credit_req (credit_req[c]),
        .credit_take(credit_take[c]),
        .stg_blk    (stg_blk[c]),
        .job_req    (job_req[c]),
        .job        (job[c]),
        .job_take   (job_take[c]),
        .res_valid  (res_valid[c]),
        .res_blk    (pi_if.res.blk),
        .res_dropped(pi_if.res.dropped),
        .res_status (pi_if.res.status),
        .xwr_issue  (xwr_issue[c]),
        .xwr_last   (xwr_last),
        .wdone_valid(wdone_valid[c]),
        .wdone_last (wdone_last),
        .wdone_err  (dma_if.wdone_err),
        .cancel_req (cancel_req[c]),
        .cancel_take(cancel_take[c]),
        .xev_req    (xev_req[c]),
        .xev_status (xev_status[c]),
        .xev_blk    (xev_blk[c]),
        .xev_take   (xev_take[c])
    );
  end

  // SCHEDULER
  pln_xfer_sched u_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .init       (init),
      .ctx        (ctx),
      .write      (write),
      .pages      (pages),
      .rsv_req    (rsv_req),
      .rsv_push   (rsv_push),
      .rsv_grant  (rsv_grant),
      .lrd_req    (lrd_req),
      .lrd_take   (lrd_take),
      .lrd_addr   (lrd_addr),
      .lrd_bytes  (lrd_bytes),
      .lrsp_valid (lrsp_valid),
      .seg_valid  (seg_valid),
      .seg_pop    (seg_pop),
      .seg_flush  (seg_flush),
      .seg_addr   (seg_addr),
      .seg_bytes  (seg_bytes),
      .seg_last   (seg_last),
      .iss_ok     (iss_ok),
      .iss_seg    (iss_seg),
      .iss_last   (iss_last),
      .derr       (derr),
      .credit_req (credit_req),
      .credit_take(credit_take),
      .cancel_req (cancel_req),
      .cancel_take(cancel_take),
      .stg_blk    (stg_blk),
      .job_req    (job_req),
      .job        (job),
      .job_take   (job_take),
      .res_valid  (res_valid),
      .xwr_issue  (xwr_issue),
      .xwr_last   (xwr_last),
      .wdone_valid(wdone_valid),
      .wdone_last (wdone_last),
      .xev_req    (xev_req),
      .xev_status (xev_status),
      .xev_blk    (xev_blk),
      .xev_take   (xev_take),
      .dma_if     (dma_if),
      .stage_if   (stage_if),
      .pi_if      (pi_if),
      .be_if      (be_if),
      .xev_valid  (ctx_if.xev_valid),
      .xev_ready  (ctx_if.xev_ready),
      .xev        (ctx_if.xev)
  );

endmodule
