// 64-BIT GUARD ERRORS AND REGISTERS
localparam int unsigned Pi64ErrGuard = 0;
localparam int unsigned Pi64ErrApp = 1;
localparam int unsigned Pi64ErrRef = 2;
localparam int unsigned Pi64ErrStorage = 3;

localparam int unsigned Pi64FmtFields = 32'h7F3F_7F03;

bit [7:0] pi64_err_saved[8][4160];  // media of a write before it runs

// Wrong fields of one block, by bit of faults in check order. The storage tag
// bit is bit 0 of the storage tag, which every namespace here keeps in LBSTM.
function automatic void pi64_err_fields(int unsigned nsid, int unsigned faults, int unsigned lbat,
                                        bit [63:0] guard_xor, output bit [63:0] guard,
                                        output int unsigned app, output longint unsigned space);
  int unsigned r;
  r = pi64_ref_bits(nsid);
  guard = faults[Pi64ErrGuard] ? guard_xor : 0;
  app = 0;
  space = 0;
  if (faults[Pi64ErrApp]) begin
    app = 1 << host_rng.range(0, 15);
    if (((lbat ^ app) & 'hFFFF) == 'hFFFF) app = (app == 'h8000) ? 1 : app << 1;
  end
  if (faults[Pi64ErrRef]) space |= 64'h1 << host_rng.range(0, r - 1);
  if (faults[Pi64ErrStorage]) space |= 64'h1 << r;
endfunction

function automatic int unsigned pi64_err_status(int unsigned faults);
  if (faults[Pi64ErrGuard]) return Pi64Guard;
  if (faults[Pi64ErrApp]) return Pi64AppTag;
  if (faults[Pi64ErrRef]) return Pi64RefTag;
  if (faults[Pi64ErrStorage]) return Pi64StorageTag;
  return Pi64Success;
endfunction

// The newest error log entry must be this command's, with the LBA of its
// failing block.
task automatic pi64_err_log(int unsigned key, int unsigned nsid, longint unsigned lba,
                            string what);
  int unsigned     count;
  int unsigned     entry [8];
  int unsigned     index;
  longint unsigned seen;
  fw_read(FwErrorCount, count);
  if (count != pm_err_log_count())
    tb_fail($sformatf("%s: ERROR_COUNT %0d, expected %0d", what, count, pm_err_log_count()));
  if (count == 0) return;
  index = (count - 1) % 16;
  for (int j = 0; j < 8; j++) fw_read(FwErrorLog + 64 * index + 4 * j, entry[j]);
  seen = {entry[5], entry[4]};
  if (entry[0] != count || entry[2] != ((cmds[key].cid << 16) | cmds[key].sqid) ||
      entry[3][15:1] != cmds[key].status || entry[6] != nsid || seen != lba)
    tb_fail($sformatf({"%s: error log entry %0d count %0d SQ/CID %h status %04h NSID %0d LBA %0d,",
                       " expected count %0d status %04h NSID %0d LBA %0d"}, what, index, entry[0],
                      entry[2], entry[3][15:1], entry[6], seen, count, cmds[key].status, nsid,
                      lba));
endtask

// Status with DNR, the model's failing block and the log entry of a command
// that must fail at block bad.
task automatic pi64_err_expect(int unsigned key, int unsigned nsid, longint unsigned slba,
                               int unsigned bad, int unsigned status, string what);
  pi64_expect(key, status, what);
  if (pm_last_fail_block() != bad)
    tb_fail($sformatf("%s: the model fails block %0d, the case block %0d", what,
                      pm_last_fail_block(), bad));
  wait_cmd(key);
  if (cmds[key].status != status)
    tb_fail($sformatf("%s: status %s, expected %s", what, status_text(cmds[key].status),
                      status_text(status)));
  pi64_err_log(key, nsid, slba + bad, what);
endtask

// The blocks before the failing one hold the host blocks, and the failing
// block and every later one keep the media they had. On be_wr the failing
// block comes flagged and last.
task automatic pi64_err_write_check(int unsigned nsid, longint unsigned slba, int unsigned blocks,
                                    int unsigned bad, string what);
  int unsigned     n;
  int unsigned     bytes;
  int unsigned     tag;
  int unsigned     wrong;
  longint unsigned wkey;
  n = nsid - 1;
  bytes = ns_data_bytes(nsid) + ns_ms[n];
  wkey = walk_wr_key(n, slba);
  if (!walk_wr_tag.exists(wkey)) tb_fail($sformatf("%s: no backend write at LBA %0d", what, slba));
  else begin
    tag = walk_wr_tag[wkey];
    if (walk_wr_flag[tag] != bad || walk_wr_blocks[tag] != bad + 1)
      tb_fail($sformatf("%s: %0d blocks on be_wr with block %0d flagged, expected %0d with %0d",
                        what, walk_wr_blocks[tag], walk_wr_flag[tag], bad + 1, bad));
  end
  wrong = 0;
  for (int unsigned i = 0; i < blocks; i++) begin
    for (int unsigned b = 0; b < bytes; b += 4) begin
      int unsigned data;
      data = u_be.media_read32(n, slba + i, b);
      for (int k = 0; k < 4; k++) begin
        bit [7:0] want;
        if (i < bad) want = u_mem.read8(pi64_calls::host_addr(nsid, i, b + k, ns_ms[n]));
        else want = pi64_err_saved[i][b+k];
        if (data[8*k+:8] != want) wrong++;
      end
    end
  end
  if (wrong != 0)
    tb_fail($sformatf("%s: %0d media bytes differ, blocks before %0d written and the rest kept",
                      what, wrong, bad));
endtask

// One Read or Write whose block bad has the fields of faults wrong.
task automatic pi64_err_case(int unsigned sqid, int unsigned nsid, bit write, int unsigned blocks,
                             int unsigned bad, int unsigned faults, bit [63:0] guard_xor,
                             int unsigned layout, string what);
  int unsigned     n;
  longint unsigned lba;
  longint unsigned tag;
  int unsigned     lbat;
  int unsigned     key;
  int unsigned     cdw12;
  bit [63:0]       guard;
  int unsigned     app;
  longint unsigned space;
  n = nsid - 1;
  lba = pi64_claim(blocks);
  lbat = host_rng.range(0, 'hFFFE);
  tag = pi64_tag(nsid, pi64_random48() | 1, (ns_pit[n] == 1) ? lba : pi64_random48());
  cdw12 = (32'h7 << 26) | Pi64Stc;
  pi64_err_fields(nsid, faults, lbat, guard_xor, guard, app, space);
  what = $sformatf("%s: ns %0d %s of %0d blocks, block %0d faults %b", what, nsid,
                   write ? "write" : "read", blocks, bad, faults);
  if (write) begin
    media_fill(nsid, lba, blocks);
    for (int unsigned i = 0; i < blocks; i++)
    for (int unsigned b = 0; b < ns_data_bytes(nsid) + ns_ms[n]; b += 4) begin
      int unsigned data;
      data = u_be.media_read32(n, lba + i, b);
      for (int k = 0; k < 4; k++) pi64_err_saved[i][b+k] = data[8*k+:8];
    end
    pi64_prepare(pln_pkg::OPC_NVM_WRITE, nsid, lba, blocks, cdw12, tag, lbat, 'hFFFF, layout);
    pi64_host_pi(nsid, blocks, tag, lbat, bad, guard, app, space);
  end else begin
    pi64_media_pi(nsid, lba, blocks, tag, lbat, bad, guard, app, space);
    pi64_prepare(pln_pkg::OPC_NVM_READ, nsid, lba, blocks, cdw12, tag, lbat, 'hFFFF, layout);
  end
  pi64_submit(sqid, key);
  pi64_err_expect(key, nsid, lba, bad, pi64_err_status(faults), what);
  if (write) pi64_err_write_check(nsid, lba, blocks, bad, what);
endtask

// CHECK ERRORS
// Each check alone in the first, a middle and the last block, then pairs and
// all four in one block, where the first in check order must win.
task automatic pi64_err_checks_ns(int unsigned nsid);
  int unsigned blocks;
  int unsigned places[3];
  int unsigned pairs [7];
  blocks = ns_lba4k[nsid-1] ? 3 : 5;
  places = '{0, blocks / 2, blocks - 1};
  pairs = '{4'b0011, 4'b0110, 4'b1100, 4'b1001, 4'b0101, 4'b1010, 4'b1111};
  for (int unsigned write = 0; write < 2; write++) begin
    for (int unsigned check = 0; check < 4; check++)
    foreach (places[p])
    pi64_err_case(1, nsid, write, blocks, places[p], 1 << check, 64'h1 << host_rng.range(0, 63),
                  pi64_any_layout(), "single check");
    foreach (pairs[f])
    pi64_err_case(1, nsid, write, blocks, host_rng.range(0, blocks - 1), pairs[f],
                  64'h1 << host_rng.range(0, 63), pi64_any_layout(), "check order");
  end
  err_check_log($sformatf("ns %0d check errors", nsid));
  pi64_check_round();
endtask

task automatic test_pi64_check_errors();
  bring_up();
  create_pair(1, 32);
  pi64_lba = 0;
  pi64_namespace(1, 1 << 22, 1, 16, 1, 1, 0, 2, 16, 48'h0000_0000_F0F1);
  pi64_namespace(2, 1 << 22, 1, 32, 0, 2, 1, 2, 32, 48'h0000_FFFF_0001);
  pi64_namespace(3, 1 << 22, 1, 24, 1, 3, 1, 2, 8, 48'h0000_0000_00FF);
  pi64_namespace(4, 1 << 22, 1, 16, 0, 1, 0, 2, 40, 48'h00AA_5555_5555);
  for (int unsigned nsid = 1; nsid <= 4; nsid++) pi64_err_checks_ns(nsid);
endtask

// PI ACROSS BEATS
// The PI placed last in 16, 20, 24 and 28 bytes of metadata starts at dword
// 0, 1, 2 and 3 of a media beat. Placed first in 20 to 28 bytes of extended
// metadata, it moves by a dword from one host block to the next. The wrong
// guard bit lies in the first or the second beat of the PI in turn.
task automatic test_pi64_straddle();
  int unsigned spaces;
  bring_up();
  create_pair(1, 32);
  spaces = (NumNs < 4) ? NumNs : 4;
  pi64_lba = 0;
  for (int unsigned round = 0; round < 2; round++) begin
    for (int unsigned s = 0; s < spaces; s++) begin
      int unsigned ms;
      ms = 16 + 4 * s;
      if (round == 1 && s == 0) ms = 32;
      pi64_namespace(s + 1, 1 << 22, 1, ms, round == 1 || s[0], 1 + s % 2, round, 2, 8 * s,
                     48'hFFFF_FFFF_FFFF);
    end
    for (int unsigned nsid = 1; nsid <= spaces; nsid++) begin
      int unsigned blocks;
      blocks = ns_lba4k[nsid-1] ? 3 : 5;
      for (int unsigned write = 0; write < 2; write++)
      for (int unsigned bad = 0; bad < blocks; bad++)
      for (int unsigned half = 0; half < 2; half++)
      pi64_err_case(1, nsid, write, blocks, bad, 1,
                    64'h1 << (half ? host_rng.range(0, 31) : host_rng.range(32, 63)),
                    (half == 0) ? Pi64PrpPage : pi64_any_layout(), "straddle");
    end
    err_check_log($sformatf("straddle round %0d", round));
    pi64_check_round();
  end
endtask

// FORMAT LIMITS
// A Write with inserted PI and a checked Read on the namespace's format.
task automatic pi64_fmt_io(int unsigned nsid, string what);
  longint unsigned lba;
  longint unsigned tag;
  int unsigned     lbat;
  int unsigned     check;
  lba = pi64_claim(3);
  lbat = host_rng.range(0, 'hFFFE);
  tag = pi64_tag(nsid, pi64_random48(), (ns_pit[nsid-1] == 1) ? lba : pi64_random48());
  check = (ns_pit[nsid-1] != 0) ? (32'h7 << 26) | Pi64Stc : 0;
  pi64_run(1, pln_pkg::OPC_NVM_WRITE, nsid, lba, 3, Pi64Pract | check, tag, lbat, 'hFFFF,
           pi64_any_layout(), Pi64Success, {what, " write"});
  if (ns_pit[nsid-1] != 0) pi64_calls::check_media_pi(nsid, lba, 3, tag, lbat, 0);
  pi64_run(1, pln_pkg::OPC_NVM_READ, nsid, lba, 3, check, tag, lbat, 'hFFFF, pi64_any_layout(),
           Pi64Success, {what, " read"});
endtask

// One FMT write that the table takes or ignores. A taken format is given to
// the testbench and the model as well, and either way a command then runs.
task automatic pi64_fmt_try(int unsigned nsid, int unsigned ms, int unsigned pit,
                            int unsigned pif, int unsigned sts, bit taken, string what,
                            input bit lba4k = 1);
  int unsigned n;
  int unsigned old;
  int unsigned written;
  int unsigned expected;
  int unsigned seen;
  n = nsid - 1;
  old = ns_fmt[n];
  written = (sts << 24) | (pif << 20) | (pit << 17) | (1 << 16) | (ms << 8) | (lba4k << 1) | 1;
  expected = taken ? written & Pi64FmtFields : old;
  what = $sformatf("%s: ns %0d FMT %h", what, nsid, written);
  if (pm_ns_fmt_readback(old, written) != expected)
    tb_fail($sformatf("%s: the model reads back %h, the case needs %h", what,
                      pm_ns_fmt_readback(old, written), expected));
  fw_write('h108 + 16 * n, written);
  fw_read('h108 + 16 * n, seen);
  if (seen != expected) tb_fail($sformatf("%s reads %h, expected %h", what, seen, expected));
  if (taken) pi64_namespace(nsid, ns_nsze[n], lba4k, ms, 1, pit, 0, pif, sts, pi64_lbstm[n]);
  pi64_fmt_io(nsid, what);
endtask

task automatic test_pi64_fmt_limits();
  int unsigned limits[4];
  int unsigned above [3];
  bring_up();
  create_pair(1, 32);
  pi64_lba = 0;
  pi64_namespace(1, 1 << 22, 1, 16, 1, 1, 0, 2, 16, 48'h0000_0001_FFFF);
  pi64_namespace(2, 1 << 22, 0, 8, 1, 1, 0, 0, 0, 0);
  pi64_fmt_io(1, "64-bit guard start");
  pi64_fmt_io(2, "16-bit guard start");

  // STS of the 64-bit guard, taken up to 48
  limits = '{0, 1, 47, 48};
  foreach (limits[i]) pi64_fmt_try(1, 16, 1, 2, limits[i], 1, "STS at the limit");
  above = '{49, 64, 127};
  foreach (above[i]) pi64_fmt_try(1, 24, 2, 2, above[i], 0, "STS above 48");
  pi64_fmt_try(1, 16, 0, 2, 49, 0, "STS above 48 without PI");

  // the 64-bit guard needs 4 KiB blocks, with or without PI
  pi64_fmt_try(1, 16, 1, 2, 0, 0, "64-bit guard on 512-byte blocks", 0);
  pi64_fmt_try(1, 64, 3, 2, 48, 0, "64-bit guard on 512-byte blocks, 64 bytes", 0);
  pi64_fmt_try(1, 16, 0, 2, 16, 0, "64-bit guard without PI on 512-byte blocks", 0);
  pi64_fmt_try(2, 16, 1, 2, 8, 0, "16-bit guard to a 64-bit guard on 512-byte blocks", 0);
  pi64_fmt_try(2, 16, 1, 0, 0, 1, "16-bit guard on 512-byte blocks", 0);

  // the 16-bit guard keeps STS 0
  pi64_fmt_try(2, 16, 1, 0, 1, 0, "16-bit guard with STS 1", 0);
  pi64_fmt_try(2, 16, 1, 0, 8, 0, "16-bit guard with STS 8");
  pi64_fmt_try(2, 16, 0, 0, 8, 0, "16-bit guard without PI, STS 8", 0);
  pi64_fmt_try(2, 16, 2, 0, 0, 1, "16-bit guard with STS 0", 0);

  // reserved guard formats
  pi64_fmt_try(1, 16, 1, 1, 0, 0, "PIF 01b");
  pi64_fmt_try(1, 16, 1, 3, 0, 0, "PIF 11b");
  pi64_fmt_try(1, 16, 0, 3, 16, 0, "PIF 11b without PI");

  // metadata below the PI size
  pi64_fmt_try(1, 8, 1, 2, 0, 0, "64-bit guard with 8 bytes");
  pi64_fmt_try(1, 12, 3, 2, 16, 0, "64-bit guard with 12 bytes");
  pi64_fmt_try(1, 16, 3, 2, 16, 1, "64-bit guard with 16 bytes");
  pi64_fmt_try(1, 8, 0, 2, 16, 1, "64-bit guard fields without PI on 8 bytes");
  pi64_fmt_try(1, 16, 1, 2, 32, 1, "64-bit guard back to PI");

  // the metadata size rules of the 16-bit guard
  pi64_fmt_try(2, 4, 0, 0, 0, 0, "MS 4", 0);
  pi64_fmt_try(2, 6, 0, 0, 0, 0, "MS 6", 0);
  pi64_fmt_try(2, 68, 0, 0, 0, 0, "MS 68", 0);
  pi64_fmt_try(2, 0, 1, 0, 0, 0, "PI on MS 0", 0);
  pi64_fmt_try(2, 64, 1, 0, 0, 1, "MS 64", 0);
  pi64_fmt_try(2, 0, 0, 0, 0, 1, "MS 0", 0);
  pi64_fmt_try(2, 8, 1, 0, 0, 1, "16-bit guard on 8 bytes", 0);
  pi64_check_round();
endtask

// NAMESPACE REGISTERS
longint unsigned pi64_reg_nsze[NumNs];
int unsigned pi64_reg_fmt[NumNs];
longint unsigned pi64_reg_lbstm[NumNs];

function automatic int unsigned pi64_reg_addr(int unsigned n, int unsigned which);
  if (which < 3) return 'h100 + 16 * n + 4 * which;
  return MbNsLbstm + 8 * n + 4 * (which - 3);
endfunction

function automatic int unsigned pi64_reg_value(int unsigned n, int unsigned which);
  case (which)
    0: return pi64_reg_nsze[n][31:0];
    1: return pi64_reg_nsze[n][63:32];
    2: return pi64_reg_fmt[n];
    3: return pi64_reg_lbstm[n][31:0];
    default: return pi64_reg_lbstm[n][47:32];
  endcase
endfunction

// Every namespace register must hold its own value, and the spare dwords
// and the offset after the last LBSTM read 0.
task automatic pi64_reg_sweep(string what);
  int unsigned seen;
  for (int unsigned n = 0; n < NumNs; n++) begin
    for (int unsigned which = 0; which < 5; which++) begin
      fw_read(pi64_reg_addr(n, which), seen);
      if (seen != pi64_reg_value(n, which))
        tb_fail($sformatf("%s: ns %0d register %h reads %h, expected %h", what, n,
                          pi64_reg_addr(n, which), seen, pi64_reg_value(n, which)));
    end
    fw_read('h10C + 16 * n, seen);
    if (seen != 0) tb_fail($sformatf("%s: spare dword %h reads %h", what, 'h10C + 16 * n, seen));
  end
  for (int unsigned n = NumNs; n <= 16; n++) begin
    for (int unsigned half = 0; half < 2; half++) begin
      fw_read(MbNsLbstm + 8 * n + 4 * half, seen);
      if (seen != 0)
        tb_fail($sformatf("%s: offset %h reads %h", what, MbNsLbstm + 8 * n + 4 * half, seen));
    end
  end
endtask

task automatic test_pi64_lbstm_regs();
  bring_up();
  fw_lock();
  pi64_reg_sweep("after reset");

  // a valid format with junk in the bits that are not listed
  for (int unsigned n = 0; n < NumNs; n++) begin
    int unsigned pif;
    int unsigned sts;
    int unsigned ms;
    int unsigned written;
    pif = n[0] ? 2 : 0;
    sts = (pif == 2) ? host_rng.range(0, 48) : 0;
    ms = 4 * host_rng.range((pif == 2) ? 4 : 2, 16);
    written = (sts << 24) | (pif << 20) | (host_rng.range(0, 15) << 16) | (ms << 8) |
        host_rng.range(0, 3) | ((pif == 2) ? 2 : 0);
    written |= host_rng.next32() & ~Pi64FmtFields;
    pi64_reg_fmt[n] = written & Pi64FmtFields;
    if (pm_ns_fmt_readback(0, written) != pi64_reg_fmt[n])
      tb_fail($sformatf("ns %0d: the model reads FMT %h back as %h", n, written,
                        pm_ns_fmt_readback(0, written)));
    pi64_reg_nsze[n] = host_rng.next64();
    fw_write('h100 + 16 * n, pi64_reg_nsze[n][31:0]);
    fw_write('h104 + 16 * n, pi64_reg_nsze[n][63:32]);
    fw_write('h108 + 16 * n, written);
    fw_write('h10C + 16 * n, 32'hFFFF_FFFF);
  end
  for (int unsigned n = NumNs; n <= 16; n++) begin
    fw_write(MbNsLbstm + 8 * n, 32'hFFFF_FFFF);
    fw_write(MbNsLbstm + 8 * n + 4, 32'hFFFF_FFFF);
  end
  pi64_reg_sweep("after the formats");

  // each LBSTM half alone, then every register is read again
  for (int unsigned n = 0; n < NumNs; n++) begin
    longint unsigned value;
    value = host_rng.next64();
    fw_write(MbNsLbstm + 8 * n, value[31:0]);
    pi64_reg_lbstm[n][31:0] = value[31:0];
    pi64_reg_sweep($sformatf("after LBSTM low of ns %0d", n));
    fw_write(MbNsLbstm + 8 * n + 4, value[63:32] | 32'hFFFF_0000);
    pi64_reg_lbstm[n][47:32] = value[47:32];
    pi64_reg_sweep($sformatf("after LBSTM high of ns %0d", n));
  end
  for (int unsigned n = 0; n < NumNs; n++) begin
    fw_write(MbNsLbstm + 8 * n + 4, 32'hFFFF_FFFF);
    pi64_reg_lbstm[n][47:32] = 16'hFFFF;
    fw_write(MbNsLbstm + 8 * n, 0);
    pi64_reg_lbstm[n][31:0] = 0;
  end
  pi64_reg_sweep("after all ones in LBSTM high");
  fw_unlock();
endtask

// WRITE ZEROES WITH GENERATED PI
// The media PI of Write Zeroes is checked here by its CRC-64 and tags, and
// then by the controller on a Read against the model.
task automatic pi64_wz_ns(int unsigned nsid);
  int unsigned     n;
  int unsigned     r;
  int unsigned     blocks;
  longint unsigned lba;
  longint unsigned stag;
  longint unsigned tag;
  int unsigned     lbat;
  int unsigned     check;
  string           where;
  n = nsid - 1;
  r = pi64_ref_bits(nsid);
  check = (32'h7 << 26) | Pi64Stc;
  blocks = ns_lba4k[n] ? host_rng.range(1, 3) : host_rng.range(2, 8);
  lba = pi64_claim(blocks);
  stag = pi64_random48() | 1;
  tag = pi64_tag(nsid, stag, (ns_pit[n] == 1) ? lba : pi64_random48());
  lbat = host_rng.range(0, 'hFFFE);
  where = $sformatf("ns %0d (%0d+%0d first %0d type %0d STS %0d)", nsid, ns_data_bytes(nsid),
                    ns_ms[n], ns_pi_first[n], ns_pit[n], pi64_sts[n]);

  pi64_run(1, pln_pkg::OPC_NVM_WRITE_ZEROES, nsid, lba, blocks, Pi64Pract | check, tag, lbat, 0, 0,
           Pi64Success, {where, " write zeroes"});
  pi64_calls::check_media_pi(nsid, lba, blocks, tag, lbat, 1);
  pi64_run(1, pln_pkg::OPC_NVM_READ, nsid, lba, blocks, check, tag, lbat, 'hFFFF,
           pi64_any_layout(), Pi64Success, {where, " read with STC"});
  pi64_run(1, pln_pkg::OPC_NVM_READ, nsid, lba, blocks, 32'h7 << 26, tag, lbat, 'hFFFF,
           pi64_any_layout(), Pi64Success, {where, " read without STC"});
  if (ns_ms[n] == 16)
    pi64_run(1, pln_pkg::OPC_NVM_READ, nsid, lba, blocks, Pi64Pract | check, tag, lbat, 'hFFFF,
             pi64_any_layout(), Pi64Success, {where, " read with strip"});

  // each generated field is compared
  pi64_run(1, pln_pkg::OPC_NVM_READ, nsid, lba, blocks, check, tag, lbat ^ 'h0100, 'hFFFF,
           pi64_any_layout(), Pi64AppTag, {where, " read with another LBAT"});
  if (pi64_sts[n] != 0)
    pi64_run(1, pln_pkg::OPC_NVM_READ, nsid, lba, blocks, check, tag ^ (64'h1 << r), lbat, 'hFFFF,
             pi64_any_layout(), Pi64StorageTag, {where, " read with another storage tag"});
  if (ns_pit[n] == 2 && r != 0)
    pi64_run(1, pln_pkg::OPC_NVM_READ, nsid, lba, blocks, check,
             pi64_tag(nsid, stag, (tag & pi64_mask(r)) + 1), lbat, 'hFFFF, pi64_any_layout(),
             Pi64RefTag, {where, " read with the next reference tag"});

  // the reference tag wraps inside the Write Zeroes
  if (r != 0) begin
    if (ns_pit[n] == 1) begin
      lba = pi64_mask(r) - 1;
      tag = pi64_tag(nsid, stag, lba);
    end else begin
      lba = pi64_claim(5);
      tag = pi64_tag(nsid, stag, pi64_mask(r) - 1);
    end
    pi64_run(1, pln_pkg::OPC_NVM_WRITE_ZEROES, nsid, lba, 5, Pi64Pract | check, tag, lbat, 0, 0,
             Pi64Success, {where, " write zeroes across the tag wrap"});
    pi64_calls::check_media_pi(nsid, lba, 5, tag, lbat, 1);
    pi64_run(1, pln_pkg::OPC_NVM_READ, nsid, lba, 5, check, tag, lbat, 'hFFFF, pi64_any_layout(),
             Pi64Success, {where, " read across the tag wrap"});
  end
endtask

task automatic test_pi64_wz();
  int unsigned sizes[4];
  bring_up();
  create_pair(1, 32);
  sizes = '{0, 16, 32, 48};
  for (int unsigned round = 0; round < 2; round++) begin
    pi64_lba = 64;
    for (int unsigned s = 0; s < 4; s++) begin
      bit first;
      bit big;
      first = (s == 0 || s == 3) ^ round;
      big = s[0] ^ round;
      pi64_namespace(s + 1, 64'h2 << 48, 1, big ? 32 : 16, s[1] ^ round, 1 + s % 2, first, 2,
                     sizes[s], 48'hFFFF_0000_0001 | pi64_random48());
    end
    for (int unsigned nsid = 1; nsid <= 4; nsid++) pi64_wz_ns(nsid);
    pi64_check_round();
  end
endtask
