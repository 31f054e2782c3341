// Operations and ring helpers of the queue state pipeline.
package pln_queue_pkg;
  import pln_pkg::*;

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

  // RING HELPERS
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

  // RAM ACCESS BY OPERATION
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

endpackage
