// Forwarding rules of pln_mbox.
module pln_mbox_chk
  import pln_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            mbx_valid,
    input logic            mbx_ready,
    input cpl_req_t        mbx_req,
    input logic            mb_valid,
    input logic            mrd_valid
);

  default clocking cb @(posedge clk);
  endclocking

  // FORWARDED COMMANDS
  a_mbx_stable :
  assert property (disable iff (!rst_n) mbx_valid && !mbx_ready |=> mbx_valid && $stable(mbx_req));

  // UNBUILT SERVICES
  a_no_window :
  assert property (disable iff (!rst_n) !mb_valid && !mrd_valid);

endmodule

bind pln_mbox pln_mbox_chk u_pln_mbox_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .mbx_valid(cpl_if.mbx_valid),
    .mbx_ready(cpl_if.mbx_ready),
    .mbx_req  (cpl_if.mbx_req),
    .mb_valid (stage_if.mb_valid),
    .mrd_valid(ctx_if.mrd_valid)
);
