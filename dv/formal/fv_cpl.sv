// Formal harness of pln_cpl with its sources, pln_queue, the DMA and the release and event ports as free inputs.
module fv_cpl
  import pln_pkg::*;
#(
    parameter int unsigned NumIoq    = 2,
    parameter int unsigned NumIoCtx  = 4,
    parameter int unsigned NumAdmCtx = 2
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     init_req,
    input logic                     run,
    input logic                     halt,
    input logic     [     3:0]      src_valid,
    input cpl_req_t                 src_req       [4],
    input logic     [NumIoq:0][1:0] sq_cq,
    input logic     [NumIoq:0]      cq_room,
    input logic                     post_ready,
    input logic                     post_rsp_valid,
    input logic                     post_rsp_phase,
    input logic                     post_rsp_ien,
    input logic     [VecW-1:0]      post_rsp_iv,
    input logic                     cwr_ready,
    input logic                     cdone_valid,
    input logic                     cdone_err,
    input logic                     rel_ready,
    input logic                     ev_ready
);

  localparam int unsigned NumQ = NumIoq + 1;
  localparam int unsigned NumCtx = NumIoCtx + NumAdmCtx;
  localparam int unsigned CntW = 4;

  // INTERFACES
  pln_ctrl_if ctrl_if ();
  pln_cpl_if cpl_if ();
  pln_queue_if queue_if ();
  pln_ctx_if ctx_if ();
  pln_dma_if dma_if ();
  pln_intr_if intr_if ();
  pln_err_if err_if ();

  logic [3:0] src_ready;

  assign ctrl_if.init_req = init_req;
  assign ctrl_if.run = run;
  assign ctrl_if.halt = halt;

  assign cpl_if.dec_valid = src_valid[0];
  assign cpl_if.dec_req = src_req[0];
  assign cpl_if.ctx_valid = src_valid[1];
  assign cpl_if.ctx_req = src_req[1];
  assign cpl_if.err_valid = src_valid[2];
  assign cpl_if.err_req = src_req[2];
  assign cpl_if.mbx_valid = src_valid[3];
  assign cpl_if.mbx_req = src_req[3];
  assign src_ready = {cpl_if.mbx_ready, cpl_if.err_ready, cpl_if.ctx_ready, cpl_if.dec_ready};

  always_comb begin
    queue_if.sq_cqid = '0;
    queue_if.cq_room = '0;
    for (int unsigned q = 0; q < NumQ; q++) begin
      queue_if.sq_cqid[q] = QidW'(sq_cq[q]);
      queue_if.cq_room[q] = cq_room[q];
    end
  end

  assign queue_if.post_ready     = post_ready;
  assign queue_if.post_rsp_valid = post_rsp_valid;
  assign queue_if.post_rsp_addr  = '0;
  assign queue_if.post_rsp_phase = post_rsp_phase;
  assign queue_if.post_rsp_sqhd  = '0;
  assign queue_if.post_rsp_iv    = post_rsp_iv;
  assign queue_if.post_rsp_ien   = post_rsp_ien;
  assign dma_if.cwr_ready        = cwr_ready;
  assign dma_if.cdone_valid      = cdone_valid;
  assign dma_if.cdone_err        = cdone_err;
  assign ctx_if.rel_ready        = rel_ready;
  assign intr_if.ev_ready        = ev_ready;

  pln_cpl #(
      .NumIoq   (NumIoq),
      .NumIoCtx (NumIoCtx),
      .NumAdmCtx(NumAdmCtx)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctrl_if (ctrl_if.cpl),
      .cpl_if  (cpl_if.cpl),
      .queue_if(queue_if.cpl),
      .ctx_if  (ctx_if.cpl),
      .dma_if  (dma_if.cpl),
      .intr_if (intr_if.cpl),
      .err_if  (err_if.cpl)
  );

  // START IN RESET
  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // HANDSHAKES
  logic [3:0] src_fire;
  logic       post_fire;
  logic       cwr_fire;
  logic       rel_fire;
  logic       ev_fire;
  logic       live;

  assign live      = started && rst_n && !init_req;
  assign src_fire  = src_valid & src_ready;
  assign post_fire = queue_if.post_valid && post_ready;
  assign cwr_fire  = dma_if.cwr_valid && cwr_ready;
  assign rel_fire  = ctx_if.rel_valid && rel_ready;
  assign ev_fire   = intr_if.ev_valid && ev_ready;

  // CONTEXT SHADOW
  // A context is in flight from its request to its release. Each context
  // keeps its CQ and the contexts of that CQ that were taken before it and
  // are still unwritten, and every one of them must be written first.
  logic [NumCtx-1:0]             in_flight;
  logic [NumCtx-1:0]             written;
  logic [NumCtx-1:0][       1:0] ctx_cq;
  logic [NumCtx-1:0][NumCtx-1:0] ahead;
  logic [NumCtx-1:0]             taken;
  logic [NumCtx-1:0][       1:0] taken_cq;
  logic [NumCtx-1:0]             wrote;

  always_comb begin
    wrote = '0;
    if (cwr_fire && 32'(dma_if.cwr_cqe.cid) < NumCtx) wrote[dma_if.cwr_cqe.cid] = 1'b1;
  end

  always_comb begin
    taken    = '0;
    taken_cq = '0;
    for (int unsigned s = 0; s < 4; s++) begin
      if (src_fire[s] && 32'(src_req[s].ctx) < NumCtx) begin
        taken[src_req[s].ctx]    = 1'b1;
        taken_cq[src_req[s].ctx] = sq_cq[src_req[s].sqid];
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    always_ff @(posedge clk) begin
      if (!rst_n || init_req) begin
        in_flight[c] <= 1'b0;
        written[c]   <= 1'b0;
      end else begin
        for (int unsigned o = 0; o < NumCtx; o++) begin
          if (taken[c]) begin
            ahead[c][o] <= in_flight[o] && !written[o] && !wrote[o] && ctx_cq[o] == taken_cq[c];
          end else if (wrote[o]) begin
            ahead[c][o] <= 1'b0;
          end
        end
        if (taken[c]) begin
          in_flight[c] <= 1'b1;
          written[c]   <= 1'b0;
          ctx_cq[c]    <= taken_cq[c];
        end
        if (wrote[c]) written[c] <= 1'b1;
        if (rel_fire && 32'(ctx_if.rel_ctx) == c) in_flight[c] <= 1'b0;
      end
    end
  end

  // SOURCES
  // A request names a free context of the build and an existing SQ, and the
  // CID and SQ id follow from the context so that each CQE can be traced.
  // Offers are held with their payload until taken, and two sources never
  // offer the same context.
  logic     [3:0] src_held;
  cpl_req_t       src_last [4];

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < 4; s++) begin
      if (!rst_n || init_req) src_held[s] <= 1'b0;
      else src_held[s] <= src_valid[s] && !src_ready[s];
      src_last[s] <= src_req[s];
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < 4; s++) begin
      if (src_held[s] && !init_req) assume (src_valid[s] && src_req[s] == src_last[s]);
      if (src_valid[s]) begin
        assume (32'(src_req[s].ctx) < NumCtx);
        assume (32'(src_req[s].sqid) < NumQ);
        assume (!in_flight[src_req[s].ctx]);
        assume (src_req[s].cid == 16'(src_req[s].ctx));
        for (int unsigned o = 0; o < 4; o++) begin
          if (o != s && src_valid[o]) assume (src_req[o].ctx != src_req[s].ctx);
        end
      end
    end
  end

  // QUEUE, DMA AND CONTROL PEERS
  // The SQ to CQ map is fixed while commands are in flight, every response
  // answers an earlier request in order, and halt holds until init_req, as
  // pln_ctrl drives them.
  logic [NumIoq:0][1:0] sq_cq_last;
  logic [CntW-1:0]      posts_open;
  logic [CntW-1:0]      writes_open;
  logic                 halted;

  always_ff @(posedge clk) begin
    sq_cq_last <= sq_cq;
    if (!rst_n || init_req) begin
      posts_open  <= '0;
      writes_open <= '0;
      halted      <= 1'b0;
    end else begin
      posts_open  <= posts_open + CntW'(post_fire) - CntW'(post_rsp_valid);
      writes_open <= writes_open + CntW'(cwr_fire) - CntW'(cdone_valid);
      if (halt) halted <= 1'b1;
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < NumQ; q++) assume (32'(sq_cq[q]) < NumQ);
    if (started && rst_n) assume (sq_cq == sq_cq_last);
    if (post_rsp_valid) assume (posts_open != '0);
    if (cdone_valid) assume (writes_open != '0);
    if (halted && !init_req) assume (halt);
  end

  // COMPLETION UNIQUENESS AND ORDER
  // Every CQE written names a context in flight that has no CQE yet, on the CQ
  // of its SQ, after every context taken earlier for the same CQ. A release
  // follows the CQE of its own context, and only once.
  always_comb begin
    if (live) begin
      if (cwr_fire) begin
        assert (32'(dma_if.cwr_cqe.cid) < NumCtx);
        assert (in_flight[dma_if.cwr_cqe.cid] && !written[dma_if.cwr_cqe.cid]);
        assert (dma_if.cwr_cqid == QidW'(ctx_cq[dma_if.cwr_cqe.cid]));
        assert (ahead[dma_if.cwr_cqe.cid] == '0);
      end
      if (rel_fire) begin
        assert (32'(ctx_if.rel_ctx) < NumCtx);
        assert (in_flight[ctx_if.rel_ctx] && written[ctx_if.rel_ctx]);
      end
      if (queue_if.post_valid) assert (32'(queue_if.post_cqid) < NumQ);
    end
  end

  // REACH
  // The bounded proof says something only at the depths these are reached.
  always_comb begin
    if (live) begin
      cover (cwr_fire);
      cover (rel_fire);
    end
  end

endmodule
