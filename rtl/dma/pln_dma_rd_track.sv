// Read tracker: outstanding AXI reads, per-ID return order and steering of R beats.
module pln_dma_rd_track
  import pln_pkg::*;
#(
    parameter  int unsigned NumTrk = 32,
    localparam int unsigned TrkW   = $clog2(NumTrk)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              init,
    // ALLOCATION
    input  logic              alloc_valid,
    output logic              alloc_ready,
    input  logic [AxiIdW-1:0] alloc_id,
    input  logic [ ChanW-1:0] alloc_sub,
    input  logic [       3:0] alloc_lo,
    input  logic [       3:0] alloc_hi,
    input  logic              alloc_req_last,
    input  logic              alloc_blk_last,
    input  logic              alloc_cancel,
    // R CHANNEL
    input  logic              r_valid,
    output logic              r_ready,
    input  logic [AxiIdW-1:0] r_id,
    input  logic [ DataW-1:0] r_data,
    input  logic [       1:0] r_resp,
    input  logic              r_last,
    // FETCH RETURNS
    output logic              frsp_valid,
    input  logic              frsp_ready,
    output logic [       1:0] frsp_tag,
    output logic [ DataW-1:0] frsp_data,
    output logic              frsp_last,
    output logic              frsp_err,
    // LIST RETURNS
    output logic              lrsp_valid,
    input  logic              lrsp_ready,
    output logic [ ChanW-1:0] lrsp_chan,
    output logic [ DataW-1:0] lrsp_data,
    output logic              lrsp_last,
    output logic              lrsp_err,
    // DATA RETURNS
    output logic              dv_valid,
    input  logic              dv_ready,
    output logic [ ChanW-1:0] dv_chan,
    output logic [ DataW-1:0] dv_data,
    output logic [       3:0] dv_lo,
    output logic [       4:0] dv_bytes,
    output logic              dv_req_end,
    output logic              dv_blk_end,
    output logic              dv_err,
    output logic              idle
);

  localparam int unsigned RetDepth = 6;
  localparam int unsigned RetCntW = $clog2(RetDepth + 1);
  localparam int unsigned RetW = 2 + ChanW + DataW + 1 + 4 + 5 + 1 + 1;

  // ENTRIES
  logic [ NumTrk-1:0] ent_valid;
  logic [ NumTrk-1:0] ent_head;  // oldest outstanding read of its ID
  logic [ NumTrk-1:0] ent_tail;  // youngest outstanding read of its ID
  logic [ NumTrk-1:0] ent_has_next;
  logic [ NumTrk-1:0] ent_started;  // first beat returned
  logic [ NumTrk-1:0] ent_req_last;
  logic [ NumTrk-1:0] ent_blk_last;

  // ENTRY FIELDS
  logic [   TrkW-1:0] ent_next                                          [NumTrk];
  logic [ AxiIdW-1:0] ent_id                                            [NumTrk];
  logic [  ChanW-1:0] ent_sub                                           [NumTrk];
  logic [        3:0] ent_lo                                            [NumTrk];
  logic [        3:0] ent_hi                                            [NumTrk];

  // RETURN PIPELINE
  logic               s1_valid;
  logic [ AxiIdW-1:0] s1_id;
  logic [  DataW-1:0] s1_data;
  logic               s1_err;
  logic               s1_last;
  logic [ NumTrk-1:0] s1_hit;
  logic               s1_fwd;
  logic               s1_ok;
  logic [   TrkW-1:0] s1_idx;
  logic               s2_valid;
  logic [ AxiIdW-1:0] s2_id;
  logic [  DataW-1:0] s2_data;
  logic               s2_err;
  logic               s2_last;
  logic [   TrkW-1:0] s2_idx;
  logic               s2_retire;
  logic [RetCntW-1:0] ret_count;
  logic [        2:0] in_flight;

  // ALLOCATION
  logic               alloc;
  logic [   TrkW-1:0] free_idx;
  logic [ NumTrk-1:0] tail_hit;
  logic [ NumTrk-1:0] retire_hit;
  logic [ NumTrk-1:0] link_hit;
  logic               link;
  logic [   TrkW-1:0] last_idx;  // the youngest entry
  logic [ NumTrk-1:0] prev_hit;  // the entry linked to the youngest one

  always_comb begin
    free_idx = '0;
    for (int i = NumTrk - 1; i >= 0; i--) begin
      if (!ent_valid[i]) free_idx = TrkW'(i);
    end
  end

  // An ID has one tail at most, so the hits stay one-hot and the link writes
  // use them without an index.
  always_comb begin
    for (int i = 0; i < NumTrk; i++) begin
      tail_hit[i]   = ent_valid[i] && ent_tail[i] && (ent_id[i] == alloc_id);
      retire_hit[i] = s2_retire && (s2_idx == TrkW'(i));
    end
  end

  // A tail that retires in this cycle cannot take a successor, so the new
  // read becomes the head of its ID instead.
  assign link_hit = tail_hit & ~retire_hit;
  assign link = (link_hit != '0);
  assign alloc_ready = (ent_valid != '1);
  assign alloc = alloc_valid && alloc_ready;

  // CANCEL
  // A cancel withdraws the youngest entry, whose read never reached the bus,
  // and makes the entry before it the tail of its ID again.
  always_ff @(posedge clk) begin
    if (alloc) last_idx <= free_idx;
  end

  always_comb begin
    for (int i = 0; i < NumTrk; i++) begin
      prev_hit[i] = ent_valid[i] && ent_has_next[i] && (ent_next[i] == last_idx);
    end
  end

  // STAGE 1: MATCH
  // The head of the ID is the match, except right after the head's last beat
  // when its successor has not yet been marked.
  always_comb begin
    s1_hit = '0;
    s1_idx = '0;
    for (int i = 0; i < NumTrk; i++) begin
      s1_hit[i] = ent_valid[i] && ent_head[i] && (ent_id[i] == s1_id);
      if (s1_hit[i]) s1_idx = TrkW'(i);
    end
    s1_fwd = s2_valid && s2_last && (s2_id == s1_id);
    s1_ok  = (s1_hit != '0);
    if (s1_fwd) begin
      s1_idx = ent_next[s2_idx];
      s1_ok  = ent_has_next[s2_idx];
    end
  end

  // RREADY keeps a return FIFO slot for every beat in the two stages.
  assign in_flight = 3'(s1_valid) + 3'(s2_valid) + 3'd1;
  assign r_ready   = (4'(ret_count) + 4'(in_flight)) <= 4'(RetDepth);

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= r_valid && r_ready;
      s2_valid <= s1_valid && s1_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid && r_ready) begin
      s1_id   <= r_id;
      s1_data <= r_data;
      s1_err  <= (r_resp == AXI_RESP_SLVERR) || (r_resp == AXI_RESP_DECERR);
      s1_last <= r_last;
    end
    s2_id   <= s1_id;
    s2_data <= s1_data;
    s2_err  <= s1_err;
    s2_last <= s1_last;
    s2_idx  <= s1_idx;
  end

  // STAGE 2: ENTRY READ AND RETIRE
  logic [     3:0] s2_lo;
  logic [     4:0] s2_hi;
  logic            s2_req_end;
  logic            s2_blk_end;
  logic [RetW-1:0] ret_in;
  logic [RetW-1:0] ret_out;
  logic            ret_valid;
  logic            ret_pop;

  assign s2_retire = s2_valid && s2_last;
  assign s2_lo = ent_started[s2_idx] ? 4'd0 : ent_lo[s2_idx];
  assign s2_hi = (s2_last && (ent_hi[s2_idx] != 4'd0)) ? {1'b0, ent_hi[s2_idx]} : 5'd16;
  assign s2_req_end = s2_last && ent_req_last[s2_idx];
  assign s2_blk_end = s2_req_end && ent_blk_last[s2_idx];
  assign ret_in = {
    s2_id[AxiIdW-1-:2],
    ent_sub[s2_idx],
    s2_data,
    s2_err,
    s2_lo,
    s2_hi - {1'b0, s2_lo},
    s2_req_end,
    s2_blk_end
  };

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      ent_valid    <= '0;
      ent_head     <= '0;
      ent_tail     <= '0;
      ent_has_next <= '0;
      ent_started  <= '0;
    end else begin
      if (s2_valid) ent_started[s2_idx] <= 1'b1;

      // The retire below takes precedence over the relink of its own entry.
      if (alloc_cancel) begin
        for (int i = 0; i < NumTrk; i++) begin
          if (prev_hit[i]) begin
            ent_tail[i]     <= 1'b1;
            ent_has_next[i] <= 1'b0;
          end
        end
      end

      if (s2_retire) begin
        ent_valid[s2_idx]    <= 1'b0;
        ent_head[s2_idx]     <= 1'b0;
        ent_tail[s2_idx]     <= 1'b0;
        ent_has_next[s2_idx] <= 1'b0;
        if (ent_has_next[s2_idx]) ent_head[ent_next[s2_idx]] <= 1'b1;
      end

      if (alloc) begin
        ent_valid[free_idx]    <= 1'b1;
        ent_head[free_idx]     <= !link;
        ent_tail[free_idx]     <= 1'b1;
        ent_has_next[free_idx] <= 1'b0;
        ent_started[free_idx]  <= 1'b0;
        for (int i = 0; i < NumTrk; i++) begin
          if (link_hit[i]) begin
            ent_tail[i]     <= 1'b0;
            ent_has_next[i] <= 1'b1;
          end
        end
      end

      // Comes after the retire, which may have just made it the head.
      if (alloc_cancel) begin
        ent_valid[last_idx] <= 1'b0;
        ent_head[last_idx]  <= 1'b0;
        ent_tail[last_idx]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      ent_id[free_idx]       <= alloc_id;
      ent_sub[free_idx]      <= alloc_sub;
      ent_lo[free_idx]       <= alloc_lo;
      ent_hi[free_idx]       <= alloc_hi;
      ent_req_last[free_idx] <= alloc_req_last;
      ent_blk_last[free_idx] <= alloc_blk_last;
      for (int i = 0; i < NumTrk; i++) begin
        if (link_hit[i]) ent_next[i] <= free_idx;
      end
    end
  end

  // RETURN FIFO
  // RREADY already reserves a slot for every beat in flight, so in_ready is not used.
  /* verilator lint_off PINCONNECTEMPTY */
  pln_fifo #(
      .Width(RetW),
      .Depth(RetDepth)
  ) u_ret_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (init),
      .in_valid (s2_valid),
      .in_ready (),
      .in_data  (ret_in),
      .out_valid(ret_valid),
      .out_ready(ret_pop),
      .out_data (ret_out),
      .count    (ret_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // STEERING
  logic [      1:0] ret_cls;
  logic [ChanW-1:0] ret_sub;
  logic [DataW-1:0] ret_data;
  logic             ret_err;
  logic [      3:0] ret_lo;
  logic [      4:0] ret_bytes;
  logic             ret_req_end;
  logic             ret_blk_end;

  assign {ret_cls, ret_sub, ret_data, ret_err, ret_lo, ret_bytes, ret_req_end, ret_blk_end} = ret_out;

  assign frsp_valid = ret_valid && (ret_cls == AXI_CLS_FETCH);
  assign frsp_tag = ret_sub[1:0];
  assign frsp_data = ret_data;
  assign frsp_last = ret_req_end;
  assign frsp_err = ret_err;

  assign lrsp_valid = ret_valid && (ret_cls == AXI_CLS_LIST);
  assign lrsp_chan = ret_sub;
  assign lrsp_data = ret_data;
  assign lrsp_last = ret_req_end;
  assign lrsp_err = ret_err;

  assign dv_valid = ret_valid && (ret_cls == AXI_CLS_DATA);
  assign dv_chan = ret_sub;
  assign dv_data = ret_data;
  assign dv_lo = ret_lo;
  assign dv_bytes = ret_bytes;
  assign dv_req_end = ret_req_end;
  assign dv_blk_end = ret_blk_end;
  assign dv_err = ret_err;

  // Returns of an unknown class are dropped.
  always_comb begin
    unique case (ret_cls)
      AXI_CLS_FETCH: ret_pop = ret_valid && frsp_ready;
      AXI_CLS_LIST:  ret_pop = ret_valid && lrsp_ready;
      AXI_CLS_DATA:  ret_pop = ret_valid && dv_ready;
      default:       ret_pop = ret_valid;
    endcase
  end

  assign idle = (ent_valid == '0) && !s1_valid && !s2_valid && !ret_valid;

endmodule
