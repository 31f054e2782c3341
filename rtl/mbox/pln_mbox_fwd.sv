// Forward queue of commands for firmware, their completion records and the held set.
module pln_mbox_fwd
  import pln_pkg::*;
#(
    parameter  int unsigned NumCtx = 264,
    localparam int unsigned PtrW   = (NumCtx > 1) ? $clog2(NumCtx) : 1,
    localparam int unsigned CountW = $clog2(NumCtx + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clr,
    // FORWARDED COMMANDS
    input  logic                   fwd_valid,
    output logic                   fwd_ready,
    input  logic [       CtxW-1:0] fwd_ctx,
    input  logic [       QidW-1:0] fwd_sqid,
    input  logic [           15:0] fwd_cid,
    output logic                   fwd_taken,   // pulse: a command entered the queue
    // HEAD
    output logic                   head_valid,
    output logic [       CtxW-1:0] head_ctx,
    output logic [       QidW-1:0] head_sqid,
    output logic [     CountW-1:0] count,
    input  logic                   pop,         // only while head_valid
    // HELD SET: popped and not yet completed
    output logic [     NumCtx-1:0] held,
    input  logic                   done,
    // Tags are below NumCtx, which the completion checks before it asks.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [       CtxW-1:0] done_ctx,
    // COMPLETION RECORDS
    input  logic                   rec_rd,
    input  logic [       CtxW-1:0] rec_ctx,
    // verilator lint_on UNUSEDSIGNAL
    output logic [       QidW-1:0] rec_sqid,    // the cycle after rec_rd
    output logic [           15:0] rec_cid
);

  localparam int unsigned EntW = QidW + CtxW;
  localparam int unsigned RecW = QidW + 16;
  localparam int unsigned CtxAddrW = (NumCtx > 1) ? $clog2(NumCtx) : 1;

  logic            push;
  logic [PtrW-1:0] wr_ptr;
  logic [PtrW-1:0] rd_ptr;
  logic            head_load;
  logic            head_fill;
  logic [EntW-1:0] ring_rd_data;

  assign fwd_ready = !clr;
  assign push      = fwd_valid && fwd_ready;
  assign fwd_taken = push;

  // The queue can never hold more than one entry per context, so it has no full state.
  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (32'(ptr) == NumCtx - 1) ? '0 : ptr + 1'b1;
  endfunction

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) wr_ptr <= next_ptr(wr_ptr);
      if (pop) rd_ptr <= next_ptr(rd_ptr);
      count <= count + CountW'(push) - CountW'(pop);
    end
  end

  // RING
  pln_ram_1r1w #(
      .Depth(NumCtx),
      .Width(EntW)
  ) u_ring (
      .clk    (clk),
      .rd_en  (head_load),
      .rd_addr(rd_ptr),
      .rd_data(ring_rd_data),
      .wr_en  (push),
      .wr_addr(wr_ptr),
      .wr_mask('1),
      .wr_data({fwd_sqid, fwd_ctx})
  );

  // HEAD REGISTER
  // The head is read once the entry under rd_ptr was written in an earlier
  // cycle, which the count guarantees.
  assign head_load = !head_valid && !head_fill && (count != '0) && !pop;

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      head_valid <= 1'b0;
      head_fill  <= 1'b0;
    end else begin
      head_fill <= head_load;
      if (pop) head_valid <= 1'b0;
      else if (head_fill) head_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (head_fill) {head_sqid, head_ctx} <= ring_rd_data;
  end

  // HELD SET
  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      held <= '0;
    end else begin
      if (pop) held[CtxAddrW'(head_ctx)] <= 1'b1;
      if (done) held[CtxAddrW'(done_ctx)] <= 1'b0;
    end
  end

  // COMPLETION RECORDS
  pln_ram_1r1w #(
      .Depth(NumCtx),
      .Width(RecW)
  ) u_rec (
      .clk    (clk),
      .rd_en  (rec_rd),
      .rd_addr(CtxAddrW'(rec_ctx)),
      .rd_data({rec_sqid, rec_cid}),
      .wr_en  (push),
      .wr_addr(CtxAddrW'(fwd_ctx)),
      .wr_mask('1),
      .wr_data({fwd_sqid, fwd_cid})
  );

endmodule
