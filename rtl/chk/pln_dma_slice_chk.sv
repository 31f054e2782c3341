// Handshake rules of pln_dma_slice.
module pln_dma_slice_chk #(
    parameter int unsigned Width = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clr,
    input logic             halt,
    input logic             in_valid,
    input logic             in_ready,
    input logic [Width-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [Width-1:0] out_data,
    input logic             spare_drop
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clr); a_out_stable :
  assert property (out_valid && !out_ready && !clr |=> out_valid && $stable(out_data));
  a_in_known :
  assert property (in_valid |-> !$isunknown(in_data));
  // The units in front stop offering under halt, and the slice relies on it.
  a_in_quiet :
  assert property (halt |-> !in_valid);
  a_halt_no_new :
  assert property (halt && !out_valid |=> !out_valid);
  a_drop_halt :
  assert property (spare_drop |-> halt);

endmodule

bind pln_dma_slice pln_dma_slice_chk #(.Width(Width)) u_pln_dma_slice_chk (.*);
