// NAMESPACE FORMAT SWEEP
// Every round gives each namespace in use a new format and runs a random mix
// of Read, Write, Compare and Write Zeroes on it. Host memory and media are
// checked at the end of each round, because the final checks only know the
// last format of a namespace.
longint unsigned sweep_lba;  // next unused LBA, shared by every namespace

function automatic int unsigned sweep_ms(int unsigned pit);
  int unsigned ms;
  if ($value$plusargs("sweep_ms=%d", ms)) return ms;
  if (pit == 0 && host_rng.chance(30)) return 0;
  if (host_rng.chance(60)) return 8 << host_rng.range(0, 3);
  return 4 * host_rng.range(2, 16);
endfunction

// metadata of a 64-bit guard namespace, often exactly the 16-byte PI
function automatic int unsigned sweep_ms64();
  int unsigned ms;
  if ($value$plusargs("sweep_ms=%d", ms)) return ms;
  if (host_rng.chance(40)) return 16;
  return 4 * host_rng.range(4, 16);
endfunction

// STS with its ends and the 32-bit reference tag drawn more often
function automatic int unsigned sweep_sts();
  int unsigned sts;
  if ($value$plusargs("sweep_sts=%d", sts)) return sts;
  case (host_rng.range(0, 5))
    0: return 0;
    1: return 16;
    2: return 48;
    default: return host_rng.range(0, 48);
  endcase
endfunction

// host metadata bytes of one block, 0 when PRACT inserts or strips the PI
function automatic int unsigned sweep_host_ms(int unsigned nsid, bit pract);
  int unsigned n;
  n = nsid - 1;
  if (ns_ms[n] == 0 || (pract && ns_pit[n] != 0 && ns_ms[n] == ns_pi_bytes(nsid))) return 0;
  return ns_ms[n];
endfunction

// address of byte index of host block i, data then metadata
function automatic longint unsigned sweep_host_addr(int unsigned nsid, int unsigned offset,
                                                    longint unsigned mptr, int unsigned i,
                                                    int unsigned index, int unsigned host_ms);
  int unsigned data_bytes;
  data_bytes = ns_data_bytes(nsid);
  if (ns_ext[nsid-1] || index < data_bytes)
    return stream_addr(offset, i * (data_bytes + (ns_ext[nsid-1] ? host_ms : 0)) + index);
  return mptr + i * ns_ms[nsid-1] + index - data_bytes;
endfunction

function automatic void sweep_host_write8(longint unsigned addr, bit [7:0] data);
  u_mem.write8(addr, data);
  pm_host_write8(addr, data);
endfunction

function automatic bit [7:0] sweep_media_byte(int unsigned nsid, longint unsigned lba,
                                              int unsigned index);
  int unsigned data;
  data = pm_media_read32(nsid, lba, index & ~3);
  return data[(index%4)*8+:8];
endfunction

function automatic void sweep_media_write8(int unsigned nsid, longint unsigned lba,
                                           int unsigned index, bit [7:0] value);
  int unsigned data;
  data = pm_media_read32(nsid, lba, index & ~3);
  data[(index%4)*8+:8] = value;
  u_be.media_write32(nsid - 1, lba, index & ~3, data);
  pm_media_write32(nsid, lba, index & ~3, data);
endfunction

// Valid PI in every host block, its space from the tag field as in pi_space.
function automatic void sweep_host_pi(int unsigned nsid, int unsigned offset, longint unsigned mptr,
                                      int unsigned blocks, longint unsigned tag,
                                      int unsigned apptag);
  int unsigned n;
  int unsigned pi_offset;
  n = nsid - 1;
  pi_offset = ns_pi_offset(nsid);
  for (int unsigned i = 0; i < blocks; i++) begin
    longint unsigned       guard;
    bit              [7:0] pi   [16];
    guard = guard_start(nsid);
    for (int unsigned b = 0; b < pi_offset; b++)
    guard = guard_byte(nsid, guard, u_mem.read8(sweep_host_addr(nsid, offset, mptr, i, b, ns_ms[n]
                       )));
    pi_pack(nsid, guard_final(nsid, guard), apptag, pi_space(nsid, tag, i), pi);
    for (int b = 0; b < ns_pi_bytes(nsid); b++)
    sweep_host_write8(sweep_host_addr(nsid, offset, mptr, i, pi_offset + b, ns_ms[n]), pi[b]);
  end
endfunction

// The host blocks take the media contents, so a Compare matches.
function automatic void sweep_host_copy(int unsigned nsid, longint unsigned slba,
                                        int unsigned offset, longint unsigned mptr,
                                        int unsigned blocks, int unsigned host_ms);
  for (int unsigned i = 0; i < blocks; i++)
  for (int unsigned b = 0; b < ns_data_bytes(nsid) + host_ms; b++)
  sweep_host_write8(sweep_host_addr(nsid, offset, mptr, i, b, host_ms),
                    sweep_media_byte(nsid, slba + i, b));
