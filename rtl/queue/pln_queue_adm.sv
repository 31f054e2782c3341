// Create and Delete I/O queue checks and their one-at-a-time sequence.
module pln_queue_adm
  import pln_pkg::*;
#(
    parameter  int unsigned NumIoq = 64,
    parameter  int unsigned NumVec = 65,
    localparam int unsigned NumQ   = NumIoq + 1,
    localparam int unsigned RowW   = (NumQ > 1) ? $clog2(NumQ) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic init_req,
    input logic shutdown,
    input logic qop_valid,
    output logic qop_ready,
    input qop_req_t qop,
    output logic qop_done_valid,
    output status_t qop_done_status,
    input logic [NumQ-1:0] sq_valid,
    input logic [NumQ-1:0] cq_valid,
    input logic [NumQ-1:0] sq_del_done,
    input logic [NumQ-1:0][QidW-1:0] sq_cqid,
    output logic issue_valid,  // an update waits for the state pipeline
    output qop_e issue_op,
    output logic issue_free,  // release of a drained SQ
    output logic issue_keep,  // a Delete I/O SQ stopped by a shutdown
    input logic issue_taken,
    input logic issue_done,  // the update left the pipeline
    output qop_req_t req
);

  localparam int unsigned NumRows = 1 << RowW;

  typedef enum logic [2:0] {
    QE_IDLE,
    QE_COPY,
    QE_CHECK,
    QE_ISSUE,
    QE_WAIT,
    QE_DRAIN,
    QE_DONE
  } state_e;

  state_e             state;
  status_t            status;
  status_t            check_status;
  logic    [    15:0] qid;  // copy of req.qid for the checks
  logic               attached;
  logic    [RowW-1:0] qid_row;
  logic    [RowW-1:0] cqid_row;
  logic               keep_go;

  assign qid_row  = qid[RowW-1:0];
  assign cqid_row = req.cqid[RowW-1:0];

  // The ids can pass the last queue, so the flags are read through copies
  // padded with zeros to a power of two.
  logic [NumRows-1:0] sq_valid_rows;
  logic [NumRows-1:0] cq_valid_rows;
  logic [NumRows-1:0] sq_del_done_rows;

  assign sq_valid_rows    = NumRows'(sq_valid);
  assign cq_valid_rows    = NumRows'(cq_valid);
  assign sq_del_done_rows = NumRows'(sq_del_done);

  // CHECK COPY
  // The checks compare the id with the CQ of every SQ, a load that would
  // slow the req.qid path into the pipeline's arbiter and SQ RAM. They use a
  // copy taken one cycle after the handshake instead, which synthesis cannot
  // merge with req.
  always_ff @(posedge clk) begin
    if (state == QE_COPY) qid <= req.qid;
  end

  // CHECKS
  always_comb begin
    attached = 1'b0;
    for (int unsigned q = 0; q < NumQ; q++) begin
      attached |= sq_valid[q] && (16'(sq_cqid[q]) == qid);
    end
  end

  always_comb begin
    logic qid_bad;
    logic size_bad;
    logic base_bad;
    logic cqid_bad;

    qid_bad = (qid == '0) || (qid > 16'(NumIoq));
    size_bad = (req.qsize == '0) || (req.qsize > 16'(Mqes));
    base_bad = !req.pc || (req.base[11:0] != '0);
    cqid_bad = (req.cqid == '0) || (req.cqid > 16'(NumIoq)) || !cq_valid_rows[cqid_row];
    check_status = ST_SUCCESS;

    case (req.op)
      QOP_CREATE_CQ: begin
        if (qid_bad || cq_valid_rows[qid_row]) check_status = ST_INVALID_QID;
        else if (size_bad) check_status = ST_INVALID_QSIZE;
        else if (base_bad) check_status = ST_INVALID_FIELD;
        else if (req.iv >= 16'(NumVec)) check_status = ST_INVALID_VECTOR;
      end
      QOP_CREATE_SQ: begin
        if (qid_bad || sq_valid_rows[qid_row]) check_status = ST_INVALID_QID;
        else if (size_bad) check_status = ST_INVALID_QSIZE;
        else if (base_bad) check_status = ST_INVALID_FIELD;
        else if (cqid_bad) check_status = ST_CQ_INVALID;
      end
      QOP_DELETE_CQ: begin
        if (qid_bad || !cq_valid_rows[qid_row]) check_status = ST_INVALID_QID;
        else if (attached) check_status = ST_INVALID_QDELETE;
      end
      QOP_DELETE_SQ: begin
        if (qid_bad || !sq_valid_rows[qid_row]) check_status = ST_INVALID_QID;
      end
      default: ;
    endcase
  end

  // SEQUENCE
  // A Delete I/O SQ passes the pipeline twice: once to mark the SQ, and once
  // to release it after its last command has posted. A shutdown stops the
  // fetch that the drain needs, so a Delete still waiting then takes its
  // second pass to unmark the SQ and completes with Command Sequence Error.
  assign qop_ready = (state == QE_IDLE) && !init_req;
  assign keep_go   = (state == QE_DRAIN) && !sq_del_done_rows[qid_row] && shutdown;

  always_ff @(posedge clk) begin
    if (!rst_n || init_req) begin
      state      <= QE_IDLE;
      issue_free <= 1'b0;
      issue_keep <= 1'b0;
    end else begin
      case (state)
        QE_IDLE: begin
          if (qop_valid) state <= QE_COPY;
        end
        QE_COPY: state <= QE_CHECK;
        QE_CHECK: begin
          issue_free <= 1'b0;
          issue_keep <= 1'b0;
          state      <= (check_status != ST_SUCCESS) ? QE_DONE : QE_ISSUE;
        end
        QE_ISSUE: begin
          if (issue_taken) state <= QE_WAIT;
        end
        QE_WAIT: begin
          if (issue_done) begin
            state <= (req.op == QOP_DELETE_SQ && !issue_free && !issue_keep) ? QE_DRAIN : QE_DONE;
          end
        end
        QE_DRAIN: begin
          if (sq_del_done_rows[qid_row]) begin
            issue_free <= 1'b1;
            state      <= QE_ISSUE;
          end else if (keep_go) begin
            issue_keep <= 1'b1;
            state      <= QE_ISSUE;
          end
        end
        QE_DONE: state <= QE_IDLE;
        default: state <= QE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (qop_valid && qop_ready) req <= qop;
    if (state == QE_CHECK) status <= check_status;
    else if (keep_go) status <= ST_CMD_SEQ_ERROR;
  end

  assign issue_valid     = (state == QE_ISSUE);
  assign issue_op        = req.op;
  assign qop_done_valid  = (state == QE_DONE);
  assign qop_done_status = status;

endmodule
