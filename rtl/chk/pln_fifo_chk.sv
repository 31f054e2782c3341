// Handshake and occupancy rules of pln_fifo.
module pln_fifo_chk #(
    parameter  int unsigned Width = 8,
    parameter  int unsigned Depth = 4,
    localparam int unsigned CntW  = $clog2(Depth + 1)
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
    input logic [ CntW-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clr); a_count_bound :
  assert property (count <= CntW'(Depth));
  a_no_push_full :
  assert property (count == CntW'(Depth) |-> !in_ready);
  a_out_stable :
  assert property (out_valid && !out_ready && !clr |=> out_valid && $stable(out_data));
  a_in_known :
  assert property (in_valid |-> !$isunknown(in_data));

endmodule

bind pln_fifo pln_fifo_chk #(
    .Width(Width),
    .Depth(Depth)
) u_pln_fifo_chk (.*);
