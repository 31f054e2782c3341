// Reset quiet period, stale traffic window and read steering rules of pln_be.
module pln_be_chk
  import pln_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               live,
    input logic               be_desc_valid,
    input logic               be_credit_valid,
    input logic               be_wr_valid,
    input logic               be_rd_ready,
    input logic               be_status_ready,
    input logic               be_abort_req,
    input logic               be_abort_ack,
    input logic               stale,
    input logic               rd_out_valid,
    input logic               rd_stale,
    input logic [NumChan-1:0] rd_hit
);

  // Flops start from any value and take their reset at the first edge, so
  // the port rules hold from the second edge on.
  bit armed = 1'b0;

  always @(posedge clk) armed <= 1'b1;

  default clocking cb @(posedge clk);
  endclocking

  a_quiet_in_reset :
  assert property (armed && !live |-> !be_desc_valid && !be_credit_valid && !be_wr_valid && !be_rd_ready &&
                   !be_status_ready);
  a_quiet_in_abort :
  assert property (armed && be_abort_req |-> !be_desc_valid && !be_credit_valid && !be_wr_valid);
  a_one_channel :
  assert property (disable iff (!rst_n) $onehot0(rd_hit));
  a_read_bound :
  assert property (disable iff (!rst_n) rd_out_valid && !rd_stale |-> rd_hit != '0);
  a_stale_ends :
  assert property (disable iff (!rst_n) be_abort_req && be_abort_ack |=> !stale);
  a_stale_once :
  assert property (disable iff (!rst_n) !stale |=> !stale);

endmodule

bind pln_be pln_be_chk u_pln_be_chk (.*);
