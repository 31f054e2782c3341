// List side of the walk engine: list read planner, list returns into the ring and the MPTR descriptor.
module pln_xfer_walk_list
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
    // The list address is qword aligned.
    // verilator lint_off UNUSEDSIGNAL
    input logic [AddrW-1:0] ld_prp2,
    // verilator lint_on UNUSEDSIGNAL
    // Only the beat address of the MPTR descriptor is read.
    // verilator lint_off UNUSEDSIGNAL
    input logic [AddrW-1:0] ld_mptr,
    // verilator lint_on UNUSEDSIGNAL
    input logic [1:0] ld_psdt,
    input logic [EntW-1:0] ld_entries,
    input logic [6:0] ld_meta_bytes,
    // GENERATOR ROWS
    input logic [NumChan-1:0] sgl,
    input logic [NumChan-1:0][BlkW-1:0] blk_left,  // blocks after the current one
    input logic [NumChan-1:0][6:0] meta_bytes,
    input logic [NumChan-1:0] stop,
    input logic [NumChan-1:0] run,  // active and not failed
    // LIST READS
    output logic [NumChan-1:0] lrd_req,
    input logic [NumChan-1:0] lrd_take,
    output logic [NumChan-1:0][AddrW-1:0] lrd_addr,
    output logic [NumChan-1:0][LenW-1:0] lrd_bytes,
    input logic [NumChan-1:0] rsp_valid,
    input logic [ChanW-1:0] rsp_chan,
    input logic [DataW-1:0] rsp_data,
    input logic rsp_err,
    output logic [NumChan-1:0] quiet,  // no list read pending or outstanding
    // RING
    output logic ring_wr_en,
    output logic [DataW-1:0] ring_wr_data,
    output logic [ChanW+RowW-1:0] ring_wr_addr,
    output logic [1:0] ring_wr_sel,  // qwords written
    output logic [NumChan-1:0][RingQw-1:0] q_full,
    output logic [NumChan-1:0][RingQw-1:0] q_tag,  // PRP: the qword is an entry, SGL: the beat failed
    input logic [NumChan-1:0][RingQw-1:0] q_used,  // qwords read or passed over
    input logic [NumChan-1:0] row_free,
    output logic [NumChan-1:0] prp_list,  // PRP2 points to a list
    output logic [NumChan-1:0] list_lost,  // a list beat failed and none is outstanding
    // NEXT DESCRIPTOR
    input logic [NumChan-1:0] nd_valid,
    input logic [NumChan-1:0] nd_seg,
    input logic [NumChan-1:0] nd_err,
    // A segment is read from its beat address, in beats of 16 bytes.
    // verilator lint_off UNUSEDSIGNAL
    input logic [NumChan-1:0][AddrW-1:0] nd_addr,
    input logic [NumChan-1:0][31:0] nd_len,
    // verilator lint_on UNUSEDSIGNAL
    output logic [NumChan-1:0] seg_take,
    // METADATA DESCRIPTOR
    output logic md_load,  // its address beat returns
    output logic [ChanW-1:0] md_chan,
    output logic [AddrW-1:0] md_addr,
    output logic [NumChan-1:0] meta_ready,
    output logic [NumChan-1:0] meta_fail,
    output status_t [NumChan-1:0] meta_status
);

  localparam int unsigned PageNumW = AddrW - 12;
  localparam int unsigned LeftW = 29;  // beats of one SGL segment, odd start included

  localparam int unsigned QwordW = 64;
  localparam int unsigned BeatsPage = 256;
  localparam int unsigned QwordsPage = 512;
  localparam int unsigned MaxBeats = 4;  // beats of one list read
  localparam logic [7:0] LastBeat = 8'(BeatsPage - 1);
  localparam logic [1:0] PsdtMetaDesc = 2'b10;

  typedef enum logic [1:0] {
    PL_IDLE,
    PL_CALC,
    PL_RUN,
    PL_WAIT
  } plan_state_e;

  // PLANNER ROWS
  plan_state_e [NumChan-1:0] pl_state;
  logic [NumChan-1:0] pl_md;  // the run reads the MPTR descriptor
  logic [NumChan-1:0] pl_inc;  // the page steps before the next read
  logic [NumChan-1:0] pl_chain;  // the PRP list page ends in a chain pointer
  logic [NumChan-1:0][PageNumW-1:0] pl_page;
  logic [NumChan-1:0][7:0] pl_beat;
  logic [NumChan-1:0] pl_q;  // the PRP list starts in a high qword
  logic [NumChan-1:0][LeftW-1:0] pl_left;
  logic [NumChan-1:0] lr_valid;
  logic [NumChan-1:0][7:0] lr_beat;
  logic [NumChan-1:0][2:0] lr_beats;
  logic [NumChan-1:0][RowW:0] rows_used;
  logic [NumChan-1:0][RowW:0] outstanding;

  // RETURN ROWS
  logic [NumChan-1:0][7:0] r_beat;
  logic [NumChan-1:0][EntW-1:0] r_left;
  logic [NumChan-1:0] r_skip_low;
  logic [NumChan-1:0] lerr;
  logic [NumChan-1:0][RowW-1:0] wr_row;
  logic [NumChan-1:0] md_mode;
  logic [NumChan-1:0][1:0] md_left;
  logic [NumChan-1:0] md_two;
  logic [NumChan-1:0] md_err;
  logic [NumChan-1:0] m_ready;
  logic [NumChan-1:0] m_fail;
  walk_fail_e [NumChan-1:0] m_code;

  // PER CHANNEL REQUESTS
  logic [NumChan-1:0][RowW:0] free_rows;
  logic [NumChan-1:0][2:0] p_beats;
  logic [NumChan-1:0][2:0] p_beats_q;
  logic [NumChan-1:0] plan_want;
  logic [NumChan-1:0] plan_req;

  always_comb begin
    for (int unsigned c = 0; c < NumChan; c++) begin
      free_rows[c] = (RowW + 1)'(RingRows) - rows_used[c];

      // Reads are cut at four beats, at the page end, at the run end and at
      // the free ring rows.
      p_beats[c]   = 3'(MaxBeats);
      if (pl_beat[c] > 8'(BeatsPage - MaxBeats)) p_beats[c] = 3'd0 - pl_beat[c][2:0];
      if (pl_left[c] < LeftW'(p_beats[c])) p_beats[c] = pl_left[c][2:0];
      if (!pl_md[c] && ((RowW + 1)'(p_beats[c]) > free_rows[c])) p_beats[c] = free_rows[c][2:0];

      if (sgl[c]) begin
        plan_want[c] = run[c] && !stop[c] && !lr_valid[c] &&
            (((pl_state[c] == PL_RUN) && (pl_inc[c] || (p_beats[c] != '0))) ||
             ((pl_state[c] == PL_IDLE) && nd_valid[c] && nd_seg[c] && !nd_err[c]));
      end else begin
        plan_want[c] = (pl_state[c] == PL_CALC) ||
            ((pl_state[c] == PL_RUN) && !lr_valid[c] && !lerr[c] && !stop[c] &&
             (p_beats[c] != '0));
      end

      lrd_req[c] = lr_valid[c] && !stop[c];
      lrd_addr[c] = {pl_page[c], lr_beat[c], 4'b0000};
      lrd_bytes[c] = LenW'({lr_beats[c], 4'b0000});
      quiet[c] = (outstanding[c] == '0) && !lrd_req[c];
      list_lost[c] = lerr[c] && (outstanding[c] == '0);
      meta_ready[c] = !md_mode[c] || m_ready[c];
      meta_fail[c] = m_fail[c];
      meta_status[c] = walk_fail_status(m_code[c]);
    end
  end

  // PLANNER PICK
  // The pick works on registered requests. A channel is left out of them
  // from its pick until its plan is written, so no plan works on a row that
  // an earlier plan still changes.
  logic [NumChan-1:0] plan_pick;
  logic [  ChanW-1:0] plan_pick_chan;
  logic               plan_pick_valid;
  logic               plan_valid;
  logic [  ChanW-1:0] plan_chan;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_req   <= '0;
      plan_valid <= 1'b0;
      plan_chan  <= '0;
    end else begin
      for (int unsigned c = 0; c < NumChan; c++) begin
        plan_req[c] <= plan_want[c] && !clear[c] && !(plan_pick_valid && plan_pick[c]) &&
            !(plan_valid && (plan_chan == ChanW'(c)));
      end
      plan_valid <= plan_pick_valid && !clear[plan_pick_chan];
      plan_chan  <= plan_pick_chan;
    end
  end

  // The read size is registered with the requests. A row that frees in
  // between only makes the planned read shorter than it could be.
  always_ff @(posedge clk) begin
    p_beats_q <= p_beats;
  end

  pln_rr_arb #(
      .Num(NumChan)
  ) u_plan_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (plan_req),
      .take     (1'b1),
      .gnt      (plan_pick),
      .gnt_idx  (plan_pick_chan),
      .gnt_valid(plan_pick_valid)
  );

  // PLAN STAGE
  // A PRP list page is measured once. Its entries end at qword
  // {pl_beat, pl_q} + r_left, or at the page end, where the last qword is
  // then a chain pointer. No beat of the channel is on its way then, so the
  // return count r_left holds the entries from this page on. The beats of a
  // page without a chain are counted from its entries alone, so no add
  // follows the sum in the cycle.
  logic [      EntW:0] calc_sum;
  logic                calc_chain;
  logic [      EntW:0] calc_half;
  logic                plan_do;  // a read is planned
  logic                plan_step;  // the page steps
  logic                plan_calc;
  logic                plan_seg;  // a segment pointer is taken
  logic                plan_go;
  logic [PageNumW-1:0] plan_page_inc;

  assign calc_sum = (EntW + 1)'({pl_beat[plan_chan], pl_q[plan_chan]}) +
      (EntW + 1)'(r_left[plan_chan]);
  assign calc_chain = (calc_sum > (EntW + 1)'(QwordsPage));
  assign calc_half = ((EntW + 1)'(r_left[plan_chan]) + (EntW + 1)'(pl_q[plan_chan]) + 1'b1) >> 1;
  assign plan_calc = plan_valid && (pl_state[plan_chan] == PL_CALC);
  assign plan_step = plan_valid && sgl[plan_chan] && (pl_state[plan_chan] == PL_RUN) &&
      pl_inc[plan_chan];
  assign plan_do = plan_valid && (pl_state[plan_chan] == PL_RUN) && !plan_step && plan_go;
  assign plan_seg = plan_valid && (pl_state[plan_chan] == PL_IDLE) && plan_go;
  assign plan_go = !stop[plan_chan] && (sgl[plan_chan] ? run[plan_chan] : !lerr[plan_chan]);
  assign plan_page_inc = pl_page[plan_chan] + 1'b1;

  // RETURN STAGE
  // Beats arrive for one channel a cycle and each is sorted with the counts
  // that the previous beat left, so four beats of one list may follow each
  // other. The high qword at offset 4088 is the next list pointer whenever
  // more than one entry is still to come.
  logic      [  ChanW-1:0] rc;
  logic                    r_valid;
  logic      [NumChan-1:0] left_zero;
  logic      [NumChan-1:0] left_one;
  logic      [NumChan-1:0] left_two;
  logic      [NumChan-1:0] beat_last;
  logic      [NumChan-1:0] lo_entry;
  logic      [NumChan-1:0] hi_entry;
  logic      [NumChan-1:0] hi_chain;
  logic                    r_md;
  logic                    r_md_first;
  logic                    r_md_last;
  // verilator lint_off UNUSEDSIGNAL
  sgl_desc_t               md_desc;
  // verilator lint_on UNUSEDSIGNAL
  // The chain pointer is qword aligned.
  // verilator lint_off UNUSEDSIGNAL
  logic      [  AddrW-1:0] chain_addr;
  // verilator lint_on UNUSEDSIGNAL

  // The beat is registered at the input, because its channel comes straight
  // from the return FIFO of pln_dma and selects the counts of the row.
  logic      [NumChan-1:0] lrsp_valid;
  logic      [  ChanW-1:0] lrsp_chan;
  logic      [  DataW-1:0] lrsp_data;
  logic                    lrsp_err;

  always_ff @(posedge clk) begin
    if (!rst_n) lrsp_valid <= '0;
    else lrsp_valid <= rsp_valid;
  end

  always_ff @(posedge clk) begin
    lrsp_chan <= rsp_chan;
    lrsp_data <= rsp_data;
    lrsp_err  <= rsp_err;
  end

  assign rc = lrsp_chan;
  assign r_valid = (lrsp_valid != '0);
  // Every channel sorts a beat with its own flops, so the beat's channel
  // selects only the ring write mask and no count.
  always_comb begin
    for (int unsigned c = 0; c < NumChan; c++) begin
      left_zero[c] = (r_left[c] == '0);
      left_one[c] = (r_left[c] == EntW'(1));
      left_two[c] = (r_left[c] == EntW'(2));
      beat_last[c] = (r_beat[c] == LastBeat);
      lo_entry[c] = !r_skip_low[c] && !left_zero[c];
      hi_chain[c] = beat_last[c] &&
          (lo_entry[c] ? !(left_one[c] || left_two[c]) : !(left_zero[c] || left_one[c]));
      hi_entry[c] = !hi_chain[c] && (lo_entry[c] ? !left_one[c] : !left_zero[c]);
    end
  end
  assign chain_addr = lrsp_data[DataW-1:64];
  assign r_md = sgl[rc] && (md_left[rc] != '0);
  assign r_md_first = md_two[rc] && (md_left[rc] == 2'd2);
  assign r_md_last = (md_left[rc] == 2'd1);


  assign ring_wr_en = rst_n && r_valid && (sgl[rc] ? !r_md : !lrsp_err);
  assign ring_wr_data = lrsp_data;
  assign ring_wr_addr = {rc, wr_row[rc]};
  assign ring_wr_sel = sgl[rc] ? 2'b11 : {hi_entry[rc], lo_entry[rc]};

  // The address of the MPTR descriptor goes to the generator row, which
  // does not use it before the check below.
  // A descriptor in two beats has its address in the high qword of the
  // first and its length and type in the low qword of the second, so both
  // beats are read with their qwords swapped.
  assign md_desc = md_two[rc] ? sgl_desc_t'({lrsp_data[QwordW-1:0], lrsp_data[DataW-1:QwordW]}) :
      sgl_desc_t'(lrsp_data);
  assign md_load = r_valid && r_md && (r_md_first || !md_two[rc]);
  assign md_chan = rc;
  assign md_addr = md_desc.addr;

  // METADATA DESCRIPTOR CHECK
  // The block count and MS of the channel are registered with the beat that
  // holds the length. Blocks x MS is then formed in two steps, two partial
  // products and their sum, and compared in the cycle after. No block of the
  // channel can end before the check, because every block ends in its
  // metadata part, so blk_left still holds the loaded count.
  localparam int unsigned ProdW = BlkW + 3;
  localparam int unsigned TotalW = BlkW + 8;

  logic              chk_valid;
  logic [ ChanW-1:0] chk_chan;
  logic [      31:0] chk_len;
  logic [       3:0] chk_type;
  logic [       3:0] chk_sub;
  logic              chk_err;
  logic [    BlkW:0] chk_blocks;
  logic [       6:2] chk_ms;  // MS is a multiple of 4
  logic              part_valid;
  logic [ ChanW-1:0] part_chan;
  logic [      31:0] part_len;
  logic              part_bad_type;
  logic              part_err;
  logic [ ProdW-1:0] part_low;  // blocks x MS[3:2]
  logic [ ProdW-1:0] part_high;  // blocks x MS[5:4]
  logic [    BlkW:0] part_top;  // blocks when MS[6] is set
  logic              cmp_valid;
  logic [ ChanW-1:0] cmp_chan;
  logic [      31:0] cmp_len;
  logic [TotalW-1:0] cmp_total;
  logic              cmp_bad_type;
  logic              cmp_err;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_valid  <= 1'b0;
      part_valid <= 1'b0;
      cmp_valid  <= 1'b0;
    end else begin
      chk_valid  <= r_valid && r_md && r_md_last && !clear[rc];
      part_valid <= chk_valid && !clear[chk_chan];
      cmp_valid  <= part_valid && !clear[part_chan];
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid && r_md && r_md_last) begin
      chk_chan   <= rc;
      chk_err    <= lrsp_err || md_err[rc];
      chk_len    <= md_desc.len;
      chk_type   <= md_desc.kind;
      chk_sub    <= md_desc.sub;
      chk_blocks <= (BlkW + 1)'(blk_left[rc]) + 1'b1;
      chk_ms     <= meta_bytes[rc][6:2];
    end
    part_chan <= chk_chan;
    part_len <= chk_len;
    part_bad_type <= (chk_type != SglTypeData) || (chk_sub != 4'h0);
    part_err <= chk_err;
    part_low <= ProdW'(chk_blocks) * ProdW'(chk_ms[3:2]);
    part_high <= ProdW'(chk_blocks) * ProdW'(chk_ms[5:4]);
    part_top <= chk_ms[6] ? chk_blocks : '0;
    cmp_chan <= part_chan;
    cmp_len <= part_len;
    cmp_bad_type <= part_bad_type;
    cmp_err <= part_err;
    cmp_total <= {
      (TotalW - 2)'(part_low) + (TotalW - 2)'({part_high, 2'b00}) +
          (TotalW - 2)'({part_top, 4'b0000}),
      2'b00
    };
  end

  // ROWS
  for (genvar c = 0; c < NumChan; c++) begin : g_row
    logic plan_here;
    logic ret_here;
    logic take_here;

    assign plan_here = plan_valid && (plan_chan == ChanW'(c));
    assign ret_here = lrsp_valid[c];
    assign take_here = lrd_req[c] && lrd_take[c];
    assign seg_take[c] = plan_here && plan_seg;

    // The plan values are formed from the channel's own flops, and the plan
    // stage only selects them.
    logic [LeftW-1:0] left_less;
    logic             reach;  // the read ends the run
    logic [      8:0] beat_sum;
    logic [LeftW-1:0] seg_beats;

    assign left_less = pl_left[c] - LeftW'(p_beats_q[c]);
    assign reach = (pl_left[c][LeftW-1:3] == '0) && (pl_left[c][2:0] == p_beats_q[c]);
    assign beat_sum = {1'b0, pl_beat[c]} + 9'(p_beats_q[c]);
    assign seg_beats = LeftW'(nd_len[c][31:4]) + LeftW'(nd_addr[c][3]);

    // planner
    always_ff @(posedge clk) begin
      if (!rst_n || clear[c]) begin
        pl_state[c] <= PL_IDLE;
        pl_md[c]    <= 1'b0;
        pl_inc[c]   <= 1'b0;
        pl_chain[c] <= 1'b0;
        pl_q[c]     <= 1'b0;
        pl_left[c]  <= '0;
        lr_valid[c] <= 1'b0;
        lr_beats[c] <= '0;
      end else if (load[c]) begin
        pl_md[c]    <= (ld_psdt == PsdtMetaDesc) && (ld_meta_bytes != '0);
        pl_inc[c]   <= 1'b0;
        pl_chain[c] <= 1'b0;
        lr_valid[c] <= 1'b0;
        if (ld_psdt == PsdtPrp) begin
          pl_state[c] <= (ld_entries > EntW'(1)) ? PL_CALC : PL_IDLE;
          pl_q[c]     <= ld_prp2[3];
          pl_left[c]  <= LeftW'(ld_entries);
        end else begin
          pl_state[c] <= ((ld_psdt == PsdtMetaDesc) && (ld_meta_bytes != '0)) ? PL_RUN : PL_IDLE;
          pl_q[c]     <= 1'b0;
          pl_left[c]  <= LeftW'(ld_mptr[3]) + 1'b1;
        end
      end else begin
        // A chain pointer restarts the plan on its list page.
        if (ret_here && !sgl[c] && !lrsp_err && hi_chain[c]) begin
          pl_state[c] <= PL_CALC;
          pl_q[c]     <= chain_addr[3];
        end
        if (plan_here && plan_calc) begin
          pl_state[c] <= PL_RUN;
          pl_chain[c] <= calc_chain;
          pl_left[c] <= calc_chain ? LeftW'(9'(BeatsPage) - {1'b0, pl_beat[c]}) : LeftW'(calc_half);
        end
        if (plan_here && plan_step) pl_inc[c] <= 1'b0;
        if (plan_here && plan_do) begin
          lr_valid[c] <= 1'b1;
          lr_beats[c] <= p_beats_q[c];
          pl_left[c]  <= left_less;
          if (reach) begin
            pl_state[c] <= (!sgl[c] && pl_chain[c]) ? PL_WAIT : PL_IDLE;
            pl_md[c]    <= 1'b0;
          end else if (beat_sum[8]) begin
            pl_inc[c] <= 1'b1;
          end
        end
        if (plan_here && plan_seg) begin
          pl_state[c] <= PL_RUN;
          pl_left[c]  <= seg_beats;
        end
        if (take_here) lr_valid[c] <= 1'b0;
      end
    end

    // The page and beat registers are written before they are read, so they
    // have no reset.
    always_ff @(posedge clk) begin
      if (load[c]) begin
        pl_page[c] <= (ld_psdt == PsdtPrp) ? ld_prp2[AddrW-1:12] : ld_mptr[AddrW-1:12];
        pl_beat[c] <= (ld_psdt == PsdtPrp) ? ld_prp2[11:4] : ld_mptr[11:4];
      end else begin
        if (ret_here && !sgl[c] && !lrsp_err && hi_chain[c]) begin
          pl_page[c] <= chain_addr[AddrW-1:12];
          pl_beat[c] <= chain_addr[11:4];
        end
        if (plan_here && plan_step) pl_page[c] <= plan_page_inc;
        if (plan_here && plan_do) begin
          lr_beat[c] <= pl_beat[c];
          pl_beat[c] <= beat_sum[7:0];
        end
        if (plan_here && plan_seg) begin
          pl_page[c] <= nd_addr[c][AddrW-1:12];
          pl_beat[c] <= nd_addr[c][11:4];
        end
      end
    end

    // counts
    always_ff @(posedge clk) begin
      if (!rst_n || clear[c] || load[c]) begin
        rows_used[c]   <= '0;
        outstanding[c] <= '0;
      end else begin
        rows_used[c] <= rows_used[c] +
            ((plan_here && plan_do && !pl_md[c]) ? (RowW + 1)'(p_beats_q[c]) : '0) -
            (RowW + 1)'(row_free[c]);
        outstanding[c] <= outstanding[c] + (take_here ? (RowW + 1)'(lr_beats[c]) : '0) -
            (RowW + 1)'(ret_here);
      end
    end

    // returns
    always_ff @(posedge clk) begin
      if (!rst_n || clear[c]) begin
        prp_list[c]   <= 1'b0;
        r_beat[c]     <= '0;
        r_left[c]     <= '0;
        r_skip_low[c] <= 1'b0;
        lerr[c]       <= 1'b0;
        wr_row[c]     <= '0;
        q_full[c]     <= '0;
        q_tag[c]      <= '0;
        md_mode[c]    <= 1'b0;
        md_left[c]    <= '0;
        md_two[c]     <= 1'b0;
        md_err[c]     <= 1'b0;
        m_ready[c]    <= 1'b0;
        m_fail[c]     <= 1'b0;
        m_code[c]     <= WALK_FAIL_XFER;
      end else if (load[c]) begin
        prp_list[c] <= (ld_psdt == PsdtPrp) && (ld_entries > EntW'(1));
        r_beat[c] <= ld_prp2[11:4];
        r_left[c] <= ld_entries;
        r_skip_low[c] <= ld_prp2[3];
        lerr[c] <= 1'b0;
        wr_row[c] <= '0;
        q_full[c] <= '0;
        q_tag[c] <= '0;
        md_mode[c] <= (ld_psdt == PsdtMetaDesc) && (ld_meta_bytes != '0);
        md_left[c] <= ((ld_psdt == PsdtMetaDesc) && (ld_meta_bytes != '0)) ? 2'(ld_mptr[3]) + 2'd1 : 2'd0;
        md_two[c] <= ld_mptr[3];
        md_err[c] <= 1'b0;
        m_ready[c] <= 1'b0;
        m_fail[c] <= 1'b0;
      end else begin
        // A qword is never set and used in one cycle, because a row is
        // written only once it is free.
        q_full[c] <= q_full[c] & ~q_used[c];
        if (ret_here) begin
          if (sgl[c] && (md_left[c] != '0)) begin
            md_left[c] <= md_left[c] - 1'b1;
            if (lrsp_err) md_err[c] <= 1'b1;
          end else begin
            wr_row[c] <= wr_row[c] + 1'b1;
            if (sgl[c]) begin
              q_full[c][{wr_row[c], 1'b0}] <= 1'b1;
              q_full[c][{wr_row[c], 1'b1}] <= 1'b1;
              q_tag[c][{wr_row[c], 1'b0}]  <= lrsp_err;
              q_tag[c][{wr_row[c], 1'b1}]  <= lrsp_err;
            end else if (lrsp_err) begin
              lerr[c] <= 1'b1;
            end else begin
              q_full[c][{wr_row[c], 1'b0}] <= 1'b1;
              q_full[c][{wr_row[c], 1'b1}] <= 1'b1;
              q_tag[c][{wr_row[c], 1'b0}]  <= lo_entry[c];
              q_tag[c][{wr_row[c], 1'b1}]  <= hi_entry[c];
              if (lo_entry[c] && hi_entry[c]) r_left[c] <= r_left[c] - EntW'(2);
              else if (lo_entry[c] || hi_entry[c]) r_left[c] <= r_left[c] - EntW'(1);
            end
            if (!sgl[c] && !lrsp_err && hi_chain[c]) begin
              r_beat[c]     <= chain_addr[11:4];
              r_skip_low[c] <= chain_addr[3];
            end else begin
              r_beat[c]     <= r_beat[c] + 1'b1;
              r_skip_low[c] <= 1'b0;
            end
          end
        end

        if (cmp_valid && (cmp_chan == ChanW'(c))) begin
          if (cmp_err) begin
            m_fail[c] <= 1'b1;
            m_code[c] <= WALK_FAIL_XFER;
          end else if (cmp_bad_type) begin
            m_fail[c] <= 1'b1;
            m_code[c] <= WALK_FAIL_TYPE;
          end else if (cmp_len < 32'(cmp_total)) begin
            m_fail[c] <= 1'b1;
            m_code[c] <= WALK_FAIL_META_LEN;
          end else begin
            m_ready[c] <= 1'b1;
          end
        end
      end
    end
  end

endmodule
