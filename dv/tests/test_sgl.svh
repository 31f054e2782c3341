// SGL transfers against the model: layouts, metadata, errors, random mixes,
// the plan review case R3 and throughput.
task automatic sgl_bring_up();
  bring_up();
  pm_feature("sgl", 1);
  sgl_cross_pages = 0;
  sgl_arena_next  = 0;
endtask

task automatic sgl_run(int unsigned sqid, int unsigned opcode, int unsigned nsid,
                       longint unsigned slba, int unsigned blocks,
                       int unsigned psdt = PsdtSglBuffer);
  int unsigned key;
  longint unsigned mptr;
  void'(sgl_build());
  mptr = needs_mptr(nsid, 0) ? sgl_meta(psdt, blocks * ns_ms[nsid-1]) : 0;
  sgl_submit(sqid, opcode, nsid, slba, blocks, psdt, key, mptr);
  wait_cmd(key);
endtask

// Each descriptor type alone and mixed, written and read back.
task automatic test_sgl_types();
  longint unsigned lba;
  sgl_bring_up();
  set_namespace(1, 65536, 0, 0, 0, 0, 0);
  set_namespace(2, 8192, 1, 0, 0, 0, 0);
  create_pair(1, 16);
  create_pair(2, 16);
  lba = 0;
  for (int unsigned nsid = 1; nsid <= 2; nsid++) begin
    int unsigned bs;
    bs = ns_data_bytes(nsid);

    // SGL1 a data block at a byte address
    sgl_plan_single(3 * bs);
    sgl_run(1, pln_pkg::OPC_NVM_WRITE, nsid, lba, 3);
    sgl_plan_single(3 * bs);
    sgl_run(2, pln_pkg::OPC_NVM_READ, nsid, lba, 3);

    // one last segment of many data blocks, then the same layout compared
    sgl_plan_even(3 * bs, host_rng.range(20, 300), 1000);
    sgl_run(1, pln_pkg::OPC_NVM_WRITE, nsid, lba + 3, 3);
    sgl_run(2, pln_pkg::OPC_NVM_COMPARE, nsid, lba + 3, 3);
    sgl_plan_even(3 * bs, host_rng.range(20, 300), 1000);
    sgl_run(2, pln_pkg::OPC_NVM_READ, nsid, lba + 3, 3);

    // segments chained to a last segment
    sgl_plan_even(4 * bs, host_rng.range(100, 700), host_rng.range(2, 4));
    sgl_run(1, pln_pkg::OPC_NVM_WRITE, nsid, lba + 6, 4);
    sgl_plan_even(4 * bs, host_rng.range(100, 700), host_rng.range(2, 4));
    sgl_run(2, pln_pkg::OPC_NVM_READ, nsid, lba + 6, 4);

    // a last segment of one descriptor, alone and at the end of a chain
    sgl_plan_clear();
    sgl_add_data(2 * bs);
    sgl_counts.push_back(1);
    sgl_run(1, pln_pkg::OPC_NVM_WRITE, nsid, lba + 10, 2);
    sgl_plan_clear();
    sgl_add_data(bs + 7);
    sgl_add_data(bs - 107);
    sgl_add_data(100);
    sgl_counts = '{1, 1, 1};
    sgl_run(2, pln_pkg::OPC_NVM_READ, nsid, lba + 10, 2);

    // data blocks of length 0 and bit buckets in a read, a longer SGL
    sgl_plan_clear();
    sgl_add_data(0);
    sgl_add_data(bs / 2 + 3);
    sgl_add_bucket(bs / 4);
    sgl_add_data(0);
    sgl_add_data(bs - bs / 2 - 3 - bs / 4 + bs);
    sgl_add_data(500);
    sgl_counts = '{2, 4};
    sgl_run(1, pln_pkg::OPC_NVM_READ, nsid, lba + 10, 2);
    lba += 16;
  end
  wait_idle();
endtask

