// INITIAL REFERENCE TAG LOCATION
localparam int unsigned Pi64LocLow = 'h0038;  // CDW14
localparam int unsigned Pi64LocHigh = 'h000C;  // CDW3 bits 15:0
localparam int unsigned Pi64LocNone = 'hFFFF;
localparam int unsigned Pi64WriteFault = 'h280;

// The newest error log entry must be this command's, with its SLBA and the
// location of the field that failed.
task automatic pi64_loc_log(int unsigned key, int unsigned nsid, longint unsigned slba,
                            int unsigned location, string what);
  int unsigned     count;
  int unsigned     entry [8];
  longint unsigned lba;
  fw_read(FwErrorCount, count);
  if (count != pm_err_log_count() || count == 0) begin
    tb_fail($sformatf("%s: ERROR_COUNT %0d, expected %0d", what, count, pm_err_log_count()));
    return;
  end
  for (int j = 0; j < 8; j++) fw_read(FwErrorLog + 64 * ((count - 1) % 16) + 4 * j, entry[j]);
  lba = {entry[5], entry[4]};
  if (entry[2] != ((cmds[key].cid << 16) | cmds[key].sqid) || entry[3][15:1] != cmds[key].status)
    tb_fail($sformatf("%s: newest error log entry holds SQ/CID %h status %04h, expected %h %04h",
                      what, entry[2], entry[3][15:1], (cmds[key].cid << 16) | cmds[key].sqid,
                      cmds[key].status));
  if (entry[3][31:16] != location)
    tb_fail($sformatf("%s: parameter error location %04h, expected %04h", what, entry[3][31:16],
                      location));
  if (entry[6] != nsid || lba != slba)
    tb_fail($sformatf("%s: error log NSID %0d LBA %h, expected %0d %h", what, entry[6], lba, nsid,
                      slba));
endtask

