// Unit testbench of SGL walking in pln_xfer, on the models of the xfer testbench.
module tb_xfer_sgl;
  import pln_pkg::*;

  localparam int unsigned NumIoCtx = 64;
  localparam int unsigned ResLat = 12;
  localparam int unsigned StagePages = 112;
  localparam longint unsigned PageBase = 64'h0000_0002_0000_0000;

  int unsigned ListLat = 40;
  int unsigned DataLat = 60;
  int unsigned BeLat = 50;
  int unsigned WdoneLat = 30;

  `include "tb_xfer_env.svh"

  // DESCRIPTOR TYPES
  localparam int TData = 0;
  localparam int TBucket = 1;
  localparam int TSegment = 2;
  localparam int TLast = 3;
  localparam int TKeyed = 4;

  // EXPECTED RESULTS
  status_t                want_status[NumIoCtx];
  int unsigned            want_blk   [NumIoCtx];
  bit                     want_cancel[NumIoCtx];
  int                     want_flag  [NumIoCtx];
  longint unsigned        bad_beats  [       $];
  logic            [16:0] skip_now;
  bit                     want_prefix[NumIoCtx];

  // NAMESPACES
  initial begin
    mbox_if.ns_fmt = '0;
    mbox_if.ns_fmt[0] = ns_format(1'b0, 7'd0, 1'b0, 2'd0);
    mbox_if.ns_fmt[1] = ns_format(1'b1, 7'd0, 1'b0, 2'd0);
    mbox_if.ns_fmt[2] = ns_format(1'b0, 7'd8, 1'b0, 2'd1);
    mbox_if.ns_fmt[3] = ns_format(1'b1, 7'd16, 1'b1, 2'd1);
    mbox_if.ns_fmt[4] = ns_format(1'b0, 7'd16, 1'b0, 2'd0);
    mbox_if.ns_fmt[5] = ns_format(1'b1, 7'd16, 1'b0, 2'd1);
    mbox_if.ns_fmt[5].pi64 = 1'b1;
    mbox_if.ns_fmt[5].sts = 6'd8;
    mbox_if.ns_fmt[6] = ns_format(1'b1, 7'd8, 1'b1, 2'd1);
  end

  // STAGING GRANTS AND DROPS OF ONE COMMAND
  int unsigned hold_ctx = NumIoCtx;
  int unsigned hold_blk;
  int unsigned rsv_count;
  int unsigned hold_dropped = 0;

  always @(posedge clk) begin
    if (rst_n && stage_if.rsv_valid && stage_if.rsv_ready &&
        xfer_if.chan_ctx[stage_if.rsv_chan] == hold_ctx) begin
      rsv_count++;
    end
    if (rst_n && pi_if.job_valid && pi_if.job_ready && pi_if.job.ctx == hold_ctx &&
        pi_if.job.blk == hold_blk && pi_if.job.discard) begin
      hold_dropped++;
    end
  end

  function automatic logic [127:0] desc(input int t, input longint unsigned addr,
                                        input longint unsigned len, input int sub = 0);
    return {t[3:0], sub[3:0], 24'h0, len[31:0], addr[63:0]};
  endfunction

  // Segments are placed at qword addresses in host memory.
  function automatic void put_desc(input longint unsigned addr, input logic [127:0] d);
    hmem[addr]   = d[63:0];
    hmem[addr+8] = d[127:64];
  endfunction

  function automatic longint unsigned put_seg(input longint unsigned addr,
                                              input logic [127:0] list[$]);
    foreach (list[i]) put_desc(addr + 16 * i, list[i]);
    return addr;
  endfunction

  function automatic bit beat_bad(input longint unsigned addr);
    foreach (bad_beats[i]) if (bad_beats[i] == (addr & ~64'hF)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [127:0] read_desc(input longint unsigned addr, output bit err);
    err = beat_bad(addr) || beat_bad(addr + 15);
    return {
      hmem.exists(addr + 8) ? hmem[addr+8] : 64'hDEAD_BEEF_DEAD_BEEF,
      hmem.exists(addr) ? hmem[addr] : 64'hDEAD_BEEF_DEAD_BEEF
    };
  endfunction

  // REFERENCE WALK
  // A plain reading of the SGL rules: descriptors are taken one at a time as
  // bytes are needed, and the first problem met fails the block being built.
  longint unsigned         w_seg_addr;
  int unsigned             w_seg_left;
  bit                      w_sgl1;
  bit                      w_last_seg;
  logic            [127:0] w_sgl1_desc;
  longint unsigned         w_addr;
  longint unsigned         w_rem;
  bit                      w_drop;

  function automatic status_t next_data(input bit write);
    forever begin
      logic [127:0] d;
      bit err;
      bit pos_last;
      int t;
      int sub;
      longint unsigned len;
      longint unsigned addr;
      if (w_sgl1) begin
        d = w_sgl1_desc;
        err = 1'b0;
        w_sgl1 = 1'b0;
        pos_last = 1'b1;
      end else if (w_seg_left == 0) begin
        return ST_SGL_DATA_LEN_INVALID;
      end else begin
        d = read_desc(w_seg_addr, err);
        w_seg_addr += 16;
        w_seg_left--;
        pos_last = (w_seg_left == 0);
      end
      t = d[127:124];
      sub = d[123:120];
      len = d[95:64];
      addr = d[63:0];
      if (err) return ST_DATA_XFER_ERROR;
      if (sub != 0) return ST_SGL_TYPE_INVALID;
      if (t == TData || (t == TBucket && !write)) begin
        if (len != 0) begin
          w_addr = addr;
          w_rem  = len;
          w_drop = (t == TBucket);
          return ST_SUCCESS;
        end
      end else if (t == TSegment || t == TLast) begin
        if (!pos_last || w_last_seg || len == 0 || (len % 16) != 0) return ST_SGL_SEG_INVALID;
        w_seg_addr = addr & ~64'h7;
        w_seg_left = len / 16;
        w_last_seg = (t == TLast);
      end else begin
        return ST_SGL_TYPE_INVALID;
      end
    end
  endfunction

  // Build a command with SGL1 and its expected segments and result. With
  // dsm_nr set it is a Dataset Management command with AD set, whose range
  // list moves as one write block of (dsm_nr + 1) x 16 bytes without
  // metadata, and write and nblk are not used.
  task automatic sgl_cmd(input int unsigned ctx, input bit write, input int unsigned ns,
                         input int unsigned nblk, input logic [127:0] sgl1, input int psdt = 1,
                         input longint unsigned mptr = 0, input int unsigned skip = 0,
                         input bit pract = 1'b0, input int dsm_nr = -1);
    sqe_t s;
    ns_fmt_t f;
    int unsigned data;
    int unsigned ms_host;
    int unsigned prp_bpb;
    int unsigned meta_bpb;
    status_t st;
    longint unsigned meta_addr;
    bit failed;
    bit all_credited;

    f = mbox_if.ns_fmt[ns];
    data = f.lba4k ? 4096 : 512;
    ms_host = f.ms;
    if (pract && f.pit != 0 && f.ms == pi_size_of(f)) ms_host = 0;
    prp_bpb = (f.ext || ms_host == 0) ? data + ms_host : data;
    meta_bpb = (f.ext || ms_host == 0) ? 0 : ms_host;

    s = '0;
    s.opc = write ? OPC_NVM_WRITE : OPC_NVM_READ;
    s.psdt = 2'(psdt);
    s.nsid = ns + 1;
    s.cdw12 = nblk - 1;
    s.cdw12[28:26] = 3'b111;
    s.cdw12[29] = pract;
    s.cdw14 = 32'h2000 + ctx * 32'h100;
    s.cdw15 = 32'hFFFF_0000 | ctx;
    s.dptr1 = sgl1[63:0];
    s.dptr2 = sgl1[127:64];
    s.mptr = mptr;
    if (dsm_nr >= 0) begin
      write = 1'b1;
      nblk = 1;
      prp_bpb = (dsm_nr + 1) * 16;
      meta_bpb = 0;
      s.opc = OPC_NVM_DSM;
      s.cdw10 = 32'h0100_0000 | dsm_nr;
      s.cdw11 = 32'h0000_0004;
      s.cdw12[15:0] = 16'h0007;
    end
    sqes[ctx] = s;

    // metadata buffer
    meta_addr = mptr;
    st = ST_SUCCESS;
    if (meta_bpb != 0 && psdt == 2) begin
      logic [127:0] md;
      bit err;
      md = read_desc(mptr & ~64'h7, err);
      meta_addr = md[63:0];
      if (err) st = ST_DATA_XFER_ERROR;
      else if (md[127:120] != 8'h00) st = ST_SGL_TYPE_INVALID;
      else if (md[95:64] < nblk * meta_bpb) st = ST_SGL_META_LEN_INVALID;
    end

    w_sgl1 = 1'b1;
    w_sgl1_desc = sgl1;
    w_seg_left = 0;
    w_last_seg = 1'b0;
    w_rem = 0;
    failed = 1'b0;
    all_credited = 1'b0;
    want_status[ctx] = ST_SUCCESS;
    want_blk[ctx] = 0;
    want_flag[ctx] = -1;
    while (skip != 0 && !failed) begin
      automatic int unsigned cut;
      if (w_rem == 0) begin
        automatic status_t ds = next_data(write);
        if (ds != ST_SUCCESS) begin
          want_status[ctx] = ds;
          failed = 1'b1;
          break;
        end
      end
      cut = (w_rem < skip) ? int'(w_rem) : skip;
      w_addr += cut;
      w_rem -= cut;
      skip -= cut;
    end
    for (int unsigned b = 0; b < nblk && !failed; b++) begin
      automatic int unsigned left = prp_bpb;
      automatic seg_t pend[$];
      while (left != 0) begin
        automatic int unsigned room;
        automatic int unsigned cut;
        seg_t sg;
        if (w_rem == 0) begin
          automatic status_t ds = next_data(write);
          if (ds != ST_SUCCESS) begin
            want_status[ctx] = ds;
            want_blk[ctx] = b;
            failed = 1'b1;
            break;
          end
        end
        room = 4096 - int'(w_addr % 4096);
        cut  = (left < room) ? left : room;
        if (w_rem < cut) cut = int'(w_rem);
        sg.addr  = w_addr;
        sg.bytes = cut;
        sg.last  = (cut == left) && (meta_bpb == 0);
        sg.drop  = w_drop;
        pend.push_back(sg);
        w_addr += cut;
        w_rem -= cut;
        left -= cut;
      end
      if (!failed && b == 0 && st != ST_SUCCESS) begin
        want_status[ctx] = st;
        want_blk[ctx] = 0;
        failed = 1'b1;
        left = 0;
      end
      // A block that fails after some of its segments is completed with
      // pieces at the address of its last segment, and a write flags it.
      if (failed && pend.size() != 0) begin
        automatic seg_t last = pend[$];
        left += meta_bpb;
        while (left != 0) begin
          seg_t sg;
          sg.addr  = last.addr;
          sg.bytes = (left < last.bytes) ? left : last.bytes;
          sg.last  = (sg.bytes == left);
          sg.drop  = last.drop;
          pend.push_back(sg);
          left -= sg.bytes;
        end
        if (write) want_flag[ctx] = b;
        all_credited = (b == nblk - 1);
      end
      foreach (pend[i]) expect_seg[ctx].push_back(pend[i]);
      if (failed) break;
      if (meta_bpb != 0) push_range(ctx, meta_addr + b * meta_bpb, meta_bpb, 1'b1);
    end
    // A read whose failing block is its last and is completed has every
    // block credited, and the backend ends it without a cancel.
    want_cancel[ctx] = failed && !write && !all_credited;
    clear_cmd(ctx);
  endtask

  // Split a host range at 4 KiB boundaries.
  function automatic void push_range(input int unsigned ctx, input longint unsigned addr,
                                     input int unsigned bytes, input bit last);
    while (bytes != 0) begin
      automatic int unsigned room = 4096 - int'(addr % 4096);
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

  // Many data blocks of random length that cover at least the given bytes,
  // with zero lengths, odd addresses and page crossings.
  function automatic void random_blocks(input longint unsigned bytes, input int unsigned max_len,
                                        inout logic [127:0] list[$]);
    longint unsigned have = 0;
    while (have < bytes) begin
      automatic longint unsigned len = 1 + $urandom % max_len;
      automatic longint unsigned addr = alloc_page() + $urandom % 4096;
      if ($urandom % 8 == 0) len = 0;
      list.push_back(desc(TData, addr, len));
      have += len;
    end
  endfunction

  // A chain of segments of random sizes holding the given data descriptors.
  function automatic logic [127:0] chain(input logic [127:0] list[$], input int unsigned max_per);
    logic [127:0] first;
    logic [127:0] prev_ptr;
    longint unsigned prev_at;
    bit have_prev;
    have_prev = 1'b0;
    while (list.size() != 0) begin
      automatic int unsigned n = 1 + $urandom % max_per;
      automatic logic [127:0] seg[$];
      automatic longint unsigned at = alloc_page() + (($urandom % 512) * 8);
      automatic bit last;
      if (n > list.size()) n = list.size();
      for (int unsigned i = 0; i < n; i++) seg.push_back(list.pop_front());
      last = (list.size() == 0);
      if (!have_prev) first = desc(last ? TLast : TSegment, at, 16 * (n + (last ? 0 : 1)));
      else begin
        put_desc(prev_at, desc(last ? TLast : TSegment, at, 16 * (n + (last ? 0 : 1))));
      end
      void'(put_seg(at, seg));
      prev_at   = at + 16 * n;
      have_prev = 1'b1;
    end
    return first;
  endfunction

  function automatic void check_cmd(input int unsigned i);
    check_cmd_outcome(i, want_status[i], want_blk[i], want_flag[i], want_cancel[i],
                      want_prefix[i]);
  endfunction

  // SCENARIO
  initial begin
    automatic logic [127:0] l[$];
    automatic longint unsigned a;
    automatic longint unsigned b;
    automatic int unsigned n;
    start_unit();

    // one data block, byte aligned, crossing a page
    sgl_cmd(0, 1'b1, 1, 1, desc(TData, alloc_page() + 'h123, 4096));
    sgl_cmd(1, 1'b0, 1, 2, desc(TData, alloc_page(), 8192));

    // sixteen 256-byte data blocks per 4 KiB block, odd and even segment address
    l.delete();
    for (int i = 0; i < 32; i++) l.push_back(desc(TData, alloc_page() + 'h100 * (i % 8), 256));
    a = put_seg(alloc_page() + 'h28, l);
    sgl_cmd(2, 1'b1, 1, 2, desc(TLast, a, 16 * 32));
    l.delete();
    for (int i = 0; i < 32; i++) l.push_back(desc(TData, alloc_page() + 'h10 * i, 256));
    a = put_seg(alloc_page() + 'hF80, l);
    sgl_cmd(3, 1'b0, 1, 2, desc(TLast, a, 16 * 32));

    // chained segments with a zero length data block and a page crossing
    b = alloc_page() + 'h18;
    l.delete();
    l.push_back(desc(TData, alloc_page() + 1, 100));
    l.push_back(desc(TData, alloc_page() + 2, 0));
    l.push_back(desc(TData, alloc_page() + 7, 300));
    l.push_back(desc(TSegment, b, 48));
    a = put_seg(alloc_page() + 'h8, l);
    l.delete();
    l.push_back(desc(TData, alloc_page() + 3, 500));
    l.push_back(desc(TData, alloc_page() + 4090, 1148));
    l.push_back(desc(TLast, alloc_page(), 16));
    void'(put_seg(b, l));
    sgl_cmd(4, 1'b0, 0, 4, desc(TSegment, a, 64));
    sgl_cmd(5, 1'b1, 0, 4, desc(TSegment, a, 64));

    // separate metadata, PSDT 01b with a byte aligned buffer across a page
    l.delete();
    l.push_back(desc(TData, alloc_page() + 5, 1000));
    l.push_back(desc(TData, alloc_page() + 9, 2072));
    a = put_seg(alloc_page() + 'hFF8, l);
    sgl_cmd(6, 1'b1, 2, 6, desc(TLast, a, 32), 1, alloc_page() + 'hFF5);
    sgl_cmd(7, 1'b0, 2, 6, desc(TLast, a, 32), 1, alloc_page() + 'h3);

    // PSDT 10b, descriptor across a page and in one beat
    a = alloc_page() + 'hFF8;
    put_desc(a, desc(TData, alloc_page() + 'hFC1, 80));
    sgl_cmd(8, 1'b0, 4, 5, desc(TData, alloc_page() + 'h11, 2560), 2, a);
    a = alloc_page() + 'h40;
    put_desc(a, desc(TData, alloc_page() + 'h7, 200));
    sgl_cmd(9, 1'b1, 4, 5, desc(TData, alloc_page() + 'h13, 2560), 2, a);

    // descriptor errors
    l.delete();
    l.push_back(desc(TData, alloc_page(), 1024));
    l.push_back(desc(TKeyed, alloc_page(), 1024));
    a = put_seg(alloc_page(), l);
    sgl_cmd(10, 1'b1, 0, 4, desc(TLast, a, 32));
    sgl_cmd(11, 1'b1, 0, 4, desc(TBucket, 0, 2048));
    l.delete();
    l.push_back(desc(TData, alloc_page(), 700));
    l.push_back(desc(TSegment, alloc_page(), 32));
    l.push_back(desc(TData, alloc_page(), 4096));
    a = put_seg(alloc_page() + 8, l);
    sgl_cmd(12, 1'b0, 0, 4, desc(TSegment, a, 48));
    l.delete();
    l.push_back(desc(TData, alloc_page(), 512));
    l.push_back(desc(TLast, alloc_page(), 32));
    a = put_seg(alloc_page() + 8, l);
    sgl_cmd(13, 1'b0, 0, 4, desc(TLast, a, 32));
    l.delete();
    l.push_back(desc(TData, alloc_page(), 1536));
    l.push_back(desc(TLast, alloc_page(), 24));
    a = put_seg(alloc_page(), l);
    sgl_cmd(14, 1'b1, 0, 4, desc(TSegment, a, 32));
    l.delete();
    l.push_back(desc(TData, alloc_page() + 1, 1000));
    l.push_back(desc(TData, alloc_page() + 2, 1000));
    a = put_seg(alloc_page(), l);
    sgl_cmd(15, 1'b0, 0, 4, desc(TLast, a, 32));
    sgl_cmd(16, 1'b1, 0, 4, desc(TLast, a, 32));
    sgl_cmd(17, 1'b1, 0, 3, desc(TData, alloc_page(), 1000, 1));

    // a lost beat in the middle of a segment
    l.delete();
    for (int i = 0; i < 12; i++) l.push_back(desc(TData, alloc_page() + 'h40, 256));
    a = put_seg(alloc_page() + 'h8, l);
    bad_beats.push_back(a + 'h58 & ~64'hF);
    bad_list.push_back(a + 'h58 & ~64'hF);
    sgl_cmd(18, 1'b0, 0, 6, desc(TLast, a, 16 * 12));
    sgl_cmd(19, 1'b1, 0, 6, desc(TLast, a, 16 * 12));

    // MPTR descriptor errors
    a = alloc_page() + 'h8;
    put_desc(a, desc(TSegment, alloc_page(), 80));
    sgl_cmd(20, 1'b0, 4, 5, desc(TData, alloc_page(), 2560), 2, a);
    a = alloc_page() + 'h10;
    put_desc(a, desc(TData, alloc_page(), 79));
    sgl_cmd(21, 1'b1, 4, 5, desc(TData, alloc_page(), 2560), 2, a);
    a = alloc_page() + 'h20;
    put_desc(a, desc(TData, alloc_page(), 200));
    bad_beats.push_back(a);
    bad_list.push_back(a);
    sgl_cmd(22, 1'b0, 4, 5, desc(TData, alloc_page(), 2560), 2, a);
    // a data SGL error in block 0 wins over the metadata error
    a = alloc_page() + 'h30;
    put_desc(a, desc(TData, alloc_page(), 1));
    sgl_cmd(23, 1'b0, 4, 5, desc(TData, alloc_page(), 100), 2, a);

    // an SGL longer than the transfer, with bad descriptors and a lost beat past its end
    l.delete();
    l.push_back(desc(TData, alloc_page() + 3, 3000));
    l.push_back(desc(TKeyed, 0, 0));
    l.push_back(desc(TData, 0, 0, 5));
    l.push_back(desc(TSegment, 0, 3));
    a = put_seg(alloc_page() + 'h8, l);
    bad_beats.push_back(a + 'h38 & ~64'hF);
    bad_list.push_back(a + 'h38 & ~64'hF);
    sgl_cmd(24, 1'b1, 0, 4, desc(TSegment, a, 64));
    sgl_cmd(25, 1'b0, 0, 4, desc(TSegment, a, 64));

    // random data blocks in random chains, with and without separate metadata
    for (int unsigned c = 26; c < 40; c++) begin
      automatic int unsigned ns = c % 5;
      automatic int unsigned nb = 1 + $urandom % 8;
      automatic int unsigned blk_bytes = (ns == 1 || ns == 3) ? 4096 + ((ns == 3) ? 16 : 0) : 512;
      l.delete();
      random_blocks(nb * blk_bytes, (c % 2) ? 300 : 5000, l);
      a = alloc_page() + 'h8 * ($urandom % 512);
      put_desc(a, desc(TData, alloc_page() + $urandom % 4096, 16 * nb + $urandom % 8));
      sgl_cmd(c, c[0], ns, nb, chain(l, 1 + $urandom % 12), 1 + c[1], a);
    end

    // long segments whose beat counts pass 64, one with the odd start carried
    l.delete();
    for (int i = 0; i < 130; i++) l.push_back(desc(TData, alloc_page() + 'h7 + i, 32));
    a = put_seg(alloc_page() + 'h8, l);
    sgl_cmd(49, 1'b0, 0, 8, desc(TLast, a, 16 * 130));
    l.delete();
    for (int i = 0; i < 63; i++) l.push_back(desc(TData, alloc_page() + 'h5 + 2 * i, 66));
    a = put_seg(alloc_page() + 'hC08, l);
    sgl_cmd(50, 1'b1, 0, 8, desc(TLast, a, 16 * 63));

    // Bit Buckets in reads: inside a block, at a block end, over whole blocks
    l.delete();
    l.push_back(desc(TData, alloc_page() + 1, 100));
    l.push_back(desc(TBucket, 0, 200));
    l.push_back(desc(TData, alloc_page() + 2, 212));
    l.push_back(desc(TBucket, 0, 1536));
    l.push_back(desc(TData, alloc_page() + 3, 512));
    l.push_back(desc(TBucket, 'h7F0, 300));
    a = put_seg(alloc_page() + 'h8, l);
    sgl_cmd(40, 1'b0, 0, 6, desc(TLast, a, 16 * 6));
    l.delete();
    l.push_back(desc(TBucket, 0, 4096));
    l.push_back(desc(TData, alloc_page() + 'h10, 8192));
    a = put_seg(alloc_page() + 'h10, l);
    sgl_cmd(41, 1'b0, 1, 3, desc(TLast, a, 32));
    sgl_cmd(42, 1'b0, 2, 4, desc(TLast, a, 32), 1, alloc_page() + 'h7);
    sgl_cmd(43, 1'b0, 0, 2, desc(TBucket, 0, 1024));

    // A failed host read in block 3 of a write whose data blocks of 374 bytes
    // sit three to a chained segment. Block 4 is reserved and reading by
    // then, while its later segments still wait for a segment read.
    l.delete();
    for (int i = 0; i < 12; i++) l.push_back(desc(TData, alloc_page() + 'h3 + 16 * i, 374));
    begin
      automatic logic [127:0] first = 0;
      automatic longint unsigned prev_at = 0;
      for (int k = 0; k < 4; k++) begin
        automatic logic [127:0] seg[$];
        automatic longint unsigned at = alloc_page() + 'h8;
        automatic bit last = (k == 3);
        for (int i = 0; i < 3; i++) seg.push_back(l[3*k+i]);
        if (k == 0) first = desc(TSegment, at, 64);
        else put_desc(prev_at, desc(last ? TLast : TSegment, at, last ? 48 : 64));
        void'(put_seg(at, seg));
        prev_at = at + 48;
      end
      sgl_cmd(44, 1'b1, 0, 8, first);
    end
    bad_data.push_back(l[5][63:0]);
    want_status[44] = ST_DATA_XFER_ERROR;
    want_blk[44]    = 3;
    want_flag[44]   = 3;
    want_prefix[44] = 1'b1;

    for (int unsigned i = 0; i < 44; i++) go(i);
    go(49);
    go(50);
    wait_events(44, 400000, "timeout");
    fork
      wait (ev_seen[49] && ev_seen[50]);
      begin
        repeat (100000) @(posedge clk);
        $error("timeout of the long segments");
        errors++;
      end
    join_any
    disable fork;
    for (int unsigned i = 0; i < 44; i++) check_cmd(i);
    check_cmd(49);
    check_cmd(50);

    // Slow segment reads make sure that block 4 waits for its segments.
    ListLat = 400;
    go(44);
    wait_events(45, 100000, "timeout of the write with a data error");
    check_cmd(44);
    ListLat = 40;

    // A start skip, as a mailbox transfer gives it, on channel 0 with the
    // unit otherwise idle. The I/O binder always gives 0.
    for (int unsigned c = 45; c < 49; c++) begin
      automatic int unsigned skips[4] = '{100, 5000, 70000, 9000};
      automatic int unsigned nb = (c == 48) ? 4 : 2;
      l.delete();
      random_blocks(skips[c-45] + nb * 512 + ((c == 48) ? 0 : 1), 3000, l);
      if (c == 48) l.push_back(desc(TKeyed, 0, 0));
      sgl_cmd(c, c[0], 0, nb, chain(l, 1 + $urandom % 6), 1, 0, skips[c-45]);
      skip_now = 17'(skips[c-45]);
      force u_dut.u_walk.ld_skip = skip_now;
      go(c);
      wait (ev_seen[c]);
      repeat (20) @(posedge clk);
      release u_dut.u_walk.ld_skip;
      check_cmd(c);
    end

    // PSDT 10b on a 64-bit guard namespace with 16 bytes of metadata and a
    // bad MPTR descriptor. PRACT 1 leaves no host metadata, so the descriptor
    // is never read, while PRACT 0 reads it and fails block 0.
    a = alloc_page() + 'h8;
    put_desc(a, desc(TSegment, alloc_page(), 80));
    sgl_cmd(51, 1'b0, 5, 2, desc(TData, alloc_page() + 'h20, 8192), 2, a, 0, 1'b1);
    sgl_cmd(52, 1'b1, 5, 2, desc(TData, alloc_page() + 'h20, 8192), 2, a, 0, 1'b1);
    sgl_cmd(53, 1'b0, 5, 2, desc(TData, alloc_page() + 'h20, 8192), 2, a, 0, 1'b0);
    for (int unsigned i = 51; i < 54; i++) go(i);
    wait_events(54, 100000, "timeout of the 64-bit guard commands");
    for (int unsigned i = 51; i < 54; i++) check_cmd(i);
    check_idle();

    // FAILURES IN THE LAST BLOCK AND AFTER A PI FAILURE
    // A read whose SGL fails inside its last block, with a fast backend, is
    // ended by the backend and must not be cancelled. Block 0 of a write
    // fails its guard check after the no-data job of block 1, whose last
    // segment read fails, has gone to the pipe.
    for (int unsigned i = 0; i < 2; i++) begin
      expect_seg[i].delete();
      got_seg[i].delete();
      cancel_seen[i] = 1'b0;
      pipe_failed[i] = 1'b0;
    end
    BeLat = 2;
    a = alloc_page() + 'h40;
    l.delete();
    l.push_back(desc(TData, alloc_page() + 'h5, 3 * 4112 - 100));
    l.push_back(desc(TLast, a, 16));
    put_desc(a, desc(5, alloc_page(), 100));
    b = put_seg(alloc_page() + 'h8, l);
    sgl_cmd(0, 1'b0, 3, 3, desc(TSegment, b, 32));
    a = alloc_page() + 'h80;
    l.delete();
    l.push_back(desc(TData, alloc_page() + 'h3, 4112));
    l.push_back(desc(TLast, a, 16));
    put_desc(a, desc(TData, alloc_page(), 6 * 4112));
    bad_beats.push_back(a);
    bad_list.push_back(a);
    b = put_seg(alloc_page() + 'h18, l);
    sgl_cmd(1, 1'b1, 3, 7, desc(TSegment, b, 32));
    pi_fail_blk[1] = 0;
    pi_fail_st[1]  = ST_GUARD_CHECK;
    want_status[1] = ST_GUARD_CHECK;
    want_blk[1]    = 0;
    go(0);
    go(1);
    wait_events(2, 100000, "timeout of the last block and PI failures");
    BeLat = 50;
    for (int unsigned i = 0; i < 2; i++) check_cmd(i);
    if (want_status[0] != ST_SGL_TYPE_INVALID || want_blk[0] != 2 || want_cancel[0]) begin
      $error("ctx 0: expected %h at block %0d, cancel %0d", want_status[0], want_blk[0],
             want_cancel[0]);
      errors++;
    end
    check_idle();

    // DEALLOCATE RANGE LISTS
    // SGL1 one data block across a page, a longer data block, pieces in a
    // chained segment with a zero length, PSDT 10b with a bad MPTR
    // descriptor that must not be read, and the errors of a write: a Bit
    // Bucket, a short SGL after part of the list, a short SGL at the start,
    // a Keyed Data Block and a lost segment beat.
    sgl_cmd(54, 1'b0, 3, 0, desc(TData, alloc_page() + 'hF81, 512), 1, 0, 0, 1'b0, 31);
    sgl_cmd(55, 1'b0, 5, 0, desc(TData, alloc_page() + 'h5, 8000), 1, 0, 0, 1'b0, 255);
    l.delete();
    l.push_back(desc(TData, alloc_page() + 'hFF3, 100));
    l.push_back(desc(TData, alloc_page() + 'h2, 0));
    l.push_back(desc(TData, alloc_page() + 'h7, 60));
    l.push_back(desc(TData, alloc_page() + 'h9, 4000));
    sgl_cmd(56, 1'b0, 2, 0, chain(l, 2), 1, 0, 0, 1'b0, 200);
    a = alloc_page() + 'h8;
    put_desc(a, desc(TSegment, alloc_page(), 80));
    sgl_cmd(57, 1'b0, 4, 0, desc(TData, alloc_page() + 'h30, 48), 2, a, 0, 1'b0, 2);
    l.delete();
    l.push_back(desc(TData, alloc_page() + 'h11, 64));
    l.push_back(desc(TBucket, 0, 64));
    a = put_seg(alloc_page() + 'h8, l);
    sgl_cmd(58, 1'b0, 0, 0, desc(TLast, a, 32), 1, 0, 0, 1'b0, 7);
    l.delete();
    l.push_back(desc(TData, alloc_page() + 'hFE0, 100));
    l.push_back(desc(TData, alloc_page() + 'h40, 200));
    a = put_seg(alloc_page() + 'h10, l);
    sgl_cmd(59, 1'b0, 1, 0, desc(TLast, a, 32), 1, 0, 0, 1'b0, 63);
    sgl_cmd(60, 1'b0, 1, 0, desc(TData, alloc_page(), 0), 1, 0, 0, 1'b0, 0);
    l.delete();
    l.push_back(desc(TKeyed, alloc_page(), 256));
    a = put_seg(alloc_page() + 'h20, l);
    sgl_cmd(61, 1'b0, 0, 0, desc(TLast, a, 16), 1, 0, 0, 1'b0, 15);
    l.delete();
    for (int i = 0; i < 6; i++) l.push_back(desc(TData, alloc_page() + 'h3 * i, 48));
    a = put_seg(alloc_page() + 'h8, l);
    bad_beats.push_back(a + 'h38 & ~64'hF);
    bad_list.push_back(a + 'h38 & ~64'hF);
    sgl_cmd(62, 1'b0, 0, 0, desc(TLast, a, 16 * 6), 1, 0, 0, 1'b0, 17);
    for (int unsigned i = 54; i < 63; i++) go(i);
    wait_events(63, 100000, "timeout of the range lists");
    for (int unsigned i = 54; i < 63; i++) begin
      check_cmd(i);
      if (job_blk[i] != 1) begin
        $error("ctx %0d: %0d jobs of a range list", i, job_blk[i]);
        errors++;
      end
    end
    check_idle();

    // SGL FAILURE INSIDE A BLOCK AFTER AN EARLIER PI FAILURE
    // Writes on an extended 4 KiB + 8 namespace of type 1. A data block
    // holds blocks 0 to k - 1 and part of block k, and the segment behind it
    // holds one invalid descriptor. The pipe fails the PI check of block
    // k - 1 or k - 2, and staging grants nothing from the grant of block
    // k - 1 until long after that failure, so block k is reserved after the
    // stop and never read. Block k must be dropped unread, no block flagged,
    // and the command must end with the PI status of the failing block.
    ListLat = 4;
    for (int unsigned v = 0; v < 6; v++) begin
      automatic int unsigned c = 63;
      automatic int unsigned k = 5 + v % 3;
      automatic int unsigned nb = k + 3 + $urandom % 3;
      automatic int unsigned bad = k - 1 - v / 3;
      automatic bit last_ptr = v[0];
      automatic longint unsigned data_at = alloc_page() + $urandom % 4096;
      automatic longint unsigned len = k * 4104 + 1 + $urandom % 4103;
      automatic longint unsigned seg_b = alloc_page() + 8 * ($urandom % 500);
      automatic logic [127:0] bad_desc;
      for (int i = 0; i < 3; i++) void'(alloc_page());
      case ($urandom % 6)
        0: bad_desc = desc(TKeyed, alloc_page(), 4096);
        1: bad_desc = desc(5, alloc_page(), 4096);
        2: bad_desc = desc(6, alloc_page(), 4096);
        3: bad_desc = desc(15, alloc_page(), 4096);
        4: bad_desc = desc(TData, alloc_page(), 4096, 1);
        default: bad_desc = last_ptr ? desc(TSegment, alloc_page(), 16) : desc(TLast, 0, 0);
      endcase
      put_desc(seg_b, bad_desc);
      l.delete();
      l.push_back(desc(TData, data_at, len));
      l.push_back(desc(last_ptr ? TLast : TSegment, seg_b, 16));
      a = put_seg(alloc_page() + 8 * ($urandom % 500), l);
      got_seg[c].delete();
      expect_seg[c].delete();
      cancel_seen[c] = 1'b0;
      pipe_failed[c] = 1'b0;
      sgl_cmd(c, 1'b1, 6, nb, desc(TSegment, a, 32));
      if (want_blk[c] != k || want_status[c] == ST_SUCCESS) begin
        $error("case %0d: the SGL fails at block %0d, not %0d", v, want_blk[c], k);
        errors++;
      end
      pi_fail_blk[c] = bad;
      pi_fail_st[c] = ST_GUARD_CHECK;
      want_status[c] = ST_GUARD_CHECK;
      want_blk[c] = bad;
      want_flag[c] = -1;
      want_cancel[c] = 1'b0;
      want_prefix[c] = 1'b1;
      hold_ctx = c;
      hold_blk = k;
      rsv_count = 0;
      go(c);
      fork
        begin
          wait (rsv_count == k);
          @(negedge clk) stage_hold = 1'b1;
          repeat (600) @(posedge clk);
          @(negedge clk) stage_hold = 1'b0;
          wait (ev_seen[c]);
        end
        begin
          repeat (100000) @(posedge clk);
          $error("case %0d: timeout", v);
          errors++;
        end
      join_any
      disable fork;
      @(negedge clk) stage_hold = 1'b0;
      repeat (50) @(posedge clk);
      check_cmd(c);
    end
    ListLat = 40;
    hold_ctx = NumIoCtx;
    if (hold_dropped == 0) begin
      $error("no partly described block was dropped unread");
      errors++;
    end
    check_idle();
    report("tb_xfer_sgl");
  end

endmodule
