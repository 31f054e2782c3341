// BLOCK 0 FAILS ITS CHECK, A LATER LIST OR SEGMENT READ FAILS
// A Write, Compare or Zone Append whose block 0 fails its PI check, and whose
// blocks after the first page or data block need a PRP list or a last
// segment that answers with an error response. Block 0 decides the status
// (Status precedence), and the command must complete within a bound far
// below the watchdog.
localparam int unsigned FailOrderBound = 20000;  // cycles from submission to CQE
localparam int unsigned FailOrderPrchk = 7 << 26;  // guard, application and reference tag

// PI field broken in block 0
localparam int unsigned FieldRandom = 0;  // every PI byte random, so the guard fails
localparam int unsigned FieldGuard = 1;
localparam int unsigned FieldAppTag = 2;
localparam int unsigned FieldRefTag = 3;

int unsigned fail_order_runs;

function automatic void fail_order_write8(longint unsigned addr, int unsigned data);
  u_mem.write8(addr, data[7:0]);
  pm_host_write8(addr, data[7:0]);
endfunction

function automatic int unsigned fail_order_field_status(int unsigned field);
  case (field)
    FieldAppTag: return 'h283;
    FieldRefTag: return 'h284;
    default: return 'h282;
  endcase
endfunction

// byte of the PI that a broken field flips: the first guard byte, the first
// application tag byte or the last reference tag byte
function automatic int unsigned fail_order_field_byte(int unsigned nsid, int unsigned field);
  case (field)
    FieldAppTag: return (ns_pif[nsid-1] == 2) ? 8 : 2;
    FieldRefTag: return ns_pi_bytes(nsid) - 1;
    default: return 0;
  endcase
endfunction

// A command that does not complete leaves a context held, so the run ends here.
task automatic fail_order_wait(int unsigned key, string what);
  longint unsigned start;
  start = cycle;
  while (!cmds[key].done && cycle - start < FailOrderBound) @(posedge clk);
  if (cmds[key].done) return;
  tb_fail($sformatf("%s: no CQE %0d cycles after submission, expected %s", what, FailOrderBound,
                    status_text(cmds[key].expect_status)));
  $display("tb: host reads %0d, writes %0d outstanding", u_mem.outstanding_reads,
           u_mem.writes_pending());
  u_be.dump();
  report_and_finish(1);
endtask

