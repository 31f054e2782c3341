// Handshake, ring and credit rules of pln_queue.
module pln_queue_chk
  import pln_pkg::*;
#(
    parameter int unsigned NumQ = 65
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
  assert property (p3_release |->
      $signed({release_credit[QIdxW], release_credit}) + $signed({2'b00, release_n}) <=
      $signed({2'b00, cq_size}));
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
    .qop_valid      (queue_if.qop_valid),
    .qop_ready      (queue_if.qop_ready),
    .qop_done_valid (queue_if.qop_done_valid),
    .qop_done_status(queue_if.qop_done_status),
    .adm_issue_valid(adm_issue_valid),
    .adm_req_qid    (qop_q.qid),
    .adm_check_qid  (u_adm.qid),
    .sq_ready       (queue_if.sq_ready),
    .sq_valid       (sq_valid),
    .p3_claim       (p3_valid && p3_op.ok && p3_op.kind == OP_CLAIM),
    .p3_post        (p3_valid && p3_op.ok && p3_op.kind == OP_POST),
    .p3_release     (p3_valid && p3_op.ok && p3_op.kind == OP_CQ_DB && cqdb_ok),
    .claim_n        (claim_n),
    .claim_avail    (c_avail),
    .claim_credit   (c_credit),
    .claim_limit    (claim_limit),
    .release_credit (c_credit),
    .credit_live    (credit[row(p3_op.cq)]),
    .release_n      (c_rel),
    .cq_size        (c_size),
    .cq_full        (c_cq_full)
);
