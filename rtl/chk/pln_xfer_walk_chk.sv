// Pipeline, row and segment order rules of the shared walk engine.
module pln_xfer_walk_chk
  import pln_pkg::*;
#(
    parameter  int unsigned SegDepth = 8,
    localparam int unsigned SegCntW  = $clog2(SegDepth + 1)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            init,
    input logic                            halt,
    input logic [NumChan-1:0]              busy,
    input logic [NumChan-1:0]              load,
    input logic [   BlkW-1:0]              ld_nblk,
    input logic [NumChan-1:0]              release_chan,
    input logic [NumChan-1:0]              row_clear,
    input logic [NumChan-1:0]              sgl,
    input logic [NumChan-1:0]              write,
    input logic [NumChan-1:0]              stop,          // the stop that the engine obeys
    input logic [NumChan-1:0]              list_stop,
    input logic [NumChan-1:0]              sgl_stop,
    input logic [NumChan-1:0][   BlkW-1:0] blk_left,
    // PIPELINE
    input logic [NumChan-1:0]              cut_req,
    input logic [NumChan-1:0]              pick,
    input logic                            pick_valid,
    input logic [  ChanW-1:0]              pick_chan,
    input logic                            rd_valid,
    input logic [  ChanW-1:0]              rd_chan,
    input logic                            cut_valid,
    input logic [  ChanW-1:0]              cut_chan,
    input logic                            wb_valid,
    input logic [  ChanW-1:0]              wb_chan,
    input logic                            wb_data,       // a data or skip step
    input logic                            wb_skip,
    input logic                            wb_new_desc,   // the step starts the next descriptor
    input logic                            wb_meta,
    input logic                            wb_fill,
    input logic [  AddrW-1:0]              wb_addr,
    input logic [   LenW-1:0]              wb_cut,
    // SEGMENT QUEUES
    input logic [NumChan-1:0][SegCntW-1:0] seg_count,
    input logic [NumChan-1:0]              emit,
    input logic                            wq_valid,
    input logic [  ChanW-1:0]              wq_chan,
    input logic [  AddrW-1:0]              wq_addr,
    input logic [   LenW-1:0]              wq_bytes,
    input logic                            wq_last,
    input logic [NumChan-1:0]              seg_take,
    input logic [NumChan-1:0]              seg_flush,
    // CHANNEL PULSES
    input logic [NumChan-1:0]              seg_open,
    input logic [NumChan-1:0]              seg_blk,
    input logic [NumChan-1:0]              list_fail,
    input logic [NumChan-1:0]              list_partial,
    // LIST SIDE
    input logic [NumChan-1:0]              lrd_req,
    input logic [NumChan-1:0]              lrd_take,
    input logic [NumChan-1:0][  AddrW-1:0] lrd_addr,
    input logic [NumChan-1:0][   LenW-1:0] lrd_bytes,
    input logic [NumChan-1:0]              lrsp_valid,
    input logic                            ring_wr_en,
    input logic [  ChanW-1:0]              ring_wr_chan,
    input logic [NumChan-1:0]              plan_req,
    input logic [NumChan-1:0]              plan_pick,
    input logic                            plan_read,     // the planner plans a list read
    input logic [  ChanW-1:0]              plan_chan,
    input logic [NumChan-1:0]              nd_valid,
    input logic [NumChan-1:0]              nd_take,
    input logic [NumChan-1:0]              nd_seg,
    input logic [NumChan-1:0]              nd_bucket,
    input logic [NumChan-1:0]              nd_err,
    input logic [NumChan-1:0][  AddrW-1:0] nd_addr,
    input logic [NumChan-1:0][       31:0] nd_len,
    input logic                            nd_plan_take,  // a segment pointer goes to the planner
    input logic [  ChanW-1:0]              nd_plan_chan,
    input logic                            md_load,
    input logic [  ChanW-1:0]              md_chan,
    input logic                            md_len_beat,   // the MPTR beat that holds the length
    input logic [  ChanW-1:0]              md_len_chan
);

  localparam int unsigned NumStage = 4;  // pick, state read, cut, write

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // STAGE MAP
  logic [NumStage-1:0]            stage_valid;
  logic [NumStage-1:0][ChanW-1:0] stage_chan;
  logic [ NumChan-1:0]            in_stage;  // the channel holds a stage
  logic [ NumChan-1:0]            row_event;  // load or clear of the row
  logic [ NumChan-1:0]            wb_here;
  logic [ NumChan-1:0]            wq_here;

  assign stage_valid = {wb_valid, cut_valid, rd_valid, pick_valid};
  assign stage_chan  = {wb_chan, cut_chan, rd_chan, pick_chan};

  always_comb begin
    for (int unsigned c = 0; c < NumChan; c++) begin
      in_stage[c] = 1'b0;
      for (int unsigned s = 0; s < NumStage; s++) begin
        if (stage_valid[s] && (stage_chan[s] == ChanW'(c))) in_stage[c] = 1'b1;
      end
      row_event[c] = load[c] || row_clear[c] || release_chan[c];
      wb_here[c]   = wb_valid && (wb_chan == ChanW'(c));
      wq_here[c]   = wq_valid && (wq_chan == ChanW'(c));
    end
  end

  // HELD OFFERS
  localparam int unsigned LrdW = AddrW + LenW;
  localparam int unsigned NdW = AddrW + 32 + 3;

  logic [NumChan-1:0][LrdW-1:0] lrd_now;
  logic [NumChan-1:0][LrdW-1:0] lrd_last;
  logic [NumChan-1:0][ NdW-1:0] nd_now;
  logic [NumChan-1:0][ NdW-1:0] nd_last;
  logic [NumChan-1:0]           nd_planned;  // a segment pointer goes to the planner

  always_comb begin
    for (int unsigned c = 0; c < NumChan; c++) begin
      lrd_now[c]    = {lrd_addr[c], lrd_bytes[c]};
      nd_now[c]     = {nd_seg[c], nd_bucket[c], nd_err[c], nd_addr[c], nd_len[c]};
      nd_planned[c] = nd_plan_take && (nd_plan_chan == ChanW'(c));
    end
  end

  always_ff @(posedge clk) begin
    lrd_last <= lrd_now;
    nd_last  <= nd_now;
  end

  // MODEL
  // A pick is stale once its row is loaded, released or cleared before its
  // write stage. The order model keeps where each stream of a channel
  // continues, the last data segment for its fillers, and whether a block
  // has segments queued or a failed SGL still owes fillers.
  logic [NumChan-1:0]            stale;
  logic [NumChan-1:0]            cleared;  // cleared and not loaded since
  logic [NumChan-1:0]            data_known;
  logic [NumChan-1:0][AddrW-1:0] data_next;
  logic [NumChan-1:0]            meta_known;
  logic [NumChan-1:0][AddrW-1:0] meta_next;
  logic [NumChan-1:0][AddrW-1:0] data_last;
  logic [NumChan-1:0]            blk_open;
  logic [NumChan-1:0]            fill_owed;
  logic [NumChan-1:0]            failed;
  logic [NumChan-1:0]            fill_owed_q;
  logic [NumChan-1:0][ BlkW-1:0] loaded_nblk;
  logic [NumChan-1:0]            data_stop;

  // A block's host reads have started once one of its segments has left the
  // queue for a read, so segments are counted from the load.
  localparam int unsigned SeqW = 16;

  logic [NumChan-1:0][SeqW-1:0] seq_written;
  logic [NumChan-1:0][SeqW-1:0] seq_read;
  logic [NumChan-1:0][SeqW-1:0] seq_open;  // first segment of the open block
  logic [NumChan-1:0]           blk_read;

  // A data stop that the SGL stop passes over shows as list_stop without
  // sgl_stop, because the two differ in nothing else.
  always_comb begin
    for (int unsigned c = 0; c < NumChan; c++) begin
      data_stop[c] = list_stop[c] && !sgl_stop[c];
      blk_read[c] = blk_open[c] && ((seq_written[c] - seq_read[c]) < (seq_written[c] - seq_open[c]));
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < NumChan; c++) begin
      if (!rst_n) begin
        stale[c]   <= 1'b0;
        cleared[c] <= 1'b1;
      end else begin
        if (pick_valid && pick[c]) stale[c] <= row_event[c];
        else if (row_event[c]) stale[c] <= 1'b1;
        if (row_clear[c]) cleared[c] <= 1'b1;
        else if (load[c]) cleared[c] <= 1'b0;
      end

      if (!rst_n || row_clear[c] || load[c]) begin
        data_known[c]  <= 1'b0;
        meta_known[c]  <= 1'b0;
        blk_open[c]    <= 1'b0;
        fill_owed[c]   <= 1'b0;
        failed[c]      <= 1'b0;
        seq_written[c] <= '0;
        seq_read[c]    <= '0;
        seq_open[c]    <= '0;
      end else begin
        if (wb_here[c] && wb_data) data_known[c] <= 1'b1;
        if (md_load && (md_chan == ChanW'(c))) meta_known[c] <= 1'b0;
        else if (wb_here[c] && wb_meta) meta_known[c] <= 1'b1;
        if (wq_here[c]) blk_open[c] <= !wq_last;
        if (wq_here[c] && !blk_open[c]) seq_open[c] <= seq_written[c];
        if (wq_here[c]) seq_written[c] <= seq_written[c] + 1'b1;
        if (seg_take[c] && !seg_flush[c]) seq_read[c] <= seq_read[c] + 1'b1;
        if (list_fail[c]) failed[c] <= 1'b1;
        if (list_fail[c] && list_partial[c]) fill_owed[c] <= 1'b1;
        else if (wq_here[c] && wq_last) fill_owed[c] <= 1'b0;
      end

      fill_owed_q[c] <= fill_owed[c];
      if (load[c]) loaded_nblk[c] <= ld_nblk;
      if (wb_here[c] && wb_data) data_next[c] <= wb_addr + AddrW'(wb_cut);
      if (wb_here[c] && wb_meta) meta_next[c] <= wb_addr + AddrW'(wb_cut);
      if (wb_here[c] && wb_data && !wb_skip) data_last[c] <= wb_addr;
    end
  end

  // PIPELINE
  a_pick_granted :
  assert property (pick_valid |-> cut_req[pick_chan]);
  a_pick_onehot :
  assert property (pick == (pick_valid ? (NumChan'(1) << pick_chan) : '0));
  a_pick_idle :
  assert property ((cut_req != '0) |-> pick_valid);
  a_plan_granted :
  assert property ((plan_pick & ~plan_req) == '0);

  for (genvar a = 0; a < NumStage; a++) begin : g_stage
    for (genvar b = a + 1; b < NumStage; b++) begin : g_other
      a_one_stage :
      assert property (!(stage_valid[a] && stage_valid[b] && (stage_chan[a] == stage_chan[b])));
    end
  end

  for (genvar c = 0; c < NumChan; c++) begin : g_chan
    // A request of this cycle was formed a cycle ago, so the channel must
    // have been out of every stage then, the write stage included.
    a_req_after_write :
    assert property (cut_req[c] |-> !$past(in_stage[c]));
    a_req_with_room :
    assert property (cut_req[c] |-> $past(seg_count[c]) != SegCntW'(SegDepth));

    // ROW CLEAR AND LOAD
    a_write_fresh :
    assert property (wb_here[c] |-> !stale[c]);
    a_queue_fresh :
    assert property (wq_here[c] |-> !stale[c]);
    a_emit_fresh :
    assert property (emit[c] |-> !release_chan[c] && !init);
    a_load_not_clear :
    assert property (!(load[c] && row_clear[c]));
    a_meta_blocks_loaded :
    assert property (md_len_beat && (md_len_chan == ChanW'(c)) |-> blk_left[c] == loaded_nblk[c]);
    // A cleared row plans and offers no list read, because pln_xfer stops a
    // channel that is not busy and every channel under halt. A read planned
    // in the release cycle and offered in the clear cycle would bring its
    // beats into the ring rows of the channel's next command.
    a_clear_no_plan :
    assert property (row_clear[c] |-> !((plan_read || nd_plan_take) && (plan_chan == ChanW'(c))));
    a_clear_no_offer :
    assert property (row_clear[c] |-> !lrd_req[c]);
    a_cleared_idle :
    assert property (cleared[c] |-> !cut_req[c] && !emit[c] && !seg_open[c] && !seg_blk[c] &&
                     !list_fail[c]);

    // SEGMENT QUEUE
    a_emit_room :
    assert property (emit[c] |-> seg_count[c] != SegCntW'(SegDepth));
    a_count_bound :
    assert property (seg_count[c] <= SegCntW'(SegDepth));
    a_emit_written :
    assert property (emit[c] |=> wq_here[c]);
    a_written_counted :
    assert property (wq_here[c] |-> $past(emit[c]));
    a_segment_shape :
    assert property (wq_here[c] |-> (wq_bytes != '0) &&
                     ({1'b0, wq_addr[11:0]} + wq_bytes <= LenW'(4096)));

    // WALK ORDER
    a_data_order :
    assert property (wb_here[c] && wb_data && !wb_new_desc && data_known[c] |->
                     wb_addr == data_next[c]);
    a_meta_order :
    assert property (wb_here[c] && wb_meta && meta_known[c] |-> wb_addr == meta_next[c]);
    a_fill_address :
    assert property (wb_here[c] && wb_fill |-> failed[c] && (wb_addr == data_last[c]));

    // STOP
    // PRP stops at once. An SGL write finishes the block whose reads have
    // started, and a failed SGL cuts its fillers under any stop but halt,
    // unless a write stop comes before any read of the failed block. That
    // block is then dropped unread and needs no fillers. The fill flag of
    // the row follows the failure pulse a cycle later, so the filler rule
    // starts a cycle after it.
    a_prp_stop :
    assert property (!sgl[c] && list_stop[c] |-> !emit[c]);
    a_stop_no_cut :
    assert property (stop[c] |-> !emit[c]);
    a_sgl_open_kept :
    assert property (sgl[c] && write[c] && blk_read[c] && !failed[c] && busy[c] && !halt |->
                     !stop[c]);
    a_sgl_fill_kept :
    assert property (sgl[c] && fill_owed[c] && fill_owed_q[c] && busy[c] && !halt &&
                     !(write[c] && list_stop[c] && !blk_read[c]) |-> !stop[c]);

    // HANDSHAKES
    a_lrd_held :
    assert property (lrd_req[c] && !lrd_take[c] && !row_clear[c] |=>
                     stop[c] || (lrd_req[c] && (lrd_now[c] == lrd_last[c])));
    a_nd_take :
    assert property (nd_take[c] |-> nd_valid[c]);
    a_nd_held :
    assert property (nd_valid[c] && !nd_take[c] && !nd_planned[c] && !row_clear[c] && !load[c] |=>
                     nd_valid[c] && (nd_now[c] == nd_last[c]));

    // COVER
    c_queue_full :
    cover property (seg_count[c] == SegCntW'(SegDepth));
    c_clear_at_write :
    cover property (wb_here[c] && row_event[c]);
    c_kill_in_pipe :
    cover property (in_stage[c] && !wb_here[c] && row_event[c]);
    c_sgl_open_stopped :
    cover property (sgl[c] && write[c] && blk_read[c] && !failed[c] && data_stop[c] && emit[c]);
    c_filler :
    cover property (wq_here[c] && fill_owed[c]);
    c_fill_dropped :
    cover property (sgl[c] && write[c] && fill_owed[c] && !blk_read[c] && list_stop[c] && stop[c]);
  end

  // A list beat may be registered before its ring write, so the write names
  // the channel of a beat of this cycle or the one before.
  logic [NumChan-1:0] lrsp_last;

  always_ff @(posedge clk) begin
    if (!rst_n) lrsp_last <= '0;
    else lrsp_last <= lrsp_valid;
  end

  a_ring_write :
  assert property (ring_wr_en |-> lrsp_valid[ring_wr_chan] || lrsp_last[ring_wr_chan]);

  c_picks_differ :
  cover property (pick_valid ##1 pick_valid && (pick_chan != $past(pick_chan)));
  c_full_rate :
  cover property (pick_valid [* 4]);

endmodule

bind pln_xfer pln_xfer_walk_chk #(
    .SegDepth(SegDepth)
) u_pln_xfer_walk_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .init        (init),
    .halt        (ctrl_if.halt),
    .busy        (busy),
    .load        (load),
    .ld_nblk     (u_walk.ld_nblk),
    .release_chan(release_chan),
    .row_clear   (u_walk.row_clear),
    .sgl         (u_walk.sgl),
    .write       (u_walk.write),
    .stop        (u_walk.stop),
    .list_stop   (list_stop),
    .sgl_stop    (sgl_stop),
    .blk_left    (u_walk.blk_left),
    .cut_req     (u_walk.cut_req),
    .pick        (u_walk.pick),
    .pick_valid  (u_walk.pick_valid),
    .pick_chan   (u_walk.pick_chan),
    .rd_valid    (u_walk.rd_valid),
    .rd_chan     (u_walk.rd_chan),
    .cut_valid   (u_walk.cut_valid),
    .cut_chan    (u_walk.cut_chan),
    .wb_valid    (u_walk.wb_valid),
    .wb_chan     (u_walk.wb_chan),
    .wb_data     (u_walk.w_data),
    .wb_skip     (u_walk.w_skip),
    .wb_new_desc (u_walk.w_use_nd),
    .wb_meta     (u_walk.w_meta),
    .wb_fill     (u_walk.w_fill),
    .wb_addr     (u_walk.w_addr),
    .wb_cut      (u_walk.w_cut),
    .seg_count   (seg_count),
    .emit        (emit_ready),
    .wq_valid    (wq_valid),
    .wq_chan     (wq_chan),
    .wq_addr     (wq_data[SegW-1:LenW+1]),
    .wq_bytes    (wq_data[LenW:1]),
    .wq_last     (wq_data[0]),
    .seg_take    (seg_take),
    .seg_flush   (seg_flush),
    .seg_open    (seg_open),
    .seg_blk     (seg_blk),
    .list_fail   (list_fail),
    .list_partial(list_partial),
    .lrd_req     (lrd_req),
    .lrd_take    (lrd_take),
    .lrd_addr    (lrd_addr),
    .lrd_bytes   (lrd_bytes),
    .lrsp_valid  (lrsp_valid),
    .ring_wr_en  (u_walk.ring_wr_en),
    .ring_wr_chan(u_walk.ring_wr_addr[ChanW+RowW-1:RowW]),
    .plan_req    (u_walk.u_list.plan_req),
    .plan_pick   (u_walk.u_list.plan_pick),
    .plan_read   (u_walk.u_list.plan_do),
    .plan_chan   (u_walk.u_list.plan_chan),
    .nd_valid    (u_walk.nd_valid),
    .nd_take     (u_walk.nd_take),
    .nd_seg      (u_walk.nd_seg),
    .nd_bucket   (u_walk.nd_bucket),
    .nd_err      (u_walk.nd_err),
    .nd_addr     (u_walk.nd_addr),
    .nd_len      (u_walk.nd_len),
    .nd_plan_take(u_walk.u_list.plan_seg),
    .nd_plan_chan(u_walk.u_list.plan_chan),
    .md_load     (u_walk.md_load),
    .md_chan     (u_walk.md_chan),
    .md_len_beat (u_walk.u_list.r_valid && u_walk.u_list.r_md && u_walk.u_list.r_md_last),
    .md_len_chan (u_walk.u_list.rc)
);
