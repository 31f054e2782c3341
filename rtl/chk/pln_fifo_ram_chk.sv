// Handshake, occupancy and order rules of pln_fifo_ram.
module pln_fifo_ram_chk #(
    parameter  int unsigned Width = 9,
    parameter  int unsigned Depth = 256,
    localparam int unsigned CntW  = $clog2(Depth + 1),
    localparam int unsigned PtrW  = $clog2(Depth)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clr,
    input logic             in_valid,
    input logic             in_ready,
    input logic [Width-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [Width-1:0] out_data,
    input logic [ CntW-1:0] count,
    input logic [   PtrW:0] ram_count,
    input logic             ram_push,
    input logic             ram_read,
    input logic             rd_pending,
    input logic [      1:0] buffer_count
);

  // REFERENCE ORDER
  // Every accepted entry is kept here by its own push and pop counters.
  logic [Width-1:0] expect_data[Depth];
  logic [ PtrW-1:0] expect_wr;
  logic [ PtrW-1:0] expect_rd;

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      expect_wr <= '0;
      expect_rd <= '0;
    end else begin
      if (in_valid && in_ready) begin
        expect_data[expect_wr] <= in_data;
        expect_wr <= expect_wr + 1'b1;
      end
      if (out_valid && out_ready) expect_rd <= expect_rd + 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clr);

  // HANDSHAKES
  a_no_pop_empty :
  assert property (out_ready |-> out_valid);
  a_no_push_full :
  assert property (count == CntW'(Depth) |-> !in_ready);
  a_out_stable :
  assert property (out_valid && !out_ready && !clr |=> out_valid && $stable(out_data));
  a_in_known :
  assert property (in_valid |-> !$isunknown(in_data));

  // OCCUPANCY
  a_count_bound :
  assert property (count <= CntW'(Depth));
  a_none_lost :
  assert property (32'(count) == 32'(ram_count) + 32'(rd_pending) + 32'(buffer_count));
  a_ram_no_overrun :
  assert property (ram_push |-> 32'(ram_count) < Depth);
  a_ram_no_underrun :
  assert property (ram_read |-> ram_count != '0);
  a_buffer_bound :
  assert property (buffer_count <= 2'd2);
  a_no_bubble :
  assert property (out_valid == (count != '0));

  // ORDER
  a_out_order :
  assert property (out_valid |-> out_data == expect_data[expect_rd]);

endmodule

bind pln_fifo_ram pln_fifo_ram_chk #(
    .Width(Width),
    .Depth(Depth)
) u_pln_fifo_ram_chk (.*);
