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
  localparam longint unsigned PageBase = 64'h0000_0002_0000_0000;

  // A channel waits for its head through the segment read port and then for
  // its data read, each granted round robin over the other channels.
  localparam int unsigned WaitBound = 2 * (NumChan - 1) + 2;

  `include "tb_xfer_env.svh"

  // Requests are taken every cycle, so the unit alone decides the order.
  initial eager = 1'b1;

  // NAMESPACE
  // 512-byte blocks with 8 bytes of metadata in a separate buffer, so every
  // block is read as two segments.
  initial begin
    mbox_if.ns_fmt = '0;
    mbox_if.ns_fmt[0] = ns_format(1'b0, 7'd8, 1'b0, 2'd0);
  end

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
    clear_cmd(ctx);
  endtask

  // NO ERRORS
  // Every block carries data and passes, and no command is cancelled.
  always @(posedge clk) begin
    if (rst_n && pi_if.job_valid && (pi_if.job.nodata || pi_if.job.flag)) begin
      $error("ctx %0d: job of block %0d without data or flagged", pi_if.job.ctx, pi_if.job.blk);
      errors++;
    end
    if (rst_n && be_if.cancel_valid) begin
      $error("cancel of ctx %0d", be_if.cancel_tag);
      errors++;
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

  // SCENARIO
  // Eight writes start together and eight reads follow, so both host
  // directions empty segment heads at once.
  initial begin
    start_unit();

    for (int unsigned i = 0; i < Cmds; i++) make_cmd(i, i < Cmds / 2, ($urandom % 1024) * 4);
    for (int unsigned i = 0; i < Cmds; i++) go(i);

    wait_events(Cmds, 100000, "timeout");

    for (int unsigned i = 0; i < Cmds; i++) begin
      if (!ev_seen[i] || ev_status[i] != ST_SUCCESS) begin
        $error("ctx %0d: event %0d status %h", i, ev_seen[i], ev_status[i]);
        errors++;
      end
      check_segs(i, 1'b0);
    end
    check_idle();
    $display("most data reads passing a waiting channel: %0d (bound %0d)", worst, WaitBound);
    report("tb_xfer_fair");
  end

endmodule
