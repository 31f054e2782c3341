// Mailbox job rules of pln_xfer.
module pln_xfer_mbox_chk
  import pln_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic [NumChan-1:0] busy,
    input logic [NumChan-1:0] mbox,
    input logic               mbx_active,
    input logic [  ChanW-1:0] mbx_chan,
    input logic               xjob_valid,
    input logic               xjob_ready,
    input logic               xres_valid,
    input logic               halt
);

  default clocking cb @(posedge clk);
  endclocking

  logic job_open;  // a job was taken and has not ended

  always_ff @(posedge clk) begin
    if (!rst_n) job_open <= 1'b0;
    else if (xjob_valid && xjob_ready) job_open <= 1'b1;
    else if (xres_valid || (busy & mbox) == '0) job_open <= 1'b0;
  end

  a_one_job :
  assert property (disable iff (!rst_n) $countones(busy & mbox) <= 1);

  a_region_chan :
  assert property (disable iff (!rst_n) mbx_active |-> busy[mbx_chan] && mbox[mbx_chan]);

  a_take_idle :
  assert property (disable iff (!rst_n) xjob_ready |-> !job_open && ((busy & mbox) == '0));

  a_job_stable :
  assert property (disable iff (!rst_n) xjob_valid && !xjob_ready && !halt |=> xjob_valid);

endmodule

bind pln_xfer pln_xfer_mbox_chk u_pln_xfer_mbox_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .busy      (busy),
    .mbox      (mbox),
    .mbx_active(stage_if.mbx_active),
    .mbx_chan  (stage_if.mbx_chan),
    .xjob_valid(mbox_if.xjob_valid),
    .xjob_ready(mbox_if.xjob_ready),
    .xres_valid(mbox_if.xres_valid),
    .halt      (ctrl_if.halt)
);
