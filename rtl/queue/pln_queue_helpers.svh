// Queue id helpers of the pln_queue modules, included where NumQ, RowW and NumRows are declared.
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
