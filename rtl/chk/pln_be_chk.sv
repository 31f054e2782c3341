// Reset quiet period, stale traffic window and read steering rules of pln_be.
module pln_be_chk
  import pln_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               live,
    input logic               be_desc_valid,
    input logic [        2:0] be_desc_op,
    input logic [ SrTagW-1:0] be_desc_srtag,
    input logic [        1:0] be_desc_pif,
    input logic [        5:0] be_desc_sts,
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

  // DESCRIPTOR PI FIELDS
  a_desc_pif :
  assert property (disable iff (!rst_n) be_desc_valid |-> be_desc_pif inside {PifGuard16, PifGuard64});
  a_desc_guard16 :
  assert property (disable iff (!rst_n) be_desc_valid && be_desc_pif == PifGuard16 |->
      be_desc_sts == '0 && be_desc_srtag[SrTagW-1:32] == '0);
  a_desc_sts :
  assert property (disable iff (!rst_n) be_desc_valid |-> 32'(be_desc_sts) <= MaxSts);
  a_desc_no_data :
  assert property (disable iff (!rst_n) be_desc_valid && be_desc_op inside {BE_OP_FLUSH, BE_OP_FLUSH_ALL,
      BE_OP_CANCEL} |-> be_desc_pif == PifGuard16 && be_desc_srtag == '0);

endmodule

bind pln_be pln_be_chk u_pln_be_chk (.*);