// The model must place the failure at block 0, with the status of the broken
// field. An append's status is only settled at its CQE.
function automatic void fail_order_expect(int unsigned key, int unsigned field, string what);
  if (cmds[key].opcode == OpcZoneAppend) return;
  if ((cmds[key].expect_status & 'h3FFF) != fail_order_field_status(field) ||
      pm_last_fail_block() != 0)
    tb_fail($sformatf("%s: the model expects %s at block %0d", what,
                      status_text(cmds[key].expect_status), pm_last_fail_block()));
endfunction

// PRP1 holds blocks 0 to a random head, whole, and maybe part of the next,
// and the rest needs a PRP list. A 4 KiB block fills PRP1's page alone.
function automatic void fail_order_layout(int unsigned nsid, output int unsigned offset,
                                          output int unsigned blocks);
  int unsigned head;
  if (ns_lba4k[nsid-1]) begin
    offset = 0;
    blocks = host_rng.range(3, 8);
    return;
  end
  head = host_rng.range(0, 5);
  offset = 4096 - 512 * (head + 1) - 4 * host_rng.range(0, 127);
  blocks = (4096 - offset + 4096) / 512 + 1 + host_rng.range(0, 8);
endfunction

// PRP FORM
// Separate metadata at MPTR (PSDT 00b). PRP1 at page offset offset holds
// block 0 and maybe more, and the rest needs the PRP list, whose page
// answers every read with SLVERR or DECERR.
task automatic fail_order_prp(int unsigned opcode, int unsigned nsid, longint unsigned slba,
                              int unsigned blocks, int unsigned offset, int unsigned field,
                              bit decode);
  sqe_t            sqe;
  int unsigned     key;
  longint unsigned prp1;
  longint unsigned prp2;
  longint unsigned meta;
  longint unsigned mptr;
  longint unsigned tag;
  int unsigned     apptag;
  int unsigned     pi_at;
  int unsigned     pages;
  string           what;

  tag = {host_rng.next32() & 'hFFFF, host_rng.next32()};
  if (ns_pif[nsid-1] != 2) tag &= 'hFFFF_FFFF;
  apptag = host_rng.range(0, 'hFFFE);
  // Namespace 2 becomes zoned later and must hold no written block then.
  if (opcode == pln_pkg::OPC_NVM_COMPARE && nsid != 2) media_fill(nsid, slba, blocks);

  build_prp(blocks * ns_data_bytes(nsid), offset, 0, prp1, prp2);
  if (last_list_pages.size() == 0) tb_fail("the transfer needs no PRP list");

  pages = (blocks * ns_ms[nsid-1] + 4096 + 4095) / 4096;
  meta  = alloc_pages(pages);
  fill_random(meta, pages * 4096);
  for (int unsigned p = 0; p < pages; p++) check_pages.push_back(meta + p * 4096);
  mptr = meta + 4 * host_rng.range(0, 1023);

  // valid PI in every block, then one field of block 0 broken
  pi_at = ns_pi_first[nsid-1] ? 0 : ns_ms[nsid-1] - ns_pi_bytes(nsid);
  if (field != FieldRandom) begin
    for (int unsigned i = 0; i < blocks; i++) begin
      longint unsigned guard;
      bit [7:0] pi[16];
      guard = guard_start(nsid);
      for (int unsigned b = 0; b < ns_data_bytes(nsid); b++)
      guard = guard_byte(nsid, guard, u_mem.read8(stream_addr(offset, i * ns_data_bytes(nsid) + b)));
      // metadata ahead of a PI that sits last
      for (int unsigned b = 0; b < pi_at; b++)
      guard = guard_byte(nsid, guard, u_mem.read8(mptr + i * ns_ms[nsid-1] + b));
      pi_pack(nsid, guard_final(nsid, guard), apptag, pi_space(nsid, tag, i), pi);
      for (int unsigned b = 0; b < ns_pi_bytes(nsid); b++)
      fail_order_write8(mptr + i * ns_ms[nsid-1] + pi_at + b, pi[b]);
    end
    begin
      longint unsigned addr;
      addr = mptr + pi_at + fail_order_field_byte(nsid, field);
      fail_order_write8(addr, u_mem.read8(addr) ^ (1 << host_rng.range(0, 7)));
    end
  end

  u_mem.err_decode = decode;
  err_window(last_list_pages[0], 4096, 1);

  sqe_init(sqe, opcode, nsid);
  sqe_lba(sqe, slba, blocks);
  sqe[3] = tag[47:32];
  sqe[12] |= FailOrderPrchk;
  sqe[14] = tag[31:0];
  sqe[15] = 'hFFFF_0000 | apptag;
  sqe_prp(sqe, prp1, prp2);
  sqe_mptr(sqe, mptr);
  if (opcode != OpcZoneAppend) begin
    media_check_ns.push_back(nsid);
    media_check_lba.push_back(slba);
    media_check_count.push_back(blocks);
  end
  submit(1, sqe, key);
  if (opcode == OpcZoneAppend) begin
    zone_cmd_t note;
    note.sqid = 1;
    note.nsid = nsid;
    note.zslba = slba;
    note.blocks = blocks;
    note.pract = 0;
    zone_cmds[key] = note;
  end

  what = $sformatf(
      "%s ns %0d (%0d-bit guard) NLB %0d, PRP1 offset %0d, %s, list read %s",
      opcode == pln_pkg::OPC_NVM_WRITE ? "Write" : opcode == OpcZoneAppend ? "Zone Append" :
      "Compare", nsid, ns_pif[nsid-1] == 2 ? 64 : 16, blocks, offset,
      field == FieldRandom ? "random PI" : $sformatf("PI field %0d broken", field),
      decode ? "DECERR" : "SLVERR");
  if (verbose) $display("%0d fail_order: %s", cycle, what);
  fail_order_expect(key, field, what);
  fail_order_wait(key, what);
  err_window(last_list_pages[0], 4096, 0);
  u_mem.err_decode = 0;
  fail_order_runs++;
endtask

// SGL FORM
// Extended LBAs with PI of the metadata's size. SGL1 is a Segment to a data
// block of blocks 0 to first and a Last Segment pointer. The last segment
// holds one data block for the rest, and its read answers with an error.
function automatic bit fail_order_overlap(longint unsigned base, longint unsigned len,
                                          longint unsigned start, longint unsigned bytes);
  return base < start + bytes && start < base + len;
endfunction

task automatic fail_order_sgl(int unsigned opcode, int unsigned nsid, longint unsigned slba,
                              int unsigned blocks, int unsigned first, int unsigned field,
                              bit decode);
  int unsigned     key;
  int unsigned     bytes;
  longint unsigned tag;
  int unsigned     apptag;
  longint unsigned window;
  longint unsigned window_len;
  string           what;
  bit              clear;

  tag = {host_rng.next32() & 'hFFFF, host_rng.next32()};
  if (ns_pif[nsid-1] != 2) tag &= 'hFFFF_FFFF;
  // Type 1 starts the reference tag at the SLBA, or decode refuses the command.
  if (ns_pit[nsid-1] == 1) tag = (tag & ~ns_ref_mask(nsid)) | (slba & ns_ref_mask(nsid));
  apptag = host_rng.range(0, 'hFFFE);
  bytes  = ns_host_bytes(nsid);
  if (opcode == pln_pkg::OPC_NVM_COMPARE) media_fill(nsid, slba, blocks);

  // The window covers the 16-byte lines of the last segment, and no other
  // segment or data byte may share them.
  clear = 0;
  for (int unsigned attempt = 0; attempt < 20 && !clear; attempt++) begin
    sgl_plan_clear();
    sgl_add_data((first + 1) * bytes);
    sgl_add_data((blocks - first - 1) * bytes);
    sgl_counts.push_back(1);
    sgl_counts.push_back(1);
    void'(sgl_build());
    window = sgl_segment_addr[1] & ~64'hF;
    window_len = ((sgl_segment_addr[1] + sgl_segment_len[1] + 15) & ~64'hF) - window;
    clear = !fail_order_overlap(window, window_len, sgl_segment_addr[0] & ~64'hF,
                                sgl_segment_len[0] + 16);
    foreach (sgl_pieces[i])
    if (fail_order_overlap(window, window_len, sgl_pieces[i].addr, sgl_pieces[i].len)) clear = 0;
  end
  if (!clear) tb_fail("no SGL layout keeps the last segment apart");

  if (field != FieldRandom) begin
    longint unsigned addr;
    sgl_host_pi(nsid, blocks, tag, apptag);
    addr = sgl_stream_addr(ns_pi_offset(nsid) + fail_order_field_byte(nsid, field));
    fail_order_write8(addr, u_mem.read8(addr) ^ (1 << host_rng.range(0, 7)));
  end

  u_mem.err_decode = decode;
  err_window(window, window_len, 1);
  sgl_submit(1, opcode, nsid, slba, blocks, PsdtSglBuffer, key, 0, FailOrderPrchk, tag[31:0],
             'hFFFF_0000 | apptag, 1, tag[47:32]);

  what = $sformatf(
      "SGL %s ns %0d (%0d-bit guard) NLB %0d, first data block %0d blocks, %s, last segment read %s",
      opcode == pln_pkg::OPC_NVM_WRITE ? "Write" : "Compare", nsid, ns_pif[nsid-1] == 2 ? 64 : 16,
      blocks, first + 1, field == FieldRandom ? "random PI" : $sformatf(
      "PI field %0d broken", field), decode ? "DECERR" : "SLVERR");
  if (verbose) $display("%0d fail_order: %s", cycle, what);
  fail_order_expect(key, field, what);
  fail_order_wait(key, what);
  err_window(window, window_len, 0);
  u_mem.err_decode = 0;
  fail_order_runs++;
endtask

// Forms: 1 Write, 2 Compare, 3 Zone Append, 4 SGL. +fail_form=N runs one.
task automatic test_xfer_fail_order();
  int unsigned     form;
  longint unsigned lba;
  longint unsigned zone;

  form = plusarg_int("fail_form", 0);
  sgl_bring_up();
  // 512 + 16 separate, Type 2, and 4 KiB + 16 for the 64-bit guard, which
  // 512-byte blocks cannot have
  set_namespace(1, 65536, 0, 16, 0, 2, host_rng.chance(50), 1, 0);
  set_namespace(2, 65536, 1, 16, 0, 2, 0, 1, 2);
  // extended 4 KiB + 8 Type 1, and 4 KiB + 16 with the 64-bit guard
  set_namespace(3, 65536, 1, 8, 1, 1, 0, 1, 0);
  set_namespace(4, 65536, 1, 16, 1, 1, 0, 1, 2);
  create_pair(1, 16);
  fail_order_runs = 0;
  lba = 0;

  for (int unsigned op = 1; op <= 2; op++) begin
    int unsigned opcode;
    if (form != 0 && form != op) continue;
    opcode = (op == 1) ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_COMPARE;
    fail_order_prp(opcode, 1, lba, 12, 3324, FieldRandom, 0);
    lba += 16;
    for (int unsigned i = 0; i < 5; i++) begin
      int unsigned nsid;
      int unsigned offset;
      int unsigned blocks;
      nsid = host_rng.range(1, 2);
      fail_order_layout(nsid, offset, blocks);
      fail_order_prp(opcode, nsid, lba, blocks, offset, host_rng.range(0, 3), host_rng.chance(50));
      lba += 32;
    end
  end

  if (form == 0 || form == 3) begin
    // zoned namespace of the same format, 16-bit guard then 64-bit guard
    zone_namespace(2, 65536, 10, 0, 16, 0, 2, 0, 0);
    zone = 0;
    fail_order_prp(OpcZoneAppend, 2, zone, 12, 3324, FieldRandom, 0);
    for (int unsigned i = 0; i < 4; i++) begin
      int unsigned offset;
      int unsigned blocks;
      if (i == 2) begin
        zone_namespace(2, 65536, 11, 1, 16, 0, 2, 0, 2);
        zone = 0;
      end else zone += 2048;
      fail_order_layout(2, offset, blocks);
      fail_order_prp(OpcZoneAppend, 2, zone, blocks, offset,
                     host_rng.chance(50) ? FieldRandom : FieldGuard, host_rng.chance(50));
    end
  end

  if (form == 0 || form == 4) begin
    fail_order_sgl(pln_pkg::OPC_NVM_WRITE, 3, lba, 6, 0, FieldRandom, 0);
    lba += 8;
    fail_order_sgl(pln_pkg::OPC_NVM_COMPARE, 3, lba, 6, 0, FieldRandom, 0);
    lba += 8;
    for (int unsigned i = 0; i < 6; i++) begin
      int unsigned blocks;
      blocks = host_rng.range(2, 8);
      fail_order_sgl(host_rng.chance(50) ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_COMPARE,
                     host_rng.range(3, 4), lba, blocks, host_rng.range(0, blocks - 2),
                     host_rng.range(0, 3), host_rng.chance(50));
      lba += 8;
    end
  end

  // a clean command on each namespace after the failures
  for (int unsigned nsid = 1; nsid <= 4; nsid++) begin
    int unsigned key;
    if (nsid == 2 && (form == 0 || form == 3)) continue;
    io_command(1, pln_pkg::OPC_NVM_READ, nsid, lba, 4, key);
    lba += 8;
  end
  wait_idle();
  $display("tb: xfer_fail_order: %0d failing commands completed", fail_order_runs);
endtask