// Chains of many segments, each across a 4 KiB boundary.
task automatic test_sgl_chain_pages();
  longint unsigned lba;
  sgl_bring_up();
  set_namespace(1, 65536, 0, 0, 0, 0, 0);
  set_namespace(2, 8192, 1, 0, 0, 0, 0);
  create_pair(1, 16);
  sgl_cross_pages = 1;
  lba = 0;
  for (int unsigned i = 0; i < 8; i++) begin
    int unsigned nsid;
    int unsigned blocks;
    nsid   = 1 + i % 2;
    blocks = (nsid == 1) ? host_rng.range(4, 40) : host_rng.range(1, 6);
    sgl_plan_even(blocks * ns_data_bytes(nsid), host_rng.range(64, 1500), host_rng.range(2, 9));
    sgl_run(1, pln_pkg::OPC_NVM_WRITE, nsid, lba, blocks);
    sgl_plan_even(blocks * ns_data_bytes(nsid), host_rng.range(64, 1500), host_rng.range(2, 9));
    sgl_run(1, pln_pkg::OPC_NVM_READ, nsid, lba, blocks);
    lba += blocks;
  end

  // a segment of 256 descriptors, and one descriptor per segment
  sgl_plan_even(32 * 512, 64, 256);
  sgl_run(1, pln_pkg::OPC_NVM_WRITE, 1, lba, 32);
  sgl_plan_even(8 * 512, 512, 1);
  sgl_run(1, pln_pkg::OPC_NVM_READ, 1, lba, 8);
  wait_idle();
endtask

