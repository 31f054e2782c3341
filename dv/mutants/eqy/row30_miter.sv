// Gold and mutated queue flow stage side by side for the proof of mutant row 30.
module row30_miter
  import pln_pkg::*;
  import pln_queue_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_req,
    input idx_t acqs,
    input idx_t new_cq_size,
    input logic [2:0] sq_del,
    input sq_row_t sq_row,
    input cq_row_t cq_row,
    input logic p3_valid,
    input logic cqdb_ok,
    input idx_t release_n,
    input logic [2:0] aer_out,
    input op_t p1_op,
    input op_t p2_op,
    input op_t p3_op
);

  // OUTPUTS AND STATE OF BOTH COPIES
  logic [ 2:0] gold_cq_has_credit;
  logic [11:0] gold_c_avail;
  logic [12:0] gold_c_infl;
  logic [12:0] gold_c_credit;
  logic [11:0] gold_c_new_head;
  logic [12:0] gold_c_infl_dec;
  logic        gold_c_drained;
  logic [11:0] gold_c_next_tail;
  logic [11:0] gold_c_next2_tail;
  logic [11:0] gold_c_cq_head;
  logic        gold_c_cq_full;
  logic        gold_c_phase;
  logic [ 2:0] gold_claim_n;
  logic [ 2:0] gold_claim_limit;
  logic [11:0] gold_claim_fetch;
  logic [12:0] gold_claim_infl;
  logic        gold_claim_all;
  logic        gold_grant_valid;
  logic [ 6:0] gold_grant_sqid;
  logic [ 2:0] gold_grant_n;
  logic [63:0] gold_grant_addr;
  logic        gold_grant_deleting;
  logic        gold_post_rsp_valid;
  logic [63:0] gold_post_rsp_addr;
  logic        gold_post_rsp_phase;
  logic [15:0] gold_post_rsp_sqhd;
  logic [ 6:0] gold_post_rsp_iv;
  logic        gold_post_rsp_ien;
  logic [38:0] gold_credit;
  logic [ 2:0] gold_credit_sel;
  logic [ 2:0] gold_credit_sel_p3;
  logic [ 2:0] gold_adm_limit_q;
  logic [11:0] gold_c_head;
  logic [12:0] gold_c_to_end;
  logic [12:0] gold_c_addr_low;
  logic [ 7:0] gold_c_tail_low;
  logic [11:0] gold_c_fetch;
  logic [39:0] gold_c_base;
  logic [ 6:0] gold_c_iv;
  logic        gold_c_ien;
  logic [ 2:0] gate_cq_has_credit;
  logic [11:0] gate_c_avail;
  logic [12:0] gate_c_infl;
  logic [12:0] gate_c_credit;
  logic [11:0] gate_c_new_head;
  logic [12:0] gate_c_infl_dec;
  logic        gate_c_drained;
  logic [11:0] gate_c_next_tail;
  logic [11:0] gate_c_next2_tail;
  logic [11:0] gate_c_cq_head;
  logic        gate_c_cq_full;
  logic        gate_c_phase;
  logic [ 2:0] gate_claim_n;
  logic [ 2:0] gate_claim_limit;
  logic [11:0] gate_claim_fetch;
  logic [12:0] gate_claim_infl;
  logic        gate_claim_all;
  logic        gate_grant_valid;
  logic [ 6:0] gate_grant_sqid;
  logic [ 2:0] gate_grant_n;
  logic [63:0] gate_grant_addr;
  logic        gate_grant_deleting;
  logic        gate_post_rsp_valid;
  logic [63:0] gate_post_rsp_addr;
  logic        gate_post_rsp_phase;
  logic [15:0] gate_post_rsp_sqhd;
  logic [ 6:0] gate_post_rsp_iv;
  logic        gate_post_rsp_ien;
  logic [38:0] gate_credit;
  logic [ 2:0] gate_credit_sel;
  logic [ 2:0] gate_credit_sel_p3;
  logic [ 2:0] gate_adm_limit_q;
  logic [11:0] gate_c_head;
  logic [12:0] gate_c_to_end;
  logic [12:0] gate_c_addr_low;
  logic [ 7:0] gate_c_tail_low;
  logic [11:0] gate_c_fetch;
  logic [39:0] gate_c_base;
  logic [ 6:0] gate_c_iv;
  logic        gate_c_ien;

  gold_flow u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .init_req(init_req),
      .acqs(acqs),
      .new_cq_size(new_cq_size),
      .sq_del(sq_del),
      .sq_row(sq_row),
      .cq_row(cq_row),
      .p3_valid(p3_valid),
      .cqdb_ok(cqdb_ok),
      .release_n(release_n),
      .aer_out(aer_out),
      .p1_op(p1_op),
      .p2_op(p2_op),
      .p3_op(p3_op),
      .cq_has_credit(gold_cq_has_credit),
      .c_avail(gold_c_avail),
      .c_infl(gold_c_infl),
      .c_credit(gold_c_credit),
      .c_new_head(gold_c_new_head),
      .c_infl_dec(gold_c_infl_dec),
      .c_drained(gold_c_drained),
      .c_next_tail(gold_c_next_tail),
      .c_next2_tail(gold_c_next2_tail),
      .c_cq_head(gold_c_cq_head),
      .c_cq_full(gold_c_cq_full),
      .c_phase(gold_c_phase),
      .claim_n(gold_claim_n),
      .claim_limit(gold_claim_limit),
      .claim_fetch(gold_claim_fetch),
      .claim_infl(gold_claim_infl),
      .claim_all(gold_claim_all),
      .grant_valid(gold_grant_valid),
      .grant_sqid(gold_grant_sqid),
      .grant_n(gold_grant_n),
      .grant_addr(gold_grant_addr),
      .grant_deleting(gold_grant_deleting),
      .post_rsp_valid(gold_post_rsp_valid),
      .post_rsp_addr(gold_post_rsp_addr),
      .post_rsp_phase(gold_post_rsp_phase),
      .post_rsp_sqhd(gold_post_rsp_sqhd),
      .post_rsp_iv(gold_post_rsp_iv),
      .post_rsp_ien(gold_post_rsp_ien),
      .credit(gold_credit),
      .credit_sel(gold_credit_sel),
      .credit_sel_p3(gold_credit_sel_p3),
      .adm_limit_q(gold_adm_limit_q),
      .c_head(gold_c_head),
      .c_to_end(gold_c_to_end),
      .c_addr_low(gold_c_addr_low),
      .c_tail_low(gold_c_tail_low),
      .c_fetch(gold_c_fetch),
      .c_base(gold_c_base),
      .c_iv(gold_c_iv),
      .c_ien(gold_c_ien)
  );

  gate_flow u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .init_req(init_req),
      .acqs(acqs),
      .new_cq_size(new_cq_size),
      .sq_del(sq_del),
      .sq_row(sq_row),
      .cq_row(cq_row),
      .p3_valid(p3_valid),
      .cqdb_ok(cqdb_ok),
      .release_n(release_n),
      .aer_out(aer_out),
      .p1_op(p1_op),
      .p2_op(p2_op),
      .p3_op(p3_op),
      .cq_has_credit(gate_cq_has_credit),
      .c_avail(gate_c_avail),
      .c_infl(gate_c_infl),
      .c_credit(gate_c_credit),
      .c_new_head(gate_c_new_head),
      .c_infl_dec(gate_c_infl_dec),
      .c_drained(gate_c_drained),
      .c_next_tail(gate_c_next_tail),
      .c_next2_tail(gate_c_next2_tail),
      .c_cq_head(gate_c_cq_head),
      .c_cq_full(gate_c_cq_full),
      .c_phase(gate_c_phase),
      .claim_n(gate_claim_n),
      .claim_limit(gate_claim_limit),
      .claim_fetch(gate_claim_fetch),
      .claim_infl(gate_claim_infl),
      .claim_all(gate_claim_all),
      .grant_valid(gate_grant_valid),
      .grant_sqid(gate_grant_sqid),
      .grant_n(gate_grant_n),
      .grant_addr(gate_grant_addr),
      .grant_deleting(gate_grant_deleting),
      .post_rsp_valid(gate_post_rsp_valid),
      .post_rsp_addr(gate_post_rsp_addr),
      .post_rsp_phase(gate_post_rsp_phase),
      .post_rsp_sqhd(gate_post_rsp_sqhd),
      .post_rsp_iv(gate_post_rsp_iv),
      .post_rsp_ien(gate_post_rsp_ien),
      .credit(gate_credit),
      .credit_sel(gate_credit_sel),
      .credit_sel_p3(gate_credit_sel_p3),
      .adm_limit_q(gate_adm_limit_q),
      .c_head(gate_c_head),
      .c_to_end(gate_c_to_end),
      .c_addr_low(gate_c_addr_low),
      .c_tail_low(gate_c_tail_low),
      .c_fetch(gate_c_fetch),
      .c_base(gate_c_base),
      .c_iv(gate_c_iv),
      .c_ien(gate_c_ien)
  );

  // Both copies start with two cycles of reset, which also flushes the stage
  // registers that have no reset, as the chip's longer reset does. pln_queue
  // moves the op of stage 2 into stage 3 on every edge, and its stage 3 is
  // empty in the cycle after a reset or init_req.
  logic started = 1'b0;
  logic checked = 1'b0;
  op_t  p2_last;
  logic cleared;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    checked <= started;
    p2_last <= p2_op;
    cleared <= !rst_n || init_req;
  end

  always_comb begin
    if (!checked) assume (!rst_n);
    if (started) assume (p3_op == p2_last);
    if (started && cleared) assume (!p3_valid);
  end

  // PORTS AND STATE
  // pln_fetch reads the grant only with grant_valid and pln_cpl reads the
  // post response only with post_rsp_valid. c_addr_low and c_tail_low are
  // compared only where the op in stage 3 reads them.
  logic addr_used;

  assign addr_used = p3_op.kind inside {OP_CLAIM, OP_POST};

  always_comb begin
    if (checked) begin
      assert (started);
      assert (gold_cq_has_credit == gate_cq_has_credit);
      assert (gold_c_avail == gate_c_avail);
      assert (gold_c_infl == gate_c_infl);
      assert (gold_c_credit == gate_c_credit);
      assert (gold_c_new_head == gate_c_new_head);
      assert (gold_c_infl_dec == gate_c_infl_dec);
      assert (gold_c_drained == gate_c_drained);
      assert (gold_c_next_tail == gate_c_next_tail);
      assert (gold_c_next2_tail == gate_c_next2_tail);
      assert (gold_c_cq_head == gate_c_cq_head);
      assert (gold_c_cq_full == gate_c_cq_full);
      assert (gold_c_phase == gate_c_phase);
      assert (gold_claim_n == gate_claim_n);
      assert (gold_claim_limit == gate_claim_limit);
      assert (gold_claim_fetch == gate_claim_fetch);
      assert (gold_claim_infl == gate_claim_infl);
      assert (gold_claim_all == gate_claim_all);
      assert (gold_grant_valid == gate_grant_valid);
      assert (!gold_grant_valid || (gold_grant_sqid == gate_grant_sqid));
      assert (!gold_grant_valid || (gold_grant_n == gate_grant_n));
      assert (!gold_grant_valid || (gold_grant_addr == gate_grant_addr));
      assert (!gold_grant_valid || (gold_grant_deleting == gate_grant_deleting));
      assert (gold_post_rsp_valid == gate_post_rsp_valid);
      assert (!gold_post_rsp_valid || (gold_post_rsp_addr == gate_post_rsp_addr));
      assert (!gold_post_rsp_valid || (gold_post_rsp_phase == gate_post_rsp_phase));
      assert (!gold_post_rsp_valid || (gold_post_rsp_sqhd == gate_post_rsp_sqhd));
      assert (!gold_post_rsp_valid || (gold_post_rsp_iv == gate_post_rsp_iv));
      assert (!gold_post_rsp_valid || (gold_post_rsp_ien == gate_post_rsp_ien));
      assert (gold_credit == gate_credit);
      assert (gold_credit_sel == gate_credit_sel);
      assert (gold_credit_sel_p3 == gate_credit_sel_p3);
      assert (gold_adm_limit_q == gate_adm_limit_q);
      assert (gold_c_head == gate_c_head);
      assert (gold_c_to_end == gate_c_to_end);
      assert (!addr_used || (gold_c_addr_low == gate_c_addr_low));
      assert (p3_op.kind != OP_POST || (gold_c_tail_low == gate_c_tail_low));
      assert (gold_c_fetch == gate_c_fetch);
      assert (gold_c_base == gate_c_base);
      assert (gold_c_iv == gate_c_iv);
      assert (gold_c_ien == gate_c_ien);
    end
  end

endmodule
