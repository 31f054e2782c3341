// Framing and ordering rules of the block pipe.
module pln_pi_chk
  import pln_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    init,
    input logic    rd_take,
    input logic    rd_end,
    input logic    rd_last,
    input logic    job_take,
    input logic    en,
    input logic    e_valid,
    input logic    e_last,
    input status_t e_status
);

  int unsigned open_jobs;

  always_ff @(posedge clk) begin
    if (!rst_n || init) open_jobs <= 0;
    else open_jobs <= open_jobs + (job_take ? 1 : 0) - ((en && e_valid && e_last) ? 1 : 0);
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || init); a_block_length :
  assert property (rd_take |-> rd_last == rd_end);
  a_result_has_job :
  assert property (en && e_valid && e_last |-> open_jobs != 0);
  a_status_known :
  assert property (e_valid && e_last |-> !$isunknown(e_status));

endmodule

bind pln_pi pln_pi_chk u_pln_pi_chk (.*);
