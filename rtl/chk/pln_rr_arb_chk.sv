// Grant rules of pln_rr_arb.
module pln_rr_arb_chk #(
    parameter  int unsigned Num  = 4,
    localparam int unsigned IdxW = (Num > 1) ? $clog2(Num) : 1
) (
    input logic            clk,
    input logic            rst_n,
    input logic [ Num-1:0] req,
    input logic            take,
    input logic [ Num-1:0] gnt,
    input logic [IdxW-1:0] gnt_idx,
    input logic            gnt_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_onehot :
  assert property (gnt_valid |-> $onehot(gnt));
  a_granted_req :
  assert property ((gnt & ~req) == '0);
  a_idle :
  assert property (!gnt_valid |-> gnt == '0);
  a_index :
  assert property (gnt_valid |-> gnt[gnt_idx]);

endmodule

bind pln_rr_arb pln_rr_arb_chk #(.Num(Num)) u_pln_rr_arb_chk (.*);