// One command whose tag field is the SLBA's with the bits of flip inverted,
// and with bits 47:32 cleared when high_zero is set. A location of
// Pi64LocNone means that decode passes it, and the command then runs on valid
// PI. CDW3 of a 16-bit guard command is all random bits.
task automatic pi64_loc_case(int unsigned nsid, int unsigned opcode, longint unsigned slba,
                             longint unsigned flip, int unsigned prchk, int unsigned location,
                             string what, input bit high_zero = 0);
  int unsigned     n;
  int unsigned     blocks;
  int unsigned     lbat;
  int unsigned     cdw12;
  int unsigned     key;
  longint unsigned tag;
  n = nsid - 1;
  blocks = host_rng.range(1, 3);
  lbat = host_rng.range(0, 'hFFFE);
  tag = pi64_tag(nsid, pi64_random48(), (ns_pit[n] == 1) ? slba : pi64_random48()) ^ flip;
  tag &= (pi64_pif[n] == 2 && !high_zero) ? pi64_mask(48) : pi64_mask(32);
  if (ns_pit[n] != 1 || !prchk[0]) location = Pi64LocNone;
  what = $sformatf("ns %0d (guard %0d STS %0d) opcode %02h SLBA %h tag %h PRCHK %0d: %s", nsid,
                   (pi64_pif[n] == 2) ? 64 : 16, pi64_sts[n], opcode, slba, tag, prchk, what);

  cdw12 = prchk << 26;
  if (opcode == pln_pkg::OPC_NVM_WRITE || opcode == pln_pkg::OPC_NVM_WRITE_ZEROES)
    cdw12 |= Pi64Pract;
  if (location == Pi64LocNone &&
      (opcode == pln_pkg::OPC_NVM_READ || opcode == pln_pkg::OPC_NVM_COMPARE))
    pi64_media_pi(nsid, slba, blocks, tag, lbat);
  pi64_prepare(opcode, nsid, slba, blocks, cdw12, tag, lbat, 'hFFFF, pi64_any_layout());
  if (location == Pi64LocNone && opcode == pln_pkg::OPC_NVM_COMPARE)
    pi64_calls::host_copy(nsid, slba, blocks, pi64_host_ms(nsid, 0));
  if (pi64_pif[n] != 2) pi64_sqe[3] = host_rng.next32();
  pi64_submit(1, key);
  pi64_expect(key, (location == Pi64LocNone) ? Pi64Success : Pi64InvalidPi, what);
  wait_cmd(key);
  if (location != Pi64LocNone) pi64_loc_log(key, nsid, slba, location, what);
endtask

function automatic longint unsigned pi64_bit(int unsigned low, int unsigned high);
  return 64'h1 << host_rng.range(low, high);
endfunction

// Every case on one Type 1 namespace, each with its own SLBA. Bits 47:32 of
// the SLBA are set, so a CDW3 of 0 differs there.
task automatic pi64_loc_ns(int unsigned nsid);
  int unsigned     n;
  int unsigned     r;
  int unsigned     low_ref;  // reference tag bits in CDW14
  int unsigned     opcodes [4];
  int unsigned     pick;
  longint unsigned slba;
  longint unsigned both;
  n = nsid - 1;
  r = pi64_ref_bits(nsid);
  low_ref = (r < 32) ? r : 32;
  opcodes = '{pln_pkg::OPC_NVM_READ, pln_pkg::OPC_NVM_WRITE, pln_pkg::OPC_NVM_COMPARE,
              pln_pkg::OPC_NVM_WRITE_ZEROES};
  pick = host_rng.range(0, 3);
  for (int unsigned round = 0; round < 4; round++) begin
    int unsigned opcode;
    opcode = opcodes[(pick+round)%4];

    // the tag of the SLBA, under PRCHK 001b and 111b
    slba = pi64_loc_slba(nsid);
    pi64_loc_case(nsid, opcode, slba, 0, round[0] ? 7 : 1, Pi64LocNone, "tag of the SLBA");

    // bits 31:0 of the reference tag
    if (low_ref != 0) begin
      pi64_loc_case(nsid, opcode, pi64_loc_slba(nsid), pi64_bit(0, low_ref - 1), 1, Pi64LocLow,
                    "reference tag bit in CDW14");
      pi64_loc_case(nsid, opcode, pi64_loc_slba(nsid), pi64_bit(0, low_ref - 1), 6, Pi64LocNone,
                    "reference tag bit in CDW14, PRCHK 110b");
    end
    if (low_ref != 0 && host_rng.chance(50))
      pi64_loc_case(nsid, opcode, pi64_loc_slba(nsid), pi64_mask(low_ref), 7, Pi64LocLow,
                    "every reference tag bit in CDW14");

    if (pi64_pif[n] != 2) continue;

    // bits 47:32 of the reference tag alone, and with bits 31:0
    if (r > 32) begin
      pi64_loc_case(nsid, opcode, pi64_loc_slba(nsid), pi64_bit(32, r - 1), 1, Pi64LocHigh,
                    "reference tag bit in CDW3");
      pi64_loc_case(nsid, opcode, pi64_loc_slba(nsid), pi64_bit(32, r - 1), 3, Pi64LocHigh,
                    "reference tag bit in CDW3, PRCHK 011b");
      both = pi64_bit(0, 31) | pi64_bit(32, r - 1);
      pi64_loc_case(nsid, opcode, pi64_loc_slba(nsid), both, 7, Pi64LocLow,
                    "reference tag bits in CDW14 and CDW3");
      pi64_loc_case(nsid, opcode, pi64_loc_slba(nsid), pi64_bit(32, r - 1), 6, Pi64LocNone,
                    "reference tag bit in CDW3, PRCHK 110b");
    end

    // CDW3 of 0 under an SLBA with bits 47:32 set
    slba = pi64_loc_slba(nsid);
    pi64_loc_case(nsid, opcode, slba, 0, 1,
                  (r > 32 && (slba & pi64_mask(r) & ~pi64_mask(32)) != 0) ? Pi64LocHigh :
                  Pi64LocNone, "CDW3 of 0", 1);

    // storage tag bits are never compared at decode
    if (r < 48) begin
      int unsigned low_stag;
      low_stag = (r > 32) ? r : 32;
      pi64_loc_case(nsid, opcode, pi64_loc_slba(nsid), pi64_bit(low_stag, 47), 1, Pi64LocNone,
                    "storage tag bit in CDW3");
      if (r > 32) begin
        both = pi64_bit(low_stag, 47) | pi64_bit(32, r - 1);
        pi64_loc_case(nsid, opcode, pi64_loc_slba(nsid), both, 1, Pi64LocHigh,
                      "storage and reference tag bits in CDW3");
      end
    end
    if (r < 32) begin
      pi64_loc_case(nsid, opcode, pi64_loc_slba(nsid), pi64_bit(r, 31), 1, Pi64LocNone,
                    "storage tag bit in CDW14");
      if (r != 0)
        pi64_loc_case(nsid, opcode, pi64_loc_slba(nsid), pi64_bit(r, 47) | pi64_bit(0, r - 1), 7,
                      Pi64LocLow, "storage tag bit and reference tag bit in CDW14");
    end
  end
endtask

// An SLBA with a bit of 47:32 set, clear of every other case's blocks.
function automatic longint unsigned pi64_loc_slba(int unsigned nsid);
  longint unsigned slba;
  slba = pi64_claim(4) | (64'h1 << host_rng.range(32, 47));
  if (host_rng.chance(50)) slba |= 64'h1 << host_rng.range(24, 31);
  return slba;
endfunction

task automatic test_pi64_ref_location();
  int unsigned sizes[2][3];
  bring_up();
  create_pair(1, 32);
  pi64_lba = 64;
  sizes = '{'{0, 8, 16}, '{32, 48, 4}};
  for (int unsigned round = 0; round < 2; round++) begin
    for (int unsigned s = 0; s < 3; s++)
      pi64_namespace(s + 1, 64'h2 << 48, 1, 16 + 8 * s[0], s[1] ^ round, 1, s[0] ^ round, 2,
                     sizes[round][s], pi64_random48());
    pi64_namespace(4, 64'h2 << 48, round, 8 + 8 * round, 1 - round, 1, round, 0, 0, 0);
    for (int unsigned nsid = 1; nsid <= 4; nsid++) pi64_loc_ns(nsid);
    err_check_log($sformatf("reference tag location round %0d", round));
    pi64_check_round();
  end

  // a Type 2 namespace has no decode check of its tag
  pi64_namespace(1, 64'h2 << 48, 1, 16, 1, 2, 0, 2, 0, 0);
  pi64_loc_case(1, pln_pkg::OPC_NVM_READ, pi64_loc_slba(1), pi64_bit(32, 47), 7, Pi64LocNone,
                "Type 2 with a tag bit in CDW3");
  pi64_loc_case(1, pln_pkg::OPC_NVM_READ, pi64_loc_slba(1), pi64_bit(0, 31), 7, Pi64LocNone,
                "Type 2 with a tag bit in CDW14");
  pi64_check_round();
endtask

// WRITE FAULT AND CHECK ERROR IN ONE WRITE
// The media of a Write's blocks before it runs, blocks before upto written
// and the failing block flagged last on be_wr. With kept set the failing
// block and the later ones must hold what they held.
task automatic pi64_wf_media(int unsigned nsid, longint unsigned slba, int unsigned blocks,
                             int unsigned flagged, int unsigned upto, bit kept, string what);
  int unsigned     n;
  int unsigned     bytes;
  int unsigned     wrong;
  longint unsigned wkey;
  n = nsid - 1;
  bytes = ns_data_bytes(nsid) + ns_ms[n];
  wkey = walk_wr_key(n, slba);
  if (!walk_wr_tag.exists(wkey)) tb_fail($sformatf("%s: no backend write at LBA %0d", what, slba));
  else if (walk_wr_flag[walk_wr_tag[wkey]] != flagged ||
           walk_wr_blocks[walk_wr_tag[wkey]] != flagged + 1)
    tb_fail($sformatf("%s: %0d blocks on be_wr with block %0d flagged, expected %0d with %0d",
                      what, walk_wr_blocks[walk_wr_tag[wkey]], walk_wr_flag[walk_wr_tag[wkey]],
                      flagged + 1, flagged));
  wrong = 0;
  for (int unsigned i = 0; i < blocks; i++) begin
    if (i >= upto && !kept) break;
    for (int unsigned b = 0; b < bytes; b += 4) begin
      int unsigned data;
      data = u_be.media_read32(n, slba + i, b);
      for (int k = 0; k < 4; k++) begin
        bit [7:0] want;
        if (i < upto) want = u_mem.read8(pi64_calls::host_addr(nsid, i, b + k, ns_ms[n]));
        else want = pi64_err_saved[i][b+k];
        if (data[8*k+:8] != want) wrong++;
      end
    end
  end
  if (wrong != 0)
    tb_fail($sformatf("%s: %0d media bytes differ, %0d blocks written%s", what, wrong, upto,
                      kept ? " and the rest kept" : ""));
endtask

// A Write whose block bad fails the checks of faults while the media has a
// write fault at block fault (-1 for none). The backend only reports a fault
// at a block that it wrote, so the first of the two in LBA order decides.
task automatic pi64_wf_case(int unsigned nsid, int unsigned blocks, int unsigned bad,
                            int unsigned faults, int fault, string what);
  int unsigned     n;
  longint unsigned lba;
  longint unsigned tag;
  int unsigned     lbat;
  int unsigned     key;
  int unsigned     status;
  int unsigned     decide;
  bit              write_fault;
  bit [63:0]       guard;
  int unsigned     app;
  longint unsigned space;
  n = nsid - 1;
  lba = pi64_claim(blocks);
  lbat = host_rng.range(0, 'hFFFE);
  tag = pi64_tag(nsid, pi64_random48() | 1, (ns_pit[n] == 1) ? lba : pi64_random48());
  pi64_err_fields(nsid, faults, lbat,
                  64'h1 << host_rng.range(0, (pi64_pif[n] == 2) ? 63 : 15), guard, app, space);
  write_fault = fault >= 0 && fault < bad;
  status = write_fault ? Pi64WriteFault : pi64_err_status(faults);
  decide = write_fault ? fault : bad;
  what = $sformatf("%s: ns %0d write of %0d blocks, block %0d faults %b, write fault at %0d", what,
                   nsid, blocks, bad, faults, fault);

  media_fill(nsid, lba, blocks);
  for (int unsigned i = 0; i < blocks; i++)
  for (int unsigned b = 0; b < ns_data_bytes(nsid) + ns_ms[n]; b += 4) begin
    int unsigned data;
    data = u_be.media_read32(n, lba + i, b);
    for (int k = 0; k < 4; k++) pi64_err_saved[i][b+k] = data[8*k+:8];
  end
  pi64_prepare(pln_pkg::OPC_NVM_WRITE, nsid, lba, blocks, (32'h7 << 26) | Pi64Stc, tag, lbat,
               'hFFFF, pi64_any_layout());
  pi64_host_pi(nsid, blocks, tag, lbat, bad, guard, app, space);
  if (fault >= 0) media_error(nsid, lba + fault, 2);
  pi64_submit(1, key);
  pi64_err_expect(key, nsid, lba, decide, status, what);
  pi64_wf_media(nsid, lba, blocks, bad, decide, !write_fault, what);
  if (fault >= 0) media_error(nsid, lba + fault, 0);
endtask

task automatic pi64_wf_ns(int unsigned nsid);
  int unsigned blocks;
  int unsigned checks;
  blocks = ns_lba4k[nsid-1] ? 4 : 6;
  checks = (pi64_pif[nsid-1] == 2) ? 4 : 3;
  for (int unsigned bad = 1; bad < blocks; bad += blocks - 2) begin
    for (int unsigned check = 0; check < checks; check++) begin
      int unsigned faults;
      faults = 1 << check;
      pi64_wf_case(nsid, blocks, bad, faults, bad, "fault at the failing block");
      pi64_wf_case(nsid, blocks, bad, faults, host_rng.range(0, bad - 1),
                   "fault before the failing block");
    end
    pi64_wf_case(nsid, blocks, bad, 4'b0011, bad - 1, "fault just before two failing checks");
    if (bad + 1 < blocks)
      pi64_wf_case(nsid, blocks, bad, 1 << host_rng.range(0, checks - 1), bad + 1,
                   "fault after the failing block");
  end
  err_check_log($sformatf("ns %0d write faults", nsid));
endtask

task automatic test_pi64_write_fault();
  bring_up();
  create_pair(1, 32);
  pi64_lba = 0;
  pi64_namespace(1, 1 << 22, 1, 16, 1, 1, 0, 2, 16, 48'h0000_0000_F0F1);
  pi64_namespace(2, 1 << 22, 1, 32, 0, 2, 1, 2, 40, 48'h00FF_0000_0001);
  pi64_namespace(3, 1 << 22, 0, 8, 1, 1, 1, 0, 0, 0);
  pi64_namespace(4, 1 << 22, 1, 16, 0, 3, 0, 0, 0, 0);
  for (int unsigned nsid = 1; nsid <= 4; nsid++) begin
    pi64_wf_ns(nsid);
    pi64_check_round();
  end
endtask

// PI ACTIONS OF BOTH GUARD FORMATS
// Each guard format, type and PI position with an insert, a strip, an
// overwrite, check and pass, and plain pass, every PRCHK value with STC, and
// each check error. Namespace 1 holds exactly the PI and namespace 2 eight
// bytes more.
task automatic pi64_modes_ns(int unsigned nsid);
  int unsigned     n;
  int unsigned     r;
  int unsigned     blocks;
  int unsigned     lbat;
  int unsigned     check;
  int unsigned     checks;
  longint unsigned lba;
  longint unsigned tag;
  string           where;
  n = nsid - 1;
  r = pi64_ref_bits(nsid);
  check = (32'h7 << 26) | Pi64Stc;
  blocks = ns_lba4k[n] ? host_rng.range(1, 2) : host_rng.range(1, 6);
  lba = pi64_claim(blocks);
  tag = pi64_tag(nsid, pi64_random48(), (ns_pit[n] == 1) ? lba : pi64_random48());
  lbat = host_rng.range(0, 'hFFFE);
  where = $sformatf("ns %0d (guard %0d type %0d first %0d MS %0d STS %0d)", nsid,
                    (pi64_pif[n] == 2) ? 64 : 16, ns_pit[n], ns_pi_first[n], ns_ms[n],
                    pi64_sts[n]);

  // insert or overwrite, strip or check and pass, check and pass, plain pass
  pi64_run(1, pln_pkg::OPC_NVM_WRITE, nsid, lba, blocks, Pi64Pract | check, tag, lbat, 'hFFFF,
           pi64_any_layout(), Pi64Success, {where, " write PRACT 1"});
  pi64_calls::check_media_pi(nsid, lba, blocks, tag, lbat, 0);
  pi64_run(1, pln_pkg::OPC_NVM_READ, nsid, lba, blocks, Pi64Pract | check, tag, lbat, 'hFFFF,
           pi64_any_layout(), Pi64Success, {where, " read PRACT 1"});
  pi64_run(1, pln_pkg::OPC_NVM_READ, nsid, lba, blocks, check, tag, lbat, 'hFFFF,
           pi64_any_layout(), Pi64Success, {where, " read PRACT 0"});
  pi64_run(1, pln_pkg::OPC_NVM_COMPARE, nsid, lba, blocks, check, tag, lbat, 'hFFFF,
           pi64_any_layout(), Pi64Success, {where, " compare PRACT 0"}, 0, 1);
  pi64_run(1, pln_pkg::OPC_NVM_READ, nsid, lba, blocks, 0, tag ^ 64'h1, lbat ^ 1, 'hFFFF,
           pi64_any_layout(), Pi64Success, {where, " read PRCHK 0 with other tags"});
  lba = pi64_claim(blocks);
  pi64_run(1, pln_pkg::OPC_NVM_WRITE, nsid, lba, blocks, 0, tag, lbat, 'hFFFF, pi64_any_layout(),
           Pi64Success, {where, " write PRCHK 0 of random PI"});

  // each PRCHK value with STC
  if (pi64_pif[n] == 2) begin
    lba = pi64_claim(blocks);
    tag = pi64_tag(nsid, pi64_random48(), (ns_pit[n] == 1) ? lba : pi64_random48());
    pi64_media_pi(nsid, lba, blocks, tag, lbat);
    for (int unsigned prchk = 0; prchk < 8; prchk++)
      pi64_run(1, pln_pkg::OPC_NVM_READ, nsid, lba, blocks, (prchk << 26) | Pi64Stc, tag, lbat,
               'hFFFF, pi64_any_layout(), Pi64Success,
               $sformatf("%s read PRCHK %0d with STC", where, prchk));
  end

  // each check error in block 1 of a Read
  checks = (pi64_pif[n] == 2 && pi64_sts[n] != 0) ? 4 : 3;
  for (int unsigned kind = 0; kind < checks; kind++) begin
    bit [63:0]       guard;
    int unsigned     app;
    longint unsigned space;
    if (kind == Pi64ErrRef && r == 0) continue;
    lba = pi64_claim(2);
    tag = pi64_tag(nsid, pi64_random48() | 1, (ns_pit[n] == 1) ? lba : pi64_random48());
    pi64_err_fields(nsid, 1 << kind, lbat,
                    64'h1 << host_rng.range(0, (pi64_pif[n] == 2) ? 63 : 15), guard, app, space);
    pi64_media_pi(nsid, lba, 2, tag, lbat, 1, guard, app, space);
    pi64_run(1, pln_pkg::OPC_NVM_READ, nsid, lba, 2, check, tag, lbat, 'hFFFF, pi64_any_layout(),
             pi64_err_status(1 << kind), $sformatf("%s read with check error %0d", where, kind));
  end
endtask

task automatic test_pi64_modes();
  int unsigned sizes[4];
  int unsigned combo;
  bring_up();
  create_pair(1, 32);
  pi64_lba = 0;
  sizes = '{0, 8, 40, 48};
  combo = 0;
  for (int unsigned pif = 0; pif <= 2; pif += 2) begin
    for (int unsigned pit = 1; pit <= 3; pit++) begin
      for (int unsigned first = 0; first < 2; first++) begin
        int unsigned pi_size;
        int unsigned sts;
        bit          lba4k;
        pi_size = (pif == 2) ? 16 : 8;
        sts = (pif == 2) ? sizes[combo%4] : 0;
        lba4k = (pif == 2) || combo[0];
        for (int unsigned nsid = 1; nsid <= 2; nsid++)
          pi64_namespace(nsid, 1 << 22, lba4k, pi_size + 8 * (nsid - 1), (first ^ nsid) & 1, pit,
                         first, pif, sts, 48'hFFFF_FFFF_FFFF);
        pi64_modes_ns(1);
        pi64_modes_ns(2);
        pi64_check_round();
        combo++;
      end
    end
  end
endtask
