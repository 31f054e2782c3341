// Slave and forwarding rules of pln_mbox.
module pln_mbox_chk
  import pln_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            awready,
    input logic            wready,
    input logic            arready,
    input logic            bvalid,
    input logic            bready,
    input logic            rvalid,
    input logic            rready,
    input logic     [31:0] rdata,
    input logic            mbx_valid,
    input logic            mbx_ready,
    input cpl_req_t        mbx_req,
    input logic            mb_valid,
    input logic            mrd_valid
);

  default clocking cb @(posedge clk);
  endclocking

  // RESET
  a_quiet_in_reset :
  assert property (!rst_n |=> !awready && !wready && !arready);
  a_quiet_after_reset :
  assert property (!rst_n ##1 rst_n |-> !awready && !wready && !arready);

  // SLAVE CHANNELS
  a_b_stable :
  assert property (disable iff (!rst_n) bvalid && !bready |=> bvalid);
  a_r_stable :
  assert property (disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(rdata));
  a_one_write :
  assert property (disable iff (!rst_n) bvalid |-> !awready && !wready);
  a_one_read :
  assert property (disable iff (!rst_n) rvalid |-> !arready);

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
    .awready  (s_fw_awready),
    .wready   (s_fw_wready),
    .arready  (s_fw_arready),
    .bvalid   (s_fw_bvalid),
    .bready   (s_fw_bready),
    .rvalid   (s_fw_rvalid),
    .rready   (s_fw_rready),
    .rdata    (s_fw_rdata),
    .mbx_valid(cpl_if.mbx_valid),
    .mbx_ready(cpl_if.mbx_ready),
    .mbx_req  (cpl_if.mbx_req),
    .mb_valid (stage_if.mb_valid),
    .mrd_valid(ctx_if.mrd_valid)
);
