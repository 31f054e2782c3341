// Descriptor side of the walk engine: ring reads, descriptor decode and the next descriptor of every channel.
module pln_xfer_walk_desc
  import pln_pkg::*;
#(
    parameter  int unsigned RingRows = 8,
    localparam int unsigned RowW     = $clog2(RingRows),
    localparam int unsigned RingQw   = 2 * RingRows,
    localparam int unsigned EntW     = 20
) (
    input logic clk,
    input logic rst_n,
    input logic [NumChan-1:0] clear,  // release or init
    // COMMAND LOAD
    input logic [NumChan-1:0] load,
    input logic [AddrW-1:0] ld_prp1,
    input logic [AddrW-1:0] ld_prp2,
    input logic [1:0] ld_psdt,
    input logic [EntW-1:0] ld_entries,
    // CHANNEL STATE
    input logic [NumChan-1:0] sgl,
    input logic [NumChan-1:0] write,
    input logic [NumChan-1:0] stop,
    input logic [NumChan-1:0] run,  // active and not failed
    input logic [NumChan-1:0] need_desc,  // no current descriptor in the data part
    input logic [NumChan-1:0] prp_list,  // PRP2 points to a list
    input logic [NumChan-1:0] list_lost,  // a PRP list beat failed and none is outstanding
    // RING ROWS
    input logic [NumChan-1:0][RingQw-1:0] q_full,
    input  logic    [NumChan-1:0][ RingQw-1:0]  q_tag,        // PRP: the qword is an entry, SGL: the beat failed
    output logic [NumChan-1:0][RingQw-1:0] q_used,  // qwords read or passed over
    output logic [NumChan-1:0] row_free,
    output logic ring_rd_en,
    output logic [ChanW+RowW-1:0] ring_rd_addr,
    input logic [DataW-1:0] ring_rd_data,
    // NEXT DESCRIPTOR
    output logic [NumChan-1:0] nd_valid,
    output logic [NumChan-1:0] nd_seg,  // a segment pointer, for the planner
    output logic [NumChan-1:0] nd_bucket,
    output logic [NumChan-1:0] nd_err,
    output status_t [NumChan-1:0] nd_status,  // with nd_err
    output logic [NumChan-1:0][AddrW-1:0] nd_addr,
    output logic [NumChan-1:0][31:0] nd_len,
    output logic [NumChan-1:0] list_end,  // no descriptor or page will come
    input logic [NumChan-1:0] nd_take,  // by the cut
    input logic [NumChan-1:0] seg_take  // by the planner
);

  localparam int unsigned QwW = RowW + 1;
  localparam int unsigned QwordW = 64;
  localparam int unsigned DescW = 28;  // descriptors of one segment
  localparam logic [31:0] PageBytes = 32'd4096;

  // ROWS
  logic       [NumChan-1:0][   QwW-1:0] rd_q;
  logic       [NumChan-1:0]             dec_busy;  // a ring read is on its way to the decode
  logic       [NumChan-1:0][ DescW-1:0] seg_left;  // descriptors of the segment not yet decoded
  logic       [NumChan-1:0]             seg_one;  // seg_left is one, kept off the decode path
  logic       [NumChan-1:0]             seg_odd;
  logic       [NumChan-1:0]             seg_first;  // the next row gives only the high qword
  logic       [NumChan-1:0]             seg_last;
  logic       [NumChan-1:0]             done;
  logic       [NumChan-1:0][QwordW-1:0] held;
  logic       [NumChan-1:0]             held_err;
  walk_fail_e [NumChan-1:0]             nd_code;

  // RING READ REQUESTS
  logic       [NumChan-1:0]             head_full;
  logic       [NumChan-1:0]             head_entry;
  logic       [NumChan-1:0]             head_skip;
  logic       [NumChan-1:0]             ring_req;

  always_comb begin
    for (int unsigned c = 0; c < NumChan; c++) begin
      head_full[c]  = q_full[c][rd_q[c]];
      head_entry[c] = q_tag[c][rd_q[c]];
      head_skip[c]  = !sgl[c] && head_full[c] && !head_entry[c] && !dec_busy[c];
      if (sgl[c]) begin
        ring_req[c] = need_desc[c] && !nd_valid[c] && !dec_busy[c] && !done[c] &&
            (seg_left[c] != '0) && q_full[c][{rd_q[c][QwW-1:1], 1'b0}] && !stop[c] && run[c];
        list_end[c] = done[c] && !nd_valid[c];
      end else begin
        ring_req[c] = prp_list[c] && !nd_valid[c] && !dec_busy[c] && head_full[c] && head_entry[c];
        list_end[c] = list_lost[c] && !head_full[c] && !dec_busy[c] && !nd_valid[c];
      end
      nd_status[c] = walk_fail_status(nd_code[c]);
    end
  end

  // RING READS
  // The read port is granted round robin on the requests of the cycle
  // before. A load takes the decode slot two cycles later for its SGL1 or
  // PRP2, so no read is granted in the cycle of a load.
  logic [NumChan-1:0] ring_elig;
  logic [NumChan-1:0] ring_pick;
  logic [NumChan-1:0] ring_gnt;
  logic [  ChanW-1:0] ring_chan;
  logic               load_slot;

  assign load_slot = (load != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) ring_elig <= '0;
    else ring_elig <= ring_req & ~clear;
  end

  pln_rr_arb #(
      .Num(NumChan)
  ) u_ring_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (ring_elig),
      .take     (1'b1),
      .gnt      (ring_pick),
      .gnt_idx  (ring_chan),
      // The read is enabled by the grant itself.
      // verilator lint_off PINCONNECTEMPTY
      .gnt_valid()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign ring_gnt = ring_pick & ring_req & {NumChan{!load_slot}};
  assign ring_rd_en = rst_n && (ring_gnt != '0);
  assign ring_rd_addr = {ring_chan, rd_q[ring_chan][QwW-1:1]};

  // DECODE INPUT
  logic               gnt_valid;
  logic [  ChanW-1:0] gnt_chan;
  logic               gnt_qsel;
  logic               gnt_err;
  logic               lq_valid;
  logic [  ChanW-1:0] lq_chan;
  logic [2*AddrW-1:0] lq_data;
  logic               dq_valid;
  logic               dq_load;  // SGL1 or PRP2 of a load
  logic [  ChanW-1:0] dq_chan;
  logic               dq_qsel;
  logic               dq_err;
  logic [  DataW-1:0] dq_data;
  logic [  ChanW-1:0] dq_next;  // channel of the coming decode
  logic               dq_sgl;
  logic               dq_write;
  logic               dq_odd;
  logic               dq_first;
  logic               dq_one;
  logic               dq_last;
  logic [ QwordW-1:0] dq_held;
  logic               dq_held_err;
  logic [  ChanW-1:0] load_chan;

  always_comb begin
    load_chan = '0;
    for (int unsigned c = 0; c < NumChan; c++) begin
      if (load[c]) load_chan = ChanW'(c);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gnt_valid <= 1'b0;
      lq_valid  <= 1'b0;
      dq_valid  <= 1'b0;
      dq_load   <= 1'b0;
    end else begin
      gnt_valid <= (ring_gnt != '0) && !clear[ring_chan];
      lq_valid  <= load_slot && ((ld_psdt != PsdtPrp) || (ld_entries == EntW'(1)));
      dq_valid  <= (gnt_valid && !clear[gnt_chan]) || (lq_valid && !clear[lq_chan]);
      dq_load   <= !gnt_valid && lq_valid;
    end
  end

  always_ff @(posedge clk) begin
    gnt_chan <= ring_chan;
    gnt_qsel <= rd_q[ring_chan][0];
    gnt_err  <= q_tag[ring_chan][{rd_q[ring_chan][QwW-1:1], 1'b0}];
    if (load_slot) begin
      lq_chan <= load_chan;
      lq_data <= {ld_prp2, ld_prp1};
    end
    dq_chan <= dq_next;
    dq_qsel <= gnt_qsel;
    dq_err  <= gnt_valid && gnt_err;
    dq_data <= gnt_valid ? ring_rd_data : lq_data;
  end

  // The channel state that the decode reads is registered with its data. A
  // channel has no second read granted until its decode is done, and a load
  // or a clear cancels the decode, so the copies cannot go stale.
  assign dq_next = gnt_valid ? gnt_chan : lq_chan;

  always_ff @(posedge clk) begin
    dq_sgl      <= sgl[dq_next];
    dq_write    <= write[dq_next];
    dq_odd      <= seg_odd[dq_next];
    dq_first    <= seg_first[dq_next];
    dq_one      <= seg_one[dq_next];
    dq_last     <= seg_last[dq_next];
    dq_held     <= held[dq_next];
    dq_held_err <= held_err[dq_next];
  end

  // DECODE
  // An odd segment puts each descriptor in the high qword of one row and the
  // low qword of the next, so the high qword of every row is held.
  logic                   dec_sgl;
  logic                   dec_hold;  // the row only fills the held qword
  // Reserved bytes 12 to 14 of a descriptor are not checked.
  // verilator lint_off UNUSEDSIGNAL
  sgl_desc_t              raw;
  // verilator lint_on UNUSEDSIGNAL
  logic                   raw_err;
  logic                   raw_data;
  logic                   raw_seg;
  logic                   raw_seg_ok;
  logic                   dec_fail;
  walk_fail_e             dec_code;
  logic       [AddrW-1:0] prp_page_addr;

  assign dec_sgl = dq_sgl;
  assign dec_hold = !dq_load && dq_odd && dq_first;
  assign raw = (!dq_load && dq_odd) ? {dq_data[QwordW-1:0], dq_held} : dq_data;
  assign raw_err = dq_err || (!dq_load && dq_odd && dq_held_err);
  assign raw_data = (raw.kind == SglTypeData) || ((raw.kind == SglTypeBucket) && !dq_write);
  assign raw_seg = (raw.kind == SglTypeSegment) || (raw.kind == SglTypeLast);
  assign raw_seg_ok = (raw.len != '0) && (raw.len[3:0] == 4'h0) &&
      (dq_load || (dq_one && !dq_last));
  assign prp_page_addr = dq_load ? {dq_data[2*AddrW-1:AddrW+12], 12'h000} :
      (dq_qsel ? {dq_data[DataW-1:QwordW+12], 12'h000} : {dq_data[QwordW-1:12], 12'h000});

  always_comb begin
    dec_fail = 1'b1;
    dec_code = WALK_FAIL_TYPE;
    if (raw_err) dec_code = WALK_FAIL_XFER;
    else if (raw.sub != 4'h0) dec_code = WALK_FAIL_TYPE;
    else if (raw_data) dec_fail = 1'b0;
    else if (raw_seg && raw_seg_ok) dec_fail = 1'b0;
    else if (raw_seg) dec_code = WALK_FAIL_SEG;
  end

  // ROWS
  for (genvar c = 0; c < NumChan; c++) begin : g_row
    logic dec_here;
    logic used_here;

    assign dec_here = dq_valid && (dq_chan == ChanW'(c));
    assign used_here = ring_gnt[c] || head_skip[c];
    assign row_free[c] = sgl[c] ? ring_gnt[c] : (used_here && rd_q[c][0]);

    always_comb begin
      q_used[c] = '0;
      if (used_here && sgl[c]) begin
        q_used[c][{rd_q[c][QwW-1:1], 1'b0}] = 1'b1;
        q_used[c][{rd_q[c][QwW-1:1], 1'b1}] = 1'b1;
      end else if (used_here) begin
        q_used[c][rd_q[c]] = 1'b1;
      end
    end

    // ring pointer
    always_ff @(posedge clk) begin
      if (!rst_n || clear[c] || load[c]) begin
        rd_q[c]     <= '0;
        dec_busy[c] <= 1'b0;
      end else begin
        if (used_here) rd_q[c] <= rd_q[c] + (sgl[c] ? QwW'(2) : QwW'(1));
        if (ring_gnt[c]) dec_busy[c] <= 1'b1;
        else if (dec_here && !dq_load) dec_busy[c] <= 1'b0;
      end
    end

    // decode and next descriptor
    always_ff @(posedge clk) begin
      if (!rst_n || clear[c] || load[c]) begin
        seg_left[c]  <= '0;
        seg_one[c]   <= 1'b0;
        seg_odd[c]   <= 1'b0;
        seg_first[c] <= 1'b0;
        seg_last[c]  <= 1'b0;
        done[c]      <= 1'b0;
        held_err[c]  <= 1'b0;
        nd_valid[c]  <= 1'b0;
        nd_seg[c]    <= 1'b0;
        nd_bucket[c] <= 1'b0;
        nd_err[c]    <= 1'b0;
        nd_code[c]   <= WALK_FAIL_XFER;
      end else begin
        if (nd_take[c] || seg_take[c]) nd_valid[c] <= 1'b0;
        if (dec_here && !dec_sgl) begin
          nd_valid[c]  <= 1'b1;
          nd_seg[c]    <= 1'b0;
          nd_bucket[c] <= 1'b0;
          nd_err[c]    <= 1'b0;
        end else if (dec_here && dec_hold) begin
          held_err[c]  <= dq_err;
          seg_first[c] <= 1'b0;
        end else if (dec_here) begin
          if (!dq_load) begin
            held_err[c] <= dq_err;
            seg_left[c] <= seg_left[c] - 1'b1;
            seg_one[c]  <= (seg_left[c] == DescW'(2));
          end
          nd_seg[c]    <= raw_seg;
          nd_bucket[c] <= (raw.kind == SglTypeBucket);
          nd_err[c]    <= dec_fail;
          nd_code[c]   <= dec_code;
          if (dec_fail) begin
            nd_valid[c] <= 1'b1;
          end else if (raw_data) begin
            nd_valid[c] <= (raw.len != '0);
            done[c]     <= dq_load || seg_one[c];
          end else begin
            nd_valid[c]  <= 1'b1;
            seg_left[c]  <= raw.len[31:4];
            seg_one[c]   <= (raw.len[31:4] == DescW'(1));
            seg_odd[c]   <= raw.addr[3];
            seg_first[c] <= raw.addr[3];
            seg_last[c]  <= (raw.kind == SglTypeLast);
          end
        end
      end
    end

    // The descriptor data are written before they are read, so they have no
    // reset.
    always_ff @(posedge clk) begin
      if (dec_here && !dec_sgl) begin
        nd_addr[c] <= prp_page_addr;
        nd_len[c]  <= PageBytes;
      end else if (dec_here && !dec_hold) begin
        nd_addr[c] <= raw.addr;
        nd_len[c]  <= raw.len;
      end
      if (dec_here && dec_sgl && !dq_load) held[c] <= dq_data[DataW-1:QwordW];
    end
  end

endmodule
