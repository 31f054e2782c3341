// In-order table of queue operations waiting for their result from pln_queue.
module pln_decode_qop
  import pln_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clr,
    input  logic                push,
    output logic                push_ready,
    input  logic     [CtxW-1:0] push_ctx,
    input  logic     [QidW-1:0] push_sqid,
    input  logic     [    15:0] push_cid,
    input  logic                push_pc,      // CDW11 bit 0 of a Create
    input  logic                done_valid,   // pulse, in push order
    input  status_t             done_status,
    output logic                cpl_valid,
    input  logic                cpl_ready,
    output cpl_req_t            cpl_req
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CntW = $clog2(Depth + 1);

  logic    [Depth-1:0][CtxW-1:0] slot_ctx;
  logic    [Depth-1:0][QidW-1:0] slot_sqid;
  logic    [Depth-1:0][    15:0] slot_cid;
  logic    [Depth-1:0]           slot_pc;
  logic    [Depth-1:0]           slot_done;
  status_t [Depth-1:0]           slot_status;
  logic    [ PtrW-1:0]           wr_ptr;
  logic    [ PtrW-1:0]           done_ptr;
  logic    [ PtrW-1:0]           rd_ptr;
  logic    [ CntW-1:0]           count;
  logic                          pop;
  logic                          empty;

  // PARAMETER ERROR LOCATION
  // Every failed check of a queue operation has a status of its own except
  // Invalid Field, where PC tells a PC failure from a PRP1 one.
  function automatic err_loc_e location_of(input status_t status, input logic pc);
    if ((status == ST_INVALID_QID) || (status == ST_INVALID_QDELETE)) return LOC_CDW10_LOW;
    if (status == ST_INVALID_QSIZE) return LOC_CDW10_HIGH;
    if (status == ST_INVALID_FIELD) return pc ? LOC_PRP1 : LOC_CDW11_LOW;
    if ((status == ST_INVALID_VECTOR) || (status == ST_CQ_INVALID)) return LOC_CDW11_HIGH;
    return LOC_NONE;
  endfunction

  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign push_ready = (count != CntW'(Depth));
  assign empty      = (count == '0);
  assign cpl_valid  = !empty && slot_done[rd_ptr];
  assign pop        = cpl_valid && cpl_ready;

  always_comb begin
    cpl_req            = '0;
    cpl_req.ctx        = slot_ctx[rd_ptr];
    cpl_req.sqid       = slot_sqid[rd_ptr];
    cpl_req.cid        = slot_cid[rd_ptr];
    cpl_req.status     = slot_status[rd_ptr];
    cpl_req.dw0_detail = status_failed(cpl_req.status);
    if (cpl_req.dw0_detail) begin
      cpl_req.dw0 = err_detail_t'{
          zero: '0,
          loc: location_of(slot_status[rd_ptr], slot_pc[rd_ptr]),
          blk: '0
      };
    end
  end

  // POINTERS AND FLAGS
  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      wr_ptr    <= '0;
      done_ptr  <= '0;
      rd_ptr    <= '0;
      count     <= '0;
      slot_done <= '0;
    end else begin
      if (push && push_ready) begin
        wr_ptr            <= next_ptr(wr_ptr);
        slot_done[wr_ptr] <= 1'b0;
      end
      if (done_valid) begin
        done_ptr            <= next_ptr(done_ptr);
        slot_done[done_ptr] <= 1'b1;
      end
      if (pop) rd_ptr <= next_ptr(rd_ptr);
      if ((push && push_ready) && !pop) count <= count + 1'b1;
      else if (pop && !(push && push_ready)) count <= count - 1'b1;
    end
  end

  // SLOTS
  always_ff @(posedge clk) begin
    if (push && push_ready) begin
      slot_ctx[wr_ptr]  <= push_ctx;
      slot_sqid[wr_ptr] <= push_sqid;
      slot_cid[wr_ptr]  <= push_cid;
      slot_pc[wr_ptr]   <= push_pc;
    end
    if (done_valid) slot_status[done_ptr] <= done_status;
  end

endmodule
