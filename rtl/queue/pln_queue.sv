// SQ and CQ state, doorbells, fetch claims, CQ posts and queue administration.
module pln_queue
  import pln_pkg::*;
  import pln_queue_pkg::*;
#(
    parameter int unsigned NumIoq = 64,
    parameter int unsigned NumVec = 65
) (
    input logic              clk,
    input logic              rst_n,
          pln_ctrl_if.queue  ctrl_if,
          pln_queue_if.queue queue_if,
          pln_err_if.queue   err_if
);

  localparam int unsigned NumQ = NumIoq + 1;
  localparam int unsigned RowW = (NumQ > 1) ? $clog2(NumQ) : 1;
  localparam int unsigned NumRows = 1 << RowW;

  // Request sources, in arbiter order
  localparam int unsigned SrcAdm = 0;
  localparam int unsigned SrcQop = 1;
  localparam int unsigned SrcDb = 2;
  localparam int unsigned SrcFdone = 3;
  localparam int unsigned SrcPost = 4;
  localparam int unsigned SrcClaim = 5;
  localparam int unsigned NumSrc = 6;

  // PER-QUEUE FLAGS
  logic     [  NumQ-1:0]           sq_valid;
  logic     [  NumQ-1:0]           sq_del;
  logic     [  NumQ-1:0]           sq_del_done;
  logic     [  NumQ-1:0][QidW-1:0] sq_cqid_r;
  logic     [  NumQ-1:0]           cq_valid;
  logic     [  NumQ-1:0]           cq_room_r;
  logic     [  NumQ-1:0]           cq_has_credit;

  // INPUT SLOTS
  logic                            adm_pend;
  logic                            fdone_full;
  logic     [  QidW-1:0]           fdone_sqid;
  logic     [       2:0]           fdone_n;
  logic                            post_busy;
  logic                            post_room;
  logic                            post_full;
  logic     [  QidW-1:0]           post_cqid;
  logic     [  QidW-1:0]           post_sqid;
  logic                            claim_busy;
  logic                            claim_full;
  logic     [  QidW-1:0]           claim_sqid;
  logic     [       2:0]           claim_max;

  // QUEUE ADMINISTRATION
  // The opcode and PC are checked in pln_queue_adm only.
  /* verilator lint_off UNUSEDSIGNAL */
  qop_req_t                        qop_q;
  /* verilator lint_on UNUSEDSIGNAL */
  op_e                             qe_kind;
  logic                            adm_issue_valid;
  qop_e                            adm_issue_op;
  logic                            adm_issue_free;
  logic                            adm_issue_keep;
  logic                            adm_done;

  // ARBITRATION
  logic                            db_want;
  op_t                             db_op;
  op_t      [NumSrc-1:0]           src_op;
  logic     [NumSrc-1:0]           src_want;
  logic     [NumSrc-1:0]           src_req;
  logic     [NumSrc-1:0]           src_gnt;
  logic                            gnt_valid;
  op_t                             issue_op;

  // PIPELINE
  logic                            rd_valid;
  op_t                             rd_op;
  logic                            p1_valid;
  op_t                             p1_op;
  logic                            p2_valid;
  op_t                             p2_op;
  sq_row_t                         sq_row;
  cq_row_t                         cq_row;
  logic                            p3_valid;
  op_t                             p3_op;

  // DOORBELL RESULTS
  idx_t                            c_value;
  logic                            c_bad_value;
  logic                            c_db_pend;
  idx_t                            c_rel;
  idx_t                            c_db_next_tail;
  logic                            cqdb_ok;
  // Read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  idx_t                            c_size;
  logic                            c_cq_full;
  credit_t                         c_credit;
  logic     [       2:0]           claim_limit;
  logic     [       2:0]           claim_n;
  /* verilator lint_on UNUSEDSIGNAL */

  // CLAIM AND POST RESULTS
  idx_t                            c_avail;
  logic     [ InflW-1:0]           c_infl;
  idx_t                            c_new_head;
  logic     [ InflW-1:0]           c_infl_dec;
  logic                            c_drained;
  idx_t                            c_next_tail;
  idx_t                            c_next2_tail;
  idx_t                            c_cq_head;
  logic                            c_phase;
  idx_t                            claim_fetch;
  logic     [ InflW-1:0]           claim_infl;
  logic                            claim_all;

  logic                            init_seen;
  logic                            init_done;

  // HELPERS
  `include "pln_queue_helpers.svh"

  function automatic logic [QidW-1:0] cqid_at(input logic [NumQ-1:0][QidW-1:0] cqids,
                                              input logic [QidW-1:0] qid);
    logic [NumRows-1:0][QidW-1:0] rows;
    rows = (NumRows * QidW)'(cqids);
    return rows[row(qid)];
  endfunction

  // A row still in the pipeline must be written back before it is read again.
  function automatic logic row_busy(input op_e kind, input logic ok, input logic [QidW-1:0] sq,
                                    input logic [QidW-1:0] cq);
    logic busy;
    busy = 1'b0;
    if (sq_touch(kind, ok)) begin
      busy |= rd_valid && sq_touch(rd_op.kind, rd_op.ok) && rd_op.sq == sq;
      busy |= p1_valid && sq_touch(p1_op.kind, p1_op.ok) && p1_op.sq == sq;
      busy |= p2_valid && sq_touch(p2_op.kind, p2_op.ok) && p2_op.sq == sq;
      busy |= p3_valid && sq_touch(p3_op.kind, p3_op.ok) && p3_op.sq == sq;
    end
    if (cq_touch(kind, ok)) begin
      busy |= rd_valid && cq_touch(rd_op.kind, rd_op.ok) && rd_op.cq == cq;
      busy |= p1_valid && cq_touch(p1_op.kind, p1_op.ok) && p1_op.cq == cq;
      busy |= p2_valid && cq_touch(p2_op.kind, p2_op.ok) && p2_op.cq == cq;
      busy |= p3_valid && cq_touch(p3_op.kind, p3_op.ok) && p3_op.cq == cq;
    end
    return busy;
  endfunction

  // INIT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_seen <= 1'b0;
      init_done <= 1'b0;
    end else begin
      init_seen <= ctrl_if.init_req;
      if (ctrl_if.init_req) init_done <= 1'b0;
      else if (init_seen) init_done <= 1'b1;
    end
  end

  assign ctrl_if.queue_init_done = init_done;

  // INPUT SLOTS
  assign queue_if.fdone_ready = !fdone_full;
  assign queue_if.fdone_moved = gnt_valid && src_gnt[SrcFdone];
  assign queue_if.claim_ready = !claim_busy;
  assign post_room = in_range(queue_if.post_cqid) && flag_at(cq_room_r, queue_if.post_cqid);
  assign queue_if.post_ready = !post_busy && post_room;

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl_if.init_req) begin
      adm_pend   <= 1'b0;
      fdone_full <= 1'b0;
      post_full  <= 1'b0;
      post_busy  <= 1'b0;
      claim_full <= 1'b0;
      claim_busy <= 1'b0;
    end else begin
      if (ctrl_if.adm_load) adm_pend <= 1'b1;
      else if (gnt_valid && src_gnt[SrcAdm]) adm_pend <= 1'b0;

      if (queue_if.fdone_valid && !fdone_full) fdone_full <= 1'b1;
      else if (gnt_valid && src_gnt[SrcFdone]) fdone_full <= 1'b0;

      if (queue_if.post_valid && queue_if.post_ready) begin
        post_full <= 1'b1;
        post_busy <= 1'b1;
      end else begin
        if (gnt_valid && src_gnt[SrcPost]) post_full <= 1'b0;
        if (p3_valid && p3_op.kind == OP_POST) post_busy <= 1'b0;
      end

      if (queue_if.claim_valid && !claim_busy) begin
        claim_full <= 1'b1;
        claim_busy <= 1'b1;
      end else begin
        if (gnt_valid && src_gnt[SrcClaim]) claim_full <= 1'b0;
        if (p3_valid && p3_op.kind == OP_CLAIM) claim_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_if.fdone_valid && !fdone_full) begin
      fdone_sqid <= queue_if.fdone_sqid;
      fdone_n    <= queue_if.fdone_n;
    end
    if (queue_if.post_valid && queue_if.post_ready) begin
      post_cqid <= queue_if.post_cqid;
      post_sqid <= queue_if.post_sqid;
    end
    if (queue_if.claim_valid && !claim_busy) begin
      claim_sqid <= queue_if.claim_sqid;
      claim_max  <= queue_if.claim_max;
    end
  end

  // SOURCE OPERATIONS
  always_comb begin
    src_op = '0;

    src_op[SrcAdm].kind = OP_ADM;
    src_op[SrcAdm].ok = 1'b1;

    src_op[SrcQop].kind = qe_kind;
    src_op[SrcQop].ok = 1'b1;
    src_op[SrcQop].sq = qop_q.qid[QidW-1:0];
    src_op[SrcQop].cq = qop_q.qid[QidW-1:0];

    src_op[SrcDb] = db_op;

    src_op[SrcFdone].kind = OP_FDONE;
    src_op[SrcFdone].ok = in_range(fdone_sqid) && flag_at(sq_valid, fdone_sqid);
    src_op[SrcFdone].sq = fdone_sqid;
    src_op[SrcFdone].arg = 16'(fdone_n);

    src_op[SrcPost].kind = OP_POST;
    src_op[SrcPost].ok = in_range(post_sqid) && in_range(post_cqid);
    src_op[SrcPost].sq = post_sqid;
    src_op[SrcPost].cq = post_cqid;

    src_op[SrcClaim].kind = OP_CLAIM;
    src_op[SrcClaim].ok = in_range(claim_sqid) && flag_at(sq_valid, claim_sqid);
    src_op[SrcClaim].sq = claim_sqid;
    src_op[SrcClaim].cq = cqid_at(sq_cqid_r, claim_sqid);
    src_op[SrcClaim].arg = 16'(claim_max);
  end

  assign src_want[SrcAdm]   = adm_pend;
  assign src_want[SrcQop]   = adm_issue_valid;
  assign src_want[SrcDb]    = db_want;
  assign src_want[SrcFdone] = fdone_full;
  assign src_want[SrcPost]  = post_full;
  assign src_want[SrcClaim] = claim_full;

  always_comb begin
    for (int unsigned i = 0; i < NumSrc; i++) begin
      src_req[i] = src_want[i] &&
          !row_busy(src_op[i].kind, src_op[i].ok, src_op[i].sq, src_op[i].cq);
    end
  end

  // The operation is selected by the one-hot grant, so the index is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  pln_rr_arb #(
      .Num(NumSrc)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (src_req),
      .take     (1'b1),
      .gnt      (src_gnt),
      .gnt_idx  (),
      .gnt_valid(gnt_valid)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // An AND-OR over the one-hot grant keeps the grant encoder off the P0 path.
  always_comb begin
    logic [$bits(op_t)-1:0] picked;
    picked = '0;
    for (int unsigned i = 0; i < NumSrc; i++) picked |= src_op[i] & {$bits(op_t) {src_gnt[i]}};
    issue_op = op_t'(picked);
  end


  // PIPELINE REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n || ctrl_if.init_req) begin
      rd_valid <= 1'b0;
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
    end else begin
      rd_valid <= gnt_valid;
      p1_valid <= rd_valid;
      p2_valid <= p1_valid;
      p3_valid <= p2_valid;
    end
  end

  always_ff @(posedge clk) begin
    rd_op <= issue_op;
    p1_op <= rd_op;
    p2_op <= p1_op;
    p3_op <= p2_op;
  end

  // STATE ROWS
  pln_queue_rows #(
      .NumIoq(NumIoq)
  ) u_rows (
      .clk         (clk),
      .rd_valid    (rd_valid),
      .rd_op       (rd_op),
      .p1_valid    (p1_valid),
      .p3_valid    (p3_valid),
      .p3_op       (p3_op),
      .asq_base    (ctrl_if.asq[AddrW-1:12]),
      .asqs        (ctrl_if.asqs),
      .acq_base    (ctrl_if.acq[AddrW-1:12]),
      .acqs        (ctrl_if.acqs),
      .qop         (qop_q),
      .db_value    (c_value),
      .db_bad_value(c_bad_value),
      .cqdb_ok     (cqdb_ok),
      .claim_fetch (claim_fetch),
      .claim_infl  (claim_infl),
      .new_head    (c_new_head),
      .infl_dec    (c_infl_dec),
      .next_tail   (c_next_tail),
      .phase       (c_phase),
      .sq_row      (sq_row),
      .cq_row      (cq_row)
  );

  // DOORBELLS
  pln_queue_db #(
      .NumIoq(NumIoq)
  ) u_db (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_req   (ctrl_if.init_req),
      .run        (ctrl_if.run),
      .db_valid   (queue_if.db_valid),
      .db_ready   (queue_if.db_ready),
      .db_qid     (queue_if.db_qid),
      .db_cq      (queue_if.db_cq),
      .db_value   (queue_if.db_value),
      .sq_valid   (sq_valid),
      .sq_del     (sq_del),
      .cq_valid   (cq_valid),
      .want       (db_want),
      .op         (db_op),
      .taken      (gnt_valid && src_gnt[SrcDb]),
      .p2_op      (p2_op),
      .sq_row     (sq_row),
      .cq_row     (cq_row),
      .p3_valid   (p3_valid),
      .p3_op      (p3_op),
      .c_value    (c_value),
      .c_bad_value(c_bad_value),
      .c_db_pend  (c_db_pend),
      .c_rel      (c_rel),
      .c_next_tail(c_db_next_tail),
      .c_size     (c_size),
      .cqdb_ok    (cqdb_ok),
      .dberr_valid(err_if.dberr_valid),
      .dberr_value(err_if.dberr_value),
      .dberr_cq   (err_if.dberr_cq),
      .dberr_qid  (err_if.dberr_qid),
      .sqdb_valid (err_if.sqdb_valid),
      .sqdb_qid   (err_if.sqdb_qid),
      .sqdb_added (err_if.sqdb_added)
  );

  always_comb begin
    err_if.sq_live = '0;
    for (int unsigned q = 0; q < NumQ; q++) err_if.sq_live[q] = sq_valid[q] && !sq_del[q];
  end

  // CLAIMS AND POSTS
  pln_queue_flow #(
      .NumIoq(NumIoq)
  ) u_flow (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_req      (ctrl_if.init_req),
      .acqs          (ctrl_if.acqs),
      .new_cq_size   (qop_q.qsize[QIdxW-1:0]),
      .sq_del        (sq_del),
      .p1_op         (p1_op),
      .p2_op         (p2_op),
      .sq_row        (sq_row),
      .cq_row        (cq_row),
      .p3_valid      (p3_valid),
      .p3_op         (p3_op),
      .cqdb_ok       (cqdb_ok),
      .release_n     (c_rel),
      .aer_out       (err_if.aer_out),
      .cq_has_credit (cq_has_credit),
      .c_avail       (c_avail),
      .c_infl        (c_infl),
      .c_credit      (c_credit),
      .c_new_head    (c_new_head),
      .c_infl_dec    (c_infl_dec),
      .c_drained     (c_drained),
      .c_next_tail   (c_next_tail),
      .c_next2_tail  (c_next2_tail),
      .c_cq_head     (c_cq_head),
      .c_cq_full     (c_cq_full),
      .c_phase       (c_phase),
      .claim_n       (claim_n),
      .claim_limit   (claim_limit),
      .claim_fetch   (claim_fetch),
      .claim_infl    (claim_infl),
      .claim_all     (claim_all),
      .grant_valid   (queue_if.grant_valid),
      .grant_sqid    (queue_if.grant_sqid),
      .grant_n       (queue_if.grant_n),
      .grant_addr    (queue_if.grant_addr),
      .grant_deleting(queue_if.grant_deleting),
      .post_rsp_valid(queue_if.post_rsp_valid),
      .post_rsp_addr (queue_if.post_rsp_addr),
      .post_rsp_phase(queue_if.post_rsp_phase),
      .post_rsp_sqhd (queue_if.post_rsp_sqhd),
      .post_rsp_iv   (queue_if.post_rsp_iv),
      .post_rsp_ien  (queue_if.post_rsp_ien)
  );

  // PER-QUEUE FLAGS
  pln_queue_flags #(
      .NumIoq(NumIoq)
  ) u_flags (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_req       (ctrl_if.init_req),
      .run            (ctrl_if.run),
      .acqs           (ctrl_if.acqs),
      .new_sq_prio    (qop_q.qprio),
      .new_sq_cqid    (qop_q.cqid[QidW-1:0]),
      .p3_valid       (p3_valid),
      .p3_op          (p3_op),
      .db_bad_value   (c_bad_value),
      .db_pend        (c_db_pend),
      .cqdb_ok        (cqdb_ok),
      .db_value       (c_value),
      .db_next_tail   (c_db_next_tail),
      .claim_all      (claim_all),
      .claim_avail    (c_avail),
      .claim_infl     (c_infl),
      .drained        (c_drained),
      .post_next2_tail(c_next2_tail),
      .post_cq_head   (c_cq_head),
      .cq_has_credit  (cq_has_credit),
      .post_taken     (queue_if.post_valid && queue_if.post_ready),
      .post_cqid      (queue_if.post_cqid),
      .sq_valid       (sq_valid),
      .sq_del         (sq_del),
      .sq_del_done    (sq_del_done),
      .sq_cqid_r      (sq_cqid_r),
      .cq_valid       (cq_valid),
      .cq_room_r      (cq_room_r),
      .ready_out      (queue_if.sq_ready),
      .prio_out       (queue_if.sq_prio),
      .cqid_out       (queue_if.sq_cqid),
      .room_out       (queue_if.cq_room)
  );

  // QUEUE ADMINISTRATION
  pln_queue_adm #(
      .NumIoq(NumIoq),
      .NumVec(NumVec)
  ) u_adm (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_req       (ctrl_if.init_req),
      .shutdown       (ctrl_if.shutdown),
      .qop_valid      (queue_if.qop_valid),
      .qop_ready      (queue_if.qop_ready),
      .qop            (queue_if.qop),
      .qop_done_valid (queue_if.qop_done_valid),
      .qop_done_status(queue_if.qop_done_status),
      .sq_valid       (sq_valid),
      .cq_valid       (cq_valid),
      .sq_del_done    (sq_del_done),
      .sq_cqid        (sq_cqid_r),
      .issue_valid    (adm_issue_valid),
      .issue_op       (adm_issue_op),
      .issue_free     (adm_issue_free),
      .issue_keep     (adm_issue_keep),
      .issue_taken    (gnt_valid && src_gnt[SrcQop]),
      .issue_done     (adm_done),
      .req            (qop_q)
  );

  assign adm_done = p3_valid && p3_op.kind inside {OP_NEW_CQ, OP_NEW_SQ, OP_DEL_CQ, OP_DEL_SQ,
                                                   OP_FREE_SQ, OP_KEEP_SQ};

  always_comb begin
    case (adm_issue_op)
      QOP_CREATE_CQ: qe_kind = OP_NEW_CQ;
      QOP_CREATE_SQ: qe_kind = OP_NEW_SQ;
      QOP_DELETE_CQ: qe_kind = OP_DEL_CQ;
      QOP_DELETE_SQ: begin
        if (adm_issue_keep) qe_kind = OP_KEEP_SQ;
        else if (adm_issue_free) qe_kind = OP_FREE_SQ;
        else qe_kind = OP_DEL_SQ;
      end
      default: qe_kind = OP_DEL_SQ;
    endcase
  end

endmodule
