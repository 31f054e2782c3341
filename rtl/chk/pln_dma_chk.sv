// AXI4 master rules and internal invariants of pln_dma.
module pln_dma_chk
  import pln_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              init,
    input logic              halt,
    input logic [       2:0] cfg_mps,
    input logic [       2:0] cfg_mrrs,
    input logic              m_axi_awvalid,
    input logic              m_axi_awready,
    input logic [AxiIdW-1:0] m_axi_awid,
    input logic [ AddrW-1:0] m_axi_awaddr,
    input logic [       7:0] m_axi_awlen,
    input logic [       2:0] m_axi_awsize,
    input logic [       1:0] m_axi_awburst,
    input logic              m_axi_wvalid,
    input logic              m_axi_wready,
    input logic [ DataW-1:0] m_axi_wdata,
    input logic [ StrbW-1:0] m_axi_wstrb,
    input logic              m_axi_wlast,
    input logic              m_axi_bvalid,
    input logic              m_axi_bready,
    input logic              m_axi_arvalid,
    input logic              m_axi_arready,
    input logic [AxiIdW-1:0] m_axi_arid,
    input logic [ AddrW-1:0] m_axi_araddr,
    input logic [       7:0] m_axi_arlen,
    input logic [       2:0] m_axi_arsize,
    input logic [       1:0] m_axi_arburst,
    input logic              m_axi_rvalid,
    input logic              m_axi_rready,
    input logic              m_axi_rlast,
    // CLIENTS
    input logic              xrd_valid,
    input logic [ AddrW-1:0] xrd_addr,
    input logic [  LenW-1:0] xrd_bytes,
    input logic              frd_valid,
    input logic [ AddrW-1:0] frd_addr,
    input logic [  LenW-1:0] frd_bytes,
    input logic              xwr_valid,
    input logic              xwr_ready,
    input logic [ AddrW-1:0] xwr_addr,
    input logic [  LenW-1:0] xwr_bytes,
    input logic [  CtxW-1:0] xwr_ctx,
    input logic [ ChanW-1:0] xwr_chan,
    input logic              cwr_valid,
    input logic              cwr_ready,
    input logic [ AddrW-1:0] cwr_addr,
    input logic              cdone_valid,
    input logic              hw_valid,
    input logic              hw_last,
    // INTERNALS
    input logic              trk_s1_valid,
    input logic              trk_s1_ok,
    input logic [      31:0] trk_tail_hit,
    input logic              b1_valid,
    input logic              b1_data,
    input logic              b1_cqe,
    input logic              b1_chan_hit,
    input logic              b1_slot_hit,
    input logic              xwr_chan_busy,
    input logic [  CtxW-1:0] xwr_chan_ctx,
    input logic              wr_refill,
    input logic              wr_pop_next,
    input logic              wr_fire_data,
    input logic              wr_d_cqe,
    input logic              wr_blk_end,
    input logic              wr_need_next,
    input logic              wr_desc_valid,
    input logic              wr_desc_pop,
    input logic [DataW+18:0] wr_desc,        // the head descriptor
    input logic [       2:0] wr_aw_credit,
    input logic [       7:0] wr_beat,
    input logic              wr_first,
    input logic              wr_last,
    input logic [       3:0] wr_lane_lo,
    input logic [       4:0] wr_lane_hi,
    input logic [       4:0] wr_lane_count,
    input logic [       3:0] wr_sp,
    input logic [      15:0] wr_hi_sel,
    input logic [      15:0] wr_lo_sel,
    input logic [ StrbW-1:0] wr_next_lanes
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || init);

  // RESPONSES FROM BEFORE RST_N
  // Nothing is issued from rst_n to the first init, so every response in that
  // window belongs to a transaction from before the reset. Such responses are
  // legal until the bridge acknowledges its flush (pln_dma_flush_chk), and
  // they are neither matched nor counted here.
  logic stale;

  always_ff @(posedge clk) begin
    if (!rst_n) stale <= 1'b1;
    else if (init) stale <= 1'b0;
  end

  a_stale_quiet :
  assert property (stale |-> !m_axi_arvalid && !m_axi_awvalid);

  // HALT
  // A request shown on AR or AW stays until it is taken, but none is shown
  // for the first time after a cycle with halt.
  a_ar_halt :
  assert property (m_axi_arvalid && $past(halt) |-> $past(m_axi_arvalid && !m_axi_arready));
  a_aw_halt :
  assert property (m_axi_awvalid && $past(halt) |-> $past(m_axi_awvalid && !m_axi_awready));

  // AR CHANNEL
  a_ar_stable :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));
  a_ar_valid_known :
  assert property (!$isunknown(m_axi_arvalid));
  a_ar_known :
  assert property (m_axi_arvalid |-> !$isunknown({m_axi_arid, m_axi_araddr, m_axi_arlen}));
  a_ar_size :
  assert property (m_axi_arvalid |-> m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01);
  a_ar_4k :
  assert property (m_axi_arvalid |-> ({1'b0, m_axi_araddr[11:4]} + {1'b0, m_axi_arlen}) < 9'd256);
  a_ar_len :
  assert property (m_axi_arvalid |-> m_axi_arlen < ((cfg_mrrs == 3'd0) ? 8'd8 : 8'd16));

  // Reads outstanding, counted from AR to the last R beat.
  logic [6:0] rd_open;

  always_ff @(posedge clk) begin
    if (!rst_n || init) rd_open <= '0;
    else
      rd_open <= rd_open + 7'(m_axi_arvalid && m_axi_arready)
                 - 7'(m_axi_rvalid && m_axi_rready && m_axi_rlast && !stale);
  end

  a_rd_max :
  assert property (rd_open <= 7'd32);

  // AW CHANNEL
  logic [12:0] mps_bytes;

  assign mps_bytes = 13'd128 << ((cfg_mps > 3'd5) ? 3'd5 : cfg_mps);

  a_aw_stable :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));
  a_aw_valid_known :
  assert property (!$isunknown(m_axi_awvalid));
  a_aw_known :
  assert property (m_axi_awvalid |-> !$isunknown({m_axi_awid, m_axi_awaddr, m_axi_awlen}));
  a_aw_size :
  assert property (m_axi_awvalid |-> m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01);
  a_aw_4k :
  assert property (m_axi_awvalid |-> ({1'b0, m_axi_awaddr[11:4]} + {1'b0, m_axi_awlen}) < 9'd256);
  a_aw_len :
  assert property (m_axi_awvalid |-> ({5'd0, m_axi_awlen} + 13'd1) <= (mps_bytes >> 4));

  // W CHANNEL
  // Burst lengths in AW order, to place WLAST.
  localparam int unsigned LenDepth = 16;
  logic [7:0] aw_len_q  [LenDepth];
  logic [3:0] len_wr;
  logic [3:0] len_rd;
  logic [4:0] len_count;
  logic [7:0] w_beat;

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      len_wr    <= '0;
      len_rd    <= '0;
      len_count <= '0;
      w_beat    <= '0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_len_q[len_wr] <= m_axi_awlen;
        len_wr <= len_wr + 1'b1;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_beat <= m_axi_wlast ? 8'd0 : w_beat + 1'b1;
        if (m_axi_wlast) len_rd <= len_rd + 1'b1;
      end
      len_count <= len_count + 5'(m_axi_awvalid && m_axi_awready)
                   - 5'(m_axi_wvalid && m_axi_wready && m_axi_wlast);
    end
  end

  a_w_stable :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));
  a_w_valid_known :
  assert property (!$isunknown(m_axi_wvalid));
  a_w_known :
  assert property (m_axi_wvalid |-> !$isunknown({m_axi_wstrb, m_axi_wlast}));
  a_w_after_aw :
  assert property (m_axi_wvalid |-> len_count != '0);
  a_wlast :
  assert property (m_axi_wvalid && (len_count != '0) |-> m_axi_wlast == (w_beat == aw_len_q[len_rd]));
  a_aw_open_max :
  assert property (len_count < 5'(LenDepth));

  // B AND R
  a_bready :
  assert property ($past(rst_n) |-> m_axi_bready);
  a_r_known :
  assert property (!$isunknown(m_axi_rready));

  // CLIENT REQUESTS
  a_xrd_len :
  assert property (xrd_valid |-> xrd_bytes != '0 && ({1'b0, xrd_addr[11:0]} + xrd_bytes) <= 13'd4096);
  a_frd_len :
  assert property (frd_valid |-> frd_bytes != '0 && frd_bytes <= 13'd4096 && frd_addr[3:0] == '0);
  a_xwr_len :
  assert property (xwr_valid |-> xwr_bytes != '0 && ({1'b0, xwr_addr[11:0]} + xwr_bytes) <= 13'd4096);
  a_cwr_align :
  assert property (cwr_valid |-> cwr_addr[3:0] == '0);

  // One cdone per CQE write taken, never ahead of it.
  logic [3:0] cwr_open;

  always_ff @(posedge clk) begin
    if (!rst_n || init) cwr_open <= '0;
    else cwr_open <= cwr_open + 4'(cwr_valid && cwr_ready) - 4'(cdone_valid);
  end

  a_cdone_open :
  assert property (cdone_valid |-> cwr_open != '0);

  // A channel carries one context at a time; B responses are matched by it.
  a_xwr_one_ctx :
  assert property (xwr_valid && xwr_ready && xwr_chan_busy |-> xwr_chan_ctx == xwr_ctx);

  // RESPONSE MATCHING
  a_r_matched :
  assert property (trk_s1_valid && !stale |-> trk_s1_ok);
  a_one_tail_per_id :
  assert property ($onehot0(trk_tail_hit));
  a_b_known_class :
  assert property (b1_valid |-> b1_data || b1_cqe);
  a_b_data_matched :
  assert property (b1_data && !stale |-> b1_chan_hit);
  a_b_cqe_matched :
  assert property (b1_cqe && !stale |-> b1_slot_hit);

  // HOST STREAM
  // The byte that ends a block must sit in a stream beat marked hw_last.
  logic cur_last;

  always_ff @(posedge clk) begin
    if ((wr_pop_next && !wr_blk_end) || wr_refill) cur_last <= hw_last;
  end

  a_hw_last :
  assert property (wr_fire_data && !wr_d_cqe && wr_blk_end |->
                   (wr_need_next ? (hw_valid && hw_last) : cur_last));

  // W DESCRIPTORS
  // At most four descriptors in the FIFO and one in the head register can
  // wait for their first W beat.
  a_wr_head_hold :
  assert property (wr_desc_valid && !wr_desc_pop |=> wr_desc_valid && $stable(wr_desc));
  a_wr_aw_credit :
  assert property (wr_aw_credit <= 3'd5);

  // W BEAT FLAGS
  // The registered flags, lanes and rotation must match the head and beat.
  logic [3:0] d_lo;
  logic [3:0] d_hend;
  logic [7:0] d_len;

  assign {d_lo, d_hend, d_len} = wr_desc[16:1];

  a_wr_first :
  assert property (wr_desc_valid |-> wr_first == (wr_beat == 8'd0));
  a_wr_last :
  assert property (wr_desc_valid |-> wr_last == (wr_beat == d_len));
  a_wr_lanes :
  assert property (wr_desc_valid |-> wr_lane_lo == (wr_first ? d_lo : 4'd0) &&
                   wr_lane_hi == ((wr_last && d_hend != 4'd0) ? {1'b0, d_hend} : 5'd16));
  a_wr_lane_count :
  assert property (wr_desc_valid |-> wr_lane_count == wr_lane_hi - {1'b0, wr_lane_lo});
  logic [3:0] wr_shift;

  assign wr_shift = wr_sp - wr_lane_lo;

  a_wr_shift :
  assert property (wr_desc_valid |-> wr_hi_sel == {4{4'b1 << wr_shift[3:2]}} &&
                   wr_lo_sel == {4{4'b1 << wr_shift[1:0]}} &&
                   wr_next_lanes == ((wr_sp >= wr_lane_lo) ? ~(StrbW'('1) >> wr_shift) : '0));

endmodule

bind pln_dma pln_dma_chk u_pln_dma_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .init         (ctrl_if.init_req),
    .halt         (ctrl_if.halt),
    .cfg_mps      (cfg_mps),
    .cfg_mrrs     (cfg_mrrs),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rlast  (m_axi_rlast),
    .xrd_valid    (dma_if.xrd_valid),
    .xrd_addr     (dma_if.xrd_addr),
    .xrd_bytes    (dma_if.xrd_bytes),
    .frd_valid    (dma_if.frd_valid),
    .frd_addr     (dma_if.frd_addr),
    .frd_bytes    (dma_if.frd_bytes),
    .xwr_valid    (dma_if.xwr_valid),
    .xwr_ready    (dma_if.xwr_ready),
    .xwr_addr     (dma_if.xwr_addr),
    .xwr_bytes    (dma_if.xwr_bytes),
    .xwr_ctx      (dma_if.xwr_ctx),
    .xwr_chan     (dma_if.xwr_chan),
    .cwr_valid    (dma_if.cwr_valid),
    .cwr_ready    (dma_if.cwr_ready),
    .cwr_addr     (dma_if.cwr_addr),
    .cdone_valid  (dma_if.cdone_valid),
    .hw_valid     (dma_if.hw_valid),
    .hw_last      (dma_if.hw_last),
    .trk_s1_valid (u_rd_track.s1_valid),
    .trk_s1_ok    (u_rd_track.s1_ok),
    .trk_tail_hit (u_rd_track.tail_hit),
    .b1_valid     (u_b.b1_valid),
    .b1_data      (u_b.b1_data),
    .b1_cqe       (u_b.b1_cqe),
    .b1_chan_hit  (u_b.chan_hit),
    .b1_slot_hit  (u_b.slot_hit),
    .xwr_chan_busy(u_b.pend[dma_if.xwr_chan] != '0),
    .xwr_chan_ctx (u_b.ch_ctx[dma_if.xwr_chan]),
    .wr_refill    (u_wr.refill),
    .wr_pop_next  (u_wr.pop_next),
    .wr_fire_data (u_wr.fire_data),
    .wr_d_cqe     (u_wr.d_cqe),
    .wr_blk_end   (u_wr.blk_end),
    .wr_need_next (u_wr.need_next),
    .wr_desc_valid(u_wr.desc_valid),
    .wr_desc_pop  (u_wr.desc_pop),
    .wr_desc      (u_wr.desc_out),
    .wr_aw_credit (u_wr.aw_credit),
    .wr_beat      (u_wr.beat),
    .wr_first     (u_wr.first),
    .wr_last      (u_wr.last),
    .wr_lane_lo   (u_wr.lane_lo),
    .wr_lane_hi   (u_wr.lane_hi),
    .wr_lane_count(u_wr.lane_count),
    .wr_sp        (u_wr.sp),
    .wr_hi_sel    (u_wr.hi_sel),
    .wr_lo_sel    (u_wr.lo_sel),
    .wr_next_lanes(u_wr.next_lanes)
);

// Return slice of the read realigner.
module pln_dma_rd_align_chk
  import pln_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             init,
    input logic             ret_valid,
    input logic             ret_ready,
    input logic [ChanW-1:0] ret_chan,
    input logic [DataW-1:0] ret_data,
    input logic [      3:0] ret_lo,
    input logic [      4:0] ret_bytes,
    input logic             ret_blk_end,
    input logic             ret_err,
    input logic             in_valid,
    input logic             in_ready,
    input logic [ChanW-1:0] in_chan,
    input logic [DataW-1:0] in_data,
    input logic [      4:0] in_bytes,
    input logic             in_blk_end,
    input logic             in_err,
    input logic             head_load,
    input logic [      3:0] next_lo,
    input logic [      3:0] cur_cnt,
    input logic [      3:0] rot,
    input logic [      3:0] carry_cnt  [NumChan]
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || init);

  // HANDSHAKE
  a_ret_known :
  assert property (ret_valid && ret_ready |-> !$isunknown(
      {ret_chan, ret_data, ret_lo, ret_bytes, ret_blk_end, ret_err}
  ));
  a_head_stable :
  assert property (in_valid && !in_ready |=> in_valid && $stable(
      {in_chan, in_data, in_bytes, in_blk_end, in_err}
  ));

  // REGISTERED ROTATION
  // The head keeps no first lane, so a copy is kept here.
  logic [3:0] head_lo;

  always_ff @(posedge clk) begin
    if (head_load) head_lo <= next_lo;
  end

  a_head_cnt :
  assert property (in_valid |-> cur_cnt == carry_cnt[in_chan]);
  a_head_rot :
  assert property (in_valid |-> rot == 4'(head_lo - cur_cnt));

endmodule

bind pln_dma_rd_align pln_dma_rd_align_chk u_pln_dma_rd_align_chk (.*);

// Registered last-chunk flags of the read split engine.
module pln_dma_rd_issue_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        init,
    input logic        busy,
    input logic [12:0] pos,
    input logic [12:0] end_pos,
    input logic        last_small,
    input logic        last_large
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || init); a_last_small :
  assert property (busy |-> last_small == ({1'b0, end_pos} <= {({1'b0, pos[12:7]} + 7'd1), 7'd0}));
  a_last_large :
  assert property (busy |-> last_large == ({1'b0, end_pos} <= {({1'b0, pos[12:8]} + 6'd1), 8'd0}));

endmodule

bind pln_dma_rd_issue pln_dma_rd_issue_chk u_pln_dma_rd_issue_chk (.*);
