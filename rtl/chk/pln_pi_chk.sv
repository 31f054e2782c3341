// Framing, ordering and job rules of the block pipe.
module pln_pi_chk
  import pln_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                init,
    input logic                rd_take,
    input logic                rd_end,
    input logic                rd_last,
    input logic                job_take,
    input pi_job_t             job,
    input logic                en,
    input logic                e_valid,
    input logic                e_last,
    input status_t             e_status,
    input logic                req_valid,
    input logic                req_ready,
    input logic    [ChanW-1:0] req_chan,
    input logic    [      8:0] req_beats,
    input logic                req_discard,
    input logic                wr_valid,
    input logic                wr_ready,
    input logic    [ CtxW-1:0] wr_tag,
    input logic    [DataW-1:0] wr_data,
    input logic                wr_last,
    input logic                wr_err
);

  int unsigned       open_jobs;
  logic              job_prot;
  logic        [6:0] pi_size;

  always_ff @(posedge clk) begin
    if (!rst_n || init) open_jobs <= 0;
    else open_jobs <= open_jobs + (job_take ? 1 : 0) - ((en && e_valid && e_last) ? 1 : 0);
  end

  assign job_prot = job_take && (job.op != PI_OP_NONE) && !job.nodata && !job.discard &&
      (job.frame_beats == '0);
  assign pi_size = job.pi64 ? 7'd16 : 7'd8;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || init);

  // FRAMING
  a_block_length :
  assert property (rd_take |-> rd_last == rd_end);
  a_result_has_job :
  assert property (en && e_valid && e_last |-> open_jobs != 0);
  a_status_known :
  assert property (e_valid && e_last |-> !$isunknown(e_status));

  // JOBS
  a_stag_mask_pi64 :
  assert property (job_take && !job.pi64 |-> job.stag_mask == '0);
  a_srtag_pi16 :
  assert property (job_prot && !job.pi64 |-> job.srtag[SrTagW-1:32] == '0);
  a_pi_fits :
  assert property (job_prot |-> job.ms[1:0] == 2'd0 && job.ms >= pi_size && job.ms <= 7'd64);
  a_pi_size_op :
  assert property (job_prot && (job.op == PI_OP_INSERT || job.op == PI_OP_STRIP) |->
      job.ms == pi_size);
  a_pi_size_ovwr :
  assert property (job_prot && job.op == PI_OP_OVWR |-> job.ms > pi_size);

  // HANDSHAKES
  a_req_hold :
  assert property (req_valid && !req_ready |=> req_valid && $stable(
      req_chan
  ) && $stable(
      req_beats
  ) && $stable(
      req_discard
  ));
  a_wr_hold :
  assert property (wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_tag
  ) && $stable(
      wr_data
  ) && $stable(
      wr_last
  ) && $stable(
      wr_err
  ));

  // REACHED CASES
  c_insert_pi64 :
  cover property (job_prot && job.pi64 && job.op == PI_OP_INSERT);
  c_strip_pi64 :
  cover property (job_prot && job.pi64 && job.op == PI_OP_STRIP);

endmodule

bind pln_pi pln_pi_chk u_pln_pi_chk (
    .*,
    .req_valid  (stage_if.rd_req_valid),
    .req_ready  (stage_if.rd_req_ready),
    .req_chan   (stage_if.rd_req_chan),
    .req_beats  (stage_if.rd_req_beats),
    .req_discard(stage_if.rd_req_discard),
    .wr_valid   (be_if.wr_valid),
    .wr_ready   (be_if.wr_ready),
    .wr_tag     (be_if.wr_tag),
    .wr_data    (be_if.wr_data),
    .wr_last    (be_if.wr_last),
    .wr_err     (be_if.wr_err)
);
