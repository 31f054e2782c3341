// SGL WRITES THAT FAIL IN A LATER BLOCK
// The SGL of a Write goes bad inside block k, and an earlier block may fail
// its PI check first. Correct commands run beside it on the same staging.
localparam int unsigned LaterType = 0;  // an invalid type or subtype behind the data
localparam int unsigned LaterShort = 1;  // the SGL ends inside block k
localparam int unsigned LaterSegment = 2;  // a segment descriptor in a last segment

localparam int unsigned LaterPrchk = 32'h7 << 26;
localparam int unsigned LaterWait = 100000;

longint unsigned later_lba;
int unsigned     later_pi_percent;  // faulty random Writes with an earlier PI failure
int unsigned     later_apptag;

function automatic int unsigned later_type(int unsigned pick);
  case (pick)
    0: return SglKeyed;
    1: return SglTransport;
    2: return SglReserved;
    3: return SglVendor;
    default: return SglDataBlock | host_rng.range(1, 15);
  endcase
endfunction

function automatic string later_name(int unsigned kind, int unsigned pick);
  case (kind)
    LaterShort: return "short SGL";
    LaterSegment: return "segment in a last segment";
    default: return $sformatf("type %0h", later_type(pick) >> 4);
  endcase
endfunction

// Rewrites piece index of the last build as the fault.
function automatic void later_break(int unsigned kind, int unsigned pick, int unsigned index);
  sgl_desc_t desc;
  case (kind)
    LaterType: begin
      desc = sgl_pieces[index];
      desc.kind = later_type(pick);
      sgl_write_desc(sgl_piece_addr[index], desc);
    end
    LaterSegment:
    sgl_write_desc(sgl_piece_addr[index], sgl_desc(
                   sgl_segment_addr[0], 16, host_rng.chance(50) ? SglSegment : SglLastSegment));
    default: ;
  endcase
endfunction

// Valid PI on the blocks before block k, then a guard error in block victim
// when victim is below k.
function automatic void later_pi(int unsigned nsid, longint unsigned slba, int unsigned k,
                                 int victim);
  longint unsigned addr;
  bit [7:0] value;
  sgl_host_pi(nsid, k, slba[31:0], later_apptag);
  if (victim < 0 || victim >= k) return;
  addr  = sgl_stream_addr(victim * ns_host_bytes(nsid) + host_rng.range(0, ns_data_bytes(nsid) - 1));
  value = ~u_mem.read8(addr);
  u_mem.write8(addr, value);
  pm_host_write8(addr, value);
endfunction

// BACKEND WRITE WATCH
// Blocks and the first flagged block of each Write, kept by namespace and
// SLBA because a tag is reused as soon as its status is taken.
int unsigned     later_wr_blocks[longint unsigned];
int              later_wr_flag  [longint unsigned];
longint unsigned later_tag_key  [512];

