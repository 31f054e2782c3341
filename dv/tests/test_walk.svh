// BACKEND WRITE WATCH
// Blocks each write tag delivered and the first flagged one, kept after the
// status so that a test can look at them once its command completed.
int unsigned walk_wr_blocks[512];
int          walk_wr_flag  [512];
int unsigned walk_wr_tag   [longint unsigned];  // tag by namespace index and SLBA

function automatic longint unsigned walk_wr_key(int unsigned ns_index, longint unsigned slba);
  return (longint'(ns_index) << 56) | slba[55:0];
endfunction

always @(posedge clk) begin
  if (rst_n && be_desc_valid && be_desc_ready && be_desc_op == 3'd1) begin
    walk_wr_tag[walk_wr_key(be_desc_ns, be_desc_slba)] = be_desc_tag;
    walk_wr_blocks[be_desc_tag] = 0;
    walk_wr_flag[be_desc_tag] = -1;
  end
  if (rst_n && be_wr_valid && be_wr_ready && be_wr_last) begin
    if (be_wr_err && walk_wr_flag[be_wr_tag] < 0)
      walk_wr_flag[be_wr_tag] = walk_wr_blocks[be_wr_tag];
    walk_wr_blocks[be_wr_tag]++;
  end
end

// DATA READS
// Host data reads of the command under test, for counting reads of blocks
// past its failing one.
bit              walk_ar_watch;
longint unsigned walk_ar_addr  [$];

always @(posedge clk) begin
  if (walk_ar_watch && rst_n && m_axi_arvalid && m_axi_arready && m_axi_arid[IdW-1-:2] == 2'd0)
    walk_ar_addr.push_back(m_axi_araddr);
end

// Logged reads that start inside a data block of the last build holding
// stream bytes at or past from.
function automatic int unsigned walk_reads_from(longint unsigned from);
  int unsigned count;
  count = 0;
  foreach (walk_ar_addr[a]) begin
    foreach (sgl_pieces[p]) begin
      if (sgl_pieces[p].kind == SglDataBlock && sgl_piece_start[p] + sgl_pieces[p].len > from &&
          walk_ar_addr[a] >= sgl_pieces[p].addr &&
          walk_ar_addr[a] < sgl_pieces[p].addr + sgl_pieces[p].len) begin
        count++;
        break;
      end
    end
  end
  return count;
endfunction

// EXPECTATIONS
// The model's failing block of each command, taken right after its submission.
typedef struct {
  int unsigned     nsid;
  longint unsigned slba;
  int unsigned     blocks;
  int              fail_block;
  bit              exact;       // no earlier block can fail for the same reason
} walk_note_t;

walk_note_t walk_notes[int unsigned];

function automatic void walk_note(int unsigned key, int unsigned nsid, longint unsigned slba,
                                  int unsigned blocks);
  walk_note_t note;
  note.nsid = nsid;
  note.slba = slba;
  note.blocks = blocks;
  note.fail_block = pm_last_fail_block();
  note.exact = 1;
  walk_notes[key] = note;
endfunction

// A Write must deliver exactly the blocks before its failing one, then that
// block flagged, and nothing after it. A Write that succeeds delivers every
// block unflagged. When the controller took the alternative status, or the
// failure comes from a descriptor read that also holds descriptors of
// earlier blocks, the flagged block may come earlier.
function automatic void walk_check_write(int unsigned key, string what);
  walk_note_t      note;
  longint unsigned wkey;
  int unsigned     tag;
  note = walk_notes[key];
  wkey = walk_wr_key(note.nsid - 1, note.slba);
  if (!cmds[key].done) return;
  if (!walk_wr_tag.exists(wkey)) begin
    tb_fail($sformatf("%s: no backend write at LBA %0d", what, note.slba));
    return;
  end
  tag = walk_wr_tag[wkey];
  if (cmds[key].expect_status == StSuccess) begin
    if (walk_wr_flag[tag] >= 0 || walk_wr_blocks[tag] != note.blocks)
      tb_fail($sformatf(
              "%s: a good write delivered %0d of %0d blocks, flagged block %0d",
              what,
              walk_wr_blocks[tag],
              note.blocks,
              walk_wr_flag[tag]
              ));
    return;
  end
  if (walk_wr_flag[tag] < 0) begin
    tb_fail($sformatf(
            "%s: %0d blocks delivered and none flagged, failing block %0d",
            what,
            walk_wr_blocks[tag],
            note.fail_block
            ));
    return;
  end
  if (walk_wr_flag[tag] > note.fail_block ||
      (walk_wr_flag[tag] != note.fail_block && cmds[key].status == cmds[key].expect_status &&
       cmds[key].alt_status < 0 && note.exact))
    tb_fail($sformatf(
            "%s: block %0d flagged, failing block %0d", what, walk_wr_flag[tag], note.fail_block));
  if (walk_wr_blocks[tag] != walk_wr_flag[tag] + 1)
    tb_fail($sformatf(
            "%s: %0d blocks delivered with block %0d flagged",
            what,
            walk_wr_blocks[tag],
            walk_wr_flag[tag]
            ));
endfunction

// Every command of a list must complete within limit cycles of the call.
task automatic walk_wait_all(int unsigned keys[$], int unsigned limit);
  longint unsigned start;
  start = cycle;
  foreach (keys[k]) begin
    while (cmds.exists(keys[k]) && !cmds[keys[k]].done && cycle - start < limit) @(posedge clk);
    if (cmds.exists(keys[k]) && !cmds[keys[k]].done) begin
      tb_fail(
          $sformatf(
          "SQ %0d CID %0h still open %0d cycles on", cmds[keys[k]].sqid, cmds[keys[k]].cid, limit));
      return;
    end
  end
endtask

task automatic walk_latency(int unsigned low, int unsigned high);
  u_mem.read_latency_min = low;
  u_mem.read_latency_max = high;
endtask

// STAGING AFTER FAILURES
// Eight-block Writes and Reads of 4 KiB blocks on every channel want more
// staging pages than there are, so pages that a failed command kept would
// stall them.
task automatic walk_pages_free(int unsigned nsid, longint unsigned slba, int unsigned queues);
  int unsigned keys[$];
  int unsigned key;
  media_fill(nsid, slba, 128);
  for (int unsigned i = 0; i < 16; i++) begin
    io_command(1 + i % queues, (i % 2) ? pln_pkg::OPC_NVM_READ : pln_pkg::OPC_NVM_WRITE, nsid,
               slba + 8 * i, 8, key);
    keys.push_back(key);
  end
  walk_wait_all(keys, 400000);
endtask

// STAGING PAGES
// Once every command has ended, each of the 112 data pages of staging must be
// back in the free list, within a short drain of the block pipe. A page that
// a failed command kept never returns.
localparam int unsigned WalkDataPages = pln_pkg::NumPages - pln_pkg::MboxPages;
localparam int unsigned WalkDrainCycles = 2000;

task automatic walk_staging_check(string what);
`ifdef PLN_NETLIST
  tb_fail($sformatf("%s: the staging check needs the free list of pln_stage", what));
`else
  int unsigned waited;
  wait_idle();
  waited = 0;
  while (dut.u_stage.free_count != WalkDataPages && waited < WalkDrainCycles) begin
    @(posedge clk);
    waited++;
  end
  if (dut.u_stage.free_count != WalkDataPages)
    tb_fail($sformatf(
            "%s: %0d of %0d staging pages free %0d cycles after the commands ended",
            what,
            dut.u_stage.free_count,
            WalkDataPages,
            WalkDrainCycles
            ));
`endif
endtask

// W1 STOP RULES
localparam int unsigned WalkDataErr = 0;  // SLVERR on a data line of a write
localparam int unsigned WalkGuard = 1;  // guard error of a write
localparam int unsigned WalkType = 2;  // bad descriptor type
localparam int unsigned WalkShort = 3;  // the SGL ends inside the block
localparam int unsigned WalkSegment = 4;  // segment descriptor in mid-segment
localparam int unsigned WalkDescErr = 5;  // SLVERR on the descriptor

function automatic int unsigned walk_bad_type(bit write);
  int unsigned pick;
  pick = host_rng.range(0, write ? 5 : 4);
  case (pick)
    0: return SglKeyed;
    1: return SglTransport;
    2: return host_rng.range(6, 14) << 4;
    3: return SglVendor;
    4: return SglDataBlock | host_rng.range(1, 15);
    default: return SglBitBucket;
  endcase
endfunction

// One Read or Write in pieces of a fixed size, which fails in block victim
// at a piece after the block's first one, so the block has a segment queued
// (or has reads started) when the failure is met. The window of a data or
// descriptor error stays on until walk_stop_end.
longint unsigned walk_window;
longint unsigned walk_later_byte;  // first stream byte past the failing block
int unsigned     walk_later_cases;  // failing writes with reads of later blocks

task automatic walk_stop_case(int unsigned kind, bit write, int unsigned nsid,
                              longint unsigned slba, int unsigned blocks, int unsigned piece,
                              int unsigned per_segment, int unsigned victim_block,
                              int unsigned sqid, output int unsigned key);
  int unsigned     bytes;
  int unsigned     first;
  int unsigned     last;
  int unsigned     victim;
  int unsigned     cdw12;
  int unsigned     apptag;
  longint unsigned mptr;
  sgl_desc_t       desc;
  bytes = ns_host_bytes(nsid);
  sgl_plan_even(blocks * bytes, piece, per_segment);
  first  = victim_block * bytes / piece;
  last   = ((victim_block + 1) * bytes - 1) / piece;
  victim = (kind == WalkDataErr && host_rng.chance(60)) ? last : host_rng.range(first + 1, last);
  if (kind == WalkShort) begin
    while (sgl_pieces.size() > victim) void'(sgl_pieces.pop_back());
    sgl_split(per_segment);
  end
  void'(sgl_build());
  media_fill(nsid, slba, blocks);
  mptr = needs_mptr(nsid, 0) ? sgl_meta(PsdtSglBuffer, blocks * ns_ms[nsid-1]) : 0;
  cdw12 = 0;
  apptag = host_rng.range(0, 'hFFFE);
  walk_window = 0;

  case (kind)
    WalkDataErr: begin
      walk_window = (sgl_pieces[victim].addr + 15) & ~64'hF;
      if (walk_window + 16 > sgl_pieces[victim].addr + sgl_pieces[victim].len)
        walk_window = sgl_pieces[victim].addr;
    end
    WalkGuard: begin
      longint unsigned addr;
      bit [7:0] value;
      cdw12 = 32'h1 << 28;
      sgl_host_pi(nsid, blocks, slba[31:0], apptag);
      addr  = sgl_stream_addr(victim_block * bytes + host_rng.range(0, ns_data_bytes(nsid) - 1));
      value = ~u_mem.read8(addr);
      u_mem.write8(addr, value);
      pm_host_write8(addr, value);
    end
    WalkType: begin
      desc = sgl_pieces[victim];
      desc.kind = walk_bad_type(write);
      sgl_write_desc(sgl_piece_addr[victim], desc);
    end
    WalkSegment: begin
      sgl_write_desc(sgl_piece_addr[victim], sgl_desc(
                     sgl_segment_addr[0], 16, host_rng.chance(50) ? SglSegment : SglLastSegment));
    end
    WalkDescErr: begin
      walk_window = sgl_piece_addr[victim];
    end
    default: ;
  endcase
  if (walk_window != 0) err_window(walk_window, 16, 1);

  walk_later_byte = (victim_block + 1) * bytes;
  walk_ar_addr.delete();
  walk_ar_watch = 1;
  sgl_submit(sqid, write ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_READ, nsid, slba, blocks,
             PsdtSglBuffer, key, mptr, cdw12, slba[31:0], (32'hFFFF << 16) | apptag);
  walk_note(key, nsid, slba, blocks);
  walk_notes[key].exact = kind != WalkDescErr;
  if (verbose)
    $display(
        "%0d walk stop kind %0d %s: %0d blocks of %0d bytes, pieces of %0d, %0d a segment, piece %0d in block %0d, model %s at block %0d",
        cycle,
        kind,
        write ? "write" : "read",
        blocks,
        bytes,
        piece,
        per_segment,
        victim,
        victim_block,
        status_text(
            cmds[key].expect_status
        ),
        walk_notes[key].fail_block
    );
  if (cmds[key].expect_status == StSuccess)
    tb_fail($sformatf("walk stop kind %0d: the model expects success", kind));
  else if (kind != WalkDescErr && walk_notes[key].fail_block != victim_block)
    tb_fail($sformatf(
            "walk stop kind %0d: the model fails block %0d, not block %0d",
            kind,
            walk_notes[key].fail_block,
            victim_block
            ));
endtask

task automatic walk_stop_end(int unsigned key, bit write, string what);
  int unsigned later;
  wait_cmd_bounded(key, 100000);
  walk_ar_watch = 0;
  later = walk_reads_from(walk_later_byte);
  if (write && later != 0) walk_later_cases++;
  if (verbose) $display("%0d %s: %0d reads of later blocks", cycle, what, later);
  if (write) walk_check_write(key, what);
  if (walk_window != 0) err_window(walk_window, 16, 0);
  walk_window = 0;
endtask

// Long PRP Reads and Writes on SQ 1 that keep the block pipe busy while
// stream is set, two at a time.
bit walk_stream;
bit walk_stream_busy;
int unsigned walk_stream_keys[$];

task automatic walk_streamer(int unsigned nsid, longint unsigned slba, int unsigned blocks);
  int unsigned     in_flight;
  longint unsigned lba;
  lba = slba;
  while (walk_stream) begin
    int unsigned key;
    in_flight = 0;
    foreach (walk_stream_keys[k]) if (!cmds[walk_stream_keys[k]].done) in_flight++;
    if (in_flight < 2) begin
      media_fill(nsid, lba, blocks);
      io_command(1, host_rng.chance(70) ? pln_pkg::OPC_NVM_READ : pln_pkg::OPC_NVM_WRITE, nsid, lba,
                 blocks, key);
      walk_stream_keys.push_back(key);
      lba += blocks;
    end else begin
      wait_cycles(20);
    end
  end
  walk_stream_busy = 0;
endtask

task automatic walk_stream_start(int unsigned nsid, longint unsigned slba, int unsigned blocks);
  walk_stream = 1;
  walk_stream_busy = 1;
  walk_stream_keys.delete();
  fork
    walk_streamer(nsid, slba, blocks);
  join_none
endtask

task automatic walk_stream_stop();
  walk_stream = 0;
  while (walk_stream_busy) @(posedge clk);
  walk_wait_all(walk_stream_keys, 400000);
endtask

// SGL Writes of 512 and 520-byte blocks in 64 and 65-byte data blocks (and
// 32-byte ones), failing in block k by a data read error, a guard error or a
// bad descriptor after the block's first segment. The backend must see
// blocks 0 to k-1, block k flagged and nothing else, and the command must
// end. Half of the rounds run beside long transfers on another queue.
task automatic walk_stop_rounds(bit write, int unsigned rounds);
  int unsigned     kinds  [$];
  longint unsigned lba    [4];
  int unsigned     errors;
  if (write) kinds = '{WalkDataErr, WalkGuard, WalkType, WalkShort, WalkSegment, WalkDescErr};
  else kinds = '{WalkType, WalkShort, WalkSegment, WalkDescErr};
  foreach (lba[n]) lba[n] = 0;
  errors = 0;
  walk_later_cases = 0;
  for (int unsigned round = 0; round < rounds; round++) begin
    int unsigned key;
    int unsigned kind;
    int unsigned nsid;
    int unsigned blocks;
    int unsigned piece;
    int unsigned per_segment;
    int unsigned victim_block;
    bit          stream;
    kind = kinds[round%kinds.size()];
    case ((round / kinds.size()) % 3)
      0: walk_latency(200, 400);
      1: walk_latency(10, 40);
      default: walk_latency(0, 2);
    endcase
    if (kind == WalkGuard) nsid = host_rng.chance(50) ? 2 : 3;
    else nsid = host_rng.range(1, 3);
    blocks = host_rng.range(3, 8);
    victim_block = host_rng.chance(30) ? 0 : host_rng.range(0, blocks - 1);
    // pieces end on block boundaries, so the failing piece lies in block k
    piece = ns_host_bytes(nsid) / ((ns_host_bytes(nsid) % 16 == 0 && host_rng.chance(25)) ? 16 : 8);
    per_segment = host_rng.chance(50) ? 1000 : host_rng.range(3, 9);
    stream = (round / (3 * kinds.size())) % 2 == 1;
    if (stream) walk_stream_start(4, 1000 * round, 32);
    if (stream) wait_cycles(host_rng.range(100, 2000));
    walk_stop_case(kind, write, nsid, lba[nsid], blocks, piece, per_segment, victim_block,
                   2 + round % 2, key);
    walk_stop_end(key, write, $sformatf("round %0d kind %0d", round, kind));
    if (stream) walk_stream_stop();
    walk_staging_check($sformatf("round %0d kind %0d", round, kind));
    lba[nsid] += blocks;
    errors++;
    if (errors == 12) begin
      wait_idle();
      err_check_log($sformatf("after round %0d", round));
      errors = 0;
    end
  end
  wait_idle();
  err_check_log("after the stop rounds");
  if (write) begin
    $display("tb: %0d of %0d failing writes had reads of a later block started", walk_later_cases,
             rounds);
    if (walk_later_cases == 0) tb_fail("no failing write had reads of a later block started");
  end
  walk_latency(20, 120);
  walk_pages_free(4, 100000, 3);
endtask

task automatic walk_stop_setup();
  sgl_bring_up();
  set_namespace(1, 1 << 16, 0, 0, 0, 0, 0);
  set_namespace(2, 1 << 16, 0, 8, 1, 1, 0);
  set_namespace(3, 1 << 16, 0, 8, 0, 1, 0);
  set_namespace(4, 1 << 20, 1, 0, 0, 0, 0);
  for (int unsigned q = 1; q <= 3; q++) create_pair(q, 32);
endtask

task automatic test_walk_w1_write();
  walk_stop_setup();
  walk_stop_rounds(1, plusarg_int("rounds", 36));
endtask

task automatic test_walk_w1_read();
  walk_stop_setup();
  walk_stop_rounds(0, plusarg_int("rounds", 24));
endtask

// W2 FULL SEGMENT QUEUES
// A plan of data blocks of about size bytes each (size / 2 to size * 3 / 2
// when ragged), with segments of per_segment descriptors.
function automatic void walk_plan_small(int unsigned bytes, int unsigned size, bit ragged,
                                        bit buckets, int unsigned per_segment);
  sgl_plan_clear();
  for (int unsigned done = 0; done < bytes;) begin
    int unsigned len;
    len = ragged ? host_rng.range(size / 2, size * 3 / 2) : size;
    if (len > bytes - done) len = bytes - done;
    if (ragged && host_rng.chance(3)) sgl_add_data(0);
    if (buckets && host_rng.chance(10)) sgl_add_bucket(len);
    else sgl_add_data(len);
    done += len;
  end
  sgl_split(per_segment);
endfunction

// R3 commands (4 KiB blocks in sixteen 256-byte data blocks, and 512-byte
// blocks in sixteen 32-byte ones) on SQs 2 and 3 while long transfers on
// SQ 1 hold the block pipe, so the segment queue of an R3 channel fills
// while its block waits. Host latency is short, so the walk is never the
// slower side.
task automatic test_walk_w2_r3_held();
  int unsigned     keys  [$];
  longint unsigned lba   [3];
  int unsigned     count;
  sgl_bring_up();
  set_namespace(1, 1 << 20, 1, 0, 0, 0, 0);
  set_namespace(2, 1 << 16, 0, 0, 0, 0, 0);
  set_namespace(3, 1 << 20, 1, 0, 0, 0, 0);
  for (int unsigned q = 1; q <= 3; q++) create_pair(q, 32);
  u_mem.ready_percent = 100;
  u_mem.valid_percent = 100;
  walk_latency(10, 40);
  u_be.latency_min = 10;
  u_be.latency_max = 20;
  foreach (lba[n]) lba[n] = 0;
  count = plusarg_int("commands", 48);
  walk_stream_start(3, 0, 32);
  wait_cycles(1000);
  for (int unsigned i = 0; i < count; i++) begin
    int unsigned key;
    int unsigned nsid;
    int unsigned blocks;
    int unsigned opcode;
    int unsigned bytes;
    int unsigned open;
    nsid   = host_rng.chance(60) ? 1 : 2;
    blocks = host_rng.range(1, 4);
    bytes  = blocks * ns_data_bytes(nsid);
    opcode = host_rng.chance(75) ? pln_pkg::OPC_NVM_READ : pln_pkg::OPC_NVM_WRITE;
    walk_plan_small(bytes, ns_data_bytes(nsid) / 16, 0, 0, host_rng.chance(50
                    ) ? 16 * blocks : host_rng.range(2, 20));
    if (opcode == pln_pkg::OPC_NVM_READ) media_fill(nsid, lba[nsid], blocks);
    sgl_io(2 + i % 2, opcode, nsid, lba[nsid], blocks, key, PsdtSglBuffer, 0);
    keys.push_back(key);
    lba[nsid] += blocks;
    do begin
      open = 0;
      foreach (keys[k]) if (!cmds[keys[k]].done) open++;
      if (open >= 4) @(posedge clk);
    end while (open >= 4);
  end
  walk_wait_all(keys, 300000);
  walk_stream_stop();
  wait_idle();
endtask

// Every channel busy with SGLs of many small data blocks (8 to 96 bytes,
// some of length 0, bit buckets in reads) on 512 and 4,096-byte blocks and
// separate metadata, with host latency and backpressure. Every third group
// of 20 commands slows the backend's write data and media reads, so staging
// fills and the walks run ahead of their blocks until the queues are full.
task automatic test_walk_w2_many();
  int unsigned     keys   [$];
  longint unsigned lba    [4];
  int unsigned     queues;
  int unsigned     count;
  sgl_bring_up();
  set_namespace(1, 1 << 16, 0, 0, 0, 0, 0);
  set_namespace(2, 1 << 16, 1, 0, 0, 0, 0);
  set_namespace(3, 1 << 16, 0, 16, 0, 0, 0);
  queues = (NumIoq < 8) ? NumIoq : 8;
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 32);
  u_mem.ready_percent = 80;
  u_mem.valid_percent = 85;
  walk_latency(5, 200);
  u_be.ready_percent = 80;
  u_be.wr_ready_percent = 80;
  foreach (lba[n]) lba[n] = 0;
  count = plusarg_int("commands", 120);
  for (int unsigned i = 0; i < count; i++) begin
    int unsigned key;
    int unsigned nsid;
    int unsigned blocks;
    int unsigned opcode;
    if (i % 20 == 0) begin
      bit slow;
      slow = (i / 20) % 3 == 2;
      u_be.wr_ready_percent = slow ? 5 : 80;
      u_be.latency_min = slow ? 400 : 10;
      u_be.latency_max = slow ? 1200 : 80;
    end
    nsid   = host_rng.range(1, 3);
    blocks = (nsid == 2) ? host_rng.range(1, 2) : host_rng.range(1, 6);
    opcode = host_rng.chance(50) ? pln_pkg::OPC_NVM_READ : pln_pkg::OPC_NVM_WRITE;
    walk_plan_small(blocks * ns_host_bytes(nsid), host_rng.range(16, 64), 1,
                    opcode == pln_pkg::OPC_NVM_READ, host_rng.range(2, 40));
    if (opcode == pln_pkg::OPC_NVM_READ) media_fill(nsid, lba[nsid], blocks);
    while (outstanding >= 2 * pln_pkg::NumChan) @(posedge clk);
    sgl_io(1 + i % queues, opcode, nsid, lba[nsid], blocks, key, host_rng.chance(50
           ) ? PsdtSglBuffer : PsdtSglDesc, 0);
    keys.push_back(key);
    lba[nsid] += blocks;
  end
  walk_wait_all(keys, 400000);
  wait_idle();
endtask

// Short commands at nearly zero host latency, a third of them failing at
// their first descriptor, so channels are released and loaded again while
// the walk of their last command may still be in the pipeline. A stale
// write-back on a reloaded channel shows as wrong data or a wrong status.
task automatic test_walk_w2_reload();
  int unsigned     keys   [$];
  longint unsigned lba    [2];
  int unsigned     queues;
  int unsigned     count;
  sgl_bring_up();
  set_namespace(1, 1 << 16, 0, 0, 0, 0, 0);
  set_namespace(2, 1 << 16, 0, 16, 0, 0, 0);
  queues = (NumIoq < 4) ? NumIoq : 4;
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 32);
  u_mem.ready_percent = 100;
  u_mem.valid_percent = 100;
  walk_latency(0, 2);
  u_be.latency_min = 2;
  u_be.latency_max = 10;
  u_be.ready_percent = 100;
  u_be.wr_ready_percent = 100;
  foreach (lba[n]) lba[n] = 0;
  count = plusarg_int("commands", 600);
  for (int unsigned i = 0; i < count; i++) begin
    int unsigned key;
    int unsigned nsid;
    int unsigned blocks;
    int unsigned opcode;
    int unsigned pick;
    int unsigned psdt;
    int unsigned bad;
    longint unsigned mptr;
    nsid   = host_rng.range(1, 2);
    blocks = host_rng.range(1, 2);
    opcode = host_rng.chance(50) ? pln_pkg::OPC_NVM_READ : pln_pkg::OPC_NVM_WRITE;
    pick   = host_rng.range(0, 99);
    media_fill(nsid, lba[nsid-1], blocks);
    if (pick < 25) begin
      // PRP
      io_command(1 + i % queues, opcode, nsid, lba[nsid-1], blocks, key);
    end else begin
      if (pick < 55) sgl_plan_single(blocks * 512);
      else walk_plan_small(blocks * 512, host_rng.range(64, 512), 1, 0, host_rng.range(1, 4));
      void'(sgl_build());
      // a bad SGL1 or a bad first descriptor
      if (pick >= 80) begin
        bad = walk_bad_type(opcode == pln_pkg::OPC_NVM_WRITE);
        if (sgl_counts.size() == 0 || host_rng.chance(50)) sgl_first[127:120] = bad;
        else
          sgl_write_desc(sgl_piece_addr[0], sgl_desc(sgl_pieces[0].addr, sgl_pieces[0].len, bad));
      end
      psdt = host_rng.chance(50) ? PsdtSglBuffer : PsdtSglDesc;
      mptr = needs_mptr(nsid, 0) ? sgl_meta(psdt, blocks * ns_ms[nsid-1]) : 0;
      sgl_submit(1 + i % queues, opcode, nsid, lba[nsid-1], blocks, psdt, key, mptr);
    end
    keys.push_back(key);
    lba[nsid-1] += blocks;
    while (outstanding >= 2 * pln_pkg::NumChan) @(posedge clk);
  end
  walk_wait_all(keys, 200000);
  wait_idle();
  err_check_log("after the short commands");
endtask

// W3 LIST PAGE ENDS
// A PRP list that starts at qword slot of its page. The list chains at
// qword 511 when more than one entry is left there. Every list page is
// recorded, and a list read of any other page fails the test.
bit          walk_list_watch;
bit          walk_list_page    [longint unsigned];
int unsigned walk_list_entries;
int unsigned walk_list_tails;

always @(posedge clk) begin
  if (walk_list_watch && rst_n && m_axi_arvalid && m_axi_arready &&
      m_axi_arid[IdW-1-:2] == 2'd2 && !walk_list_page.exists(
          m_axi_araddr >> 12
      ))
    tb_fail($sformatf("list read of %h, which is not a list page", m_axi_araddr));

  // four-beat reads of qwords 504 to 511
  if (walk_list_watch && rst_n && m_axi_arvalid && m_axi_arready &&
      m_axi_arid[IdW-1-:2] == 2'd2 && m_axi_araddr[11:0] == 12'hFC0 && m_axi_arlen == 8'd3)
    walk_list_tails++;
end

task automatic walk_prp_command(int unsigned sqid, int unsigned opcode, int unsigned nsid,
                                longint unsigned slba, int unsigned blocks, int unsigned offset,
                                int unsigned slot, output int unsigned key);
  sqe_t            sqe;
  longint unsigned pages     [$];
  longint unsigned prp1;
  longint unsigned prp2;
  longint unsigned list;
  int unsigned     remaining;
  prp1 = data_page() + offset;
  remaining = blocks * ns_data_bytes(nsid) + offset;
  remaining = (remaining > 4096) ? remaining - 4096 : 0;
  while (remaining != 0) begin
    pages.push_back(data_page());
    remaining = (remaining > 4096) ? remaining - 4096 : 0;
  end
  if (pages.size() < 2) tb_fail($sformatf("%0d PRP entries, no list", pages.size()));
  walk_list_entries = pages.size();
  list = alloc_pages(1);
  fill_random(list, 4096);
  check_pages.push_back(list);
  walk_list_page[list>>12] = 1;
  prp2 = list + 8 * slot;
  foreach (pages[i]) begin
    if (slot == 511 && i + 1 != pages.size()) begin
      longint unsigned next;
      next = alloc_pages(1);
      fill_random(next, 4096);
      check_pages.push_back(next);
      walk_list_page[next>>12] = 1;
      host_write32(list + 4088, next[31:0]);
      host_write32(list + 4092, next[63:32]);
      list = next;
      slot = 0;
    end
    host_write32(list + 8 * slot, pages[i][31:0]);
    host_write32(list + 8 * slot + 4, pages[i][63:32]);
    slot++;
  end
  sqe_init(sqe, opcode, nsid);
  sqe_lba(sqe, slba, blocks);
  sqe_prp(sqe, prp1, prp2);
  media_check_ns.push_back(nsid);
  media_check_lba.push_back(slba);
  media_check_count.push_back(blocks);
  submit(sqid, sqe, key);
endtask

// Blocks and PRP1 offset for a transfer that needs exactly entries list
// entries after PRP1, within the 128 KiB transfer limit.
function automatic bit walk_prp_size(int unsigned entries, int unsigned block_bytes,
                                     output int unsigned blocks, output int unsigned offset);
  for (int unsigned attempt = 0; attempt < 20; attempt++) begin
    int unsigned low;
    int unsigned high;
    offset = (attempt == 0 && host_rng.chance(30)) ? 0 : 4 * host_rng.range(1, 1023);
    low = (entries * 4096 - offset) / block_bytes + 1;
    high = ((entries + 1) * 4096 - offset) / block_bytes;
    if (high > 131072 / block_bytes) high = 131072 / block_bytes;
    if (low <= high) begin
      blocks = host_rng.range(low, high);
      return 1;
    end
  end
  return 0;
endfunction

// One list command that ends at or chains at qword 511 of its first list
// page, on namespace 1 (512-byte blocks) or 2 (4,096-byte blocks).
longint unsigned walk_list_lba[2];

task automatic walk_list_case(int unsigned slot, bit chain, bit write, int unsigned sqid,
                              output int unsigned key);
  int unsigned nsid;
  int unsigned entries;
  int unsigned blocks;
  int unsigned offset;
  nsid = host_rng.range(1, 2);
  if (chain) entries = (511 - slot) + host_rng.range(2, 32 - (511 - slot));
  else entries = 512 - slot;
  if (!walk_prp_size(entries, ns_data_bytes(nsid), blocks, offset)) begin
    tb_fail($sformatf("no transfer of %0d PRP entries", entries));
    key = 0;
    return;
  end
  if (!write) media_fill(nsid, walk_list_lba[nsid-1], blocks);
  if (verbose)
    $display(
        "%0d walk list %s: slot %0d, %0d entries, %0d blocks, offset %0d, latency %0d",
        cycle,
        write ? "write" : "read",
        slot,
        entries,
        blocks,
        offset,
        u_mem.read_latency_min
    );
  walk_prp_command(sqid, write ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_READ, nsid,
                   walk_list_lba[nsid-1], blocks, offset, slot, key);
  if (walk_list_entries != entries)
    tb_fail($sformatf("a list of %0d entries built for %0d", walk_list_entries, entries));
  walk_list_lba[nsid-1] += blocks;
endtask

// Lists whose last entries sit in qwords 504 to 511 of a list page, read in
// one burst of four beats, ending there or chaining at qword 511, at zero
// and at 300 cycles of host latency with every R beat offered at once. Each
// runs alone, and then four at a time, so that list beats of several
// channels meet.
task automatic test_walk_w3_list_end();
  int unsigned ends  [$];
  int unsigned chains[$];
  sgl_bring_up();
  set_namespace(1, 1 << 20, 0, 0, 0, 0, 0);
  set_namespace(2, 1 << 20, 1, 0, 0, 0, 0);
  for (int unsigned q = 1; q <= 4; q++) create_pair(q, 32);
  u_mem.ready_percent = 100;
  u_mem.valid_percent = 100;
  u_be.latency_min = 5;
  u_be.latency_max = 10;
  ends = '{504, 505, 506, 507, 508, 510, 496, 497, 500, 488, 481, 480};
  chains = '{504, 505, 507, 510, 511, 496, 497, 488};
  walk_list_page.delete();
  walk_list_tails = 0;
  walk_list_watch = 1;
  foreach (walk_list_lba[n]) walk_list_lba[n] = 0;
  for (int unsigned latency = 0; latency < 2; latency++) begin
    walk_latency(latency ? 300 : 0, latency ? 300 : 0);
    for (int unsigned chain = 0; chain < 2; chain++) begin
      int unsigned slots[$];
      slots = chain ? chains : ends;
      foreach (slots[s]) begin
        for (int unsigned write = 0; write < 2; write++) begin
          int unsigned key;
          walk_list_case(slots[s], chain, write, 1 + write, key);
          wait_cmd_bounded(key, 200000);
        end
      end
    end

    // four at a time
    for (int unsigned group = 0; group < 6; group++) begin
      int unsigned keys[$];
      for (int unsigned q = 1; q <= 4; q++) begin
        int unsigned key;
        int unsigned slot;
        bit          chain;
        chain = host_rng.chance(50);
        if (chain) slot = chains[host_rng.range(0, chains.size()-1)];
        else slot = ends[host_rng.range(0, ends.size()-1)];
        walk_list_case(slot, chain, q % 2 == 0, q, key);
        keys.push_back(key);
      end
      walk_wait_all(keys, 200000);
    end
  end
  wait_idle();
  walk_list_watch = 0;
  $display("tb: %0d list reads of qwords 504 to 511 in one burst", walk_list_tails);
  if (walk_list_tails == 0) tb_fail("no list read of qwords 504 to 511 in one burst");
endtask

// W4 BAD DESCRIPTOR AFTER A BLOCK BOUNDARY
// Blocks 0 to k-1 end with a data block whose last byte is the last byte of
// block k-1, and right after it in the same segment sits a descriptor that
// block k would need. Metadata is separate, at MPTR (PSDT 01b) and in a
// quarter of the cases through a descriptor (PSDT 10b), so the metadata of
// block k-1 is cut right before that descriptor is decoded. With k equal to
// the block count the descriptor is never needed.
task automatic walk_meta_case(bit write, int unsigned nsid, longint unsigned slba,
                              int unsigned blocks, int unsigned bad_block, int unsigned sqid,
                              output int unsigned key);
  int unsigned     bytes;
  int unsigned     boundary;
  int unsigned     bad_kind;
  int unsigned     want;
  int unsigned     left;
  int unsigned     psdt;
  longint unsigned mptr;
  bytes = ns_data_bytes(nsid);
  sgl_plan_clear();

  // blocks before the bad descriptor, whole or in up to four data blocks
  for (int unsigned b = 0; b < bad_block; b++) begin
    int unsigned cuts;
    int unsigned done;
    cuts = host_rng.chance(40) ? 1 : host_rng.range(2, 4);
    done = 0;
    for (int unsigned c = 1; c < cuts; c++) begin
      int unsigned len;
      len = host_rng.range(1, bytes - done - (cuts - c));
      sgl_add_data(len);
      done += len;
    end
    sgl_add_data(bytes - done);
  end
  boundary = sgl_pieces.size();

  // the bad descriptor, then good data for the rest
  if (host_rng.chance(15)) begin
    bad_kind = host_rng.chance(50) ? SglSegment : SglLastSegment;
    want = 'h400D;
  end else begin
    bad_kind = walk_bad_type(write);
    want = 'h4011;
  end
  sgl_add(host_rng.chance(20) ? 0 : sgl_arena(bytes), host_rng.chance(20) ? 0 : bytes, bad_kind);
  for (int unsigned b = bad_block; b < blocks; b++) sgl_add_data(bytes);

  // segments, with the block's last data block and the bad one together
  sgl_counts.delete();
  left = sgl_pieces.size();
  while (left != 0) begin
    int unsigned take;
    int unsigned start;
    start = sgl_pieces.size() - left;
    take  = host_rng.range(1, 6);
    if (take > left) take = left;
    if (boundary != 0 && start < boundary && start + take == boundary && take < left) take++;
    sgl_counts.push_back(take);
    left -= take;
  end
  void'(sgl_build());
  media_fill(nsid, slba, blocks);
  psdt = host_rng.chance(25) ? PsdtSglDesc : PsdtSglBuffer;
  mptr = sgl_meta(psdt, blocks * ns_ms[nsid-1]);
  sgl_submit(sqid, write ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_READ, nsid, slba, blocks, psdt,
             key, mptr);
  walk_note(key, nsid, slba, blocks);
  if (verbose)
    $display(
        "%0d walk meta %s: %0d blocks of %0d + %0d bytes, type %02h after block %0d, model %s at block %0d",
        cycle,
        write ? "write" : "read",
        blocks,
        bytes,
        ns_ms[nsid-1],
        bad_kind,
        bad_block,
        status_text(
            cmds[key].expect_status
        ),
        walk_notes[key].fail_block
    );
  if (bad_block == blocks) begin
    if (cmds[key].expect_status != StSuccess)
      tb_fail($sformatf(
              "walk meta: the model expects %s for an unused bad descriptor",
              status_text(
                  cmds[key].expect_status
              )
              ));
  end else if (cmds[key].expect_status != want || walk_notes[key].fail_block != bad_block) begin
    tb_fail($sformatf(
            "walk meta: the model expects %s at block %0d, not %s at block %0d",
            status_text(
                cmds[key].expect_status
            ),
            walk_notes[key].fail_block,
            status_text(
                want
            ),
            bad_block
            ));
  end
endtask

// Reads and Writes one at a time at three host latencies, then four at a
// time over four queues. The error log is read after every dozen errors, so
// it holds the failing block of each.
task automatic test_walk_w4_meta();
  longint unsigned lba;
  int unsigned     errors;
  int unsigned     rounds;
  sgl_bring_up();
  set_namespace(1, 1 << 16, 0, 16, 0, 0, 0);
  set_namespace(2, 1 << 16, 1, 8, 0, 1, 0);
  set_namespace(3, 1 << 16, 0, 64, 0, 0, 0);
  for (int unsigned q = 1; q <= 4; q++) create_pair(q, 16);
  lba = 0;
  errors = 0;
  rounds = plusarg_int("rounds", 36);
  for (int unsigned round = 0; round < rounds; round++) begin
    int unsigned key;
    int unsigned nsid;
    int unsigned blocks;
    int unsigned bad_block;
    bit          write;
    case (round % 3)
      0: walk_latency(0, 2);
      1: walk_latency(10, 40);
      default: walk_latency(200, 400);
    endcase
    nsid = 1 + (round / 3) % 3;
    write = (round / 9) % 2 == 1;
    blocks = (nsid == 2) ? host_rng.range(2, 4) : host_rng.range(2, 8);
    bad_block = (round % 7 == 6) ? blocks : host_rng.range(1, blocks - 1);
    walk_meta_case(write, nsid, lba, blocks, bad_block, 1 + round % 4, key);
    wait_cmd_bounded(key, 100000);
    if (write) walk_check_write(key, $sformatf("meta round %0d", round));
    lba += 8;
    if (bad_block != blocks) errors++;
    if (errors == 12) begin
      wait_idle();
      err_check_log($sformatf("after meta round %0d", round));
      errors = 0;
    end
  end
  wait_idle();
  err_check_log("after the single meta rounds");

  // four at a time
  walk_latency(10, 300);
  for (int unsigned group = 0; group < 3; group++) begin
    int unsigned keys[$];
    for (int unsigned i = 0; i < 4; i++) begin
      int unsigned key;
      int unsigned nsid;
      int unsigned blocks;
      nsid   = host_rng.range(1, 3);
      blocks = (nsid == 2) ? host_rng.range(2, 4) : host_rng.range(2, 8);
      walk_meta_case(i % 2 == 1, nsid, lba, blocks, host_rng.range(1, blocks - 1), 1 + i, key);
      keys.push_back(key);
      lba += 8;
    end
    walk_wait_all(keys, 200000);
    foreach (keys[k])
    if (k % 2 == 1) walk_check_write(keys[k], $sformatf("meta group %0d command %0d", group, k));
    wait_idle();
    err_check_log($sformatf("after meta group %0d", group));
  end
endtask
