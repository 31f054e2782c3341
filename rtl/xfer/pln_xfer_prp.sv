// PRP walker of one DMA channel: list prefetch into the shared ring and host segment generation.
module pln_xfer_prp
  import pln_pkg::*;
#(
    parameter  int unsigned RingRows = 8,
    localparam int unsigned RowW     = $clog2(RingRows),
    localparam int unsigned SegW     = AddrW + LenW + 1,
    localparam int unsigned EntW     = 20,
    localparam int unsigned PageNumW = AddrW - 12
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clr,           // channel released or init
    // COMMAND LOAD
    input  logic             load,
    // Address bits below dword (PRP1, MPTR) and qword (PRP2) alignment are ignored.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [AddrW-1:0] prp1,
    input  logic [AddrW-1:0] prp2,
    input  logic [AddrW-1:0] mptr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [ EntW-1:0] entries,       // PRP entries after PRP1
    input  logic [ LenW-1:0] prp_bytes,     // bytes of a block in the PRP stream
    input  logic [      6:0] meta_bytes,    // bytes of a block in the metadata buffer, 0 if none
    input  logic [ BlkW-1:0] nblk,          // blocks minus one
    input  logic             stop,          // issue no more list reads or segments
    input  logic [     16:0] start_skip,    // data bytes passed over before the first segment
    // LIST READS
    output logic             lrd_req,
    input  logic             lrd_take,
    output logic [AddrW-1:0] lrd_addr,
    output logic [ LenW-1:0] lrd_bytes,
    input  logic             lrsp_valid,    // beat of this channel
    input  logic [AddrW-1:0] lrsp_chain,    // high qword of the beat
    input  logic             lrsp_err,
    output logic             quiet,         // no list read pending or outstanding
    // RING
    output logic             ring_rd_req,
    input  logic             ring_rd_gnt,
    output logic [ RowW-1:0] ring_rd_row,
    // List entries carry no page offset.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [DataW-1:0] ring_rd_data,  // row granted the cycle before
    // verilator lint_on UNUSEDSIGNAL
    output logic             ring_wr,
    output logic [ RowW-1:0] ring_wr_row,
    output logic [      1:0] ring_wr_qw,    // qwords of the beat that hold entries
    // SEGMENTS
    output logic             seg_valid,
    input  logic             seg_ready,
    output logic [ SegW-1:0] seg_data,      // address, bytes, last of the block
    output logic             seg_blk,       // pulse: the last segment of a block was queued
    output logic             list_fail      // pulse: the next page is lost to a list read error
);

  localparam int unsigned RingQw = 2 * RingRows;
  localparam int unsigned QwW = RowW + 1;
  localparam logic [LenW-1:0] PageBytes = LenW'(4096);
  localparam int unsigned PageHalfW = PageNumW / 2;

  // GENERATOR STATE
  logic                g_active;
  logic                g_meta;
  logic                g_page_ok;
  logic [    BlkW-1:0] g_blk;
  logic [    LenW-1:0] g_rem;
  logic [PageNumW-1:0] g_page;
  logic [        11:0] g_off;
  logic [PageNumW-1:0] m_page;
  logic [        11:0] m_off;
  logic                m_inc;
  logic                m_carry;  // the low half of m_page wrapped
  logic [    LenW-1:0] g_room;  // bytes to the end of the data page
  logic [    LenW-1:0] m_room;  // bytes to the end of the metadata page
  logic                failed;
  logic [        16:0] g_skip;  // bytes still to pass over
  logic                skip_now;
  logic                skip_page;  // the skip passes the rest of the current page

  // COMMAND
  logic [    EntW-1:0] c_entries;
  logic [    LenW-1:0] c_prp_bytes;
  logic [         6:0] c_meta_bytes;
  logic [    BlkW-1:0] c_nblk;
  logic [PageNumW-1:0] c_prp2_page;
  logic                c_list;

  // NEXT PAGE
  logic                np_valid;
  logic [PageNumW-1:0] np_page;
  logic [    EntW-1:0] pg_cnt;
  logic                need_np;
  logic                np_direct;
  logic                np_take;

  // RING
  logic [  RingQw-1:0] q_full;
  logic [  RingQw-1:0] q_entry;
  logic [    RowW-1:0] wr_row;
  logic [     QwW-1:0] rd_q;
  logic [      RowW:0] rows_used;
  logic [      RowW:0] outstanding;
  logic                rd_busy;
  logic                lerr;
  // List entries carry no page offset and the chain pointer is qword aligned.
  // verilator lint_off UNUSEDSIGNAL
  logic [   AddrW-1:0] chain_addr;
  // verilator lint_on UNUSEDSIGNAL
  logic                ram_rd;
  logic                head_full;
  logic                head_entry;
  logic                head_skip;
  logic                head_done;
  logic                row_free;

  // PREFETCH PLANNER
  typedef enum logic [1:0] {
    PG_IDLE,
    PG_CALC,
    PG_RUN,
    PG_WAIT
  } page_state_e;

  page_state_e                pg_state;
  logic        [PageNumW-1:0] f_page;
  logic        [        11:3] f_off;  // qword aligned
  logic        [    EntW-1:0] f_left;  // entries from f_off on
  logic        [        11:4] f_beat;
  logic                       pg_chain;
  logic        [         8:0] pg_end;  // first beat past the entries of this list page
  logic        [      EntW:0] pg_sum;
  logic        [      EntW:0] p_sum;
  logic                       lr_valid;
  logic        [   AddrW-1:0] lr_addr;
  logic        [         2:0] lr_beats;
  logic                       plan;
  logic        [         8:0] p_span;
  logic        [         2:0] p_beats;
  logic                       p_reach;
  logic        [      RowW:0] free_rows;

  // RETURN TRACKING
  logic        [        11:0] r_off;
  logic        [    EntW-1:0] r_left;
  logic                       r_skip_low;
  logic                       lo_entry;
  logic                       hi_entry;
  logic                       hi_chain;
  logic                       left_zero;
  logic                       left_one;
  logic                       left_two;
  logic        [    EntW-1:0] left_less1;
  logic        [    EntW-1:0] left_less2;
  logic        [    EntW-1:0] r_left_next;

  // SEGMENT EMIT
  logic        [    LenW-1:0] cut;
  logic                       d_end;
  logic                       d_page_end;
  logic                       m_end;
  logic                       m_page_end;
  logic        [    LenW-1:0] m_rem;
  logic                       part_end;
  logic                       blk_end;
  logic                       emit;
  logic        [   AddrW-1:0] emit_addr;
  logic                       fail_now;

  // The data and metadata parts are cut side by side and only the results
  // are selected, which keeps the mode select off the compare and subtract.
  assign d_end = (g_rem <= g_room);
  assign d_page_end = !d_end || (g_rem == g_room);
  assign m_end = (m_rem <= m_room);
  assign m_page_end = !m_end || (m_rem == m_room);
  assign part_end = g_meta ? m_end : d_end;
  assign cut = g_meta ? (m_end ? m_rem : m_room) : (d_end ? g_rem : g_room);
  assign blk_end = part_end && (g_meta || (c_meta_bytes == '0));
  assign seg_valid = g_active && !stop && (g_skip == '0) &&
      (g_meta ? !(m_inc || m_carry) : g_page_ok);
  assign skip_now = g_active && !stop && (g_skip != '0) && g_page_ok;
  assign skip_page = (g_skip >= 17'(g_room));
  assign emit = seg_valid && seg_ready;
  assign emit_addr = g_meta ? {m_page, m_off} : {g_page, g_off};
  assign np_take = g_active && !g_meta && !g_page_ok && np_valid;

  assign seg_data = {emit_addr, cut, blk_end};

  // GENERATOR
  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      g_active  <= 1'b0;
      g_meta    <= 1'b0;
      g_page_ok <= 1'b0;
      g_blk     <= '0;
      g_rem     <= '0;
      m_rem     <= '0;
      g_page    <= '0;
      g_off     <= '0;
      m_page    <= '0;
      m_carry   <= 1'b0;
      m_off     <= '0;
      m_inc     <= 1'b0;
      g_room    <= '0;
      m_room    <= '0;
      seg_blk   <= 1'b0;
      g_skip    <= '0;
    end else if (load) begin
      g_active  <= 1'b1;
      g_meta    <= 1'b0;
      g_page_ok <= 1'b1;
      g_blk     <= '0;
      g_rem     <= prp_bytes;
      m_rem     <= LenW'(meta_bytes);
      g_page    <= prp1[AddrW-1:12];
      g_off     <= {prp1[11:2], 2'b00};
      m_page    <= mptr[AddrW-1:12];
      m_carry   <= 1'b0;
      m_off     <= {mptr[11:2], 2'b00};
      m_inc     <= 1'b0;
      g_room    <= PageBytes - LenW'({prp1[11:2], 2'b00});
      m_room    <= PageBytes - LenW'({mptr[11:2], 2'b00});
      seg_blk   <= 1'b0;
      g_skip    <= start_skip;
    end else begin
      seg_blk <= emit && blk_end;
      // The metadata page steps in two halves, a cycle each.
      if (m_inc) begin
        m_page[PageHalfW-1:0] <= m_page[PageHalfW-1:0] + 1'b1;
        m_carry               <= &m_page[PageHalfW-1:0];
        m_inc                 <= 1'b0;
      end
      if (m_carry) begin
        m_page[PageNumW-1:PageHalfW] <= m_page[PageNumW-1:PageHalfW] + 1'b1;
        m_carry                      <= 1'b0;
      end
      if (np_take) begin
        g_page    <= np_page;
        g_off     <= '0;
        g_room    <= PageBytes;
        g_page_ok <= 1'b1;
      end
      if (fail_now) g_active <= 1'b0;

      // The skip walks the data pages like a segment would, without emitting.
      if (skip_now) begin
        if (skip_page) begin
          g_skip    <= g_skip - 17'(g_room);
          g_off     <= '0;
          g_page_ok <= 1'b0;
        end else begin
          g_skip <= '0;
          g_off  <= g_off + g_skip[11:0];
          g_room <= g_room - LenW'(g_skip);
        end
      end

      if (emit) begin
        if (g_meta) begin
          m_off  <= m_end ? m_off + m_rem[11:0] : '0;
          m_room <= m_page_end ? PageBytes : m_room - m_rem;
          m_rem  <= m_end ? LenW'(c_meta_bytes) : m_rem - m_room;
          if (m_page_end) m_inc <= 1'b1;
        end else begin
          g_off  <= d_end ? g_off + g_rem[11:0] : '0;
          g_room <= d_page_end ? PageBytes : g_room - g_rem;
          g_rem  <= d_end ? c_prp_bytes : g_rem - g_room;
          if (d_page_end) g_page_ok <= 1'b0;
        end
        if (part_end) g_meta <= !blk_end;
        if (blk_end) begin
          g_blk <= g_blk + 1'b1;
          if (g_blk == c_nblk) g_active <= 1'b0;
        end
      end
    end
  end

  // COMMAND REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      c_entries    <= '0;
      c_prp_bytes  <= '0;
      c_meta_bytes <= '0;
      c_nblk       <= '0;
      c_prp2_page  <= '0;
      c_list       <= 1'b0;
    end else if (load) begin
      c_entries    <= entries;
      c_prp_bytes  <= prp_bytes;
      c_meta_bytes <= meta_bytes;
      c_nblk       <= nblk;
      c_prp2_page  <= prp2[AddrW-1:12];
      c_list       <= (entries > EntW'(1));
    end
  end

  // NEXT PAGE
  assign need_np = !np_valid && (pg_cnt != c_entries) && !rd_busy;
  assign np_direct = need_np && !c_list;
  assign head_full = q_full[rd_q];
  assign head_entry = q_entry[rd_q];
  assign head_skip = head_full && !head_entry && !rd_busy;
  assign ram_rd = c_list && need_np && head_full && head_entry;
  assign head_done = head_skip || rd_busy;
  assign row_free = head_done && rd_q[0];
  assign fail_now = g_active && !g_meta && !g_page_ok && !np_valid && c_list && !rd_busy &&
      !head_full && lerr && (outstanding == '0) && !failed;

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      np_valid  <= 1'b0;
      np_page   <= '0;
      pg_cnt    <= '0;
      rd_busy   <= 1'b0;
      rd_q      <= '0;
      failed    <= 1'b0;
      list_fail <= 1'b0;
    end else begin
      list_fail <= fail_now;
      if (fail_now) failed <= 1'b1;
      rd_busy <= ram_rd && ring_rd_gnt;
      if (np_take) np_valid <= 1'b0;
      if (np_direct) begin
        np_valid <= 1'b1;
        np_page  <= c_prp2_page;
        pg_cnt   <= pg_cnt + 1'b1;
      end
      if (rd_busy) begin
        np_valid <= 1'b1;
        np_page  <= rd_q[0] ? ring_rd_data[DataW-1:64+12] : ring_rd_data[63:12];
        pg_cnt   <= pg_cnt + 1'b1;
      end
      if (head_done) rd_q <= rd_q + 1'b1;
    end
  end

  // RING ACCESS
  assign ring_rd_req = ram_rd;
  assign ring_rd_row = rd_q[QwW-1:1];
  assign ring_wr = lrsp_valid && !lrsp_err;
  assign ring_wr_row = wr_row;
  assign ring_wr_qw = {hi_entry, lo_entry};

  // RETURN CLASSIFICATION
  // The high qword at offset 4088 is the next list pointer whenever more
  // than one entry is still to come. The compares use small constants on
  // r_left and both decrements run beside them, so only a select follows.
  assign left_zero = (r_left == '0);
  assign left_one = (r_left == EntW'(1));
  assign left_two = (r_left == EntW'(2));
  assign left_less1 = r_left - EntW'(1);
  assign left_less2 = r_left - EntW'(2);
  assign lo_entry = !r_skip_low && !left_zero;
  assign hi_chain = (r_off[11:4] == 8'hFF) &&
      (lo_entry ? !(left_one || left_two) : !(left_zero || left_one));
  assign hi_entry = !hi_chain && (lo_entry ? !left_one : !left_zero);
  assign chain_addr = lrsp_chain;

  always_comb begin
    r_left_next = r_left;
    if (lo_entry && hi_entry) r_left_next = left_less2;
    else if (lo_entry || hi_entry) r_left_next = left_less1;
  end

  // PREFETCH PLANNING
  // A list page is planned once. Its entries end at qword f_off + f_left, or
  // at the page end, with the last qword a chain pointer, when f_off + f_left
  // passes 512. Reads then step through the page in beats.
  assign free_rows = (RowW + 1)'(RingRows) - rows_used;
  assign p_sum     = (EntW + 1)'(f_off) + (EntW + 1)'(f_left);
  assign p_span    = pg_end - {1'b0, f_beat};

  always_comb begin
    p_beats = 3'd4;
    if (p_span < 9'd4) p_beats = p_span[2:0];
    if ((RowW + 1)'(p_beats) > free_rows) p_beats = free_rows[2:0];
  end

  assign p_reach = (p_span == 9'(p_beats));
  assign plan = (pg_state == PG_RUN) && !lr_valid && !lerr && !stop && (free_rows != '0);

  assign lrd_req = lr_valid && !stop;
  assign lrd_addr = lr_addr;
  assign lrd_bytes = LenW'({lr_beats, 4'b0000});
  assign quiet = (outstanding == '0) && !lrd_req;

  always_ff @(posedge clk) begin
    if (!rst_n || clr) begin
      pg_state    <= PG_IDLE;
      f_page      <= '0;
      f_off       <= '0;
      f_left      <= '0;
      f_beat      <= '0;
      pg_chain    <= 1'b0;
      pg_end      <= '0;
      pg_sum      <= '0;
      lr_valid    <= 1'b0;
      lr_addr     <= '0;
      lr_beats    <= '0;
      r_off       <= '0;
      r_left      <= '0;
      r_skip_low  <= 1'b0;
      lerr        <= 1'b0;
      q_full      <= '0;
      q_entry     <= '0;
      wr_row      <= '0;
      rows_used   <= '0;
      outstanding <= '0;
    end else if (load) begin
      pg_state   <= (entries > EntW'(1)) ? PG_CALC : PG_IDLE;
      f_page     <= prp2[AddrW-1:12];
      f_off      <= prp2[11:3];
      f_left     <= entries;
      r_off      <= {prp2[11:4], 4'b0000};
      r_left     <= entries;
      r_skip_low <= prp2[3];
    end else begin
      // list page plan
      if (pg_state == PG_CALC) begin
        pg_state <= PG_RUN;
        f_beat   <= f_off[11:4];
        pg_sum   <= p_sum;
        pg_chain <= (p_sum > (EntW + 1)'(512));
        pg_end   <= (p_sum > (EntW + 1)'(512)) ? 9'd256 : 9'(p_sum[9:1] + 9'(p_sum[0]));
      end

      // one read planned ahead of its issue
      if (plan) begin
        lr_valid <= 1'b1;
        lr_addr  <= {f_page, f_beat, 4'b0000};
        lr_beats <= p_beats;
        f_beat   <= f_beat + 8'(p_beats);
        if (p_reach) pg_state <= pg_chain ? PG_WAIT : PG_IDLE;
      end
      if (lrd_req && lrd_take) lr_valid <= 1'b0;

      rows_used <= rows_used + (plan ? (RowW + 1)'(p_beats) : '0) - (RowW + 1)'(row_free);
      outstanding <= outstanding + ((lrd_req && lrd_take) ? (RowW + 1)'(lr_beats) : '0) -
          (RowW + 1)'(lrsp_valid);

      // returned beats
      if (lrsp_valid) begin
        wr_row <= wr_row + 1'b1;
        if (lrsp_err) begin
          lerr <= 1'b1;
        end else begin
          q_full[{wr_row, 1'b0}]  <= 1'b1;
          q_full[{wr_row, 1'b1}]  <= 1'b1;
          q_entry[{wr_row, 1'b0}] <= lo_entry;
          q_entry[{wr_row, 1'b1}] <= hi_entry;
          r_left                  <= r_left_next;
        end
        if (!lrsp_err && hi_chain) begin
          pg_state   <= PG_CALC;
          f_page     <= chain_addr[AddrW-1:12];
          f_off      <= chain_addr[11:3];
          f_left     <= EntW'(pg_sum - (EntW + 1)'(511));
          r_off      <= {chain_addr[11:4], 4'b0000};
          r_skip_low <= chain_addr[3];
        end else begin
          r_off      <= r_off + 12'd16;
          r_skip_low <= 1'b0;
        end
      end
      if (head_done) q_full[rd_q] <= 1'b0;
    end
  end

endmodule
