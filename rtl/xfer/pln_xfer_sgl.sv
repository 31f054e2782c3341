// SGL walker of one DMA channel: descriptor checks and host segment generation.
module pln_xfer_sgl
  import pln_pkg::*;
#(
    parameter  int unsigned RingRows = 8,
    localparam int unsigned RowW     = $clog2(RingRows),
    localparam int unsigned SegW     = AddrW + LenW + 1,
    localparam int unsigned SkipW    = 17,
    localparam int unsigned PageNumW = AddrW - 12
) (
    input logic clk,
    input logic rst_n,
    input logic clr,  // channel released or init
    // COMMAND LOAD
    input logic load,
    input logic [127:0] sgl1,  // DW6 to DW9
    // MPTR bits below qword alignment are ignored with PSDT 10b.
    input logic [AddrW-1:0] mptr,
    input logic meta_desc,  // MPTR points to a descriptor (PSDT 10b)
    input logic write,  // data moves to the media
    input logic [SkipW-1:0] start_skip,  // buffer bytes skipped before the first one
    input logic [LenW-1:0] prp_bytes,  // bytes of a block in the data stream
    input logic [6:0] meta_bytes,  // bytes of a block in the metadata buffer, 0 if none
    input logic [BlkW-1:0] nblk,  // blocks minus one
    input logic stop,  // issue no more list reads or segments
    // DESCRIPTOR READS
    output logic lrd_req,
    input logic lrd_take,
    output logic [AddrW-1:0] lrd_addr,
    output logic [LenW-1:0] lrd_bytes,
    input logic lrsp_valid,  // beat of this channel
    input logic [DataW-1:0] lrsp_data,
    input logic lrsp_err,
    output logic quiet,  // no descriptor read pending or outstanding
    // RING
    output logic ring_rd_req,
    input logic ring_rd_gnt,
    output logic [RowW-1:0] ring_rd_row,
    input logic [DataW-1:0] ring_rd_q,  // row granted two cycles before
    output logic ring_wr,
    output logic [RowW-1:0] ring_wr_row,
    // SEGMENTS
    output logic seg_valid,
    input logic seg_ready,
    output logic [SegW-1:0] seg_data,  // address, bytes, last of the block
    output logic seg_bucket,  // the segment is dropped, not written to the host
    output logic seg_open,  // pulse: the first segment of a block was queued
    output logic seg_blk,  // pulse: the last segment of a block was queued
    output logic list_fail,  // pulse: the next block cannot be described
    output logic fail_partial,  // with list_fail: the block is completed by filler
    output status_t fail_status
);

  localparam logic [LenW-1:0] PageBytes = LenW'(4096);
  localparam int unsigned PageHalfW = PageNumW / 2;
  localparam int unsigned DescW = 28;  // descriptors of one segment

  localparam logic [3:0] TypeData = 4'h0;
  localparam logic [3:0] TypeBucket = 4'h1;
  localparam logic [3:0] TypeSegment = 4'h2;
  localparam logic [3:0] TypeLast = 4'h3;

  // COMMAND
  logic    [    LenW-1:0] c_prp_bytes;
  logic    [         6:0] c_meta_bytes;
  logic    [    BlkW-1:0] c_nblk;
  logic    [      BlkW:0] c_blocks;
  logic                   c_write;
  logic    [        23:0] c_meta_total;
  logic    [        18:0] c_meta_low;  // blocks x MS[3:2]
  logic    [        18:0] c_meta_high;  // blocks x MS[5:4]

  // DESCRIPTOR FETCH
  logic                   f_idle;
  logic                   md_beat;  // a beat of the MPTR descriptor returns
  logic                   md_first;  // the first of its two beats
  logic                   md_two;
  logic                   md_err;
  logic                   next_seg;  // the segment in d_page, d_off and c_seg_left is read next
  logic                   row_full;
  logic                   row_err;

  // RING READS
  logic    [    RowW-1:0] rd_row;
  logic                   rd_one;  // granted row, data next cycle
  logic                   rd_two;  // granted row, registered data this cycle
  logic                   rd_err_one;
  logic                   rd_err_two;
  logic                   want_row;

  // SEGMENT WALK
  logic    [   DescW-1:0] c_seg_left;  // descriptors of the segment not yet decoded
  logic                   c_odd;  // the segment starts in the high qword of a beat
  logic                   c_first;  // the next row holds only the first qword
  logic                   c_last_seg;
  logic    [        63:0] held;
  logic                   held_err;
  logic                   sgl1_pend;
  logic    [       127:0] sgl1_q;
  logic                   sgl1_data;  // checks of sgl1, made at the load
  logic                   sgl1_seg;
  logic                   sgl1_sub_bad;
  logic                   sgl1_seg_ok;
  logic                   sgl_done;  // no descriptor after the current one

  // DECODE
  logic                   dec;
  // Reserved bytes 12 to 14 of a descriptor are not checked.
  // verilator lint_off UNUSEDSIGNAL
  logic    [       127:0] raw;
  logic    [       127:0] ring_raw;
  // verilator lint_on UNUSEDSIGNAL
  logic                   ring_err;
  logic    [         3:0] ring_type;
  logic                   ring_data;
  logic                   ring_seg;
  logic                   ring_seg_ok;
  logic                   raw_err;
  logic                   sub_bad;
  logic                   seg_ok;
  logic    [         3:0] raw_type;
  logic    [        63:0] raw_addr;
  logic    [        31:0] raw_len;
  logic                   is_data;
  logic                   is_seg;
  status_t                dec_status;
  logic                   dec_fail;

  // CURRENT DATA DESCRIPTOR
  logic                   d_valid;
  logic                   d_bucket;
  logic    [PageNumW-1:0] d_page;
  logic    [        11:0] d_off;
  logic    [    LenW-1:0] d_room;
  logic    [    LenW-1:0] d_lo;
  logic    [        18:0] d_hi;
  logic                   d_small;  // d_hi is zero
  logic                   d_borrow;
  logic                   d_inc;
  logic                   d_carry;
  logic                   d_hold;

  // GENERATOR
  logic                   g_active;
  logic                   g_meta;
  logic                   g_last_blk;
  logic    [    BlkW-1:0] g_blk;
  logic    [    LenW-1:0] g_rem;
  logic    [   SkipW-1:0] s_left;
  logic                   skipping;
  logic                   u_step;  // the counts take off the cut of the last step
  logic    [    LenW-1:0] u_cut;
  logic                   u_last;
  logic                   u_page_end;
  logic                   u_part_end;
  logic                   u_skip;
  logic    [      LenW:0] lo_diff;
  logic                   s_hold;  // g_rem and s_last follow a skip step
  logic                   s_last;  // the next step ends the skip
  logic                   need_fits;
  logic                   lo_in_need;
  logic                   lo_in_room;
  logic                   lo_is_room;
  logic                   need_is_room;
  logic                   lo_is_need;
  logic    [    LenW-1:0] part;
  logic                   d_last_piece;
  logic    [    LenW-1:0] cut;
  logic                   d_page_end;
  logic                   part_end;
  logic                   blk_end;
  logic                   d_go;
  logic                   d_take;
  logic                   emit;

  // METADATA
  logic                   m_ready;
  logic                   m_fail;
  status_t                m_status;
  logic                   m_check;
  logic    [        31:0] m_len;
  logic    [         3:0] m_type;
  logic    [         3:0] m_sub;
  logic    [PageNumW-1:0] m_page;
  logic    [        11:0] m_off;
  logic    [    LenW-1:0] m_room;
  logic    [    LenW-1:0] m_rem;
  logic                   m_inc;
  logic                   m_carry;
  logic                   m_end;
  logic                   m_page_end;
  logic    [    LenW-1:0] m_cut;
  logic                   m_go;

  // FILLER
  logic                   g_open;  // the block has a segment queued
  logic                   g_fill;
  logic    [    LenW-1:0] fill_rem;
  logic                   fill_end;
  logic    [    LenW-1:0] fill_cut;
  logic    [   AddrW-1:0] last_addr;
  logic    [    LenW-1:0] last_len;
  logic                   last_bucket;

  // FAILURE
  logic                   failed;
  logic                   fail_now;
  status_t                fail_now_status;
  logic                   len_fail;
  logic                   meta_fail;

  // COMMAND REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      c_prp_bytes  <= '0;
      c_meta_bytes <= '0;
      c_nblk       <= '0;
      c_blocks     <= '0;
      c_write      <= 1'b0;
      c_meta_low   <= '0;
      c_meta_high  <= '0;
      c_meta_total <= '0;
    end else if (load) begin
      c_prp_bytes  <= prp_bytes;
      c_meta_bytes <= meta_bytes;
      c_nblk       <= nblk;
      c_blocks     <= (BlkW + 1)'(nblk) + 1'b1;
      c_write      <= write;
    end else begin
      // The product is formed in two partial products of two bits of MS and
      // a sum that adds MS[6] as a shifted copy, a cycle each. MS is a
      // multiple of 4, so its low two bits are not used.
      c_meta_low <= 19'(c_blocks) * 19'(c_meta_bytes[3:2]);
      c_meta_high <= 19'(c_blocks) * 19'(c_meta_bytes[5:4]);
      c_meta_total <= {
        22'(c_meta_low) + {1'b0, c_meta_high, 2'b00} +
            (c_meta_bytes[6] ? {1'b0, c_blocks, 4'b0000} : 22'd0),
        2'b00
      };
    end
  end

  // DESCRIPTOR FETCH

  pln_xfer_sgl_fetch #(
      .RingRows(RingRows)
  ) u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .clr        (clr),
      .load       (load),
      .mptr       (mptr),
      .meta_desc  (meta_desc && (meta_bytes != '0)),
      .stop       (stop),
      .run        (g_active && !failed),
      .next_seg   (next_seg),
      .next_addr  ({d_page, d_off}),
      .next_descs (c_seg_left),
      .next_odd   (c_odd),
      .idle       (f_idle),
      .lrd_req    (lrd_req),
      .lrd_take   (lrd_take),
      .lrd_addr   (lrd_addr),
      .lrd_bytes  (lrd_bytes),
      .lrsp_valid (lrsp_valid),
      .lrsp_err   (lrsp_err),
      .quiet      (quiet),
      .md_beat    (md_beat),
      .md_first   (md_first),
      .md_two     (md_two),
      .ring_wr    (ring_wr),
      .ring_wr_row(ring_wr_row),
      .ring_rd_gnt(ring_rd_gnt),
      .rd_row     (rd_row),
      .row_full   (row_full),
      .row_err    (row_err)
  );

  // RING READS
  // A row is read only when the generator needs the next descriptor for data
  // bytes, so a descriptor error always belongs to the block being cut.
  assign want_row = !sgl1_pend && !d_valid && !sgl_done && !failed && g_active && !g_meta &&
      !stop && !rd_one && !rd_two && (c_seg_left != '0);
  assign ring_rd_req = want_row && row_full;
  assign ring_rd_row = rd_row;

  always_ff @(posedge clk) begin
    if (!rst_n || clr || load) begin
      rd_row     <= '0;
      rd_one     <= 1'b0;
      rd_two     <= 1'b0;
      rd_err_one <= 1'b0;
      rd_err_two <= 1'b0;
    end else begin
      rd_one     <= ring_rd_gnt;
      rd_two     <= rd_one;
      rd_err_one <= row_err;
      rd_err_two <= rd_err_one;
      if (ring_rd_gnt) rd_row <= rd_row + 1'b1;
    end
  end

  // DECODE
  // An odd segment puts each descriptor in the high qword of one beat and the
  // low qword of the next, so the high qword of every row is held.
  assign dec = (sgl1_pend && f_idle && g_active && !g_meta && !stop && !failed) ||
      (rd_two && !(c_odd && c_first));
  // SGL1 is checked when it is loaded and only the results are chosen here,
  // which keeps sgl1_pend and its fanout off the decode and the c_seg_left
  // load select.
  assign ring_raw = c_odd ? {ring_rd_q[63:0], held} : ring_rd_q;
  assign ring_err = rd_err_two || (c_odd && held_err);
  assign ring_type = ring_raw[127:124];
  assign ring_data = (ring_type == TypeData) || ((ring_type == TypeBucket) && !c_write);
  assign ring_seg = (ring_type == TypeSegment) || (ring_type == TypeLast);
  assign ring_seg_ok = (c_seg_left == DescW'(1)) && !c_last_seg && (ring_raw[95:64] != '0) &&
      (ring_raw[67:64] == 4'h0);

  assign raw = sgl1_pend ? sgl1_q : ring_raw;
  assign raw_type = raw[127:124];
  assign raw_addr = raw[63:0];
  assign raw_len = raw[95:64];
  assign raw_err = !sgl1_pend && ring_err;
  assign sub_bad = sgl1_pend ? sgl1_sub_bad : (ring_raw[123:120] != 4'h0);
  assign is_data = sgl1_pend ? sgl1_data : ring_data;
  assign is_seg = sgl1_pend ? sgl1_seg : ring_seg;
  assign seg_ok = sgl1_pend ? sgl1_seg_ok : ring_seg_ok;

  always_comb begin
    dec_fail   = 1'b1;
    dec_status = ST_SGL_TYPE_INVALID;
    if (raw_err) dec_status = ST_DATA_XFER_ERROR;
    else if (sub_bad) dec_status = ST_SGL_TYPE_INVALID;
    else if (is_data) dec_fail = 1'b0;
    else if (is_seg && seg_ok) dec_fail = 1'b0;
    else if (is_seg) dec_status = ST_SGL_SEG_INVALID;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      c_seg_left <= '0;
      c_odd      <= 1'b0;
      c_first    <= 1'b0;
      c_last_seg <= 1'b0;
      held_err   <= 1'b0;
      sgl1_pend  <= 1'b0;
      sgl_done   <= 1'b0;
    end else if (load) begin
      c_seg_left <= '0;
      c_odd      <= 1'b0;
      c_first    <= 1'b0;
      c_last_seg <= 1'b0;
      held_err   <= 1'b0;
      sgl1_pend  <= 1'b1;
      sgl_done   <= 1'b0;
    end else begin
      if (rd_two) begin
        held_err <= rd_err_two;
        c_first  <= 1'b0;
      end
      if (dec) begin
        sgl1_pend <= 1'b0;
        if (!sgl1_pend) c_seg_left <= c_seg_left - 1'b1;
        if (!dec_fail && is_data) sgl_done <= sgl1_pend || (c_seg_left == DescW'(1));
        if (!dec_fail && is_seg) begin
          c_seg_left <= raw_len[31:4];
          c_odd      <= raw_addr[3];
          c_first    <= raw_addr[3];
          c_last_seg <= (raw_type == TypeLast);
        end
      end
    end
  end

  // GENERATOR
  // Each step cuts the block part, or a skip step of at most a page, at the
  // page end and at the descriptor end. The compares all work on flops, and
  // the step takes its cut off the counts in the next cycle, so no subtract
  // follows them. The segment queue takes a channel's segments every third
  // cycle at most, which hides the extra cycle. While skipping, g_rem holds
  // the bytes of the next skip step. Descriptor lengths keep their low 13 bits
  // apart, and a borrow into the high bits holds the generator for a cycle.
  assign need_fits = (g_rem <= d_room);
  assign lo_in_need = (d_lo <= g_rem);
  assign lo_in_room = (d_lo <= d_room);
  assign lo_is_room = (d_lo == d_room);
  assign need_is_room = (g_rem == d_room);
  assign lo_is_need = (d_lo == g_rem);
  assign part = need_fits ? g_rem : d_room;
  assign d_last_piece = d_small && (need_fits ? lo_in_need : lo_in_room);
  assign cut = d_last_piece ? d_lo : part;
  assign d_page_end = d_last_piece ? lo_is_room : (!need_fits || need_is_room);
  assign part_end = d_last_piece ? lo_is_need : need_fits;
  assign d_hold = d_inc || d_carry || d_borrow || u_step || s_hold;
  assign lo_diff = {1'b0, d_lo} - {1'b0, u_cut};
  assign d_go = g_active && !failed && !stop && !g_meta && !sgl1_pend && d_valid && !d_hold;
  assign d_take = d_go && (skipping || seg_ready);

  assign m_end = (m_rem <= m_room);
  assign m_page_end = !m_end || (m_rem == m_room);
  assign m_cut = m_end ? m_rem : m_room;
  assign m_go = g_active && !failed && !stop && g_meta && m_ready && !m_inc && !m_carry;

  // A block that fails after its first segment is already reserved, so its
  // remaining bytes are moved from or to the last address used, which lies in
  // the command's own buffer. The block is then failed as a whole.
  assign fill_end = (fill_rem <= last_len);
  assign fill_cut = fill_end ? fill_rem : last_len;

  always_comb begin
    if (g_fill) begin
      blk_end    = fill_end;
      seg_data   = {last_addr, fill_cut, fill_end};
      seg_bucket = last_bucket;
    end else if (g_meta) begin
      blk_end    = m_end;
      seg_data   = {m_page, m_off, m_cut, m_end};
      seg_bucket = 1'b0;
    end else begin
      blk_end    = part_end && (c_meta_bytes == '0);
      seg_data   = {d_page, d_off, cut, blk_end};
      seg_bucket = d_bucket;
    end
  end

  assign seg_valid = (d_go && !skipping) || m_go || (g_fill && !stop);
  assign emit = seg_valid && seg_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      g_active   <= 1'b0;
      g_meta     <= 1'b0;
      g_last_blk <= 1'b0;
      g_blk      <= '0;
      g_rem      <= '0;
      s_left     <= '0;
      skipping   <= 1'b0;
      u_step     <= 1'b0;
      u_cut      <= '0;
      u_last     <= 1'b0;
      u_page_end <= 1'b0;
      u_part_end <= 1'b0;
      u_skip     <= 1'b0;
      s_hold     <= 1'b0;
      s_last     <= 1'b0;
      d_valid    <= 1'b0;
      d_bucket   <= 1'b0;
      d_small    <= 1'b1;
      d_borrow   <= 1'b0;
      d_inc      <= 1'b0;
      d_carry    <= 1'b0;
      seg_blk    <= 1'b0;
      seg_open   <= 1'b0;
      next_seg   <= 1'b0;
      g_open     <= 1'b0;
      g_fill     <= 1'b0;
      fill_rem   <= '0;
    end else if (load) begin
      g_active   <= 1'b1;
      g_open     <= 1'b0;
      g_fill     <= 1'b0;
      seg_open   <= 1'b0;
      g_meta     <= 1'b0;
      g_last_blk <= (nblk == '0);
      g_blk      <= '0;
      g_rem      <= prp_bytes;
      s_left     <= start_skip;
      skipping   <= (start_skip != '0);
      u_step     <= 1'b0;
      s_hold     <= 1'b1;
      d_valid    <= 1'b0;
      d_borrow   <= 1'b0;
      d_inc      <= 1'b0;
      d_carry    <= 1'b0;
      seg_blk    <= 1'b0;
    end else begin
      seg_blk  <= emit && blk_end;
      seg_open <= emit && !g_open;

      // failure and filler
      // The filler starts a cycle after the failure, from the registered
      // pulse, which keeps the failure decode off fill_rem. The counts stay
      // still in between, because the generator has stopped.
      if (fail_now && !g_open) g_active <= 1'b0;
      if (list_fail && fail_partial) begin
        g_fill   <= 1'b1;
        fill_rem <= g_meta ? m_rem : g_rem + LenW'(c_meta_bytes);
      end
      if (g_fill && emit) begin
        fill_rem <= fill_rem - fill_cut;
        if (fill_end) begin
          g_fill   <= 1'b0;
          g_active <= 1'b0;
        end
      end

      // descriptor load
      // A segment pointer also passes through the data descriptor registers,
      // which are free while a descriptor is decoded, and reaches the
      // prefetch a cycle later.
      next_seg <= dec && !dec_fail && is_seg;
      if (dec && !dec_fail && is_data) begin
        d_valid  <= (raw_len != '0);
        d_bucket <= (raw_type == TypeBucket);
        d_small  <= (raw_len[31:LenW] == '0);
      end

      // The page number steps in two halves, a cycle each.
      if (d_inc) begin
        d_carry <= &d_page[PageHalfW-1:0];
        d_inc   <= 1'b0;
      end
      if (d_carry) d_carry <= 1'b0;
      // counts of the last step
      if (u_step) begin
        u_step <= 1'b0;
        if (u_page_end && !u_last) d_inc <= 1'b1;
        if (!u_last && lo_diff[LenW]) d_borrow <= 1'b1;
        if (u_skip) begin
          s_left <= s_left - SkipW'(u_cut);
          s_hold <= 1'b1;
          if (!skipping) g_rem <= c_prp_bytes;
        end else begin
          g_rem <= u_part_end ? c_prp_bytes : g_rem - u_cut;
        end
      end
      if (s_hold) begin
        s_hold <= 1'b0;
        s_last <= (s_left <= SkipW'(4096));
        if (skipping) g_rem <= (s_left[SkipW-1:12] != '0) ? PageBytes : LenW'(s_left[11:0]);
      end

      if (d_borrow) begin
        d_small  <= (d_hi == 19'd1);
        d_borrow <= 1'b0;
      end

      // data part or skip
      if (d_take) begin
        u_step     <= 1'b1;
        u_cut      <= cut;
        u_last     <= d_last_piece;
        u_page_end <= d_page_end;
        u_part_end <= part_end;
        u_skip     <= skipping;
        if (d_last_piece) d_valid <= 1'b0;
        if (skipping && part_end && s_last) skipping <= 1'b0;
        if (!skipping && part_end && (c_meta_bytes != '0)) g_meta <= 1'b1;
      end

      // metadata part
      if (m_go && seg_ready) g_meta <= !m_end;

      // block end
      if (emit) g_open <= !blk_end;
      if (emit && blk_end && !g_fill) begin
        g_blk      <= g_blk + 1'b1;
        g_last_blk <= ((g_blk + 1'b1) == c_nblk);
        if (g_last_blk) g_active <= 1'b0;
      end
    end
  end

  // DESCRIPTOR DATA
  // These registers are written before they are read, so they have no reset,
  // which keeps the reset and the channel clear off their load selects.
  always_ff @(posedge clk) begin
    if (load) begin
      sgl1_q       <= sgl1;
      sgl1_data    <= (sgl1[127:124] == TypeData) || ((sgl1[127:124] == TypeBucket) && !write);
      sgl1_seg     <= (sgl1[127:124] == TypeSegment) || (sgl1[127:124] == TypeLast);
      sgl1_sub_bad <= (sgl1[123:120] != 4'h0);
      sgl1_seg_ok  <= (sgl1[95:64] != '0) && (sgl1[67:64] == 4'h0);
    end
    if (rd_two) held <= ring_rd_q[127:64];
    if (emit && !g_fill) begin
      last_addr   <= seg_data[SegW-1-:AddrW];
      last_len    <= seg_data[LenW:1];
      last_bucket <= seg_bucket;
    end

    // descriptor load, page steps and the counts of the last step
    if (dec && !dec_fail) begin
      d_page <= raw_addr[63:12];
      d_off  <= raw_addr[11:0];
    end
    if (dec && !dec_fail && is_data) begin
      d_room <= PageBytes - LenW'(raw_addr[11:0]);
      d_lo   <= raw_len[LenW-1:0];
      d_hi   <= raw_len[31:LenW];
    end
    if (d_inc) d_page[PageHalfW-1:0] <= d_page[PageHalfW-1:0] + 1'b1;
    if (d_carry) d_page[PageNumW-1:PageHalfW] <= d_page[PageNumW-1:PageHalfW] + 1'b1;
    if (u_step) begin
      d_off  <= u_page_end ? '0 : d_off + u_cut[11:0];
      d_room <= u_page_end ? PageBytes : d_room - u_cut;
      d_lo   <= lo_diff[LenW-1:0];
    end
    if (d_borrow) d_hi <= d_hi - 1'b1;
  end

  // METADATA BUFFER
  // With PSDT 01b MPTR is the buffer itself. With PSDT 10b the descriptor is
  // captured from its beats and checked before the first metadata segment.
  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      m_ready  <= 1'b0;
      m_fail   <= 1'b0;
      m_status <= ST_SUCCESS;
      m_check  <= 1'b0;
      m_len    <= '0;
      m_type   <= '0;
      m_sub    <= '0;
      md_err   <= 1'b0;
      m_page   <= '0;
      m_off    <= '0;
      m_room   <= '0;
      m_rem    <= '0;
      m_inc    <= 1'b0;
      m_carry  <= 1'b0;
    end else if (load) begin
      m_ready  <= !(meta_desc && (meta_bytes != '0));
      m_fail   <= 1'b0;
      m_status <= ST_SUCCESS;
      m_check  <= 1'b0;
      md_err   <= 1'b0;
      m_page   <= mptr[AddrW-1:12];
      m_off    <= mptr[11:0];
      m_room   <= PageBytes - LenW'(mptr[11:0]);
      m_rem    <= LenW'(meta_bytes);
      m_inc    <= 1'b0;
      m_carry  <= 1'b0;
    end else begin
      m_check <= 1'b0;

      // descriptor beats
      if (md_beat) begin
        if (lrsp_err) md_err <= 1'b1;
        if (md_first) begin
          m_page <= lrsp_data[127:76];
          m_off  <= lrsp_data[75:64];
        end else if (md_two) begin
          m_len   <= lrsp_data[31:0];
          m_type  <= lrsp_data[63:60];
          m_sub   <= lrsp_data[59:56];
          m_check <= 1'b1;
        end else begin
          m_page  <= lrsp_data[63:12];
          m_off   <= lrsp_data[11:0];
          m_len   <= lrsp_data[95:64];
          m_type  <= lrsp_data[127:124];
          m_sub   <= lrsp_data[123:120];
          m_check <= 1'b1;
        end
      end

      // descriptor checks
      if (m_check) begin
        m_room <= PageBytes - LenW'(m_off);
        if (md_err) begin
          m_fail   <= 1'b1;
          m_status <= ST_DATA_XFER_ERROR;
        end else if ((m_type != TypeData) || (m_sub != 4'h0)) begin
          m_fail   <= 1'b1;
          m_status <= ST_SGL_TYPE_INVALID;
        end else if (m_len < 32'(c_meta_total)) begin
          m_fail   <= 1'b1;
          m_status <= ST_SGL_META_LEN_INVALID;
        end else begin
          m_ready <= 1'b1;
        end
      end

      // The page number steps in two halves, a cycle each.
      if (m_inc) begin
        m_page[PageHalfW-1:0] <= m_page[PageHalfW-1:0] + 1'b1;
        m_carry               <= &m_page[PageHalfW-1:0];
        m_inc                 <= 1'b0;
      end
      if (m_carry) begin
        m_page[PageNumW-1:PageHalfW] <= m_page[PageNumW-1:PageHalfW] + 1'b1;
        m_carry                      <= 1'b0;
      end

      if (m_go && seg_ready) begin
        m_off  <= m_end ? m_off + m_rem[11:0] : '0;
        m_room <= m_page_end ? PageBytes : m_room - m_rem;
        m_rem  <= m_end ? LenW'(c_meta_bytes) : m_rem - m_room;
        if (m_page_end) m_inc <= 1'b1;
      end
    end
  end

  // FAILURE
  // Errors are charged only when the generator needs the bytes, so the block
  // being cut is the first one that cannot be described.
  assign len_fail  = !d_valid && sgl_done && !sgl1_pend && !g_meta && !rd_one && !rd_two;
  assign meta_fail = g_meta && !m_ready && m_fail;

  always_comb begin
    fail_now_status = ST_SGL_DATA_LEN_INVALID;
    if (dec && dec_fail) fail_now_status = dec_status;
    else if (meta_fail) fail_now_status = m_status;
  end

  assign fail_now = g_active && !failed && !stop &&
      ((dec && dec_fail) || (!u_step && (len_fail || meta_fail)));

  always_ff @(posedge clk) begin
    if (!rst_n || clr || load) begin
      failed       <= 1'b0;
      list_fail    <= 1'b0;
      fail_partial <= 1'b0;
      fail_status  <= ST_SUCCESS;
    end else begin
      list_fail <= fail_now;
      if (fail_now) begin
        failed       <= 1'b1;
        fail_partial <= g_open;
        fail_status  <= fail_now_status;
      end
    end
  end

endmodule
