// Descriptor prefetch of one SGL walker: reads of the MPTR descriptor and of segments into the ring.
module pln_xfer_sgl_fetch
  import pln_pkg::*;
#(
    parameter  int unsigned RingRows = 8,
    localparam int unsigned RowW     = $clog2(RingRows),
    localparam int unsigned PageNumW = AddrW - 12
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clr,          // channel released or init
    // COMMAND LOAD
    input  logic             load,
    // Only the qword address of the MPTR descriptor is used.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [AddrW-1:0] mptr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             meta_desc,    // read the MPTR descriptor first
    input  logic             stop,
    input  logic             run,          // the walker still needs descriptors
    // NEXT SEGMENT
    input  logic             next_seg,
    // The beat address of a segment and its odd qword are enough.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [     63:0] next_addr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [     27:0] next_descs,   // 16-byte descriptors of the segment
    input  logic             next_odd,     // the segment starts on an odd qword
    output logic             idle,         // no segment left to plan
    // DESCRIPTOR READS
    output logic             lrd_req,
    input  logic             lrd_take,
    output logic [AddrW-1:0] lrd_addr,
    output logic [ LenW-1:0] lrd_bytes,
    input  logic             lrsp_valid,
    input  logic             lrsp_err,
    output logic             quiet,
    output logic             md_beat,      // the beat belongs to the MPTR descriptor
    output logic             md_first,     // the first of its two beats
    output logic             md_two,       // the descriptor spans two beats
    // RING
    output logic             ring_wr,
    output logic [ RowW-1:0] ring_wr_row,
    input  logic             ring_rd_gnt,
    input  logic [ RowW-1:0] rd_row,
    output logic             row_full,
    output logic             row_err
);

  localparam int unsigned PageHalfW = PageNumW / 2;
  localparam int unsigned HighW = 23;  // high bits of a segment's beat count

  // PLANNER
  logic                f_active;
  logic                f_meta;  // the planned beats hold the MPTR descriptor
  logic [PageNumW-1:0] f_page;
  logic [        11:4] f_beat;
  // The segment's beat count is kept as a low part of 0 to 64 and a high
  // part in units of 64. The odd beat is added to the low part, and a borrow
  // from the high part is taken in a cycle of its own.
  logic [         6:0] f_lo;  // 0 to 64
  logic [   HighW-1:0] f_hi;
  logic                f_hi_dec;
  logic                f_small;  // fewer than 8 beats are left
  logic [         7:0] f_lo_diff;
  logic                f_inc;
  logic                f_odd;  // the count still lacks the beat of an odd segment start
  logic                f_carry;
  logic                lr_valid;
  logic [   AddrW-1:0] lr_addr;
  logic [         2:0] lr_beats;
  logic                plan;
  logic                plan_q;  // the planned read updates the counts
  logic [         2:0] p_beats_q;
  logic                seg_end_q;
  logic [         8:0] beat_sum_q;
  logic                span_short;  // fewer than four beats to the page end
  logic [         8:0] beat_sum;
  logic                seg_end;
  logic [         2:0] p_beats;
  logic [      RowW:0] free_rows;
  logic [      RowW:0] rows_used;
  logic [      RowW:0] outstanding;

  // RETURNS
  logic [         1:0] md_left;  // MPTR descriptor beats still to return
  logic [RingRows-1:0] q_full;
  logic [RingRows-1:0] q_err;
  logic [    RowW-1:0] wr_row;

  // PREFETCH PLANNING
  // Reads are cut at four beats, at the page end and at the segment end, and
  // take ring rows when planned so that every returned beat has a row. A read
  // waits until all its rows are free, which keeps reads long.
  assign free_rows = (RowW + 1)'(RingRows) - rows_used;
  assign span_short = (f_beat > 8'd252);
  assign f_small = (f_hi == '0) && (f_lo[6:3] == '0);

  always_comb begin
    p_beats = 3'd4;
    if (span_short) p_beats = 3'd0 - f_beat[6:4];
    if (f_small && (f_lo[2:0] < p_beats)) p_beats = f_lo[2:0];
  end

  // A read is planned in one cycle and taken off the counts in the next, so
  // the wide count and the many flops behind the plan do not share a cycle.
  assign beat_sum = {1'b0, f_beat} + 9'(p_beats);
  assign seg_end = f_small && (f_lo[2:0] == p_beats);
  assign f_lo_diff = {1'b0, f_lo} - 8'(p_beats_q);


  assign plan = f_active && !f_inc && !f_carry && !f_odd && !f_hi_dec && !plan_q && !lr_valid && !stop && run &&
      (f_meta || ((RowW + 1)'(p_beats) <= free_rows));
  assign idle = !f_active && !f_inc && !f_carry && !f_odd && !f_hi_dec && !plan_q;

  assign lrd_req = lr_valid && !stop;
  assign lrd_addr = lr_addr;
  assign lrd_bytes = LenW'({lr_beats, 4'b0000});
  assign quiet = (outstanding == '0) && !lrd_req;

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      f_active    <= 1'b0;
      f_meta      <= 1'b0;
      f_lo        <= '0;
      f_hi        <= '0;
      f_hi_dec    <= 1'b0;
      f_inc       <= 1'b0;
      f_carry     <= 1'b0;
      f_odd       <= 1'b0;
      plan_q      <= 1'b0;
      p_beats_q   <= '0;
      seg_end_q   <= 1'b0;
      beat_sum_q  <= '0;
      lr_valid    <= 1'b0;
      lr_beats    <= '0;
      rows_used   <= '0;
      outstanding <= '0;
    end else if (load) begin
      f_active <= meta_desc;
      f_meta   <= 1'b1;
      f_lo     <= 7'(mptr[3]) + 7'd1;
      f_hi     <= '0;
      f_hi_dec <= 1'b0;
      f_odd    <= 1'b0;
      plan_q   <= 1'b0;
    end else begin
      // An odd segment start adds a beat, a cycle after the segment load.
      if (f_odd) begin
        f_lo  <= f_lo + 1'b1;
        f_odd <= 1'b0;
      end
      if (f_hi_dec) begin
        f_hi     <= f_hi - 1'b1;
        f_hi_dec <= 1'b0;
      end

      plan_q     <= plan;
      p_beats_q  <= p_beats;
      seg_end_q  <= seg_end;
      beat_sum_q <= beat_sum;
      if (plan_q) begin
        lr_valid <= 1'b1;
        lr_beats <= p_beats_q;
        // A borrow takes 64 beats from the high part.
        f_lo <= f_lo_diff[7] ? {1'b0, f_lo_diff[5:0]} : f_lo_diff[6:0];
        if (f_lo_diff[7]) f_hi_dec <= 1'b1;
        if (beat_sum_q[8] && !seg_end_q) f_inc <= 1'b1;
        if (seg_end_q) f_active <= 1'b0;
      end
      if (lrd_req && lrd_take) lr_valid <= 1'b0;

      // The page number steps in two halves, a cycle each.
      if (f_inc) begin
        f_carry <= &f_page[PageHalfW-1:0];
        f_inc   <= 1'b0;
      end
      if (f_carry) f_carry <= 1'b0;

      // next segment
      if (next_seg) begin
        f_active <= 1'b1;
        f_meta   <= 1'b0;
        f_lo     <= 7'(next_descs[5:0]);
        f_hi     <= HighW'(next_descs[27:6]);
        f_odd    <= next_odd;
      end

      rows_used <= rows_used + ((plan_q && !f_meta) ? (RowW + 1)'(p_beats_q) : '0) -
          (RowW + 1)'(ring_rd_gnt);
      outstanding <= outstanding + ((lrd_req && lrd_take) ? (RowW + 1)'(lr_beats) : '0) -
          (RowW + 1)'(lrsp_valid);
    end
  end

  // READ ADDRESS
  // The address registers are written before they are read, so they have no
  // reset, which keeps the reset and the channel clear off their load selects.
  always_ff @(posedge clk) begin
    if (load) begin
      f_page <= mptr[AddrW-1:12];
      f_beat <= mptr[11:4];
    end
    if (plan_q) begin
      lr_addr <= {f_page, f_beat, 4'b0000};
      f_beat  <= beat_sum_q[7:0];
    end
    if (f_inc) f_page[PageHalfW-1:0] <= f_page[PageHalfW-1:0] + 1'b1;
    if (f_carry) f_page[PageNumW-1:PageHalfW] <= f_page[PageNumW-1:PageHalfW] + 1'b1;
    if (next_seg) begin
      f_page <= next_addr[63:12];
      f_beat <= next_addr[11:4];
    end
  end

  // RETURNS
  // The MPTR descriptor is read before any segment, so its beats are the
  // first to return after a load. Segment beats are stored as they arrive and
  // realigned when they are read from the ring.
  assign ring_wr = lrsp_valid && (md_left == '0);
  assign ring_wr_row = wr_row;
  assign md_beat = lrsp_valid && (md_left != '0);
  assign md_first = (md_left == 2'd2);
  assign row_full = q_full[rd_row];
  assign row_err = q_err[rd_row];

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      md_left <= '0;
      md_two  <= 1'b0;
      wr_row  <= '0;
      q_full  <= '0;
      q_err   <= '0;
    end else if (load) begin
      md_left <= meta_desc ? 2'(mptr[3]) + 2'd1 : 2'd0;
      md_two  <= mptr[3];
    end else begin
      if (lrsp_valid && (md_left != '0)) md_left <= md_left - 1'b1;
      if (ring_wr) begin
        wr_row         <= wr_row + 1'b1;
        q_full[wr_row] <= 1'b1;
        q_err[wr_row]  <= lrsp_err;
      end
      if (ring_rd_gnt) q_full[rd_row] <= 1'b0;
    end
  end

endmodule