// Bit buckets at the start, middle and end of a read and inside a logical
// block. Bucket bytes still pass the protection checks.
task automatic test_sgl_bucket();
  longint unsigned lba;
  sgl_bring_up();
  set_namespace(1, 65536, 0, 0, 0, 0, 0);
  set_namespace(2, 8192, 1, 0, 0, 0, 0);
  set_namespace(3, 8192, 0, 8, 1, 1, 0);
  create_pair(1, 16);
  lba = 0;
  for (int unsigned nsid = 1; nsid <= 2; nsid++) begin
    int unsigned bs;
    bs = ns_data_bytes(nsid);
    media_fill(nsid, lba, 4);

    // at the start, covering block 0 and part of block 1
    sgl_plan_clear();
    sgl_add_bucket(bs + 40);
    sgl_add_data(3 * bs - 40);
    sgl_split(2);
    sgl_run(1, pln_pkg::OPC_NVM_READ, nsid, lba, 4);

    // in the middle, inside block 1
    sgl_plan_clear();
    sgl_add_data(bs + 17);
    sgl_add_bucket(bs / 2);
    sgl_add_data(3 * bs - 17 - bs / 2);
    sgl_split(1);
    sgl_run(1, pln_pkg::OPC_NVM_READ, nsid, lba, 4);

    // at the end, the last block and a half
    sgl_plan_clear();
    sgl_add_data(2 * bs + bs / 2);
    sgl_add_bucket(bs + bs / 2);
    sgl_split(3);
    sgl_run(1, pln_pkg::OPC_NVM_READ, nsid, lba, 4);

    // several small buckets inside one block, in SGL1 order
    sgl_plan_clear();
    for (int unsigned p = 0; p < 8; p++) begin
      if (p % 2 == 1) sgl_add_bucket(bs / 8);
      else sgl_add_data(bs / 8);
    end
    sgl_add_data(3 * bs);
    sgl_split(4);
    sgl_run(1, pln_pkg::OPC_NVM_READ, nsid, lba, 4);

    // everything in buckets
    sgl_plan_clear();
    sgl_add_bucket(4 * bs);
    sgl_run(1, pln_pkg::OPC_NVM_READ, nsid, lba, 4);
    lba += 8;
  end

  // Type 1 with checks: block 2 has a bad guard and lies wholly in a bucket
  media_fill_pi(3, 0, 4, 0, 'h55AA);
  u_be.media_write32(2, 2, 0, 32'hDEAD_BEEF);
  pm_media_write32(3, 2, 0, 32'hDEAD_BEEF);
  sgl_plan_clear();
  sgl_add_data(2 * 520 + 3);
  sgl_add_bucket(520 - 3);
  sgl_add_data(520);
  sgl_split(2);
  void'(sgl_build());
  begin
    int unsigned key;
    sgl_submit(1, pln_pkg::OPC_NVM_READ, 3, 0, 4, PsdtSglBuffer, key, 0, 32'h7 << 26, 0,
               (32'hFFFF << 16) | 'h55AA);
    wait_cmd(key);
  end
  wait_idle();
endtask

// MPTR with both PSDTs, extended and separate metadata, PI types 1, 2 and 3.
task automatic test_sgl_meta();
  int unsigned formats[5][5];
  longint unsigned lba;
  sgl_bring_up();
  // lba4k, ms, ext, pit, pi_first
  formats = '{
      '{0, 16, 0, 0, 0},
      '{0, 8, 1, 1, 0},
      '{1, 8, 0, 2, 0},
      '{0, 16, 0, 3, 0},
      '{0, 8, 0, 1, 1}
  };
  create_pair(1, 16);
  create_pair(2, 16);
  for (int unsigned f = 0; f < 5; f++) begin
    int unsigned nsid;
    nsid = 1 + f % NumNs;
    set_namespace(nsid, 4096, formats[f][0], formats[f][1], formats[f][2], formats[f][3],
                  formats[f][4]);
    lba = 64 * f;
    for (int unsigned psdt = PsdtSglBuffer; psdt <= PsdtSglDesc; psdt++) begin
      for (int unsigned pract = 0; pract < 2; pract++) begin
        int unsigned key;
        int unsigned blocks;
        int unsigned cdw12;
        int unsigned apptag;
        blocks = formats[f][0] ? host_rng.range(1, 4) : host_rng.range(1, 12);
        apptag = host_rng.range(0, 'hFFFE);
        cdw12  = formats[f][3] != 0 ? ((pract << 29) | (32'h7 << 26)) : 0;
        // write with PI made by the host, or inserted
        sgl_io(1, pln_pkg::OPC_NVM_WRITE, nsid, lba, blocks, key, psdt, 1, cdw12, lba,
               (32'hFFFF << 16) | apptag, pract == 0);
        wait_cmd(key);
        // read back with checks, stripped or passed
        sgl_io(2, pln_pkg::OPC_NVM_READ, nsid, lba, blocks, key, psdt, 1, cdw12, lba,
               (32'hFFFF << 16) | apptag);
        wait_cmd(key);
        // compare against the media
        sgl_io(1, pln_pkg::OPC_NVM_COMPARE, nsid, lba, blocks, key, psdt, 1, cdw12 & ~(32'h7 << 26),
               lba, 0);
        wait_cmd(key);
        lba += blocks;
      end
    end
  end
  wait_idle();
endtask

// Half the seeds run with a random MPS and MRRS, set before the enable.
function automatic void sgl_link_sizes();
  if (!host_rng.chance(50)) return;
  cfg_mps  = 3'(host_rng.range(0, 5));
  cfg_mrrs = 3'(host_rng.range(0, 5));
  $display("tb: MPS %0d bytes, MRRS %0d bytes", 128 << cfg_mps, 128 << cfg_mrrs);
endfunction

// ERRORS
localparam int unsigned SglErrKeyed = 0;
localparam int unsigned SglErrTransport = 1;
localparam int unsigned SglErrReserved = 2;
localparam int unsigned SglErrVendor = 3;
localparam int unsigned SglErrSubtype = 4;
localparam int unsigned SglErrLinkSubtype = 5;
localparam int unsigned SglErrSegmentNotLast = 6;
localparam int unsigned SglErrSegmentInLast = 7;
localparam int unsigned SglErrSegmentZero = 8;
localparam int unsigned SglErrSegmentOdd = 9;
localparam int unsigned SglErrShort = 10;
localparam int unsigned SglErrBucketWrite = 11;
localparam int unsigned SglErrMetaType = 12;
localparam int unsigned SglErrMetaShort = 13;
localparam int unsigned SglErrSlverr = 14;
localparam int unsigned SglErrDecerr = 15;
localparam int unsigned SglErrLastSegment = 16;
localparam int unsigned SglErrFirst = 17;
localparam int unsigned SglErrEmptyKeyed = 18;
localparam int unsigned SglErrMetaSlverr = 19;
localparam int unsigned SglErrLastTail = 20;
localparam int unsigned SglErrData = 21;
localparam int unsigned SglErrCount = 22;

// One command over four or more segments, broken as kind says. It has 8 to
// 20 pieces, so a fault in the third segment fails a block in the middle.
// Without wait_done the command is left running with its error window on.
task automatic sgl_error_command(int unsigned kind, int unsigned opcode, int unsigned nsid,
                                 longint unsigned slba, int unsigned sqid = 1,
                                 int unsigned blocks = 8, bit wait_done = 1);
  int unsigned     key;
  int unsigned     bytes;
  int unsigned     victim;
  int unsigned     segment;
  longint unsigned mptr;
  longint unsigned window;
  sgl_desc_t       desc;
  bytes = blocks * ns_host_bytes(nsid);
  if (kind == SglErrFirst) begin
    sgl_plan_single(bytes);
  end else begin
    sgl_plan_even(bytes, host_rng.range(bytes / 20 + 1, bytes / 8), 1);
    sgl_split(sgl_pieces.size() / 4);
  end
  void'(sgl_build());
  victim = 0;
  if (sgl_counts.size() >= 4) begin
    segment = 2;
    for (int unsigned s = 0; s < segment; s++) victim += sgl_counts[s];
    victim += host_rng.range(0, sgl_counts[segment] - 1);
  end
  // a Compare meets its bucket before any block can miscompare
  if (opcode == pln_pkg::OPC_NVM_COMPARE) victim = 0;
  window = 0;

  case (kind)
    SglErrKeyed, SglErrTransport, SglErrReserved, SglErrVendor, SglErrSubtype, SglErrBucketWrite: begin
      desc = sgl_pieces[victim];
      case (kind)
        SglErrKeyed: desc.kind = SglKeyed;
        SglErrTransport: desc.kind = SglTransport;
        SglErrReserved: desc.kind = host_rng.range(6, 14) << 4;
        SglErrVendor: desc.kind = SglVendor;
        SglErrSubtype: desc.kind = SglDataBlock | host_rng.range(1, 15);
        default: desc.kind = SglBitBucket;
      endcase
      sgl_write_desc(sgl_piece_addr[victim], desc);
    end
    SglErrEmptyKeyed: begin
      sgl_write_desc(sgl_piece_addr[victim], sgl_desc(0, 0, SglKeyed));
    end
    SglErrLinkSubtype: begin
      sgl_write_desc(sgl_link_addr[1], sgl_desc(sgl_segment_addr[2], sgl_segment_len[2],
                                                SglSegment | 1));
    end
    SglErrSegmentNotLast: begin
      sgl_write_desc(sgl_piece_addr[victim], sgl_desc(sgl_segment_addr[3], sgl_segment_len[3],
                                                      SglLastSegment));
    end
    SglErrSegmentInLast, SglErrLastTail: begin
      // the last descriptor of the last segment, which has no later descriptor
      victim = sgl_pieces.size() - 1;
      if (kind == SglErrSegmentInLast)
        sgl_write_desc(sgl_piece_addr[victim], sgl_desc(sgl_segment_addr[0], 16, SglSegment));
      else sgl_write_desc(sgl_piece_addr[victim], sgl_desc(0, sgl_pieces[victim].len, SglReserved));
    end
    SglErrSegmentZero, SglErrSegmentOdd: begin
      sgl_write_desc(sgl_link_addr[1], sgl_desc(sgl_segment_addr[2],
                                                (kind == SglErrSegmentZero) ? 0 :
                                                sgl_segment_len[2] - 8, SglSegment));
    end
    SglErrShort: begin
      desc = sgl_pieces[$];
      desc.len -= host_rng.range(1, desc.len - 1);
      sgl_write_desc(sgl_piece_addr[sgl_pieces.size()-1], desc);
    end
    SglErrSlverr, SglErrDecerr: begin
      window = sgl_piece_addr[victim];
      u_mem.err_decode = kind == SglErrDecerr;
    end
    SglErrLastSegment: begin
      window = sgl_segment_addr[sgl_segment_addr.size()-1] + 16 * (sgl_counts[$] - 1);
    end
    SglErrFirst: begin
      sgl_first[127:120] = SglKeyed;
    end
    SglErrData: begin
      window = sgl_pieces[victim].addr + host_rng.range(0, sgl_pieces[victim].len - 1);
    end
    default: ;
  endcase
  if (window != 0) err_window(window, 16, 1);

  mptr = 0;
  if (needs_mptr(nsid, 0)) begin
    mptr = sgl_meta(PsdtSglDesc, blocks * ns_ms[nsid-1]);
    if (kind == SglErrMetaType)
      sgl_write_desc(sgl_meta_desc, sgl_desc(sgl_meta_base, blocks * ns_ms[nsid-1],
                                             (host_rng.chance(50)) ? SglLastSegment : SglBitBucket));
    if (kind == SglErrMetaShort)
      sgl_write_desc(sgl_meta_desc, sgl_desc(sgl_meta_base, blocks * ns_ms[nsid-1] - 1,
                                             SglDataBlock));
    if (kind == SglErrMetaSlverr) begin
      window = sgl_meta_desc;
      err_window(window, 16, 1);
    end
  end
  if (opcode != pln_pkg::OPC_NVM_READ) media_fill(nsid, slba, blocks);
  sgl_submit(sqid, opcode, nsid, slba, blocks, PsdtSglDesc, key, mptr);
  if (verbose)
    $display("%0d sgl error kind %0d: piece %0d at %h of %0d bytes from byte %0d, window %h, model %s at block %0d",
             cycle, kind, victim, sgl_pieces[victim].addr, sgl_pieces[victim].len,
             sgl_piece_start[victim], window,
             status_text(cmds[key].expect_status), pm_last_fail_block());
  if (cmds[key].expect_status == StSuccess)
    tb_fail($sformatf("sgl error kind %0d: the model expects success", kind));
  if (!wait_done) return;
  wait_cmd(key);
  if (verbose)
    $display("%0d sgl error kind %0d: status %s, model block %0d", cycle, kind,
             status_text(cmds[key].status), pm_last_fail_block());
  if (window != 0) err_window(window, 16, 0);
  u_mem.err_decode = 0;
endtask

task automatic test_sgl_errors(bit write);
  longint unsigned lba;
  int unsigned opcode;
  sgl_bring_up();
  set_namespace(1, 65536, 0, 0, 0, 0, 0);
  set_namespace(2, 65536, 0, 16, 0, 0, 0);
  create_pair(1, 16);
  opcode = write ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_READ;
  lba = 0;
  for (int unsigned kind = 0; kind < SglErrCount; kind++) begin
    int unsigned nsid;
    if (kind == SglErrBucketWrite && !write) continue;
    nsid = (kind == SglErrMetaType || kind == SglErrMetaShort || kind == SglErrMetaSlverr ||
            host_rng.chance(30)) ? 2 : 1;
    if (!write) media_fill(nsid, lba, 8);
    sgl_error_command(kind, opcode, nsid, lba);
    lba += 8;
  end
  // a Compare with a bit bucket, and commands after the errors still run
  sgl_error_command(SglErrBucketWrite, pln_pkg::OPC_NVM_COMPARE, 1, lba);
  sgl_plan_even(8 * 512, 300, 5);
  sgl_run(1, opcode, 1, lba + 8, 8);
  wait_idle();
endtask

// An error response inside block 3 of a Write or Read of 8 blocks, with
// data blocks of 374, 416 and 512 bytes in segments of 3 or in one segment.
// The window sits 76 bytes before the end of block 3.
task automatic test_sgl_data_window();
  int unsigned pieces[3];
  longint unsigned lba;
  sgl_bring_up();
  set_namespace(1, 65536, 0, 0, 0, 0, 0);
  create_pair(1, 16);
  pieces = '{374, 416, 512};
  lba = 0;
  for (int unsigned write = 0; write < 2; write++) begin
    foreach (pieces[p]) begin
      for (int unsigned per = 3; per <= 1000; per += 997) begin
        int unsigned key;
        longint unsigned window;
        media_fill(1, lba, 8);
        sgl_plan_even(8 * 512, pieces[p], per);
        void'(sgl_build());
        window = sgl_stream_addr(4 * 512 - 76);
        err_window(window, 16, 1);
        if (verbose)
          $display("%0d sgl_data_window: %s, data blocks of %0d bytes, %0d a segment, window %h",
                   cycle, write ? "write" : "read", pieces[p], per, window);
        sgl_submit(1, write ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_READ, 1, lba, 8,
                   PsdtSglBuffer, key);
        if (cmds[key].expect_status != 'h004)
          tb_fail($sformatf("the model expects %s", status_text(cmds[key].expect_status)));
        wait_cmd(key);
        err_window(window, 16, 0);
        lba += 8;
      end
    end
  end
  wait_idle();
endtask

// SGL faults at random among good commands on several queues, with 4 KiB
// blocks and separate metadata, host latency and backpressure. Error windows
// stay on, because each lies on descriptors of its own command.
task automatic test_sgl_err_random();
  int unsigned queues;
  int unsigned count;
  longint unsigned lba[4];
  sgl_link_sizes();
  sgl_bring_up();
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  set_namespace(2, 1 << 18, 1, 0, 0, 0, 0);
  set_namespace(3, 1 << 18, 0, 16, 0, 0, 0);
  queues = (NumIoq < 4) ? NumIoq : 4;
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, host_rng.range(8, 32));
  u_mem.ready_percent = 70;
  u_mem.valid_percent = 80;
  u_mem.read_latency_min = 10;
  u_mem.read_latency_max = 300;
  u_mem.err_decode = host_rng.chance(50);
  u_be.ready_percent = 70;
  u_be.wr_ready_percent = 70;
  u_be.valid_percent = 80;
  count = plusarg_int("commands", 80);
  foreach (lba[n]) lba[n] = 0;
  for (int unsigned i = 0; i < count; i++) begin
    int unsigned key;
    int unsigned nsid;
    int unsigned blocks;
    int unsigned opcode;
    int unsigned kind;
    nsid   = host_rng.range(1, 3);
    blocks = (nsid == 2) ? host_rng.range(2, 5) : host_rng.range(4, 24);
    opcode = host_rng.chance(50) ? pln_pkg::OPC_NVM_READ : pln_pkg::OPC_NVM_WRITE;
    if (opcode == pln_pkg::OPC_NVM_READ) media_fill(nsid, lba[nsid], blocks);
    if (host_rng.chance(40)) begin
      do kind = host_rng.range(0, SglErrCount - 1);
      while ((kind == SglErrBucketWrite && opcode == pln_pkg::OPC_NVM_READ) ||
             ((kind == SglErrMetaType || kind == SglErrMetaShort || kind == SglErrMetaSlverr) &&
              nsid != 3));
      sgl_error_command(kind, opcode, nsid, lba[nsid], host_rng.range(1, queues), blocks, 0);
    end else begin
      sgl_io(host_rng.range(1, queues), opcode, nsid, lba[nsid], blocks, key,
             host_rng.chance(50) ? PsdtSglBuffer : PsdtSglDesc);
    end
    lba[nsid] += blocks;
    if (host_rng.chance(10)) wait_cycles(host_rng.range(1, 300));
  end
  wait_idle();
endtask

// Logical blocks cut into pieces of 1 to 16 bytes, so the walker refills
// many times inside one block.
task automatic test_sgl_tiny();
  longint unsigned lba;
  sgl_bring_up();
  set_namespace(1, 65536, 0, 0, 0, 0, 0);
  set_namespace(2, 65536, 0, 8, 1, 1, 0);
  create_pair(1, 16);
  create_pair(2, 16);
  lba = 0;
  for (int unsigned i = 0; i < 6; i++) begin
    int unsigned nsid;
    int unsigned bytes;
    int unsigned blocks;
    nsid   = 1 + i % 2;
    blocks = host_rng.range(1, 3);
    for (int unsigned pass = 0; pass < 2; pass++) begin
      bytes = blocks * ns_host_bytes(nsid);
      sgl_plan_clear();
      for (int unsigned done = 0; done < bytes;) begin
        int unsigned len;
        len = host_rng.range(1, 16);
        if (len > bytes - done) len = bytes - done;
        if (pass == 1 && host_rng.chance(20)) sgl_add_bucket(len);
        else sgl_add_data(len);
        done += len;
      end
      sgl_split(host_rng.range(3, 64));
      sgl_run(1 + pass, pass ? pln_pkg::OPC_NVM_READ : pln_pkg::OPC_NVM_WRITE, nsid, lba, blocks);
    end
    lba += blocks;
  end
  wait_idle();
endtask

// CC.EN cleared while SGL commands walk long chains with segment reads in
// flight, then SGL traffic again, which must not see any old walker state.
task automatic sgl_traffic(int unsigned queues, int unsigned count, longint unsigned lba_base);
  for (int unsigned i = 0; i < count; i++) begin
    int unsigned key;
    int unsigned blocks;
    longint unsigned lba;
    int unsigned opcode;
    lba = lba_base + 8 * i;
    blocks = host_rng.range(1, 8);
    opcode = (i % 3 == 0) ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_READ;
    media_fill(1, lba, 8);
    if (host_rng.chance(50)) begin
      sgl_plan_even(blocks * 512, host_rng.range(16, 200), host_rng.range(1, 4));
      sgl_io(1 + i % queues, opcode, 1, lba, blocks, key, PsdtSglBuffer, 0);
    end else begin
      sgl_io(1 + i % queues, opcode, 1, lba, blocks, key);
    end
  end
endtask

task automatic test_sgl_cc_reset();
  int unsigned queues;
  int unsigned cc;
  int unsigned csts;
  int unsigned waited;
  longint unsigned quiet;
  sgl_bring_up();
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  queues = (NumIoq < 4) ? NumIoq : 4;
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 64);
  u_mem.read_latency_min = 100;
  u_mem.read_latency_max = 400;
  sgl_traffic(queues, (NumIoCtx < 100) ? NumIoCtx + 16 : 100, 0);
  wait_cycles(host_rng.range(50, 600));

  reg_read(RegCc, cc);
  u_be.abort_seen = 0;
  reg_write(RegCc, cc & ~32'h1);
  quiet = u_bar.cycle - u_bar.w_accept_cycle;
  u_mem.quiet_cycle = u_mem.cycle - quiet + ResetStopCycles;
  u_msix.quiet_cycle = u_msix.cycle - quiet + ResetStopCycles;
  waited = 0;
  do begin
    reg_read(RegCsts, csts);
    waited++;
  end while (csts[0] && waited < 5000);
  if (csts[0]) tb_fail("CSTS.RDY still set after CC.EN cleared");
  if (!u_be.abort_seen) tb_fail("no backend abort during the controller reset");
  foreach (cq_live[q]) begin
    cq_live[q] = 0;
    sq_live[q] = 0;
  end
  u_mem.quiet_cycle  = '1;
  u_msix.quiet_cycle = '1;
  $display("tb: %0d commands in flight at the reset", outstanding);
  forget_outstanding();
  pm_controller_reset();
  controller_enable(16, 16);
  fork
    cq_reaper(0);
  join_none
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 32);
  sgl_traffic(queues, 40, 1 << 19);
  wait_idle();
endtask

// RANDOM MIX
// SGL and PRP commands on several queues with host backpressure and random
// latency, disjoint buffers and LBAs for everything in flight.
task automatic test_sgl_random();
  int unsigned queues;
  int unsigned count;
  longint unsigned lba[5];
  sgl_link_sizes();
  sgl_bring_up();
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  set_namespace(2, 1 << 18, 1, 0, 0, 0, 0);
  set_namespace(3, 1 << 18, 0, 16, 0, 0, 0);
  set_namespace(4, 1 << 18, 0, 8, 1, 1, 0);
  queues = (NumIoq < 4) ? NumIoq : 4;
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, host_rng.range(4, 64), q % 2);
  u_mem.ready_percent = 60;
  u_mem.valid_percent = 70;
  u_mem.read_latency_min = 10;
  u_mem.read_latency_max = 400;
  u_be.ready_percent = 60;
  u_be.wr_ready_percent = 60;
  u_be.valid_percent = 70;
  count = plusarg_int("commands", 100);
  foreach (lba[n]) lba[n] = 0;
  for (int unsigned i = 0; i < count; i++) begin
    int unsigned key;
    int unsigned nsid;
    int unsigned blocks;
    int unsigned opcode;
    int unsigned pick;
    int unsigned cdw12;
    nsid   = host_rng.range(1, 4);
    blocks = (nsid == 2) ? host_rng.range(1, 6) : host_rng.range(1, 48);
    pick   = host_rng.range(0, 99);
    if (pick < 45) opcode = pln_pkg::OPC_NVM_READ;
    else if (pick < 90) opcode = pln_pkg::OPC_NVM_WRITE;
    else opcode = pln_pkg::OPC_NVM_COMPARE;
    // namespace 4 moves its PI unchecked, inserted and stripped half the time
    cdw12 = (nsid == 4 && host_rng.chance(50)) ? (32'h1 << 29) : 0;
    if (opcode != pln_pkg::OPC_NVM_WRITE) media_fill(nsid, lba[nsid], blocks);
    sgl_cross_pages = host_rng.chance(30);
    if (host_rng.chance(80))
      sgl_io(host_rng.range(1, queues), opcode, nsid, lba[nsid], blocks, key,
             host_rng.chance(50) ? PsdtSglBuffer : PsdtSglDesc, 1, cdw12);
    else
      io_command(host_rng.range(1, queues), opcode, nsid, lba[nsid], blocks, key, 'hFFFF_FFFF,
                 host_rng.chance(30), cdw12);
    lba[nsid] += blocks;
    if (host_rng.chance(10)) wait_cycles(host_rng.range(1, 300));
  end
  wait_idle();
endtask

// PLAN REVIEW CASE R3
// A 4 KiB one-block read described by sixteen 256-byte data blocks, mixed
// into 4 KiB PRP reads that stream on the other queues. Every R3 read must
// complete, the stream must keep 85% of 16 bytes a cycle, and no streaming
// queue may go more than R3GapBound cycles without a completion while it
// has commands outstanding.
localparam int unsigned R3GapBound = 4000;

longint unsigned r3_last_done[5];

task automatic test_sgl_r3();
  int unsigned     total;
  int unsigned     queues;
  int unsigned     submitted [5];
  int unsigned     r3_keys   [$];
  longint unsigned start;
  longint unsigned stop;
  longint unsigned worst_gap;
  longint unsigned worst_r3;
  real             rate;
  bit              watching;
  sgl_bring_up();
  set_namespace(1, 1 << 20, 1, 0, 0, 0, 0);
  queues = (NumIoq < 4) ? NumIoq : 4;
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 16);
  perf_settings(300);
  total = plusarg_int("commands", 160);
  media_fill(1, 0, total);
  foreach (submitted[q]) submitted[q] = 0;
  worst_gap = 0;
  watching  = 1;
  start     = cycle;
  foreach (r3_last_done[q]) r3_last_done[q] = cycle;

  // gap watch on the streaming queues
  fork
    begin
      int unsigned seen[5];
      foreach (seen[q]) seen[q] = cq_reaped[q];
      while (watching) begin
        @(posedge clk);
        for (int unsigned q = 1; q < queues; q++) begin
          if (cq_reaped[q] != seen[q] || submitted[q] == cq_reaped[q]) begin
            seen[q] = cq_reaped[q];
            r3_last_done[q] = cycle;
          end else if (cycle - r3_last_done[q] > worst_gap) worst_gap = cycle - r3_last_done[q];
        end
      end
    end
  join_none

  for (int unsigned i = 0; i < total; i++) begin
    int unsigned key;
    int unsigned q;
    q = 1 + i % queues;
    while (submitted[q] - cq_reaped[q] >= 32 / queues) @(posedge clk);
    if (q == queues) begin
      sgl_plan_even(4096, 256, 16);
      void'(sgl_build());
      sgl_submit(q, pln_pkg::OPC_NVM_READ, 1, i, 1, PsdtSglBuffer, key);
      r3_keys.push_back(key);
    end else begin
      io_command(q, pln_pkg::OPC_NVM_READ, 1, i, 1, key, 0);
    end
    submitted[q]++;
  end
  wait_idle();
  stop = cycle;
  watching = 0;

  worst_r3 = 0;
  foreach (r3_keys[k]) begin
    if (!cmds[r3_keys[k]].done) tb_fail("an R3 read did not complete");
    else if (cmds[r3_keys[k]].done_cycle - cmds[r3_keys[k]].submit_cycle > worst_r3)
      worst_r3 = cmds[r3_keys[k]].done_cycle - cmds[r3_keys[k]].submit_cycle;
  end
  rate = real'(total) * 4096.0 / real'(stop - start);
  $display("measure: %s %0d commands %.2f bytes per cycle (%.1f%% of 16), longest stream gap %0d cycles (bound %0d), slowest R3 read %0d cycles",
           test_name, total, rate, rate * 100.0 / 16.0, worst_gap, R3GapBound, worst_r3);
  if (rate < 0.85 * 16.0) tb_fail($sformatf("%.2f bytes per cycle with R3 reads, target 13.6", rate));
  if (worst_gap > R3GapBound)
    tb_fail($sformatf("a streaming queue waited %0d cycles for a completion, bound %0d", worst_gap,
                      R3GapBound));
endtask

// THROUGHPUT
// 4 KiB sequential reads or writes, one data block per command, at the
// conditions of test_perf_stream.
task automatic test_perf_sgl(bit write);
  int unsigned     total;
  int unsigned     per_queue;
  int unsigned     submitted[5];
  longint unsigned start;
  longint unsigned stop;
  int unsigned     queues;
  real             rate;
  sgl_bring_up();
  set_namespace(1, 1 << 20, 1, 0, 0, 0, 0);
  queues = (NumIoq < 4) ? NumIoq : 4;
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 16);
  perf_settings(300);
  total = plusarg_int("commands", 200);
  per_queue = 32 / queues;
  if (!write) media_fill(1, 0, total);
  foreach (submitted[q]) submitted[q] = 0;
  start = cycle;
  for (int unsigned i = 0; i < total; i++) begin
    int unsigned key;
    int unsigned q;
    q = 1 + i % queues;
    while (submitted[q] - cq_reaped[q] >= per_queue) @(posedge clk);
    sgl_plan_clear();
    sgl_add(data_page(), 4096, SglDataBlock);
    void'(sgl_build());
    sgl_submit(q, write ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_READ, 1, i, 1, PsdtSglBuffer,
               key);
    submitted[q]++;
  end
  wait_idle();
  stop = cycle;
  rate = real'(total) * 4096.0 / real'(stop - start);
  $display("measure: %s %0d commands %0d cycles %.2f bytes per cycle, %.1f%% of 16 (target 85%%)",
           test_name, total, stop - start, rate, rate * 100.0 / 16.0);
  if (rate < 0.85 * 16.0) tb_fail($sformatf("%.2f bytes per cycle, target 13.6", rate));
endtask
