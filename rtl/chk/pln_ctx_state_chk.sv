// Pipeline and output queue rules of pln_ctx_state.
module pln_ctx_state_chk
  import pln_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    clr,
    input logic    complete,
    input logic    out_in_ready,
    input logic    arm_valid,
    input logic    arm_ready,
    input ctx_ev_t arm,
    input logic    xev_valid,
    input logic    xev_ready,
    input logic    mev_valid,
    input logic    mev_ready,
    input ctx_ev_t xev,
    input ctx_ev_t mev,
    input logic    accept
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || clr); a_cpl_room :
  assert property (complete |-> out_in_ready);
  a_arm_kind :
  assert property (arm_valid |-> arm.kind == CTX_EV_ARM);
  a_xev_kind :
  assert property (xev_valid |-> xev.kind == CTX_EV_XFER);
  a_xev_stable :
  assert property (xev_valid && !xev_ready |=> xev_valid && $stable(xev));
  a_mev_stable :
  assert property (mev_valid && !mev_ready |=> mev_valid && $stable(mev));
  a_mev_kind :
  assert property (mev_valid |-> mev.kind == CTX_EV_MEDIA);
  a_arm_stable :
  assert property (arm_valid && !arm_ready |=> arm_valid && $stable(arm));
  a_one_event :
  assert property ($onehot0({arm_ready, xev_ready, mev_ready}));
  a_event_taken :
  assert property ((arm_ready || xev_ready || mev_ready) |-> accept);

endmodule

bind pln_ctx_state pln_ctx_state_chk u_pln_ctx_state_chk (.*);
