// List side of the walk engine: list read planner, list returns, ring reads and descriptor decode.
module pln_xfer_walk_list
  import pln_pkg::*;
#(
    parameter  int unsigned RingRows = 8,
    localparam int unsigned RowW     = $clog2(RingRows),
    localparam int unsigned EntW     = 20
) (
    input logic clk,
    input logic rst_n,
    input logic [NumChan-1:0] clear,  // release or init
    // COMMAND LOAD
    input logic [NumChan-1:0] load,
    input logic [AddrW-1:0] ld_prp1,
    input logic [AddrW-1:0] ld_prp2,
    // Only the beat address of the MPTR descriptor is read.
    // verilator lint_off UNUSEDSIGNAL
    input logic [AddrW-1:0] ld_mptr,
    // verilator lint_on UNUSEDSIGNAL
    input logic [1:0] ld_psdt,
    input logic [EntW-1:0] ld_entries,
    input logic [6:0] ld_meta_bytes,
    // GENERATOR ROWS
    input logic [NumChan-1:0] sgl,
    input logic [NumChan-1:0] write,
    input logic [NumChan-1:0][BlkW-1:0] blk_left,  // blocks after the current one
    input logic [NumChan-1:0][6:0] meta_bytes,
    input logic [NumChan-1:0] stop,
    input logic [NumChan-1:0] run,  // active and not failed
    input logic [NumChan-1:0] need_desc,  // no current descriptor in the data part
    // LIST READS
    output logic [NumChan-1:0] lrd_req,
    input logic [NumChan-1:0] lrd_take,
    output logic [NumChan-1:0][AddrW-1:0] lrd_addr,
    output logic [NumChan-1:0][LenW-1:0] lrd_bytes,
    input logic [NumChan-1:0] lrsp_valid,
    input logic [ChanW-1:0] lrsp_chan,
    input logic [DataW-1:0] lrsp_data,
    input logic lrsp_err,
    output logic [NumChan-1:0] quiet,  // no list read pending or outstanding
    // RING
    output logic ring_rd_en,
    output logic [ChanW+RowW-1:0] ring_rd_addr,
    input logic [DataW-1:0] ring_rd_data,
    output logic ring_wr_en,
    output logic [ChanW+RowW-1:0] ring_wr_addr,
    output logic [1:0] ring_wr_sel,  // qwords written
    // NEXT DESCRIPTOR
    output logic [NumChan-1:0] nd_valid,
    output logic [NumChan-1:0] nd_seg,  // a segment pointer, for the planner
    output logic [NumChan-1:0] nd_bucket,
    output logic [NumChan-1:0] nd_err,
    output status_t [NumChan-1:0] nd_status,  // with nd_err
    output logic [NumChan-1:0][AddrW-1:0] nd_addr,
    output logic [NumChan-1:0][31:0] nd_len,
    output logic [NumChan-1:0] list_end,  // no descriptor or page will come
    input logic [NumChan-1:0] nd_take,
    // METADATA DESCRIPTOR
    output logic md_load,  // its address beat returns
    output logic [ChanW-1:0] md_chan,
    output logic [AddrW-1:0] md_addr,
    output logic [NumChan-1:0] meta_ready,
    output logic [NumChan-1:0] meta_fail,
    output status_t [NumChan-1:0] meta_status
);

  localparam int unsigned PageNumW = AddrW - 12;
  localparam int unsigned RingQw = 2 * RingRows;
  localparam int unsigned QwW = RowW + 1;
  localparam int unsigned LeftW = 29;  // beats of one SGL segment, odd start included
  localparam int unsigned DescW = 28;  // descriptors of one segment

  localparam logic [3:0] TypeData = 4'h0;
  localparam logic [3:0] TypeBucket = 4'h1;
  localparam logic [3:0] TypeSegment = 4'h2;
  localparam logic [3:0] TypeLast = 4'h3;

  // Failure codes, kept narrow in the rows
  typedef enum logic [2:0] {
    FAIL_XFER,
    FAIL_TYPE,
    FAIL_SEG,
    FAIL_META_LEN
  } fail_e;

  typedef enum logic [1:0] {
    PL_IDLE,
    PL_CALC,
    PL_RUN,
    PL_WAIT
  } plan_state_e;

  function automatic status_t fail_status(input fail_e code);
    case (code)
      FAIL_TYPE: return ST_SGL_TYPE_INVALID;
      FAIL_SEG: return ST_SGL_SEG_INVALID;
      FAIL_META_LEN: return ST_SGL_META_LEN_INVALID;
      default: return ST_DATA_XFER_ERROR;
    endcase
  endfunction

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
  logic [NumChan-1:0] prp_list;  // PRP2 points to a list
  logic [NumChan-1:0][7:0] r_beat;
  logic [NumChan-1:0][EntW-1:0] r_left;
  logic [NumChan-1:0] r_skip_low;
  logic [NumChan-1:0] lerr;
  logic [NumChan-1:0][RowW-1:0] wr_row;
  logic [NumChan-1:0][RingQw-1:0] q_full;
  logic [NumChan-1:0][RingQw-1:0] q_tag;  // PRP: the qword is an entry, SGL: the beat failed
  logic [NumChan-1:0][QwW-1:0] rd_q;
  logic [NumChan-1:0] dec_busy;  // a ring read is on its way to the decode
  logic [NumChan-1:0] md_mode;
  logic [NumChan-1:0][1:0] md_left;
  logic [NumChan-1:0] md_two;
  logic [NumChan-1:0] md_err;
  logic [NumChan-1:0] m_ready;
  logic [NumChan-1:0] m_fail;
  fail_e [NumChan-1:0] m_code;

  // DECODE ROWS
  logic [NumChan-1:0][DescW-1:0] seg_left;  // descriptors of the segment not yet decoded
  logic [NumChan-1:0] seg_odd;
  logic [NumChan-1:0] seg_first;  // the next row gives only the high qword
  logic [NumChan-1:0] seg_last;
  logic [NumChan-1:0] done;
  logic [NumChan-1:0][63:0] held;
  logic [NumChan-1:0] held_err;
  fail_e [NumChan-1:0] nd_code;

  // PER CHANNEL REQUESTS
  logic [NumChan-1:0][RowW:0] free_rows;
  logic [NumChan-1:0][2:0] p_beats;
  logic [NumChan-1:0] plan_want;
  logic [NumChan-1:0] plan_req;
  logic [NumChan-1:0] head_full;
  logic [NumChan-1:0] head_entry;
  logic [NumChan-1:0] head_skip;
  logic [NumChan-1:0] ring_req;

  always_comb begin
    for (int unsigned c = 0; c < NumChan; c++) begin
      free_rows[c] = (RowW + 1)'(RingRows) - rows_used[c];
      head_full[c] = q_full[c][rd_q[c]];
      head_entry[c] = q_tag[c][rd_q[c]];
      head_skip[c] = !sgl[c] && head_full[c] && !head_entry[c] && !dec_busy[c];

      // Reads are cut at four beats, at the page end, at the run end and at
      // the free ring rows.
      p_beats[c] = 3'd4;
      if (pl_beat[c] > 8'd252) p_beats[c] = 3'd0 - pl_beat[c][2:0];
      if (pl_left[c] < LeftW'(p_beats[c])) p_beats[c] = pl_left[c][2:0];
      if (!pl_md[c] && ((RowW + 1)'(p_beats[c]) > free_rows[c])) p_beats[c] = free_rows[c][2:0];

      if (sgl[c]) begin
        plan_want[c] = run[c] && !stop[c] && !lr_valid[c] &&
            (((pl_state[c] == PL_RUN) && (pl_inc[c] || (p_beats[c] != '0))) ||
             ((pl_state[c] == PL_IDLE) && nd_valid[c] && nd_seg[c] && !nd_err[c]));
        ring_req[c] = need_desc[c] && !nd_valid[c] && !dec_busy[c] && !done[c] &&
            (seg_left[c] != '0) && q_full[c][{rd_q[c][QwW-1:1], 1'b0}] && !stop[c] && run[c];
        list_end[c] = done[c] && !nd_valid[c];
      end else begin
        plan_want[c] = (pl_state[c] == PL_CALC) ||
            ((pl_state[c] == PL_RUN) && !lr_valid[c] && !lerr[c] && !stop[c] &&
             (p_beats[c] != '0));
        ring_req[c] = prp_list[c] && !nd_valid[c] && !dec_busy[c] && head_full[c] && head_entry[c];
        list_end[c] = lerr[c] && (outstanding[c] == '0) && !head_full[c] && !dec_busy[c] &&
            !nd_valid[c];
      end

      lrd_req[c] = lr_valid[c] && !stop[c];
      lrd_addr[c] = {pl_page[c], lr_beat[c], 4'b0000};
      lrd_bytes[c] = LenW'({lr_beats[c], 4'b0000});
      quiet[c] = (outstanding[c] == '0) && !lrd_req[c];
      nd_status[c] = fail_status(nd_code[c]);
      meta_ready[c] = !md_mode[c] || m_ready[c];
      meta_fail[c] = m_fail[c];
      meta_status[c] = fail_status(m_code[c]);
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
  // {pl_beat, pl_q} + pl_left, or at the page end, where the last qword is
  // then a chain pointer. The beats of a page without a chain are counted
  // from its entries alone, so no add follows the sum in the cycle.
  logic [   EntW:0] calc_sum;
  logic             calc_chain;
  logic [   EntW:0] calc_half;
  logic             plan_reach;  // the read ends the run
  logic [      2:0] plan_beats;
  logic             plan_do;  // a read is planned
  logic             plan_step;  // the page steps
  logic             plan_calc;
  logic             plan_seg;  // a segment pointer is taken
  logic             plan_go;
  logic [      8:0] plan_beat_sum;
  // A segment is read from its beat address, in beats of 16 bytes.
  // verilator lint_off UNUSEDSIGNAL
  logic [AddrW-1:0] seg_ptr;
  logic [     31:0] seg_ptr_len;
  // verilator lint_on UNUSEDSIGNAL

  assign calc_sum = (EntW + 1)'({pl_beat[plan_chan], pl_q[plan_chan]}) +
      (EntW + 1)'(pl_left[plan_chan]);
  assign calc_chain = (calc_sum > (EntW + 1)'(512));
  assign calc_half = ((EntW + 1)'(pl_left[plan_chan][EntW-1:0]) + (EntW + 1)'(pl_q[plan_chan]) +
                      1'b1) >> 1;
  assign plan_reach = (pl_left[plan_chan][LeftW-1:3] == '0) &&
      (pl_left[plan_chan][2:0] == plan_beats);
  assign plan_beats = p_beats[plan_chan];
  assign plan_calc = plan_valid && (pl_state[plan_chan] == PL_CALC);
  assign plan_step = plan_valid && sgl[plan_chan] && (pl_state[plan_chan] == PL_RUN) &&
      pl_inc[plan_chan];
  assign plan_do = plan_valid && (pl_state[plan_chan] == PL_RUN) && !plan_step && plan_go;
  assign plan_seg = plan_valid && (pl_state[plan_chan] == PL_IDLE) && plan_go;
  assign plan_go = !stop[plan_chan] && (sgl[plan_chan] ? run[plan_chan] : !lerr[plan_chan]);
  assign plan_beat_sum = {1'b0, pl_beat[plan_chan]} + 9'(plan_beats);
  assign seg_ptr = nd_addr[plan_chan];
  assign seg_ptr_len = nd_len[plan_chan];

  // RETURN STAGE
  // Beats arrive for one channel a cycle and each is sorted with the counts
  // that the previous beat left, so four beats of one list may follow each
  // other. The high qword at offset 4088 is the next list pointer whenever
  // more than one entry is still to come.
  logic [ChanW-1:0] rc;
  logic             r_valid;
  logic [ EntW-1:0] rl;
  logic             lo_entry;
  logic             hi_entry;
  logic             hi_chain;
  logic [ EntW-1:0] r_left_next;
  logic             r_md;
  logic             r_md_first;
  logic             r_md_last;
  // The chain pointer is qword aligned.
  // verilator lint_off UNUSEDSIGNAL
  logic [AddrW-1:0] chain_addr;
  // verilator lint_on UNUSEDSIGNAL

  assign rc = lrsp_chan;
  assign r_valid = (lrsp_valid != '0);
  assign rl = r_left[rc];
  assign lo_entry = !r_skip_low[rc] && (rl != '0);
  assign hi_chain = (r_beat[rc] == 8'hFF) && (lo_entry ? (rl > EntW'(2)) : (rl > EntW'(1)));
  assign hi_entry = !hi_chain && (lo_entry ? (rl > EntW'(1)) : (rl != '0));
  assign chain_addr = lrsp_data[DataW-1:64];
  assign r_md = sgl[rc] && (md_left[rc] != '0);
  assign r_md_first = md_two[rc] && (md_left[rc] == 2'd2);
  assign r_md_last = (md_left[rc] == 2'd1);

  always_comb begin
    r_left_next = rl;
    if (lo_entry && hi_entry) r_left_next = rl - EntW'(2);
    else if (lo_entry || hi_entry) r_left_next = rl - EntW'(1);
  end

  assign ring_wr_en = rst_n && r_valid && (sgl[rc] ? !r_md : !lrsp_err);
  assign ring_wr_addr = {rc, wr_row[rc]};
  assign ring_wr_sel = sgl[rc] ? 2'b11 : {hi_entry, lo_entry};

  // The address of the MPTR descriptor goes to the generator row, which
  // does not use it before the check below.
  assign md_load = r_valid && r_md && (r_md_first || !md_two[rc]);
  assign md_chan = rc;
  assign md_addr = r_md_first ? lrsp_data[127:64] : lrsp_data[63:0];

  // METADATA DESCRIPTOR CHECK
  // The length is compared with blocks x MS a cycle after its beat, against
  // the rows of that channel.
  logic             chk_valid;
  logic [ChanW-1:0] chk_chan;
  logic [     31:0] chk_len;
  logic [      3:0] chk_type;
  logic [      3:0] chk_sub;
  logic             chk_err;
  logic [     23:0] chk_total;

  always_ff @(posedge clk) begin
    if (!rst_n) chk_valid <= 1'b0;
    else chk_valid <= r_valid && r_md && r_md_last && !clear[rc];
  end

  always_ff @(posedge clk) begin
    if (r_valid && r_md && r_md_last) begin
      chk_chan <= rc;
      chk_err  <= lrsp_err || md_err[rc];
      if (md_two[rc]) begin
        chk_len  <= lrsp_data[31:0];
        chk_type <= lrsp_data[63:60];
        chk_sub  <= lrsp_data[59:56];
      end else begin
        chk_len  <= lrsp_data[95:64];
        chk_type <= lrsp_data[127:124];
        chk_sub  <= lrsp_data[123:120];
      end
    end
  end

  // MS is a multiple of 4, so its low two bits are not used.
  assign chk_total = {
    22'((BlkW + 1)'(blk_left[chk_chan]) + 1'b1) * 22'(meta_bytes[chk_chan][6:2]), 2'b00
  };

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
      lq_valid  <= load_slot && ((ld_psdt != 2'b00) || (ld_entries == EntW'(1)));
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
    dq_chan <= gnt_valid ? gnt_chan : lq_chan;
    dq_qsel <= gnt_qsel;
    dq_err  <= gnt_valid && gnt_err;
    dq_data <= gnt_valid ? ring_rd_data : lq_data;
  end

  // DECODE
  // An odd segment puts each descriptor in the high qword of one row and the
  // low qword of the next, so the high qword of every row is held.
  logic  [ChanW-1:0] dc;
  logic              dec_sgl;
  logic              dec_hold;  // the row only fills the held qword
  // Reserved bytes 12 to 14 of a descriptor are not checked.
  // verilator lint_off UNUSEDSIGNAL
  logic  [DataW-1:0] raw;
  // verilator lint_on UNUSEDSIGNAL
  logic              raw_err;
  logic  [      3:0] raw_type;
  logic  [     31:0] raw_len;
  logic  [AddrW-1:0] raw_addr;
  logic              raw_sub_bad;
  logic              raw_data;
  logic              raw_seg;
  logic              raw_seg_ok;
  logic              dec_fail;
  fail_e             dec_code;
  logic  [AddrW-1:0] prp_page_addr;

  assign dc = dq_chan;
  assign dec_sgl = sgl[dc];
  assign dec_hold = !dq_load && seg_odd[dc] && seg_first[dc];
  assign raw = (!dq_load && seg_odd[dc]) ? {dq_data[63:0], held[dc]} : dq_data;
  assign raw_err = dq_err || (!dq_load && seg_odd[dc] && held_err[dc]);
  assign raw_type = raw[127:124];
  assign raw_len = raw[95:64];
  assign raw_addr = raw[63:0];
  assign raw_sub_bad = (raw[123:120] != 4'h0);
  assign raw_data = (raw_type == TypeData) || ((raw_type == TypeBucket) && !write[dc]);
  assign raw_seg = (raw_type == TypeSegment) || (raw_type == TypeLast);
  assign raw_seg_ok = (raw_len != '0) && (raw_len[3:0] == 4'h0) &&
      (dq_load || ((seg_left[dc] == DescW'(1)) && !seg_last[dc]));
  assign prp_page_addr = dq_load ? {dq_data[2*AddrW-1:AddrW+12], 12'h000} :
      (dq_qsel ? {dq_data[DataW-1:64+12], 12'h000} : {dq_data[63:12], 12'h000});

  always_comb begin
    dec_fail = 1'b1;
    dec_code = FAIL_TYPE;
    if (raw_err) dec_code = FAIL_XFER;
    else if (raw_sub_bad) dec_code = FAIL_TYPE;
    else if (raw_data) dec_fail = 1'b0;
    else if (raw_seg && raw_seg_ok) dec_fail = 1'b0;
    else if (raw_seg) dec_code = FAIL_SEG;
  end

  // ROWS
  for (genvar c = 0; c < NumChan; c++) begin : g_row
    logic plan_here;
    logic ret_here;
    logic dec_here;
    logic take_here;
    logic gnt_here;
    logic skip_here;
    logic row_free;

    assign plan_here = plan_valid && (plan_chan == ChanW'(c));
    assign ret_here  = lrsp_valid[c];
    assign dec_here  = dq_valid && (dq_chan == ChanW'(c));
    assign take_here = lrd_req[c] && lrd_take[c];
    assign gnt_here  = ring_gnt[c];
    assign skip_here = head_skip[c];
    assign row_free  = sgl[c] ? gnt_here : ((gnt_here || skip_here) && rd_q[c][0]);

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
        pl_md[c]    <= (ld_psdt == 2'b10) && (ld_meta_bytes != '0);
        pl_inc[c]   <= 1'b0;
        pl_chain[c] <= 1'b0;
        lr_valid[c] <= 1'b0;
        if (ld_psdt == 2'b00) begin
          pl_state[c] <= (ld_entries > EntW'(1)) ? PL_CALC : PL_IDLE;
          pl_q[c]     <= ld_prp2[3];
          pl_left[c]  <= LeftW'(ld_entries);
        end else begin
          pl_state[c] <= ((ld_psdt == 2'b10) && (ld_meta_bytes != '0)) ? PL_RUN : PL_IDLE;
          pl_q[c]     <= 1'b0;
          pl_left[c]  <= LeftW'(ld_mptr[3]) + 1'b1;
        end
      end else begin
        // A chain pointer restarts the plan on its list page, with the
        // entries that the returns have not sorted yet.
        if (ret_here && !sgl[c] && !lrsp_err && hi_chain) begin
          pl_state[c] <= PL_CALC;
          pl_q[c]     <= chain_addr[3];
          pl_left[c]  <= LeftW'(r_left_next);
        end
        if (plan_here && plan_calc) begin
          pl_state[c] <= PL_RUN;
          pl_chain[c] <= calc_chain;
          pl_left[c]  <= calc_chain ? LeftW'(9'd256 - {1'b0, pl_beat[c]}) : LeftW'(calc_half);
        end
        if (plan_here && plan_step) pl_inc[c] <= 1'b0;
        if (plan_here && plan_do) begin
          lr_valid[c] <= 1'b1;
          lr_beats[c] <= plan_beats;
          pl_left[c]  <= pl_left[c] - LeftW'(plan_beats);
          if (plan_reach) begin
            pl_state[c] <= (!sgl[c] && pl_chain[c]) ? PL_WAIT : PL_IDLE;
            pl_md[c]    <= 1'b0;
          end else if (plan_beat_sum[8]) begin
            pl_inc[c] <= 1'b1;
          end
        end
        if (plan_here && plan_seg) begin
          pl_state[c] <= PL_RUN;
          pl_left[c]  <= LeftW'(seg_ptr_len[31:4]) + LeftW'(seg_ptr[3]);
        end
        if (take_here) lr_valid[c] <= 1'b0;
      end
    end

    // The page and beat registers are written before they are read, so they
    // have no reset.
    always_ff @(posedge clk) begin
      if (load[c]) begin
        pl_page[c] <= (ld_psdt == 2'b00) ? ld_prp2[AddrW-1:12] : ld_mptr[AddrW-1:12];
        pl_beat[c] <= (ld_psdt == 2'b00) ? ld_prp2[11:4] : ld_mptr[11:4];
      end else begin
        if (ret_here && !sgl[c] && !lrsp_err && hi_chain) begin
          pl_page[c] <= chain_addr[AddrW-1:12];
          pl_beat[c] <= chain_addr[11:4];
        end
        if (plan_here && plan_step) pl_page[c] <= pl_page[c] + 1'b1;
        if (plan_here && plan_do) begin
          lr_beat[c] <= pl_beat[c];
          pl_beat[c] <= plan_beat_sum[7:0];
        end
        if (plan_here && plan_seg) begin
          pl_page[c] <= seg_ptr[AddrW-1:12];
          pl_beat[c] <= seg_ptr[11:4];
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
            ((plan_here && plan_do && !pl_md[c]) ? (RowW + 1)'(plan_beats) : '0) -
            (RowW + 1)'(row_free);
        outstanding[c] <= outstanding[c] + (take_here ? (RowW + 1)'(lr_beats[c]) : '0) -
            (RowW + 1)'(ret_here);
      end
    end

    // returns and ring pointers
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
        rd_q[c]       <= '0;
        dec_busy[c]   <= 1'b0;
        md_mode[c]    <= 1'b0;
        md_left[c]    <= '0;
        md_two[c]     <= 1'b0;
        md_err[c]     <= 1'b0;
        m_ready[c]    <= 1'b0;
        m_fail[c]     <= 1'b0;
        m_code[c]     <= FAIL_XFER;
      end else if (load[c]) begin
        prp_list[c] <= (ld_psdt == 2'b00) && (ld_entries > EntW'(1));
        r_beat[c] <= ld_prp2[11:4];
        r_left[c] <= ld_entries;
        r_skip_low[c] <= ld_prp2[3];
        lerr[c] <= 1'b0;
        wr_row[c] <= '0;
        q_full[c] <= '0;
        q_tag[c] <= '0;
        rd_q[c] <= '0;
        dec_busy[c] <= 1'b0;
        md_mode[c] <= (ld_psdt == 2'b10) && (ld_meta_bytes != '0);
        md_left[c] <= ((ld_psdt == 2'b10) && (ld_meta_bytes != '0)) ? 2'(ld_mptr[3]) + 2'd1 : 2'd0;
        md_two[c] <= ld_mptr[3];
        md_err[c] <= 1'b0;
        m_ready[c] <= 1'b0;
        m_fail[c] <= 1'b0;
      end else begin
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
              q_tag[c][{wr_row[c], 1'b0}]  <= lo_entry;
              q_tag[c][{wr_row[c], 1'b1}]  <= hi_entry;
              r_left[c]                    <= r_left_next;
            end
            if (!sgl[c] && !lrsp_err && hi_chain) begin
              r_beat[c]     <= chain_addr[11:4];
              r_skip_low[c] <= chain_addr[3];
            end else begin
              r_beat[c]     <= r_beat[c] + 1'b1;
              r_skip_low[c] <= 1'b0;
            end
          end
        end

        if (gnt_here || skip_here) begin
          if (sgl[c]) begin
            q_full[c][{rd_q[c][QwW-1:1], 1'b0}] <= 1'b0;
            q_full[c][{rd_q[c][QwW-1:1], 1'b1}] <= 1'b0;
            rd_q[c] <= rd_q[c] + QwW'(2);
          end else begin
            q_full[c][rd_q[c]] <= 1'b0;
            rd_q[c] <= rd_q[c] + 1'b1;
          end
        end
        if (gnt_here) dec_busy[c] <= 1'b1;
        else if (dec_here && !dq_load) dec_busy[c] <= 1'b0;

        if (chk_valid && (chk_chan == ChanW'(c))) begin
          if (chk_err) begin
            m_fail[c] <= 1'b1;
            m_code[c] <= FAIL_XFER;
          end else if ((chk_type != TypeData) || (chk_sub != 4'h0)) begin
            m_fail[c] <= 1'b1;
            m_code[c] <= FAIL_TYPE;
          end else if (chk_len < 32'(chk_total)) begin
            m_fail[c] <= 1'b1;
            m_code[c] <= FAIL_META_LEN;
          end else begin
            m_ready[c] <= 1'b1;
          end
        end
      end
    end

    // decode and next descriptor
    always_ff @(posedge clk) begin
      if (!rst_n || clear[c] || load[c]) begin
        seg_left[c]  <= '0;
        seg_odd[c]   <= 1'b0;
        seg_first[c] <= 1'b0;
        seg_last[c]  <= 1'b0;
        done[c]      <= 1'b0;
        held_err[c]  <= 1'b0;
        nd_valid[c]  <= 1'b0;
        nd_seg[c]    <= 1'b0;
        nd_bucket[c] <= 1'b0;
        nd_err[c]    <= 1'b0;
        nd_code[c]   <= FAIL_XFER;
      end else begin
        if (nd_take[c] || (plan_here && plan_seg)) nd_valid[c] <= 1'b0;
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
          end
          nd_seg[c]    <= raw_seg;
          nd_bucket[c] <= (raw_type == TypeBucket);
          nd_err[c]    <= dec_fail;
          nd_code[c]   <= dec_code;
          if (dec_fail) begin
            nd_valid[c] <= 1'b1;
          end else if (raw_data) begin
            nd_valid[c] <= (raw_len != '0);
            done[c]     <= dq_load || (seg_left[c] == DescW'(1));
          end else begin
            nd_valid[c]  <= 1'b1;
            seg_left[c]  <= raw_len[31:4];
            seg_odd[c]   <= raw_addr[3];
            seg_first[c] <= raw_addr[3];
            seg_last[c]  <= (raw_type == TypeLast);
          end
        end
      end
    end

    // The descriptor data are written before they are read, so they have no
    // reset.
    always_ff @(posedge clk) begin
      if (dec_here && !dec_sgl) begin
        nd_addr[c] <= prp_page_addr;
        nd_len[c]  <= 32'd4096;
      end else if (dec_here && !dec_hold) begin
        nd_addr[c] <= raw_addr;
        nd_len[c]  <= raw_len;
      end
      if (dec_here && dec_sgl && !dq_load) held[c] <= dq_data[127:64];
    end
  end

endmodule