endfunction

// One command with its own buffers. The host and media contents are chosen
// so that most blocks pass, and a few are spoiled to reach every error.
task automatic sweep_command(int unsigned sqid, int unsigned nsid, output int unsigned key);
  sqe_t            sqe;
  int unsigned     n;
  int unsigned     opcode;
  int unsigned     blocks;
  int unsigned     pick;
  longint unsigned slba;
  bit              pract;
  int unsigned     prchk;
  bit              stc;
  longint unsigned tag;
  longint unsigned mask;
  longint unsigned fill_tag;
  int unsigned     cdw3;
  int unsigned     apptag;
  int unsigned     atmask;
  int unsigned     offset;
  int unsigned     host_ms;
  longint unsigned prp1;
  longint unsigned prp2;
  longint unsigned mptr;
  bit              has_pi;
  n = nsid - 1;
  has_pi = ns_pit[n] != 0;
  pick = host_rng.range(0, 99);
  if (pick < 35) opcode = pln_pkg::OPC_NVM_READ;
  else if (pick < 70) opcode = pln_pkg::OPC_NVM_WRITE;
  else if (pick < 85) opcode = pln_pkg::OPC_NVM_COMPARE;
  else opcode = pln_pkg::OPC_NVM_WRITE_ZEROES;
  void'($value$plusargs("sweep_opcode=%d", opcode));
  blocks = ns_lba4k[n] ? host_rng.range(1, 6) : host_rng.range(1, 24);
  // the transfer limit counts data bytes only, so the largest command carries more
  if (host_rng.chance(4)) blocks = (ns_lba4k[n] ? 32 : 256) + host_rng.chance(25);
  slba = sweep_lba;
  sweep_lba += blocks + host_rng.range(0, 3);

  // protection fields
  pract = host_rng.chance(50);
  prchk = host_rng.chance(60) ? 7 : host_rng.range(0, 7);
  // +sweep_no_wr_err keeps every write-side block passing its checks
  if ($test$plusargs("sweep_no_wr_err") && !pract && opcode != pln_pkg::OPC_NVM_READ) prchk = 0;
  stc = has_pi && ns_pif[n] == 2 && host_rng.chance(50);
  // the tag field is CDW14 alone for the 16-bit guard, and CDW3 bits 15:0 above it for the 64-bit
  // guard, whose storage tag bits are random
  mask = ns_ref_mask(nsid);
  tag = (ns_pif[n] == 2) ? {host_rng.next32(), host_rng.next32()} & 64'hFFFF_FFFF_FFFF :
      host_rng.next32();
  if (ns_pit[n] == 1 && host_rng.chance(90)) tag = (tag & ~mask) | (slba & mask);
  else if (ns_pit[n] == 3 && host_rng.chance(10)) tag |= mask;
  cdw3 = (ns_pif[n] == 2) ? tag >> 32 : 0;
  // CDW3 bits the format does not take must be ignored
  if (host_rng.chance(15)) cdw3 |= host_rng.next32() & ((ns_pif[n] == 2) ? 'hFFFF_0000 : 'hFFFF_FFFF);
  // PI built with another storage tag fails only where LBSTM has its bits
  fill_tag = tag;
  if (ns_pif[n] == 2 && ns_sts[n] != 0 && host_rng.chance(20))
    fill_tag ^= {host_rng.next32(), host_rng.next32()} & ~mask & 64'hFFFF_FFFF_FFFF;
  apptag = host_rng.range(0, 'hFFFE);
  case (host_rng.range(0, 3))
    0: atmask = 0;
    1: atmask = host_rng.range(0, 'hFFFF);
    default: atmask = 'hFFFF;
  endcase

  // media before the command
  if (opcode == pln_pkg::OPC_NVM_READ || opcode == pln_pkg::OPC_NVM_COMPARE) begin
    if (has_pi && host_rng.chance(85))
      media_fill_pi(nsid, slba, blocks, fill_tag, host_rng.chance(10) ? 'hFFFF : apptag);
    else media_fill(nsid, slba, blocks);
    if (host_rng.chance(10))
      sweep_media_write8(nsid, slba + host_rng.range(0, blocks - 1),
                         host_rng.range(0, ns_data_bytes(nsid) + ns_ms[n] - 1), host_rng.next32());
  end
  if (host_rng.chance(5))
    media_error(nsid, slba + host_rng.range(0, blocks - 1),
                (opcode == pln_pkg::OPC_NVM_READ || opcode == pln_pkg::OPC_NVM_COMPARE) ? 1 : 2);

  sqe_init(sqe, opcode, nsid);
  sqe_lba(sqe, slba, blocks);
  sqe[3] = cdw3;
  sqe[12] |= (pract << 29) | (prchk << 26) | (stc << 24);
  sqe[14] = tag[31:0];
  sqe[15] = (atmask << 16) | apptag;
  media_check_ns.push_back(nsid);
  media_check_lba.push_back(slba);
  media_check_count.push_back(blocks);

  // host buffers
  if (opcode != pln_pkg::OPC_NVM_WRITE_ZEROES) begin
    offset = host_rng.chance(25) ? 0 : host_rng.range(0, 1023) * 4;
    build_prp(blocks * host_block_bytes(nsid, pract), offset, host_rng.chance(30), prp1, prp2);
    sqe_prp(sqe, prp1, prp2);
    cover_layout(opcode, prp1);
    mptr = 0;
    if (needs_mptr(nsid, pract)) begin
      longint unsigned meta;
      int unsigned     pages;
      pages = (blocks * ns_ms[n] + 4095) / 4096 + 1;
      meta  = alloc_pages(pages);
      fill_random(meta, pages * 4096);
      for (int unsigned p = 0; p < pages; p++) check_pages.push_back(meta + p * 4096);
      mptr = meta + host_rng.range(0, 1023) * 4;
      sqe_mptr(sqe, mptr);
    end
    host_ms = sweep_host_ms(nsid, pract);
    if (opcode == pln_pkg::OPC_NVM_COMPARE && host_rng.chance(85)) begin
      sweep_host_copy(nsid, slba, offset, mptr, blocks, host_ms);
      if (host_rng.chance(10))
        sweep_host_write8(sweep_host_addr(nsid, offset, mptr, host_rng.range(0, blocks - 1),
                                          host_rng.range(0, ns_data_bytes(nsid) + host_ms - 1),
                                          host_ms), host_rng.next32());
    end else if (opcode == pln_pkg::OPC_NVM_WRITE && has_pi && host_ms != 0 &&
                 host_rng.chance(85)) begin
      sweep_host_pi(nsid, offset, mptr, blocks, fill_tag, apptag);
      if (host_rng.chance(15))
        sweep_host_write8(sweep_host_addr(nsid, offset, mptr, host_rng.range(0, blocks - 1),
                                          host_rng.range(0, ns_data_bytes(nsid) + host_ms - 1),
                                          host_ms), host_rng.next32());
    end
  end
  if (verbose)
    $display(
        "%0d sweep: opcode %02h ns %0d slba %0d blocks %0d pract %0d prchk %0d stc %0d tags %h %h/%h",
        cycle, opcode, nsid, slba, blocks, pract, prchk, stc, tag, apptag, atmask);
  submit(sqid, sqe, key);
endtask

// A FMT write with a metadata size the table does not allow, with PI on less
// than the PI size, with a PIF or STS the table does not take, or with the
// 64-bit guard on 512-byte blocks must leave the format as it was. LBSTM
// reads back as written.
task automatic sweep_bad_format(int unsigned nsid);
  int unsigned n;
  int unsigned ms;
  int unsigned pit;
  int unsigned pif;
  int unsigned sts;
  bit          lba4k;
  int unsigned written;
  int unsigned expected;
  int unsigned seen;
  n = nsid - 1;
  pif = 0;
  sts = 0;
  lba4k = host_rng.range(0, 1);
  if (host_rng.chance(40)) begin
    case (host_rng.range(0, 4))
      0: begin
        pif = host_rng.chance(50) ? 1 : 3;
        sts = host_rng.range(0, 48);
      end
      1: sts = host_rng.range(1, 127);
      2: begin
        pif = 2;
        sts = host_rng.range(49, 127);
      end
      3: begin
        pif = 2;
        sts = host_rng.range(0, 48);
      end
      default: begin
        pif = 2;
        sts = host_rng.range(0, 48);
        lba4k = 0;
      end
    endcase
    ms  = (sts <= 48 && pif == 2 && lba4k) ? 4 * host_rng.range(2, 3) : 4 * host_rng.range(4, 16);
    pit = (pif == 2 && !lba4k) ? host_rng.range(0, 3) : host_rng.range(1, 3);
  end else if (host_rng.chance(50)) begin
    ms  = 4 * host_rng.range(0, 1);
    pit = host_rng.range(1, 3);
  end else begin
    case (host_rng.range(0, 3))
      0: ms = host_rng.range(1, 63) | 1;
      1: ms = 4 * host_rng.range(17, 31);
      2: ms = 2 + 4 * host_rng.range(0, 15);
      default: ms = 4 * host_rng.range(0, 1);
    endcase
    if (ms == 0 || ms == 4) pit = host_rng.range(1, 3);
    else pit = host_rng.range(0, 3);
  end
  written = (sts << 24) | (pif << 20) | (host_rng.range(0, 1) << 19) | (pit << 17) |
      (host_rng.range(0, 1) << 16) | (ms << 8) | (lba4k << 1) | 1;
  expected = pm_ns_fmt_readback(ns_fmt[n], written);
  if (expected != ns_fmt[n]) tb_fail($sformatf("ns %0d: FMT %h was drawn as bad", nsid, written));
  fw_write('h108 + 16 * n, written);
  fw_read('h108 + 16 * n, seen);
  if (verbose) $display("%0d ns %0d: bad FMT %h reads %h", cycle, nsid, written, seen);
  if (seen != expected)
    tb_fail($sformatf("ns %0d: FMT %h after a write of %h, expected %h", nsid, seen, written,
                      expected));

  fw_read(MbNsLbstm + 8 * n, seen);
  if (seen != ns_lbstm[n][31:0])
    tb_fail($sformatf("ns %0d: LBSTM low %h, expected %h", nsid, seen, ns_lbstm[n][31:0]));
  fw_read(MbNsLbstm + 8 * n + 4, seen);
  if (seen != ns_lbstm[n][47:32])
    tb_fail($sformatf("ns %0d: LBSTM high %h, expected %h", nsid, seen, ns_lbstm[n][47:32]));
endtask

task automatic sweep_check_round();
  check_host_memory();
  check_media();
  check_pages.delete();
  media_check_ns.delete();
  media_check_lba.delete();
  media_check_count.delete();
endtask

task automatic test_ns_format_sweep();
  int unsigned spaces;
  int unsigned queues;
  int unsigned rounds;
  int unsigned combo;
  int unsigned commands;
  bring_up();
  spaces = (NumNs < 4) ? NumNs : 4;
  queues = (NumIoq < 2) ? NumIoq : 2;
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 16, q % 2);
  u_mem.ready_percent = 70;
  u_mem.valid_percent = 70;
  u_be.ready_percent = 60;
  u_be.wr_ready_percent = 60;
  u_be.valid_percent = 70;
  rounds = plusarg_int("rounds", 8);
  commands = plusarg_int("commands", 6 * spaces);
  combo = host_rng.range(0, 31);
  void'($value$plusargs("sweep_combo=%d", combo));
  sweep_lba = 0;
  for (int unsigned round = 0; round < rounds; round++) begin
    // Format walk over data size, PI type, extended LBAs and PI position. The
    // guard format is drawn beside it on 4 KiB blocks, and a namespace
    // without PI may keep a 64-bit guard PIF and STS, which must have no
    // effect.
    for (int unsigned nsid = 1; nsid <= spaces; nsid++) begin
      int unsigned     pit;
      int unsigned     ms;
      int unsigned     pif;
      int unsigned     sts;
      longint unsigned lbstm;
      bit              lba4k;
      lba4k = combo[0];
      pit   = combo[2:1];
      pif   = host_rng.chance(60) ? 2 : 0;
      void'($value$plusargs("sweep_pif=%d", pif));
      if (!lba4k) pif = 0;
      ms = (pif == 2) ? sweep_ms64() : sweep_ms(pit);
      if (pif == 2 && ms < 16) pif = 0;
      if (ms < 8) pit = 0;
      sts   = (pif == 2) ? sweep_sts() : 0;
      lbstm = {host_rng.next32(), host_rng.next32()} & 64'hFFFF_FFFF_FFFF;
      if (host_rng.chance(20)) lbstm = 64'hFFFF_FFFF_FFFF;
      set_namespace(nsid, lba4k ? 1 << 18 : 1 << 20, lba4k, ms, combo[3], pit, combo[4], 1, pif,
                    sts, lbstm);
      if (verbose)
        $display("%0d round %0d ns %0d: %0d+%0d ext %0d pit %0d first %0d pif %0d sts %0d lbstm %h",
                 cycle, round, nsid, ns_data_bytes(nsid), ms, combo[3], pit, combo[4], pif, sts,
                 lbstm);
      // an odd stride visits all 32 combinations and mixes them within a round
      if (!$test$plusargs("sweep_combo")) combo = (combo + 13) % 32;
      if (host_rng.chance(25)) sweep_bad_format(nsid);
    end

    for (int unsigned i = 0; i < commands; i++) begin
      int unsigned key;
      sweep_command(host_rng.range(1, queues), host_rng.range(1, spaces), key);
      if (host_rng.chance(10)) wait_cycles(host_rng.range(1, 200));
    end
    wait_idle();
    sweep_check_round();
  end
endtask
