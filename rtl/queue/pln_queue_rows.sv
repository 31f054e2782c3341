// SQ and CQ state rows of the queue pipeline, read in R and written in P3.
module pln_queue_rows
  import pln_pkg::*;
  import pln_queue_pkg::*;
#(
    parameter  int unsigned NumIoq = 64,
    localparam int unsigned NumQ   = NumIoq + 1,
    localparam int unsigned RowW   = (NumQ > 1) ? $clog2(NumQ) : 1
) (
    input  logic                 clk,
    input  logic                 rd_valid,
    input  logic                 p1_valid,
    input  logic                 p3_valid,
    input  logic     [BaseW-1:0] asq_base,
    input  idx_t                 asqs,
    input  logic     [BaseW-1:0] acq_base,
    input  idx_t                 acqs,
    input  idx_t                 db_value,      // checked doorbell value
    input  logic                 db_bad_value,
    input  logic                 cqdb_ok,
    input  idx_t                 claim_fetch,
    input  logic     [InflW-1:0] claim_infl,
    input  idx_t                 new_head,
    input  logic     [InflW-1:0] infl_dec,
    input  idx_t                 next_tail,
    input  logic                 phase,
    // Each stage reads only the fields that its operations use.
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t                  rd_op,
    input  op_t                  p3_op,
    input  qop_req_t             qop,
    /* verilator lint_on UNUSEDSIGNAL */
    output sq_row_t              sq_row,
    output cq_row_t              cq_row
);

  localparam int unsigned SqRowW = $bits(sq_row_t);
  localparam int unsigned CqRowW = $bits(cq_row_t);

  logic               sq_rd_en;
  logic               cq_rd_en;
  sq_row_t            sq_rd_data;
  cq_row_t            cq_rd_data;
  logic               sq_wr_en;
  logic    [RowW-1:0] sq_wr_addr;
  sq_row_t            sq_wr_mask;
  sq_row_t            sq_wr_data;
  logic               cq_wr_en;
  logic    [RowW-1:0] cq_wr_addr;
  cq_row_t            cq_wr_mask;
  cq_row_t            cq_wr_data;

  // Ids past NumIoq are rejected before a row is used, so only the low bits index state.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RowW-1:0] row(input logic [QidW-1:0] qid);
    return qid[RowW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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

  // ROW REGISTERS
  always_ff @(posedge clk) begin
    if (p1_valid) begin
      sq_row <= sq_rd_data;
      cq_row <= cq_rd_data;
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
          sq_wr_data.base  = asq_base;
          sq_wr_data.size  = asqs;
          cq_wr_en         = 1'b1;
          cq_wr_mask       = '1;
          cq_wr_data.base  = acq_base;
          cq_wr_data.size  = acqs;
          cq_wr_data.phase = 1'b1;
          cq_wr_data.ien   = 1'b1;
        end
        OP_NEW_SQ: begin
          sq_wr_en        = 1'b1;
          sq_wr_mask      = '1;
          sq_wr_data.base = qop.base[AddrW-1:12];
          sq_wr_data.size = qop.qsize[QIdxW-1:0];
        end
        OP_NEW_CQ: begin
          cq_wr_en         = 1'b1;
          cq_wr_mask       = '1;
          cq_wr_data.base  = qop.base[AddrW-1:12];
          cq_wr_data.size  = qop.qsize[QIdxW-1:0];
          cq_wr_data.phase = 1'b1;
          cq_wr_data.iv    = qop.iv[VecW-1:0];
          cq_wr_data.ien   = qop.ien;
        end
        OP_SQ_DB: begin
          sq_wr_en        = !db_bad_value;
          sq_wr_mask.tail = '1;
          sq_wr_data.tail = db_value;
        end
        OP_CQ_DB: begin
          cq_wr_en        = cqdb_ok;
          cq_wr_mask.head = '1;
          cq_wr_data.head = db_value;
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
          sq_wr_data.head = new_head;
        end
        OP_POST: begin
          sq_wr_en            = 1'b1;
          sq_wr_mask.inflight = '1;
          sq_wr_data.inflight = infl_dec;
          cq_wr_en            = 1'b1;
          cq_wr_mask.tail     = '1;
          cq_wr_mask.phase    = 1'b1;
          cq_wr_data.tail     = next_tail;
          cq_wr_data.phase    = (next_tail == '0) ? !phase : phase;
        end
        OP_DEL_CQ, OP_DEL_SQ, OP_FREE_SQ, OP_KEEP_SQ: ;
        default: ;
      endcase
    end
  end

endmodule
