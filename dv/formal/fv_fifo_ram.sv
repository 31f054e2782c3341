// Formal harness of pln_fifo_ram against a reference queue.
module fv_fifo_ram #(
    parameter int unsigned Width = 3,
    parameter int unsigned Depth = 8,
    localparam int unsigned CntW = $clog2(Depth + 1),
    localparam int unsigned PtrW = $clog2(Depth)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clr,
    input logic             in_valid,
    input logic [Width-1:0] in_data,
    input logic             out_ready
);

  logic             in_ready;
  logic             out_valid;
  logic [Width-1:0] out_data;
  logic [ CntW-1:0] count;

  pln_fifo_ram #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (clr),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // START IN RESET
  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // REFERENCE QUEUE
  logic [Width-1:0] model_data  [Depth];
  logic [ PtrW-1:0] model_wr;
  logic [ PtrW-1:0] model_rd;
  logic [ CntW-1:0] model_count;
  logic             push;
  logic             pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      model_wr    <= '0;
      model_rd    <= '0;
      model_count <= '0;
    end else begin
      if (push) begin
        model_data[model_wr] <= in_data;
        model_wr <= model_wr + 1'b1;
      end
      if (pop) model_rd <= model_rd + 1'b1;
      model_count <= model_count + CntW'(push) - CntW'(pop);
    end
  end

  // STATE OF THE DESIGN
  // These tie the buffer, the read in flight and every unread RAM lane to the
  // reference queue, which makes the induction step hold.
  localparam int unsigned Lanes = 4;
  localparam int unsigned LaneW = $clog2(Lanes);

  logic [Lanes*Width-1:0] ram_word[Depth/Lanes];
  logic [PtrW-1:0] next_rd;  // reference index of the first entry still in the RAM
  logic [PtrW:0] held;

  for (genvar w = 0; w < Depth / Lanes; w++) begin : g_word
    assign ram_word[w] = (Lanes * Width)'(u_dut.u_ram.g_macro.u_tiles.g_row[0].g_col[0].g_32x46.u_macro.mem[w]);
  end

  assign next_rd = model_rd + PtrW'(u_dut.buffer_count) + PtrW'(u_dut.rd_pending);

  always_comb begin
    if (started && rst_n) begin
      assert (32'(count) == 32'(u_dut.ram_count) + 32'(u_dut.rd_pending) + 32'(u_dut.buffer_count));
      assert (u_dut.buffer_count <= 2'd2);
      assert (model_wr == model_rd + PtrW'(model_count));
      assert (u_dut.wr_ptr == u_dut.rd_ptr + PtrW'(u_dut.ram_count));
      if (u_dut.buffer_count != '0) assert (u_dut.buffer[0] == model_data[model_rd]);
      if (u_dut.buffer_count == 2'd2) assert (u_dut.buffer[1] == model_data[model_rd+1'b1]);
      if (u_dut.rd_pending) begin
        assert (u_dut.rd_lane == LaneW'(u_dut.rd_ptr - 1'b1));
        assert (u_dut.ram_rd_data[u_dut.rd_lane*Width+:Width] ==
                model_data[model_rd+PtrW'(u_dut.buffer_count)]);
      end
      for (int unsigned i = 0; i < Depth; i++) begin
        if (i < 32'(u_dut.ram_count)) begin
          held = (PtrW + 1)'(u_dut.rd_ptr) + (PtrW + 1)'(i);
          assert (ram_word[PtrW'(held) >> LaneW][(PtrW'(held) & PtrW'(Lanes - 1))*Width+:Width] ==
                  model_data[next_rd+PtrW'(i)]);
        end
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (started && rst_n) begin
      assert (count == model_count);
      assert (count <= CntW'(Depth));
      assert (in_ready == (count != CntW'(Depth)));
      assert (out_valid == (count != '0));
      if (out_valid) assert (out_data == model_data[model_rd]);
    end
  end

endmodule
