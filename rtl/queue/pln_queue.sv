// SQ and CQ state, doorbells, fetch claims, CQ posts and queue administration.
module pln_queue
  import pln_pkg::*;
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
  localparam int unsigned BaseW = AddrW - 12;
  localparam int unsigned InflW = QIdxW + 1;

  typedef logic [QIdxW-1:0] idx_t;
  // Credit has a sign bit because outstanding AERs lend theirs back to the
  // admin CQ, and claims can spend that loan.
  typedef logic [QIdxW:0] credit_t;

  // STATE ROWS
  typedef struct packed {
    logic [BaseW-1:0] base;
    idx_t             size;      // zero based
    idx_t             tail;
    idx_t             head;
    idx_t             fetch;
    logic [InflW-1:0] inflight;  // claimed and not yet posted
  } sq_row_t;

  typedef struct packed {
    logic [BaseW-1:0] base;
    idx_t             size;   // zero based
    idx_t             tail;
    idx_t             head;
    logic             phase;
    logic [VecW-1:0]  iv;
    logic             ien;
  } cq_row_t;

  localparam int unsigned SqRowW = $bits(sq_row_t);
  localparam int unsigned CqRowW = $bits(cq_row_t);

  // OPERATIONS
  typedef enum logic [3:0] {
    OP_ADM,
    OP_NEW_CQ,
    OP_NEW_SQ,
    OP_DEL_CQ,
    OP_DEL_SQ,
    OP_FREE_SQ,
    OP_KEEP_SQ,
    OP_SQ_DB,
    OP_CQ_DB,
    OP_CLAIM,
    OP_FDONE,
    OP_POST
  } op_e;

  typedef struct packed {
    op_e             kind;
    logic            ok;       // the queue exists and the operation acts on it
    logic            bad_reg;  // doorbell of a queue that does not exist
    logic [QidW-1:0] sq;
    logic [QidW-1:0] cq;
    logic [15:0]     arg;      // doorbell value, claim maximum or fdone count
  } op_t;

  // Request sources, in arbiter order
  localparam int unsigned SrcAdm = 0;
  localparam int unsigned SrcQop = 1;
  localparam int unsigned SrcDb = 2;
  localparam int unsigned SrcFdone = 3;
  localparam int unsigned SrcPost = 4;
  localparam int unsigned SrcClaim = 5;
  localparam int unsigned NumSrc = 6;

  // PER-QUEUE FLOPS
  logic     [  NumQ-1:0]           sq_valid;
  logic     [  NumQ-1:0]           sq_del;
  logic     [  NumQ-1:0]           sq_del_done;
  logic     [  NumQ-1:0]           sq_pend;  // fetch pointer behind the tail
  logic     [  NumQ-1:0][     1:0] sq_prio_r;
  logic     [  NumQ-1:0][QidW-1:0] sq_cqid_r;
  logic     [  NumQ-1:0]           cq_valid;
  logic     [  NumQ-1:0]           cq_room_r;
  credit_t  [  NumQ-1:0]           credit;
  logic     [  NumQ-1:0]           cq_has_credit;
  logic     [  NumQ-1:0]           sq_ready_r;
  logic     [  NumQ-1:0]           post_held;  // a post to this CQ is in the pipeline

  // INPUT SLOTS
  logic                            adm_pend;
  logic                            db_full;
  logic     [  QidW-1:0]           db_qid;
  logic                            db_cq;
  logic     [      15:0]           db_value;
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

  // RAM PORTS
  logic                            sq_rd_en;
  logic                            cq_rd_en;
  sq_row_t                         sq_rd_data;
  cq_row_t                         cq_rd_data;
  logic                            sq_wr_en;
  logic     [  RowW-1:0]           sq_wr_addr;
  sq_row_t                         sq_wr_mask;
  sq_row_t                         sq_wr_data;
  logic                            cq_wr_en;
  logic     [  RowW-1:0]           cq_wr_addr;
  cq_row_t                         cq_wr_mask;
  cq_row_t                         cq_wr_data;

  // STAGE 2 RESULTS
  logic                            c_bad_value;
  idx_t                            c_value;
  logic                            c_db_pend;
  idx_t                            c_rel;
  idx_t                            c_out;
  idx_t                            c_next_tail;
  idx_t                            c_next2_tail;
  // Read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            c_cq_full;
  idx_t                            c_size;
  /* verilator lint_on UNUSEDSIGNAL */
  idx_t                            c_avail;
  logic     [   QIdxW:0]           c_to_end;
  logic     [   QIdxW:0]           c_addr_low;
  idx_t                            c_new_head;
  logic     [ InflW-1:0]           c_infl_dec;
  logic                            c_drained;
  idx_t                            c_head;
  idx_t                            c_cq_head;
  logic     [       7:0]           c_tail_low;  // CQ tail bits of the CQE address
  idx_t                            c_fetch;
  logic     [ InflW-1:0]           c_infl;
  logic     [BaseW-1:12]           c_base;
  logic                            c_phase;
  logic     [  VecW-1:0]           c_iv;
  logic                            c_ien;

  // STAGE 3 VALUES
  logic     [  NumQ-1:0]           credit_sel;  // one-hot CQ row of the P2 op
  logic     [  NumQ-1:0]           credit_sel_p3;
  credit_t                         credit_read;
  credit_t                         c_credit;
  logic                            credit_wr;
  credit_t                         credit_new;
  logic     [       2:0]           claim_limit;
  logic     [       2:0]           claim_n;
  logic                            claim_wrap;
  idx_t                            claim_fetch;
  logic                            claim_all;  // the claim reaches the tail
  logic     [ InflW-1:0]           claim_infl;
  logic                            cqdb_ok;
  logic                            db_value_bad;

  // ERROR EVENTS
  logic                            dberr_valid;
  logic                            dberr_value;  // 1: bad value, 0: bad register
  logic                            dberr_cq;
  logic     [  QidW-1:0]           dberr_qid;
  idx_t                            c_db_added;  // entries a tail doorbell adds

  logic                            init_seen;
  logic                            init_done;

  // HELPERS
  function automatic logic in_range(input logic [QidW-1:0] qid);
    return {1'b0, qid} < (QidW + 1)'(NumQ);
  endfunction

  // Ids past NumIoq are rejected before a row is used, so only the low bits index state.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RowW-1:0] row(input logic [QidW-1:0] qid);
    return qid[RowW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Ids can pass the last queue, so per-queue flops are read through copies
  // padded with zeros to a power of two. Such an id reads as a queue that does
  // not exist.
  function automatic logic flag_at(input logic [NumQ-1:0] flags, input logic [QidW-1:0] qid);
    logic [NumRows-1:0] rows;
    rows = NumRows'(flags);
    return rows[row(qid)];
  endfunction

  function automatic logic [QidW-1:0] cqid_at(input logic [NumQ-1:0][QidW-1:0] cqids,
                                              input logic [QidW-1:0] qid);
    logic [NumRows-1:0][QidW-1:0] rows;
    rows = (NumRows * QidW)'(cqids);
    return rows[row(qid)];
  endfunction

  function automatic idx_t ring_inc(input idx_t index, input idx_t size);
    return (index == size) ? '0 : index + 1'b1;
  endfunction

  function automatic idx_t ring_add(input idx_t index, input logic [2:0] n, input idx_t size);
    logic [QIdxW:0] sum;
    sum = {1'b0, index} + (QIdxW + 1)'(n);
    return (sum > {1'b0, size}) ? idx_t'(sum - {1'b0, size} - 1'b1) : idx_t'(sum);
  endfunction

  // Distance from b forward to a on a ring of size + 1 entries.
  function automatic idx_t ring_dist(input idx_t a, input idx_t b, input idx_t size);
    return (a >= b) ? a - b : a - b + size + 1'b1;
  endfunction

  function automatic logic [2:0] sat3(input logic [QIdxW:0] value);
    return (value > (QIdxW + 1)'(3'd7)) ? 3'd7 : value[2:0];
  endfunction

  // Admin CQ credit plus the outstanding AERs, from 0 to 7. The credit lies
  // between -4 and the CQ size, so below 8 its low bits and sign decide.
  function automatic logic [2:0] adm_limit(input credit_t loaned, input logic [2:0] aer);
    logic signed [4:0] near;
    near = $signed({loaned[QIdxW], loaned[3:0]}) + $signed({2'b00, aer});
    if (!loaned[QIdxW] && (loaned[QIdxW-1:3] != '0)) return 3'd7;
    if (near[4]) return 3'd0;
    return (near > 5'sd7) ? 3'd7 : near[2:0];
  endfunction

  function automatic logic [2:0] min3(input logic [2:0] a, input logic [2:0] b);
    return (a < b) ? a : b;
  endfunction

  function automatic logic sq_reads(input op_e kind);
    return kind inside {OP_SQ_DB, OP_CLAIM, OP_FDONE, OP_POST, OP_DEL_SQ};
  endfunction

  function automatic logic cq_reads(input op_e kind);
    return kind inside {OP_CQ_DB, OP_POST};
  endfunction

  function automatic logic sq_touch(input op_e kind, input logic ok);
    return ok && (sq_reads(kind) || kind inside {OP_ADM, OP_NEW_SQ, OP_FREE_SQ, OP_KEEP_SQ});
  endfunction

  function automatic logic cq_touch(input op_e kind, input logic ok);
    return ok && (cq_reads(kind) || kind inside {OP_ADM, OP_NEW_CQ, OP_DEL_CQ});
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
  assign queue_if.db_ready = !db_full;
  assign queue_if.fdone_ready = !fdone_full;
  assign queue_if.claim_ready = !claim_busy;
  assign post_room = in_range(queue_if.post_cqid) && flag_at(cq_room_r, queue_if.post_cqid);
  assign queue_if.post_ready = !post_busy && post_room;

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl_if.init_req) begin
      adm_pend   <= 1'b0;
      db_full    <= 1'b0;
      fdone_full <= 1'b0;
      post_full  <= 1'b0;
      post_busy  <= 1'b0;
      claim_full <= 1'b0;
      claim_busy <= 1'b0;
    end else begin
      if (ctrl_if.adm_load) adm_pend <= 1'b1;
      else if (gnt_valid && src_gnt[SrcAdm]) adm_pend <= 1'b0;

      if (queue_if.db_valid && !db_full) db_full <= 1'b1;
      else if (gnt_valid && src_gnt[SrcDb]) db_full <= 1'b0;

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
    if (queue_if.db_valid && !db_full) begin
      db_qid   <= queue_if.db_qid;
      db_cq    <= queue_if.db_cq;
      db_value <= queue_if.db_value;
    end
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

    // Doorbells are dropped while the controller is not running, and those of
    // an SQ being deleted are dropped without an error.
    src_op[SrcDb].kind = db_cq ? OP_CQ_DB : OP_SQ_DB;
    src_op[SrcDb].sq = db_qid;
    src_op[SrcDb].cq = db_qid;
    src_op[SrcDb].arg = db_value;
    if (db_cq) begin
      src_op[SrcDb].ok = ctrl_if.run && in_range(db_qid) && flag_at(cq_valid, db_qid);
      src_op[SrcDb].bad_reg = ctrl_if.run && !(in_range(db_qid) && flag_at(cq_valid, db_qid));
    end else begin
      src_op[SrcDb].ok = ctrl_if.run && in_range(db_qid) && flag_at(sq_valid, db_qid) &&
          !flag_at(sq_del, db_qid);
      src_op[SrcDb].bad_reg = ctrl_if.run && !(in_range(db_qid) && flag_at(sq_valid, db_qid));
    end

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
  assign src_want[SrcDb]    = db_full;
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

  // STATE RAMS
  // The rows are read a cycle after the pick, from its register, so the row
  // compares and the pick stay off the RAM read enables.
  assign sq_rd_en = rd_valid && rd_op.ok && sq_reads(rd_op.kind);
  assign cq_rd_en = rd_valid && rd_op.ok && cq_reads(rd_op.kind);

  pln_ram_1r1w #(
      .Depth(NumQ),
      .Width(SqRowW)
  ) u_sq_ram (
      .clk    (clk),
      .rd_en  (sq_rd_en),
      .rd_addr(row(rd_op.sq)),
      .rd_data(sq_rd_data),
      .wr_en  (sq_wr_en),
      .wr_addr(sq_wr_addr),
      .wr_mask(sq_wr_mask),
      .wr_data(sq_wr_data)
  );

  pln_ram_1r1w #(
      .Depth(NumQ),
      .Width(CqRowW)
  ) u_cq_ram (
      .clk    (clk),
      .rd_en  (cq_rd_en),
      .rd_addr(row(rd_op.cq)),
      .rd_data(cq_rd_data),
      .wr_en  (cq_wr_en),
      .wr_addr(cq_wr_addr),
      .wr_mask(cq_wr_mask),
      .wr_data(cq_wr_data)
  );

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
    if (p1_valid) begin
      sq_row <= sq_rd_data;
      cq_row <= cq_rd_data;
    end
  end

  // STAGE 2: RING ARITHMETIC
  always_ff @(posedge clk) begin
    c_value      <= p2_op.arg[QIdxW-1:0];
    c_bad_value  <= 1'b0;
    c_size       <= sq_row.size;
    c_head       <= sq_row.head;
    c_fetch      <= sq_row.fetch;
    c_infl       <= sq_row.inflight;
    c_base       <= sq_row.base[BaseW-1:12];
    c_phase      <= cq_row.phase;
    c_iv         <= cq_row.iv;
    c_ien        <= cq_row.ien;
    c_cq_head    <= cq_row.head;
    c_db_pend    <= 1'b0;
    c_rel        <= '0;
    c_out        <= '0;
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
      OP_SQ_DB: begin
        c_bad_value <= (p2_op.arg[15:QIdxW] != '0) || (p2_op.arg[QIdxW-1:0] > sq_row.size);
        c_db_pend   <= p2_op.arg[QIdxW-1:0] != sq_row.fetch;
        c_db_added  <= ring_dist(p2_op.arg[QIdxW-1:0], sq_row.tail, sq_row.size);
      end
      OP_CQ_DB: begin
        c_bad_value <= (p2_op.arg[15:QIdxW] != '0) || (p2_op.arg[QIdxW-1:0] > cq_row.size);
        c_rel       <= ring_dist(p2_op.arg[QIdxW-1:0], cq_row.head, cq_row.size);
        c_out       <= ring_dist(cq_row.tail, cq_row.head, cq_row.size);
        c_next_tail <= ring_inc(cq_row.tail, cq_row.size);
        c_size      <= cq_row.size;
      end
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
        c_size       <= cq_row.size;
        c_cq_head    <= cq_row.head;
      end
      OP_ADM, OP_NEW_CQ, OP_NEW_SQ, OP_DEL_CQ, OP_DEL_SQ, OP_FREE_SQ, OP_KEEP_SQ: ;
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
      c_credit <= credit_sel[0] ? credit_t'(ctrl_if.acqs) : '0;
    end else if (credit_wr && (credit_sel_p3 & credit_sel) != '0) begin
      c_credit <= credit_new;
    end else begin
      c_credit <= credit_read;
    end
  end

  // STAGE 3: CLAIM SIZE
  assign claim_limit = credit_sel_p3[0] ? adm_limit(c_credit, err_if.aer_out) : sat3(c_credit);
  assign claim_n = !p3_op.ok ? 3'd0 : min3(
      min3(p3_op.arg[2:0], sat3({1'b0, c_avail})), min3(sat3(c_to_end), claim_limit)
  );
  assign claim_wrap = (c_to_end == (QIdxW + 1)'(claim_n));
  assign claim_fetch = claim_wrap ? '0 : c_fetch + idx_t'(claim_n);
  // The claim reaches the tail exactly when it takes every available entry,
  // so the pending and drained bits do not wait for the pointer adder.
  assign claim_all = claim_n == sat3({1'b0, c_avail});
  assign claim_infl = c_infl + InflW'(claim_n);
  assign cqdb_ok = !c_bad_value && (c_rel <= c_out);
  assign db_value_bad = (p3_op.kind == OP_SQ_DB) ? c_bad_value : !cqdb_ok;

  // STAGE 3: CREDIT WRITE
  always_comb begin
    credit_wr  = 1'b0;
    credit_new = '0;
    if (p3_valid && p3_op.ok) begin
      case (p3_op.kind)
        OP_NEW_CQ: begin
          credit_wr  = 1'b1;
          credit_new = credit_t'(qop_q.qsize[QIdxW-1:0]);
        end
        OP_DEL_CQ: credit_wr = 1'b1;
        OP_CQ_DB: begin
          credit_wr  = cqdb_ok;
          credit_new = c_credit + credit_t'(c_rel);
        end
        OP_CLAIM: begin
          credit_wr  = 1'b1;
          credit_new = c_credit - credit_t'(claim_n);
        end
        default:   ;
      endcase
    end
  end

  // STAGE 3: RAM WRITES
  always_comb begin
    sq_wr_en   = 1'b0;
    sq_wr_addr = row(p3_op.sq);
    sq_wr_mask = '0;
    sq_wr_data = '0;
    cq_wr_en   = 1'b0;
    cq_wr_addr = row(p3_op.cq);
    cq_wr_mask = '0;
    cq_wr_data = '0;

    if (p3_valid && p3_op.ok) begin
      case (p3_op.kind)
        OP_ADM: begin
          sq_wr_en         = 1'b1;
          sq_wr_mask       = '1;
          sq_wr_data.base  = ctrl_if.asq[AddrW-1:12];
          sq_wr_data.size  = ctrl_if.asqs;
          cq_wr_en         = 1'b1;
          cq_wr_mask       = '1;
          cq_wr_data.base  = ctrl_if.acq[AddrW-1:12];
          cq_wr_data.size  = ctrl_if.acqs;
          cq_wr_data.phase = 1'b1;
          cq_wr_data.ien   = 1'b1;
        end
        OP_NEW_SQ: begin
          sq_wr_en        = 1'b1;
          sq_wr_mask      = '1;
          sq_wr_data.base = qop_q.base[AddrW-1:12];
          sq_wr_data.size = qop_q.qsize[QIdxW-1:0];
        end
        OP_NEW_CQ: begin
          cq_wr_en         = 1'b1;
          cq_wr_mask       = '1;
          cq_wr_data.base  = qop_q.base[AddrW-1:12];
          cq_wr_data.size  = qop_q.qsize[QIdxW-1:0];
          cq_wr_data.phase = 1'b1;
          cq_wr_data.iv    = qop_q.iv[VecW-1:0];
          cq_wr_data.ien   = qop_q.ien;
        end
        OP_SQ_DB: begin
          sq_wr_en        = !c_bad_value;
          sq_wr_mask.tail = '1;
          sq_wr_data.tail = c_value;
        end
        OP_CQ_DB: begin
          cq_wr_en        = cqdb_ok;
          cq_wr_mask.head = '1;
          cq_wr_data.head = c_value;
        end
        OP_CLAIM: begin
          sq_wr_en            = 1'b1;
          sq_wr_mask.fetch    = '1;
          sq_wr_mask.inflight = '1;
          sq_wr_data.fetch    = claim_fetch;
          sq_wr_data.inflight = claim_infl;
        end
        OP_FDONE: begin
          sq_wr_en        = 1'b1;
          sq_wr_mask.head = '1;
          sq_wr_data.head = c_new_head;
        end
        OP_POST: begin
          sq_wr_en            = 1'b1;
          sq_wr_mask.inflight = '1;
          sq_wr_data.inflight = c_infl_dec;
          cq_wr_en            = 1'b1;
          cq_wr_mask.tail     = '1;
          cq_wr_mask.phase    = 1'b1;
          cq_wr_data.tail     = c_next_tail;
          cq_wr_data.phase    = (c_next_tail == '0) ? !c_phase : c_phase;
        end
        OP_DEL_CQ, OP_DEL_SQ, OP_FREE_SQ, OP_KEEP_SQ: ;
        default: ;
      endcase
    end
  end

  // STAGE 3: QUEUE FLOPS
  always_ff @(posedge clk) begin
    if (!rst_n || ctrl_if.init_req) begin
      sq_valid    <= '0;
      sq_del      <= '0;
      sq_del_done <= '0;
      sq_pend     <= '0;
      sq_prio_r   <= '0;
      sq_cqid_r   <= '0;
      cq_valid    <= '0;
      cq_room_r   <= '0;
      credit      <= '0;
    end else if (p3_valid && p3_op.ok) begin
      case (p3_op.kind)
        OP_ADM: begin
          sq_valid    <= NumQ'(1);
          sq_del      <= '0;
          sq_del_done <= '0;
          sq_pend     <= '0;
          sq_prio_r   <= '0;
          sq_cqid_r   <= '0;
          cq_valid    <= NumQ'(1);
          cq_room_r   <= NumQ'(ctrl_if.acqs != '0);
          credit      <= '0;
          credit[0]   <= credit_t'(ctrl_if.acqs);
        end
        OP_NEW_SQ: begin
          sq_valid[row(p3_op.sq)]    <= 1'b1;
          sq_del[row(p3_op.sq)]      <= 1'b0;
          sq_del_done[row(p3_op.sq)] <= 1'b0;
          sq_pend[row(p3_op.sq)]     <= 1'b0;
          sq_prio_r[row(p3_op.sq)]   <= qop_q.qprio;
          sq_cqid_r[row(p3_op.sq)]   <= qop_q.cqid[QidW-1:0];
        end
        OP_NEW_CQ: begin
          cq_valid[row(p3_op.cq)]  <= 1'b1;
          cq_room_r[row(p3_op.cq)] <= 1'b1;
          credit[row(p3_op.cq)]    <= credit_new;
        end
        OP_DEL_CQ: begin
          cq_valid[row(p3_op.cq)]  <= 1'b0;
          cq_room_r[row(p3_op.cq)] <= 1'b0;
          credit[row(p3_op.cq)]    <= credit_new;
        end
        OP_DEL_SQ: begin
          sq_del[row(p3_op.sq)]      <= 1'b1;
          sq_del_done[row(p3_op.sq)] <= c_drained;
        end
        OP_FREE_SQ: begin
          sq_valid[row(p3_op.sq)]    <= 1'b0;
          sq_del[row(p3_op.sq)]      <= 1'b0;
          sq_del_done[row(p3_op.sq)] <= 1'b0;
          sq_pend[row(p3_op.sq)]     <= 1'b0;
        end
        OP_KEEP_SQ: begin
          sq_del[row(p3_op.sq)]      <= 1'b0;
          sq_del_done[row(p3_op.sq)] <= 1'b0;
        end
        OP_SQ_DB: begin
          if (!c_bad_value) sq_pend[row(p3_op.sq)] <= c_db_pend;
        end
        OP_CQ_DB: begin
          if (cqdb_ok) begin
            credit[row(p3_op.cq)]    <= credit_new;
            cq_room_r[row(p3_op.cq)] <= c_next_tail != c_value;
          end
        end
        OP_CLAIM: begin
          credit[row(p3_op.cq)]  <= credit_new;
          sq_pend[row(p3_op.sq)] <= !claim_all;
          if (flag_at(sq_del, p3_op.sq) && c_avail == '0 && c_infl == '0) begin
            sq_del_done[row(p3_op.sq)] <= 1'b1;
          end
        end
        OP_POST: begin
          cq_room_r[row(p3_op.cq)] <= c_next2_tail != c_cq_head;
          if (flag_at(sq_del, p3_op.sq) && c_drained) sq_del_done[row(p3_op.sq)] <= 1'b1;
        end
        OP_FDONE: ;
        default:  ;
      endcase
    end
  end

  // STAGE 4: RESPONSES
  always_ff @(posedge clk) begin
    if (!rst_n || ctrl_if.init_req) begin
      queue_if.grant_valid    <= 1'b0;
      queue_if.post_rsp_valid <= 1'b0;
      dberr_valid             <= 1'b0;
      err_if.sqdb_valid       <= 1'b0;
    end else begin
      queue_if.grant_valid <= p3_valid && p3_op.kind == OP_CLAIM;
      queue_if.post_rsp_valid <= p3_valid && p3_op.kind == OP_POST;
      dberr_valid <= p3_valid && p3_op.kind inside {OP_SQ_DB, OP_CQ_DB} &&
          (p3_op.bad_reg || (p3_op.ok && db_value_bad));
      err_if.sqdb_valid <= p3_valid && p3_op.kind == OP_SQ_DB && p3_op.ok && !c_bad_value;
    end
  end

  always_ff @(posedge clk) begin
    queue_if.grant_sqid <= p3_op.sq;
    queue_if.grant_n <= claim_n;
    queue_if.grant_addr <= {
      c_base[BaseW-1:12] + (BaseW - 12)'(c_addr_low[QIdxW]),
      c_addr_low[QIdxW-1:0],
      c_fetch[5:0],
      6'd0
    };
    queue_if.grant_deleting <= in_range(p3_op.sq) && flag_at(sq_del, p3_op.sq);
    queue_if.post_rsp_addr <= {
      c_base[BaseW-1:12] + (BaseW - 12)'(c_addr_low[QIdxW]),
      c_addr_low[QIdxW-1:0],
      c_tail_low,
      4'd0
    };
    queue_if.post_rsp_phase <= c_phase;
    queue_if.post_rsp_sqhd <= 16'(c_head);
    queue_if.post_rsp_iv <= c_iv;
    queue_if.post_rsp_ien <= c_ien;
    dberr_value <= !p3_op.bad_reg;
    dberr_cq <= p3_op.kind == OP_CQ_DB;
    dberr_qid <= p3_op.sq;
    err_if.sqdb_qid <= p3_op.sq;
    err_if.sqdb_added <= c_db_added;
  end

  assign err_if.dberr_valid = dberr_valid;
  assign err_if.dberr_value = dberr_value;
  assign err_if.dberr_cq    = dberr_cq;
  assign err_if.dberr_qid   = dberr_qid;

  always_comb begin
    err_if.sq_live = '0;
    for (int unsigned q = 0; q < NumQ; q++) err_if.sq_live[q] = sq_valid[q] && !sq_del[q];
  end

  // EXPORTED QUEUE STATE
  always_comb begin
    for (int unsigned q = 0; q < NumQ; q++) begin
      cq_has_credit[q] = credit[q] != '0;
    end
    cq_has_credit[0] = adm_limit(credit[0], err_if.aer_out) != '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl_if.init_req) begin
      sq_ready_r <= '0;
    end else begin
      for (int unsigned q = 0; q < NumQ; q++) begin
        sq_ready_r[q] <= ctrl_if.run && sq_valid[q] && sq_pend[q] && in_range(sq_cqid_r[q]) &&
            flag_at(cq_has_credit, sq_cqid_r[q]);
      end
    end
  end

  // Room of a CQ is hidden while a post to it is in the pipeline. The room
  // flag is only updated in P3, so pln_cpl could otherwise show a second post
  // for the last free slot, and that post would wait for a head doorbell,
  // which is dropped during a reset drain.
  always_ff @(posedge clk) begin
    if (!rst_n || ctrl_if.init_req) begin
      post_held <= '0;
    end else if (queue_if.post_valid && queue_if.post_ready) begin
      for (int unsigned q = 0; q < NumQ; q++) begin
        post_held[q] <= queue_if.post_cqid == QidW'(q);
      end
    end else if (p3_valid && p3_op.kind == OP_POST) begin
      post_held <= '0;
    end
  end

  always_comb begin
    queue_if.sq_ready = '0;
    queue_if.sq_prio  = '0;
    queue_if.sq_cqid  = '0;
    queue_if.cq_room  = '0;
    for (int unsigned q = 0; q < NumQ; q++) begin
      queue_if.sq_ready[q] = sq_ready_r[q];
      queue_if.sq_prio[q]  = sq_prio_r[q];
      queue_if.sq_cqid[q]  = sq_cqid_r[q];
      queue_if.cq_room[q]  = cq_room_r[q] && !post_held[q];
    end
  end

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
