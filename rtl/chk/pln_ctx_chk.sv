// Free list and entry RAM rules of pln_ctx.
module pln_ctx_chk
  import pln_pkg::*;
#(
    parameter int unsigned NumIoCtx  = 256,
    parameter int unsigned NumAdmCtx = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic                clr,
    input logic                io_pop,
    input logic                io_avail,
    input logic     [CtxW-1:0] io_ctx,
    input logic     [CtxW-1:0] io_count,
    input logic                adm_pop,
    input logic                adm_avail,
    input logic     [CtxW-1:0] adm_ctx,
    input logic     [CtxW-1:0] adm_count,
    input logic                rel_valid,
    input logic                rel_ready,
    input logic     [CtxW-1:0] rel_ctx,
    input logic                filling,
    input logic                filled,
    input logic     [     2:0] ent_gnt,
    input logic                xrd_rvalid,
    input logic                mrd_rvalid,
    input logic                lrd_valid,
    input logic     [CtxW-1:0] lrd_ctx,
    input logic                cpl_valid,
    input logic                cpl_ready,
    input cpl_req_t            cpl_req
);

  localparam int unsigned NumCtx = NumIoCtx + NumAdmCtx;
  localparam int unsigned CtxSpan = 1 << CtxW;  // every value of a context field

  // CONTEXTS HANDED OUT
  // The flags cover every context number, so an out-of-range one is caught by
  // the range checks below and not dropped by the index.
  logic [CtxSpan-1:0] taken;
  logic               rel_fire;

  assign rel_fire = rel_valid && rel_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      taken <= '0;
    end else begin
      if (io_pop) taken[io_ctx] <= 1'b1;
      if (adm_pop) taken[adm_ctx] <= 1'b1;
      if (rel_fire) taken[rel_ctx] <= 1'b0;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clr);

  // FREE LISTS
  a_io_once :
  assert property (io_pop |-> 32'(io_ctx) < NumIoCtx && !taken[io_ctx]);
  a_adm_once :
  assert property (adm_pop |-> 32'(adm_ctx) >= NumIoCtx && 32'(adm_ctx) < NumCtx &&
                   !taken[adm_ctx]);
  a_rel_taken :
  assert property (rel_fire |-> 32'(rel_ctx) < NumCtx && taken[rel_ctx]);
  a_none_lost :
  assert property (filled |-> $countones(taken) + 32'(io_count) + 32'(adm_count) == NumCtx);
  a_io_pop_avail :
  assert property (io_pop |-> io_avail);
  a_adm_pop_avail :
  assert property (adm_pop |-> adm_avail);
  a_no_pop_filling :
  assert property (filling |-> !io_pop && !adm_pop);
  a_rel_stable :
  assert property (rel_valid && !rel_ready |=> rel_valid && $stable(rel_ctx));
  a_ent_onehot :
  assert property ($onehot0(ent_gnt));
  a_rvalid_excl :
  assert property (!(xrd_rvalid && mrd_rvalid));
  // The error log reads a failed command's entry after its CQ post, and the
  // context must still be held then.
  a_lrd_alone :
  assert property (lrd_valid |-> ent_gnt == '0);
  a_lrd_held :
  assert property (lrd_valid |-> taken[lrd_ctx]);
  a_cpl_stable :
  assert property (cpl_valid && !cpl_ready |=> cpl_valid && $stable(cpl_req));
  a_cpl_known :
  assert property (cpl_valid |-> !$isunknown(cpl_req));

  // A completion names a context that is handed out and has no completion
  // sent since it was handed out, as the proof of pln_cpl assumes.
  logic [CtxSpan-1:0] cpl_sent;

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      cpl_sent <= '0;
    end else begin
      if (cpl_valid && cpl_ready && 32'(cpl_req.ctx) < NumCtx) cpl_sent[cpl_req.ctx] <= 1'b1;
      if (rel_fire) cpl_sent[rel_ctx] <= 1'b0;
    end
  end

  a_cpl_free :
  assert property (cpl_valid |-> 32'(cpl_req.ctx) < NumCtx && taken[cpl_req.ctx] &&
      !cpl_sent[cpl_req.ctx]);

endmodule

bind pln_ctx pln_ctx_chk #(
    .NumIoCtx (NumIoCtx),
    .NumAdmCtx(NumAdmCtx)
) u_pln_ctx_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .clr       (clr),
    .io_pop    (ctx_if.io_pop),
    .io_avail  (ctx_if.io_avail),
    .io_ctx    (ctx_if.io_ctx),
    .io_count  (CtxW'(io_count)),
    .adm_pop   (ctx_if.adm_pop),
    .adm_avail (ctx_if.adm_avail),
    .adm_ctx   (ctx_if.adm_ctx),
    .adm_count (CtxW'(adm_count)),
    .rel_valid (ctx_if.rel_valid),
    .rel_ready (ctx_if.rel_ready),
    .rel_ctx   (ctx_if.rel_ctx),
    .filling   (filling),
    .filled    (init_done),
    .ent_gnt   (ent_gnt),
    .xrd_rvalid(ctx_if.xrd_rvalid),
    .mrd_rvalid(ctx_if.mrd_rvalid),
    .lrd_valid (err_if.ent_rd_valid),
    .lrd_ctx   (err_if.ent_rd_ctx),
    .cpl_valid (cpl_if.ctx_valid),
    .cpl_ready (cpl_if.ctx_ready),
    .cpl_req   (cpl_if.ctx_req)
);
