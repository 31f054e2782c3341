// Unit testbench of the walk engine alone, with channels released and initialised at any time.
module tb_xfer_walk;
  import pln_pkg::*;

  localparam int unsigned RingRows = 8;
  localparam int unsigned SegDepth = 8;
  localparam int unsigned RowW = $clog2(RingRows);
  localparam int unsigned SegW = AddrW + LenW + 1;
  localparam int unsigned QueW = SegW + 1;
  localparam int unsigned SegCntW = $clog2(SegDepth + 1);
  localparam int unsigned EntW = 20;
  localparam int unsigned SkipW = 17;
  localparam int unsigned Commands = 400;
  localparam int unsigned StallLimit = 20000;  // cycles without a segment of a live command
  localparam longint unsigned PageBase = 64'h0000_0003_0000_0000;

  logic clk = 1'b0;
  logic rst_n;
  longint unsigned now = 0;

  always #1 clk = ~clk;
  always @(posedge clk) now <= now + 1;

  // DUT PORTS
  logic                                  init;
  logic    [NumChan-1:0]                 load;
  logic                                  ld_write;
  logic    [   BlkW-1:0]                 ld_nblk;
  logic    [  AddrW-1:0]                 ld_prp1;
  logic    [  AddrW-1:0]                 ld_prp2;
  logic    [  AddrW-1:0]                 ld_mptr;
  logic    [        1:0]                 ld_psdt;
  logic    [  SkipW-1:0]                 ld_skip;
  logic    [   EntW-1:0]                 ld_entries;
  logic    [   LenW-1:0]                 ld_prp_bytes;
  logic    [        6:0]                 ld_meta_bytes;
  logic    [NumChan-1:0]                 release_chan;
  logic    [NumChan-1:0]                 list_stop;
  logic    [NumChan-1:0]                 sgl_stop;
  logic    [NumChan-1:0]                 list_quiet;
  logic    [NumChan-1:0]                 seg_open;
  logic    [NumChan-1:0]                 seg_blk;
  logic    [NumChan-1:0]                 list_fail;
  logic    [NumChan-1:0]                 list_partial;
  status_t [NumChan-1:0]                 list_status;
  logic    [NumChan-1:0]                 lrd_req;
  logic    [NumChan-1:0]                 lrd_take;
  logic    [NumChan-1:0][     AddrW-1:0] lrd_addr;
  logic    [NumChan-1:0][      LenW-1:0] lrd_bytes;
  logic    [NumChan-1:0]                 lrsp_valid;
  logic    [  ChanW-1:0]                 lrsp_chan;
  logic    [  DataW-1:0]                 lrsp_data;
  logic                                  ring_rd_en;
  logic    [ChanW+RowW-1:0]              ring_rd_addr;
  logic    [  DataW-1:0]                 ring_rd_data;
  logic                                  ring_wr_en;
  logic    [  DataW-1:0]                 ring_wr_data;
  logic    [ChanW+RowW-1:0]              ring_wr_addr;
  logic    [        1:0]                 ring_wr_sel;
  logic    [NumChan-1:0][   SegCntW-1:0] seg_count;
  logic    [NumChan-1:0]                 emit;
  logic                                  wq_valid;
  logic    [  ChanW-1:0]                 wq_chan;
  logic    [   QueW-1:0]                 wq_data;
  logic    [NumChan-1:0]                 seg_take;

  pln_xfer_walk #(
      .RingRows(RingRows),
      .SegDepth(SegDepth)
  ) dut (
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
      .lrsp_err     (1'b0),
      .ring_rd_en   (ring_rd_en),
      .ring_rd_addr (ring_rd_addr),
      .ring_rd_data (ring_rd_data),
      .ring_wr_en   (ring_wr_en),
      .ring_wr_data (ring_wr_data),
      .ring_wr_addr (ring_wr_addr),
      .ring_wr_sel  (ring_wr_sel),
      .seg_count    (seg_count),
      .emit         (emit),
      .wq_valid     (wq_valid),
      .wq_chan      (wq_chan),
      .wq_data      (wq_data)
  );

  // CHECKER
  // The engine's checker is bound to pln_xfer in the design, so it is
  // instantiated here on the engine alone.
  logic [NumChan-1:0] busy;
  logic               halt;

  pln_xfer_walk_chk #(
      .SegDepth(SegDepth)
  ) u_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .init        (init),
      .halt        (halt),
      .busy        (busy),
      .load        (load),
      .ld_nblk     (ld_nblk),
      .release_chan(release_chan),
      .row_clear   (dut.row_clear),
      .sgl         (dut.sgl),
      .write       (dut.write),
      .stop        (dut.stop),
      .list_stop   (list_stop),
      .sgl_stop    (sgl_stop),
      .blk_left    (dut.blk_left),
      .cut_req     (dut.cut_req),
      .pick        (dut.pick),
      .pick_valid  (dut.pick_valid),
      .pick_chan   (dut.pick_chan),
      .rd_valid    (dut.rd_valid),
      .rd_chan     (dut.rd_chan),
      .cut_valid   (dut.cut_valid),
      .cut_chan    (dut.cut_chan),
      .wb_valid    (dut.wb_valid),
      .wb_chan     (dut.wb_chan),
      .wb_data     (dut.w_data),
      .wb_skip     (dut.w_skip),
      .wb_new_desc (dut.w_use_nd),
      .wb_meta     (dut.w_meta),
      .wb_fill     (dut.w_fill),
      .wb_addr     (dut.w_addr),
      .wb_cut      (dut.w_cut),
      .seg_count   (seg_count),
      .emit        (emit),
      .wq_valid    (wq_valid),
      .wq_chan     (wq_chan),
      .wq_addr     (wq_data[SegW-1:LenW+1]),
      .wq_bytes    (wq_data[LenW:1]),
      .wq_last     (wq_data[0]),
      .seg_take    (seg_take),
      .seg_flush   ('0),
      .seg_open    (seg_open),
      .seg_blk     (seg_blk),
      .list_fail   (list_fail),
      .list_partial(list_partial),
      .lrd_req     (lrd_req),
      .lrd_take    (lrd_take),
      .lrd_addr    (lrd_addr),
      .lrd_bytes   (lrd_bytes),
      .lrsp_valid  (lrsp_valid),
      .ring_wr_en  (ring_wr_en),
      .ring_wr_chan(ring_wr_addr[ChanW+RowW-1:RowW]),
      .plan_req    (dut.u_list.plan_req),
      .plan_pick   (dut.u_list.plan_pick),
      .plan_read   (dut.u_list.plan_do),
      .plan_chan   (dut.u_list.plan_chan),
      .nd_valid    (dut.nd_valid),
      .nd_take     (dut.nd_take),
      .nd_seg      (dut.nd_seg),
      .nd_bucket   (dut.nd_bucket),
      .nd_err      (dut.nd_err),
      .nd_addr     (dut.nd_addr),
      .nd_len      (dut.nd_len),
      .nd_plan_take(dut.u_list.plan_seg),
      .nd_plan_chan(dut.u_list.plan_chan),
      .md_load     (dut.md_load),
      .md_chan     (dut.md_chan),
      .md_len_beat (dut.u_list.r_valid && dut.u_list.r_md && dut.u_list.r_md_last),
      .md_len_chan (dut.u_list.rc)
  );

  int unsigned errors = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("%0d: ERROR %s", now, text);
  endfunction

  // HOST MEMORY
  // PRP list entries by qword address.
  longint unsigned hmem[longint unsigned];
  longint unsigned next_page = 0;

  function automatic longint unsigned alloc_page();
    next_page++;
    return PageBase + (next_page << 12);
  endfunction

  function automatic longint unsigned host_qword(longint unsigned addr);
    return hmem.exists(addr) ? hmem[addr] : 64'h0;
  endfunction

  // LIST RING
  // One read and one write port, data a cycle after the read.
  logic [DataW-1:0] ring[NumChan*RingRows];

  always_ff @(posedge clk) begin
    if (ring_wr_en) begin
      if (ring_wr_sel[0]) ring[ring_wr_addr][63:0] <= ring_wr_data[63:0];
      if (ring_wr_sel[1]) ring[ring_wr_addr][127:64] <= ring_wr_data[127:64];
    end
    if (ring_rd_en) ring_rd_data <= ring[ring_rd_addr];
  end

  // LIST READS
  // One read is taken a cycle at random, and its beats return in order after
  // a random latency, one beat a cycle.
  typedef struct {
    int unsigned     chan;
    longint unsigned addr;
    longint unsigned due;
  } beat_t;

  beat_t beats[$];
  int unsigned lrd_pick;

  always_comb begin
    lrd_take = '0;
    if (lrd_req[lrd_pick] && rst_n && !init) lrd_take[lrd_pick] = 1'b1;
  end

  always @(posedge clk) begin
    lrsp_valid <= '0;
    if (!rst_n || init) begin
      beats.delete();
    end else begin
      for (int unsigned c = 0; c < NumChan; c++) begin
        if (lrd_take[c]) begin
          automatic longint unsigned lat = 2 + $urandom % 30;
          for (int unsigned b = 0; b < lrd_bytes[c] / 16; b++) begin
            automatic beat_t beat;
            beat.chan = c;
            beat.addr = lrd_addr[c] + 16 * b;
            beat.due = now + lat + b;
            beats.push_back(beat);
          end
        end
      end
      if (beats.size() != 0 && beats[0].due <= now && ($urandom % 4) != 0) begin
        lrsp_valid[beats[0].chan] <= 1'b1;
        lrsp_chan <= ChanW'(beats[0].chan);
        lrsp_data <= {host_qword(beats[0].addr + 8), host_qword(beats[0].addr)};
        void'(beats.pop_front());
      end
    end
    lrd_pick <= $urandom % NumChan;
  end

  // REFERENCE WALK
  // The segments of a command from the walk rules: a data part of
  // ld_prp_bytes per block, cut at the page ends of the PRP pages or of the
  // SGL data block, then a metadata part of ld_meta_bytes from MPTR, also cut
  // at its page ends. Only the last segment of a block carries the end flag.
  typedef struct {
    longint unsigned addr;
    int unsigned     bytes;
    bit              last;
  } seg_t;

  typedef struct {
    bit              sgl;
    bit              write;
    int unsigned     blocks;
    int unsigned     prp_bytes;
    int unsigned     meta_bytes;
    longint unsigned prp1;
    longint unsigned prp2;
    longint unsigned mptr;
    int unsigned     entries;
    seg_t            segs[$];
  } cmd_t;

  function automatic void cut_part(ref seg_t segs[$], input longint unsigned pages[$],
                                   ref int unsigned page, ref int unsigned off,
                                   input int unsigned bytes, input bit end_block,
                                   input bit one_run);
    int unsigned left;
    left = bytes;
    while (left != 0) begin
      automatic seg_t seg;
      automatic int unsigned room = 4096 - off;
      seg.bytes = (left < room) ? left : room;
      seg.addr = (one_run ? pages[0] + longint'(page) * 4096 : pages[page]) + off;
      left -= seg.bytes;
      seg.last = end_block && (left == 0);
      segs.push_back(seg);
      off += seg.bytes;
      if (off == 4096) begin
        off  = 0;
        page = page + 1;
      end
    end
  endfunction

  function automatic cmd_t make_cmd(int unsigned kind);
    cmd_t            cmd;
    longint unsigned pages      [$];
    longint unsigned total;
    int unsigned     off;
    int unsigned     npages;
    int unsigned     page;
    int unsigned     moff;
    int unsigned     mpage;
    longint unsigned meta_pages [$];
    int unsigned     sizes      [3] = '{512, 520, 4096};
    int unsigned     metas      [4] = '{0, 8, 16, 64};

    cmd.sgl = (kind % 3) == 2;
    cmd.write = !cmd.sgl && ($urandom % 2);
    cmd.blocks = 1 + $urandom % 8;
    cmd.prp_bytes = sizes[$urandom%3];
    cmd.meta_bytes = metas[$urandom%4];
    total = longint'(cmd.blocks) * cmd.prp_bytes;

    // data pages
    if (cmd.sgl) begin
      off = $urandom % 4096;
      cmd.prp1 = alloc_page() + off;
      npages = int'((off + total + 4095) / 4096);
      for (int unsigned p = 1; p < npages; p++) void'(alloc_page());
      pages.push_back(cmd.prp1 & ~64'hFFF);
      cmd.prp2 = {SglTypeData, 4'h0, 24'h0, 32'(total)};
      cmd.entries = 0;
    end else begin
      off = 4 * ($urandom % 1024);
      npages = int'((off + total + 4095) / 4096);
      for (int unsigned p = 0; p < npages; p++) pages.push_back(alloc_page());
      cmd.prp1 = pages[0] + off;
      cmd.entries = npages - 1;
      if (npages == 2) begin
        cmd.prp2 = pages[1];
      end else if (npages > 2) begin
        // the list ends before qword 511, so it has no chain pointer
        automatic longint unsigned list = alloc_page();
        automatic int unsigned slot = $urandom % (511 - cmd.entries);
        cmd.prp2 = list + 8 * slot;
        for (int unsigned e = 1; e < npages; e++) hmem[cmd.prp2+8*(e-1)] = pages[e];
      end else begin
        cmd.prp2 = alloc_page();
      end
    end

    // metadata buffer, dword aligned for PRP
    moff = cmd.sgl ? $urandom % 4096 : 4 * ($urandom % 1024);
    cmd.mptr = alloc_page() + moff;
    void'(alloc_page());
    void'(alloc_page());
    meta_pages.push_back(cmd.mptr & ~64'hFFF);

    page  = 0;
    mpage = 0;
    for (int unsigned b = 0; b < cmd.blocks; b++) begin
      cut_part(cmd.segs, pages, page, off, cmd.prp_bytes, cmd.meta_bytes == 0, cmd.sgl);
      if (cmd.meta_bytes != 0) cut_part(cmd.segs, meta_pages, mpage, moff, cmd.meta_bytes, 1, 1);
    end
    return cmd;
  endfunction

  // CHANNELS
  typedef enum int unsigned {
    CH_IDLE,
    CH_LIVE,
    CH_DONE,
    CH_GONE
  } chan_state_e;

  chan_state_e     state    [NumChan];
  cmd_t            cmds     [NumChan];
  int unsigned     got      [NumChan];  // segments received of the command
  int unsigned     blk_ends [NumChan];
  longint unsigned last_seg [NumChan];
  longint unsigned wait_till[NumChan];
  bit              early    [NumChan];  // release while the channel is in the pipeline
  seg_t            queue    [NumChan]   [$];
  int unsigned     started = 0;
  int unsigned     finished = 0;
  int unsigned     cut_short = 0;
  int unsigned     inits = 0;
  int unsigned     checked = 0;  // segments compared
  int unsigned     at_write = 0;  // releases and inits at the write stage of the channel
  int unsigned     before_write = 0;  // the same at an earlier stage

  // The engine's pipeline stages hold a channel from its pick to its write.
  function automatic bit in_pipe(int unsigned c);
    return (dut.pick_valid && dut.pick[c]) || (dut.rd_valid && dut.rd_chan == ChanW'(c)) ||
        (dut.cut_valid && dut.cut_chan == ChanW'(c)) || (dut.wb_valid && dut.wb_chan == ChanW'(c));
  endfunction

  always_comb begin
    for (int unsigned c = 0; c < NumChan; c++) busy[c] = (state[c] == CH_LIVE) || (state[c] == CH_DONE);
  end

  // SEGMENT QUEUES
  // Counted at emit, filled by the write stage, emptied at random, and
  // cleared with the channel as pln_xfer does.
  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < NumChan; c++) begin
      if (!rst_n || init || release_chan[c]) seg_count[c] <= '0;
      else seg_count[c] <= seg_count[c] + SegCntW'(emit[c]) - SegCntW'(seg_take[c]);
    end
  end

  // Every segment is compared with the reference when it is written. A
  // segment may still be written in the cycle of its channel's release.
  always @(posedge clk) begin
    seg_take <= '0;
    if (rst_n) begin
      for (int unsigned c = 0; c < NumChan; c++) begin
        if (seg_take[c]) void'(queue[c].pop_front());
        if (seg_blk[c]) blk_ends[c]++;
        if (list_fail[c]) fail($sformatf("channel %0d: list failure", c));
      end
      if (wq_valid) begin
        automatic int unsigned c = wq_chan;
        automatic seg_t seg;
        seg.addr = wq_data[SegW-1:LenW+1];
        seg.bytes = wq_data[LenW:1];
        seg.last = wq_data[0];
        if (wq_data[QueW-1]) fail($sformatf("channel %0d: drop flag", c));
        if (state[c] != CH_LIVE && !(init || release_chan[c])) begin
          fail($sformatf("channel %0d: segment %h+%0d with no command walking", c, seg.addr,
                         seg.bytes));
        end else if (got[c] >= cmds[c].segs.size()) begin
          fail($sformatf("channel %0d: segment past the last one", c));
        end else begin
          automatic seg_t want = cmds[c].segs[got[c]];
          if (seg.addr != want.addr || seg.bytes != want.bytes || seg.last != want.last)
            fail($sformatf(
                 "channel %0d segment %0d: %h+%0d last %0d, expected %h+%0d last %0d",
                 c,
                 got[c],
                 seg.addr,
                 seg.bytes,
                 seg.last,
                 want.addr,
                 want.bytes,
                 want.last
                 ));
          got[c]++;
          checked++;
          last_seg[c] = now;
          if (!(init || release_chan[c])) queue[c].push_back(seg);
          if (got[c] == cmds[c].segs.size() && state[c] == CH_LIVE) state[c] = CH_DONE;
        end
      end
      for (int unsigned c = 0; c < NumChan; c++) begin
        if ((init || release_chan[c]) && in_pipe(c)) begin
          if (dut.wb_valid && dut.wb_chan == ChanW'(c)) at_write++;
          else before_write++;
        end
        if (init || release_chan[c]) queue[c].delete();
        seg_take[c] <= (queue[c].size() != 0) && ($urandom % 3 != 0);
      end
    end
  end

  // STIMULUS
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    init = 1'b0;
    halt = 1'b0;
    load = '0;
    release_chan = '0;
    list_stop = '0;
    sgl_stop = '0;
    ld_write = 1'b0;
    ld_nblk = '0;
    ld_prp1 = '0;
    ld_prp2 = '0;
    ld_mptr = '0;
    ld_psdt = '0;
    ld_skip = '0;
    ld_entries = '0;
    ld_prp_bytes = '0;
    ld_meta_bytes = '0;
    foreach (state[c]) begin
      state[c] = CH_IDLE;
      wait_till[c] = 0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    while (finished + cut_short < Commands) begin
      @(negedge clk);
      load = '0;
      release_chan = '0;
      init = 1'b0;
      halt = 1'b0;
      list_stop = '0;
      sgl_stop = '0;

      // A channel stops now and then, and its walk goes on once the stop falls.
      // A channel that is not busy holds both stops, as in pln_xfer, because a
      // list read planned in the release cycle is still offered in the clear
      // cycle, and its beats would land in the ring of the next command.
      for (int unsigned c = 0; c < NumChan; c++) begin
        if (state[c] == CH_IDLE || state[c] == CH_GONE) begin
          list_stop[c] = 1'b1;
          sgl_stop[c]  = 1'b1;
        end else if (state[c] == CH_LIVE && ($urandom % 16) == 0) begin
          list_stop[c] = 1'b1;
          sgl_stop[c]  = 1'b1;
        end
      end

      // Init clears every channel, here only while no list beat is on its way.
      // It comes under halt, which stops every channel as in pln_xfer.
      if (($urandom % 800) == 0 && list_quiet == '1 && beats.size() == 0 && dut.u_list.lrsp_valid == '0) begin
        init = 1'b1;
        halt = 1'b1;
        list_stop = '1;
        sgl_stop = '1;
        inits++;
        for (int unsigned c = 0; c < NumChan; c++) begin
          if (state[c] == CH_LIVE) cut_short++;
          if (state[c] == CH_DONE) finished++;
          if (state[c] == CH_LIVE || state[c] == CH_DONE) begin
            state[c] = CH_GONE;
            wait_till[c] = now + 2 + $urandom % 6;
          end
        end
        continue;
      end

      for (int unsigned c = 0; c < NumChan; c++) begin
        case (state[c])
          CH_IDLE, CH_GONE: begin
            if (now >= wait_till[c] && load == '0 && ($urandom % 4) == 0) begin
              cmds[c] = make_cmd($urandom);
              load[c] = 1'b1;
              ld_write = cmds[c].write;
              ld_nblk = BlkW'(cmds[c].blocks - 1);
              ld_prp1 = cmds[c].prp1;
              ld_prp2 = cmds[c].prp2;
              ld_mptr = cmds[c].mptr;
              ld_psdt = cmds[c].sgl ? 2'b01 : PsdtPrp;
              ld_entries = EntW'(cmds[c].entries);
              ld_prp_bytes = LenW'(cmds[c].prp_bytes);
              ld_meta_bytes = 7'(cmds[c].meta_bytes);
              got[c] = 0;
              blk_ends[c] = 0;
              last_seg[c] = now;
              early[c] = ($urandom % 3) == 0;
              state[c] = CH_LIVE;
              started++;
            end
          end
          CH_LIVE: begin
            // A release lands in the pipeline, at the write stage or before it.
            if (early[c] && list_quiet[c] && in_pipe(c) && ($urandom % 4) == 0) begin
              release_chan[c] = 1'b1;
              state[c] = CH_GONE;
              wait_till[c] = now + 2 + $urandom % 6;
              cut_short++;
            end else if (now - last_seg[c] > StallLimit) begin
              fail($sformatf("channel %0d: no segment for %0d cycles, %0d of %0d", c, StallLimit,
                             got[c], cmds[c].segs.size()));
              $display("FAIL tb_xfer_walk: %0d errors", errors);
              $finish;
            end
          end
          CH_DONE: begin
            if (now - last_seg[c] > 4 + $urandom % 8) begin
              if (blk_ends[c] != cmds[c].blocks)
                fail($sformatf("channel %0d: %0d block ends for %0d blocks", c, blk_ends[c],
                               cmds[c].blocks));
              release_chan[c] = 1'b1;
              state[c] = CH_GONE;
              wait_till[c] = now + 2 + $urandom % 6;
              finished++;
            end
          end
          default: ;
        endcase
      end
    end

    // The last cycle may have loaded or released a channel.
    @(negedge clk);
    load = '0;
    release_chan = '0;
    init = 1'b0;
    halt = 1'b0;

    repeat (20) @(posedge clk);
    $display(
        "tb_xfer_walk: %0d commands loaded, %0d walked to the end, %0d released early, %0d inits, %0d segments",
        started, finished, cut_short, inits, checked);
    $display("tb_xfer_walk: %0d releases or inits at the write stage, %0d before it", at_write,
             before_write);
    if (finished < Commands / 2) fail("fewer than half of the commands walked to the end");
    if (at_write == 0 || before_write == 0) fail("no release met the channel in the pipeline");
    if (errors == 0) $display("PASS tb_xfer_walk");
    else $display("FAIL tb_xfer_walk: %0d errors", errors);
    $finish;
  end

endmodule
