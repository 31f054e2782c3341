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
          pln_be_if.xfer    be_if,
          pln_err_if.xfer   err_if
);

  localparam int unsigned EntW = 20;
  localparam int unsigned RingRows = 8;  // rows of 128 bits per channel
  localparam int unsigned RowW = $clog2(RingRows);
  localparam int unsigned SegDepth = 8;  // segments per channel, a power of two
  localparam int unsigned SegW = AddrW + LenW + 1;
  localparam int unsigned QueW = SegW + 1;  // queued segment with its drop flag
  localparam int unsigned JobsW = 4;  // jobs sent to the pipe without a result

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
  logic     [          1:0]                ld_psdt;
  logic                                    ld_mbox;
  logic     [         16:0]                ld_skip;
  logic     [     EntW-1:0]                ld_entries;
  logic     [     LenW-1:0]                ld_prp_bytes;
  logic     [          6:0]                ld_meta_bytes;
  logic                                    ld_abort;
  logic                                    bind_idle;

  // CHANNEL STATE
  logic     [  NumChan-1:0]                busy;
  logic     [  NumChan-1:0]                mbox;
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
  logic     [  NumChan-1:0]                sgl_stop;
  logic     [  NumChan-1:0]                list_fail;
  status_t  [  NumChan-1:0]                list_status;
  logic     [  NumChan-1:0]                ring_rd_req;
  logic     [  NumChan-1:0]                ring_rd_gnt;
  logic     [  NumChan-1:0][     RowW-1:0] ring_rd_row;
  logic     [  NumChan-1:0]                ring_wr;
  logic     [  NumChan-1:0][     RowW-1:0] ring_wr_row;
  logic     [  NumChan-1:0][          1:0] ring_wr_qw;
  logic     [    DataW-1:0]                ring_rd_data;
  logic     [    DataW-1:0]                ring_rd_q;
  logic     [  NumChan-1:0]                emit_valid;
  logic     [  NumChan-1:0]                emit_ready;
  logic     [  NumChan-1:0][     SegW-1:0] emit_data;
  logic     [  NumChan-1:0]                seg_held;
  logic     [  NumChan-1:0][     QueW-1:0] seg_data;
  logic     [  NumChan-1:0]                seg_drop;
  logic     [  NumChan-1:0]                emit_drop;
  logic     [  NumChan-1:0]                wr_quiet;
  logic     [  NumChan-1:0]                seg_valid;
  logic     [  NumChan-1:0]                seg_pop;
  logic     [  NumChan-1:0]                seg_flush;
  logic     [  NumChan-1:0][    AddrW-1:0] seg_addr;
  logic     [  NumChan-1:0][     LenW-1:0] seg_bytes;
  logic     [  NumChan-1:0]                seg_last;
  logic     [  NumChan-1:0]                seg_blk;
  logic     [  NumChan-1:0]                seg_open;
  logic     [  NumChan-1:0]                list_partial;

  // WALKER SELECT
  logic     [  NumChan-1:0]                sgl;  // the channel walks an SGL
  logic     [  NumChan-1:0]                prp_lrd_req;
  logic     [  NumChan-1:0][    AddrW-1:0] prp_lrd_addr;
  logic     [  NumChan-1:0][     LenW-1:0] prp_lrd_bytes;
  logic     [  NumChan-1:0]                prp_quiet;
  logic     [  NumChan-1:0]                prp_fail;
  logic     [  NumChan-1:0]                prp_ring_rd_req;
  logic     [  NumChan-1:0][     RowW-1:0] prp_ring_rd_row;
  logic     [  NumChan-1:0]                prp_ring_wr;
  logic     [  NumChan-1:0][     RowW-1:0] prp_ring_wr_row;
  logic     [  NumChan-1:0][          1:0] prp_ring_wr_qw;
  logic     [  NumChan-1:0]                prp_seg_valid;
  logic     [  NumChan-1:0][     SegW-1:0] prp_seg_data;
  logic     [  NumChan-1:0]                prp_seg_blk;
  logic     [  NumChan-1:0]                sgl_lrd_req;
  logic     [  NumChan-1:0][    AddrW-1:0] sgl_lrd_addr;
  logic     [  NumChan-1:0][     LenW-1:0] sgl_lrd_bytes;
  logic     [  NumChan-1:0]                sgl_quiet;
  logic     [  NumChan-1:0]                sgl_fail;
  status_t  [  NumChan-1:0]                sgl_status;
  logic     [  NumChan-1:0]                sgl_ring_rd_req;
  logic     [  NumChan-1:0][     RowW-1:0] sgl_ring_rd_row;
  logic     [  NumChan-1:0]                sgl_ring_wr;
  logic     [  NumChan-1:0][     RowW-1:0] sgl_ring_wr_row;
  logic     [  NumChan-1:0]                sgl_seg_valid;
  logic     [  NumChan-1:0][     SegW-1:0] sgl_seg_data;
  logic     [  NumChan-1:0]                sgl_seg_bucket;
  logic     [  NumChan-1:0]                sgl_seg_blk;
  logic     [  NumChan-1:0]                sgl_seg_open;
  logic     [  NumChan-1:0]                sgl_partial;

  // WALKER LOAD AND CLEAR
  logic     [  NumChan-1:0]                prp_load;
  logic     [  NumChan-1:0]                sgl_load;
  logic     [  NumChan-1:0]                walker_release;
  logic     [    AddrW-1:0]                walk_prp1;
  logic     [    AddrW-1:0]                walk_prp2;
  logic     [    AddrW-1:0]                walk_mptr;
  logic     [          1:0]                walk_psdt;
  logic                                    walk_write;
  logic     [         16:0]                walk_skip;
  logic     [     EntW-1:0]                walk_entries;
  logic     [     LenW-1:0]                walk_prp_bytes;
  logic     [          6:0]                walk_meta_bytes;
  logic     [     BlkW-1:0]                walk_nblk;

  // BLOCK FLOW
  logic     [  NumChan-1:0]                rsv_req;
  logic     [  NumChan-1:0]                rsv_push;
  logic     [  NumChan-1:0]                rsv_grant;
  logic     [  NumChan-1:0]                iss_ok;
  logic     [  NumChan-1:0]                iss_seg;
  logic                                    iss_last;
  logic     [  NumChan-1:0]                credit_req;
  logic     [  NumChan-1:0]                credit_take;
  logic     [  NumChan-1:0]                cancel_req;
  logic     [  NumChan-1:0]                cancel_take;
  logic     [  NumChan-1:0]                stg_blk;
  logic     [  NumChan-1:0]                stg_err;
  logic     [  NumChan-1:0]                job_req;
  pi_job_t  [  NumChan-1:0]                job;
  logic     [  NumChan-1:0]                job_take;
  logic     [  NumChan-1:0]                res_valid;
  logic     [  NumChan-1:0]                xwr_issue;
  logic                                    xwr_last;
  logic                                    xwr_drop;
  logic     [  NumChan-1:0]                wdone_valid;
  logic                                    wdone_last;
  logic     [  NumChan-1:0]                xev_req;
  status_t  [  NumChan-1:0]                xev_status;
  logic     [  NumChan-1:0][     BlkW-1:0] xev_blk;
  logic     [  NumChan-1:0]                xev_take;
  logic     [    JobsW-1:0]                jobs_out;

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

  // Under halt the unit waits for the pipe's results only. A request that
  // pln_dma was still splitting is dropped without an answer, so the bus
  // side is covered by dma_idle, and every return is taken without condition.
  assign ctrl_if.xfer_idle = bind_idle && (jobs_out == '0) && ((busy == '0) || ctrl_if.halt);
  assign xfer_if.chan_busy = busy;

  // MAILBOX TRANSFER
  // One mailbox job runs at a time. Its channel ends toward pln_mbox instead
  // of pln_ctx, and staging places its block in the mailbox region.
  logic [NumChan-1:0] mbox_end;
  logic [NumChan-1:0] ctx_ev_req;
  logic [NumChan-1:0] ctx_ev_take;
  logic [  ChanW-1:0] mbox_chan;

  assign mbox_end   = xev_req & mbox;
  assign ctx_ev_req = xev_req & ~mbox;
  assign xev_take   = ctx_ev_take | mbox_end;

  always_comb begin
    mbox_chan = '0;
    for (int unsigned c = 0; c < NumChan; c++) begin
      if (busy[c] && mbox[c]) mbox_chan = ChanW'(c);
    end
  end

  assign mbox_if.xres_valid = (mbox_end != '0);
  assign mbox_if.xres_err = (xev_status[mbox_chan] != ST_SUCCESS);
  // The region channel is registered, which keeps the channel encoder off
  // staging's cursor path. Its first host beat comes many cycles after the
  // load, and the next job binds long after the release.
  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      stage_if.mbx_active <= 1'b0;
      stage_if.mbx_chan   <= '0;
    end else begin
      stage_if.mbx_active <= ((busy & mbox) != '0);
      stage_if.mbx_chan   <= mbox_chan;
    end
  end

  assign stage_if.mbx_start = ld_mbox && (load != '0);
  assign xfer_if.chan_ctx = ctx;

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
      .mjob_valid   (mbox_if.xjob_valid),
      .mjob_ready   (mbox_if.xjob_ready),
      .mjob_ctx     (mbox_if.xjob_ctx),
      .mjob_to_host (mbox_if.xjob_to_host),
      .mjob_skip    (mbox_if.xjob_skip),
      .mjob_len     (mbox_if.xjob_len),
      .mjob_buflen  (mbox_if.xjob_buflen),
      .xrd_valid    (ctx_if.xrd_valid),
      .xrd_ready    (ctx_if.xrd_ready),
      .xrd_ctx      (ctx_if.xrd_ctx),
      .xrd_rvalid   (ctx_if.xrd_rvalid),
      .xrd_sqe      (ctx_if.xrd_sqe),
      .ns_fmt       (mbox_if.ns_fmt),
      .busy         (busy),
      .load         (load),
      .pop          (err_if.xfer_pop),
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
      .ld_psdt      (ld_psdt),
      .ld_entries   (ld_entries),
      .ld_prp_bytes (ld_prp_bytes),
      .ld_meta_bytes(ld_meta_bytes),
      .ld_abort     (ld_abort),
      .arm_valid    (err_if.arm_valid),
      .arm_sqid     (err_if.arm_sqid),
      .arm_cid      (err_if.arm_cid),
      .hit_valid    (err_if.xfer_hit_valid),
      .hit_idx      (err_if.xfer_hit_idx),
      .ld_mbox      (ld_mbox),
      .ld_skip      (ld_skip),
      .idle         (bind_idle)
  );

  // CHANNELS
  for (genvar c = 0; c < NumChan; c++) begin : g_chan
    assign walker_clr[c]   = init || release_chan[c];
    assign release_chan[c] = xev_take[c];

    always_ff @(posedge clk) begin
      if (!rst_n || init) sgl[c] <= 1'b0;
      else if (load[c]) sgl[c] <= (ld_psdt != 2'b00);
    end

    pln_xfer_prp #(
        .RingRows(RingRows)
    ) u_prp (
        .clk         (clk),
        .rst_n       (rst_n),
        .clr         (init || walker_release[c]),
        .load        (prp_load[c]),
        .prp1        (walk_prp1),
        .prp2        (walk_prp2),
        .mptr        (walk_mptr),
        .entries     (walk_entries),
        .prp_bytes   (walk_prp_bytes),
        .meta_bytes  (walk_meta_bytes),
        .nblk        (walk_nblk),
        .stop        (list_stop[c]),
        .start_skip  (walk_skip),
        .lrd_req     (prp_lrd_req[c]),
        .lrd_take    (lrd_take[c] && !sgl[c]),
        .lrd_addr    (prp_lrd_addr[c]),
        .lrd_bytes   (prp_lrd_bytes[c]),
        .lrsp_valid  (lrsp_valid[c] && !sgl[c]),
        .lrsp_chain  (dma_if.lrsp_data[DataW-1:64]),
        .lrsp_err    (dma_if.lrsp_err),
        .quiet       (prp_quiet[c]),
        .ring_rd_req (prp_ring_rd_req[c]),
        .ring_rd_gnt (ring_rd_gnt[c] && !sgl[c]),
        .ring_rd_row (prp_ring_rd_row[c]),
        .ring_rd_data(ring_rd_data),
        .ring_wr     (prp_ring_wr[c]),
        .ring_wr_row (prp_ring_wr_row[c]),
        .ring_wr_qw  (prp_ring_wr_qw[c]),
        .seg_valid   (prp_seg_valid[c]),
        .seg_ready   (emit_ready[c] && !sgl[c]),
        .seg_data    (prp_seg_data[c]),
        .seg_blk     (prp_seg_blk[c]),
        .list_fail   (prp_fail[c])
    );

    pln_xfer_sgl #(
        .RingRows(RingRows)
    ) u_sgl (
        .clk         (clk),
        .rst_n       (rst_n),
        .clr         (init || walker_release[c]),
        .load        (sgl_load[c]),
        .sgl1        ({walk_prp2, walk_prp1}),
        .mptr        (walk_mptr),
        .meta_desc   (walk_psdt == 2'b10),
        .write       (walk_write),
        .start_skip  (walk_skip),
        .prp_bytes   (walk_prp_bytes),
        .meta_bytes  (walk_meta_bytes),
        .nblk        (walk_nblk),
        .stop        (sgl_stop[c]),
        .lrd_req     (sgl_lrd_req[c]),
        .lrd_take    (lrd_take[c] && sgl[c]),
        .lrd_addr    (sgl_lrd_addr[c]),
        .lrd_bytes   (sgl_lrd_bytes[c]),
        .lrsp_valid  (lrsp_valid[c] && sgl[c]),
        .lrsp_data   (dma_if.lrsp_data),
        .lrsp_err    (dma_if.lrsp_err),
        .quiet       (sgl_quiet[c]),
        .ring_rd_req (sgl_ring_rd_req[c]),
        .ring_rd_gnt (ring_rd_gnt[c] && sgl[c]),
        .ring_rd_row (sgl_ring_rd_row[c]),
        .ring_rd_q   (ring_rd_q),
        .ring_wr     (sgl_ring_wr[c]),
        .ring_wr_row (sgl_ring_wr_row[c]),
        .seg_valid   (sgl_seg_valid[c]),
        .seg_ready   (emit_ready[c] && sgl[c]),
        .seg_data    (sgl_seg_data[c]),
        .seg_bucket  (sgl_seg_bucket[c]),
        .seg_open    (sgl_seg_open[c]),
        .seg_blk     (sgl_seg_blk[c]),
        .list_fail   (sgl_fail[c]),
        .fail_partial(sgl_partial[c]),
        .fail_status (sgl_status[c])
    );

    // The walker that is not loaded stays cleared, so its outputs are low.
    assign lrd_req[c]      = sgl[c] ? sgl_lrd_req[c] : prp_lrd_req[c];
    assign lrd_addr[c]     = sgl[c] ? sgl_lrd_addr[c] : prp_lrd_addr[c];
    assign lrd_bytes[c]    = sgl[c] ? sgl_lrd_bytes[c] : prp_lrd_bytes[c];
    assign list_quiet[c]   = sgl[c] ? sgl_quiet[c] : prp_quiet[c];
    assign list_fail[c]    = sgl[c] ? sgl_fail[c] : prp_fail[c];
    assign list_status[c]  = sgl[c] ? sgl_status[c] : ST_DATA_XFER_ERROR;
    assign ring_rd_req[c]  = sgl[c] ? sgl_ring_rd_req[c] : prp_ring_rd_req[c];
    assign ring_rd_row[c]  = sgl[c] ? sgl_ring_rd_row[c] : prp_ring_rd_row[c];
    assign ring_wr[c]      = sgl[c] ? sgl_ring_wr[c] : prp_ring_wr[c];
    assign ring_wr_row[c]  = sgl[c] ? sgl_ring_wr_row[c] : prp_ring_wr_row[c];
    assign ring_wr_qw[c]   = sgl[c] ? 2'b11 : prp_ring_wr_qw[c];
    assign emit_valid[c]   = sgl[c] ? sgl_seg_valid[c] : prp_seg_valid[c];
    assign emit_data[c]    = sgl[c] ? sgl_seg_data[c] : prp_seg_data[c];
    assign emit_drop[c]    = sgl[c] && sgl_seg_bucket[c];
    assign seg_blk[c]      = sgl[c] ? sgl_seg_blk[c] : prp_seg_blk[c];

    // A PRP block is reserved once all its segments are queued. An SGL block
    // can need any number of segments, so it is reserved after its first one.
    assign seg_open[c]     = sgl[c] ? sgl_seg_open[c] : prp_seg_blk[c];
    assign list_partial[c] = sgl[c] && sgl_partial[c];

    pln_xfer_chan #(
        .Index(c)
    ) u_chan (
        .clk          (clk),
        .rst_n        (rst_n),
        .init         (init),
        .halt         (ctrl_if.halt),
        .load         (load[c]),
        .ld_ctx       (ld_ctx),
        .ld_write     (ld_write),
        .ld_nblk      (ld_nblk),
        .ld_fmt       (ld_fmt),
        .ld_op        (ld_op),
        .ld_tags      (ld_tags),
        .ld_pages     (ld_pages),
        .ld_abort     (ld_abort),
        .ld_mbox      (ld_mbox),
        .ld_mbox_bytes(ld_prp_bytes),
        .busy         (busy[c]),
        .mbox         (mbox[c]),
        .ctx          (ctx[c]),
        .write        (write[c]),
        .pages        (pages[c]),
        .seg_open     (seg_open[c]),
        .seg_blk      (seg_blk[c]),
        .list_fail    (list_fail[c]),
        .list_partial (list_partial[c]),
        .list_status  (list_status[c]),
        .list_quiet   (list_quiet[c]),
        .seg_left     (seg_held[c]),
        .seg_flush    (seg_flush[c]),
        .list_stop    (list_stop[c]),
        .sgl_stop     (sgl_stop[c]),
        .rsv_req      (rsv_req[c]),
        .rsv_push     (rsv_push[c]),
        .rsv_grant    (rsv_grant[c]),
        .iss_ok       (iss_ok[c]),
        .iss_seg      (iss_seg[c]),
        .iss_last     (iss_last),
        .credit_req   (credit_req[c]),
        .credit_take  (credit_take[c]),
        .stg_blk      (stg_blk[c]),
        .stg_err      (stg_err[c]),
        .job_req      (job_req[c]),
        .job          (job[c]),
        .job_take     (job_take[c]),
        .res_valid    (res_valid[c]),
        .res_blk      (pi_if.res.blk),
        .res_dropped  (pi_if.res.dropped),
        .res_status   (pi_if.res.status),
        .xwr_issue    (xwr_issue[c]),
        .xwr_last     (xwr_last),
        .xwr_drop     (xwr_drop),
        .wr_quiet     (wr_quiet[c]),
        .wdone_valid  (wdone_valid[c]),
        .wdone_last   (wdone_last),
        .wdone_err    (dma_if.wdone_err),
        .cancel_req   (cancel_req[c]),
        .cancel_take  (cancel_take[c]),
        .xev_req      (xev_req[c]),
        .xev_status   (xev_status[c]),
        .xev_blk      (xev_blk[c]),
        .xev_take     (xev_take[c])
    );
  end

  // WALKER LOAD AND CLEAR
  // The walkers load a cycle after their channel, from a copy of the load
  // fields. Their load select reaches several hundred flops each, so it
  // starts from a register of its own.
  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      prp_load <= '0;
      sgl_load <= '0;
    end else begin
      prp_load <= load & {NumChan{ld_psdt == 2'b00}};
      sgl_load <= load & {NumChan{ld_psdt != 2'b00}};
    end
  end

  always_ff @(posedge clk) begin
    walk_prp1       <= ld_prp1;
    walk_prp2       <= ld_prp2;
    walk_mptr       <= ld_mptr;
    walk_psdt       <= ld_psdt;
    walk_write      <= ld_write;
    walk_skip       <= ld_skip;
    walk_entries    <= ld_entries;
    walk_prp_bytes  <= ld_prp_bytes;
    walk_meta_bytes <= ld_meta_bytes;
    walk_nblk       <= ld_nblk;
  end

  // The walkers are cleared a cycle after the release as well, which keeps
  // the event pick off their clear. A released channel has stopped its
  // walker, and a channel bound again at once loads its walker after the
  // clear.
  always_ff @(posedge clk) begin
    if (!rst_n) walker_release <= '0;
    else walker_release <= release_chan;
  end

  // SHARED SEGMENT QUEUES
  // The walkers' segments wait in one RAM of SegDepth rows per channel, and
  // each channel shows its oldest segment from a head register. A head is
  // refilled only once it is empty, so a channel gives a segment every third
  // cycle at most, while a block needs one to three.
  localparam int unsigned SegPtrW = $clog2(SegDepth);
  localparam int unsigned SegCntW = $clog2(SegDepth + 1);

  logic [NumChan-1:0][SegCntW-1:0] seg_count;  // write stage, RAM, read and head
  logic [NumChan-1:0][SegCntW-1:0] seg_stored;  // in the RAM
  logic [NumChan-1:0][SegPtrW-1:0] seg_wr_ptr;
  logic [NumChan-1:0][SegPtrW-1:0] seg_rd_ptr;
  logic [NumChan-1:0] seg_fetch;  // the head loads from the RAM next cycle
  logic [NumChan-1:0] seg_wr_req;
  logic [NumChan-1:0] seg_wr_elig;
  logic [NumChan-1:0] seg_wr_gnt;
  logic [NumChan-1:0] seg_rd_req;
  logic [NumChan-1:0] seg_rd_gnt;
  logic [NumChan-1:0] seg_take;
  logic [NumChan-1:0] seg_writing;  // the write stage holds a segment of the channel
  logic [ChanW-1:0] seg_wr_chan;
  logic [ChanW-1:0] seg_rd_chan;
  logic seg_wr_any;
  logic seg_rd_any;
  logic [QueW-1:0] seg_rd_data;

  // WRITE STAGE
  logic wq_valid;
  logic [ChanW-1:0] wq_chan;
  logic [SegPtrW-1:0] wq_row;
  logic [QueW-1:0] wq_data;

  always_comb begin
    for (int unsigned c = 0; c < NumChan; c++) begin
      seg_wr_req[c] = emit_valid[c] && (seg_count[c] != SegCntW'(SegDepth));
      seg_rd_req[c] = (seg_stored[c] != '0) && !seg_fetch[c] && !seg_valid[c];
      seg_take[c] = seg_valid[c] && seg_pop[c];
      seg_held[c] = (seg_count[c] != '0);
      seg_writing[c] = wq_valid && (wq_chan == ChanW'(c));
    end
  end

  // Several walkers can emit in one cycle, so the write port is granted
  // round robin as well as the read port. The write pick works on the
  // requests of the cycle before and is taken only while its walker still
  // emits, which keeps the walkers' segment decode off the pick and the
  // write data select. A walker that emits every other cycle then gets the
  // port every third cycle, the rate at which its head register is refilled.
  always_ff @(posedge clk) begin
    if (!rst_n || init) seg_wr_elig <= '0;
    else seg_wr_elig <= seg_wr_req;
  end

  pln_rr_arb #(
      .Num(NumChan)
  ) u_seg_wr_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (seg_wr_elig),
      .take     (1'b1),
      .gnt      (seg_wr_gnt),
      .gnt_idx  (seg_wr_chan),
      .gnt_valid(seg_wr_any)
  );

  assign emit_ready = seg_wr_gnt & seg_wr_req;

  pln_rr_arb #(
      .Num(NumChan)
  ) u_seg_rd_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (seg_rd_req),
      .take     (1'b1),
      .gnt      (seg_rd_gnt),
      .gnt_idx  (seg_rd_chan),
      .gnt_valid(seg_rd_any)
  );

  // The granted segment is registered before the RAM, because the grant and
  // the channel select leave too little of the cycle for the macro's setup.
  // A segment counts as stored only once it is written, so it is never read
  // in the cycle of its write.
  always_ff @(posedge clk) begin
    if (!rst_n) wq_valid <= 1'b0;
    else wq_valid <= (emit_ready != '0) && !walker_clr[seg_wr_chan];
  end

  always_ff @(posedge clk) begin
    if (seg_wr_any) begin
      wq_chan <= seg_wr_chan;
      wq_row  <= seg_wr_ptr[seg_wr_chan];
      wq_data <= {emit_drop[seg_wr_chan], emit_data[seg_wr_chan]};
    end
  end

  pln_ram_1r1w #(
      .Depth(NumChan * SegDepth),
      .Width(QueW)
  ) u_seg_ram (
      .clk    (clk),
      .rd_en  (rst_n && seg_rd_any),
      .rd_addr({seg_rd_chan, seg_rd_ptr[seg_rd_chan]}),
      .rd_data(seg_rd_data),
      .wr_en  (rst_n && wq_valid),
      .wr_addr({wq_chan, wq_row}),
      .wr_mask('1),
      .wr_data(wq_data)
  );

  for (genvar c = 0; c < NumChan; c++) begin : g_seg
    always_ff @(posedge clk) begin
      if (!rst_n || walker_clr[c]) begin
        seg_count[c]  <= '0;
        seg_stored[c] <= '0;
        seg_wr_ptr[c] <= '0;
        seg_rd_ptr[c] <= '0;
        seg_fetch[c]  <= 1'b0;
        seg_valid[c]  <= 1'b0;
      end else begin
        seg_count[c]  <= seg_count[c] + SegCntW'(emit_ready[c]) - SegCntW'(seg_take[c]);
        seg_stored[c] <= seg_stored[c] + SegCntW'(seg_writing[c]) - SegCntW'(seg_rd_gnt[c]);
        seg_fetch[c]  <= seg_rd_gnt[c];
        if (emit_ready[c]) seg_wr_ptr[c] <= seg_wr_ptr[c] + 1'b1;
        if (seg_rd_gnt[c]) seg_rd_ptr[c] <= seg_rd_ptr[c] + 1'b1;
        if (seg_fetch[c]) seg_valid[c] <= 1'b1;
        else if (seg_take[c]) seg_valid[c] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (seg_fetch[c]) seg_data[c] <= seg_rd_data;
    end

    assign {seg_drop[c], seg_addr[c], seg_bytes[c], seg_last[c]} = seg_data[c];
  end

  // SHARED PRP RING
  // Every channel owns RingRows rows of one RAM. List beats arrive for one
  // channel at a time, so the write port needs no arbitration. A walker reads
  // once per memory page, and the read port is granted round robin. As on the
  // segment write port, the pick works on the requests of the cycle before,
  // which keeps the walkers' request logic off the macro's read address.
  logic [   NumChan-1:0] ring_rd_elig;
  logic [   NumChan-1:0] ring_rd_pick;
  logic [     ChanW-1:0] ring_rd_chan;
  logic                  ring_rd_en;
  logic                  ring_wr_en;
  logic [ChanW+RowW-1:0] ring_rd_addr;
  logic [ChanW+RowW-1:0] ring_wr_addr;
  logic [           1:0] ring_wr_sel;

  always_ff @(posedge clk) begin
    if (!rst_n || init) ring_rd_elig <= '0;
    else ring_rd_elig <= ring_rd_req;
  end

  pln_rr_arb #(
      .Num(NumChan)
  ) u_ring_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (ring_rd_elig),
      .take     (1'b1),
      .gnt      (ring_rd_pick),
      .gnt_idx  (ring_rd_chan),
      // The read is enabled by the grant itself.
      // verilator lint_off PINCONNECTEMPTY
      .gnt_valid()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign ring_rd_gnt  = ring_rd_pick & ring_rd_req;

  // The enables are held low in reset, where the walker flops behind them
  // may still be unknown.
  assign ring_rd_en   = rst_n && (ring_rd_gnt != '0);
  assign ring_rd_addr = {ring_rd_chan, ring_rd_row[ring_rd_chan]};
  assign ring_wr_en   = rst_n && (ring_wr != '0);
  assign ring_wr_addr = {dma_if.lrsp_chan, ring_wr_row[dma_if.lrsp_chan]};
  assign ring_wr_sel  = ring_wr_qw[dma_if.lrsp_chan];

  // The SGL walkers take the ring data a cycle later from a register, because
  // they decode whole descriptors from it.
  always_ff @(posedge clk) begin
    ring_rd_q <= ring_rd_data;
  end

  pln_ram_1r1w #(
      .Depth(NumChan * RingRows),
      .Width(DataW)
  ) u_ring (
      .clk    (clk),
      .rd_en  (ring_rd_en),
      .rd_addr(ring_rd_addr),
      .rd_data(ring_rd_data),
      .wr_en  (ring_wr_en),
      .wr_addr(ring_wr_addr),
      .wr_mask({{(DataW / 2) {ring_wr_sel[1]}}, {(DataW / 2) {ring_wr_sel[0]}}}),
      .wr_data(dma_if.lrsp_data)
  );

  // JOBS IN THE PIPE
  always_ff @(posedge clk) begin
    if (!rst_n || init) jobs_out <= '0;
    else jobs_out <= jobs_out + JobsW'(job_take != '0) - JobsW'(pi_if.res_valid);
  end

  // SCHEDULER
  pln_xfer_sched u_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .init       (init),
      .halt       (ctrl_if.halt),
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
      .seg_drop   (seg_drop),
      .wr_quiet   (wr_quiet),
      .iss_ok     (iss_ok),
      .iss_seg    (iss_seg),
      .iss_last   (iss_last),
      .credit_req (credit_req),
      .credit_take(credit_take),
      .cancel_req (cancel_req),
      .cancel_take(cancel_take),
      .stg_blk    (stg_blk),
      .stg_err    (stg_err),
      .job_req    (job_req),
      .job        (job),
      .job_take   (job_take),
      .res_valid  (res_valid),
      .xwr_issue  (xwr_issue),
      .xwr_last   (xwr_last),
      .xwr_drop   (xwr_drop),
      .wdone_valid(wdone_valid),
      .wdone_last (wdone_last),
      .xev_req    (ctx_ev_req),
      .xev_status (xev_status),
      .xev_blk    (xev_blk),
      .xev_take   (ctx_ev_take),
      .dma_if     (dma_if),
      .stage_if   (stage_if),
      .pi_if      (pi_if),
      .be_if      (be_if),
      .xev_valid  (ctx_if.xev_valid),
      .xev_ready  (ctx_if.xev_ready),
      .xev        (ctx_if.xev)
  );

endmodule
