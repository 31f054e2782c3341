// Unit testbench of pln_xfer with behavioural host memory, staging, block pipe and backend.
module tb_xfer;
  import pln_pkg::*;

  localparam int unsigned NumIoCtx = 32;
  localparam int unsigned PerfCmds = 32;

  // Latencies, and in the throughput run a 16-byte-per-cycle model of each data path.
  int unsigned ListLat = 40;
  int unsigned DataLat = 60;
  int unsigned BeLat = 50;
  int unsigned WdoneLat = 30;
  bit          perf = 1'b0;
  int unsigned host_free_at = 0;
  int unsigned be_free_at = 0;
  int unsigned pipe_free_at = 0;
  localparam int unsigned ResLat = 12;
  localparam int unsigned StagePages = 112;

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
    bit           err;
  } beat_t;

  typedef struct {
    int unsigned due;
    int unsigned chan;
    bit          err;
  } event_t;

  typedef struct {
    int unsigned due;
    pi_res_t     res;
  } res_t;

  sqe_t            sqes                                [NumIoCtx];
  seg_t            expect_seg                          [NumIoCtx]         [$];
  seg_t            got_seg                             [NumIoCtx]         [$];
  int unsigned     job_blk                             [NumIoCtx];
  bit              ev_seen                             [NumIoCtx];
  status_t         ev_status                           [NumIoCtx];
  int unsigned     ev_blk                              [NumIoCtx];
  status_t         want_status                         [NumIoCtx];
  int unsigned     want_blk                            [NumIoCtx];
  bit              want_cancel                         [NumIoCtx];
  bit              cancel_seen                         [NumIoCtx];
  longint unsigned hmem                                [longint unsigned];
  longint unsigned bad_list                            [       $];
  longint unsigned bad_data                            [       $];
  longint unsigned bad_wdone                           [       $];
  bit              prefix_only                         [NumIoCtx];
  int              pi_fail_blk                         [NumIoCtx];
  status_t         pi_fail_st                          [NumIoCtx];
  bit              pipe_failed                         [NumIoCtx];
  int              flag_blk                            [NumIoCtx];
  int              want_flag                           [NumIoCtx];
  bit              blk_bad                             [ NumChan];
  longint unsigned next_page = 64'h0000_0001_0000_0000;
  int unsigned     dispatch_q                          [       $];
  beat_t           list_q                              [       $];
  event_t          stage_q                             [       $];
  event_t          be_q                                [       $];
  event_t          wdone_q                             [       $];
  res_t            res_q                               [       $];
  int unsigned     free_pages = StagePages;
  int unsigned     errors = 0;
  int unsigned     seed_val;
  longint unsigned mptr_next = 0;

  // NAMESPACES
  initial begin
    mbox_if.ns_fmt = '0;
    mbox_if.ns_fmt[0] = '{
        active: 1'b1,
        nsze: 64'd1 << 20,
        lba4k: 1'b0,
        ms: 7'd0,
        ext: 1'b0,
        pit: 2'd0,
        pi_first: 1'b0
    };
    mbox_if.ns_fmt[1] = '{
        active: 1'b1,
        nsze: 64'd1 << 20,
        lba4k: 1'b1,
        ms: 7'd0,
        ext: 1'b0,
        pit: 2'd0,
        pi_first: 1'b0
    };
    mbox_if.ns_fmt[2] = '{
        active: 1'b1,
        nsze: 64'd1 << 20,
        lba4k: 1'b0,
        ms: 7'd8,
        ext: 1'b0,
        pit: 2'd1,
        pi_first: 1'b0
    };
    mbox_if.ns_fmt[3] = '{
        active: 1'b1,
        nsze: 64'd1 << 20,
        lba4k: 1'b1,
        ms: 7'd16,
        ext: 1'b1,
        pit: 2'd1,
        pi_first: 1'b0
    };
  end

  function automatic longint unsigned alloc_page();
    automatic longint unsigned page = next_page;
    next_page += 64'h3000;
    return page;
  endfunction

  function automatic int unsigned stage_pages_of(input bit to_media, input logic lba4k,
                                                 input logic [6:0] ms, input pi_op_e op);
    automatic int unsigned bytes = lba4k ? 4096 : 512;
    if (!to_media) bytes += ms;
    else if (op != PI_OP_INSERT) bytes += ms;
    return (bytes + 255) / 256;
  endfunction

  // Split a host range at 4 KiB boundaries.
  function automatic void push_range(input int unsigned ctx, input longint unsigned addr,
                                     input int unsigned bytes, input bit last);
    while (bytes != 0) begin
      automatic int unsigned room = 4096 - (addr % 4096);
      automatic int unsigned cut = (bytes < room) ? bytes : room;
      seg_t s;
      s.addr  = addr;
      s.bytes = cut;
      s.last  = last && (cut == bytes);
      expect_seg[ctx].push_back(s);
      addr += cut;
      bytes -= cut;
    end
  endfunction

  // Build a command, its PRP list in host memory and its expected segments.
  task automatic make_cmd(input int unsigned ctx, input bit write, input int unsigned ns,
                          input int unsigned nblk, input int unsigned offset,
                          input int unsigned list_off, input bit pract, input int fail_entry);
    sqe_t            s;
    ns_fmt_t         f;
    int unsigned     data;
    int unsigned     ms_host;
    int unsigned     prp_bpb;
    int unsigned     meta_bpb;
    longint unsigned total;
    int unsigned     npages;
    longint unsigned pages     [$];
    longint unsigned mptr;
    longint unsigned lp;
    longint unsigned prev_lp;
    int unsigned     fail_e;
    longint unsigned pos;
    int unsigned     remaining;
    int unsigned     fail_blk;
    bit              have_fail;

    f = mbox_if.ns_fmt[ns];
    data = f.lba4k ? 4096 : 512;
    ms_host = f.ms;
    if (pract && f.pit != 0 && f.ms == 8) ms_host = 0;
    prp_bpb        = (f.ext || ms_host == 0) ? data + ms_host : data;
    meta_bpb       = (f.ext || ms_host == 0) ? 0 : ms_host;
    total          = longint'(nblk) * prp_bpb + offset;
    npages         = int'((total + 4095) / 4096);

    s              = '0;
    s.opc          = write ? OPC_NVM_WRITE : OPC_NVM_READ;
    s.nsid         = ns + 1;
    s.cdw12        = nblk - 1;
    s.cdw12[29]    = pract;
    s.cdw12[28:26] = 3'b111;
    s.cdw14        = 32'h1000 + ctx * 32'h100;
    s.cdw15        = 32'hFFFF_0000 | ctx;
    mptr           = (mptr_next != 0) ? mptr_next : alloc_page() + 64'h0FC0;
    mptr_next      = 0;
    s.mptr         = mptr;

    for (int unsigned p = 0; p < npages; p++) pages.push_back(alloc_page());
    s.dptr1   = pages[0] + offset;
    have_fail = 1'b0;
    fail_blk  = 0;
    if (npages == 2) begin
      s.dptr2 = pages[1];
    end else if (npages > 2) begin
      lp = alloc_page() + list_off;
      s.dptr2 = lp;
      remaining = npages - 1;
      prev_lp = 0;
      for (int unsigned e = 1; e < npages; e++) begin
        if ((lp % 4096) == 4088 && remaining > 1) begin
          automatic longint unsigned next_list = alloc_page();
          hmem[lp] = next_list;
          lp = next_list;
        end
        hmem[lp] = pages[e];
        if (fail_entry == int'(e)) begin
          bad_list.push_back(lp & ~64'hF);
          // The lost beat may also hold the entry before this one.
          fail_e = (lp[3] && e > 1 && prev_lp == lp - 8) ? e - 1 : e;
          pos = longint'(fail_e) * 4096 - offset;
          fail_blk = int'(pos / prp_bpb);
          have_fail = 1'b1;
        end
        prev_lp = lp;
        lp += 8;
        remaining--;
      end
    end
    sqes[ctx] = s;

    // expected segments up to the failing block
    pos = 0;
    for (int unsigned b = 0; b < nblk; b++) begin
      automatic int unsigned left = prp_bpb;
      if (have_fail && b >= fail_blk) break;
      while (left != 0) begin
        automatic longint unsigned spos = pos + offset;
        automatic int unsigned page = int'(spos / 4096);
        automatic int unsigned room = 4096 - int'(spos % 4096);
        automatic int unsigned cut = (left < room) ? left : room;
        seg_t sg;
        sg.addr  = pages[page] + (spos % 4096);
        sg.bytes = cut;
        sg.last  = (cut == left) && (meta_bpb == 0);
        expect_seg[ctx].push_back(sg);
        pos += cut;
        left -= cut;
      end
      if (meta_bpb != 0) push_range(ctx, mptr + b * meta_bpb, meta_bpb, 1'b1);
    end
    want_status[ctx] = have_fail ? ST_DATA_XFER_ERROR : ST_SUCCESS;
    want_blk[ctx]    = have_fail ? fail_blk : 0;
    want_cancel[ctx] = have_fail && !write;
    job_blk[ctx]     = 0;
    pi_fail_blk[ctx] = -1;
    flag_blk[ctx]    = -1;
    want_flag[ctx]   = -1;
  endtask

  task automatic go(input int unsigned ctx);
    dispatch_q.push_back(ctx);
  endtask

  // ENTRY READS AND EVENTS
  always @(posedge clk) begin
    ctx_if.xrd_rvalid <= ctx_if.xrd_valid && ctx_if.xrd_ready;
    if (ctx_if.xrd_valid && ctx_if.xrd_ready) ctx_if.xrd_sqe <= sqes[ctx_if.xrd_ctx];
  end
  assign ctx_if.xrd_ready = 1'b1;
  always @(posedge clk) ctx_if.xev_ready <= perf || (($urandom % 4) != 0);

  always @(posedge clk) begin
    if (rst_n && ctx_if.xev_valid && ctx_if.xev_ready) begin
      automatic int unsigned c = ctx_if.xev.ctx;
      if (ev_seen[c]) begin
        $error("ctx %0d: second xfer event", c);
        errors++;
      end
      ev_seen[c]   = 1'b1;
      ev_status[c] = ctx_if.xev.status;
      ev_blk[c]    = ctx_if.xev.blk;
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

  // HOST READS
  // Like pln_dma, the models take no request under halt.
  bit xrd_ready_rnd;
  always @(posedge clk) xrd_ready_rnd <= perf || (($urandom % 5) != 0);
  assign dma_if.xrd_ready = xrd_ready_rnd && !ctrl_if.halt;

  always @(posedge clk) begin
    if (rst_n && dma_if.xrd_valid && dma_if.xrd_ready) begin
      if (dma_if.xrd_list) begin
        automatic int unsigned beats = dma_if.xrd_bytes / 16;
        automatic int unsigned due = now + ListLat;
        if (dma_if.xrd_addr[3:0] != 0 || dma_if.xrd_bytes == 0 || dma_if.xrd_bytes > 64 ||
            (dma_if.xrd_bytes % 16) != 0 ||
            ((dma_if.xrd_addr % 4096) + dma_if.xrd_bytes) > 4096) begin
          $error("bad list read %h %0d", dma_if.xrd_addr, dma_if.xrd_bytes);
          errors++;
        end
        if (list_q.size() != 0 && list_q[$].due > due) due = list_q[$].due;
        for (int unsigned b = 0; b < beats; b++) begin
          beat_t bt;
          automatic longint unsigned a = dma_if.xrd_addr + b * 16;
          bt.due = due + b;
          bt.chan = dma_if.xrd_chan;
          bt.data = {
            hmem.exists(a + 8) ? hmem[a+8] : 64'hDEAD_BEEF_DEAD_BEEF,
            hmem.exists(a) ? hmem[a] : 64'hDEAD_BEEF_DEAD_BEEF
          };
          bt.last = (b == beats - 1);
          bt.err = 1'b0;
          foreach (bad_list[i]) if (bad_list[i] == a) bt.err = 1'b1;
          list_q.push_back(bt);
        end
      end else begin
        seg_t   s;
        event_t ev;
        s.addr  = dma_if.xrd_addr;
        s.bytes = dma_if.xrd_bytes;
        s.last  = dma_if.xrd_blk_last;
        got_seg[dma_if.xrd_ctx].push_back(s);
        foreach (bad_data[i]) if (bad_data[i] == dma_if.xrd_addr) blk_bad[dma_if.xrd_chan] = 1'b1;
        if (perf) begin
          host_free_at = ((host_free_at > now + DataLat) ? host_free_at : now + DataLat) +
              (dma_if.xrd_bytes + 15) / 16;
        end
        if (dma_if.xrd_blk_last) begin
          ev.due  = perf ? host_free_at : now + DataLat;
          ev.chan = dma_if.xrd_chan;
          ev.err  = blk_bad[dma_if.xrd_chan];
          if (stage_q.size() != 0 && stage_q[$].due > ev.due) ev.due = stage_q[$].due;
          stage_q.push_back(ev);
          blk_bad[dma_if.xrd_chan] = 1'b0;
        end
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
        dma_if.lrsp_err   <= bt.err;
      end
    end
  end

  // HOST WRITES
  bit xwr_ready_rnd;
  always @(posedge clk) xwr_ready_rnd <= perf || (($urandom % 3) != 0);
  assign dma_if.xwr_ready = xwr_ready_rnd && !ctrl_if.halt;

  always @(posedge clk) begin
    if (rst_n && dma_if.xwr_valid && dma_if.xwr_ready) begin
      seg_t   s;
      event_t ev;
      s.addr  = dma_if.xwr_addr;
      s.bytes = dma_if.xwr_bytes;
      s.last  = dma_if.xwr_blk_last;
      got_seg[dma_if.xwr_ctx].push_back(s);
      ev.due  = now + WdoneLat;
      ev.chan = dma_if.xwr_chan;
      ev.err  = 1'b0;
      foreach (bad_wdone[i]) if (bad_wdone[i] == dma_if.xwr_addr) ev.err = 1'b1;
      if (wdone_q.size() != 0 && wdone_q[$].due > ev.due) ev.due = wdone_q[$].due;
      wdone_q.push_back(ev);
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
        dma_if.wdone_err   <= ev.err;
      end
    end
  end

  // STAGING
  // Like pln_stage, the model grants nothing while init_req clears it.
  logic stage_clr_q;
  always @(posedge clk) stage_clr_q <= ctrl_if.init_req;
  assign stage_if.rsv_ready = stage_if.rsv_valid && (stage_if.rsv_pages <= free_pages) &&
      !ctrl_if.init_req && !stage_clr_q;

  always @(posedge clk) begin
    if (rst_n && stage_if.rsv_valid && stage_if.rsv_ready) free_pages -= stage_if.rsv_pages;
  end

  // A block whose host reads failed is reported with blk_err, in order with
  // the other blocks of its channel.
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
        stage_if.blk_err   <= ev.err;
      end else if (be_q.size() != 0 && be_q[0].due <= now) begin
        automatic event_t ev = be_q.pop_front();
        stage_if.blk_valid <= 1'b1;
        stage_if.blk_chan  <= ev.chan;
      end
    end
  end

  // BACKEND
  always @(posedge clk) be_if.credit_ready <= perf || (($urandom % 4) != 0);
  assign be_if.cancel_ready = 1'b1;

  always @(posedge clk) begin
    // Under halt the backend drops credits and the blocks it has not sent.
    if (ctrl_if.halt) be_q.delete();
    if (rst_n && be_if.credit_valid && be_if.credit_ready && !ctrl_if.halt) begin
      event_t ev;
      automatic bit found = 1'b0;
      for (int unsigned c = 0; c < NumChan; c++) begin
        if (xfer_if.chan_busy[c] && xfer_if.chan_ctx[c] == be_if.credit_tag) begin
          ev.chan = c;
          found   = 1'b1;
        end
      end
      if (!found) begin
        $error("credit for unbound ctx %0d", be_if.credit_tag);
        errors++;
      end
      ev.due = now + BeLat;
      if (perf) begin
        be_free_at = ((be_free_at > now + BeLat) ? be_free_at : now + BeLat) + 256;
        ev.due = be_free_at;
      end
      ev.err = 1'b0;
      if (be_q.size() != 0 && be_q[$].due > ev.due) ev.due = be_q[$].due;
      be_q.push_back(ev);
    end
    if (rst_n && be_if.cancel_valid && be_if.cancel_ready) begin
      cancel_seen[be_if.cancel_tag] = 1'b1;
      // After a cancel the backend starts no block of the command, credited or not.
      for (int i = be_q.size() - 1; i >= 0; i--) begin
        if (xfer_if.chan_ctx[be_q[i].chan] == be_if.cancel_tag) be_q.delete(i);
      end
    end
  end

  // BLOCK PIPE
  bit job_ready_rnd;
  always @(posedge clk) job_ready_rnd <= ($urandom % 3) != 0;
  assign pi_if.job_ready = perf ? (pipe_free_at <= now) : job_ready_rnd;

  always @(posedge clk) begin
    if (rst_n && pi_if.job_valid && pi_if.job_ready) begin
      automatic pi_job_t j = pi_if.job;
      res_t r;
      automatic int unsigned c = j.ctx;
      if (j.blk != job_blk[c]) begin
        $error("ctx %0d: job block %0d, expected %0d", c, j.blk, job_blk[c]);
        errors++;
      end
      if (j.first != (j.blk == 0) || j.to_media != (sqes[c].opc == OPC_NVM_WRITE)) begin
        $error("ctx %0d: job flags", c);
        errors++;
      end
      if (j.nodata && !j.flag) begin
        $error("ctx %0d: block %0d without data is not flagged", c, j.blk);
        errors++;
      end
      if (j.pit == 2'd1 && j.reftag != sqes[c].cdw14 + j.blk) begin
        $error("ctx %0d: reference tag %h", c, j.reftag);
        errors++;
      end
      job_blk[c]++;
      if (perf) pipe_free_at = now + (j.lba4k ? 256 : 32);
      if (!j.nodata) free_pages += stage_pages_of(j.to_media, j.lba4k, j.ms, j.op);
      if (j.flag && !j.nodata) flag_blk[c] = j.blk;
      r.due         = now + ResLat;
      r.res.chan    = j.chan;
      r.res.blk     = j.blk;
      r.res.dropped = j.to_media && pipe_failed[c];
      r.res.status  = ST_SUCCESS;
      if (!r.res.dropped && pi_fail_blk[c] == int'(j.blk)) r.res.status = pi_fail_st[c];
      if (j.to_media && (j.flag || r.res.status != ST_SUCCESS)) pipe_failed[c] = 1'b1;
      res_q.push_back(r);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pi_if.res_valid <= 1'b0;
    end else begin
      pi_if.res_valid <= 1'b0;
      if (res_q.size() != 0 && res_q[0].due <= now) begin
        automatic res_t r = res_q.pop_front();
        pi_if.res_valid <= 1'b1;
        pi_if.res       <= r.res;
      end
    end
  end

  // TRACE
  always @(posedge clk) begin
    if ($test$plusargs("trace") && rst_n) begin
      if (ctx_if.xrd_valid && ctx_if.xrd_ready) $display("%0d bind ctx %0d", now, ctx_if.xrd_ctx);
      if (stage_if.rsv_valid && stage_if.rsv_ready)
        $display("%0d rsv chan %0d pages %0d", now, stage_if.rsv_chan, stage_if.rsv_pages);
      if (dma_if.xrd_valid && dma_if.xrd_ready)
        $display(
            "%0d xrd list %0d chan %0d addr %h bytes %0d last %0d",
            now,
            dma_if.xrd_list,
            dma_if.xrd_chan,
            dma_if.xrd_addr,
            dma_if.xrd_bytes,
            dma_if.xrd_blk_last
        );
      if (dma_if.lrsp_valid)
        $display(
            "%0d lrsp chan %0d data %h err %0d",
            now,
            dma_if.lrsp_chan,
            dma_if.lrsp_data,
            dma_if.lrsp_err
        );
      if (dma_if.xwr_valid && dma_if.xwr_ready)
        $display(
            "%0d xwr chan %0d addr %h bytes %0d last %0d",
            now,
            dma_if.xwr_chan,
            dma_if.xwr_addr,
            dma_if.xwr_bytes,
            dma_if.xwr_blk_last
        );
      if (stage_if.blk_valid)
        $display("%0d blk chan %0d err %0d", now, stage_if.blk_chan, stage_if.blk_err);
      if (pi_if.job_valid && pi_if.job_ready)
        $display(
            "%0d job chan %0d ctx %0d blk %0d nodata %0d flag %0d",
            now,
            pi_if.job.chan,
            pi_if.job.ctx,
            pi_if.job.blk,
            pi_if.job.nodata,
            pi_if.job.flag
        );
      if (be_if.credit_valid && be_if.credit_ready)
        $display("%0d credit %0d", now, be_if.credit_tag);
      if (ctx_if.xev_valid && ctx_if.xev_ready)
        $display(
            "%0d xev ctx %0d status %h blk %0d",
            now,
            ctx_if.xev.ctx,
            ctx_if.xev.status,
            ctx_if.xev.blk
        );
    end
  end

  // HALT
  task automatic restart_cmds(input int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      got_seg[i].delete();
      ev_seen[i]     = 1'b0;
      job_blk[i]     = 0;
      cancel_seen[i] = 1'b0;
      pipe_failed[i] = 1'b0;
      flag_blk[i]    = -1;
      go(i);
    end
  endtask

  function automatic int unsigned halt_done_count();
    int unsigned n = 0;
    for (int unsigned i = 0; i < 14; i++) n += ev_seen[i];
    return n;
  endfunction

  // No request may be raised toward a neighbour once halt has been seen.
  logic halt_q;
  logic [5:0] req_q;
  logic [5:0] req_now;

  assign req_now = {
    dma_if.xrd_valid,
    dma_if.xwr_valid,
    stage_if.rsv_valid,
    pi_if.job_valid,
    be_if.credit_valid,
    be_if.cancel_valid
  };

  always @(posedge clk) begin
    halt_q <= ctrl_if.halt;
    req_q  <= req_now;
    if (rst_n && ctrl_if.halt && halt_q && !ctrl_if.init_req && ((req_now & ~req_q) != '0)) begin
      $error("%0d request raised under halt: %b", now, req_now & ~req_q);
      errors++;
    end
  end

  // CONTROL
  initial begin
    ctrl_if.init_req = 1'b0;
    ctrl_if.halt     = 1'b0;
    ctrl_if.run      = 1'b1;
  end

  // SCENARIO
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

    if ($test$plusargs("perf")) begin
      automatic int unsigned start;
      perf     = 1'b1;
      ListLat  = 300;
      DataLat  = 300;
      BeLat    = 300;
      WdoneLat = 300;
      for (int unsigned i = 0; i < PerfCmds; i++) make_cmd(i, i[0], 1, 8, 0, 0, 1'b0, -1);
      start = now;
      for (int unsigned i = 0; i < PerfCmds; i++) go(i);
      for (int unsigned i = 0; i < PerfCmds; i++) wait (ev_seen[i]);
      $display("throughput: %0d blocks of 4 KiB in %0d cycles, %0d bytes a cycle x100",
               PerfCmds * 8, now - start, PerfCmds * 8 * 4096 * 100 / (now - start));
      $finish;
    end

    // single page, two pages, lists, a chained list, metadata, PI
    make_cmd(0, 1'b1, 1, 1, 0, 0, 1'b0, -1);
    make_cmd(1, 1'b0, 1, 1, 512, 0, 1'b0, -1);
    make_cmd(2, 1'b1, 1, 8, 0, 0, 1'b0, -1);
    make_cmd(3, 1'b0, 1, 8, 1024, 16, 1'b0, -1);
    make_cmd(4, 1'b1, 0, 24, 4092, 4080, 1'b0, -1);
    make_cmd(5, 1'b0, 0, 24, 100, 4064, 1'b0, -1);
    make_cmd(6, 1'b1, 2, 16, 2048, 8, 1'b0, -1);
    make_cmd(7, 1'b0, 2, 16, 0, 0, 1'b1, -1);
    make_cmd(8, 1'b1, 3, 6, 4000, 4072, 1'b0, -1);
    make_cmd(9, 1'b0, 3, 6, 0, 4088, 1'b1, -1);
    make_cmd(10, 1'b1, 1, 32, 0, 0, 1'b0, -1);
    make_cmd(11, 1'b0, 1, 32, 0, 0, 1'b0, -1);
    make_cmd(12, 1'b0, 1, 16, 0, 0, 1'b0, 9);
    make_cmd(13, 1'b1, 1, 16, 0, 24, 1'b0, 5);
    for (int unsigned i = 14; i < 23; i++) begin
      make_cmd(i, i[0], i % 4, 1 + ($urandom % 20), ($urandom % 1024) * 4, ($urandom % 512) * 8,
               ($urandom % 2), -1);
    end

    // metadata buffer crossing a page whose number wraps in its low half
    mptr_next = 64'h0000_003F_FFFF_FFE0;
    make_cmd(23, 1'b1, 2, 12, 0, 0, 1'b0, -1);

    // lost first list entry, so block 0 has no second page
    make_cmd(24, 1'b1, 1, 4, 512, 0, 1'b0, 1);
    make_cmd(25, 1'b0, 1, 4, 512, 0, 1'b0, 1);

    // data read error in block 5 of a write
    make_cmd(26, 1'b1, 1, 12, 0, 0, 1'b0, -1);
    bad_data.push_back(expect_seg[26][5].addr);
    want_status[26] = ST_DATA_XFER_ERROR;
    want_blk[26]    = 5;
    want_flag[26]   = 5;
    prefix_only[26] = 1'b1;

    // guard error in block 3 of a write
    make_cmd(27, 1'b1, 3, 10, 0, 0, 1'b0, -1);
    pi_fail_blk[27] = 3;
    pi_fail_st[27]  = ST_GUARD_CHECK;
    want_status[27] = ST_GUARD_CHECK;
    want_blk[27]    = 3;
    prefix_only[27] = 1'b1;

    // reference tag error in block 6 and a write error in block 4 of a read
    make_cmd(28, 1'b0, 2, 20, 0, 0, 1'b0, -1);
    pi_fail_blk[28] = 6;
    pi_fail_st[28]  = ST_REFTAG_CHECK;
    bad_wdone.push_back(expect_seg[28][8].addr);  // data of block 4
    want_status[28] = ST_DATA_XFER_ERROR;
    want_blk[28]    = 4;

    // reference tag error in block 2 of a read
    make_cmd(29, 1'b0, 3, 8, 0, 0, 1'b0, -1);
    pi_fail_blk[29] = 2;
    pi_fail_st[29]  = ST_REFTAG_CHECK;
    want_status[29] = ST_REFTAG_CHECK;
    want_blk[29]    = 2;

    // Block 4 of a write starts 4 bytes before a page end, so its first read
    // is one beat right behind the last read of block 3. The failure must be
    // charged to block 4, and block 3 must reach the media.
    make_cmd(30, 1'b1, 0, 8, 2044, 0, 1'b0, -1);
    bad_data.push_back(expect_seg[30][4].addr);
    want_status[30] = ST_DATA_XFER_ERROR;
    want_blk[30]    = 4;
    want_flag[30]   = 4;
    prefix_only[30] = 1'b1;

    for (int unsigned i = 0; i < 31; i++) go(i);

    fork
      begin
        wait (ev_seen[0] && ev_seen[1] && ev_seen[2] && ev_seen[3] && ev_seen[4] && ev_seen[5] &&
              ev_seen[6] && ev_seen[7] && ev_seen[8] && ev_seen[9] && ev_seen[10] &&
              ev_seen[11] && ev_seen[12] && ev_seen[13]);
        for (int unsigned i = 14; i < 31; i++) wait (ev_seen[i]);
        repeat (50) @(posedge clk);
      end
      begin
        repeat (200000) @(posedge clk);
        $error("timeout");
        errors++;
      end
    join_any
    disable fork;

    for (int unsigned i = 0; i < 31; i++) begin
      if (!ev_seen[i]) begin
        $error("ctx %0d: no xfer event", i);
        errors++;
        continue;
      end
      if (ev_status[i] != want_status[i] || ev_blk[i] != want_blk[i]) begin
        $error("ctx %0d: status %h blk %0d, expected %h blk %0d", i, ev_status[i], ev_blk[i],
               want_status[i], want_blk[i]);
        errors++;
      end
      if (flag_blk[i] != want_flag[i]) begin
        $error("ctx %0d: flagged block %0d, expected %0d", i, flag_blk[i], want_flag[i]);
        errors++;
      end
      if (want_cancel[i] != cancel_seen[i]) begin
        $error("ctx %0d: cancel %0d, expected %0d", i, cancel_seen[i], want_cancel[i]);
        errors++;
      end
      if (prefix_only[i] && got_seg[i].size() <= expect_seg[i].size()) begin
        for (int unsigned k = 0; k < got_seg[i].size(); k++) begin
          if (got_seg[i][k] != expect_seg[i][k]) begin
            $error("ctx %0d seg %0d differs", i, k);
            errors++;
          end
        end
        if (got_seg[i].size() != 0 && !got_seg[i][$].last) begin
          $error("ctx %0d: reads stop inside a block", i);
          errors++;
        end
      end else if (got_seg[i].size() != expect_seg[i].size()) begin
        $error("ctx %0d: %0d segments, expected %0d", i, got_seg[i].size(), expect_seg[i].size());
        errors++;
      end else begin
        for (int unsigned k = 0; k < got_seg[i].size(); k++) begin
          if (got_seg[i][k] != expect_seg[i][k]) begin
            $error("ctx %0d seg %0d: %h/%0d/%0d, expected %h/%0d/%0d", i, k, got_seg[i][k].addr,
                   got_seg[i][k].bytes, got_seg[i][k].last, expect_seg[i][k].addr,
                   expect_seg[i][k].bytes, expect_seg[i][k].last);
            errors++;
          end
        end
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

    // HALT IN MID TRAFFIC
    // The commands run again and are halted part way. The unit must go idle
    // once the models have answered what they took, and run normally after
    // init_req.
    restart_cmds(14);
    repeat (100 + $urandom % 500) @(posedge clk);
    ctrl_if.halt <= 1'b1;
    fork
      begin
        @(posedge clk);
        wait (ctrl_if.xfer_idle && list_q.size() == 0 && stage_q.size() == 0 &&
              wdone_q.size() == 0 && res_q.size() == 0);
      end
      begin
        repeat (20000) @(posedge clk);
        $error("not idle under halt");
        errors++;
      end
    join_any
    disable fork;
    $display("%0d halted, %0d of 14 commands done", now, halt_done_count());

    @(posedge clk);
    ctrl_if.init_req = 1'b1;
    @(posedge clk);
    ctrl_if.init_req = 1'b0;
    free_pages = StagePages;
    foreach (blk_bad[c]) blk_bad[c] = 1'b0;
    @(posedge clk);
    wait (ctrl_if.xfer_init_done);
    ctrl_if.halt <= 1'b0;
    @(posedge clk);
    if (!ctrl_if.xfer_idle) begin
      $error("not idle after init_req");
      errors++;
    end

    restart_cmds(14);
    fork
      begin
        for (int unsigned i = 0; i < 14; i++) wait (ev_seen[i]);
        repeat (50) @(posedge clk);
      end
      begin
        repeat (200000) @(posedge clk);
        $error("timeout after the halt");
        errors++;
      end
    join_any
    disable fork;
    for (int unsigned i = 0; i < 14; i++) begin
      if (ev_status[i] != want_status[i] || ev_blk[i] != want_blk[i]) begin
        $error("ctx %0d after the halt: status %h blk %0d, expected %h blk %0d", i, ev_status[i],
               ev_blk[i], want_status[i], want_blk[i]);
        errors++;
      end
      if (flag_blk[i] != want_flag[i]) begin
        $error("ctx %0d after the halt: flagged block %0d, expected %0d", i, flag_blk[i],
               want_flag[i]);
        errors++;
      end
      if (want_status[i] == ST_SUCCESS && got_seg[i] != expect_seg[i]) begin
        $error("ctx %0d after the halt: segments differ", i);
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
    if (errors == 0) $display("PASS tb_xfer");
    else $display("FAIL tb_xfer: %0d errors", errors);
    $finish;
  end

endmodule
