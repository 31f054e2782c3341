// Channel arbitration of pln_xfer: reservation order, host requests, credits, block jobs and events.
module pln_xfer_sched
  import pln_pkg::*;
#(
    parameter int unsigned TrackDepth = 16  // host writes of a channel waiting for wdone
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          init,
    input  logic                                          halt,
    // CHANNEL STATE
    input  logic             [NumChan-1:0][     CtxW-1:0] ctx,
    input  logic             [NumChan-1:0]                write,
    input  logic             [NumChan-1:0][BlkPagesW-1:0] pages,
    // RESERVATION
    input  logic             [NumChan-1:0]                rsv_req,
    output logic             [NumChan-1:0]                rsv_push,
    output logic             [NumChan-1:0]                rsv_grant,
    // LIST READS AND SEGMENTS
    input  logic             [NumChan-1:0]                lrd_req,
    output logic             [NumChan-1:0]                lrd_take,
    input  logic             [NumChan-1:0][    AddrW-1:0] lrd_addr,
    input  logic             [NumChan-1:0][     LenW-1:0] lrd_bytes,
    output logic             [NumChan-1:0]                lrsp_valid,
    input  logic             [NumChan-1:0]                seg_valid,
    output logic             [NumChan-1:0]                seg_pop,
    input  logic             [NumChan-1:0]                seg_flush,
    input  logic             [NumChan-1:0][    AddrW-1:0] seg_addr,
    input  logic             [NumChan-1:0][     LenW-1:0] seg_bytes,
    input  logic             [NumChan-1:0]                seg_last,
    input  logic             [NumChan-1:0]                seg_drop,
    input  logic             [NumChan-1:0]                wr_quiet,
    // DATA READ ISSUE
    input  logic             [NumChan-1:0]                iss_ok,
    output logic             [NumChan-1:0]                iss_seg,
    output logic                                          iss_last,
    // CREDITS AND CANCEL
    input  logic             [NumChan-1:0]                credit_req,
    output logic             [NumChan-1:0]                credit_take,
    input  logic             [NumChan-1:0]                cancel_req,
    output logic             [NumChan-1:0]                cancel_take,
    // STAGING AND JOBS
    output logic             [NumChan-1:0]                stg_blk,
    output logic             [NumChan-1:0]                stg_err,
    input  logic             [NumChan-1:0]                job_req,
    input  pi_job_t          [NumChan-1:0]                job,
    output logic             [NumChan-1:0]                job_take,
    output logic             [NumChan-1:0]                res_valid,
    // HOST WRITES
    output logic             [NumChan-1:0]                xwr_issue,
    output logic                                          xwr_last,
    output logic                                          xwr_drop,
    output logic             [NumChan-1:0]                wdone_valid,
    output logic                                          wdone_last,
    // DATA PART DONE
    input  logic             [NumChan-1:0]                xev_req,
    input  status_t          [NumChan-1:0]                xev_status,
    input  logic             [NumChan-1:0][     BlkW-1:0] xev_blk,
    output logic             [NumChan-1:0]                xev_take,
    // UNITS
           pln_dma_if.xfer                                dma_if,
           pln_stage_if.xfer                              stage_if,
           pln_pi_if.xfer                                 pi_if,
           pln_be_if.xfer                                 be_if,
    output logic                                          xev_valid,
    input  logic                                          xev_ready,
    output ctx_ev_t                                       xev
);

  localparam int unsigned RsvW = ChanW + BlkPagesW;
  localparam int unsigned XrdW = 1 + AddrW + LenW + CtxW + ChanW + 1;
  localparam int unsigned XwrW = AddrW + LenW + CtxW + ChanW + 2;
  localparam int unsigned EvW = $bits(ctx_ev_t);
  localparam int unsigned JobW = $bits(pi_job_t);

  // RESERVATION ORDER
  // A channel has one request at most in the queue, so a queue as deep as
  // the channel count never refuses one, and an old request blocks younger ones.
  logic [NumChan-1:0] rsv_gnt;
  logic [  ChanW-1:0] rsv_idx;
  logic               rsv_any;
  logic               rsv_in_ready;
  logic [   RsvW-1:0] rsv_out;
  logic               rsv_out_valid;

  pln_rr_arb #(
      .Num(NumChan)
  ) u_rsv_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (rsv_req),
      .take     (rsv_in_ready),
      .gnt      (rsv_gnt),
      .gnt_idx  (rsv_idx),
      .gnt_valid(rsv_any)
  );

  pln_fifo #(
      .Width(RsvW),
      .Depth(NumChan)
  ) u_rsv_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (init),
      .in_valid (rsv_any),
      .in_ready (rsv_in_ready),
      .in_data  ({rsv_idx, pages[rsv_idx]}),
      .out_valid(rsv_out_valid),
      .out_ready(stage_if.rsv_ready),
      .out_data (rsv_out),
      // The FIFO's unused outputs are left open.
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign rsv_push = rsv_gnt & {NumChan{rsv_in_ready}};
  assign stage_if.rsv_valid = rsv_out_valid;
  assign {stage_if.rsv_chan, stage_if.rsv_pages} = rsv_out;

  // CHANNEL DECODE OF RETURNS
  always_comb begin
    for (int unsigned c = 0; c < NumChan; c++) begin
      rsv_grant[c] = rsv_out_valid && stage_if.rsv_ready && (stage_if.rsv_chan == ChanW'(c));
      lrsp_valid[c] = dma_if.lrsp_valid && (dma_if.lrsp_chan == ChanW'(c));
      stg_blk[c] = stage_if.blk_valid && (stage_if.blk_chan == ChanW'(c));
      stg_err[c] = stg_blk[c] && stage_if.blk_err;
      res_valid[c] = pi_if.res_valid && (pi_if.res.chan == ChanW'(c));
    end
  end

  // List beats always have room because ring rows are taken when the read is planned.
  assign dma_if.lrsp_ready = 1'b1;

  // HOST READS
  // List reads go first because they are short and must never wait on the pipe.
  logic [NumChan-1:0] dat_req;
  logic [NumChan-1:0] list_gnt;
  logic [NumChan-1:0] dat_gnt;
  logic [  ChanW-1:0] list_idx;
  logic [  ChanW-1:0] dat_idx;
  logic               list_any;
  logic               dat_any;
  logic               xrd_in_ready;
  logic               xrd_in_valid;
  logic [   XrdW-1:0] xrd_in;
  logic [   XrdW-1:0] xrd_out;
  logic [NumChan-1:0] dat_take;

  assign dat_req = iss_ok & seg_valid & write;

  pln_rr_arb #(
      .Num(NumChan)
  ) u_list_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (lrd_req),
      .take     (xrd_in_ready),
      .gnt      (list_gnt),
      .gnt_idx  (list_idx),
      .gnt_valid(list_any)
  );

  pln_rr_arb #(
      .Num(NumChan)
  ) u_dat_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (dat_req),
      .take     (xrd_in_ready && !list_any),
      .gnt      (dat_gnt),
      .gnt_idx  (dat_idx),
      .gnt_valid(dat_any)
  );

  assign xrd_in_valid = list_any || dat_any;
  assign lrd_take = list_gnt & {NumChan{xrd_in_ready}};
  assign dat_take = dat_gnt & {NumChan{xrd_in_ready && !list_any}};
  assign iss_seg = dat_take;
  assign iss_last = seg_last[dat_idx];

  always_comb begin
    if (list_any) begin
      xrd_in = {1'b1, lrd_addr[list_idx], lrd_bytes[list_idx], ctx[list_idx], list_idx, 1'b0};
    end else begin
      xrd_in = {
        1'b0, seg_addr[dat_idx], seg_bytes[dat_idx], ctx[dat_idx], dat_idx, seg_last[dat_idx]
      };
    end
  end

  pln_skid #(
      .Width(XrdW)
  ) u_xrd_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (init),
      .in_valid (xrd_in_valid),
      .in_ready (xrd_in_ready),
      .in_data  (xrd_in),
      .out_valid(dma_if.xrd_valid),
      .out_ready(dma_if.xrd_ready),
      .out_data (xrd_out)
  );

  assign {dma_if.xrd_list, dma_if.xrd_addr, dma_if.xrd_bytes, dma_if.xrd_ctx, dma_if.xrd_chan,
          dma_if.xrd_blk_last} = xrd_out;

  // CREDITS
  logic [NumChan-1:0] cred_gnt;
  logic [  ChanW-1:0] cred_idx;
  logic               cred_any;
  logic               cred_in_ready;

  pln_rr_arb #(
      .Num(NumChan)
  ) u_cred_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (credit_req),
      .take     (cred_in_ready),
      .gnt      (cred_gnt),
      .gnt_idx  (cred_idx),
      .gnt_valid(cred_any)
  );

  pln_skid #(
      .Width(CtxW)
  ) u_cred_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (init),
      .in_valid (cred_any),
      .in_ready (cred_in_ready),
      .in_data  (ctx[cred_idx]),
      .out_valid(be_if.credit_valid),
      .out_ready(be_if.credit_ready),
      .out_data (be_if.credit_tag)
  );

  assign credit_take = cred_gnt & {NumChan{cred_in_ready}};

  // CANCEL
  logic [NumChan-1:0] canc_gnt;
  logic [  ChanW-1:0] canc_idx;
  logic               canc_any;
  logic               canc_in_ready;

  pln_rr_arb #(
      .Num(NumChan)
  ) u_canc_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (cancel_req),
      .take     (canc_in_ready),
      .gnt      (canc_gnt),
      .gnt_idx  (canc_idx),
      .gnt_valid(canc_any)
  );

  pln_skid #(
      .Width(CtxW)
  ) u_canc_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (init),
      .in_valid (canc_any),
      .in_ready (canc_in_ready),
      .in_data  (ctx[canc_idx]),
      .out_valid(be_if.cancel_valid),
      .out_ready(be_if.cancel_ready),
      .out_data (be_if.cancel_tag)
  );

  assign cancel_take = canc_gnt & {NumChan{canc_in_ready}};

  // BLOCK JOBS
  // A read job also queues its channel for host writes, so write requests
  // reach pln_dma in job order.
  logic [NumChan-1:0] job_ok;
  logic [NumChan-1:0] job_elig;
  logic [NumChan-1:0] job_gnt;
  logic [  ChanW-1:0] job_idx;
  logic               job_pick;
  logic               job_any;
  logic               job_in_ready;
  logic               job_take_any;
  logic               ord_in_ready;
  logic               ord_valid;
  logic [  ChanW-1:0] ord_chan;
  logic               ord_pop;
  logic [   JobW-1:0] job_out;

  always_comb begin
    for (int unsigned c = 0; c < NumChan; c++) begin
      job_ok[c] = job_req[c] && (write[c] || ord_in_ready);
    end
  end

  // The arbiter picks from the eligibility of the cycle before, and the take
  // also needs the request now. This keeps the pick off the job counters at
  // the cost of one cycle before a new request is taken.
  always_ff @(posedge clk) begin
    if (!rst_n || init) job_elig <= '0;
    else job_elig <= job_ok;
  end

  pln_rr_arb #(
      .Num(NumChan)
  ) u_job_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (job_elig),
      .take     (job_take_any),
      .gnt      (job_gnt),
      .gnt_idx  (job_idx),
      .gnt_valid(job_pick)
  );

  assign job_any = job_pick && ((job_gnt & job_ok) != '0);
  assign job_take = job_gnt & job_ok & {NumChan{job_in_ready}};
  assign job_take_any = job_any && job_in_ready;

  pln_skid #(
      .Width(JobW)
  ) u_job_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (init),
      .in_valid (job_any),
      .in_ready (job_in_ready),
      .in_data  (job[job_idx]),
      .out_valid(pi_if.job_valid),
      .out_ready(pi_if.job_ready),
      .out_data (job_out)
  );

  assign pi_if.job = pi_job_t'(job_out);

  pln_fifo #(
      .Width(ChanW),
      .Depth(NumChan)
  ) u_ord_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (init),
      .in_valid (job_take_any && !write[job_idx]),
      .in_ready (ord_in_ready),
      .in_data  (job_idx),
      .out_valid(ord_valid),
      .out_ready(ord_pop),
      .out_data (ord_chan),
      // The FIFO's unused outputs are left open.
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // HOST WRITES
  logic [NumChan-1:0] trk_in_ready;
  logic [NumChan-1:0] trk_out;
  logic               xwr_in_ready;
  logic               xwr_go;
  logic [   XwrW-1:0] xwr_out;

  // A dropped segment gets no wdone, so it waits until every earlier write of
  // its channel is done and counts as done when it is issued.
  assign xwr_go = ord_valid && !halt && seg_valid[ord_chan] && xwr_in_ready &&
      trk_in_ready[ord_chan] && (!seg_drop[ord_chan] || wr_quiet[ord_chan]);
  assign ord_pop = xwr_go && seg_last[ord_chan];
  assign xwr_last = seg_last[ord_chan];
  assign xwr_drop = seg_drop[ord_chan];

  always_comb begin
    for (int unsigned c = 0; c < NumChan; c++) begin
      xwr_issue[c] = xwr_go && (ord_chan == ChanW'(c));
      seg_pop[c] = dat_take[c] || xwr_issue[c] || seg_flush[c];
      wdone_valid[c] = dma_if.wdone_valid && (dma_if.wdone_chan == ChanW'(c));
    end
  end

  pln_skid #(
      .Width(XwrW)
  ) u_xwr_skid (
      .clk(clk),
      .rst_n(rst_n),
      .clr(init),
      .in_valid(xwr_go),
      .in_ready(xwr_in_ready),
      .in_data({
        seg_addr[ord_chan],
        seg_bytes[ord_chan],
        ctx[ord_chan],
        ord_chan,
        seg_last[ord_chan],
        seg_drop[ord_chan]
      }),
      .out_valid(dma_if.xwr_valid),
      .out_ready(dma_if.xwr_ready),
      .out_data(xwr_out)
  );

  assign {dma_if.xwr_addr, dma_if.xwr_bytes, dma_if.xwr_ctx, dma_if.xwr_chan, dma_if.xwr_blk_last,
          dma_if.xwr_drop} = xwr_out;

  // WRITE DONE TRACKING
  // The block of a failed write is found by counting block ends among the
  // channel's requests, which complete in order.
  for (genvar c = 0; c < NumChan; c++) begin : g_trk
    pln_fifo #(
        .Width(1),
        .Depth(TrackDepth)
    ) u_trk_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .clr      (init),
        .in_valid (xwr_issue[c] && !xwr_drop),
        .in_ready (trk_in_ready[c]),
        .in_data  (xwr_last),
        // The FIFO's unused outputs are left open.
        // verilator lint_off PINCONNECTEMPTY
        .out_valid(),
        // verilator lint_on PINCONNECTEMPTY
        .out_ready(wdone_valid[c]),
        .out_data (trk_out[c]),
        // The FIFO's unused outputs are left open.
        // verilator lint_off PINCONNECTEMPTY
        .count    ()
        // verilator lint_on PINCONNECTEMPTY
    );
  end

  assign wdone_last = trk_out[dma_if.wdone_chan];

  // DATA PART EVENTS
  logic    [NumChan-1:0] ev_gnt;
  logic    [  ChanW-1:0] ev_idx;
  logic                  ev_any;
  logic                  ev_in_ready;
  ctx_ev_t               ev_in;
  logic    [    EvW-1:0] ev_out;

  pln_rr_arb #(
      .Num(NumChan)
  ) u_ev_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (xev_req),
      .take     (ev_in_ready),
      .gnt      (ev_gnt),
      .gnt_idx  (ev_idx),
      .gnt_valid(ev_any)
  );

  always_comb begin
    ev_in        = '0;
    ev_in.ctx    = ctx[ev_idx];
    ev_in.kind   = CTX_EV_XFER;
    ev_in.status = xev_status[ev_idx];
    ev_in.blk    = xev_blk[ev_idx];
  end

  pln_skid #(
      .Width(EvW)
  ) u_ev_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (init),
      .in_valid (ev_any),
      .in_ready (ev_in_ready),
      .in_data  (ev_in),
      .out_valid(xev_valid),
      .out_ready(xev_ready),
      .out_data (ev_out)
  );

  assign xev = ctx_ev_t'(ev_out);
  assign xev_take = ev_gnt & {NumChan{ev_in_ready}};

endmodule
