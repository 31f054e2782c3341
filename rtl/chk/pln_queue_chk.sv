// Handshake, ring and credit rules of pln_queue.
module pln_queue_chk
  import pln_pkg::*;
#(
    parameter int unsigned NumQ  = 65,
    parameter int unsigned CqidW = MaxQ * QidW  // the CQ of every SQ
) (
    input logic                clk,
    input logic                rst_n,
    input logic                init_req,
    input logic                shutdown,
    input logic                db_valid,
    input logic                db_ready,
    input logic    [ QidW-1:0] db_qid,
    input logic                db_cq,
    input logic    [     15:0] db_value,
    input logic                claim_valid,
    input logic                claim_ready,
    input logic    [ QidW-1:0] claim_sqid,
    input logic    [      2:0] claim_max,
    input logic                grant_valid,
    input logic    [ QidW-1:0] grant_sqid,
    input logic    [      2:0] grant_n,
    input logic                fdone_valid,
    input logic                fdone_ready,
    input logic                post_valid,
    input logic                post_ready,
    input logic    [ QidW-1:0] post_cqid,
    input logic    [ QidW-1:0] post_sqid,
    input logic                post_room,
    input logic                post_rsp_valid,
    input logic    [AddrW-1:0] post_rsp_addr,
    input logic                post_rsp_phase,
    input logic    [CqidW-1:0] sq_cqid,
    input logic                p3_adm,
    input logic                p3_new_sq,
    input logic                p3_new_cq,
    input logic                p3_cq_post,
    input logic    [ QidW-1:0] p3_cq,
    input logic    [AddrW-1:0] acq_base,
    input logic    [QIdxW-1:0] acqs,
    input logic    [AddrW-1:0] new_cq_base,
    input logic    [QIdxW-1:0] new_cq_size,
    input logic    [QIdxW-1:0] cq_db_value,
    input logic                qop_valid,
    input logic                qop_ready,
    input logic                qop_done_valid,
    input status_t             qop_done_status,
    input logic                adm_issue_valid,
    input logic    [     15:0] adm_req_qid,
    input logic    [     15:0] adm_check_qid,
    input logic    [ MaxQ-1:0] sq_ready,
    input logic    [ NumQ-1:0] sq_valid,
    input logic                p3_claim,
    input logic                p3_post,
    input logic                p3_release,
    input logic    [      2:0] claim_n,
    input logic    [QIdxW-1:0] claim_avail,
    input logic    [  QIdxW:0] claim_credit,
    input logic    [      2:0] claim_limit,
    input logic    [  QIdxW:0] release_credit,
    input logic    [  QIdxW:0] credit_live,
    input logic    [QIdxW-1:0] release_n,
    input logic    [QIdxW-1:0] cq_size,
    input logic                cq_full
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || init_req);

  logic            claim_open;
  logic [     2:0] claim_open_max;
  logic [QidW-1:0] claim_open_sqid;
  logic [     1:0] post_open;
  logic [     1:0] qop_open;

  always_ff @(posedge clk) begin
    if (!rst_n || init_req) begin
      claim_open <= 1'b0;
      post_open  <= '0;
      qop_open   <= '0;
    end else begin
      if (claim_valid && claim_ready) begin
        claim_open      <= 1'b1;
        claim_open_max  <= claim_max;
        claim_open_sqid <= claim_sqid;
      end else if (grant_valid) begin
        claim_open <= 1'b0;
      end
      post_open <= post_open + 2'(post_valid && post_ready) - 2'(post_rsp_valid);
      qop_open  <= qop_open + 2'(qop_valid && qop_ready) - 2'(qop_done_valid);
    end
  end

  // CQ RINGS
  // Each CQ is followed from its creation: the slot of the next post, the
  // phase tag of the pass and the head of the last accepted doorbell. A post
  // response must name that slot, and the slot must be free.
  localparam int unsigned RingW = (NumQ > 1) ? $clog2(NumQ) : 1;

  logic [ NumQ-1:0][AddrW-12-1:0] ring_base;
  logic [ NumQ-1:0][   QIdxW-1:0] ring_last;  // zero-based size
  logic [ NumQ-1:0][   QIdxW-1:0] ring_tail;
  logic [ NumQ-1:0][   QIdxW-1:0] ring_head;
  logic [ NumQ-1:0]               ring_phase;
  logic                           rsp_due;
  logic [RingW-1:0]               rsp_cq;
  logic [RingW-1:0]               p3_row;
  logic [QIdxW-1:0]               rsp_next;

  // A post may be taken in the cycle of the response before it.
  logic [RingW-1:0]               post_row;
  logic [QIdxW-1:0]               post_slot;
  logic [QIdxW-1:0]               post_slot_next;

  assign post_row = RingW'(post_cqid);
  assign post_slot      = (post_rsp_valid && rsp_due && rsp_cq == post_row) ? rsp_next :
                          ring_tail[post_row];
  assign post_slot_next = (post_slot == ring_last[post_row]) ? '0 : post_slot + 1'b1;
  assign p3_row = RingW'(p3_cq);
  assign rsp_next = (ring_tail[rsp_cq] == ring_last[rsp_cq]) ? '0 : ring_tail[rsp_cq] + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || init_req) begin
      rsp_due <= 1'b0;
    end else begin
      rsp_due <= p3_cq_post && 32'(p3_cq) < NumQ;
      if (p3_cq_post) rsp_cq <= p3_row;
      if (p3_adm) begin
        ring_base[0]  <= acq_base[AddrW-1:12];
        ring_last[0]  <= acqs;
        ring_tail[0]  <= '0;
        ring_head[0]  <= '0;
        ring_phase[0] <= 1'b1;
      end
      if (p3_new_cq && 32'(p3_cq) < NumQ) begin
        ring_base[p3_row]  <= new_cq_base[AddrW-1:12];
        ring_last[p3_row]  <= new_cq_size;
        ring_tail[p3_row]  <= '0;
        ring_head[p3_row]  <= '0;
        ring_phase[p3_row] <= 1'b1;
      end
      if (p3_release && 32'(p3_cq) < NumQ) ring_head[p3_row] <= cq_db_value;
      if (post_rsp_valid && rsp_due) begin
        ring_tail[rsp_cq] <= rsp_next;
        if (rsp_next == '0) ring_phase[rsp_cq] <= !ring_phase[rsp_cq];
      end
    end
  end

  a_post_one :
  assert property (post_ready |-> post_open == '0 || post_rsp_valid);
  a_post_rsp_slot :
  assert property (post_rsp_valid && rsp_due |->
      post_rsp_addr == {ring_base[rsp_cq], 12'd0} + AddrW'({ring_tail[rsp_cq], 4'd0}) &&
      post_rsp_phase == ring_phase[rsp_cq]);
  a_post_free :
  assert property (post_valid && post_ready |-> 32'(post_cqid) < NumQ && post_slot_next != ring_head[post_row]);
  // init_req is named again because the simulator judges the disable at the
  // end of the attempt, one cycle after the reset that clears the map.
  a_sq_cq_fixed :
  assert property (!p3_adm && !p3_new_sq && !init_req |=> $stable(sq_cqid[NumQ*QidW-1:0]));

  // INPUT HANDSHAKES
  a_db_hold :
  assert property (db_valid && !db_ready |=> db_valid && $stable({db_qid, db_cq, db_value}));
  a_claim_hold :
  assert property (claim_valid && !claim_ready |=> claim_valid && $stable({claim_sqid, claim_max}));
  a_post_hold :
  assert property (post_valid && !post_ready |=> post_valid && $stable({post_cqid, post_sqid}));
  a_post_room_kept :
  assert property (post_valid && !post_ready && post_room |=> post_room);
  a_fdone_known :
  assert property (fdone_valid |-> !$isunknown(fdone_ready));

  // RESPONSES
  a_grant_once :
  assert property (grant_valid |-> claim_open);
  a_grant_match :
  assert property (grant_valid |-> grant_sqid == claim_open_sqid && grant_n <= claim_open_max);
  a_post_rsp_once :
  assert property (post_rsp_valid |-> post_open != '0);
  a_qop_done_once :
  assert property (qop_done_valid |-> qop_open != '0);
  a_qop_single :
  assert property (qop_open <= 2'd1);
  a_seq_error_in_shutdown :
  assert property (qop_done_valid && qop_done_status == ST_CMD_SEQ_ERROR |-> shutdown);
  a_adm_check_copy :
  assert property (adm_issue_valid || qop_done_valid |-> adm_check_qid == adm_req_qid);

  // RINGS AND CREDITS
  a_fetch_behind_tail :
  assert property (p3_claim |-> QIdxW'(claim_n) <= claim_avail);
  a_credit_claim :
  assert property (p3_claim |-> claim_n <= claim_limit);
  a_credit_release :
  assert property (p3_release |-> $signed(
      {release_credit[QIdxW], release_credit}
  ) + $signed(
      {2'b00, release_n}
  ) <= $signed(
      {2'b00, cq_size}
  ));
  a_credit_forward :
  assert property (p3_claim || p3_release |-> claim_credit == credit_live);
  a_post_room :
  assert property (p3_post |-> !cq_full);
  a_ready_range :
  assert property (({1'b0, sq_ready} >> NumQ) == '0);
  a_ready_valid :
  assert property ((sq_ready[NumQ-1:0] & ~$past(sq_valid)) == '0);

endmodule

bind pln_queue pln_queue_chk #(
    .NumQ(NumQ)
) u_pln_queue_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .init_req       (ctrl_if.init_req),
    .shutdown       (ctrl_if.shutdown),
    .db_valid       (queue_if.db_valid),
    .db_ready       (queue_if.db_ready),
    .db_qid         (queue_if.db_qid),
    .db_cq          (queue_if.db_cq),
    .db_value       (queue_if.db_value),
    .claim_valid    (queue_if.claim_valid),
    .claim_ready    (queue_if.claim_ready),
    .claim_sqid     (queue_if.claim_sqid),
    .claim_max      (queue_if.claim_max),
    .grant_valid    (queue_if.grant_valid),
    .grant_sqid     (queue_if.grant_sqid),
    .grant_n        (queue_if.grant_n),
    .fdone_valid    (queue_if.fdone_valid),
    .fdone_ready    (queue_if.fdone_ready),
    .post_valid     (queue_if.post_valid),
    .post_ready     (queue_if.post_ready),
    .post_cqid      (queue_if.post_cqid),
    .post_sqid      (queue_if.post_sqid),
    .post_room      (post_room),
    .post_rsp_valid (queue_if.post_rsp_valid),
    .post_rsp_addr  (queue_if.post_rsp_addr),
    .post_rsp_phase (queue_if.post_rsp_phase),
    .sq_cqid        (queue_if.sq_cqid),
    .p3_adm         (p3_valid && p3_op.ok && p3_op.kind == pln_queue_pkg::OP_ADM),
    .p3_new_sq      (p3_valid && p3_op.ok && p3_op.kind == pln_queue_pkg::OP_NEW_SQ),
    .p3_new_cq      (p3_valid && p3_op.ok && p3_op.kind == pln_queue_pkg::OP_NEW_CQ),
    .p3_cq_post     (p3_valid && p3_op.ok && p3_op.kind == pln_queue_pkg::OP_POST),
    .p3_cq          (p3_op.cq),
    .acq_base       (ctrl_if.acq),
    .acqs           (QIdxW'(ctrl_if.acqs)),
    .new_cq_base    (qop_q.base),
    .new_cq_size    (qop_q.qsize[QIdxW-1:0]),
    .cq_db_value    (c_value),
    .qop_valid      (queue_if.qop_valid),
    .qop_ready      (queue_if.qop_ready),
    .qop_done_valid (queue_if.qop_done_valid),
    .qop_done_status(queue_if.qop_done_status),
    .adm_issue_valid(adm_issue_valid),
    .adm_req_qid    (qop_q.qid),
    .adm_check_qid  (u_adm.qid),
    .sq_ready       (queue_if.sq_ready),
    .sq_valid       (sq_valid),
    .p3_claim       (p3_valid && p3_op.ok && p3_op.kind == pln_queue_pkg::OP_CLAIM),
    .p3_post        (p3_valid && p3_op.ok && p3_op.kind == pln_queue_pkg::OP_POST),
    .p3_release     (p3_valid && p3_op.ok && p3_op.kind == pln_queue_pkg::OP_CQ_DB && cqdb_ok),
    .claim_n        (claim_n),
    .claim_avail    (c_avail),
    .claim_credit   (c_credit),
    .claim_limit    (claim_limit),
    .release_credit (c_credit),
    .credit_live    (u_flow.credit[row(p3_op.cq)]),
    .release_n      (c_rel),
    .cq_size        (c_size),
    .cq_full        (c_cq_full)
);
