// Per-queue flags of the queue pipeline and the queue state shown to the fetch and completion units.
module pln_queue_flags
  import pln_pkg::*;
  import pln_queue_pkg::*;
#(
    parameter  int unsigned NumIoq = 64,
    localparam int unsigned NumQ   = NumIoq + 1,
    localparam int unsigned RowW   = (NumQ > 1) ? $clog2(NumQ) : 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       init_req,
    input  logic                       run,
    input  idx_t                       acqs,
    input  logic [      1:0]           new_sq_prio,
    input  logic [ QidW-1:0]           new_sq_cqid,
    input  logic                       p3_valid,
    input  logic                       db_bad_value,
    input  logic                       db_pend,
    input  logic                       cqdb_ok,
    input  idx_t                       db_value,
    input  idx_t                       db_next_tail,
    input  logic                       claim_all,
    input  idx_t                       claim_avail,
    input  logic [InflW-1:0]           claim_infl,       // in flight before the claim
    input  logic                       drained,
    input  idx_t                       post_next2_tail,
    input  idx_t                       post_cq_head,
    input  logic [ NumQ-1:0]           cq_has_credit,
    input  logic                       post_taken,
    input  logic [ QidW-1:0]           post_cqid,
    // Each stage reads only the fields that its operations use.
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t                        p3_op,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ NumQ-1:0]           sq_valid,
    output logic [ NumQ-1:0]           sq_del,
    output logic [ NumQ-1:0]           sq_del_done,
    output logic [ NumQ-1:0][QidW-1:0] sq_cqid_r,
    output logic [ NumQ-1:0]           cq_valid,
    output logic [ NumQ-1:0]           cq_room_r,        // without the held posts
    output logic [ MaxQ-1:0]           ready_out,
    output logic [ MaxQ-1:0][     1:0] prio_out,
    output logic [ MaxQ-1:0][QidW-1:0] cqid_out,
    output logic [ MaxQ-1:0]           room_out
);

  localparam int unsigned NumRows = 1 << RowW;

  logic [NumQ-1:0]      sq_pend;  // fetch pointer behind the tail
  logic [NumQ-1:0][1:0] sq_prio_r;
  logic [NumQ-1:0]      sq_ready_r;
  logic [NumQ-1:0]      post_held;  // a post to this CQ is in the pipeline

  // HELPERS
  `include "pln_queue_helpers.svh"

  // STAGE 3: QUEUE FLOPS
  always_ff @(posedge clk) begin
    if (!rst_n || init_req) begin
      sq_valid    <= '0;
      sq_del      <= '0;
      sq_del_done <= '0;
      sq_pend     <= '0;
      sq_prio_r   <= '0;
      sq_cqid_r   <= '0;
      cq_valid    <= '0;
      cq_room_r   <= '0;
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
          cq_room_r   <= NumQ'(acqs != '0);
        end
        OP_NEW_SQ: begin
          sq_valid[row(p3_op.sq)]    <= 1'b1;
          sq_del[row(p3_op.sq)]      <= 1'b0;
          sq_del_done[row(p3_op.sq)] <= 1'b0;
          sq_pend[row(p3_op.sq)]     <= 1'b0;
          sq_prio_r[row(p3_op.sq)]   <= new_sq_prio;
          sq_cqid_r[row(p3_op.sq)]   <= new_sq_cqid;
        end
        OP_NEW_CQ: begin
          cq_valid[row(p3_op.cq)]  <= 1'b1;
          cq_room_r[row(p3_op.cq)] <= 1'b1;
        end
        OP_DEL_CQ: begin
          cq_valid[row(p3_op.cq)]  <= 1'b0;
          cq_room_r[row(p3_op.cq)] <= 1'b0;
        end
        OP_DEL_SQ: begin
          sq_del[row(p3_op.sq)]      <= 1'b1;
          sq_del_done[row(p3_op.sq)] <= drained;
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
          if (!db_bad_value) sq_pend[row(p3_op.sq)] <= db_pend;
        end
        OP_CQ_DB: begin
          if (cqdb_ok) cq_room_r[row(p3_op.cq)] <= db_next_tail != db_value;
        end
        OP_CLAIM: begin
          sq_pend[row(p3_op.sq)] <= !claim_all;
          if (flag_at(sq_del, p3_op.sq) && claim_avail == '0 && claim_infl == '0) begin
            sq_del_done[row(p3_op.sq)] <= 1'b1;
          end
        end
        OP_POST: begin
          cq_room_r[row(p3_op.cq)] <= post_next2_tail != post_cq_head;
          if (flag_at(sq_del, p3_op.sq) && drained) sq_del_done[row(p3_op.sq)] <= 1'b1;
        end
        OP_FDONE: ;
        default:  ;
      endcase
    end
  end

  // EXPORTED QUEUE STATE
  always_ff @(posedge clk) begin
    if (!rst_n || init_req) begin
      sq_ready_r <= '0;
    end else begin
      for (int unsigned q = 0; q < NumQ; q++) begin
        sq_ready_r[q] <= run && sq_valid[q] && sq_pend[q] && in_range(sq_cqid_r[q]) &&
            flag_at(cq_has_credit, sq_cqid_r[q]);
      end
    end
  end

  // Room of a CQ is hidden while a post to it is in the pipeline. The room
  // flag is only updated in P3, so pln_cpl could otherwise show a second post
  // for the last free slot, and that post would wait for a head doorbell,
  // which is dropped during a reset drain.
  always_ff @(posedge clk) begin
    if (!rst_n || init_req) begin
      post_held <= '0;
    end else if (post_taken) begin
      for (int unsigned q = 0; q < NumQ; q++) begin
        post_held[q] <= post_cqid == QidW'(q);
      end
    end else if (p3_valid && p3_op.kind == OP_POST) begin
      post_held <= '0;
    end
  end

  always_comb begin
    ready_out = '0;
    prio_out  = '0;
    cqid_out  = '0;
    room_out  = '0;
    for (int unsigned q = 0; q < NumQ; q++) begin
      ready_out[q] = sq_ready_r[q];
      prio_out[q]  = sq_prio_r[q];
      cqid_out[q]  = sq_cqid_r[q];
      room_out[q]  = cq_room_r[q] && !post_held[q];
    end
  end

endmodule
