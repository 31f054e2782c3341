// Per-channel realignment of data read returns into beat-aligned staging blocks.
module pln_dma_rd_align
  import pln_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             init,
    // RETURNS FROM THE TRACKER
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [ChanW-1:0] in_chan,
    input  logic [DataW-1:0] in_data,
    input  logic [      3:0] in_lo,
    input  logic [      4:0] in_bytes,
    // Errors are kept per block, so request ends are not needed here.
    // verilator lint_off UNUSEDSIGNAL
    input  logic             in_req_end,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             in_blk_end,
    input  logic             in_err,
    // STAGING WRITES
    output logic             dw_valid,
    input  logic             dw_ready,
    output logic [ChanW-1:0] dw_chan,
    output logic [DataW-1:0] dw_data,
    output logic             dw_last,
    output logic             dw_err,
    output logic             idle
);

  localparam int unsigned OutW = ChanW + DataW + 2;

  // CARRY STATE
  logic [  DataW-1:0] carry                                         [NumChan];
  logic [        3:0] carry_cnt                                     [NumChan];
  logic [NumChan-1:0] carry_err;  // a beat of the open block failed

  logic               accept;
  logic [  DataW-1:0] cur_carry;
  logic [        3:0] cur_cnt;
  logic [        3:0] rot;
  logic [2*DataW-1:0] doubled;
  logic [  DataW-1:0] rotated;
  logic [  StrbW-1:0] keep;
  logic [  DataW-1:0] merged;
  logic [        4:0] total;
  logic               full;
  logic               spill;
  logic               err;

  logic               ext_valid;  // second beat of a block end
  logic [  ChanW-1:0] ext_chan;
  logic [  DataW-1:0] ext_data;
  logic               ext_err;

  logic               out_in_ready;
  logic               out_push;
  logic [   OutW-1:0] out_in;
  logic [   OutW-1:0] out_data;

  assign in_ready = out_in_ready && !ext_valid;
  assign accept = in_valid && in_ready;
  assign cur_carry = carry[in_chan];
  assign cur_cnt = carry_cnt[in_chan];

  // SHIFT AND MERGE
  // Byte lo of the input lands at lane cnt. Bytes that run past lane 15 wrap
  // to the low lanes of the rotated beat, which becomes the next carry.
  assign rot = in_lo - cur_cnt;
  assign doubled = {in_data, in_data};
  assign rotated = DataW'(doubled >> {rot, 3'd0});
  assign keep = ~(StrbW'('1) << cur_cnt);
  assign total = {1'b0, cur_cnt} + in_bytes;
  assign full = (total >= 5'd16);
  assign spill = in_blk_end && (total > 5'd16);
  assign err = carry_err[in_chan] || in_err;

  always_comb begin
    for (int b = 0; b < StrbW; b++) begin
      merged[b*8+:8] = keep[b] ? cur_carry[b*8+:8] : rotated[b*8+:8];
    end
  end

  // OUTPUT
  always_comb begin
    out_push = 1'b0;
    out_in   = {in_chan, merged, 1'b0, err};
    if (ext_valid) begin
      out_push = 1'b1;
      out_in   = {ext_chan, ext_data, 1'b1, ext_err};
    end else if (accept && (full || in_blk_end)) begin
      out_push = 1'b1;
      out_in   = {in_chan, merged, in_blk_end && !spill, err};
    end
  end

  pln_skid #(
      .Width(OutW)
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (init),
      .in_valid (out_push),
      .in_ready (out_in_ready),
      .in_data  (out_in),
      .out_valid(dw_valid),
      .out_ready(dw_ready),
      .out_data (out_data)
  );

  assign {dw_chan, dw_data, dw_last, dw_err} = out_data;

  // STATE UPDATE
  // The error stays with the block rather than the request, so the block's
  // last beat carries it even when a later request of the block is good.
  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      carry_cnt <= '{default: '0};
      carry_err <= '0;
      ext_valid <= 1'b0;
    end else begin
      if (ext_valid && out_in_ready) ext_valid <= 1'b0;
      if (accept) begin
        if (in_blk_end) carry_cnt[in_chan] <= '0;
        else carry_cnt[in_chan] <= total[3:0];
        if (in_blk_end) carry_err[in_chan] <= 1'b0;
        else if (in_err) carry_err[in_chan] <= 1'b1;
        if (spill) ext_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      carry[in_chan] <= full ? rotated : merged;
      ext_chan <= in_chan;
      ext_data <= rotated;
      ext_err <= err;
    end
  end

  assign idle = !ext_valid && !dw_valid;

endmodule
