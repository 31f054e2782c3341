// Formal harness of the pln_ctx free lists with the poppers and the release port as free inputs.
module fv_ctx_lists
  import pln_pkg::*;
#(
    parameter int unsigned NumIoCtx  = 4,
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

  // STATE OF THE DESIGN
  // Every context is either handed out or held exactly once by its list,
  // counted over the output buffer, the read in flight and the unread RAM
  // lanes of the I/O list and the slots of the admin list. These make the
  // induction step hold.
  localparam int unsigned Lanes = (NumIoCtx >= 8) ? 4 : NumIoCtx / 2;  // as pln_fifo_ram packs them
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned IoPtrW = $clog2(NumIoCtx);
  localparam int unsigned AdmPtrW = $clog2(NumAdmCtx);  // both depths are powers of two

  logic [Lanes*CtxW-1:0]      io_word     [NumIoCtx/Lanes];
  logic [      CtxW-1:0]      io_entry    [      NumIoCtx];
  logic [  NumIoCtx-1:0]      io_held;
  logic [      CtxW-1:0]      adm_entry   [     NumAdmCtx];
  logic [ NumAdmCtx-1:0]      adm_held;
  logic [    NumCtx-1:0][3:0] held_count;
  logic [    IoPtrW-1:0]      io_slot;
  logic [           1:0]      io_buffered;

  for (genvar w = 0; w < NumIoCtx / Lanes; w++) begin : g_word
    assign io_word[w] = (Lanes * CtxW)'(
        u_dut.u_io_list.u_ram.g_macro.u_tiles.g_row[0].g_col[0].g_32x46.u_macro.mem[w]);
  end

  assign io_buffered = u_dut.u_io_list.buffer_count;

  always_comb begin
    for (int unsigned k = 0; k < NumIoCtx; k++) begin
      io_held[k] = k < 32'(u_dut.u_io_list.count);
      io_slot = u_dut.u_io_list.rd_ptr + IoPtrW'(k) - IoPtrW'(io_buffered) -
          IoPtrW'(u_dut.u_io_list.rd_pending);
      if (k < 32'(io_buffered)) begin
        io_entry[k] = u_dut.u_io_list.buffer[k];
      end else if (u_dut.u_io_list.rd_pending && k == 32'(io_buffered)) begin
        io_entry[k] = u_dut.u_io_list.ram_rd_data[u_dut.u_io_list.rd_lane*CtxW+:CtxW];
      end else begin
        io_entry[k] = io_word[io_slot>>LaneW][(io_slot&IoPtrW'(Lanes-1))*CtxW+:CtxW];
      end
    end
    for (int unsigned k = 0; k < NumAdmCtx; k++) begin
      adm_held[k]  = k < 32'(u_dut.u_adm_list.count);
      adm_entry[k] = u_dut.u_adm_list.mem[u_dut.u_adm_list.rd_ptr+AdmPtrW'(k)];
    end
    held_count = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      for (int unsigned k = 0; k < NumIoCtx; k++) begin
        if (io_held[k] && 32'(io_entry[k]) == c) held_count[c] = held_count[c] + 1'b1;
      end
      for (int unsigned k = 0; k < NumAdmCtx; k++) begin
        if (adm_held[k] && 32'(adm_entry[k]) == c) held_count[c] = held_count[c] + 1'b1;
      end
    end
  end

  always_comb begin
    if (started && rst_n && !init_req && !first) begin
      assert (u_dut.filling || u_dut.init_done);
      assert (!(u_dut.filling && u_dut.init_done));
      assert (32'(u_dut.u_io_list.count) == 32'(u_dut.u_io_list.ram_count) +
              32'(u_dut.u_io_list.rd_pending) + 32'(io_buffered));
      assert (io_buffered <= 2'd2);
      assert (u_dut.u_io_list.wr_ptr == u_dut.u_io_list.rd_ptr + IoPtrW'(u_dut.u_io_list.ram_count));
      if (u_dut.u_io_list.rd_pending) begin
        assert (u_dut.u_io_list.rd_lane == LaneW'(u_dut.u_io_list.rd_ptr - 1'b1));
      end
      assert (32'(u_dut.u_adm_list.count) <= NumAdmCtx);
      assert (u_dut.u_adm_list.wr_ptr == u_dut.u_adm_list.rd_ptr + AdmPtrW'(u_dut.u_adm_list.count));
      for (int unsigned k = 0; k < NumIoCtx; k++) begin
        if (io_held[k]) assert (32'(io_entry[k]) < NumIoCtx);
      end
      for (int unsigned k = 0; k < NumAdmCtx; k++) begin
        if (adm_held[k]) assert (32'(adm_entry[k]) >= NumIoCtx && 32'(adm_entry[k]) < NumCtx);
      end
      if (u_dut.filling) begin
        assert (taken == '0);
        assert (32'(u_dut.fill_idx) < FillN);
        assert (fill_age == 6'(u_dut.fill_idx));
        for (int unsigned c = 0; c < NumIoCtx; c++) begin
          assert (held_count[c] == ((c < 32'(u_dut.fill_idx)) ? 4'd1 : 4'd0));
        end
        for (int unsigned c = 0; c < NumAdmCtx; c++) begin
          assert (held_count[NumIoCtx+c] == ((c < 32'(u_dut.fill_idx)) ? 4'd1 : 4'd0));
        end
      end else begin
        assert (32'(fill_age) == FillN);
        for (int unsigned c = 0; c < NumCtx; c++) begin
          assert (32'(held_count[c]) + 32'(taken[c]) == 1);
        end
      end
    end
  end

  // REACH
  always_comb begin
    if (started && rst_n && !init_req && ctrl_if.ctx_init_done) begin
      cover (rel_fire && 32'(rel_ctx) < NumIoCtx && io_pop);
      cover (rel_fire && 32'(rel_ctx) >= NumIoCtx && adm_pop);
    end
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
