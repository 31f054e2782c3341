// Per-channel realignment of data read returns into beat-aligned staging blocks.
module pln_dma_rd_align
  import pln_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             init,
    // RETURNS FROM THE TRACKER
    input  logic             ret_valid,
    output logic             ret_ready,
    input  logic [ChanW-1:0] ret_chan,
    input  logic [DataW-1:0] ret_data,
    input  logic [      3:0] ret_lo,
    input  logic [      4:0] ret_bytes,
    // Errors are kept per block, so request ends are not needed here.
    // verilator lint_off UNUSEDSIGNAL
    input  logic             ret_req_end,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             ret_blk_end,
    input  logic             ret_err,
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
  localparam int unsigned RetW = ChanW + DataW + 4 + 5 + 2;

  // CARRY STATE
  logic [  DataW-1:0] carry                                                [NumChan];
  logic [        3:0] carry_cnt                                            [NumChan];
  logic [NumChan-1:0] carry_err;  // a beat of the open block failed

  // RETURN SLICE
  logic               in_valid;
  logic               in_ready;
  logic [  ChanW-1:0] in_chan;
  logic [  DataW-1:0] in_data;
  logic [        4:0] in_bytes;
  logic               in_blk_end;
  logic               in_err;
  logic               spare_valid;
  logic [   RetW-1:0] spare;
  logic               head_load;
  logic [   RetW-1:0] ret_entry;
  logic [   RetW-1:0] next_entry;
  logic [  ChanW-1:0] next_chan;
  logic [  DataW-1:0] next_data;
  logic [        3:0] next_lo;
  logic [        4:0] next_bytes;
  logic               next_blk_end;
  logic               next_err;
  logic [        3:0] next_cnt;
  logic [        3:0] cnt_after;  // carry count of in_chan after this beat

  logic               accept;
  logic [  DataW-1:0] cur_carry;
  logic [        3:0] cur_cnt;  // carry count of in_chan, registered
  logic [        3:0] rot;  // first lane less cur_cnt, registered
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

  // RETURN SLICE
  // The slice works like pln_skid. Its head holds the carry count of its
  // channel and the rotation in place of the first lane, computed as the beat
  // enters the head, so the rotator's select comes from flops. A count that
  // the beat leaving the head changes in the same cycle is taken from that beat.
  assign ret_ready = !spare_valid;
  assign head_load = !in_valid || in_ready;
  assign ret_entry = {ret_chan, ret_data, ret_lo, ret_bytes, ret_blk_end, ret_err};
  assign next_entry = spare_valid ? spare : ret_entry;
  assign {next_chan, next_data, next_lo, next_bytes, next_blk_end, next_err} = next_entry;
  assign cnt_after = in_blk_end ? 4'd0 : total[3:0];
  assign next_cnt = (accept && (in_chan == next_chan)) ? cnt_after : carry_cnt[next_chan];

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      in_valid    <= 1'b0;
      spare_valid <= 1'b0;
    end else if (head_load) begin
      in_valid    <= spare_valid || ret_valid;
      spare_valid <= 1'b0;
    end else if (ret_valid && ret_ready) begin
      spare_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      in_chan    <= next_chan;
      in_data    <= next_data;
      in_bytes   <= next_bytes;
      in_blk_end <= next_blk_end;
      in_err     <= next_err;
      cur_cnt    <= next_cnt;
      rot        <= next_lo - next_cnt;
    end
    if (ret_ready) spare <= ret_entry;
  end

  // SHIFT AND MERGE
  // Byte lo of the input lands at lane cnt. Bytes that run past lane 15 wrap
  // to the low lanes of the rotated beat, which becomes the next carry.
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

  assign idle = !in_valid && !ext_valid && !dw_valid;

endmodule
