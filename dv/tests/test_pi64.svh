// 64-BIT GUARD FORMAT
localparam int unsigned Pi64Success = 'h000;
localparam int unsigned Pi64InvalidPi = 'h181;
localparam int unsigned Pi64Guard = 'h282;
localparam int unsigned Pi64AppTag = 'h283;
localparam int unsigned Pi64RefTag = 'h284;
localparam int unsigned Pi64CompareFail = 'h285;
localparam int unsigned Pi64StorageTag = 'h288;

localparam int unsigned Pi64Pract = 1 << 29;
localparam int unsigned Pi64Stc = 1 << 24;

// host buffer layouts of pi64_prepare
localparam int unsigned Pi64PrpAny = 0;
localparam int unsigned Pi64PrpPage = 1;  // PRP1 at offset 0, so two pages need no list
localparam int unsigned Pi64PrpChain = 2;
localparam int unsigned Pi64SglBuffer = 3;
localparam int unsigned Pi64SglDesc = 4;

// format of each namespace beyond the host's own table, index NSID minus one
int unsigned pi64_pif[NumNs];
int unsigned pi64_sts[NumNs];
longint unsigned pi64_lbstm[NumNs];

bit [63:0] pi64_crc_table[256];
bit pi64_crc_ready;
bit [7:0] pi64_bytes[4160];  // one media or host block
bit [7:0] pi64_pi[16];

// the command being built and where its host bytes are
sqe_t pi64_sqe;
bit pi64_sgl;
int unsigned pi64_offset;
longint unsigned pi64_mptr;
longint unsigned pi64_sgl_map[];  // host address of each SGL stream byte, all ones in a bucket
longint unsigned pi64_lba;  // next unused LBA, shared by every namespace
int unsigned pi64_running;  // namespace threads of a round still going

function automatic int unsigned pi64_pi_size(int unsigned nsid);
  return (pi64_pif[nsid-1] == 2) ? 16 : 8;
endfunction

function automatic int unsigned pi64_ref_bits(int unsigned nsid);
  return (pi64_pif[nsid-1] == 2) ? 48 - pi64_sts[nsid-1] : 32;
endfunction

