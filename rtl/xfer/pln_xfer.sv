// Data transfer engine: wait queue, eight DMA channels, the shared walk engine and the block scheduler.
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
  localparam int unsigned RingAddrW = ChanW + RowW;
  localparam int unsigned SegCntW = $clog2(SegDepth + 1);

  logic                                    init;

  // COMMAND LOAD
  logic     [  NumChan-1:0]                load;
  logic     [     CtxW-1:0]                ld_ctx;
  logic                                    ld_write;
  logic     [     BlkW-1:0]                ld_nblk;
  ns_fmt_t                                 ld_fmt;
  pi_op_e                                  ld_op;
  pi_tags_t                                ld_tags;
  logic     [   SrTagW-1:0]                ld_stag_mask;
  logic     [BlkPagesW-1:0]                ld_pages;
  logic     [    AddrW-1:0]                ld_prp1;
  logic     [    AddrW-1:0]                ld_prp2;
  logic     [    AddrW-1:0]                ld_mptr;
  logic     [          1:0]                ld_psdt;
  logic                                    ld_mbox;
  logic     [         16:0]                ld_skip;
  logic                                    ld_dsm;
  logic     [      NsW-1:0]                ld_ns;
  logic     [     EntW-1:0]                ld_entries;
  logic     [     LenW-1:0]                ld_prp_bytes;
  logic     [          6:0]                ld_meta_bytes;
  logic                                    ld_abort;
  logic                                    ld_append;
  logic                                    ld_rgen;
  logic                                    ld_alloc_done;
  logic                                    ld_alloc_ok;
  logic     [   SrTagW-1:0]                ld_rtag;
  logic                                    bind_idle;

  // CHANNEL STATE
  logic     [  NumChan-1:0]                busy;
  logic     [  NumChan-1:0]                mbox;
  logic     [  NumChan-1:0][     CtxW-1:0] ctx;
  logic     [  NumChan-1:0]                write;
  logic     [  NumChan-1:0][BlkPagesW-1:0] pages;
  logic     [  NumChan-1:0]                release_chan;
  logic     [  NumChan-1:0]                seg_clr;

  // ZONE APPEND
  logic     [  NumChan-1:0]                append;
  logic     [  NumChan-1:0][   SrTagW-1:0] tag_field;
  logic     [  NumChan-1:0][          5:0] zse;

  // WALK ENGINE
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
  logic     [  NumChan-1:0]                list_partial;
  logic     [  NumChan-1:0]                seg_open;
  logic     [  NumChan-1:0]                seg_blk;
  logic     [  NumChan-1:0]                emit_ready;
  logic     [  NumChan-1:0]                seg_held;
  logic     [  NumChan-1:0][     QueW-1:0] seg_data;
  logic     [  NumChan-1:0]                seg_drop;
  logic     [  NumChan-1:0]                wr_quiet;
  logic     [  NumChan-1:0]                seg_valid;
  logic     [  NumChan-1:0]                seg_pop;
  logic     [  NumChan-1:0]                seg_flush;
  logic     [  NumChan-1:0][    AddrW-1:0] seg_addr;
  logic     [  NumChan-1:0][     LenW-1:0] seg_bytes;
  logic     [  NumChan-1:0]                seg_last;
  logic                                    ring_rd_en;
  logic     [RingAddrW-1:0]                ring_rd_addr;
  logic     [    DataW-1:0]                ring_rd_data;
  logic                                    ring_wr_en;
  logic     [    DataW-1:0]                ring_wr_data;
  logic     [RingAddrW-1:0]                ring_wr_addr;
  logic     [          1:0]                ring_wr_sel;
  logic                                    wq_valid;
  logic     [    ChanW-1:0]                wq_chan;
  logic     [     QueW-1:0]                wq_data;
  logic     [  NumChan-1:0][  SegCntW-1:0] seg_count;  // write stage, RAM, read and head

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
  logic                                    ev_valid;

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

  // The units that take the mailbox result and the context event clear on
  // init_req itself, one cycle ahead of this unit, so neither is presented in
  // the cycle of the registered init. A channel that ends there is dropped.
  assign mbox_if.xres_valid = (mbox_end != '0) && !init;
  assign mbox_if.xres_err   = (xev_status[mbox_chan] != ST_SUCCESS);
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
  assign xfer_if.chan_ctx   = ctx;

  // ALLOCATION ANSWERS
  // An answer is registered as it arrives, matched against the bound
  // channels and the load stage of the binder in the next cycle, and its
  // match is registered before it sets a channel's bits. The remap base is
  // then added in two stages, low 16 bits first, and registered once more
  // before it is written into the channel, so no add feeds the channel's
  // remapped tag. The binder takes the answers
  // for its read and entry stages into its own record, and an answer for its
  // field stage is added here for the channel that loads in the next cycle.
  localparam int unsigned LoW = 16;

  logic                  ans_valid;
  logic [      CtxW-1:0] ans_ctx;
  logic                  ans_ok;
  logic [    SrTagW-1:0] ans_lba;
  logic                  ans_field_hit;
  logic                  ans_ld_hit;
  logic [   NumChan-1:0] ans_hit;
  logic [   NumChan-1:0] hit_chan;  // the matched channels, registered
  logic                  hit_ld;  // the matched bind loads in this cycle
  logic                  hit_ok;
  logic [    SrTagW-1:0] hit_lba;
  logic [    SrTagW-1:0] hit_tag;
  logic [           5:0] hit_zse;
  logic [    SrTagW-1:0] hit_off;
  logic [         LoW:0] hit_lo;
  logic [   NumChan-1:0] sum_chan;
  logic [       LoW-1:0] sum_lo;
  logic                  sum_carry;
  logic [SrTagW-LoW-1:0] sum_tag_hi;
  logic [SrTagW-LoW-1:0] sum_off_hi;
  logic [         LoW:0] sum_mid;
  logic [       LoW-1:0] sum_top;
  logic [       LoW-1:0] sum_top_carry;
  logic [       LoW-1:0] base_lo;
  logic [         LoW:0] base_mid;  // with its carry out
  logic [       LoW-1:0] base_top;
  logic [       LoW-1:0] base_top_carry;
  logic [   NumChan-1:0] base_chan;  // the base is written for this channel
  logic [    SrTagW-1:0] base;
  logic                  ld_ready;
  logic                  ld_alloc_eff_done;
  logic                  ld_alloc_eff_ok;

  always_ff @(posedge clk) begin
    if (!rst_n || init) ans_valid <= 1'b0;
    else ans_valid <= ctx_if.alloc_valid;
    ans_ctx <= ctx_if.alloc_ctx;
    ans_ok  <= ctx_if.alloc_ok;
    ans_lba <= ctx_if.alloc_lba;
  end

  always_comb begin
    for (int unsigned c = 0; c < NumChan; c++) begin
      ans_hit[c] = ans_valid && busy[c] && append[c] && (ctx[c] == ans_ctx);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      hit_chan <= '0;
      hit_ld <= 1'b0;
      sum_chan <= '0;
      base_chan <= '0;
    end else begin
      hit_chan  <= ans_hit | (ans_ld_hit ? load : '0);
      hit_ld    <= ans_field_hit;
      sum_chan  <= (hit_chan | (hit_ld ? load : '0)) & {NumChan{hit_ok}};
      base_chan <= sum_chan;
    end
  end

  always_comb begin
    hit_tag = hit_ld ? ld_tags.srtag : '0;
    hit_zse = hit_ld ? ld_fmt.zse : '0;
    for (int unsigned c = 0; c < NumChan; c++) begin
      if (hit_chan[c]) begin
        hit_tag = hit_tag | tag_field[c];
        hit_zse = hit_zse | zse[c];
      end
    end
  end

  assign hit_off = hit_lba & SrTagW'(zone_mask(hit_zse));
  assign hit_lo = {1'b0, hit_tag[LoW-1:0]} + {1'b0, hit_off[LoW-1:0]};
  // The high 32 bits are added as two 16-bit parts, the top one for either
  // carry, and the channel's write selects the top part.
  assign sum_mid = {1'b0, sum_tag_hi[LoW-1:0]} + {1'b0, sum_off_hi[LoW-1:0]} + (LoW + 1)'(sum_carry);
  assign sum_top = sum_tag_hi[SrTagW-LoW-1:LoW] + sum_off_hi[SrTagW-LoW-1:LoW];
  assign sum_top_carry = sum_tag_hi[SrTagW-LoW-1:LoW] + sum_off_hi[SrTagW-LoW-1:LoW] + 1'b1;
  assign base = {base_mid[LoW] ? base_top_carry : base_top, base_mid[LoW-1:0], base_lo};

  always_ff @(posedge clk) begin
    hit_ok         <= ans_ok;
    hit_lba        <= ans_lba;
    sum_lo         <= hit_lo[LoW-1:0];
    sum_carry      <= hit_lo[LoW];
    sum_tag_hi     <= hit_tag[SrTagW-1:LoW];
    sum_off_hi     <= hit_off[SrTagW-1:LoW];
    base_lo        <= sum_lo;
    base_mid       <= sum_mid;
    base_top       <= sum_top;
    base_top_carry <= sum_top_carry;
  end

  // A bind whose answer came in its field stage loads with that answer, and
  // its base follows two cycles later. A bind with a record that is in has its
  // base from the binder at the load.
  assign ld_alloc_eff_done = ld_alloc_done || hit_ld;
  assign ld_alloc_eff_ok = hit_ld ? hit_ok : ld_alloc_ok;
  assign ld_ready = !ld_append || ld_alloc_done || (hit_ld && !hit_ok);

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
      .xrd_alloc    (ctx_if.xrd_alloc),
      .ns_fmt       (mbox_if.ns_fmt),
      .ans_valid    (ans_valid),
      .ans_ctx      (ans_ctx),
      .ans_ok       (ans_ok),
      .ans_lba      (ans_lba),
      .ans_field_hit(ans_field_hit),
      .ans_ld_hit   (ans_ld_hit),
      .busy         (busy),
      .load         (load),
      .pop          (err_if.xfer_pop),
      .ld_ctx       (ld_ctx),
      .ld_write     (ld_write),
      .ld_nblk      (ld_nblk),
      .ld_fmt       (ld_fmt),
      .ld_op        (ld_op),
      .ld_tags      (ld_tags),
      .ld_stag_mask (ld_stag_mask),
      .ld_pages     (ld_pages),
      .ld_prp1      (ld_prp1),
      .ld_prp2      (ld_prp2),
      .ld_mptr      (ld_mptr),
      .ld_psdt      (ld_psdt),
      .ld_entries   (ld_entries),
      .ld_prp_bytes (ld_prp_bytes),
      .ld_meta_bytes(ld_meta_bytes),
      .ld_abort     (ld_abort),
      .ld_append    (ld_append),
      .ld_rgen      (ld_rgen),
      .ld_alloc_done(ld_alloc_done),
      .ld_alloc_ok  (ld_alloc_ok),
      .ld_rtag      (ld_rtag),
      .arm_valid    (err_if.arm_valid),
      .arm_sqid     (err_if.arm_sqid),
      .arm_cid      (err_if.arm_cid),
      .hit_valid    (err_if.xfer_hit_valid),
      .hit_idx      (err_if.xfer_hit_idx),
      .ld_mbox      (ld_mbox),
      .ld_skip      (ld_skip),
      .ld_dsm       (ld_dsm),
      .ld_ns        (ld_ns),
      .idle         (bind_idle)
  );

  // CHANNELS
  for (genvar c = 0; c < NumChan; c++) begin : g_chan
    assign seg_clr[c]      = init || release_chan[c];
    assign release_chan[c] = xev_take[c];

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
        .ld_stag_mask (ld_stag_mask),
        .ld_pages     (ld_pages),
        .ld_abort     (ld_abort),
        .ld_mbox      (ld_mbox),
        .ld_dsm       (ld_dsm),
        .ld_ns        (ld_ns),
        .ld_prp_bytes (ld_prp_bytes),
        .ld_append    (ld_append),
        .ld_rgen      (ld_rgen),
        .ld_alloc_done(ld_alloc_eff_done),
        .ld_alloc_ok  (ld_alloc_eff_ok),
        .ld_ready     (ld_ready),
        .ld_rtag      (ld_rtag),
        .busy         (busy[c]),
        .mbox         (mbox[c]),
        .ctx          (ctx[c]),
        .write        (write[c]),
        .pages        (pages[c]),
        .append       (append[c]),
        .tag_field    (tag_field[c]),
        .zse          (zse[c]),
        .ans_set      (hit_chan[c]),
        .ans_ok       (hit_ok),
        .base_wr      (base_chan[c]),
        .base         (base),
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

  // WALK ENGINE
  pln_xfer_walk #(
      .RingRows(RingRows),
      .SegDepth(SegDepth)
  ) u_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .init         (init),
      .load         (load),
      .ld_write     (ld_write),
      .ld_nblk      (ld_nblk),
      .ld_prp1      (ld_prp1),
      .ld_prp2      (ld_prp2),
      .ld_mptr      (ld_mptr),
      .ld_psdt      (ld_psdt),
      .ld_skip      (ld_skip),
      .ld_entries   (ld_entries),
      .ld_prp_bytes (ld_prp_bytes),
      .ld_meta_bytes(ld_meta_bytes),
      .release_chan (release_chan),
      .list_stop    (list_stop),
      .sgl_stop     (sgl_stop),
      .list_quiet   (list_quiet),
      .seg_open     (seg_open),
      .seg_blk      (seg_blk),
      .list_fail    (list_fail),
      .list_partial (list_partial),
      .list_status  (list_status),
      .lrd_req      (lrd_req),
      .lrd_take     (lrd_take),
      .lrd_addr     (lrd_addr),
      .lrd_bytes    (lrd_bytes),
      .lrsp_valid   (lrsp_valid),
      .lrsp_chan    (dma_if.lrsp_chan),
      .lrsp_data    (dma_if.lrsp_data),
      .lrsp_err     (dma_if.lrsp_err),
      .ring_rd_en   (ring_rd_en),
      .ring_rd_addr (ring_rd_addr),
      .ring_rd_data (ring_rd_data),
      .ring_wr_en   (ring_wr_en),
      .ring_wr_data (ring_wr_data),
      .ring_wr_addr (ring_wr_addr),
      .ring_wr_sel  (ring_wr_sel),
      .seg_count    (seg_count),
      .emit         (emit_ready),
      .wq_valid     (wq_valid),
      .wq_chan      (wq_chan),
      .wq_data      (wq_data)
  );

  // SHARED SEGMENT QUEUES
  // The engine's segments wait in one RAM of SegDepth rows per channel, and
  // each channel shows its oldest segment from a head register. A head is
  // refilled only once it is empty, so a channel gives a segment every third
  // cycle at most, while a block needs one to three.
  localparam int unsigned SegPtrW = $clog2(SegDepth);

  logic [NumChan-1:0][SegCntW-1:0] seg_stored;  // in the RAM
  logic [NumChan-1:0][SegPtrW-1:0] seg_wr_ptr;
  logic [NumChan-1:0][SegPtrW-1:0] seg_rd_ptr;
  logic [NumChan-1:0] seg_fetch;  // the head loads from the RAM next cycle
  logic [NumChan-1:0] seg_rd_req;
  logic [NumChan-1:0] seg_rd_gnt;
  logic [NumChan-1:0] seg_take;
  logic [NumChan-1:0] seg_writing;  // the write stage holds a segment of the channel
  logic [ChanW-1:0] seg_rd_chan;
  logic seg_rd_any;
  logic [QueW-1:0] seg_rd_data;

  always_comb begin
    for (int unsigned c = 0; c < NumChan; c++) begin
      seg_rd_req[c] = (seg_stored[c] != '0) && !seg_fetch[c] && !seg_valid[c];
      seg_take[c] = seg_valid[c] && seg_pop[c];
      seg_held[c] = (seg_count[c] != '0);
      seg_writing[c] = wq_valid && (wq_chan == ChanW'(c));
    end
  end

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

  // The engine's write stage drives the write port. A segment counts as
  // stored only once it is written, so it is never read in the cycle of its
  // write.
  pln_ram_1r1w #(
      .Depth(NumChan * SegDepth),
      .Width(QueW)
  ) u_seg_ram (
      .clk    (clk),
      .rd_en  (rst_n && seg_rd_any),
      .rd_addr({seg_rd_chan, seg_rd_ptr[seg_rd_chan]}),
      .rd_data(seg_rd_data),
      .wr_en  (rst_n && wq_valid),
      .wr_addr({wq_chan, seg_wr_ptr[wq_chan]}),
      .wr_mask('1),
      .wr_data(wq_data)
  );

  for (genvar c = 0; c < NumChan; c++) begin : g_seg
    always_ff @(posedge clk) begin
      if (!rst_n || seg_clr[c]) begin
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
        if (seg_writing[c]) seg_wr_ptr[c] <= seg_wr_ptr[c] + 1'b1;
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

  // SHARED LIST RING
  // Every channel owns RingRows rows of one RAM, which the engine writes with
  // list beats and reads for its descriptor decode.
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
      .wr_data(ring_wr_data)
  );

  // JOBS IN THE PIPE
  always_ff @(posedge clk) begin
    if (!rst_n || init) jobs_out <= '0;
    else jobs_out <= jobs_out + JobsW'(job_take != '0) - JobsW'(pi_if.res_valid);
  end

  // SCHEDULER
  assign ctx_if.xev_valid = ev_valid && !init;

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
      .xev_valid  (ev_valid),
      .xev_ready  (ctx_if.xev_ready),
      .xev        (ctx_if.xev)
  );

endmodule
