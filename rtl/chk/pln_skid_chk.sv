// Handshake rules of pln_skid.
module pln_skid_chk #(
    parameter int unsigned Width = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clr,
    input logic             in_valid,
    input logic             in_ready,
    input logic [Width-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [Width-1:0] out_data
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clr); a_out_stable :
  assert property (out_valid && !out_ready && !clr |=> out_valid && $stable(out_data));
  a_in_known :
  assert property (in_valid |-> !$isunknown(in_data));

endmodule

bind pln_skid pln_skid_chk #(.Width(Width)) u_pln_skid_chk (.*);