function automatic longint unsigned pi64_mask(int unsigned bits);
  return (bits == 0) ? 0 : ((64'h1 << bits) - 1);
endfunction

function automatic int unsigned pi64_pi_offset(int unsigned nsid);
  int unsigned n;
  n = nsid - 1;
  return ns_data_bytes(nsid) + (ns_pi_first[n] ? 0 : ns_ms[n] - pi64_pi_size(nsid));
endfunction

// metadata bytes of a host block, 0 when PRACT inserts or strips the PI
function automatic int unsigned pi64_host_ms(int unsigned nsid, bit pract);
  int unsigned n;
  n = nsid - 1;
  if (ns_ms[n] == 0 || (pract && ns_pit[n] != 0 && ns_ms[n] == pi64_pi_size(nsid))) return 0;
  return ns_ms[n];
endfunction

function automatic bit pi64_needs_mptr(int unsigned nsid, bit pract);
  return !ns_ext[nsid-1] && pi64_host_ms(nsid, pract) != 0;
endfunction

// The command's tag field from a storage tag and an initial reference tag.
function automatic longint unsigned pi64_tag(int unsigned nsid, longint unsigned stag,
                                             longint unsigned ref_tag);
  int unsigned r;
  r = pi64_ref_bits(nsid);
  if (pi64_pif[nsid-1] != 2) return ref_tag & 64'hFFFF_FFFF;
  return ((stag & pi64_mask(pi64_sts[nsid-1])) << r) | (ref_tag & pi64_mask(r));
endfunction

// The storage and reference space that block i of a command expects.
function automatic longint unsigned pi64_space(int unsigned nsid, longint unsigned tag48,
                                               int unsigned i);
  int unsigned     r;
  longint unsigned ref_tag;
  r = pi64_ref_bits(nsid);
  ref_tag = tag48 & pi64_mask(r);
  if (ns_pit[nsid-1] != 3) ref_tag = (ref_tag + i) & pi64_mask(r);
  if (pi64_pif[nsid-1] != 2) return ref_tag;
  return (tag48 & pi64_mask(48) & ~pi64_mask(r)) | ref_tag;
endfunction

function automatic longint unsigned pi64_random48();
  return host_rng.next64() & pi64_mask(48);
endfunction

function automatic longint unsigned pi64_claim(int unsigned blocks);
  longint unsigned lba;
  lba = pi64_lba;
  pi64_lba += blocks + host_rng.range(0, 3);
  return lba;
endfunction

// The test's own intent must agree with the model's expectation, so a case
// that no longer reaches its status is seen.
function automatic void pi64_expect(int unsigned key, int unsigned sct_sc, string what);
  if ((cmds[key].expect_status & 'h7FF) != sct_sc)
    tb_fail($sformatf("%s: the model expects %s, the case needs %s", what,
                      status_text(cmds[key].expect_status), status_text(sct_sc)));
endfunction

class pi64_calls;

  // The table shifts right, so it holds the polynomial AD93D235_94C93659h reflected.
  static function void crc_init();
    for (int unsigned i = 0; i < 256; i++) begin
      bit [63:0] crc;
      crc = i;
      for (int k = 0; k < 8; k++)
      crc = crc[0] ? ((crc >> 1) ^ 64'h9A6C_9329_AC4B_C9B5) : (crc >> 1);
      pi64_crc_table[i] = crc;
    end
    pi64_crc_ready = 1;
  endfunction

  // Guard of the first len bytes of pi64_bytes in the namespace's format.
  static function bit [63:0] block_guard(int unsigned nsid, int unsigned len);
    bit [63:0] crc;
    if (pi64_pif[nsid-1] != 2) begin
      bit [15:0] crc16;
      crc16 = 0;
      for (int unsigned b = 0; b < len; b++) crc16 = crc16_byte(crc16, pi64_bytes[b]);
      return crc16;
    end
    if (!pi64_crc_ready) crc_init();
    crc = '1;
    for (int unsigned b = 0; b < len; b++)
    crc = pi64_crc_table[crc[7:0]^pi64_bytes[b]] ^ (crc >> 8);
    return ~crc;
  endfunction

  static function void pi_bytes(int unsigned nsid, bit [63:0] guard, bit [15:0] apptag,
                                bit [47:0] space);
    if (pi64_pif[nsid-1] == 2) begin
      for (int b = 0; b < 8; b++) pi64_pi[b] = guard[63-8*b-:8];
      pi64_pi[8] = apptag[15:8];
      pi64_pi[9] = apptag[7:0];
      for (int b = 0; b < 6; b++) pi64_pi[10+b] = space[47-8*b-:8];
    end else begin
      pi64_pi[0] = guard[15:8];
      pi64_pi[1] = guard[7:0];
      pi64_pi[2] = apptag[15:8];
      pi64_pi[3] = apptag[7:0];
      for (int b = 0; b < 4; b++) pi64_pi[4+b] = space[31-8*b-:8];
    end
  endfunction

  // Media blocks with random bytes and valid PI for the command tag field
  // tag48. Block bad gets its guard, application tag and space XORed.
  static function void media_pi(int unsigned nsid, longint unsigned slba, int unsigned blocks,
                                longint unsigned tag48, int unsigned apptag, int bad,
                                bit [63:0] guard_xor, int unsigned app_xor,
                                longint unsigned space_xor);
    int unsigned n;
    int unsigned bytes;
    int unsigned pi_offset;
    n = nsid - 1;
    bytes = ns_data_bytes(nsid) + ns_ms[n];
    pi_offset = pi64_pi_offset(nsid);
    for (int unsigned i = 0; i < blocks; i++) begin
      bit              [63:0] guard;
      bit              [15:0] app;
      longint unsigned        space;
      for (int unsigned b = 0; b < bytes; b += 4) begin
        int unsigned data;
        data = host_rng.next32();
        for (int k = 0; k < 4; k++) pi64_bytes[b+k] = data[8*k+:8];
      end
      guard = block_guard(nsid, pi_offset);
      app = apptag;
      space = pi64_space(nsid, tag48, i);
      if (i == bad) begin
        guard ^= guard_xor;
        app ^= app_xor;
        space ^= space_xor;
      end
      pi_bytes(nsid, guard, app, space);
      for (int unsigned k = 0; k < pi64_pi_size(nsid); k++) pi64_bytes[pi_offset+k] = pi64_pi[k];
      for (int unsigned b = 0; b < bytes; b += 4) begin
        int unsigned data;
        data = {pi64_bytes[b+3], pi64_bytes[b+2], pi64_bytes[b+1], pi64_bytes[b]};
        u_be.media_write32(n, slba + i, b, data);
        pm_media_write32(nsid, slba + i, b, data);
      end
    end
    media_check_ns.push_back(nsid);
    media_check_lba.push_back(slba);
    media_check_count.push_back(blocks);
  endfunction

  // Address of byte b of host block i of the command last prepared.
  static function longint unsigned host_addr(int unsigned nsid, int unsigned i, int unsigned b,
                                             int unsigned host_ms);
    int unsigned     n;
    int unsigned     data_bytes;
    longint unsigned pos;
    n = nsid - 1;
    data_bytes = ns_data_bytes(nsid);
    if (ns_ext[n] || b < data_bytes) begin
      pos = i * (data_bytes + (ns_ext[n] ? host_ms : 0)) + b;
      return pi64_sgl ? pi64_sgl_map[pos] : stream_addr(pi64_offset, pos);
    end
    return pi64_mptr + i * ns_ms[n] + (b - data_bytes);
  endfunction

  static function void host_write8(longint unsigned addr, bit [7:0] data);
    u_mem.write8(addr, data);
    pm_host_write8(addr, data);
  endfunction

  // Valid PI in every host block of the command last prepared, which must
  // carry its metadata.
  static function void host_pi(int unsigned nsid, int unsigned blocks, longint unsigned tag48,
                               int unsigned apptag, int bad, bit [63:0] guard_xor,
                               int unsigned app_xor, longint unsigned space_xor);
    int unsigned ms;
    int unsigned pi_offset;
    ms = ns_ms[nsid-1];
    pi_offset = pi64_pi_offset(nsid);
    for (int unsigned i = 0; i < blocks; i++) begin
      bit              [63:0] guard;
      bit              [15:0] app;
      longint unsigned        space;
      for (int unsigned b = 0; b < pi_offset; b++)
      pi64_bytes[b] = u_mem.read8(host_addr(nsid, i, b, ms));
      guard = block_guard(nsid, pi_offset);
      app = apptag;
      space = pi64_space(nsid, tag48, i);
      if (i == bad) begin
        guard ^= guard_xor;
        app ^= app_xor;
        space ^= space_xor;
      end
      pi_bytes(nsid, guard, app, space);
      for (int unsigned k = 0; k < pi64_pi_size(nsid); k++)
      host_write8(host_addr(nsid, i, pi_offset + k, ms), pi64_pi[k]);
    end
  endfunction

  // The host blocks take the media contents, so that a Compare matches.
  static function void host_copy(int unsigned nsid, longint unsigned slba, int unsigned blocks,
                                 int unsigned host_ms);
    for (int unsigned i = 0; i < blocks; i++) begin
      for (int unsigned b = 0; b < ns_data_bytes(nsid) + host_ms; b += 4) begin
        int unsigned data;
        data = pm_media_read32(nsid, slba + i, b);
        for (int k = 0; k < 4; k++) host_write8(host_addr(nsid, i, b + k, host_ms), data[8*k+:8]);
      end
    end
  endfunction

  static function void host_poke(int unsigned nsid, int unsigned i, int unsigned b,
                                 int unsigned host_ms);
    longint unsigned addr;
    addr = host_addr(nsid, i, b, host_ms);
    host_write8(addr, u_mem.read8(addr) ^ 8'h01);
  endfunction

  // Builds the entry and host buffers of a Read, Write, Compare or Write
  // Zeroes in pi64_sqe. CDW2 and CDW3 bits 31:16 get random bits, which the
  // controller must ignore.
  static task prepare(int unsigned opcode, int unsigned nsid, longint unsigned slba,
                      int unsigned blocks, int unsigned cdw12, longint unsigned tag48,
                      int unsigned lbat, int unsigned lbatm, int unsigned layout);
    int unsigned     n;
    int unsigned     host_ms;
    int unsigned     bytes;
    bit              pract;
    longint unsigned prp1;
    longint unsigned prp2;
    n = nsid - 1;
    pract = cdw12[29];
    sqe_init(pi64_sqe, opcode, nsid);
    sqe_lba(pi64_sqe, slba, blocks);
    pi64_sqe[12] |= cdw12;
    pi64_sqe[2]  = host_rng.next32();
    pi64_sqe[3]  = (host_rng.next32() & 32'hFFFF_0000) | tag48[47:32];
    pi64_sqe[14] = tag48[31:0];
    pi64_sqe[15] = (lbatm << 16) | (lbat & 'hFFFF);
    media_check_ns.push_back(nsid);
    media_check_lba.push_back(slba);
    media_check_count.push_back(blocks);
    pi64_sgl  = 0;
    pi64_mptr = 0;
    if (opcode == pln_pkg::OPC_NVM_WRITE_ZEROES) return;

    host_ms = pi64_host_ms(nsid, pract);
    bytes = blocks * (ns_data_bytes(nsid) + (ns_ext[n] ? host_ms : 0));
    if (layout < Pi64SglBuffer) begin
      pi64_offset = (layout == Pi64PrpPage) ? 0 : host_rng.range(0, 1023) * 4;
      build_prp(bytes, pi64_offset, layout == Pi64PrpChain, prp1, prp2);
      sqe_prp(pi64_sqe, prp1, prp2);
      cover_layout(opcode, prp1);
      if (pi64_needs_mptr(nsid, pract)) begin
        longint unsigned meta;
        int unsigned     pages;
        pages = (blocks * ns_ms[n] + 4095) / 4096 + 1;
        meta  = alloc_pages(pages);
        fill_random(meta, pages * 4096);
        for (int unsigned p = 0; p < pages; p++) check_pages.push_back(meta + p * 4096);
        pi64_mptr = meta + host_rng.range(0, 1023) * 4;
        sqe_mptr(pi64_sqe, pi64_mptr);
      end
    end else begin
      int unsigned psdt;
      psdt = (layout == Pi64SglBuffer) ? PsdtSglBuffer : PsdtSglDesc;
      sgl_plan_random(bytes, opcode == pln_pkg::OPC_NVM_READ);
      void'(sgl_build(host_rng.chance(30) ? host_rng.range(1, 3) : 0));
      pi64_sqe[0] |= psdt << 14;
      pi64_sqe[6] = sgl_first[31:0];
      pi64_sqe[7] = sgl_first[63:32];
      pi64_sqe[8] = sgl_first[95:64];
      pi64_sqe[9] = sgl_first[127:96];
      pi64_sgl = 1;
      pi64_sgl_map = new[bytes];
      begin
        int unsigned pos;
        pos = 0;
        foreach (sgl_pieces[p]) begin
          for (int unsigned k = 0; k < sgl_pieces[p].len && pos < bytes; k++) begin
            pi64_sgl_map[pos] = (sgl_pieces[p].kind == SglDataBlock) ? sgl_pieces[p].addr + k : '1;
            pos++;
          end
        end
      end
      if (pi64_needs_mptr(nsid, pract)) begin
        sqe_mptr(pi64_sqe, sgl_meta(psdt, blocks * ns_ms[n]));
        pi64_mptr = sgl_meta_base;
      end
      cover_sgl(opcode, psdt, sgl_counts.size());
    end
  endtask

  // The PI that the controller generated on the media, checked against this
  // file's own guard and tag rules rather than the model. With zero set the
  // block must hold zeros elsewhere.
  static function void check_media_pi(int unsigned nsid, longint unsigned slba,
                                      int unsigned blocks, longint unsigned tag48,
                                      int unsigned lbat, bit zero);
    int unsigned n;
    int unsigned bytes;
    int unsigned pi_offset;
    n = nsid - 1;
    bytes = ns_data_bytes(nsid) + ns_ms[n];
    pi_offset = pi64_pi_offset(nsid);
    for (int unsigned i = 0; i < blocks; i++) begin
      int unsigned bad;
      bad = 0;
      for (int unsigned b = 0; b < bytes; b += 4) begin
        int unsigned data;
        data = u_be.media_read32(n, slba + i, b);
        for (int k = 0; k < 4; k++) pi64_bytes[b+k] = data[8*k+:8];
      end
      if (zero) begin
        for (int unsigned b = 0; b < bytes; b++)
        if ((b < pi_offset || b >= pi_offset + pi64_pi_size(nsid)) && pi64_bytes[b] != 0) bad++;
      end
      pi_bytes(nsid, block_guard(nsid, pi_offset), lbat, pi64_space(nsid, tag48, i));
      for (int unsigned k = 0; k < pi64_pi_size(nsid); k++)
      if (pi64_bytes[pi_offset+k] != pi64_pi[k]) bad++;
      if (bad != 0)
        tb_fail($sformatf("ns %0d lba %0d: %0d media bytes differ from the generated PI%s", nsid,
                          slba + i, bad, zero ? " and zero fill" : ""));
    end
  endfunction

  // A read that passes hands the host the media bytes of each block, its
  // data alone when the PI was stripped. Bytes in a bit bucket are skipped.
  static function void check_host_read(int unsigned nsid, longint unsigned slba,
                                       int unsigned blocks, int unsigned host_ms,
                                       const ref longint unsigned addrs[], input string what);
    int unsigned bytes;
    int unsigned bad;
    bytes = ns_data_bytes(nsid) + host_ms;
    bad = 0;
    for (int unsigned i = 0; i < blocks; i++) begin
      for (int unsigned b = 0; b < bytes; b += 4) begin
        int unsigned data;
        data = u_be.media_read32(nsid - 1, slba + i, b);
        for (int k = 0; k < 4; k++) begin
          longint unsigned addr;
          addr = addrs[i*bytes+b+k];
          if (addr != '1 && u_mem.read8(addr) != data[8*k+:8]) bad++;
        end
      end
    end
    if (bad != 0) tb_fail($sformatf("%s: %0d host bytes differ from the media", what, bad));
  endfunction

endclass

// FORMAT AND COMMAND CALLS
task automatic pi64_namespace(int unsigned nsid, longint unsigned nsze, bit lba4k, int unsigned ms,
                              bit ext, int unsigned pit, bit pi_first, int unsigned pif,
                              int unsigned sts, longint unsigned lbstm);
  set_namespace(nsid, nsze, lba4k, ms, ext, pit, pi_first, 1, pif, sts, lbstm);
  pi64_pif[nsid-1] = pif;
  pi64_sts[nsid-1] = sts;
  pi64_lbstm[nsid-1] = lbstm;
  if (verbose)
    $display("%0d ns %0d: %0d+%0d ext %0d pit %0d first %0d pif %0d sts %0d lbstm %h", cycle, nsid,
             lba4k ? 4096 : 512, ms, ext, pit, pi_first, pif, sts, lbstm);
endtask

task automatic pi64_prepare(int unsigned opcode, int unsigned nsid, longint unsigned slba,
                            int unsigned blocks, int unsigned cdw12, longint unsigned tag48,
                            int unsigned lbat, int unsigned lbatm, int unsigned layout);
  pi64_calls::prepare(opcode, nsid, slba, blocks, cdw12, tag48, lbat, lbatm, layout);
endtask

task automatic pi64_submit(int unsigned sqid, output int unsigned key);
  submit(sqid, pi64_sqe, key);
  if (verbose)
    $display("%0d pi64: opcode %02h ns %0d slba %0d blocks %0d cdw12 %h tag %h lbat %h", cycle,
             pi64_sqe[0] & 'hFF, pi64_sqe[1], pi64_sqe[10], (pi64_sqe[12] & 'hFFFF) + 1,
             pi64_sqe[12] & 32'hFFFF_0000, {pi64_sqe[3][15:0], pi64_sqe[14]}, pi64_sqe[15]);
endtask

function automatic void pi64_media_pi(int unsigned nsid, longint unsigned slba,
                                      int unsigned blocks, longint unsigned tag48,
                                      int unsigned apptag, int bad = -1,
                                      bit [63:0] guard_xor = 0, int unsigned app_xor = 0,
                                      longint unsigned space_xor = 0);
  pi64_calls::media_pi(nsid, slba, blocks, tag48, apptag, bad, guard_xor, app_xor, space_xor);
endfunction

function automatic void pi64_host_pi(int unsigned nsid, int unsigned blocks,
                                     longint unsigned tag48, int unsigned apptag, int bad = -1,
                                     bit [63:0] guard_xor = 0, int unsigned app_xor = 0,
                                     longint unsigned space_xor = 0);
  pi64_calls::host_pi(nsid, blocks, tag48, apptag, bad, guard_xor, app_xor, space_xor);
endfunction

// One whole command that waits for its completion, and the status that the
// case needs.
task automatic pi64_run(int unsigned sqid, int unsigned opcode, int unsigned nsid,
                        longint unsigned slba, int unsigned blocks, int unsigned cdw12,
                        longint unsigned tag48, int unsigned lbat, int unsigned lbatm,
                        int unsigned layout, int unsigned expected, string what,
                        bit host_pi = 0, bit copy = 0);
  int unsigned     key;
  int unsigned     host_ms;
  longint unsigned addrs   [];
  host_ms = pi64_host_ms(nsid, cdw12[29]);
  pi64_prepare(opcode, nsid, slba, blocks, cdw12, tag48, lbat, lbatm, layout);
  if (host_pi) pi64_host_pi(nsid, blocks, tag48, lbat);
  if (copy) pi64_calls::host_copy(nsid, slba, blocks, host_ms);
  // other threads build commands meanwhile, so the host map is taken now
  if (opcode == pln_pkg::OPC_NVM_READ && expected == Pi64Success) begin
    int unsigned bytes;
    bytes = ns_data_bytes(nsid) + host_ms;
    addrs = new[blocks * bytes];
    for (int unsigned i = 0; i < blocks; i++)
    for (int unsigned b = 0; b < bytes; b++)
    addrs[i*bytes+b] = pi64_calls::host_addr(nsid, i, b, host_ms);
  end
  pi64_submit(sqid, key);
  pi64_expect(key, expected, what);
  wait_cmd(key);
  if (addrs.size() != 0) pi64_calls::check_host_read(nsid, slba, blocks, host_ms, addrs, what);
endtask

task automatic pi64_check_round();
  wait_idle();
  check_host_memory();
  check_media();
  check_pages.delete();
  media_check_ns.delete();
  media_check_lba.delete();
  media_check_count.delete();
endtask

function automatic int unsigned pi64_any_layout();
  return host_rng.range(Pi64PrpAny, Pi64SglDesc);
endfunction

// FORMATS
// Every metadata size from 16 to 64 bytes, PI first and last, extended and
// separate, on both data sizes, with each opcode and PRACT 0 and 1.
task automatic pi64_formats_ns(int unsigned sqid, int unsigned nsid);
  int unsigned     n;
  int unsigned     blocks;
  int unsigned     check;
  int unsigned     lbat;
  longint unsigned lba      [5];
  longint unsigned tag      [5];
  longint unsigned stag;
  string           where;
  n = nsid - 1;
  blocks = ns_lba4k[n] ? host_rng.range(1, 3) : host_rng.range(1, 8);
  check = (32'h7 << 26) | Pi64Stc;
  lbat = host_rng.range(0, 'hFFFE);
  stag = pi64_random48();
  for (int k = 0; k < 5; k++) begin
    lba[k] = pi64_claim(blocks);
    tag[k] = pi64_tag(nsid, stag, (ns_pit[n] == 1) ? lba[k] : pi64_random48());
  end
  where = $sformatf("ns %0d (%0d+%0d ext %0d first %0d type %0d)", nsid, ns_data_bytes(nsid),
                    ns_ms[n], ns_ext[n], ns_pi_first[n], ns_pit[n]);

  // host PI checked and passed, read back checked with and without strip
  pi64_run(sqid, pln_pkg::OPC_NVM_WRITE, nsid, lba[0], blocks, check, tag[0], lbat, 'hFFFF,
           pi64_any_layout(), Pi64Success, {where, " write PRACT 0"}, 1);
  pi64_run(sqid, pln_pkg::OPC_NVM_READ, nsid, lba[0], blocks, check, tag[0], lbat, 'hFFFF,
           pi64_any_layout(), Pi64Success, {where, " read PRACT 0"});
  pi64_run(sqid, pln_pkg::OPC_NVM_READ, nsid, lba[0], blocks, Pi64Pract | check, tag[0], lbat,
           'hFFFF, pi64_any_layout(), Pi64Success, {where, " read PRACT 1"});
  pi64_run(sqid, pln_pkg::OPC_NVM_COMPARE, nsid, lba[0], blocks, check, tag[0], lbat, 'hFFFF,
           pi64_any_layout(), Pi64Success, {where, " compare PRACT 0"}, 0, 1);

  // generated PI, checked here against this file's own CRC-64
  pi64_run(sqid, pln_pkg::OPC_NVM_WRITE, nsid, lba[1], blocks, Pi64Pract | check, tag[1], lbat,
           'hFFFF, pi64_any_layout(), Pi64Success, {where, " write PRACT 1"});
  pi64_calls::check_media_pi(nsid, lba[1], blocks, tag[1], lbat, 0);
  pi64_run(sqid, pln_pkg::OPC_NVM_READ, nsid, lba[1], blocks, check, tag[1], lbat, 'hFFFF,
           pi64_any_layout(), Pi64Success, {where, " read of generated PI"});
  pi64_run(sqid, pln_pkg::OPC_NVM_COMPARE, nsid, lba[1], blocks, Pi64Pract | check, tag[1], lbat,
           'hFFFF, pi64_any_layout(), Pi64Success, {where, " compare PRACT 1"}, 0, 1);

  // a Compare that differs in one data byte
  begin
    int unsigned key;
    pi64_prepare(pln_pkg::OPC_NVM_COMPARE, nsid, lba[1], blocks, Pi64Pract | check, tag[1], lbat,
                 'hFFFF, pi64_any_layout());
    pi64_calls::host_copy(nsid, lba[1], blocks, pi64_host_ms(nsid, 1));
    pi64_calls::host_poke(nsid, host_rng.range(0, blocks - 1),
                          host_rng.range(0, ns_data_bytes(nsid) - 1), pi64_host_ms(nsid, 1));
    pi64_submit(sqid, key);
    pi64_expect(key, Pi64CompareFail, {where, " compare with a wrong byte"});
    wait_cmd(key);
  end

  // Write Zeroes: generated PI over zero bytes, and zero metadata
  pi64_run(sqid, pln_pkg::OPC_NVM_WRITE_ZEROES, nsid, lba[2], blocks, Pi64Pract, tag[2], lbat, 0,
           0, Pi64Success, {where, " write zeroes PRACT 1"});
  pi64_calls::check_media_pi(nsid, lba[2], blocks, tag[2], lbat, 1);
  pi64_run(sqid, pln_pkg::OPC_NVM_READ, nsid, lba[2], blocks, check, tag[2], lbat, 'hFFFF,
           pi64_any_layout(), Pi64Success, {where, " read of zeroes with PI"});
  pi64_run(sqid, pln_pkg::OPC_NVM_WRITE_ZEROES, nsid, lba[3], blocks, 0, tag[3], lbat, 0, 0,
           Pi64Success, {where, " write zeroes PRACT 0"});
  // a zero guard is wrong for zero data in this format
  pi64_run(sqid, pln_pkg::OPC_NVM_READ, nsid, lba[3], blocks, 32'h4 << 26, tag[3], 0, 0,
           pi64_any_layout(), Pi64Guard, {where, " read of zeroes without PI"});

  // a PRACT 1 read of media filled here
  pi64_media_pi(nsid, lba[4], blocks, tag[4], lbat);
  pi64_run(sqid, pln_pkg::OPC_NVM_READ, nsid, lba[4], blocks, Pi64Pract | check, tag[4], lbat,
           'hFFFF, pi64_any_layout(), Pi64Success, {where, " read of filled media"});
endtask

task automatic test_pi64_formats();
  int unsigned spaces;
  int unsigned queues;
  int unsigned sts_pick[4];
  bring_up();
  spaces = (NumNs < 4) ? NumNs : 4;
  queues = (NumIoq < 2) ? NumIoq : 2;
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 32);
  pi64_lba = 0;
  sts_pick = '{0, 8, 16, 40};
  for (int unsigned round = 0; round < 13; round++) begin
    int unsigned ms;
    ms = 16 + 4 * round;
    for (int unsigned s = 0; s < spaces; s++) begin
      int unsigned sts;
      sts = sts_pick[(round+s)%4];
      pi64_namespace(s + 1, 1 << 22, 1, ms, s[1], 1 + (round + s) % 3, s[0], 2, sts,
                     pi64_random48());
    end
    for (int unsigned s = 0; s < spaces; s++) begin
      pi64_running++;
      fork
        automatic int unsigned nsid = s + 1;
        automatic int unsigned sqid = 1 + s % queues;
        begin
          pi64_formats_ns(sqid, nsid);
          pi64_running--;
        end
      join_none
    end
    while (pi64_running != 0) @(posedge clk);
    pi64_check_round();
  end
endtask

// PLAN REVIEW CASE G1
// PRACT 1 on 16 bytes of metadata inserts and strips with the 64-bit guard,
// and overwrites and passes with the 16-bit guard, through a PRP2 page, a
// PRP list and both SGL forms.
task automatic pi64_g1_ns(int unsigned sqid, int unsigned nsid);
  int unsigned layouts[5];
  int unsigned check;
  string       where;
  layouts = '{Pi64PrpPage, Pi64PrpAny, Pi64PrpChain, Pi64SglBuffer, Pi64SglDesc};
  check = (32'h7 << 26) | Pi64Stc;
  where = $sformatf("ns %0d (guard %0d ext %0d)", nsid, (pi64_pif[nsid-1] == 2) ? 64 : 16,
                    ns_ext[nsid-1]);
  foreach (layouts[l]) begin
    int unsigned     blocks;
    longint unsigned lba;
    longint unsigned tag;
    int unsigned     lbat;
    blocks = (layouts[l] == Pi64PrpPage) ? 2 : host_rng.range(2, 8);
    lba = pi64_claim(blocks);
    tag = pi64_tag(nsid, pi64_random48(), lba);
    lbat = host_rng.range(0, 'hFFFE);
    pi64_run(sqid, pln_pkg::OPC_NVM_WRITE, nsid, lba, blocks, Pi64Pract | check, tag, lbat,
             'hFFFF, layouts[l], Pi64Success, {where, " write PRACT 1"});
    if (layouts[l] == Pi64PrpPage && pi64_pif[nsid-1] == 2 && last_list_pages.size() != 0)
      tb_fail($sformatf("%s: two 4,096-byte host blocks took a PRP list", where));
    pi64_calls::check_media_pi(nsid, lba, blocks, tag, lbat, 0);
    pi64_run(sqid, pln_pkg::OPC_NVM_READ, nsid, lba, blocks, Pi64Pract | check, tag, lbat, 'hFFFF,
             layouts[l], Pi64Success, {where, " read PRACT 1"});
    pi64_run(sqid, pln_pkg::OPC_NVM_READ, nsid, lba, blocks, check, tag, lbat, 'hFFFF,
             pi64_any_layout(), Pi64Success, {where, " read PRACT 0"});
    // an ILBRT that is not the SLBA fails at decode
    pi64_run(sqid, pln_pkg::OPC_NVM_READ, nsid, lba + 1, blocks - 1, Pi64Pract | check,
             pi64_tag(nsid, 0, lba), lbat, 'hFFFF, layouts[l], Pi64InvalidPi,
             {where, " read PRACT 1 with ILBRT of another LBA"});
  end
endtask

task automatic test_pi64_g1();
  int unsigned queues;
  bring_up();
  queues = (NumIoq < 2) ? NumIoq : 2;
  for (int unsigned q = 1; q <= queues; q++) create_pair(q, 32);
  pi64_lba = 0;
  pi64_namespace(1, 1 << 20, 1, 16, 1, 1, 0, 2, 0, 0);
  pi64_namespace(2, 1 << 20, 1, 16, 0, 1, 1, 2, 0, 0);
  pi64_namespace(3, 1 << 20, 1, 16, 1, 1, 0, 0, 0, 0);
  pi64_namespace(4, 1 << 20, 1, 16, 0, 1, 1, 0, 0, 0);
  for (int unsigned round = 0; round < 2; round++) begin
    for (int unsigned nsid = 1; nsid <= 4; nsid++) begin
      pi64_running++;
      fork
        automatic int unsigned ns = nsid;
        automatic int unsigned sqid = 1 + (nsid + round) % queues;
        begin
          pi64_g1_ns(sqid, ns);
          pi64_running--;
        end
      join_none
    end
    while (pi64_running != 0) @(posedge clk);
    pi64_check_round();
    // the PI position moves between the rounds
    pi64_namespace(1, 1 << 20, 1, 16, 1, 1, 1, 2, 0, 0);
    pi64_namespace(2, 1 << 20, 1, 16, 0, 1, 0, 2, 0, 0);
    pi64_namespace(3, 1 << 20, 1, 16, 1, 1, 1, 0, 0, 0);
    pi64_namespace(4, 1 << 20, 1, 16, 0, 1, 0, 0, 0, 0);
  end

  for (int unsigned nsid = 1; nsid <= 4; nsid++) begin
    pi64_running++;
    fork
      automatic int unsigned ns = nsid;
      begin
        pi64_g1_limit(1, ns);
        pi64_running--;
      end
    join_none
  end
  while (pi64_running != 0) @(posedge clk);
  pi64_check_round();
endtask

// The transfer limit counts data bytes only, and Write Zeroes has no limit
// but still gets the Type 1 tag check.
task automatic pi64_g1_limit(int unsigned sqid, int unsigned nsid);
  longint unsigned lba;
  lba = pi64_claim(40);
  pi64_media_pi(nsid, lba, 32, pi64_tag(nsid, 0, lba), 'h0042);
  pi64_run(sqid, pln_pkg::OPC_NVM_READ, nsid, lba, 32, 32'h7 << 26, pi64_tag(nsid, 0, lba), 'h0042,
           'hFFFF, pi64_any_layout(), Pi64Success, $sformatf("ns %0d read of 128 KiB", nsid));
  pi64_run(sqid, pln_pkg::OPC_NVM_WRITE, nsid, lba, 32, 32'h7 << 26, pi64_tag(nsid, 0, lba), 'h0042,
           'hFFFF, pi64_any_layout(), Pi64Success, $sformatf("ns %0d write of 128 KiB", nsid), 1);
  pi64_run(sqid, pln_pkg::OPC_NVM_READ, nsid, lba, 33, Pi64Pract | (32'h7 << 26),
           pi64_tag(nsid, 0, lba), 'h0042, 'hFFFF, Pi64PrpAny, 'h002,
           $sformatf("ns %0d read of 33 blocks", nsid));
  pi64_run(sqid, pln_pkg::OPC_NVM_WRITE_ZEROES, nsid, lba, 40, Pi64Pract | (32'h1 << 26),
           pi64_tag(nsid, 0, lba), 'h0042, 0, 0, Pi64Success,
           $sformatf("ns %0d write zeroes of 40 blocks", nsid));
  pi64_run(sqid, pln_pkg::OPC_NVM_WRITE_ZEROES, nsid, lba, 2, Pi64Pract | (32'h1 << 26),
           pi64_tag(nsid, 0, lba + 1), 'h0042, 0, 0, Pi64InvalidPi,
           $sformatf("ns %0d write zeroes with ILBRT of another LBA", nsid));
endtask

// PROTECTION CHECK BITS
// The first failing check that is enabled gives the status, and the storage
// tag needs both STC and PRCHK bit 1.
function automatic int unsigned pi64_first_failure(int unsigned prchk, bit stc, bit guard_bad,
                                                   bit app_bad, bit ref_bad, bit stag_bad);
  if (guard_bad && prchk[2]) return Pi64Guard;
  if (app_bad && prchk[1]) return Pi64AppTag;
  if (ref_bad && prchk[0]) return Pi64RefTag;
  if (stag_bad && prchk[1] && stc) return Pi64StorageTag;
  return Pi64Success;
endfunction

// One Read or Write of two blocks whose second block has the given fields
// wrong. The wrong storage tag bit lies inside LBSTM.
task automatic pi64_prchk_case(int unsigned sqid, int unsigned nsid, bit write, int unsigned prchk,
                               bit stc, int unsigned faults);
  int unsigned     n;
  longint unsigned lba;
  longint unsigned tag;
  longint unsigned space_xor;
  int unsigned     r;
  int unsigned     lbat;
  int unsigned     key;
  int unsigned     expected;
  int unsigned     app_xor;
  n = nsid - 1;
  r = pi64_ref_bits(nsid);
  lba = pi64_claim(2);
  tag = pi64_tag(nsid, pi64_random48(), (ns_pit[n] == 1) ? lba : pi64_random48());
  lbat = host_rng.range(0, 'hFFFE);
  space_xor = 0;
  app_xor = 0;
  if (faults[1]) begin
    app_xor = 1 << host_rng.range(0, 15);
    if (((lbat ^ app_xor) & 'hFFFF) == 'hFFFF) app_xor = (app_xor == 'h8000) ? 1 : app_xor << 1;
  end
  if (faults[2]) space_xor |= 64'h1 << host_rng.range(0, r - 1);
  if (faults[3]) begin
    int unsigned bit_index;
    bit_index = 0;
    for (int b = pi64_sts[n] - 1; b >= 0; b--) if (pi64_lbstm[n][b]) bit_index = b;
    space_xor |= 64'h1 << (r + bit_index);
  end
  expected = pi64_first_failure(prchk, stc, faults[0], faults[1], faults[2], faults[3]);
  if (write) begin
    pi64_prepare(pln_pkg::OPC_NVM_WRITE, nsid, lba, 2, (prchk << 26) | (stc << 24), tag, lbat,
                 'hFFFF, pi64_any_layout());
    pi64_host_pi(nsid, 2, tag, lbat, 1, faults[0] ? 64'h1 << host_rng.range(0, 63) : 0, app_xor,
                 space_xor);
  end else begin
    pi64_media_pi(nsid, lba, 2, tag, lbat, 1, faults[0] ? 64'h1 << host_rng.range(0, 63) : 0,
                  app_xor, space_xor);
    pi64_prepare(pln_pkg::OPC_NVM_READ, nsid, lba, 2, (prchk << 26) | (stc << 24), tag, lbat,
                 'hFFFF, pi64_any_layout());
  end
  pi64_submit(sqid, key);
  pi64_expect(key, expected, $sformatf("ns %0d %s PRCHK %0d STC %0d faults %b", nsid,
                                       write ? "write" : "read", prchk, stc, faults));
  wait_cmd(key);
endtask

// Tag masks: differences outside LBATM or LBSTM pass, one bit inside fails.
task automatic pi64_mask_case(int unsigned sqid, int unsigned nsid, bit storage, bit in_mask);
  int unsigned     n;
  longint unsigned lba;
  longint unsigned tag;
  longint unsigned stag;
  longint unsigned lbstm;
  int unsigned     r;
  int unsigned     lbat;
  int unsigned     lbatm;
  int unsigned     key;
  int unsigned     app_xor;
  longint unsigned space_xor;
  n = nsid - 1;
  r = pi64_ref_bits(nsid);
  lbstm = pi64_lbstm[n] & pi64_mask(pi64_sts[n]);
  lba = pi64_claim(3);
  stag = pi64_random48();
  tag = pi64_tag(nsid, stag, (ns_pit[n] == 1) ? lba : pi64_random48());
  lbat = host_rng.range(0, 'hFFFE);
  lbatm = host_rng.range(1, 'hFFFE);
  app_xor = 0;
  space_xor = 0;
  if (storage) begin
    longint unsigned pick;
    pick = in_mask ? lbstm : (~lbstm & pi64_mask(pi64_sts[n]));
    for (int b = 0; b < 48; b++)
    if (pick[b] && host_rng.chance(in_mask ? 30 : 60)) space_xor[b+r] = 1;
    if (in_mask && space_xor == 0) begin
      for (int b = 47; b >= 0; b--) if (pick[b]) space_xor = 64'h1 << (b + r);
    end
  end else begin
    app_xor = (in_mask ? lbatm : ~lbatm) & host_rng.range(1, 'hFFFF) & 'hFFFF;
    if (in_mask && app_xor == 0) app_xor = lbatm & -lbatm;
    // an application tag of FFFFh would disable the check of the block
    if (((lbat ^ app_xor) & 'hFFFF) == 'hFFFF) app_xor ^= ~lbatm & (lbatm + 1) & 'hFFFF;
  end
  pi64_media_pi(nsid, lba, 3, tag, lbat, 2, 0, app_xor, space_xor);
  pi64_prepare(pln_pkg::OPC_NVM_READ, nsid, lba, 3, (32'h7 << 26) | Pi64Stc, tag, lbat, lbatm,
               pi64_any_layout());
  pi64_submit(sqid, key);
  pi64_expect(key, !in_mask ? Pi64Success : storage ? Pi64StorageTag : Pi64AppTag,
              $sformatf("ns %0d %s difference %s the mask", nsid,
                        storage ? "storage tag" : "application tag",
                        in_mask ? "inside" : "outside"));
  wait_cmd(key);
endtask

task automatic pi64_prchk_ns(int unsigned sqid, int unsigned nsid);
  int unsigned faults[6];
  // guard, application tag, reference tag, storage tag alone and together
  faults = '{1, 2, 4, 8, 15, 0};
  for (int unsigned prchk = 0; prchk < 8; prchk++)
  for (int unsigned stc = 0; stc < 2; stc++)
  foreach (faults[f]) pi64_prchk_case(sqid, nsid, 0, prchk, stc, faults[f]);
  foreach (faults[f]) begin
    pi64_prchk_case(sqid, nsid, 1, 1 << host_rng.range(0, 2), host_rng.range(0, 1), faults[f]);
    pi64_prchk_case(sqid, nsid, 1, 7, 1, faults[f]);
  end
  for (int unsigned k = 0; k < 4; k++) begin
    pi64_mask_case(sqid, nsid, k[1], k[0]);
    pi64_mask_case(sqid, nsid, k[1], k[0]);
  end
endtask

task automatic test_pi64_prchk();
  int unsigned spaces;
  bring_up();
  create_pair(1, 32);
  pi64_lba = 0;
  spaces = (NumNs < 4) ? NumNs : 4;
  pi64_namespace(1, 1 << 22, 1, 16, 1, 1, 0, 2, 16, 48'h0000_0000_F0F0);
  pi64_namespace(2, 1 << 22, 1, 32, 0, 2, 0, 2, 32, 48'h0000_FFFF_FFFF);
  pi64_namespace(3, 1 << 22, 1, 24, 1, 3, 1, 2, 8, 48'h0000_0000_00A5);
  pi64_namespace(4, 1 << 22, 1, 20, 0, 1, 1, 2, 47, 48'h5555_5555_5555);
  for (int unsigned nsid = 1; nsid <= spaces; nsid++) begin
    pi64_running++;
    fork
      automatic int unsigned ns = nsid;
      begin
        pi64_prchk_ns(1, ns);
        pi64_running--;
      end
    join_none
  end
  while (pi64_running != 0) @(posedge clk);

  // Type 2 write whose first reference tag is wrong, with LBATM hiding an
  // application tag that differs
  for (int unsigned round = 0; round < 4; round++) begin
    longint unsigned lba;
    longint unsigned tag;
    int unsigned     key;
    lba = pi64_claim(4);
    tag = pi64_tag(2, pi64_random48(), 32'h1000 + round);
    pi64_prepare(pln_pkg::OPC_NVM_WRITE, 2, lba, 4, (32'h7 << 26) | Pi64Stc, tag, 'h00A0,
                 'hFF0F, pi64_any_layout());
    pi64_host_pi(2, 4, tag + 5, 'h00F0);
    pi64_submit(1, key);
    pi64_expect(key, Pi64RefTag, "type 2 write with a wrong initial reference tag");
    wait_cmd(key);
  end

  // the first failing block decides, whatever fails in a later one
  for (int unsigned nsid = 1; nsid <= spaces; nsid++) begin
    for (int unsigned order = 0; order < 2; order++) begin
      longint unsigned lba;
      longint unsigned stag;
      longint unsigned ref_tag;
      longint unsigned stag_bit;
      int unsigned     r;
      int unsigned     key;
      r = pi64_ref_bits(nsid);
      lba = pi64_claim(4);
      stag = pi64_random48();
      ref_tag = (ns_pit[nsid-1] == 1) ? lba : pi64_random48();
      stag_bit = 64'h1 << r;
      for (int b = pi64_sts[nsid-1] - 1; b >= 0; b--)
      if (pi64_lbstm[nsid-1][b]) stag_bit = 64'h1 << (r + b);
      // block 1 fails one check, block 2 an earlier one
      pi64_media_pi(nsid, lba, 2, pi64_tag(nsid, stag, ref_tag), 'h3C3C, 1, 0, 0,
                    order ? 64'h1 : stag_bit);
      pi64_media_pi(nsid, lba + 2, 2,
                    pi64_tag(nsid, stag, (ns_pit[nsid-1] == 3) ? ref_tag : ref_tag + 2), 'h3C3C, 0,
                    64'h1 << host_rng.range(0, 63), order ? 0 : 'h0100, 0);
      pi64_prepare(pln_pkg::OPC_NVM_READ, nsid, lba, 4, (32'h7 << 26) | Pi64Stc,
                   pi64_tag(nsid, stag, ref_tag), 'h3C3C, 'hFFFF, pi64_any_layout());
      pi64_submit(1, key);
      pi64_expect(key, order ? Pi64RefTag : Pi64StorageTag,
                  $sformatf("ns %0d block 1 against a guard error in block 2", nsid));
      wait_cmd(key);
    end
  end
  pi64_check_round();
endtask

// STORAGE TAG SIZE
// Each STS with its storage tags generated and checked under LBSTM, the
// reference tag wrapping inside one command, and the Type 1 decode check on
// the low 48 - STS bits.
task automatic pi64_sts_round(int unsigned sqid, int unsigned sts);
  int unsigned     r;
  longint unsigned lbstm;
  longint unsigned stag;
  longint unsigned other;
  longint unsigned lba;
  longint unsigned wrap;
  longint unsigned tag;
  int unsigned     lbat;
  int unsigned     check;
  bit              has_stag;
  string           where;
  r = 48 - sts;
  check = (32'h7 << 26) | Pi64Stc;
  where = $sformatf("STS %0d", sts);
  has_stag = sts != 0;
  // LBSTM with bits on either side, and the storage tag bits a few LBAs above it
  lbstm = (pi64_random48() | 64'h1) & ~64'h2;
  wrap = (r >= 12) ? (64'h1 << r) - 2 : ((64'h1 << r) * ((4096 >> r) + 1)) - 2;
  if (r == 0) wrap = 4096;
  pi64_namespace(1, ((wrap > (64'h1 << 31)) ? wrap : (64'h1 << 31)) + 4096, 1, 16, 1, 1, 0, 2, sts,
                 lbstm);
  pi64_namespace(2, ((wrap > (64'h1 << 31)) ? wrap : (64'h1 << 31)) + 4096, 1, 24, 0, 2, 1, 2, sts,
                 lbstm | 64'h2);
  lbat = host_rng.range(0, 'hFFFE);
  stag = pi64_random48() & pi64_mask(sts);
  // a second storage tag that differs in bit 0 (in LBSTM) or bit 1 (outside)
  for (int unsigned nsid = 1; nsid <= 2; nsid++) begin
    longint unsigned lbas[4];
    for (int k = 0; k < 4; k++) lbas[k] = pi64_claim(4);
    tag = pi64_tag(nsid, stag, (nsid == 1) ? lbas[0] : pi64_random48());

    // generated storage tag, read back under STC
    pi64_run(sqid, pln_pkg::OPC_NVM_WRITE, nsid, lbas[0], 4, Pi64Pract | check, tag, lbat, 'hFFFF,
             pi64_any_layout(), Pi64Success, {where, " write PRACT 1"});
    pi64_calls::check_media_pi(nsid, lbas[0], 4, tag, lbat, 0);
    pi64_run(sqid, pln_pkg::OPC_NVM_READ, nsid, lbas[0], 4, check, tag, lbat, 'hFFFF,
             pi64_any_layout(), Pi64Success, {where, " read with STC"});
    if (sts >= 2) begin
      other = tag ^ (64'h1 << (r + 1));
      pi64_run(sqid, pln_pkg::OPC_NVM_READ, nsid, lbas[0], 4, check, other, lbat, 'hFFFF,
               pi64_any_layout(), (nsid == 1) ? Pi64Success : Pi64StorageTag,
               {where, " read with a storage tag bit 1 apart"});
    end
    if (has_stag) begin
      other = tag ^ (64'h1 << r);
      pi64_run(sqid, pln_pkg::OPC_NVM_READ, nsid, lbas[0], 4, check, other, lbat, 'hFFFF,
               pi64_any_layout(), Pi64StorageTag, {where, " read with a storage tag bit 0 apart"});
      pi64_run(sqid, pln_pkg::OPC_NVM_READ, nsid, lbas[0], 4, 32'h7 << 26, other, lbat, 'hFFFF,
               pi64_any_layout(), Pi64Success, {where, " STC 0 with another storage tag"});
      pi64_run(sqid, pln_pkg::OPC_NVM_READ, nsid, lbas[0], 4, (32'h5 << 26) | Pi64Stc, other, lbat,
               'hFFFF, pi64_any_layout(), Pi64Success, {where, " PRCHK 101b with STC"});
      // a write checks its host storage tags the same way
      tag = pi64_tag(nsid, stag, (nsid == 1) ? lbas[1] : pi64_random48());
      pi64_run(sqid, pln_pkg::OPC_NVM_WRITE, nsid, lbas[1], 4, check, tag, lbat, 'hFFFF,
               pi64_any_layout(), Pi64Success, {where, " write with host storage tags"}, 1);
      begin
        int unsigned key;
        tag = pi64_tag(nsid, stag, (nsid == 1) ? lbas[2] : pi64_random48());
        pi64_prepare(pln_pkg::OPC_NVM_WRITE, nsid, lbas[2], 4, check, tag, lbat, 'hFFFF,
                     pi64_any_layout());
        pi64_host_pi(nsid, 4, tag, lbat, 2, 0, 0, 64'h1 << r);
        pi64_submit(sqid, key);
        pi64_expect(key, Pi64StorageTag, {where, " write with a wrong storage tag in block 2"});
        wait_cmd(key);
      end
    end
  end

  // reference tags that wrap to 0 inside one command and leave the storage tag alone
  if (r != 0) begin
    lba = wrap;
    tag = pi64_tag(1, stag, lba);
    pi64_run(sqid, pln_pkg::OPC_NVM_WRITE, 1, lba, 5, Pi64Pract | check, tag, lbat, 'hFFFF,
             pi64_any_layout(), Pi64Success, {where, " write across the tag wrap"});
    pi64_calls::check_media_pi(1, lba, 5, tag, lbat, 0);
    pi64_run(sqid, pln_pkg::OPC_NVM_READ, 1, lba, 5, check, tag, lbat, 'hFFFF, pi64_any_layout(),
             Pi64Success, {where, " read across the tag wrap"});
    pi64_run(sqid, pln_pkg::OPC_NVM_WRITE, 1, lba + 8, 5, check, pi64_tag(1, stag, lba + 8), lbat,
             'hFFFF, pi64_any_layout(), Pi64Success, {where, " host PI across the tag wrap"}, 1);
    tag = pi64_tag(2, stag, pi64_mask(r));
    pi64_run(sqid, pln_pkg::OPC_NVM_WRITE, 2, lba, 3, Pi64Pract | check, tag, lbat, 'hFFFF,
             pi64_any_layout(), Pi64Success, {where, " type 2 write from all ones"});
    pi64_calls::check_media_pi(2, lba, 3, tag, lbat, 0);
    pi64_run(sqid, pln_pkg::OPC_NVM_READ, 2, lba, 3, check, tag, lbat, 'hFFFF, pi64_any_layout(),
             Pi64Success, {where, " type 2 read from all ones"});
  end

  // Type 1 initial tag against SLBA, on the low R bits only. With STS 48
  // nothing is compared.
  lba = pi64_claim(12) | (64'h1 << 30);
  pi64_media_pi(1, lba, 2, pi64_tag(1, stag, lba), lbat);
  pi64_run(sqid, pln_pkg::OPC_NVM_READ, 1, lba, 2, check, pi64_tag(1, stag, lba + 1), lbat, 'hFFFF,
           pi64_any_layout(), (r != 0) ? Pi64InvalidPi : Pi64Success,
           {where, " ILBRT of another LBA"});
  pi64_run(sqid, pln_pkg::OPC_NVM_READ, 1, lba, 2, 32'h6 << 26, pi64_tag(1, stag, lba + 1), lbat,
           'hFFFF, pi64_any_layout(), Pi64Success, {where, " ILBRT of another LBA, PRCHK 110b"});
  pi64_media_pi(1, lba + 4, 2, pi64_tag(1, stag, lba + 4), lbat);
  pi64_run(sqid, pln_pkg::OPC_NVM_READ, 1, lba + 4, 2, check, pi64_tag(1, stag, lba + 4), lbat,
           'hFFFF, pi64_any_layout(), Pi64Success, {where, " ILBRT of SLBA"});
  // SLBA bit 30 lies above R here, and the storage tag of the command differs
  if (r <= 30) begin
    pi64_media_pi(1, lba + 8, 2, pi64_tag(1, stag, lba + 8), lbat);
    pi64_run(sqid, pln_pkg::OPC_NVM_READ, 1, lba + 8, 2, 32'h7 << 26, pi64_tag(1, ~stag, lba + 8),
             lbat, 'hFFFF, pi64_any_layout(), Pi64Success,
             {where, " ILBRT equal in the low R bits only"});
  end
endtask

task automatic test_pi64_sts();
  int unsigned sizes[6];
  bring_up();
  create_pair(1, 32);
  sizes = '{0, 1, 16, 32, 47, 48};
  foreach (sizes[s]) begin
    pi64_lba = 64;
    pi64_sts_round(1, sizes[s]);
    pi64_check_round();
  end
endtask

// CHECK DISABLE
// Application tag FFFFh turns every check of a Type 1 or 2 block off. Type 3
// also needs the low 48 - STS bits of the space all ones, whatever the
// storage tag holds, and with STS 48 the application tag alone decides.
task automatic pi64_disable_case(int unsigned sqid, int unsigned nsid, bit write, bit app_ones,
                                 bit ref_ones, int unsigned prchk, int unsigned expected);
  int unsigned     n;
  int unsigned     r;
  longint unsigned lba;
  longint unsigned tag;
  longint unsigned disabled;
  longint unsigned space_xor;
  int unsigned     lbat;
  int unsigned     key;
  n = nsid - 1;
  r = pi64_ref_bits(nsid);
  lba = pi64_claim(3);
  lbat = host_rng.range(0, 'hFFFE);
  tag = pi64_tag(nsid, pi64_random48(), (ns_pit[n] == 1) ? lba : pi64_random48());
  // type 3: the command's own reference tag is never all ones here
  if (ns_pit[n] == 3 && r != 0) tag &= ~(64'h1 << host_rng.range(0, r - 1));
  // block 1: reference bits all ones or one short of it, a storage tag that is not all ones
  disabled = (pi64_random48() & ~pi64_mask(r)) & ~(64'h1 << 47);
  if (pi64_pif[n] != 2) disabled = 0;
  if (ref_ones) disabled |= pi64_mask(r);
  else if (r != 0) disabled |= pi64_mask(r) & ~(64'h1 << host_rng.range(0, r - 1));
  space_xor = disabled ^ pi64_space(nsid, tag, 1);
  if (write) begin
    pi64_prepare(pln_pkg::OPC_NVM_WRITE, nsid, lba, 3, (prchk << 26) | Pi64Stc, tag, lbat, 'hFFFF,
                 pi64_any_layout());
    pi64_host_pi(nsid, 3, tag, lbat, 1, 64'h1 << host_rng.range(0, 15),
                 lbat ^ (app_ones ? 'hFFFF : 'hFFFE), space_xor);
  end else begin
    pi64_media_pi(nsid, lba, 3, tag, lbat, 1, 64'h1 << host_rng.range(0, 15),
                  lbat ^ (app_ones ? 'hFFFF : 'hFFFE), space_xor);
    pi64_prepare(pln_pkg::OPC_NVM_READ, nsid, lba, 3, (prchk << 26) | Pi64Stc, tag, lbat, 'hFFFF,
                 pi64_any_layout());
  end
  pi64_submit(sqid, key);
  pi64_expect(key, expected,
              $sformatf("ns %0d type %0d STS %0d %s, application tag %s, reference bits %s, PRCHK %0d",
                        nsid, ns_pit[n], pi64_sts[n], write ? "write" : "read",
                        app_ones ? "FFFFh" : "FFFEh", ref_ones ? "all ones" : "not all ones",
                        prchk));
  wait_cmd(key);
endtask

task automatic test_pi64_disable();
  int unsigned spaces;
  int unsigned types [6];
  int unsigned sizes [6];
  int unsigned formats [6];
  bring_up();
  create_pair(1, 32);
  spaces = (NumNs < 4) ? NumNs : 4;
  types = '{1, 2, 3, 3, 3, 3};
  sizes = '{16, 32, 16, 0, 48, 0};
  formats = '{2, 2, 2, 2, 2, 0};
  pi64_lba = 0;
  foreach (types[t]) begin
    int unsigned nsid;
    nsid = 1 + t % spaces;
    pi64_namespace(nsid, 1 << 22, (formats[t] == 2) || t[0], (t < 3) ? 16 : 32, t[1], types[t],
                   t[0], formats[t], sizes[t], pi64_random48());
    for (int unsigned write = 0; write < 2; write++) begin
      for (int unsigned prchk = 0; prchk < 8; prchk += 7) begin
        bit gone;
        // with the application tag FFFFh
        gone = types[t] != 3 || sizes[t] == 48;
        pi64_disable_case(1, nsid, write, 1, 1, prchk, Pi64Success);
        pi64_disable_case(1, nsid, write, 1, 0, prchk,
                          (gone || prchk == 0) ? Pi64Success : Pi64Guard);
        pi64_disable_case(1, nsid, write, 0, 1, prchk, (prchk == 0) ? Pi64Success : Pi64Guard);
      end
    end
    pi64_check_round();
  end
endtask

// BOTH FORMATS ON ONE QUEUE
bit [63:0] pi64_guard_xor;
int unsigned pi64_app_xor;
longint unsigned pi64_space_xor;

// One wrong field, mostly, so that a masked or disabled one decides the status.
function automatic void pi64_pick_fault(int unsigned nsid, int unsigned lbat);
  int unsigned r;
  int unsigned sts;
  r = pi64_ref_bits(nsid);
  sts = (pi64_pif[nsid-1] == 2) ? pi64_sts[nsid-1] : 0;
  pi64_guard_xor = 0;
  pi64_app_xor = 0;
  pi64_space_xor = 0;
  case (host_rng.range(0, 7))
    0: pi64_guard_xor = 64'h1 << host_rng.range(0, (pi64_pif[nsid-1] == 2) ? 63 : 15);
    1: pi64_app_xor = 1 << host_rng.range(0, 15);
    2: pi64_app_xor = lbat ^ 'hFFFF;
    3: if (r != 0) pi64_space_xor = 64'h1 << host_rng.range(0, r - 1);
    4, 5, 6: if (sts != 0) pi64_space_xor = 64'h1 << (r + host_rng.range(0, sts - 1));
    default: begin
      pi64_guard_xor = host_rng.next64();
      pi64_app_xor = host_rng.range(0, 'hFFFF);
      pi64_space_xor = pi64_random48();
    end
  endcase
endfunction

task automatic pi64_mixed_command(int unsigned sqid, int unsigned nsid);
  int unsigned     n;
  int unsigned     opcode;
  int unsigned     pick;
  int unsigned     blocks;
  longint unsigned slba;
  bit              pract;
  int unsigned     prchk;
  bit              stc;
  longint unsigned tag;
  int unsigned     lbat;
  int unsigned     lbatm;
  int unsigned     host_ms;
  int unsigned     key;
  int              bad;
  bit              has_pi;
  n = nsid - 1;
  has_pi = ns_pit[n] != 0;
  pick = host_rng.range(0, 99);
  if (pick < 35) opcode = pln_pkg::OPC_NVM_READ;
  else if (pick < 70) opcode = pln_pkg::OPC_NVM_WRITE;
  else if (pick < 85) opcode = pln_pkg::OPC_NVM_COMPARE;
  else opcode = pln_pkg::OPC_NVM_WRITE_ZEROES;
  blocks = ns_lba4k[n] ? host_rng.range(1, 4) : host_rng.range(1, 16);
  slba = pi64_claim(blocks);
  pract = host_rng.chance(50);
  prchk = host_rng.chance(60) ? 7 : host_rng.range(0, 7);
  stc = host_rng.chance(70);
  tag = pi64_tag(nsid, pi64_random48(),
                 (ns_pit[n] == 1 && host_rng.chance(90)) ? slba : pi64_random48());
  // a Type 2 reference tag that wraps inside the command
  if (ns_pit[n] == 2 && host_rng.chance(20))
    tag = pi64_tag(nsid, tag >> pi64_ref_bits(nsid),
                   pi64_mask(pi64_ref_bits(nsid)) - host_rng.range(0, 2));
  lbat = host_rng.range(0, 'hFFFE);
  case (host_rng.range(0, 3))
    0: lbatm = 0;
    1: lbatm = host_rng.range(0, 'hFFFF);
    default: lbatm = 'hFFFF;
  endcase
  host_ms = pi64_host_ms(nsid, pract);
  // a quarter of the commands get one block with a wrong field or the application tag FFFFh
  bad = host_rng.chance(25) ? host_rng.range(0, blocks - 1) : -1;
  pi64_pick_fault(nsid, lbat);

  if (opcode == pln_pkg::OPC_NVM_READ || opcode == pln_pkg::OPC_NVM_COMPARE) begin
    if (has_pi && host_rng.chance(85))
      pi64_media_pi(nsid, slba, blocks, tag, lbat, bad, pi64_guard_xor, pi64_app_xor,
                    pi64_space_xor);
    else media_fill(nsid, slba, blocks);
  end
  pi64_prepare(opcode, nsid, slba, blocks, (pract << 29) | (prchk << 26) | (stc << 24), tag, lbat,
               lbatm, pi64_any_layout());
  if (pi64_pif[n] != 2 && host_rng.chance(50)) pi64_sqe[3] = host_rng.next32();
  if (opcode == pln_pkg::OPC_NVM_COMPARE && host_rng.chance(85)) begin
    pi64_calls::host_copy(nsid, slba, blocks, host_ms);
    if (host_rng.chance(10))
      pi64_calls::host_poke(nsid, host_rng.range(0, blocks - 1),
                            host_rng.range(0, ns_data_bytes(nsid) + host_ms - 1), host_ms);
  end else if (opcode == pln_pkg::OPC_NVM_WRITE && has_pi && host_ms != 0 && host_rng.chance(85))
    pi64_host_pi(nsid, blocks, tag, lbat, bad, pi64_guard_xor, pi64_app_xor, pi64_space_xor);
  pi64_submit(sqid, key);
endtask

task automatic test_pi64_mixed();
  int unsigned spaces;
  int unsigned rounds;
  int unsigned commands;
  bring_up();
  create_pair(1, 64);
  spaces = (NumNs < 4) ? NumNs : 4;
  u_mem.ready_percent = 70;
  u_mem.valid_percent = 70;
  u_be.ready_percent = 60;
  u_be.wr_ready_percent = 60;
  u_be.valid_percent = 70;
  rounds = plusarg_int("rounds", 4);
  commands = plusarg_int("commands", 60);
  pi64_lba = 0;
  for (int unsigned round = 0; round < rounds; round++) begin
    for (int unsigned nsid = 1; nsid <= spaces; nsid++) begin
      int unsigned pif;
      int unsigned pit;
      int unsigned sts;
      pif = (nsid % 2 == round % 2) ? 2 : 0;
      pit = host_rng.chance(10) ? 0 : host_rng.range(1, 3);
      case (host_rng.range(0, 3))
        0: sts = 0;
        1: sts = 48;
        default: sts = host_rng.range(1, 47);
      endcase
      if (pif != 2) sts = 0;
      pi64_namespace(nsid, 1 << 22, (pif == 2) || host_rng.chance(30),
                     4 * host_rng.range((pif == 2) ? 4 : 2, 16),
                     host_rng.chance(50), pit, host_rng.chance(50), pif, sts, pi64_random48());
    end
    for (int unsigned i = 0; i < commands; i++) begin
      pi64_mixed_command(1, host_rng.range(1, spaces));
      if (host_rng.chance(10)) wait_cycles(host_rng.range(1, 200));
    end
    pi64_check_round();
  end
endtask