always @(posedge clk) begin
  if (rst_n && be_desc_valid && be_desc_ready && be_desc_op == 4'd1) begin
    later_tag_key[be_desc_tag] = walk_wr_key(be_desc_ns, be_desc_slba);
    later_wr_blocks[later_tag_key[be_desc_tag]] = 0;
    later_wr_flag[later_tag_key[be_desc_tag]] = -1;
  end
  if (rst_n && be_wr_valid && be_wr_ready && be_wr_last) begin
    if (be_wr_err && later_wr_flag[later_tag_key[be_wr_tag]] < 0)
      later_wr_flag[later_tag_key[be_wr_tag]] = later_wr_blocks[later_tag_key[be_wr_tag]];
    later_wr_blocks[later_tag_key[be_wr_tag]]++;
  end
end

// A good Write delivers every block unflagged. A failing one delivers the
// blocks before its failing block, that block flagged and nothing after it.
function automatic void later_check_write(int unsigned key);
  walk_note_t      note;
  longint unsigned wkey;
  int              expect_flag;
  note = walk_notes[key];
  wkey = walk_wr_key(note.nsid - 1, note.slba);
  if (!cmds[key].done) return;
  if (!later_wr_blocks.exists(wkey)) begin
    tb_fail($sformatf("sgl_fail_later: no backend write at LBA %0d", note.slba));
    return;
  end
  expect_flag = (cmds[key].expect_status == StSuccess) ? -1 : note.fail_block;
  if (later_wr_flag[wkey] != expect_flag ||
      later_wr_blocks[wkey] != ((expect_flag < 0) ? note.blocks : expect_flag + 1))
    tb_fail($sformatf(
            "sgl_fail_later: LBA %0d, %0d of %0d blocks delivered with block %0d flagged, expected block %0d",
            note.slba,
            later_wr_blocks[wkey],
            note.blocks,
            later_wr_flag[wkey],
            expect_flag
            ));
endfunction

// The model must fail the expected block, or the case does not test what it says.
function automatic void later_expect(int unsigned key, int unsigned block, string what);
  if (cmds[key].expect_status == StSuccess)
    tb_fail($sformatf("%s: the model expects success", what));
  else if (walk_notes[key].fail_block != block)
    tb_fail($sformatf("%s: the model fails block %0d, not block %0d", what,
                      walk_notes[key].fail_block, block));
endfunction

task automatic later_submit(int unsigned sqid, int unsigned nsid, longint unsigned slba,
                            int unsigned blocks, output int unsigned key);
  sgl_submit(sqid, pln_pkg::OPC_NVM_WRITE, nsid, slba, blocks, PsdtSglBuffer, key, 0, LaterPrchk,
             slba[31:0], (32'hFFFF << 16) | later_apptag);
  walk_note(key, nsid, slba, blocks);
endtask

// CORRECT TRAFFIC
// A PRP or SGL Write with valid PI, or a Read of media with valid PI.
task automatic later_clean(int unsigned sqid, int unsigned nsid, int unsigned blocks,
                           output int unsigned key);
  longint unsigned slba;
  int unsigned     cdw15;
  int unsigned     pick;
  slba  = later_lba;
  later_lba += blocks;
  cdw15 = (32'hFFFF << 16) | later_apptag;
  pick  = host_rng.range(0, 3);
  if (pick >= 2) media_fill_pi(nsid, slba, blocks, slba[31:0], later_apptag);
  case (pick)
    0:
    io_command(sqid, pln_pkg::OPC_NVM_WRITE, nsid, slba, blocks, key, 'hFFFF_FFFF, 0, LaterPrchk,
               1, slba[31:0], cdw15, 1);
    1:
    sgl_io(sqid, pln_pkg::OPC_NVM_WRITE, nsid, slba, blocks, key, PsdtSglBuffer, 1, LaterPrchk,
           slba[31:0], cdw15, 1);
    2:
    io_command(sqid, pln_pkg::OPC_NVM_READ, nsid, slba, blocks, key, 'hFFFF_FFFF, 0, LaterPrchk, 1,
               slba[31:0], cdw15);
    default:
    sgl_io(sqid, pln_pkg::OPC_NVM_READ, nsid, slba, blocks, key, PsdtSglBuffer, 1, LaterPrchk,
           slba[31:0], cdw15);
  endcase
  if (pick < 2) walk_note(key, nsid, slba, blocks);
endtask

// SINGLE COMMAND
// SGL1 is a Segment to [a Data Block of lead blocks and part of the next, a
// Segment or Last Segment pointer], and the next segment holds one
// descriptor: the fault, or for a short SGL a data block that still ends
// inside block lead.
task automatic later_single(int unsigned kind, int unsigned pick, int unsigned pi_fail,
                            output int unsigned key);
  int unsigned     bytes;
  int unsigned     blocks;
  int unsigned     lead;
  int unsigned     part;
  int              victim;
  longint unsigned slba;
  string           what;
  bytes  = ns_host_bytes(1);
  blocks = host_rng.range(8, 12);
  lead   = host_rng.range(5, 7);
  part   = host_rng.range(1, bytes - 1);
  slba   = later_lba;
  later_lba += blocks;
  later_apptag = host_rng.range(0, 'hFFFE);

  sgl_plan_clear();
  sgl_add_data(lead * bytes + part);
  sgl_add_data((kind == LaterShort) ? host_rng.range(0, bytes - part - 1) : 16);
  sgl_counts = '{1, 1};
  void'(sgl_build());
  if (kind != LaterSegment && host_rng.chance(50))
    sgl_write_desc(sgl_link_addr[0], sgl_desc(sgl_segment_addr[1], sgl_segment_len[1], SglSegment));
  later_break(kind, pick, 1);

  case (pi_fail)
    1: victim = 0;
    2: victim = host_rng.range(1, lead - 1);
    default: victim = -1;
  endcase
  media_fill(1, slba, blocks);
  later_pi(1, slba, lead, victim);
  later_submit(1, 1, slba, blocks, key);
  what = $sformatf("%s, %0d blocks, data to block %0d byte %0d, PI failing at block %0d",
                   later_name(kind, pick), blocks, lead, part, victim);
  if (verbose) $display("%0d sgl_fail_later: %s", cycle, what);
  later_expect(key, (victim >= 0) ? victim : lead, what);
endtask

task automatic later_single_round(int unsigned kind, int unsigned pick, int unsigned pi_fail);
  int unsigned keys[$];
  int unsigned key;
  for (int unsigned i = 0; i < 2; i++) begin
    later_clean(2, 1, host_rng.range(2, 12), key);
    keys.push_back(key);
  end
  later_single(kind, pick, pi_fail, key);
  keys.push_back(key);
  later_clean(2, 1, host_rng.range(2, 12), key);
  keys.push_back(key);
  walk_wait_all(keys, LaterWait);
  foreach (keys[k]) if (walk_notes.exists(keys[k])) later_check_write(keys[k]);
endtask

// RANDOM FORM
// A random plan of data blocks that ends inside block k, with the fault in
// the last segment behind them.
task automatic later_random(int unsigned sqid, int unsigned nsid, output int unsigned key);
  int unsigned     bytes;
  int unsigned     blocks;
  int unsigned     k;
  int unsigned     lead;
  int unsigned     done;
  int unsigned     left;
  int unsigned     kind;
  int unsigned     pick;
  int              victim;
  longint unsigned slba;
  bytes  = ns_host_bytes(nsid);
  blocks = host_rng.range(2, 32);
  k      = host_rng.range(1, blocks - 1);
  lead   = k * bytes + host_rng.range(1, bytes - 1);
  kind   = host_rng.range(0, 2);
  pick   = host_rng.range(0, 4);
  slba   = later_lba;
  later_lba += blocks;
  later_apptag = host_rng.range(0, 'hFFFE);

  sgl_plan_clear();
  done = 0;
  while (done < lead) begin
    int unsigned len;
    len = host_rng.chance(20) ? host_rng.range(1, 64) : host_rng.range(65, 6000);
    if (len > lead - done) len = lead - done;
    sgl_add_data(len);
    done += len;
  end
  if (kind != LaterShort) sgl_add_data(16);
  left = sgl_pieces.size();
  while (left != 0) begin
    int unsigned take;
    take = host_rng.range(1, 6);
    if (take > left) take = left;
    sgl_counts.push_back(take);
    left -= take;
  end
  void'(sgl_build());
  later_break(kind, pick, sgl_pieces.size() - 1);

  victim = host_rng.chance(later_pi_percent) ? host_rng.range(0, k - 1) : -1;
  media_fill(nsid, slba, blocks);
  later_pi(nsid, slba, k, victim);
  later_submit(sqid, nsid, slba, blocks, key);
  later_expect(key, (victim >= 0) ? victim : k,
               $sformatf("random %s at block %0d, PI failing at block %0d", later_name(kind, pick),
                         k, victim));
endtask

task automatic test_sgl_fail_later();
  int unsigned     keys    [$];
  int unsigned     count;
  longint unsigned stalled;
  sgl_bring_up();
  set_namespace(1, 1 << 16, 1, 8, 1, 1, 0);
  set_namespace(2, 1 << 16, 0, 8, 1, 1, 0);
  for (int unsigned q = 1; q <= 2; q++) create_pair(q, 32);
  later_lba = 0;
  later_pi_percent = plusarg_int("pi_fail", 50);

  // single commands, each fault kind with and without an earlier PI failure
  for (int unsigned round = 0; round < plusarg_int("rounds", 1); round++) begin
    for (int unsigned pick = 0; pick < 5; pick++)
    for (int unsigned pi_fail = 0; pi_fail < (later_pi_percent != 0 ? 3 : 1); pi_fail++)
    later_single_round(LaterType, pick, pi_fail);
    for (int unsigned pi_fail = 0; pi_fail < (later_pi_percent != 0 ? 3 : 1); pi_fail++) begin
      later_single_round(LaterShort, 0, pi_fail);
      later_single_round(LaterSegment, 0, pi_fail);
    end
  end

  // random Writes on two SQs, twelve in flight, half of them faulty
  u_mem.ready_percent = 75;
  u_be.wr_ready_percent = 70;
  count = plusarg_int("commands", 120);
  for (int unsigned i = 0; i < count; i++) begin
    int unsigned key;
    int unsigned nsid;
    stalled = cycle;
    while (outstanding >= 12 && cycle - stalled < LaterWait) @(posedge clk);
    if (outstanding >= 12) begin
      tb_fail($sformatf("no command completed in %0d cycles with 12 in flight", LaterWait));
      break;
    end
    nsid = host_rng.chance(70) ? 1 : 2;
    if (host_rng.chance(50)) later_random(1 + i % 2, nsid, key);
    else later_clean(1 + i % 2, nsid, host_rng.range(1, 32), key);
    keys.push_back(key);
  end
  walk_wait_all(keys, LaterWait);
  foreach (keys[k]) if (walk_notes.exists(keys[k])) later_check_write(keys[k]);
  if (tb_errors == 0) wait_idle();
endtask
