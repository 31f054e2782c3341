// Free list and entry RAM rules of pln_ctx.
module pln_ctx_chk
  import pln_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                clr,
    input logic                io_pop,
    input logic                io_avail,
    input logic                adm_pop,
    input logic                adm_avail,
    input logic                rel_valid,
    input logic                rel_ready,
    input logic     [CtxW-1:0] rel_ctx,
    input logic                filling,
    input logic     [     2:0] ent_gnt,
    input logic                xrd_rvalid,
    input logic                mrd_rvalid,
    input logic                cpl_valid,
    input logic                cpl_ready,
    input cpl_req_t            cpl_req
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clr); a_io_pop_avail :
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
  a_cpl_stable :
  assert property (cpl_valid && !cpl_ready |=> cpl_valid && $stable(cpl_req));
  a_cpl_known :
  assert property (cpl_valid |-> !$isunknown(cpl_req));

endmodule

bind pln_ctx pln_ctx_chk u_pln_ctx_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .clr       (clr),
    .io_pop    (ctx_if.io_pop),
    .io_avail  (ctx_if.io_avail),
    .adm_pop   (ctx_if.adm_pop),
    .adm_avail (ctx_if.adm_avail),
    .rel_valid (ctx_if.rel_valid),
    .rel_ready (ctx_if.rel_ready),
    .rel_ctx   (ctx_if.rel_ctx),
    .filling   (filling),
    .ent_gnt   (ent_gnt),
    .xrd_rvalid(ctx_if.xrd_rvalid),
    .mrd_rvalid(ctx_if.mrd_rvalid),
    .cpl_valid (cpl_if.ctx_valid),
    .cpl_ready (cpl_if.ctx_ready),
    .cpl_req   (cpl_if.ctx_req)
);
