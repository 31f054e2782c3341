// Write response tracking: per-channel request completion and in-order CQE completion.
module pln_dma_b
  import pln_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               init,
    // DATA REQUESTS
    input  logic               acc_valid,
    input  logic [  ChanW-1:0] acc_chan,
    input  logic [   CtxW-1:0] acc_ctx,
    input  logic               push_valid,
    input  logic [  ChanW-1:0] push_chan,
    input  logic [        5:0] push_bursts,
    output logic [NumChan-1:0] chan_space,
    // CQE WRITES
    input  logic               cqe_acc_valid,
    input  logic [   QidW-1:0] cqe_acc_cqid,
    input  logic               cqe_cancel,
    output logic               cqe_space,
    // B CHANNEL
    input  logic               aw_done,
    input  logic               b_valid,
    output logic               b_ready,
    input  logic [ AxiIdW-1:0] b_id,
    input  logic [        1:0] b_resp,
    // COMPLETIONS
    output logic               wdone_valid,
    output logic [  ChanW-1:0] wdone_chan,
    output logic               wdone_err,
    output logic               cdone_valid,
    output logic               cdone_err,
    output logic               idle
);

  localparam int unsigned ReqDepth = 4;
  localparam int unsigned PendW = $clog2(ReqDepth + 1);
  localparam int unsigned NumSlot = 8;
  localparam int unsigned SlotW = $clog2(NumSlot);
  localparam int unsigned OutstW = 12;

  // B INPUT STAGE
  logic              b1_valid;
  logic [AxiIdW-1:0] b1_id;
  logic              b1_err;

  assign b_ready = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      b1_valid <= 1'b0;
    end else begin
      b1_valid <= b_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid) begin
      b1_id  <= b_id;
      b1_err <= (b_resp == AXI_RESP_SLVERR) || (b_resp == AXI_RESP_DECERR);
    end
  end

  // CHANNEL STATE
  logic [  PendW-1:0] pend       [NumChan];  // accepted requests without wdone
  logic [   CtxW-1:0] ch_ctx     [NumChan];
  logic [        5:0] b_cnt      [NumChan];  // responses of the head request so far
  logic [NumChan-1:0] b_err;
  logic [NumChan-1:0] fifo_valid;
  logic [NumChan-1:0] fifo_pop;
  logic [        5:0] fifo_bursts[NumChan];

  for (genvar c = 0; c < NumChan; c++) begin : g_chan
    assign chan_space[c] = (pend[c] != PendW'(ReqDepth));

    // The pend counter bounds the occupancy, so in_ready and count are not used.
    /* verilator lint_off PINCONNECTEMPTY */
    pln_fifo #(
        .Width(6),
        .Depth(ReqDepth)
    ) u_req_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .clr      (init),
        .in_valid (push_valid && (push_chan == ChanW'(c))),
        .in_ready (),
        .in_data  (push_bursts),
        .out_valid(fifo_valid[c]),
        .out_ready(fifo_pop[c]),
        .out_data (fifo_bursts[c]),
        .count    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  logic             b2_data;
  logic             b2_cqe;
  logic [ChanW-1:0] b2_chan;
  logic [SlotW-1:0] b2_slot;
  logic             b2_err;
  logic             b2_done;

  // DATA MATCH
  // A channel carries one context at a time, so the ID index names the channel.
  logic             b1_data;
  logic             b1_cqe;
  logic             chan_hit;
  logic [ChanW-1:0] chan_idx;

  assign b1_data = b1_valid && (b1_id[AxiIdW-1-:2] == AXI_CLS_DATA);
  assign b1_cqe  = b1_valid && (b1_id[AxiIdW-1-:2] == AXI_CLS_CQE);

  always_comb begin
    chan_hit = 1'b0;
    chan_idx = '0;
    for (int c = 0; c < NumChan; c++) begin
      if ((pend[c] != '0) && (ch_ctx[c] == b1_id[CtxW-1:0])) begin
        chan_hit = 1'b1;
        chan_idx = ChanW'(c);
      end
    end
  end

  // CQE SLOTS
  logic [NumSlot-1:0] slot_valid;
  logic [NumSlot-1:0] slot_done;
  logic [NumSlot-1:0] slot_err;
  logic [   QidW-1:0] slot_cqid   [NumSlot];
  logic [  SlotW-1:0] slot_head;
  logic [  SlotW-1:0] slot_tail;
  logic [    SlotW:0] slot_count;
  logic               slot_hit;
  logic [  SlotW-1:0] slot_idx;
  logic               slot_retire;
  logic [  SlotW-1:0] slot_last;

  assign cqe_space = (slot_count != (SlotW + 1)'(NumSlot));

  // A cancelled CQE write took the youngest slot and gets no response, so
  // the slot is marked done with an error at once.
  assign slot_last = slot_tail - 1'b1;

  // The oldest waiting slot of the CQ takes the response. The slot being
  // marked in stage 2 is skipped because its done bit is not yet set.
  always_comb begin
    logic [SlotW-1:0] s;
    slot_hit = 1'b0;
    slot_idx = '0;
    for (int k = NumSlot - 1; k >= 0; k--) begin
      s = slot_head + SlotW'(k);
      if (slot_valid[s] && !slot_done[s] && (slot_cqid[s] == b1_id[QidW-1:0]) &&
          !(b2_cqe && (b2_slot == s))) begin
        slot_hit = 1'b1;
        slot_idx = s;
      end
    end
  end

  // STAGE 2
  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      b2_data <= 1'b0;
      b2_cqe  <= 1'b0;
    end else begin
      b2_data <= b1_data && chan_hit;
      b2_cqe  <= b1_cqe && slot_hit;
    end
  end

  always_ff @(posedge clk) begin
    b2_chan <= chan_idx;
    b2_slot <= slot_idx;
    b2_err  <= b1_err;
  end

  assign b2_done = b2_data && fifo_valid[b2_chan] && (b_cnt[b2_chan] + 1'b1 == fifo_bursts[b2_chan]);

  always_comb begin
    fifo_pop = '0;
    fifo_pop[b2_chan] = b2_done;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      pend        <= '{default: '0};
      b_cnt       <= '{default: '0};
      b_err       <= '0;
      wdone_valid <= 1'b0;
    end else begin
      wdone_valid <= b2_done;
      for (int c = 0; c < NumChan; c++) begin
        pend[c] <= pend[c] + PendW'(acc_valid && (acc_chan == ChanW'(c)))
                   - PendW'(b2_done && (b2_chan == ChanW'(c)));
      end
      if (b2_done) begin
        b_cnt[b2_chan] <= '0;
        b_err[b2_chan] <= 1'b0;
      end else if (b2_data) begin
        b_cnt[b2_chan] <= b_cnt[b2_chan] + 1'b1;
        b_err[b2_chan] <= b_err[b2_chan] || b2_err;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (acc_valid) ch_ctx[acc_chan] <= acc_ctx;
    if (b2_done) begin
      wdone_chan <= b2_chan;
      wdone_err  <= b_err[b2_chan] || b2_err;
    end
  end

  // CQE COMPLETION IN ORDER
  assign slot_retire = slot_valid[slot_head] && slot_done[slot_head];

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      slot_valid  <= '0;
      slot_done   <= '0;
      slot_head   <= '0;
      slot_tail   <= '0;
      slot_count  <= '0;
      cdone_valid <= 1'b0;
    end else begin
      cdone_valid <= slot_retire;
      slot_count  <= slot_count + (SlotW + 1)'(cqe_acc_valid) - (SlotW + 1)'(slot_retire);
      if (b2_cqe) slot_done[b2_slot] <= 1'b1;
      if (cqe_cancel) slot_done[slot_last] <= 1'b1;
      if (slot_retire) begin
        slot_valid[slot_head] <= 1'b0;
        slot_head             <= slot_head + 1'b1;
      end
      if (cqe_acc_valid) begin
        slot_valid[slot_tail] <= 1'b1;
        slot_done[slot_tail]  <= 1'b0;
        slot_tail             <= slot_tail + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b2_cqe) slot_err[b2_slot] <= b2_err;
    if (cqe_cancel) slot_err[slot_last] <= 1'b1;
    if (cqe_acc_valid) slot_cqid[slot_tail] <= cqe_acc_cqid;
    if (slot_retire) cdone_err <= slot_err[slot_head];
  end

  // OUTSTANDING BURSTS
  logic [OutstW-1:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OutstW'(aw_done) - OutstW'(b_valid);
    end
  end

  assign idle = (outstanding == '0) && !b1_valid && !b2_data && !b2_cqe && (slot_count == '0);

endmodule
