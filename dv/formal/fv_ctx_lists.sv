// Formal harness of the pln_ctx free lists with the poppers and the release port as free inputs.
module fv_ctx_lists
  import pln_pkg::*;
#(
    parameter int unsigned NumIoCtx  = 8,
    parameter int unsigned NumAdmCtx = 2
) (
    input logic            clk,
    input logic            rst_n,
    input logic            init_req,
    input logic            io_pop,
    input logic            adm_pop,
    input logic            rel_valid,
    input logic [CtxW-1:0] rel_ctx
);

  localparam int unsigned NumCtx = NumIoCtx + NumAdmCtx;
  localparam int unsigned FillN = (NumIoCtx > NumAdmCtx) ? NumIoCtx : NumAdmCtx;

  // INTERFACES
  pln_ctrl_if ctrl_if ();
  pln_ctx_if ctx_if ();
  pln_cpl_if cpl_if ();
  pln_err_if err_if ();

  assign ctrl_if.init_req    = init_req;
  assign ctrl_if.run         = 1'b1;
  assign ctrl_if.halt        = 1'b0;
  assign ctx_if.io_pop       = io_pop;
  assign ctx_if.adm_pop      = adm_pop;
  assign ctx_if.rel_valid    = rel_valid;
  assign ctx_if.rel_ctx      = rel_ctx;
  assign ctx_if.ent_wr_valid = 1'b0;
  assign ctx_if.ent_wr_ctx   = '0;
  assign ctx_if.ent_wr_sqe   = '0;
  assign ctx_if.xrd_valid    = 1'b0;
  assign ctx_if.xrd_ctx      = '0;
  assign ctx_if.mrd_valid    = 1'b0;
  assign ctx_if.mrd_ctx      = '0;
  assign ctx_if.arm_valid    = 1'b0;
  assign ctx_if.arm          = '0;
  assign ctx_if.xev_valid    = 1'b0;
  assign ctx_if.xev          = '0;
  assign ctx_if.mev_valid    = 1'b0;
  assign ctx_if.mev          = '0;
  assign cpl_if.ctx_ready    = 1'b1;
  assign err_if.aer_out      = '0;

  pln_ctx #(
      .NumIoCtx (NumIoCtx),
      .NumAdmCtx(NumAdmCtx)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .ctrl_if(ctrl_if.ctx),
      .ctx_if (ctx_if.ctx),
      .cpl_if (cpl_if.ctx),
      .err_if (err_if.ctx)
  );

  // START IN RESET
  // pln_ctrl pulses init_req after rst_n, so the lists start with a fill.
  logic started;
  logic first;

  initial started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_ff @(posedge clk) first <= !rst_n;

  always_comb begin
    if (!started) assume (!rst_n);
    if (started && first) assume (init_req);
  end

  // OWNERSHIP SHADOW
  logic [NumCtx-1:0] taken;
  logic              rel_fire;
  logic              rel_held;
  logic [  CtxW-1:0] rel_last;
  logic [       5:0] fill_age;

  assign rel_fire = rel_valid && ctx_if.rel_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || init_req) begin
      taken    <= '0;
      rel_held <= 1'b0;
      fill_age <= '0;
    end else begin
      if (io_pop) taken[ctx_if.io_ctx] <= 1'b1;
      if (adm_pop) taken[ctx_if.adm_ctx] <= 1'b1;
      if (rel_fire) taken[rel_ctx] <= 1'b0;
      rel_held <= rel_valid && !ctx_if.rel_ready;
      if (!ctrl_if.ctx_init_done && fill_age != '1) fill_age <= fill_age + 1'b1;
    end
    rel_last <= rel_ctx;
  end

  // USERS
  // Contexts are popped only while offered, and only a context in use is
  // released, held until taken.
  always_comb begin
    if (io_pop) assume (ctx_if.io_avail);
    if (adm_pop) assume (ctx_if.adm_avail);
    if (rel_valid) assume (32'(rel_ctx) < NumCtx && taken[rel_ctx]);
    if (rel_held && !init_req) assume (rel_valid && rel_ctx == rel_last);
    if (started && !first) assume (!init_req);
  end

  // EXCLUSIVE OWNERSHIP
  // No context is handed out twice without its release, each list hands out
  // only its own range, nothing is lost or duplicated, and the fill ends in
  // time.
  always_comb begin
    if (started && rst_n && !init_req) begin
      if (io_pop) assert (32'(ctx_if.io_ctx) < NumIoCtx && !taken[ctx_if.io_ctx]);
      if (adm_pop) begin
        assert (32'(ctx_if.adm_ctx) >= NumIoCtx && 32'(ctx_if.adm_ctx) < NumCtx);
        assert (!taken[ctx_if.adm_ctx]);
      end
      if (ctrl_if.ctx_init_done) begin
        assert ($countones(taken) + 32'(ctx_if.io_free) + 32'(ctx_if.adm_free) == NumCtx);
        if (ctx_if.io_avail) assert (ctx_if.io_free != '0);
        if (ctx_if.adm_avail) assert (ctx_if.adm_free != '0);
      end
      assert (32'(fill_age) <= FillN + 1);
    end
  end

endmodule
