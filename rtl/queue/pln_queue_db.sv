// Doorbell slot, register and value checks, and doorbell error events.
module pln_queue_db
  import pln_pkg::*;
  import pln_queue_pkg::*;
#(
    parameter  int unsigned NumIoq = 64,
    localparam int unsigned NumQ   = NumIoq + 1,
    localparam int unsigned RowW   = (NumQ > 1) ? $clog2(NumQ) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               init_req,
    input  logic               run,
    input  logic               db_valid,
    output logic               db_ready,
    input  logic    [QidW-1:0] db_qid,
    input  logic               db_cq,
    input  logic    [    15:0] db_value,
    input  logic    [NumQ-1:0] sq_valid,
    input  logic    [NumQ-1:0] sq_del,
    input  logic    [NumQ-1:0] cq_valid,
    output logic               want,
    output op_t                op,
    input  logic               taken,
    // Each stage reads only the fields that its operations use.
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t                p2_op,
    input  sq_row_t            sq_row,
    input  cq_row_t            cq_row,
    input  op_t                p3_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               p3_valid,
    output idx_t               c_value,
    output logic               c_bad_value,
    output logic               c_db_pend,
    output idx_t               c_rel,
    output idx_t               c_next_tail,
    output idx_t               c_size,       // CQ size, for the checker
    output logic               cqdb_ok,
    // ERROR UNIT
    output logic               dberr_valid,
    output logic               dberr_value,  // 1: bad value, 0: bad register
    output logic               dberr_cq,
    output logic    [QidW-1:0] dberr_qid,
    output logic               sqdb_valid,   // an accepted SQ tail doorbell
    output logic    [QidW-1:0] sqdb_qid,
    output idx_t               sqdb_added    // entries it adds
);

  localparam int unsigned NumRows = 1 << RowW;

  logic            full;
  logic [QidW-1:0] slot_qid;
  logic            slot_cq;
  logic [    15:0] slot_value;
  idx_t            c_out;
  logic            value_bad;

  idx_t            c_added;

  // HELPERS
  `include "pln_queue_helpers.svh"

  // SLOT
  assign db_ready = !full;

  always_ff @(posedge clk) begin
    if (!rst_n || init_req) begin
      full <= 1'b0;
    end else begin
      if (db_valid && !full) full <= 1'b1;
      else if (taken) full <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (db_valid && !full) begin
      slot_qid   <= db_qid;
      slot_cq    <= db_cq;
      slot_value <= db_value;
    end
  end

  // SOURCE OPERATION
  // Doorbells are dropped while the controller is not running, and those of
  // an SQ being deleted are dropped without an error.
  assign want = full;

  always_comb begin
    op      = '0;
    op.kind = slot_cq ? OP_CQ_DB : OP_SQ_DB;
    op.sq   = slot_qid;
    op.cq   = slot_qid;
    op.arg  = slot_value;
    if (slot_cq) begin
      op.ok      = run && in_range(slot_qid) && flag_at(cq_valid, slot_qid);
      op.bad_reg = run && !(in_range(slot_qid) && flag_at(cq_valid, slot_qid));
    end else begin
      op.ok = run && in_range(slot_qid) && flag_at(sq_valid, slot_qid) &&
          !flag_at(sq_del, slot_qid);
      op.bad_reg = run && !(in_range(slot_qid) && flag_at(sq_valid, slot_qid));
    end
  end

  // STAGE 2: VALUE CHECKS
  always_ff @(posedge clk) begin
    c_value     <= p2_op.arg[QIdxW-1:0];
    c_bad_value <= 1'b0;
    c_db_pend   <= 1'b0;
    c_rel       <= '0;
    c_out       <= '0;
    c_next_tail <= '0;
    c_size      <= cq_row.size;

    case (p2_op.kind)
      OP_SQ_DB: begin
        c_bad_value <= (p2_op.arg[15:QIdxW] != '0) || (p2_op.arg[QIdxW-1:0] > sq_row.size);
        c_db_pend   <= p2_op.arg[QIdxW-1:0] != sq_row.fetch;
        c_added     <= ring_dist(p2_op.arg[QIdxW-1:0], sq_row.tail, sq_row.size);
      end
      OP_CQ_DB: begin
        c_bad_value <= (p2_op.arg[15:QIdxW] != '0) || (p2_op.arg[QIdxW-1:0] > cq_row.size);
        c_rel       <= ring_dist(p2_op.arg[QIdxW-1:0], cq_row.head, cq_row.size);
        c_out       <= ring_dist(cq_row.tail, cq_row.head, cq_row.size);
        c_next_tail <= ring_inc(cq_row.tail, cq_row.size);
      end
      default: ;
    endcase
  end

  // STAGE 3: VERDICT
  assign cqdb_ok   = !c_bad_value && (c_rel <= c_out);
  assign value_bad = (p3_op.kind == OP_SQ_DB) ? c_bad_value : !cqdb_ok;

  // STAGE 4: ERROR EVENTS
  always_ff @(posedge clk) begin
    if (!rst_n || init_req) begin
      dberr_valid <= 1'b0;
      sqdb_valid  <= 1'b0;
    end else begin
      dberr_valid <= p3_valid && p3_op.kind inside {OP_SQ_DB, OP_CQ_DB} &&
          (p3_op.bad_reg || (p3_op.ok && value_bad));
      sqdb_valid <= p3_valid && p3_op.kind == OP_SQ_DB && p3_op.ok && !c_bad_value;
    end
  end

  always_ff @(posedge clk) begin
    dberr_value <= !p3_op.bad_reg;
    dberr_cq    <= p3_op.kind == OP_CQ_DB;
    dberr_qid   <= p3_op.sq;
    sqdb_qid    <= p3_op.sq;
    sqdb_added  <= c_added;
  end

endmodule
