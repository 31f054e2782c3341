// Pick rules of pln_fetch_arb.
module pln_fetch_arb_chk
  import pln_pkg::*;
#(
    parameter int unsigned NumIoq = 64
) (
    input logic            clk,
    input logic            rst_n,
    input logic            clr,
    input logic            pick_valid,
    input logic [QidW-1:0] pick_sqid,
    input logic            take
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clr); a_pick_range :
  assert property (pick_valid |-> pick_sqid <= QidW'(NumIoq));
  a_take_valid :
  assert property (take |-> pick_valid);

endmodule

bind pln_fetch_arb pln_fetch_arb_chk #(.NumIoq(NumIoq)) u_pln_fetch_arb_chk (.*);
