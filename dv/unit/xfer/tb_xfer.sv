// Unit testbench of pln_xfer with behavioural host memory, staging, block pipe and backend.
module tb_xfer;
  import pln_pkg::*;

  localparam int unsigned NumIoCtx = 32;
  localparam int unsigned PerfCmds = 32;
  localparam int unsigned ResLat = 12;
  localparam int unsigned StagePages = 112;
  localparam longint unsigned PageBase = 64'h0000_0001_0000_0000;

  // The throughput run raises these latencies.
  int unsigned ListLat = 40;
  int unsigned DataLat = 60;
  int unsigned BeLat = 50;
  int unsigned WdoneLat = 30;

  `include "tb_xfer_env.svh"

  // EXPECTED RESULTS
  status_t         want_status [NumIoCtx];
  int unsigned     want_blk    [NumIoCtx];
  bit              want_cancel [NumIoCtx];
  int              want_flag   [NumIoCtx];
  bit              prefix_only [NumIoCtx];
  longint unsigned mptr_next = 0;

  // NAMESPACES
  initial begin
    mbox_if.ns_fmt = '0;
    mbox_if.ns_fmt[0] = ns_format(1'b0, 7'd0, 1'b0, 2'd0);
    mbox_if.ns_fmt[1] = ns_format(1'b1, 7'd0, 1'b0, 2'd0);
    mbox_if.ns_fmt[2] = ns_format(1'b0, 7'd8, 1'b0, 2'd1);
    mbox_if.ns_fmt[3] = ns_format(1'b1, 7'd16, 1'b1, 2'd1);
    mbox_if.ns_fmt[4] = guard64_format(1'b1, 7'd16, 1'b0, 2'd1, 6'd16, 48'hFFFF_0000_C3A5);
    mbox_if.ns_fmt[5] = guard64_format(1'b0, 7'd16, 1'b1, 2'd2, 6'd40, 48'h00F0_0F0F_F00F);
    mbox_if.ns_fmt[6] = guard64_format(1'b1, 7'd32, 1'b0, 2'd1, 6'd0, 48'hFFFF_FFFF_FFFF);
    mbox_if.ns_fmt[7] = guard64_format(1'b1, 7'd16, 1'b1, 2'd3, 6'd48, 48'h8000_0000_0001);
    // zoned namespaces
    mbox_if.ns_fmt[8] = zoned_format(ns_format(1'b0, 7'd0, 1'b0, 2'd0), 6'd12);
    mbox_if.ns_fmt[9] = zoned_format(ns_format(1'b0, 7'd8, 1'b0, 2'd1), 6'd10);
    mbox_if.ns_fmt[10] = zoned_format(ns_format(1'b1, 7'd16, 1'b1, 2'd2), 6'd20);
    mbox_if.ns_fmt[11] = zoned_format(
        guard64_format(1'b1, 7'd16, 1'b0, 2'd1, 6'd16, 48'hFFFF_0000_C3A5), 6'd40);
    mbox_if.ns_fmt[12] = zoned_format(
        guard64_format(1'b0, 7'd16, 1'b1, 2'd2, 6'd40, 48'h00F0_0F0F_F00F), 6'd12);
    mbox_if.ns_fmt[13] = zoned_format(
        guard64_format(1'b1, 7'd16, 1'b1, 2'd3, 6'd16, 48'h0000_0000_FFFF), 6'd8);
    mbox_if.ns_fmt[14] = zoned_format(
        guard64_format(1'b0, 7'd16, 1'b1, 2'd1, 6'd48, 48'h0000_0000_0000), 6'd4);
    mbox_if.ns_fmt[15] = zoned_format(ns_format(1'b0, 7'd8, 1'b1, 2'd1), 6'd48);
  end

  function automatic ns_fmt_t zoned_format(input ns_fmt_t f, input logic [5:0] zse);
    f.zoned = 1'b1;
    f.zse   = zse;
    return f;
  endfunction

  function automatic ns_fmt_t guard64_format(input logic lba4k, input logic [6:0] ms,
                                             input logic ext, input logic [1:0] pit,
                                             input logic [5:0] sts, input logic [47:0] lbstm);
    ns_fmt_t f;
    f       = ns_format(lba4k, ms, ext, pit);
    f.pi64  = 1'b1;
    f.sts   = sts;
    f.lbstm = lbstm;
    return f;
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
    if (pract && f.pit != 0 && f.ms == pi_size_of(f)) ms_host = 0;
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
    s.rsvd2[63:32] = 32'hA5A5_0300 + ctx * 32'h0111;  // CDW3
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
    want_flag[ctx]   = -1;
    clear_cmd(ctx);
  endtask

  // Build a Dataset Management command with AD set whose range list of
  // (nr + 1) x 16 bytes starts at offset into its first page. The fields that
  // a range list must not use carry values that a Write would act on.
  task automatic dsm_cmd(input int unsigned ctx, input int unsigned ns, input int unsigned nr,
                         input int unsigned offset);
    sqe_t            s;
    int unsigned     bytes;
    int unsigned     first;
    longint unsigned page;

    bytes          = (nr + 1) * 16;
    first          = (offset + bytes > 4096) ? 4096 - offset : bytes;
    s              = '0;
    s.opc          = OPC_NVM_DSM;
    s.nsid         = ns + 1;
    s.cdw10        = 32'h5A00_0000 | nr;
    s.cdw11        = 32'h0000_0007;
    s.cdw12        = 32'h3D00_00FF;
    s.cdw14        = 32'h1234_5678;
    s.cdw15        = 32'hFFFF_00A5;
    s.rsvd2[63:32] = 32'hC3C3_0077;  // CDW3
    s.mptr         = alloc_page() + 64'h0040;
    page           = alloc_page();
    s.dptr1        = page + offset;
    // PRP2 is the second page when the list crosses a page, and its low
    // bits are ignored.
    s.dptr2        = alloc_page() + 64'h0ABC;
    sqes[ctx]      = s;

    push_range(ctx, s.dptr1, first, bytes == first);
    if (bytes != first) push_range(ctx, s.dptr2 & ~64'hFFF, bytes - first, 1'b1);
    want_status[ctx] = ST_SUCCESS;
    want_blk[ctx]    = 0;
    want_cancel[ctx] = 1'b0;
    want_flag[ctx]   = -1;
    clear_cmd(ctx);
  endtask

  // A Zone Append built as a Write of the same blocks, with the answer that
  // the backend gives it.
  task automatic append_cmd(input int unsigned ctx, input int unsigned ns, input int unsigned nblk,
                            input int unsigned offset, input bit pract, input bit piremap,
                            input longint unsigned alba, input bit fail, input int delay);
    make_cmd(ctx, 1'b1, ns, nblk, offset, 0, pract, -1);
    sqes[ctx].opc = OPC_ZNS_APPEND;
    sqes[ctx].cdw12[PiremapBit] = piremap;
    set_answer(ctx, alba, fail, delay);
    if (fail) begin
      // A failed answer in the record leaves the command without host reads,
      // and a later one stops the reads at a block end.
      if (delay == -1) expect_seg[ctx].delete();
      prefix_only[ctx] = delay != -1;
    end
  endtask

  // Clear what an earlier command of this context left in the models.
  function automatic void forget_cmd(input int unsigned ctx);
    expect_seg[ctx].delete();
    got_seg[ctx].delete();
    cancel_seen[ctx] = 1'b0;
    credited[ctx]    = 0;
    pipe_failed[ctx] = 1'b0;
    prefix_only[ctx] = 1'b0;
  endfunction

  // HALT
  task automatic restart_cmds(input int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      got_seg[i].delete();
      ev_seen[i]     = 1'b0;
      job_blk[i]     = 0;
      cancel_seen[i] = 1'b0;
      credited[i]    = 0;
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

  // ZONE APPEND ROUND
  // Appends of every PI case with answers in the record before the bind, in
  // each stage of the binder, right after the load and long after all host
  // data is in staging, failed answers at the same points (one of them after
  // a lost list page), aborts of appends waiting for a successful and a
  // failed answer and of one whose failed answer is in, beside Writes and
  // Reads that must not wait for any append.
  int unsigned win_read;
  int unsigned win_entry;
  int unsigned win_field;
  int unsigned win_load;
  int unsigned win_chan;
  int unsigned late_answer_at;

  always @(posedge clk) begin
    if (rst_n) begin
      win_read  += u_dut.u_bind.read_hit;
      win_entry += u_dut.u_bind.entry_hit;
      win_field += u_dut.ans_field_hit;
      win_load  += u_dut.ans_ld_hit;
      win_chan  += (u_dut.ans_hit != '0);
    end
  end

  bit abort_hit[NumIoCtx];

  always @(posedge clk) begin
    if (rst_n && err_if.xfer_hit_valid) begin
      for (int unsigned c = 0; c < NumIoCtx; c++) begin
        if (sqes[c].cid == arm_cid[err_if.xfer_hit_idx]) abort_hit[c] = 1'b1;
      end
    end
  end

  task automatic append_round();
    automatic int unsigned n = 0;
    for (int unsigned i = 0; i < NumIoCtx; i++) forget_cmd(i);
    win_read  = 0;
    win_entry = 0;
    win_field = 0;
    win_load  = 0;
    win_chan  = 0;

    // Successful answers at every point (-1 in the record, -2 in the grant
    // cycle, then cycles after it), over the PI cases. The reference
    // tags wrap at 2^8 (ctx 4), at 2^32 (ctx 2 and 9) and the zone offset
    // uses ALBA bits above 32 (ctx 5).
    append_cmd(0, 8, 3, 0, 1'b0, 1'b0, 64'h0000_0000_0003_1000, 1'b0, -1);
    append_cmd(1, 9, 4, 512, 1'b0, 1'b1, 64'h0000_0000_0000_0C35, 1'b0, 0);
    append_cmd(2, 9, 5, 0, 1'b0, 1'b1, 64'h0000_0000_0001_0021, 1'b0, 1);
    sqes[2].cdw14 = 32'hFFFF_FFF0;
    append_cmd(3, 10, 2, 0, 1'b0, 1'b1, 64'h0000_0012_3456_789A, 1'b0, 2);
    append_cmd(4, 12, 6, 0, 1'b0, 1'b1, 64'h0000_0000_0000_13FC, 1'b0, 3);
    append_cmd(5, 11, 2, 64, 1'b0, 1'b1, 64'h0000_ABCD_0123_4567, 1'b0, 4);
    append_cmd(6, 11, 2, 0, 1'b1, 1'b1, 64'h0000_0000_7700_0010, 1'b0, 5);
    append_cmd(7, 10, 3, 0, 1'b1, 1'b1, 64'h0000_0000_0077_0001, 1'b0, 6);
    append_cmd(8, 9, 2, 0, 1'b1, 1'b1, 64'h0000_0000_0000_0402, 1'b0, 8);
    append_cmd(9, 15, 4, 0, 1'b0, 1'b1, 64'h0000_00FF_FFFF_FFFE, 1'b0, 12);
    sqes[9].cdw14 = 32'h0000_0001;
    append_cmd(10, 13, 2, 0, 1'b0, 1'b1, 64'h0000_0000_0000_0155, 1'b0, 7);
    append_cmd(11, 14, 3, 0, 1'b0, 1'b1, 64'h0000_0000_0000_0123, 1'b0, 3);
    append_cmd(12, 10, 2, 0, 1'b0, 1'b0, 64'h0000_0000_0040_0000, 1'b0, 2);
    append_cmd(13, 12, 3, 0, 1'b1, 1'b1, 64'h0000_0000_0000_00FF, 1'b0, -2);

    // Failed answers: in the record, in the binder, after the load and after
    // the data is staged, and one after a lost list page of its block 1.
    append_cmd(14, 9, 3, 0, 1'b0, 1'b1, 64'h0, 1'b1, -1);
    append_cmd(15, 8, 2, 0, 1'b0, 1'b0, 64'h0, 1'b1, -2);
    append_cmd(16, 10, 2, 0, 1'b0, 1'b1, 64'h0, 1'b1, 2);
    append_cmd(17, 11, 2, 0, 1'b1, 1'b1, 64'h0, 1'b1, 3);
    append_cmd(18, 12, 8, 0, 1'b0, 1'b1, 64'h0, 1'b1, 6);
    append_cmd(19, 9, 6, 0, 1'b0, 1'b1, 64'h0, 1'b1, 1500);
    make_cmd(20, 1'b1, 8, 16, 512, 0, 1'b0, 1);
    sqes[20].opc = OPC_ZNS_APPEND;
    set_answer(20, 64'h0, 1'b1, 1200);
    want_status[20] = ST_SUCCESS;
    want_blk[20]    = 0;

    // Aborts: waiting for a successful answer (cancelled after it), for a
    // failed one (no cancel), and with the failed answer in (no abort hit).
    append_cmd(21, 8, 2, 0, 1'b0, 1'b0, 64'h0000_0000_0000_5000, 1'b0, 400);
    append_cmd(22, 9, 2, 0, 1'b0, 1'b1, 64'h0, 1'b1, 400);
    append_cmd(23, 8, 2, 0, 1'b0, 1'b0, 64'h0, 1'b1, -1);
    for (int unsigned i = 21; i < 24; i++) expect_seg[i].delete();
    want_status[21] = ST_ABORT_REQUESTED;
    want_cancel[21] = 1'b1;
    for (int unsigned i = 0; i < NumIoCtx; i++) sqes[i].cid = 16'h0100 + 16'(i);
    for (int unsigned e = 0; e < 3; e++) begin
      arm_cid[e]   = 16'h0100 + 16'(21 + e);
      arm_valid[e] = 1'b1;
    end

    // Writes and Reads that no append may hold up, and an append whose
    // answer comes long after them.
    make_cmd(24, 1'b1, 1, 4, 0, 0, 1'b0, -1);
    make_cmd(25, 1'b0, 2, 8, 0, 0, 1'b0, -1);
    make_cmd(26, 1'b1, 3, 3, 0, 0, 1'b1, -1);
    make_cmd(27, 1'b0, 0, 12, 0, 0, 1'b0, -1);
    append_cmd(28, 8, 2, 0, 1'b0, 1'b0, 64'h0000_0000_0000_7123, 1'b0, 3000);

    // Answers in the record whose base carries out of the low 16 bits.
    append_cmd(29, 9, 3, 0, 1'b0, 1'b1, 64'h0000_0000_0000_0820, 1'b0, -1);
    sqes[29].cdw14 = 32'h1234_FFF0;
    append_cmd(30, 11, 2, 0, 1'b1, 1'b1, 64'h0000_0001_0000_0200, 1'b0, -1);
    sqes[30].cdw14 = 32'hFFFF_FF00;

    // Every failed answer reports success, except after an Abort that hit
    // first, which reports Command Abort Requested without a cancel.
    for (int unsigned i = 14; i < 24; i++) if (ans_fail[i]) want_status[i] = ST_SUCCESS;
    want_status[22] = ST_ABORT_REQUESTED;

    for (int unsigned i = 0; i < 31; i++) go(i);
    fork
      begin
        wait (ans_given[28]);
        late_answer_at = now;
      end
    join_none
    wait_events(31, 200000, "timeout of the appends");
    arm_valid = '0;

    for (int unsigned i = 0; i < 31; i++) begin
      check_cmd_outcome(i, want_status[i], want_blk[i], want_flag[i], want_cancel[i],
                        prefix_only[i]);
      if (is_append(sqes[i], mbox_if.ns_fmt[sqes[i].nsid-1]) && !ans_fail[i] && i != 21 &&
          job_blk[i] != sqes[i].cdw12[15:0] + 1) begin
        $error("ctx %0d: %0d jobs of an append", i, job_blk[i]);
        errors++;
      end
    end
    for (int unsigned i = 24; i < 28; i++) begin
      if (ev_at[i] >= late_answer_at) begin
        $error("ctx %0d ended at %0d, after the late answer at %0d", i, ev_at[i], late_answer_at);
        errors++;
      end
    end
    if (abort_hit[23] || !abort_hit[21] || !abort_hit[22]) begin
      $error("abort hits %0d %0d %0d, expected 1 1 0", abort_hit[21], abort_hit[22], abort_hit[23]);
      errors++;
    end
    $display("answers met the bind in the read %0d, entry %0d, field %0d, load %0d stage, %0d a channel",
             win_read, win_entry, win_field, win_load, win_chan);
    if (win_read == 0 || win_entry == 0 || win_field == 0 || win_load == 0 || win_chan == 0) begin
      $error("an answer window was not met");
      errors++;
    end
    check_idle();
  endtask

  // SCENARIO
  initial begin
    start_unit();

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

    wait_events(31, 200000, "timeout");

    for (int unsigned i = 0; i < 31; i++) begin
      check_cmd_outcome(i, want_status[i], want_blk[i], want_flag[i], want_cancel[i],
                        prefix_only[i]);
    end
    check_idle();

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
    init_unit();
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
    wait_events(14, 200000, "timeout after the halt");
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
    check_idle();

    // 64-BIT GUARD FORMAT
    // Contexts from 14 up are used again. Two 4 KiB blocks with 16 bytes of
    // PI fit two pages once PRACT inserts or strips the PI.
    for (int unsigned i = 14; i < 31; i++) forget_cmd(i);
    make_cmd(14, 1'b0, 4, 2, 0, 0, 1'b1, -1);
    make_cmd(15, 1'b1, 4, 2, 0, 0, 1'b1, -1);
    make_cmd(16, 1'b1, 4, 3, 512, 0, 1'b0, -1);
    make_cmd(17, 1'b0, 5, 24, 64, 40, 1'b0, -1);
    make_cmd(18, 1'b0, 5, 9, 0, 0, 1'b1, -1);
    make_cmd(19, 1'b1, 6, 5, 0, 0, 1'b1, -1);
    make_cmd(20, 1'b0, 6, 5, 2048, 0, 1'b1, -1);
    make_cmd(21, 1'b1, 7, 3, 0, 0, 1'b1, -1);
    make_cmd(22, 1'b0, 7, 3, 8, 0, 1'b0, -1);
    make_cmd(23, 1'b1, 2, 4, 0, 0, 1'b0, -1);
    make_cmd(24, 1'b0, 4, 4, 0, 0, 1'b0, -1);
    make_cmd(25, 1'b1, 3, 2, 0, 0, 1'b1, -1);

    // STC on most of them (22 clears PRCHK bit 1, so its mask stays zero),
    // and reference tags that wrap at 2^8 in command 17 and at 2^32 in 23
    // (16-bit guard) and 24.
    for (int unsigned i = 14; i < 26; i++) sqes[i].cdw12[24] = (i != 19) && (i != 23);
    sqes[17].cdw14 = 32'h0000_12F8;
    sqes[23].cdw14 = 32'hFFFF_FFFE;
    sqes[24].cdw14 = 32'hFFFF_FFFE;
    sqes[22].cdw12[27] = 1'b0;

    for (int unsigned i = 14; i < 26; i++) go(i);
    wait_events(26, 200000, "timeout of the 64-bit guard commands");
    for (int unsigned i = 14; i < 26; i++) begin
      check_cmd_outcome(i, ST_SUCCESS, 0, -1, 1'b0, 1'b0);
      if (job_blk[i] != sqes[i].cdw12[15:0] + 1) begin
        $error("ctx %0d: %0d jobs", i, job_blk[i]);
        errors++;
      end
    end
    check_idle();

    // DEALLOCATE RANGE LISTS
    // One range, a whole page of 256 ranges, lists across a page and lists
    // that leave a partial staging page, on namespaces of every format,
    // beside Writes and Reads. Then a failed host read of a list, a range
    // that the pipe finds out of range, and both in one list, where the
    // data transfer error wins.
    for (int unsigned i = 0; i < 14; i++) forget_cmd(i);
    dsm_cmd(0, 0, 0, 0);
    dsm_cmd(1, 3, 255, 0);
    dsm_cmd(2, 2, 255, 2048);
    dsm_cmd(3, 4, 31, 3900);
    dsm_cmd(4, 7, 16, 4);
    dsm_cmd(5, 5, 127, 4092);
    make_cmd(6, 1'b1, 1, 4, 0, 0, 1'b0, -1);
    make_cmd(7, 1'b0, 2, 3, 512, 0, 1'b0, -1);
    dsm_cmd(8, 1, 200, 1000);
    dsm_cmd(9, 6, 64, 3072);

    dsm_cmd(10, 2, 100, 3000);
    bad_data.push_back(expect_seg[10][1].addr);
    want_status[10] = ST_DATA_XFER_ERROR;
    want_flag[10]   = 0;

    dsm_cmd(11, 0, 7, 64);
    pi_fail_blk[11] = 0;
    pi_fail_st[11]  = ST_LBA_OUT_OF_RANGE;
    want_status[11] = ST_LBA_OUT_OF_RANGE;

    dsm_cmd(12, 1, 255, 8);
    bad_data.push_back(expect_seg[12][0].addr);
    pi_fail_blk[12] = 0;
    pi_fail_st[12]  = ST_LBA_OUT_OF_RANGE;
    want_status[12] = ST_DATA_XFER_ERROR;
    want_flag[12]   = 0;

    for (int unsigned i = 0; i < 13; i++) go(i);
    wait_events(13, 200000, "timeout of the range lists");
    for (int unsigned i = 0; i < 13; i++) begin
      check_cmd_outcome(i, want_status[i], want_blk[i], want_flag[i], want_cancel[i], 1'b0);
      if (is_dsm(sqes[i]) && job_blk[i] != 1) begin
        $error("ctx %0d: %0d jobs of a range list", i, job_blk[i]);
        errors++;
      end
    end
    check_idle();

    // LIST FAILURES BESIDE OTHER STATE
    // Block 0 of a write fails its guard check after the no-data job of block
    // 1, whose list page is lost, has gone to the pipe. A read of 4 KiB
    // blocks loses the list page of block 9 while the pipe holds its first
    // two blocks, so blocks 2 to 8 are reserved after the failure and must be
    // credited before the cancel.
    for (int unsigned i = 0; i < 13; i++) forget_cmd(i);
    make_cmd(0, 1'b1, 2, 12, 3324, 0, 1'b0, 1);
    pi_fail_blk[0] = 0;
    pi_fail_st[0]  = ST_GUARD_CHECK;
    want_status[0] = ST_GUARD_CHECK;
    want_blk[0]    = 0;
    make_cmd(1, 1'b0, 1, 16, 0, 0, 1'b0, 9);
    pipe_hold <= 1'b1;
    go(0);
    go(1);
    repeat (3000) @(posedge clk);
    pipe_hold <= 1'b0;
    wait_events(2, 100000, "timeout of the list failures");
    for (int unsigned i = 0; i < 2; i++) begin
      check_cmd_outcome(i, want_status[i], want_blk[i], want_flag[i], want_cancel[i], 1'b0);
    end
    if (want_blk[1] != 9 || credited[1] != 9) begin
      $error("ctx 1: %0d blocks credited, expected 9 before block %0d", credited[1], want_blk[1]);
      errors++;
    end
    check_idle();

    // ZONE APPEND
    append_round();
    report("tb_xfer");
  end

endmodule
