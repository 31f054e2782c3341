// DATASET MANAGEMENT IN THE SYSTEM
localparam int unsigned DsmStSqDeleted = 'h008;
localparam int unsigned DsmAppTag = 'h1234;
localparam int unsigned DsmSlotBlocks = 8;
localparam int unsigned DsmSlots = 48;
localparam int unsigned DsmNamespaces = 4;

// RANGE LISTS
// Every list sent goes to a pool of beats, so that a frame on be_wr can be
// matched with the list of the command it belongs to.
bit [127:0]  dsm_pool       [$];
int unsigned dsm_list_first [int unsigned];  // by command key
int unsigned dsm_list_count [int unsigned];
int unsigned dsm_list_ns    [int unsigned];
bit          dsm_list_ad    [int unsigned];
bit          dsm_list_fails [int unsigned];  // a range runs past NSZE
int unsigned dsm_frames     [int unsigned];  // frames matched to the command
int unsigned dsm_ad_sent;
bit          dsm_unread_page[longint unsigned];  // pages of AD clear lists, never to be read

function automatic bit [127:0] dsm_range(longint unsigned slba, int unsigned blocks,
                                         int unsigned attributes = 0);
  return {slba, blocks, attributes};
endfunction

function automatic bit dsm_range_fails(int unsigned nsid, bit [127:0] range);
  bit [64:0] sum;
  if (range[63:32] == 0) return 0;
  sum = {1'b0, range[127:64]} + range[63:32];
  return sum[64] || sum[63:0] > ns_nsze[nsid-1];
endfunction

function automatic void dsm_lists_clear();
  dsm_pool.delete();
  dsm_list_first.delete();
  dsm_list_count.delete();
  dsm_list_ns.delete();
  dsm_list_ad.delete();
  dsm_list_fails.delete();
  dsm_frames.delete();
  dsm_unread_page.delete();
  dsm_ad_sent = 0;
endfunction

// Ranges that cover blocks lba to lba + blocks - 1 in pieces of random
// length, in random order, with a few of length 0 in between.
function automatic void dsm_cover(longint unsigned lba, int unsigned blocks,
                                  ref bit [127:0] ranges[$]);
  int unsigned done;
  ranges.delete();
  done = 0;
  while (done < blocks) begin
    int unsigned len;
    len = host_rng.range(1, blocks - done);
    ranges.insert(host_rng.range(0, ranges.size()), dsm_range(lba + done, len, host_rng.next32()));
    done += len;
    if (host_rng.chance(15)) ranges.push_back(dsm_range({host_rng.next32(), host_rng.next32()}, 0));
  end
endfunction

// SUBMISSION
// The list goes through PRP1 and PRP2 at a random dword offset or through a
// random SGL, with junk in the fields that the command does not use. The
// model's status must be the one that the list gives.
task automatic dsm_send_list(int unsigned sqid, int unsigned nsid, bit [127:0] ranges[$], bit ad,
                             bit sgl, output int unsigned key, input bit ring = 1);
  int unsigned attrs;
  int unsigned expected;
  bit fails;
  fails = 0;
  dsm_clear();
  foreach (ranges[r]) begin
    dsm_add_attr(ranges[r][31:0], ranges[r][63:32], ranges[r][127:64]);
    if (dsm_range_fails(nsid, ranges[r])) fails = 1;
  end
  attrs = (ad ? DsmAd : 0) | host_rng.range(0, 3);
  if (!sgl) dsm_prp(sqid, nsid, key, .attrs(attrs), .ring(0));
  else if (host_rng.chance(20)) dsm_sgl(sqid, nsid, key, 1, 0, .attrs(attrs), .ring(0));
  else
    dsm_sgl(sqid, nsid, key, host_rng.range(2, 16), host_rng.range(1, 6), .attrs(attrs),
            .ring(0));
  if (!ad && !sgl) foreach (dsm_pages[page]) dsm_unread_page[page] = 1;

  dsm_list_first[key] = dsm_pool.size();
  dsm_list_count[key] = ranges.size();
  dsm_list_ns[key] = nsid;
  dsm_list_ad[key] = ad;
  dsm_list_fails[key] = fails;
  dsm_frames[key] = 0;
  foreach (ranges[r]) dsm_pool.push_back(ranges[r]);
  if (ad) dsm_ad_sent++;
  expected = (ad && fails) ? DsmStLbaRange : StSuccess;
  if (cmds[key].expect_status != expected)
    tb_fail($sformatf("SQ %0d CID %0h: %0d ranges with AD %0d give %s, and the model expects %s",
                      sqid, cmds[key].cid, ranges.size(), ad, status_text(expected),
                      status_text(cmds[key].expect_status)));
  if (ring) ring_sq(sqid);
endtask

// FRAME WATCH
// Each frame among other traffic is matched with the list of a command in
// flight. It is NR + 1 beats of the list as the host wrote it, its last beat
// is flagged exactly when a range fails, no beat of another tag comes
// inside, and a cancel comes only before the first beat.
bit          dsm_watch;
bit          dsm_watch_live       [512];
bit          dsm_watch_cancelled  [512];
bit          dsm_watch_framed     [512];
int unsigned dsm_watch_nr         [512];
int unsigned dsm_watch_ns         [512];
bit [127:0]  dsm_watch_beats          [$];
int          dsm_watch_tag = -1;
int unsigned dsm_desc_seen;
int unsigned dsm_cancel_seen;
longint unsigned dsm_last_cancel_cycle;
longint unsigned dsm_flush_all_cycle;

function automatic void dsm_watch_frame_end(int unsigned tag, bit err);
  int match;
  match = -1;
  dsm_watch_framed[tag] = 1;
  if (dsm_watch_beats.size() != dsm_watch_nr[tag] + 1)
    tb_fail($sformatf("Deallocate tag %0h: frame of %0d beats for NR %0d", tag,
                      dsm_watch_beats.size(), dsm_watch_nr[tag]));
  foreach (dsm_list_first[k]) begin
    bit same;
    if (!cmds.exists(k) || cmds[k].done || dsm_list_count[k] != dsm_watch_beats.size()) continue;
    if (dsm_list_ns[k] - 1 != dsm_watch_ns[tag]) continue;
    same = 1;
    foreach (dsm_watch_beats[i]) if (dsm_pool[dsm_list_first[k]+i] != dsm_watch_beats[i]) same = 0;
    if (same) begin
      match = k;
      break;
    end
  end
  if (match < 0) begin
    tb_fail($sformatf("Deallocate tag %0h: frame of %0d beats%s matches no range list in flight",
                      tag, dsm_watch_beats.size(), err ? ", flagged," : ""));
    return;
  end
  dsm_frames[match]++;
  if (!dsm_list_ad[match])
    tb_fail($sformatf("SQ %0d CID %0h: a frame for a Dataset Management with AD clear",
                      cmds[match].sqid, cmds[match].cid));
  if (err != dsm_list_fails[match])
    tb_fail($sformatf("SQ %0d CID %0h: last frame beat %sflagged, and %s range fails",
                      cmds[match].sqid, cmds[match].cid, err ? "" : "not ",
                      dsm_list_fails[match] ? "a" : "no"));
endfunction

always @(posedge clk) begin
  if (!rst_n || be_abort_req) begin
    foreach (dsm_watch_live[t]) dsm_watch_live[t] = 0;
    dsm_watch_beats.delete();
    dsm_watch_tag = -1;
  end else if (dsm_watch) begin
    if (be_desc_valid && be_desc_ready) begin
      if (be_desc_op == pln_pkg::BE_OP_DEALLOCATE) begin
        dsm_desc_seen++;
        dsm_watch_live[be_desc_tag] = 1;
        dsm_watch_cancelled[be_desc_tag] = 0;
        dsm_watch_framed[be_desc_tag] = 0;
        dsm_watch_nr[be_desc_tag] = be_desc_nlb;
        dsm_watch_ns[be_desc_tag] = be_desc_ns;
      end else if (be_desc_op == pln_pkg::BE_OP_FLUSH_ALL) begin
        dsm_flush_all_cycle = cycle;
      end else if (be_desc_op == pln_pkg::BE_OP_CANCEL && dsm_watch_live[be_desc_tag]) begin
        dsm_cancel_seen++;
        dsm_last_cancel_cycle = cycle;
        if (dsm_watch_framed[be_desc_tag] || dsm_watch_tag == int'(be_desc_tag))
          tb_fail($sformatf("Deallocate tag %0h cancelled after beats of its frame", be_desc_tag));
        dsm_watch_cancelled[be_desc_tag] = 1;
      end
    end
    if (be_wr_valid && be_wr_ready) begin
      if (dsm_watch_tag >= 0 && int'(be_wr_tag) != dsm_watch_tag)
        tb_fail($sformatf("write beat of tag %0h inside the Deallocate frame of tag %0h",
                          be_wr_tag, dsm_watch_tag));
      if (dsm_watch_live[be_wr_tag]) begin
        if (dsm_watch_cancelled[be_wr_tag])
          tb_fail($sformatf("frame beat of the cancelled Deallocate tag %0h", be_wr_tag));
        if (dsm_watch_framed[be_wr_tag])
          tb_fail($sformatf("second frame of the Deallocate tag %0h", be_wr_tag));
        if (be_wr_err && !be_wr_last)
          tb_fail($sformatf("Deallocate tag %0h flagged before its last beat", be_wr_tag));
        dsm_watch_beats.push_back(be_wr_data);
        dsm_watch_tag = be_wr_tag;
        if (be_wr_last) begin
          dsm_watch_frame_end(be_wr_tag, be_wr_err);
          dsm_watch_beats.delete();
          dsm_watch_tag = -1;
        end
      end
    end
    if (be_status_valid && be_status_ready) dsm_watch_live[be_status_tag] = 0;
    if (m_axi_arvalid && m_axi_arready && dsm_unread_page.exists(m_axi_araddr >> 12))
      tb_fail($sformatf("read of %h, the range list of a Dataset Management with AD clear",
                        m_axi_araddr));
  end
end

// Each completed command with AD set had one frame, unless it was aborted,
// and no other had one.
task automatic dsm_check_frames(string when);
  foreach (dsm_list_first[k]) begin
    int unsigned want;
    if (!cmds.exists(k) || !cmds[k].done) continue;
    want = dsm_list_ad[k] && cmds[k].status != StAbortRequested && cmds[k].status != DsmStSqDeleted;
    if (dsm_frames[k] != want)
      tb_fail($sformatf("%s: SQ %0d CID %0h completed with %s after %0d frames, expected %0d",
                        when, cmds[k].sqid, cmds[k].cid, status_text(cmds[k].status),
                        dsm_frames[k], want));
  end
endtask

// SETUP
// Four namespaces: 512-byte blocks without metadata, 512 + 8 with 16-bit
// guard Type 1, 4,096 + 16 with 64-bit guard Type 2, and 4,096 + 32 with
// 64-bit guard Type 3. Extended or separate metadata and the PI position
// vary with the seed.
longint unsigned dsm_slot_base;
bit              dsm_slot_busy [DsmNamespaces][DsmSlots];
bit              dsm_slot_used [DsmNamespaces][DsmSlots];
int unsigned     dsm_hold_ns   [int unsigned];
int unsigned     dsm_hold_first[int unsigned];
int unsigned     dsm_hold_count[int unsigned];
int unsigned     dsm_queues;

task automatic dsm_namespaces();
  longint unsigned nsze;
  nsze = host_rng.range(1 << 16, 1 << 20);
  set_namespace(1, nsze, 0, 0, 0, 0, 0);
  set_namespace(2, nsze + 1, 0, 8, 1, 1, host_rng.chance(50));
  set_namespace(3, host_rng.range(1 << 16, 1 << 17), 1, 16, host_rng.chance(50), 2,
                host_rng.chance(50), 1, 2, 16, 0);
  set_namespace(4, nsze, 1, 32, host_rng.chance(50), 3, host_rng.chance(50), 1, 2, 8, 0);
endtask

task automatic dsm_setup(int unsigned queues);
  bring_up();
  pm_feature("sgl", 1);
  sgl_cross_pages = 0;
  sgl_arena_next = 0;
  dsm_lists_clear();
  dsm_namespaces();
  dsm_queues = (NumIoq < queues) ? NumIoq : queues;
  for (int unsigned q = 1; q <= dsm_queues; q++) create_pair(q, 64);
  dsm_slot_base = 0;
  dsm_slots_clear();
  dsm_desc_seen = 0;
  dsm_cancel_seen = 0;
  dsm_watch = 1;
endtask

function automatic void dsm_slots_clear();
  foreach (dsm_slot_busy[n, s]) begin
    dsm_slot_busy[n][s] = 0;
    dsm_slot_used[n][s] = 0;
  end
  dsm_hold_ns.delete();
  dsm_hold_first.delete();
  dsm_hold_count.delete();
endfunction

// SLOTS
// Each namespace is cut into slots of 8 blocks from dsm_slot_base. A command
// holds its slots until it completes, so no two commands in flight touch the
// same block and the model's order of execution is the controller's.
function automatic longint unsigned dsm_slot_lba(int unsigned slot);
  return dsm_slot_base + slot * DsmSlotBlocks;
endfunction

function automatic void dsm_release();
  int unsigned done[$];
  foreach (dsm_hold_ns[k]) if (!cmds.exists(k) || cmds[k].done) done.push_back(k);
  foreach (done[i]) begin
    int unsigned k;
    k = done[i];
    for (int unsigned s = 0; s < dsm_hold_count[k]; s++)
      dsm_slot_busy[dsm_hold_ns[k]-1][dsm_hold_first[k]+s] = 0;
    dsm_hold_ns.delete(k);
    dsm_hold_first.delete(k);
    dsm_hold_count.delete(k);
  end
endfunction

// a free run of slots, or -1
function automatic int dsm_pick_run(int unsigned nsid, int unsigned count);
  for (int unsigned attempt = 0; attempt < 24; attempt++) begin
    int unsigned first;
    bit free;
    first = host_rng.range(0, DsmSlots - count);
    free = 1;
    for (int unsigned s = 0; s < count; s++) if (dsm_slot_busy[nsid-1][first+s]) free = 0;
    if (free) return first;
  end
  return -1;
endfunction

function automatic void dsm_hold(int unsigned key, int unsigned nsid, int unsigned first,
                                 int unsigned count);
  for (int unsigned s = 0; s < count; s++) begin
    dsm_slot_busy[nsid-1][first+s] = 1;
    dsm_slot_used[nsid-1][first+s] = 1;
  end
  dsm_hold_ns[key] = nsid;
  dsm_hold_first[key] = first;
  dsm_hold_count[key] = count;
endfunction

// RANDOM COMMANDS
// Reads, Writes and Write Zeroes use the tag field of their slot's first LBA
// and application tag 1234h, so every block that was written with PI or
// filled reads back with passing checks under any PRCHK.
task automatic dsm_io(int unsigned sqid, int unsigned opcode, int unsigned nsid,
                      longint unsigned lba, int unsigned blocks, output int unsigned key);
  int unsigned extra;
  bit pract;
  bit host_pi;
  bit sgl;
  pract = ns_pit[nsid-1] != 0 && host_rng.chance(35);
  extra = (int'(pract) << 29) | (host_rng.range(0, 7) << 26);
  host_pi = ns_pit[nsid-1] != 0 && !pract && host_rng.chance(85);
  sgl = opcode != pln_pkg::OPC_NVM_WRITE_ZEROES &&
        (host_rng.chance(35) || (opcode == pln_pkg::OPC_NVM_WRITE && host_pi && !ns_ext[nsid-1]));
  if (sgl)
    sgl_io(sqid, opcode, nsid, lba, blocks, key, host_rng.chance(25) ? PsdtSglDesc : PsdtSglBuffer,
           1, extra, lba, 'hFFFF_0000 | DsmAppTag, host_pi);
  else
    io_command(sqid, opcode, nsid, lba, blocks, key, 'hFFFF_FFFF, 0, extra, 1, lba,
               'hFFFF_0000 | DsmAppTag, host_pi);
endtask

function automatic int unsigned dsm_pick_ranges();
  int unsigned pick;
  pick = host_rng.range(0, 99);
  if (pick < 40) return host_rng.range(1, 4);
  if (pick < 80) return host_rng.range(5, 64);
  return host_rng.range(65, 256);
endfunction

// A range that fails: past NSZE by one block or more, or a 64-bit sum that
// carries out.
function automatic bit [127:0] dsm_bad_range(int unsigned nsid);
  int unsigned len;
  len = host_rng.range(1, 4096);
  if (host_rng.chance(30))
    return dsm_range(64'hFFFF_FFFF_FFFF_FFFF - host_rng.range(0, len - 1), len, host_rng.next32());
  return dsm_range(ns_nsze[nsid-1] - len + host_rng.range(1, 64), len, host_rng.next32());
endfunction

// With AD set the ranges fall in the held run of slots, except a few of
// length 0 anywhere, a few that end exactly at NSZE and, in some commands,
// one that fails. With AD clear the list is never read, so any range goes.
task automatic dsm_random_dsm(int unsigned sqid, int unsigned nsid, bit ad,
                              longint unsigned run_lba, int unsigned run_blocks,
                              output int unsigned key);
  bit [127:0] ranges[$];
  int unsigned count;
  int bad;
  count = dsm_pick_ranges();
  bad = (host_rng.chance(15) || (!ad && host_rng.chance(40))) ? host_rng.range(0, count - 1) : -1;
  for (int unsigned r = 0; r < count; r++) begin
    longint unsigned slba;
    int unsigned len;
    if (r == bad) begin
      ranges.push_back(dsm_bad_range(nsid));
      continue;
    end
    if (host_rng.chance(6)) begin
      ranges.push_back(dsm_range({host_rng.next32(), host_rng.next32()}, 0, host_rng.next32()));
      continue;
    end
    if (host_rng.chance(3)) begin
      len = host_rng.range(1, 16);
      ranges.push_back(dsm_range(ns_nsze[nsid-1] - len, len, host_rng.next32()));
      media_check_ns.push_back(nsid);
      media_check_lba.push_back(ns_nsze[nsid-1] - len);
      media_check_count.push_back(len);
      continue;
    end
    slba = run_lba + host_rng.range(0, run_blocks - 1);
    len = host_rng.range(1, run_lba + run_blocks - slba);
    if (host_rng.chance(50)) len = host_rng.range(1, (len < 3) ? len : 3);
    ranges.push_back(dsm_range(slba, len, host_rng.next32()));
  end
  dsm_send_list(sqid, nsid, ranges, ad, host_rng.chance(45), key);
  if (verbose)
    $display("%0d DSM SQ %0d CID %0h ns %0d AD %0d %0d ranges in LBA %0d to %0d, bad range %0d",
             cycle, sqid, cmds[key].cid, nsid, ad, count, run_lba, run_lba + run_blocks - 1, bad);
endtask

// One random command. With wait_room clear a command that finds no free
// slot is skipped instead of waiting for one, for traffic that must not
// complete.
task automatic dsm_random_command(bit wait_room);
  int unsigned nsid;
  int unsigned sqid;
  int unsigned pick;
  int unsigned count;
  int unsigned key;
  int first;
  longint unsigned lba;
  nsid = host_rng.range(1, DsmNamespaces);
  sqid = host_rng.range(1, dsm_queues);
  pick = host_rng.range(0, 99);
  if (pick < 8) begin
    int unsigned slot;
    slot = host_rng.range(0, DsmSlots - 1);
    dsm_random_dsm(sqid, nsid, 0, dsm_slot_lba(slot), DsmSlotBlocks, key);
    return;
  end
  count = (pick < 40) ? host_rng.range(1, 4) : 1;
  do begin
    dsm_release();
    first = dsm_pick_run(nsid, count);
    if (first < 0 && wait_room) wait_cycles(40);
  end while (first < 0 && wait_room);
  if (first < 0) return;
  lba = dsm_slot_lba(first);
  if (pick < 40) begin
    dsm_random_dsm(sqid, nsid, 1, lba, count * DsmSlotBlocks, key);
    media_check_ns.push_back(nsid);
    media_check_lba.push_back(lba);
    media_check_count.push_back(count * DsmSlotBlocks);
  end else if (pick < 72) begin
    if (!dsm_slot_used[nsid-1][first] && host_rng.chance(60)) begin
      if (ns_pit[nsid-1] != 0) media_fill_pi(nsid, lba, DsmSlotBlocks, lba, DsmAppTag);
      else media_fill(nsid, lba, DsmSlotBlocks);
    end
    dsm_io(sqid, pln_pkg::OPC_NVM_READ, nsid, lba, host_rng.range(1, DsmSlotBlocks), key);
  end else if (pick < 94) begin
    dsm_io(sqid, pln_pkg::OPC_NVM_WRITE, nsid, lba, host_rng.range(1, DsmSlotBlocks), key);
  end else begin
    dsm_io(sqid, pln_pkg::OPC_NVM_WRITE_ZEROES, nsid, lba, host_rng.range(1, DsmSlotBlocks), key);
  end
  dsm_hold(key, nsid, first, count);
endtask

task automatic dsm_traffic(int unsigned count, int unsigned in_flight);
  for (int unsigned i = 0; i < count; i++) begin
    while (outstanding >= in_flight) @(posedge clk);
    dsm_random_command(1);
  end
endtask

// Every slot that a command touched is read back whole with every check,
// through PRP, so deallocated blocks show their pattern in host memory.
task automatic dsm_read_back();
  wait_idle();
  dsm_release();
  for (int unsigned n = 0; n < DsmNamespaces; n++) begin
    for (int unsigned s = 0; s < DsmSlots; s++) begin
      int unsigned key;
      longint unsigned lba;
      if (!dsm_slot_used[n][s]) continue;
      while (outstanding >= 16) @(posedge clk);
      lba = dsm_slot_lba(s);
      io_command(1 + s % dsm_queues, pln_pkg::OPC_NVM_READ, n + 1, lba, DsmSlotBlocks, key,
                 'hFFFF_FFFF, 0, 7 << 26, 1, lba, 'hFFFF_0000 | DsmAppTag);
    end
  end
  wait_idle();
endtask

// RANDOM MIX
// Dataset Management with AD set and clear, 1 to 256 ranges, some failing,
// through PRP and SGL, among Reads, Writes and Write Zeroes on four
// namespaces of both guard formats, with random host latency and backend
// pace.
task automatic test_dsm_random();
  int unsigned commands;
  commands = plusarg_int("commands", 240);
  dsm_setup(4);
  u_mem.read_latency_min = host_rng.range(2, 60);
  u_mem.read_latency_max = u_mem.read_latency_min + host_rng.range(0, 300);
  u_be.wr_ready_percent = host_rng.range(30, 95);
  u_be.latency_min = host_rng.range(2, 40);
  u_be.latency_max = u_be.latency_min + host_rng.range(0, 200);
  dsm_traffic(commands, host_rng.range(4, 32));
  wait_idle();
  dsm_check_frames("random mix");
  $display("tb: %0d commands with AD set, %0d Deallocate descriptors, %0d frames", dsm_ad_sent,
           dsm_desc_seen, dsm_frame_total());
  if (dsm_desc_seen != dsm_ad_sent)
    tb_fail($sformatf("%0d Deallocate descriptors for %0d commands with AD set", dsm_desc_seen,
                      dsm_ad_sent));
  dsm_read_back();
  dsm_check_frames("read back");
endtask

function automatic int unsigned dsm_frame_total();
  int unsigned total;
  total = 0;
  foreach (dsm_frames[k]) total += dsm_frames[k];
  return total;
endfunction

// CHANNEL HOLD
// Long writes on SQ 1 take every channel while the backend takes write data
// at 1%, so a command behind them waits for a channel.
task automatic dsm_hold_channels(longint unsigned lba, output int unsigned keys[$]);
  keys.delete();
  u_be.wr_ready_percent = 1;
  for (int unsigned i = 0; i < pln_pkg::NumChan; i++) begin
    int unsigned key;
    io_command(1, pln_pkg::OPC_NVM_WRITE, 1, lba + 64 * i, 64, key);
    keys.push_back(key);
  end
endtask

task automatic dsm_wait_desc(int unsigned count, string what);
  for (int unsigned i = 0; i < 40000 && dsm_desc_seen < count; i++) @(posedge clk);
  if (dsm_desc_seen < count)
    tb_fail($sformatf("%0d Deallocate descriptors %s, expected %0d", dsm_desc_seen, what, count));
endtask

// backend media, for a check apart from the model
function automatic void dsm_media_snapshot(int unsigned nsid, longint unsigned lba,
                                           int unsigned blocks, ref int unsigned image[$]);
  image.delete();
  for (int unsigned i = 0; i < blocks; i++)
    for (int unsigned offset = 0; offset < ns_data_bytes(nsid) + ns_ms[nsid-1]; offset += 4)
      image.push_back(u_be.media_read32(nsid - 1, lba + i, offset));
endfunction

function automatic void dsm_media_same(int unsigned nsid, longint unsigned lba, int unsigned blocks,
                                       int unsigned image[$], string what);
  int unsigned now[$];
  dsm_media_snapshot(nsid, lba, blocks, now);
  foreach (now[i]) begin
    if (now[i] != image[i]) begin
      tb_fail($sformatf("%s: media of ns %0d LBA %0d changed", what, nsid,
                        lba + i / ((ns_data_bytes(nsid) + ns_ms[nsid-1]) / 4)));
      return;
    end
  end
endfunction

task automatic dsm_write_shn(bit on);
  int unsigned cc;
  reg_read(RegCc, cc);
  reg_write(RegCc, (cc & ~(32'h3 << 14)) | (int'(on) << 14));
endtask

// ABORT IN THE CHANNEL WAIT QUEUE, THEN SHUTDOWN (PLAN REVIEW D5)
// A Dataset Management with AD set waits for a channel behind held writes
// and is aborted there when the channels free. It sends a cancel and no
// frame, and its aborted status comes back 3,000 cycles late, so a shutdown
// written meanwhile must wait for it. Nothing of its ranges is deallocated.
task automatic test_dsm_abort_shutdown();
  int unsigned key;
  int unsigned abort_key;
  int unsigned holders[$];
  int unsigned image[$];
  int unsigned cancels;
  int unsigned flushes;
  int unsigned csts;
  int tag;
  bit [127:0] ranges[$];
  dsm_setup(2);
  pm_err_journal(1);
  media_fill(1, 4096, 64);
  dsm_media_snapshot(1, 4096, 64, image);
  dsm_hold_channels(1000, holders);
  wait_cycles(1500);

  dsm_cover(4096, 64, ranges);
  dsm_send_list(2, 1, ranges, 1, host_rng.chance(50), key);
  dsm_wait_desc(1, "for the command behind the held channels");
  tag = dsm_last_tag;
  wait_cycles(50);
  cancels = u_be.desc_count[pln_pkg::BE_OP_CANCEL];
  err_abort(2, cmds[key].cid, abort_key);
  wait_cycles(500);
  if (cmds[key].done) tb_fail("the Dataset Management waiting for a channel completed early");
  if (u_be.desc_count[pln_pkg::BE_OP_CANCEL] != cancels)
    tb_fail("a cancel while every channel was held");

  u_be.latency_min = 3000;
  u_be.latency_max = 3000;
  u_be.wr_ready_percent = 85;
  for (int unsigned i = 0; i < 50000 && dsm_cancel_seen == 0; i++) @(posedge clk);
  if (dsm_cancel_seen != 1) tb_fail($sformatf("%0d cancels of the Deallocate", dsm_cancel_seen));
  err_wait_done(abort_key, 20000, "Abort");
  $display("tb: cancel at cycle %0d, Abort done at %0d, Dataset Management %s",
           dsm_last_cancel_cycle, cmds[abort_key].done_cycle,
           cmds[key].done ? "already done" : "still waiting");

  flushes = u_be.desc_count[pln_pkg::BE_OP_FLUSH_ALL];
  if (!cmds[key].done)
    $display("tb: CC.SHN written while the aborted command waits for its status");
  dsm_write_shn(1);
  csts = 0;
  for (int i = 0; i < 4000 && csts[3:2] != 2'b10; i++) begin
    reg_read(RegCsts, csts);
    if (csts[3:2] != 2'b10 && csts[3:2] != 2'b01)
      tb_fail($sformatf("CSTS.SHST %b during the shutdown", csts[3:2]));
    wait_cycles(20);
  end
  if (csts[3:2] != 2'b10)
    tb_fail($sformatf("CSTS.SHST %b, the shutdown did not finish", csts[3:2]));
  if (u_be.desc_count[pln_pkg::BE_OP_FLUSH_ALL] != flushes + 1)
    tb_fail($sformatf("%0d flush-all descriptors, expected 1",
                      u_be.desc_count[pln_pkg::BE_OP_FLUSH_ALL] - flushes));
  if (tag >= 0 && dsm_flush_all_cycle < err_status_cycle[tag])
    tb_fail("the flush-all went out before the status of the aborted Deallocate");

  err_expect_outcome(key, abort_key, 1, "Dataset Management waiting for a channel");
  if (tag >= 0) begin
    if (dsm_watch_framed[tag]) tb_fail("the aborted Dataset Management sent a frame");
    if (err_status_cycle[tag] < dsm_last_cancel_cycle ||
        err_status_cycle[tag] > cmds[key].done_cycle)
      tb_fail($sformatf("aborted command completed at cycle %0d, its status taken at %0d",
                        cmds[key].done_cycle, err_status_cycle[tag]));
    if (err_status_code[tag] != pln_pkg::BE_ST_ABORTED)
      tb_fail($sformatf("backend status %0d for the cancelled Deallocate", err_status_code[tag]));
  end
  foreach (holders[i]) wait_cmd(holders[i]);
  dsm_media_same(1, 4096, 64, image, "aborted Dataset Management");
  dsm_check_frames("abort and shutdown");
  check_media();
  check_host_memory();

  // after a controller reset
  u_be.latency_min = 10;
  u_be.latency_max = 80;
  dsm_write_shn(0);
  controller_disable();
  forget_outstanding();
  dsm_lists_clear();
  pm_err_journal(0);
  controller_enable(16, 16);
  fork
    cq_reaper(0);
  join_none
  for (int unsigned q = 1; q <= dsm_queues; q++) create_pair(q, 32);
  dsm_slot_base = 1 << 14;
  dsm_slots_clear();
  dsm_traffic(40, 16);
  dsm_read_back();
  dsm_check_frames("after the reset");
endtask

// DELETE I/O SQ WITH DATASET MANAGEMENT QUEUED
// Commands of the SQ that are not fetched when the Delete arrives complete
// with Command Aborted due to SQ Deletion and deallocate nothing, and those
// already fetched finish normally. The model undoes the deallocation of an
// aborted one, and the media must agree.
task automatic dsm_delete_sq(int unsigned sqid, output int unsigned key);
  sqe_t sqe;
  sqe_init(sqe, pln_pkg::OPC_ADM_DELETE_SQ, 0);
  sqe[10] = sqid;
  submit(0, sqe, key, 0);
endtask

task automatic dsm_drop_pair(int unsigned qid);
  int unsigned status;
  sq_live[qid] = 0;
  delete_queue(0, qid, status);
  if (status != StSuccess) tb_fail($sformatf("Delete I/O CQ %0d %s", qid, status_text(status)));
endtask

// one command with AD set per 8 blocks of data
task automatic dsm_over_data(int unsigned sqid, longint unsigned lba, int unsigned count,
                             ref int unsigned keys[$], input bit ring = 1);
  for (int unsigned i = 0; i < count; i++) begin
    int unsigned key;
    bit [127:0] ranges[$];
    media_fill(1, lba + 8 * i, 8);
    dsm_cover(lba + 8 * i, 8, ranges);
    dsm_send_list(sqid, 1, ranges, 1, host_rng.chance(50), key, ring);
    keys.push_back(key);
  end
endtask

// Unfetched behind a full CQ: every one must be aborted by the deletion.
task automatic dsm_delete_unfetched();
  int unsigned status;
  int unsigned key;
  int unsigned delete_key;
  int unsigned keys[$];
  int unsigned descriptors;
  msix_program(1);
  create_cq(1, 4, 1, 1, status);
  create_sq(1, 32, 1, 0, status);
  cq_hold[1] = 1;
  for (int unsigned i = 0; i < 3; i++) io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key);
  for (int unsigned i = 0; i < 5000 && cq_posted[1] < 3; i++) @(posedge clk);
  if (cq_posted[1] != 3)
    tb_fail($sformatf("%0d CQEs on CQ 1 of 4 entries, expected 3", cq_posted[1]));
  descriptors = dsm_desc_seen;
  dsm_over_data(1, 8192, 10, keys);
  foreach (keys[i]) begin
    cmds[keys[i]].expect_status = DsmStSqDeleted;
    cmds[keys[i]].alt_status = -1;
  end
  wait_cycles(1000);
  dsm_delete_sq(1, delete_key);
  ring_sq(0);
  wait_cycles(2000);
  if (cmds[delete_key].done) tb_fail("Delete I/O SQ completed while its CQ was full");
  cq_hold[1] = 0;
  err_wait_done(delete_key, 40000, "Delete I/O SQ of unfetched commands");
  drain_cqe_log();
  if (cq_posted[1] != 13)
    tb_fail($sformatf("Delete I/O SQ completed with %0d of the 13 CQEs of its SQ", cq_posted[1]));
  if (dsm_desc_seen != descriptors)
    tb_fail("an unfetched Dataset Management of a deleted SQ sent a Deallocate descriptor");
  dsm_drop_pair(1);
endtask

// Fetched and waiting for channels: every one must finish normally first.
task automatic dsm_delete_fetched();
  int unsigned status;
  int unsigned delete_key;
  int unsigned keys[$];
  int unsigned holders[$];
  int unsigned descriptors;
  create_pair(1, 32);
  create_pair(2, 32);
  dsm_hold_channels(20000, holders);
  wait_cycles(1500);
  descriptors = dsm_desc_seen;
  dsm_over_data(2, 12288, 6, keys);
  dsm_wait_desc(descriptors + 6, "behind the held channels");
  dsm_delete_sq(2, delete_key);
  ring_sq(0);
  wait_cycles(1500);
  if (cmds[delete_key].done)
    tb_fail("Delete I/O SQ completed while its commands wait for channels");
  u_be.wr_ready_percent = 85;
  err_wait_done(delete_key, 60000, "Delete I/O SQ of waiting commands");
  wait_cycles(200);
  foreach (keys[i]) begin
    if (!cmds[keys[i]].done)
      tb_fail($sformatf("Dataset Management %0d not done after the Delete", i));
    else if (cmds[keys[i]].status != StSuccess)
      tb_fail($sformatf("fetched Dataset Management %0d: %s", i,
                        status_text(cmds[keys[i]].status)));
  end
  if (u_mem.cqe_write_cycle[2] > u_mem.cqe_write_cycle[0])
    tb_fail("a CQE of the deleted SQ was written after the Delete's");
  foreach (holders[i]) wait_cmd(holders[i]);
  dsm_drop_pair(2);
  delete_queue(1, 1, status);
  if (status != StSuccess) tb_fail($sformatf("Delete I/O SQ 1 %s", status_text(status)));
  dsm_drop_pair(1);
endtask

// Three commands wait behind a full CQ of 4 entries when Delete I/O SQ is
// submitted. The host frees the CQ with a head doorbell taken from 120 cycles
// before to 120 cycles after the Delete's doorbell, so the commands are
// fetched before the Delete in some runs and by it in others. Both outcomes
// must occur, and the CQEs of the SQ must all be written before the Delete's.
task automatic dsm_delete_sweep();
  int unsigned normal;
  int unsigned deleted;
  longint unsigned lba;
  normal = 0;
  deleted = 0;
  lba = 16384;
  u_mem.read_latency_min = 40;
  u_mem.read_latency_max = 40;
  for (int offset = -120; offset <= 120; offset += 6) begin
    int unsigned status;
    int unsigned key;
    int unsigned count;
    int unsigned delete_key;
    int unsigned keys[$];
    create_cq(1, 4, 1, 1, status);
    create_sq(1, 16, 1, 0, status);
    cq_hold[1] = 1;
    for (int unsigned i = 0; i < 3; i++) io_command(1, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key);
    for (int unsigned i = 0; i < 5000 && cq_posted[1] < 3; i++) @(posedge clk);
    dsm_over_data(1, lba, 3, keys);
    lba += 24;
    foreach (keys[i]) cmds[keys[i]].alt_status = DsmStSqDeleted;
    wait_cycles(300);
    foreach (keys[i]) if (cmds[keys[i]].done) tb_fail("a command behind a full CQ completed");
    dsm_delete_sq(1, delete_key);
    meet_reap(1, count);
    @(posedge clk);
    if (offset < 0) begin
      meet_write(RegDoorbell + 12, cq_head[1]);
      wait_cycles(-offset);
      meet_write(RegDoorbell, sq_tail[0]);
    end else begin
      meet_write(RegDoorbell, sq_tail[0]);
      wait_cycles(offset);
      meet_write(RegDoorbell + 12, cq_head[1]);
    end
    cq_hold[1] = 0;
    err_wait_done(delete_key, 20000, "Delete I/O SQ");
    foreach (keys[i]) begin
      err_wait_done(keys[i], 20000, "Dataset Management of the deleted SQ");
      if (!cmds[keys[i]].done) continue;
      if (cmds[keys[i]].status == DsmStSqDeleted) deleted++;
      else normal++;
    end
    if (u_mem.cqe_write_cycle[1] > u_mem.cqe_write_cycle[0])
      tb_fail($sformatf("offset %0d: a CQE of the deleted SQ was written after the Delete's",
                        offset));
    if (verbose)
      $display("tb: offset %0d: %0d of 3 commands aborted by the deletion", offset,
               (cmds[keys[0]].status == DsmStSqDeleted) + (cmds[keys[1]].status == DsmStSqDeleted) +
               (cmds[keys[2]].status == DsmStSqDeleted));
    dsm_drop_pair(1);
  end
  $display("tb: %0d commands of the deleted SQ completed normally and %0d as aborted", normal,
           deleted);
  if (normal == 0 || deleted == 0) tb_fail("the sweep did not cross the moment of the Delete");
  u_mem.read_latency_min = 20;
  u_mem.read_latency_max = 120;
endtask

task automatic test_dsm_delete_sq();
  dsm_setup(0);
  pm_err_journal(1);
  dsm_queues = 2;
  dsm_delete_unfetched();
  dsm_delete_fetched();
  dsm_delete_sweep();
  wait_idle();
  dsm_check_frames("Delete I/O SQ");
  create_pair(1, 32);
  create_pair(2, 32);
  dsm_slot_base = 1 << 15;
  dsm_traffic(30, 8);
  dsm_read_back();
  pm_err_journal(0);
endtask

// CC.EN CLEARED WITH DATASET MANAGEMENT IN FLIGHT
// The first round holds every backend status, so frames have gone out and
// contexts are held. The second takes write data at 2% of the cycles, so
// frames are cut. After each reset the traffic runs on fresh blocks.
task automatic dsm_cc_reset_round(bit hold, longint unsigned base);
  int unsigned cc;
  int unsigned csts;
  int unsigned polls;
  int unsigned in_flight;
  longint unsigned quiet;
  dsm_slot_base = base;
  dsm_slots_clear();
  u_be.status_hold = hold;
  if (!hold) u_be.wr_ready_percent = 2;
  for (int unsigned i = 0; i < 60; i++) dsm_random_command(0);
  for (int unsigned i = 0; i < 30000 && u_be.active_count() < 24; i++) @(posedge clk);
  wait_cycles(host_rng.range(0, 200));

  reg_read(RegCc, cc);
  u_be.abort_seen = 0;
  in_flight = u_be.active_count();
  reg_write(RegCc, cc & ~32'h1);
  quiet = u_bar.cycle - u_bar.w_accept_cycle;
  u_mem.quiet_cycle = u_mem.cycle - quiet + ResetStopCycles;
  u_msix.quiet_cycle = u_msix.cycle - quiet + ResetStopCycles;
  $display("tb: %0d backend commands, %0d Deallocate descriptors and %0d frames at the reset",
           in_flight, dsm_desc_seen, dsm_frame_total());
  polls = 0;
  do begin
    reg_read(RegCsts, csts);
    polls++;
  end while (csts[0] && polls < 5000);
  if (csts[0]) tb_fail("CSTS.RDY still set after CC.EN cleared");
  if (!u_be.abort_seen) tb_fail("no backend abort during the controller reset");
  u_be.status_hold = 0;
  u_be.wr_ready_percent = 85;
  foreach (cq_live[q]) begin
    cq_live[q] = 0;
    sq_live[q] = 0;
  end
  u_mem.quiet_cycle  = '1;
  u_msix.quiet_cycle = '1;
  forget_outstanding();
  dsm_lists_clear();
  pm_controller_reset();
  controller_enable(16, 16);
  fork
    cq_reaper(0);
  join_none
  for (int unsigned q = 1; q <= dsm_queues; q++) create_pair(q, 64);
endtask

task automatic test_dsm_cc_reset();
  dsm_setup(4);
  if (dsm_desc_seen != 0) tb_fail("Deallocate descriptors before any command");
  dsm_cc_reset_round(1, 0);
  dsm_cc_reset_round(0, 1 << 12);
  dsm_slot_base = 1 << 13;
  dsm_slots_clear();
  dsm_traffic(60, 16);
  wait_idle();
  dsm_check_frames("after the resets");
  dsm_read_back();
endtask
