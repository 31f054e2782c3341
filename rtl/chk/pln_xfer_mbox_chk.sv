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

  // Staging sees the region channel one cycle late.
  logic [NumChan-1:0] busy_q;
  logic [NumChan-1:0] mbox_q;

  always_ff @(posedge clk) begin
    busy_q <= busy;
    mbox_q <= mbox;
  end

  a_region_chan :
  assert property (disable iff (!rst_n) mbx_active |-> busy_q[mbx_chan] && mbox_q[mbx_chan]);

  a_take_idle :
  assert property (disable iff (!rst_n) xjob_ready |-> !job_open && ((busy & mbox) == '0));

  // A job that is not taken stays offered, unless a reset withdraws it.
  a_job_stable :
  assert property (disable iff (!rst_n) xjob_valid && !xjob_ready |=> xjob_valid || halt);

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
