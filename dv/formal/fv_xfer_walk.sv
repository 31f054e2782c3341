// Formal harness of the walk engine with the binder, channels, host reads, ring data and segment queues as free inputs.
module fv_xfer_walk
  import pln_pkg::*;
#(
    parameter int unsigned Part = 0,  // 0: pipeline, clear and queue rules, 1: order and offers
    parameter int unsigned SegDepth = 8,
    parameter int unsigned RingRows = 8,
    localparam int unsigned RowW = $clog2(RingRows),
    localparam int unsigned SegCntW = $clog2(SegDepth + 1),
    localparam int unsigned QueW = AddrW + LenW + 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               init,
    input logic [NumChan-1:0] load,
    input logic               ld_write,
    input logic [   BlkW-1:0] ld_nblk,
    input logic [  AddrW-1:0] ld_prp1,
    input logic [  AddrW-1:0] ld_prp2,
    input logic [  AddrW-1:0] ld_mptr,
    input logic [        1:0] ld_psdt,
    input logic [       16:0] ld_skip,
    input logic [       19:0] ld_entries,
    input logic [   LenW-1:0] ld_prp_bytes,
    input logic [        6:0] ld_meta_bytes,
    input logic [NumChan-1:0] release_chan,
    input logic [NumChan-1:0] list_stop,
    input logic [NumChan-1:0] sgl_stop,
    input logic [NumChan-1:0] lrd_take,
    input logic               lrsp_any,
    input logic [  ChanW-1:0] lrsp_chan,
    input logic [  DataW-1:0] lrsp_data,
    input logic               lrsp_err,
    input logic [  DataW-1:0] ring_rd_data,
    input logic [NumChan-1:0] seg_pop
);

  // DESIGN
  logic    [   NumChan-1:0]              list_quiet;
  logic    [   NumChan-1:0]              seg_open;
  logic    [   NumChan-1:0]              seg_blk;
  logic    [   NumChan-1:0]              list_fail;
  logic    [   NumChan-1:0]              list_partial;
  status_t [   NumChan-1:0]              list_status;
  logic    [   NumChan-1:0]              lrd_req;
  logic    [   NumChan-1:0][  AddrW-1:0] lrd_addr;
  logic    [   NumChan-1:0][   LenW-1:0] lrd_bytes;
  logic    [   NumChan-1:0]              lrsp_valid;
  logic                                  ring_rd_en;
  logic    [ChanW+RowW-1:0]              ring_rd_addr;
  logic                                  ring_wr_en;
  logic    [ChanW+RowW-1:0]              ring_wr_addr;
  logic    [           1:0]              ring_wr_sel;
  logic    [   NumChan-1:0][SegCntW-1:0] seg_count;
  logic    [   NumChan-1:0]              emit;
  logic                                  wq_valid;
  logic    [     ChanW-1:0]              wq_chan;
  logic    [      QueW-1:0]              wq_data;

  always_comb begin
    lrsp_valid = '0;
    if (lrsp_any) lrsp_valid[lrsp_chan] = 1'b1;
  end

  pln_xfer_walk #(
      .RingRows(RingRows),
      .SegDepth(SegDepth)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .init         (init),
      .load         (load),
      .ld_write     (ld_write),
      .ld_nblk      (ld_nblk),
      .ld_prp1      (ld_prp1),
      .ld_prp2      (ld_prp2),
      .ld_mptr      (ld_mptr),
      .ld_psdt      (ld_psdt),
      .ld_skip      (ld_skip),
      .ld_entries   (ld_entries),
      .ld_prp_bytes (ld_prp_bytes),
      .ld_meta_bytes(ld_meta_bytes),
      .release_chan (release_chan),
      .list_stop    (list_stop),
      .sgl_stop     (sgl_stop),
      .list_quiet   (list_quiet),
      .seg_open     (seg_open),
      .seg_blk      (seg_blk),
      .list_fail    (list_fail),
      .list_partial (list_partial),
      .list_status  (list_status),
      .lrd_req      (lrd_req),
      .lrd_take     (lrd_take),
      .lrd_addr     (lrd_addr),
      .lrd_bytes    (lrd_bytes),
      .lrsp_valid   (lrsp_valid),
      .lrsp_chan    (lrsp_chan),
      .lrsp_data    (lrsp_data),
      .lrsp_err     (lrsp_err),
      .ring_rd_en   (ring_rd_en),
      .ring_rd_addr (ring_rd_addr),
      .ring_rd_data (ring_rd_data),
      .ring_wr_en   (ring_wr_en),
      .ring_wr_addr (ring_wr_addr),
      .ring_wr_sel  (ring_wr_sel),
      .ring_wr_data (ring_wr_data),
      .seg_count    (seg_count),
      .emit         (emit),
      .wq_valid     (wq_valid),
      .wq_chan      (wq_chan),
      .wq_data      (wq_data)
  );

  // START IN RESET
  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // PEERS
  // The binder loads a free channel, one at a time, and never in the two
  // cycles after its release or after a reset or init. A release names a bound channel. List beats
  // answer taken reads of their own channel, and a release drops the beats
  // still owed. The segment queue counts every segment at its emit, and a
  // pop takes a queued one. Ring data and every stop are free.
  localparam int unsigned OweW = 8;

  logic                            init_q;
  logic                            init_qq;
  logic [NumChan-1:0]              bound;
  logic [NumChan-1:0]              released;
  logic [NumChan-1:0]              released_q;
  logic [NumChan-1:0][   OweW-1:0] owed;
  logic [NumChan-1:0][SegCntW-1:0] queued;

  always_ff @(posedge clk) begin
    init_q  <= !rst_n || init;
    init_qq <= init_q;
  end

  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < NumChan; c++) begin
      if (!rst_n || init) begin
        bound[c]      <= 1'b0;
        released[c]   <= 1'b0;
        released_q[c] <= 1'b0;
        owed[c]       <= '0;
        queued[c]     <= '0;
      end else begin
        released[c]   <= release_chan[c];
        released_q[c] <= released[c];
        if (load[c]) bound[c] <= 1'b1;
        else if (release_chan[c]) bound[c] <= 1'b0;
        if (release_chan[c]) begin
          owed[c]   <= '0;
          queued[c] <= '0;
        end else begin
          owed[c] <= owed[c] + ((lrd_req[c] && lrd_take[c]) ? OweW'(lrd_bytes[c][LenW-1:4]) : '0) -
              OweW'(lrsp_valid[c]);
          queued[c] <= queued[c] + SegCntW'(emit[c]) - SegCntW'(seg_pop[c]);
        end
      end
    end
  end

  assign seg_count = queued;

  always_comb begin
    assume ((load & (load - 1'b1)) == '0);
    assume ((release_chan & (release_chan - 1'b1)) == '0);
    assume ((lrd_take & (lrd_take - 1'b1)) == '0);
    assume ((lrd_take & ~lrd_req) == '0);
    if (init || init_q || init_qq) assume (load == '0);
    assume (ld_psdt != 2'b11);
    assume ((ld_prp_bytes != '0) && (ld_prp_bytes <= LenW'(4096)));
    for (int unsigned c = 0; c < NumChan; c++) begin
      if (load[c]) assume (!bound[c] && !release_chan[c] && !released[c] && !released_q[c]);
      if (release_chan[c]) assume (bound[c]);
      if (lrsp_valid[c]) assume (owed[c] != '0);
      if (seg_pop[c]) assume (queued[c] != '0);
    end
  end

  // STAGE MAP
  localparam int unsigned NumStage = 4;

  logic [NumStage-1:0]            stage_valid;
  logic [NumStage-1:0][ChanW-1:0] stage_chan;
  logic [ NumChan-1:0]            in_stage;
  logic [ NumChan-1:0]            in_stage_q;
  logic [ NumChan-1:0]            row_event;
  logic [ NumChan-1:0]            wb_here;
  logic [ NumChan-1:0]            wq_here;
  logic                           live;
  logic [   AddrW-1:0]            wq_addr;

  assign stage_valid = {u_dut.wb_valid, u_dut.cut_valid, u_dut.rd_valid, u_dut.pick_valid};
  assign stage_chan  = {u_dut.wb_chan, u_dut.cut_chan, u_dut.rd_chan, u_dut.pick_chan};
  assign live        = started && rst_n;
  assign wq_addr     = wq_data[QueW-2:LenW+1];

  always_comb begin
    for (int unsigned c = 0; c < NumChan; c++) begin
      in_stage[c] = 1'b0;
      for (int unsigned s = 0; s < NumStage; s++) begin
        if (stage_valid[s] && (stage_chan[s] == ChanW'(c))) in_stage[c] = 1'b1;
      end
      row_event[c] = load[c] || u_dut.row_clear[c] || release_chan[c];
      wb_here[c]   = u_dut.wb_valid && (u_dut.wb_chan == ChanW'(c));
      wq_here[c]   = wq_valid && (wq_chan == ChanW'(c));
    end
  end

  // SHADOW
  // As in the bound checker: a pick is stale once its row is loaded,
  // released or cleared before its write stage, each stream continues
  // where its last step ended, and fillers repeat the last data segment.
  logic [NumChan-1:0]              stale;
  logic [NumChan-1:0]              cleared;
  logic [NumChan-1:0]              data_known;
  logic [NumChan-1:0][  AddrW-1:0] data_next;
  logic [NumChan-1:0]              meta_known;
  logic [NumChan-1:0][  AddrW-1:0] meta_next;
  logic [NumChan-1:0]              last_known;
  logic [NumChan-1:0][  AddrW-1:0] data_last;
  logic [NumChan-1:0]              failed;
  logic [NumChan-1:0]              nd_held;
  logic [NumChan-1:0]              lrd_held;
  logic [NumChan-1:0][  AddrW-1:0] lrd_addr_q;
  logic [NumChan-1:0][   LenW-1:0] lrd_bytes_q;
  logic [NumChan-1:0][  AddrW-1:0] nd_addr_q;
  logic [NumChan-1:0][       31:0] nd_len_q;
  logic [NumChan-1:0][        3:0] nd_flags_q;
  logic [NumChan-1:0][SegCntW-1:0] queued_q;

  always_ff @(posedge clk) begin
    in_stage_q <= rst_n ? in_stage : '0;
    for (int unsigned c = 0; c < NumChan; c++) begin
      if (!rst_n) begin
        stale[c]   <= 1'b0;
        cleared[c] <= 1'b1;
      end else begin
        if (u_dut.pick_valid && u_dut.pick[c]) stale[c] <= row_event[c];
        else if (row_event[c]) stale[c] <= 1'b1;
        if (u_dut.row_clear[c]) cleared[c] <= 1'b1;
        else if (load[c]) cleared[c] <= 1'b0;
      end

      if (!rst_n || u_dut.row_clear[c] || load[c]) begin
        data_known[c] <= 1'b0;
        meta_known[c] <= 1'b0;
        last_known[c] <= 1'b0;
        failed[c]     <= 1'b0;
      end else begin
        if (wb_here[c] && u_dut.w_data) data_known[c] <= 1'b1;
        if (wb_here[c] && u_dut.w_data && !u_dut.w_skip) last_known[c] <= 1'b1;
        if (u_dut.md_load && (u_dut.md_chan == ChanW'(c))) meta_known[c] <= 1'b0;
        else if (wb_here[c] && u_dut.w_meta) meta_known[c] <= 1'b1;
        if (list_fail[c]) failed[c] <= 1'b1;
      end

      if (wb_here[c] && u_dut.w_data) data_next[c] <= u_dut.w_addr + AddrW'(u_dut.w_cut);
      if (wb_here[c] && u_dut.w_meta) meta_next[c] <= u_dut.w_addr + AddrW'(u_dut.w_cut);
      if (wb_here[c] && u_dut.w_data && !u_dut.w_skip) data_last[c] <= u_dut.w_addr;

      // held offers
      nd_held[c] <= rst_n && u_dut.nd_valid[c] && !u_dut.nd_take[c] &&
          !(u_dut.u_list.plan_seg && (u_dut.u_list.plan_chan == ChanW'(c))) &&
          !u_dut.row_clear[c] && !load[c];
      lrd_held[c] <= rst_n && lrd_req[c] && !lrd_take[c] && !u_dut.row_clear[c];
      lrd_addr_q[c] <= lrd_addr[c];
      lrd_bytes_q[c] <= lrd_bytes[c];
      nd_addr_q[c] <= u_dut.nd_addr[c];
      nd_len_q[c] <= u_dut.nd_len[c];
      nd_flags_q[c] <= {u_dut.nd_seg[c], u_dut.nd_bucket[c], u_dut.nd_err[c], 1'b0};
      queued_q[c] <= seg_count[c];
    end
  end

  // PROPERTIES
  // The rules are split in two proofs, because the walk order and the held
  // offers pull the address paths into the model and the others do not.
  always_comb begin
    if (live && (Part == 0)) begin
      // pick and stages
      if (u_dut.pick_valid) assert (u_dut.cut_req[u_dut.pick_chan]);
      assert (u_dut.pick == (u_dut.pick_valid ? (NumChan'(1) << u_dut.pick_chan) : '0));
      if (u_dut.cut_req != '0) assert (u_dut.pick_valid);
      for (int unsigned a = 0; a < NumStage; a++) begin
        for (int unsigned b = a + 1; b < NumStage; b++) begin
          assert (!(stage_valid[a] && stage_valid[b] && (stage_chan[a] == stage_chan[b])));
        end
      end

      for (int unsigned c = 0; c < NumChan; c++) begin
        // requests from written-back rows and counts
        if (u_dut.cut_req[c]) assert (!in_stage_q[c] && (queued_q[c] != SegCntW'(SegDepth)));

        // clear and load win
        if (wb_here[c]) assert (!stale[c]);
        if (wq_here[c]) assert (!stale[c]);
        if (emit[c]) assert (!release_chan[c] && !init);
        if (cleared[c]) begin
          assert (!u_dut.cut_req[c] && !emit[c] && !seg_open[c] && !seg_blk[c] && !list_fail[c]);
        end

        // segment queue
        if (emit[c]) assert (queued[c] != SegCntW'(SegDepth));

        // stop
        // The stops are free here. When a stop may rise is the channel's
        // rule, which the bound checker asserts in simulation.
        if (!u_dut.sgl[c] && list_stop[c]) assert (!emit[c]);
        if (u_dut.stop[c]) assert (!emit[c]);
      end
    end

    if (live && (Part == 1)) begin
      for (int unsigned c = 0; c < NumChan; c++) begin
        if (wq_here[c]) assert (wq_data[LenW:1] != '0);

        // walk order
        if (wb_here[c] && u_dut.w_data && !u_dut.w_use_nd && data_known[c]) begin
          assert (u_dut.w_addr == data_next[c]);
        end
        if (wb_here[c] && u_dut.w_meta && meta_known[c]) assert (u_dut.w_addr == meta_next[c]);
        if (wb_here[c] && u_dut.w_fill) begin
          assert (failed[c] && last_known[c] && (u_dut.w_addr == data_last[c]));
        end

        // held offers
        if (u_dut.nd_take[c]) assert (u_dut.nd_valid[c]);
        if (nd_held[c]) begin
          assert (u_dut.nd_valid[c] && (u_dut.nd_addr[c] == nd_addr_q[c]) &&
                  (u_dut.nd_len[c] == nd_len_q[c]) &&
                  ({u_dut.nd_seg[c], u_dut.nd_bucket[c], u_dut.nd_err[c], 1'b0} == nd_flags_q[c]));
        end
        if (lrd_held[c] && !u_dut.stop[c]) begin
          assert (lrd_req[c] && (lrd_addr[c] == lrd_addr_q[c]) && (lrd_bytes[c] == lrd_bytes_q[c]));
        end
      end
    end
  end

  // REACH
  always_comb begin
    if (live) begin
      cover (wq_valid);
      cover (u_dut.pick_valid && u_dut.rd_valid && u_dut.cut_valid && u_dut.wb_valid);
      cover (u_dut.wb_valid && u_dut.row_clear[u_dut.wb_chan]);
      cover (u_dut.pick_valid && u_dut.rd_valid && (u_dut.pick_chan != u_dut.rd_chan));
    end
  end

endmodule
