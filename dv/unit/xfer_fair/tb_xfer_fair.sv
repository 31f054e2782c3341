// Unit testbench of pln_xfer that checks the share of host reads among busy channels.
module tb_xfer_fair;
  import pln_pkg::*;

  localparam int unsigned NumIoCtx = 32;
  localparam int unsigned Cmds = 16;
  localparam int unsigned Blocks = 24;
  localparam int unsigned ListLat = 40;
  localparam int unsigned DataLat = 20;
  localparam int unsigned BeLat = 20;
  localparam int unsigned WdoneLat = 20;
  localparam int unsigned ResLat = 4;
  localparam int unsigned StagePages = 112;

  // A channel waits for its head through the segment read port and then for
  // its data read, each granted round robin over the other channels.
  localparam int unsigned WaitBound = 2 * (NumChan - 1) + 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned now = 0;

  always #1 clk = ~clk;
  always @(posedge clk) now <= now + 1;

  pln_ctrl_if ctrl_if ();
  pln_xfer_if xfer_if ();
  pln_ctx_if ctx_if ();
  pln_mbox_if mbox_if ();
  pln_dma_if dma_if ();
  pln_stage_if stage_if ();
  pln_pi_if pi_if ();
  pln_be_if be_if ();

  pln_xfer #(
      .NumIoCtx(NumIoCtx)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctrl_if (ctrl_if),
      .xfer_if (xfer_if),
      .ctx_if  (ctx_if),
      .mbox_if (mbox_if),
      .dma_if  (dma_if),
      .stage_if(stage_if),
      .pi_if   (pi_if),
      .be_if   (be_if)
  );

  // SCENARIO STATE
  typedef struct {
    longint unsigned addr;
    int unsigned     bytes;
    bit              last;
  } seg_t;

  typedef struct {
    int unsigned  due;
    int unsigned  chan;
    logic [127:0] data;
    bit           last;
  } beat_t;

  typedef struct {
    int unsigned due;
    int unsigned chan;
  } event_t;

  typedef struct {
    int unsigned due;
    pi_res_t     res;
  } res_t;

  sqe_t            sqes                [NumIoCtx];
  seg_t            expect_seg          [NumIoCtx]         [$];
  seg_t            got_seg             [NumIoCtx]         [$];
  int unsigned     job_blk             [NumIoCtx];
  bit              ev_seen             [NumIoCtx];
  status_t         ev_status           [NumIoCtx];
  longint unsigned hmem                [longint unsigned];
  longint unsigned next_page = 64'h0000_0002_0000_0000;
  int unsigned     dispatch_q          [       $];
  beat_t           list_q              [       $];
  event_t          stage_q             [       $];
  event_t          be_q                [       $];
  event_t          wdone_q             [       $];
  res_t            res_q               [       $];
  int unsigned     free_pages = StagePages;
  int unsigned     errors = 0;
  int unsigned     seed_val;

  // NAMESPACE
  // 512-byte blocks with 8 bytes of metadata in a separate buffer, so every
  // block is read as two segments.
  initial begin
    mbox_if.ns_fmt = '0;
    mbox_if.ns_fmt[0] = '{
        active: 1'b1,
        nsze: 64'd1 << 20,
        lba4k: 1'b0,
        ms: 7'd8,
        ext: 1'b0,
        pit: 2'd0,
        pi_first: 1'b0
    };
  end

  function automatic longint unsigned alloc_page();
    automatic longint unsigned page = next_page;
    next_page += 64'h2000;
    return page;
  endfunction

  // Build a command, its PRP list and its expected segments.
  task automatic make_cmd(input int unsigned ctx, input bit write, input int unsigned offset);
    sqe_t            s;
    longint unsigned total;
    int unsigned     npages;
    longint unsigned pages [$];
    longint unsigned lp;
    longint unsigned mptr;
    longint unsigned pos;

    total = longint'(Blocks) * 512 + offset;
    npages = int'((total + 4095) / 4096);
    mptr = alloc_page() + 64'h0400;

    s = '0;
    s.opc = write ? OPC_NVM_WRITE : OPC_NVM_READ;
    s.nsid = 1;
    s.cdw12 = Blocks - 1;
    s.mptr = mptr;
    for (int unsigned p = 0; p < npages; p++) pages.push_back(alloc_page());
    s.dptr1 = pages[0] + offset;
    lp = alloc_page();
    s.dptr2 = lp;
    for (int unsigned e = 1; e < npages; e++) hmem[lp+8*(e-1)] = pages[e];
    sqes[ctx] = s;

    pos = offset;
    for (int unsigned b = 0; b < Blocks; b++) begin
      automatic int unsigned left = 512;
      while (left != 0) begin
        automatic int unsigned room = 4096 - int'(pos % 4096);
        automatic int unsigned cut = (left < room) ? left : room;
        seg_t sg;
        sg.addr  = pages[pos/4096] + (pos % 4096);
        sg.bytes = cut;
        sg.last  = 1'b0;
        expect_seg[ctx].push_back(sg);
        pos += cut;
        left -= cut;
      end
      begin
        seg_t sg;
        sg.addr  = mptr + b * 8;
        sg.bytes = 8;
        sg.last  = 1'b1;
        expect_seg[ctx].push_back(sg);
      end
    end
    job_blk[ctx] = 0;
    ev_seen[ctx] = 1'b0;
  endtask

  // ENTRY READS AND EVENTS
  always @(posedge clk) begin
    ctx_if.xrd_rvalid <= ctx_if.xrd_valid && ctx_if.xrd_ready;
    if (ctx_if.xrd_valid && ctx_if.xrd_ready) ctx_if.xrd_sqe <= sqes[ctx_if.xrd_ctx];
  end
  assign ctx_if.xrd_ready = 1'b1;
  assign ctx_if.xev_ready = 1'b1;

  always @(posedge clk) begin
    if (rst_n && ctx_if.xev_valid) begin
      automatic int unsigned c = ctx_if.xev.ctx;
      if (ev_seen[c]) begin
        $error("ctx %0d: second xfer event", c);
        errors++;
      end
      ev_seen[c]   = 1'b1;
      ev_status[c] = ctx_if.xev.status;
    end
  end

  // DISPATCH
  always @(posedge clk) begin
    if (!rst_n) begin
      xfer_if.cmd_valid <= 1'b0;
    end else if (!xfer_if.cmd_valid || xfer_if.cmd_ready) begin
      if (dispatch_q.size() != 0) begin
        xfer_if.cmd_valid <= 1'b1;
        xfer_if.cmd_ctx   <= dispatch_q.pop_front();
      end else begin
        xfer_if.cmd_valid <= 1'b0;
      end
    end
  end

  // HOST
  // Requests are taken every cycle, so the unit alone decides the order.
  assign dma_if.xrd_ready = 1'b1;
  assign dma_if.xwr_ready = 1'b1;

  always @(posedge clk) begin
    if (rst_n && dma_if.xrd_valid) begin
      if (dma_if.xrd_list) begin
        automatic int unsigned due = now + ListLat;
        if (list_q.size() != 0 && list_q[$].due > due) due = list_q[$].due;
        for (int unsigned b = 0; b < dma_if.xrd_bytes / 16; b++) begin
          beat_t bt;
          automatic longint unsigned a = dma_if.xrd_addr + b * 16;
          bt.due  = due + b;
          bt.chan = dma_if.xrd_chan;
          bt.data = {
            hmem.exists(a + 8) ? hmem[a+8] : 64'hDEAD_BEEF_DEAD_BEEF,
            hmem.exists(a) ? hmem[a] : 64'hDEAD_BEEF_DEAD_BEEF
          };
          bt.last = (b == dma_if.xrd_bytes / 16 - 1);
          list_q.push_back(bt);
        end
      end else begin
        seg_t s;
        s.addr  = dma_if.xrd_addr;
        s.bytes = dma_if.xrd_bytes;
        s.last  = dma_if.xrd_blk_last;
        got_seg[dma_if.xrd_ctx].push_back(s);
        if (dma_if.xrd_blk_last) stage_q.push_back('{due: now + DataLat, chan: dma_if.xrd_chan});
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_if.lrsp_valid <= 1'b0;
    end else begin
      dma_if.lrsp_valid <= 1'b0;
      if (list_q.size() != 0 && list_q[0].due <= now) begin
        automatic beat_t bt = list_q.pop_front();
        dma_if.lrsp_valid <= 1'b1;
        dma_if.lrsp_chan  <= bt.chan;
        dma_if.lrsp_data  <= bt.data;
        dma_if.lrsp_last  <= bt.last;
        dma_if.lrsp_err   <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && dma_if.xwr_valid) begin
      seg_t s;
      s.addr  = dma_if.xwr_addr;
      s.bytes = dma_if.xwr_bytes;
      s.last  = dma_if.xwr_blk_last;
      got_seg[dma_if.xwr_ctx].push_back(s);
      wdone_q.push_back('{due: now + WdoneLat, chan: dma_if.xwr_chan});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_if.wdone_valid <= 1'b0;
    end else begin
      dma_if.wdone_valid <= 1'b0;
      if (wdone_q.size() != 0 && wdone_q[0].due <= now) begin
        automatic event_t ev = wdone_q.pop_front();
        dma_if.wdone_valid <= 1'b1;
        dma_if.wdone_chan  <= ev.chan;
        dma_if.wdone_err   <= 1'b0;
      end
    end
  end

  // STAGING
  assign stage_if.rsv_ready = stage_if.rsv_valid && (stage_if.rsv_pages <= free_pages) &&
      !ctrl_if.init_req;

  always @(posedge clk) begin
    if (rst_n && stage_if.rsv_valid && stage_if.rsv_ready) free_pages -= stage_if.rsv_pages;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_if.blk_valid <= 1'b0;
      stage_if.blk_err   <= 1'b0;
    end else begin
      stage_if.blk_valid <= 1'b0;
      stage_if.blk_err   <= 1'b0;
      if (stage_q.size() != 0 && stage_q[0].due <= now) begin
        automatic event_t ev = stage_q.pop_front();
        stage_if.blk_valid <= 1'b1;
        stage_if.blk_chan  <= ev.chan;
      end else if (be_q.size() != 0 && be_q[0].due <= now) begin
        automatic event_t ev = be_q.pop_front();
        stage_if.blk_valid <= 1'b1;
        stage_if.blk_chan  <= ev.chan;
      end
    end
  end

  // BACKEND
  assign be_if.credit_ready = 1'b1;
  assign be_if.cancel_ready = 1'b1;

  always @(posedge clk) begin
    if (rst_n && be_if.credit_valid) begin
      automatic bit found = 1'b0;
      for (int unsigned c = 0; c < NumChan; c++) begin
        if (xfer_if.chan_busy[c] && xfer_if.chan_ctx[c] == be_if.credit_tag) begin
          be_q.push_back('{due: now + BeLat, chan: c});
          found = 1'b1;
        end
      end
      if (!found) begin
        $error("credit for unbound ctx %0d", be_if.credit_tag);
        errors++;
      end
    end
    if (rst_n && be_if.cancel_valid) begin
      $error("cancel of ctx %0d", be_if.cancel_tag);
      errors++;
    end
  end

  // BLOCK PIPE
  assign pi_if.job_ready = 1'b1;

  always @(posedge clk) begin
    if (rst_n && pi_if.job_valid) begin
      automatic pi_job_t j = pi_if.job;
      res_t r;
      if (j.blk != job_blk[j.ctx] || j.nodata || j.flag) begin
        $error("ctx %0d: job of block %0d, expected %0d", j.ctx, j.blk, job_blk[j.ctx]);
        errors++;
      end
      job_blk[j.ctx]++;
      free_pages += 3;
      r.due         = now + ResLat;
      r.res         = '0;
      r.res.chan    = j.chan;
      r.res.blk     = j.blk;
      r.res.status  = ST_SUCCESS;
      res_q.push_back(r);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pi_if.res_valid <= 1'b0;
    end else begin
      pi_if.res_valid <= 1'b0;
      if (res_q.size() != 0 && res_q[0].due <= now) begin
        pi_if.res_valid <= 1'b1;
        pi_if.res       <= res_q.pop_front().res;
      end
    end
  end

  // SHARE OF DATA READS
  // A write channel with a reserved block that is not fully read must get a
  // data read before WaitBound data reads of other channels pass it.
  int unsigned pending   [NumChan];
  int unsigned passed_by [NumChan];
  int unsigned worst = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned c = 0; c < NumChan; c++) begin
        automatic bit own = dma_if.xrd_valid && !dma_if.xrd_list && dma_if.xrd_chan == ChanW'(c);
        automatic bit other = dma_if.xrd_valid && !dma_if.xrd_list && !own;
        if (own) passed_by[c] = 0;
        else if (other && pending[c] != 0) passed_by[c]++;
        if (passed_by[c] > worst) worst = passed_by[c];
        if (other && passed_by[c] == WaitBound + 1) begin
          $error("%0d: channel %0d passed by %0d data reads", now, c, passed_by[c]);
          errors++;
        end
        if (stage_if.rsv_valid && stage_if.rsv_ready && stage_if.rsv_chan == ChanW'(c) &&
            sqes[xfer_if.chan_ctx[c]].opc == OPC_NVM_WRITE) begin
          if (pending[c] == 0) passed_by[c] = 0;
          pending[c]++;
        end
        if (own && dma_if.xrd_blk_last) pending[c]--;
      end
    end
  end

  // CONTROL
  initial begin
    ctrl_if.init_req = 1'b0;
    ctrl_if.halt     = 1'b0;
    ctrl_if.run      = 1'b1;
  end

  // SCENARIO
  // Eight writes start together and eight reads follow, so both host
  // directions empty segment heads at once.
  initial begin
    if (!$value$plusargs("seed=%d", seed_val)) seed_val = 1;
    void'($urandom(seed_val));
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    ctrl_if.init_req = 1'b1;
    @(posedge clk);
    ctrl_if.init_req = 1'b0;
    wait (ctrl_if.xfer_init_done);

    for (int unsigned i = 0; i < Cmds; i++) make_cmd(i, i < Cmds / 2, ($urandom % 1024) * 4);
    for (int unsigned i = 0; i < Cmds; i++) dispatch_q.push_back(i);

    fork
      begin
        for (int unsigned i = 0; i < Cmds; i++) wait (ev_seen[i]);
        repeat (50) @(posedge clk);
      end
      begin
        repeat (100000) @(posedge clk);
        $error("timeout");
        errors++;
      end
    join_any
    disable fork;

    for (int unsigned i = 0; i < Cmds; i++) begin
      if (!ev_seen[i] || ev_status[i] != ST_SUCCESS) begin
        $error("ctx %0d: event %0d status %h", i, ev_seen[i], ev_status[i]);
        errors++;
      end
      if (got_seg[i] != expect_seg[i]) begin
        $error("ctx %0d: %0d segments differ from the %0d expected", i, got_seg[i].size(),
               expect_seg[i].size());
        errors++;
      end
    end
    if (free_pages != StagePages) begin
      $error("staging pages leaked: %0d free", free_pages);
      errors++;
    end
    if (!ctrl_if.xfer_idle) begin
      $error("not idle at the end");
      errors++;
    end
    $display("most data reads passing a waiting channel: %0d (bound %0d)", worst, WaitBound);
    if (errors == 0) $display("PASS tb_xfer_fair");
    else $display("FAIL tb_xfer_fair: %0d errors", errors);
    $finish;
  end

endmodule
