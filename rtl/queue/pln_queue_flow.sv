// Claims, fetch done and posts of the queue pipeline, with the CQ credits.
module pln_queue_flow
  import pln_pkg::*;
  import pln_queue_pkg::*;
#(
    parameter  int unsigned NumIoq = 64,
    localparam int unsigned NumQ   = NumIoq + 1,
    localparam int unsigned RowW   = (NumQ > 1) ? $clog2(NumQ) : 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                init_req,
    input  idx_t                acqs,
    input  idx_t                new_cq_size,     // QSIZE of a Create I/O CQ
    input  logic    [ NumQ-1:0] sq_del,
    input  sq_row_t             sq_row,
    input  cq_row_t             cq_row,
    input  logic                p3_valid,
    input  logic                cqdb_ok,
    input  idx_t                release_n,       // CQ entries freed by a head doorbell
    input  logic    [      2:0] aer_out,         // outstanding AERs, lent to the admin CQ
    // Each stage reads only the fields that its operations use.
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t                 p1_op,
    input  op_t                 p2_op,
    input  op_t                 p3_op,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    [ NumQ-1:0] cq_has_credit,
    output idx_t                c_avail,
    output logic    [InflW-1:0] c_infl,
    output credit_t             c_credit,
    output idx_t                c_new_head,
    output logic    [InflW-1:0] c_infl_dec,
    output logic                c_drained,
    output idx_t                c_next_tail,
    output idx_t                c_next2_tail,
    output idx_t                c_cq_head,
    output logic                c_cq_full,
    output logic                c_phase,
    output logic    [      2:0] claim_n,
    output logic    [      2:0] claim_limit,
    output idx_t                claim_fetch,
    output logic    [InflW-1:0] claim_infl,
    output logic                claim_all,       // the claim reaches the tail
    output logic                grant_valid,
    output logic    [ QidW-1:0] grant_sqid,
    output logic    [      2:0] grant_n,
    output logic    [AddrW-1:0] grant_addr,
    output logic                grant_deleting,
    output logic                post_rsp_valid,
    output logic    [AddrW-1:0] post_rsp_addr,
    output logic                post_rsp_phase,
    output logic    [     15:0] post_rsp_sqhd,
    output logic    [ VecW-1:0] post_rsp_iv,
    output logic                post_rsp_ien
);

  localparam int unsigned NumRows = 1 << RowW;

  credit_t [  NumQ-1:0] credit;
  logic    [  NumQ-1:0] credit_sel;  // one-hot CQ row of the P2 op
  logic    [  NumQ-1:0] credit_sel_p3;
  credit_t              credit_read;
  logic                 credit_wr;
  credit_t              credit_new;
  logic    [       2:0] credit_low;
  logic                 credit_borrow;
  logic    [   QIdxW:3] credit_high_less;
  logic    [       2:0] adm_limit_q;
  logic                 claim_wrap;

  idx_t                 c_head;
  logic    [   QIdxW:0] c_to_end;
  logic    [   QIdxW:0] c_addr_low;
  logic    [       7:0] c_tail_low;  // CQ tail bits of the CQE address
  idx_t                 c_fetch;
  logic    [BaseW-1:12] c_base;
  logic    [  VecW-1:0] c_iv;
  logic                 c_ien;

  // HELPERS
  `include "pln_queue_helpers.svh"

  // STAGE 2: RING ARITHMETIC
  always_ff @(posedge clk) begin
    c_head       <= sq_row.head;
    c_fetch      <= sq_row.fetch;
    c_infl       <= sq_row.inflight;
    c_base       <= sq_row.base[BaseW-1:12];
    c_phase      <= cq_row.phase;
    c_iv         <= cq_row.iv;
    c_ien        <= cq_row.ien;
    c_cq_head    <= cq_row.head;
    c_next_tail  <= '0;
    c_next2_tail <= '0;
    c_cq_full    <= 1'b0;
    c_avail      <= '0;
    c_to_end     <= '0;
    c_addr_low   <= '0;
    c_new_head   <= '0;
    c_infl_dec   <= '0;
    c_drained    <= (sq_row.fetch == sq_row.tail) && (sq_row.inflight == '0);

    case (p2_op.kind)
      OP_CLAIM: begin
        c_avail    <= ring_dist(sq_row.tail, sq_row.fetch, sq_row.size);
        c_to_end   <= {1'b0, sq_row.size} + 1'b1 - {1'b0, sq_row.fetch};
        c_addr_low <= {1'b0, sq_row.base[11:0]} + (QIdxW + 1)'(sq_row.fetch[QIdxW-1:6]);
      end
      OP_FDONE: begin
        c_new_head <= ring_add(sq_row.head, p2_op.arg[2:0], sq_row.size);
      end
      OP_POST: begin
        c_next_tail  <= ring_inc(cq_row.tail, cq_row.size);
        c_next2_tail <= ring_inc(ring_inc(cq_row.tail, cq_row.size), cq_row.size);
        c_cq_full    <= ring_inc(cq_row.tail, cq_row.size) == cq_row.head;
        c_addr_low   <= {1'b0, cq_row.base[11:0]} + (QIdxW + 1)'(cq_row.tail[QIdxW-1:8]);
        c_infl_dec   <= sq_row.inflight - 1'b1;
        c_drained    <= (sq_row.fetch == sq_row.tail) && (sq_row.inflight == InflW'(1'b1));
        c_tail_low   <= cq_row.tail[7:0];
        c_base       <= cq_row.base[BaseW-1:12];
      end
      default: ;
    endcase
  end

  // STAGE 2: CREDIT READ
  // The credit is read a stage ahead of its use. The op in stage 3 writes its
  // CQ's credit at the same edge, and a claim is not held back by a pending
  // doorbell of its CQ, so the new value is forwarded. The CQ row is decoded
  // into a one-hot select in P1, which keeps the 65-way select off the P2 op
  // register that the P0 row compares use.
  always_ff @(posedge clk) begin
    for (int unsigned q = 0; q < NumQ; q++) credit_sel[q] <= row(p1_op.cq) == RowW'(q);
    credit_sel_p3 <= credit_sel;
  end

  always_comb begin
    credit_read = '0;
    for (int unsigned q = 0; q < NumQ; q++) begin
      credit_read |= credit[q] & {(QIdxW + 1) {credit_sel[q]}};
    end
  end

  always_ff @(posedge clk) begin
    if (p3_valid && p3_op.ok && p3_op.kind == OP_ADM) begin
      c_credit <= credit_sel[0] ? credit_t'(acqs) : '0;
    end else if (credit_wr && (credit_sel_p3 & credit_sel) != '0) begin
      c_credit <= credit_new;
    end else begin
      c_credit <= credit_read;
    end
  end

  // STAGE 3: CLAIM SIZE
  // The admin limit is registered to keep the AER count off the claim path.
  // Claims of the admin SQ are at least four cycles apart, so the limit can
  // only miss a head doorbell, which understates it, or count an AER that has
  // just completed, whose CQE then waits on the pending list for room.
  always_ff @(posedge clk) adm_limit_q <= adm_limit(credit[0], aer_out);

  assign claim_limit = credit_sel_p3[0] ? adm_limit_q : sat3(c_credit);
  assign claim_n = !p3_op.ok ? 3'd0 : min3(
      min3(p3_op.arg[2:0], sat3({1'b0, c_avail})), min3(sat3(c_to_end), claim_limit)
  );
  assign claim_wrap = (c_to_end == (QIdxW + 1)'(claim_n));
  assign claim_fetch = claim_wrap ? '0 : c_fetch + idx_t'(claim_n);
  // The claim reaches the tail exactly when it takes every available entry,
  // so the pending and drained bits do not wait for the pointer adder.
  assign claim_all = claim_n == sat3({1'b0, c_avail});
  assign claim_infl = c_infl + InflW'(claim_n);

  // STAGE 3: CREDIT WRITE
  // The claim size settles late and is at most 7, so it is taken from the
  // low three bits alone. The high bits less one are formed beside it from
  // the register, and the borrow selects them.
  assign {credit_borrow, credit_low} = {1'b0, c_credit[2:0]} - {1'b0, claim_n};
  assign credit_high_less = c_credit[QIdxW:3] - 1'b1;

  always_comb begin
    credit_wr  = 1'b0;
    credit_new = '0;
    if (p3_valid && p3_op.ok) begin
      case (p3_op.kind)
        OP_NEW_CQ: begin
          credit_wr  = 1'b1;
          credit_new = credit_t'(new_cq_size);
        end
        OP_DEL_CQ: credit_wr = 1'b1;
        OP_CQ_DB: begin
          credit_wr  = cqdb_ok;
          credit_new = c_credit + credit_t'(release_n);
        end
        OP_CLAIM: begin
          credit_wr  = 1'b1;
          credit_new = {credit_borrow ? credit_high_less : c_credit[QIdxW:3], credit_low};
        end
        default:   ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || init_req) begin
      credit <= '0;
    end else if (p3_valid && p3_op.ok && p3_op.kind == OP_ADM) begin
      credit    <= '0;
      credit[0] <= credit_t'(acqs);
    end else if (credit_wr) begin
      credit[row(p3_op.cq)] <= credit_new;
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < NumQ; q++) begin
      cq_has_credit[q] = (q == 0) ? (adm_limit(credit[0], aer_out) != '0) : (credit[q] != '0);
    end
  end

  // STAGE 4: RESPONSES
  always_ff @(posedge clk) begin
    if (!rst_n || init_req) begin
      grant_valid    <= 1'b0;
      post_rsp_valid <= 1'b0;
    end else begin
      grant_valid    <= p3_valid && p3_op.kind == OP_CLAIM;
      post_rsp_valid <= p3_valid && p3_op.kind == OP_POST;
    end
  end

  always_ff @(posedge clk) begin
    grant_sqid <= p3_op.sq;
    grant_n <= claim_n;
    grant_addr <= {
      c_base[BaseW-1:12] + (BaseW - 12)'(c_addr_low[QIdxW]),
      c_addr_low[QIdxW-1:0],
      c_fetch[5:0],
      6'd0
    };
    grant_deleting <= in_range(p3_op.sq) && flag_at(sq_del, p3_op.sq);
    post_rsp_addr <= {
      c_base[BaseW-1:12] + (BaseW - 12)'(c_addr_low[QIdxW]), c_addr_low[QIdxW-1:0], c_tail_low, 4'd0
    };
    post_rsp_phase <= c_phase;
    post_rsp_sqhd <= 16'(c_head);
    post_rsp_iv <= c_iv;
    post_rsp_ien <= c_ien;
  end

endmodule
