// DATASET MANAGEMENT
localparam int unsigned DsmStInvalidField = 'h4002;
localparam int unsigned DsmStDataXfer = 'h0004;
localparam int unsigned DsmStInvalidNs = 'h400B;
localparam int unsigned DsmStPrpOffset = 'h4013;
localparam int unsigned DsmStLbaRange = 'h4080;
localparam int unsigned DsmStSglType = 'h4011;

localparam int unsigned DsmLocFuse = 'h0001;
localparam int unsigned DsmLocNsid = 'h0004;
localparam int unsigned DsmLocPsdt = 'h0601;
localparam int unsigned DsmLocPrp1 = 'h0018;
localparam int unsigned DsmLocNone = 'hFFFF;

localparam int unsigned DsmFuse = 1 << 8;
localparam int unsigned DsmPsdtBad = 3 << 14;

// namespaces of every test but dsm_pi_read
localparam int unsigned DsmNsBig = 1;  // 512-byte blocks, 2^32 of them
localparam int unsigned DsmNsSmall = 2;  // 512-byte blocks, NSZE 1,000
localparam int unsigned DsmNsOff = 3;  // inactive
localparam int unsigned DsmNsPi = 4;  // 4 KiB blocks, Type 1, 8 bytes of extended metadata

longint unsigned dsm_next_lba;  // next unused LBA of DsmNsBig
int unsigned dsm_key_last;  // key of the last dsm_run

task automatic dsm_bring_up();
  bring_up();
  set_namespace(DsmNsBig, 64'h1_0000_0000, 0, 0, 0, 0, 0);
  set_namespace(DsmNsSmall, 1000, 0, 0, 0, 0, 0);
  set_namespace(DsmNsOff, 4096, 0, 0, 0, 0, 0, 0);
  set_namespace(DsmNsPi, 8192, 1, 8, 1, 1, 0);
  create_pair(1, 16);
  create_pair(2, 16);
  sgl_cross_pages = 0;
  sgl_arena_next = 0;
  dsm_next_lba = 64;
endtask

function automatic longint unsigned dsm_claim(int unsigned blocks);
  longint unsigned lba;
  lba = dsm_next_lba;
  dsm_next_lba += blocks + 8;
  return lba;
endfunction

function automatic int unsigned dsm_random_attrs();
  return DsmAd | (host_rng.chance(50) ? DsmIdr : 0) | (host_rng.chance(50) ? DsmIdw : 0);
endfunction

// One command already placed, run alone and checked on the backend port. A
// Deallocate that succeeds frees its ranges for the read back.
task automatic dsm_run(int unsigned sqid, int unsigned nsid, int unsigned attrs,
                       int unsigned status, int unsigned frame, string what,
                       input int unsigned cdw0_extra = 0);
  int unsigned key;
  dsm_mark();
  dsm_submit(sqid, nsid, key, attrs, cdw0_extra);
  dsm_key_last = key;
  dsm_expect(key, status, what);
  if (frame == DsmFrameNone) dsm_check_untouched(what);
  else dsm_check_frame(frame, nsid, what);
  if (status == StSuccess && (attrs & DsmAd) != 0) dsm_forget_list(nsid);
endtask

// Reads blocks back in pieces of up to 64 and checks them against the fill
// and the deallocations so far.
task automatic dsm_read_all(int unsigned sqid, int unsigned nsid, longint unsigned slba,
                            longint unsigned blocks, string what);
  int unsigned key;
  for (longint unsigned done = 0; done < blocks; done += 64) begin
    int unsigned count;
    count = (blocks - done > 64) ? 64 : blocks - done;
    dsm_read(sqid, nsid, slba + done, count, key);
    dsm_check_read(key, nsid, slba + done, count, 0, $sformatf("%s, read of LBA %0d", what,
                                                                 slba + done));
  end
endtask

// AD CLEAR
// Success at once, with the list neither read nor checked: no descriptor, no
// read of its pages, even with a range past NSZE, a list that answers with
// SLVERR or a list through an SGL.
task automatic test_dsm_ad_clear();
  longint unsigned lba;
  string           what;
  dsm_bring_up();
  lba = dsm_claim(64);
  dsm_fill(DsmNsBig, lba, 64);
  dsm_fill(DsmNsPi, 0, 8);

  for (int unsigned round = 0; round < 6; round++) begin
    int unsigned attrs;
    attrs = (host_rng.chance(50) ? DsmIdr : 0) | (host_rng.chance(50) ? DsmIdw : 0);
    dsm_clear();
    void'(dsm_add_run(lba, 16, 3));
    case (round)
      0: what = "AD clear, one page";
      1: begin
        dsm_add(ns_nsze[DsmNsBig-1] - 2, 8);
        what = "AD clear, a range past NSZE";
      end
      2: begin
        dsm_add(64'hFFFF_FFFF_FFFF_FFF0, 32);
        what = "AD clear, a range that carries out";
      end
      3: what = "AD clear, the list answers with SLVERR";
      4: what = "AD clear, 256 ranges across PRP2";
      default: what = "AD clear, an SGL";
    endcase
    if (round == 4) while (dsm_ranges.size() < 256) dsm_add(lba + host_rng.range(0, 60), 2);
    if (round == 5) dsm_plan_sgl(4, 2, -1, dsm_ranges.size() - 1);
    if (round == 5) dsm_place_sgl();
    else dsm_place_prp((round == 4) ? 3072 : 'hFFFF_FFFF);
    if (round == 3) err_window({dsm_addr[32][63:4], 4'h0}, 16, 1);
    dsm_run(1 + round % 2, DsmNsBig, attrs, StSuccess, DsmFrameNone, what);
    if (round == 3) err_window({dsm_addr[32][63:4], 4'h0}, 16, 0);
  end

  // a namespace with PI, and NR 0
  dsm_clear();
  dsm_add(0, 8);
  dsm_place_prp();
  dsm_run(1, DsmNsPi, DsmIdr, StSuccess, DsmFrameNone, "AD clear on a Type 1 namespace");

  dsm_read_all(1, DsmNsBig, lba, 64, "after AD clear");
  dsm_read_all(2, DsmNsPi, 0, 8, "after AD clear");
  wait_idle();
endtask

// AD SET, 1 TO 256 RANGES
// Disjoint runs over filled blocks, with gaps that must keep their data, and
// a list that holds more ranges than NR names.
task automatic test_dsm_ranges();
  int unsigned counts[5];
  dsm_bring_up();
  counts = '{1, 2, 255, 256, 40};
  foreach (counts[c]) begin
    longint unsigned lba;
    longint unsigned span;
    int unsigned     nsid;
    string           what;
    nsid = (c == 1) ? DsmNsPi : DsmNsBig;
    lba  = (nsid == DsmNsPi) ? 100 : dsm_claim(counts[c] * 5);
    dsm_clear();
    span = dsm_add_run(lba, counts[c], (nsid == DsmNsPi) ? 4 : 3) - lba + 2;
    dsm_fill(nsid, lba, span);
    what = $sformatf("%0d ranges", counts[c]);
    if (c == 4) begin
      // only the first 25 are named
      dsm_place_prp('hFFFF_FFFF, 24);
      what = "NR 24 of a list of 40";
    end else dsm_place_prp();
    dsm_run(1 + c % 2, nsid, dsm_random_attrs(), StSuccess, DsmFrameWhole, what);
    dsm_read_all(2 - c % 2, nsid, lba, span, what);
  end
  wait_idle();
endtask

// PRP1 AND PRP2
// Lists that start late in their page and run into the PRP2 page.
task automatic test_dsm_prp_cross();
  int unsigned counts[4];
  int unsigned offsets[4];
  dsm_bring_up();
  counts  = '{1, 64, 256, 200};
  offsets = '{4088, 3584, 4, 1028};
  foreach (counts[c]) begin
    longint unsigned lba;
    longint unsigned span;
    dsm_clear();
    lba  = dsm_claim(counts[c] * 4);
    span = dsm_add_run(lba, counts[c], 2) - lba;
    dsm_fill(DsmNsBig, lba, span);
    dsm_place_prp(offsets[c]);
    if (dsm_dptr[1] == 0) tb_fail($sformatf("list of %0d ranges at offset %0d has no PRP2",
                                            counts[c], offsets[c]));
    dsm_run(1, DsmNsBig, DsmAd, StSuccess, DsmFrameWhole,
            $sformatf("%0d ranges from page offset %0d", counts[c], offsets[c]));
    dsm_read_all(2, DsmNsBig, lba, span, $sformatf("list at offset %0d", offsets[c]));
  end
  wait_idle();
endtask

// SGL
// The list cut at random bytes into data blocks of any address, in one last
// segment, in chained segments across 4 KiB boundaries and in SGL1 alone. A
// Bit Bucket is a type error as in a Write, found before any of the list is
// read when it is SGL1, and after some of it otherwise.
task automatic test_dsm_sgl();
  dsm_bring_up();
  for (int unsigned round = 0; round < 8; round++) begin
    longint unsigned lba;
    longint unsigned span;
    int unsigned     count;
    int unsigned     pieces;
    int unsigned     per_segment;
    string           what;
    count = (round == 3) ? 256 : host_rng.range(2, 40);
    dsm_clear();
    lba  = dsm_claim(count * 5);
    span = dsm_add_run(lba, count, 3) - lba;
    dsm_fill(DsmNsBig, lba, span);
    sgl_cross_pages = round == 2 || round == 3;
    case (round)
      0: begin
        pieces = 1;
        per_segment = 0;
        what = "SGL1 a data block";
      end
      1: begin
        pieces = host_rng.range(2, 8);
        per_segment = 100;
        what = "one last segment";
      end
      2, 3: begin
        pieces = host_rng.range(5, 12);
        per_segment = host_rng.range(1, 3);
        what = "segments across 4 KiB boundaries";
      end
      4: begin
        pieces = 8 * count;
        per_segment = 7;
        what = "data blocks of a few bytes";
      end
      7: begin
        pieces = 1;
        per_segment = 0;
        what = "SGL1 a bit bucket";
      end
      default: begin
        pieces = host_rng.range(3, 6);
        per_segment = 2;
        what = "a range in a bit bucket";
      end
    endcase
    what = $sformatf("%s, %0d ranges", what, count);
    if (round == 7) begin
      dsm_plan_sgl(1, 0);
      sgl_pieces[0].kind = SglBitBucket;
      sgl_pieces[0].addr = 0;
    end else if (round >= 5) dsm_plan_sgl(pieces, per_segment, (round == 5) ?
                                          host_rng.range(1, count - 1) : count - 1);
    else dsm_plan_sgl(pieces, per_segment);
    dsm_place_sgl();
    if (round < 5)
      dsm_run(1 + round % 2, DsmNsBig, dsm_random_attrs(), StSuccess, DsmFrameWhole, what);
    else begin
      dsm_run(1 + round % 2, DsmNsBig, dsm_random_attrs(), DsmStSglType,
              (round == 7) ? DsmFrameListErr : DsmFrameFlagged, what);
      dsm_check_log(dsm_key_last, DsmNsBig, DsmLocNone, what);
    end
    dsm_read_all(2 - round % 2, DsmNsBig, lba, span, what);
  end
  wait_idle();
  err_check_log("after the SGL lists");
endtask

// FIELD CHECKS, PLAN REVIEW CASE D1
// Each failed check completes at once with its status and location, reads no
// list and deallocates nothing. With PRP1 one to three bytes past a dword
// the aligned beat below it holds another range over filled blocks, so a
// list read from the cleared address would deallocate blocks 1 to 4.
task automatic dsm_decoy(int unsigned shift);
  longint unsigned aligned;
  bit        [7:0] bytes[20];
  aligned = dsm_addr[0] - shift;
  foreach (bytes[b]) bytes[b] = 0;
  bytes[0] = host_rng.next32();
  bytes[4] = 4;
  bytes[8] = 1;
  // read from PRP1 the same bytes name 2^24, 2^16 or 2^8 blocks from LBA 0
  for (int unsigned b = 0; b < 16 + shift; b++) dsm_calls::host_byte(aligned + b, bytes[b]);
endtask

task automatic test_dsm_field_checks();
  int unsigned      bad_ns   [3];
  dsm_bring_up();
  dsm_fill(DsmNsBig, 0, 16);
  bad_ns = '{0, NumNs + 1, 'hFFFF_FFFF};

  // PRP1 not dword aligned, AD set and clear
  for (int unsigned shift = 1; shift <= 3; shift++) begin
    for (int unsigned ad = 0; ad < 2; ad++) begin
      string what;
      what = $sformatf("PRP1 offset %0d, AD %0d", shift, 1 - ad);
      dsm_clear();
      dsm_add(0, 1);
      dsm_place_prp(host_rng.range(0, 1000) * 4 + shift);
      dsm_decoy(shift);
      dsm_run(1, DsmNsBig, ad ? DsmIdw : DsmAd, DsmStPrpOffset, DsmFrameNone, what);
      dsm_check_log(dsm_key_last, DsmNsBig, DsmLocPrp1, what);
    end
  end
  dsm_read_all(2, DsmNsBig, 0, 16, "after the PRP1 offset errors");

  // each check alone
  dsm_clear();
  dsm_add(0, 8);
  dsm_place_prp();
  dsm_field_case(DsmNsBig, DsmFuse, DsmStInvalidField, DsmLocFuse, "FUSE 01b");
  dsm_field_case(DsmNsBig, 2 << 8, DsmStInvalidField, DsmLocFuse, "FUSE 10b");
  foreach (bad_ns[n])
  dsm_field_case(bad_ns[n], 0, DsmStInvalidNs, DsmLocNsid, $sformatf("NSID %h", bad_ns[n]));
  dsm_field_case(DsmNsOff, 0, DsmStInvalidNs, DsmLocNsid, "inactive NSID");
  dsm_field_case(DsmNsBig, DsmPsdtBad, DsmStInvalidField, DsmLocPsdt, "PSDT 11b");

  // two checks fail, the first in check order gives the status
  dsm_field_case(0, DsmFuse, DsmStInvalidField, DsmLocFuse, "FUSE and NSID 0");
  dsm_field_case(DsmNsOff, 3 << 8 | DsmPsdtBad, DsmStInvalidField, DsmLocFuse,
                 "FUSE, inactive NSID and PSDT");
  dsm_field_case(NumNs + 1, DsmPsdtBad, DsmStInvalidNs, DsmLocNsid, "NSID past NumNs and PSDT");
  dsm_clear();
  dsm_add(0, 8);
  dsm_place_prp(4 * host_rng.range(0, 1000) + 2);
  dsm_field_case(DsmNsBig, DsmFuse, DsmStInvalidField, DsmLocFuse, "FUSE and PRP1 offset");
  dsm_field_case(DsmNsOff, 0, DsmStInvalidNs, DsmLocNsid, "inactive NSID and PRP1 offset");
  dsm_field_case(0, DsmPsdtBad, DsmStInvalidNs, DsmLocNsid, "NSID 0, PSDT and PRP1 offset");
  dsm_field_case(DsmNsBig, DsmPsdtBad, DsmStInvalidField, DsmLocPsdt, "PSDT and PRP1 offset");
  dsm_read_all(1, DsmNsBig, 0, 16, "after the field checks");
  wait_idle();
  err_check_log("after the Dataset Management field checks");
endtask

task automatic dsm_field_case(int unsigned nsid, int unsigned cdw0_extra, int unsigned status,
                              int unsigned location, string what);
  int unsigned attrs;
  attrs = host_rng.chance(70) ? dsm_random_attrs() : DsmIdr;
  dsm_run(1 + nsid % 2, nsid, attrs, status, DsmFrameNone, what, cdw0_extra);
  dsm_check_log(dsm_key_last, nsid, location, what);
endtask

// A FAILING RANGE
// First, in the middle and last: the whole frame goes to the backend with
// its last beat flagged, and no block of the good ranges is deallocated.
task automatic test_dsm_range_errors();
  dsm_bring_up();
  for (int unsigned round = 0; round < 9; round++) begin
    longint unsigned lba;
    longint unsigned span;
    int unsigned     count;
    int unsigned     bad;
    int unsigned     nsid;
    string           what;
    nsid  = (round % 3 == 2) ? DsmNsSmall : DsmNsBig;
    count = (round < 6) ? host_rng.range(3, 12) : 256;
    bad   = (round % 3 == 0) ? 0 : (round % 3 == 1) ? host_rng.range(1, count - 2) : count - 1;
    dsm_clear();
    lba  = (nsid == DsmNsSmall) ? 0 : dsm_claim(count * 5);
    span = dsm_add_run(lba, count, (nsid == DsmNsSmall) ? 1 : 3) - lba;
    dsm_fill(nsid, lba, span);
    case (round % 3)
      0: dsm_ranges[bad].slba = ns_nsze[nsid-1] - dsm_ranges[bad].len + 1;
      1: dsm_ranges[bad].slba = 64'hFFFF_FFFF_FFFF_FFFF;
      default: dsm_ranges[bad].len = ns_nsze[nsid-1] + 1;
    endcase
    what = $sformatf("range %0d of %0d fails", bad, count);
    if (round % 2 == 1) begin
      dsm_plan_sgl(host_rng.range(2, 6), 2);
      dsm_place_sgl();
    end else dsm_place_prp();
    dsm_run(1 + round % 2, nsid, dsm_random_attrs(), DsmStLbaRange, DsmFrameRangeErr, what);
    dsm_check_log(dsm_key_last, nsid, DsmLocNone, what);
    dsm_read_all(2 - round % 2, nsid, lba, span, what);
  end
  wait_idle();
  err_check_log("after the failing ranges");
endtask

// NSZE LIMITS, PLAN REVIEW CASE D2
// One range a command on the namespace of 1,000 blocks and on the one of
// 2^32: a range that ends exactly at NSZE passes, one a block longer fails,
// length 0 passes wherever it starts, and a sum that carries out of 64 bits
// fails. Lengths of 2^16 and more show a 16-bit count.
task automatic test_dsm_nsze();
  longint unsigned big;
  dsm_bring_up();
  big = ns_nsze[DsmNsBig-1];
  dsm_fill(DsmNsSmall, 0, 1000);
  dsm_fill(DsmNsBig, big - 70010, 10);
  dsm_fill(DsmNsBig, 0, 4);

  dsm_nsze_case(DsmNsSmall, 0, 992, 8, 1, 1);
  dsm_nsze_case(DsmNsSmall, 0, 983, 8, 0, 1);
  dsm_nsze_case(DsmNsSmall, 0, 975, 1, 0, 1);
  dsm_nsze_case(DsmNsSmall, 0, 999, 1, 1, 1);
  dsm_nsze_case(DsmNsSmall, 0, 1000, 1, 1, 0);
  dsm_nsze_case(DsmNsSmall, 0, 993, 8, 1, 0);
  dsm_nsze_case(DsmNsSmall, 0, 0, 1001, 1, 0);
  dsm_nsze_case(DsmNsSmall, 0, 0, 32'h1_0001, 1, 0);
  dsm_nsze_case(DsmNsSmall, 0, 0, 32'hFFFF_FFFF, 1, 0);
  dsm_nsze_case(DsmNsSmall, 0, 64'hFFFF_FFFF_FFFF_FFFC, 8, 1, 0);
  dsm_nsze_case(DsmNsSmall, 0, 64'hFFFF_FFFF_FFFF_FFFF, 1, 1, 0);
  dsm_nsze_case(DsmNsSmall, 0, 64'h8000_0000_0000_0000, 32'h8000_0000, 1, 0);
  dsm_nsze_case(DsmNsSmall, 0, 5000, 0, 1, 1);
  dsm_nsze_case(DsmNsSmall, 0, 64'hFFFF_FFFF_FFFF_FFFF, 0, 1, 1);
  dsm_nsze_case(DsmNsSmall, 1, 0, 1000, 0, 1);

  // the whole small namespace, then every block reads as deallocated
  dsm_clear();
  dsm_add(0, 1000);
  dsm_place_prp();
  dsm_run(1, DsmNsSmall, DsmAd, StSuccess, DsmFrameWhole, "the whole namespace");
  dsm_read_all(2, DsmNsSmall, 0, 1000, "after the NSZE cases");

  // lengths above 16 bits on the large namespace, the longest last
  dsm_nsze_case(DsmNsBig, 0, big - 70010, 70011, 1, 0);
  dsm_nsze_case(DsmNsBig, 0, big - 65535, 65536, 1, 0);
  dsm_nsze_case(DsmNsBig, 0, 2, 32'hFFFF_FFFF, 1, 0);
  dsm_nsze_case(DsmNsBig, 0, big, 0, 1, 1);
  dsm_nsze_case(DsmNsBig, 0, big - 65536, 65536, 1, 1);
  dsm_nsze_case(DsmNsBig, 0, big - 70000, 70000, 1, 1);
  dsm_nsze_case(DsmNsBig, 0, 1, 32'hFFFF_FFFF, 1, 1);
  dsm_read_all(1, DsmNsBig, big - 70010, 10, "after the NSZE cases");
  dsm_read_all(1, DsmNsBig, 0, 4, "after the NSZE cases");
  wait_idle();
  err_check_log("after the NSZE cases");
endtask

// A range and a random number of length 0 ranges around it, so the case
// also runs inside a list. With check set the blocks it names are read back.
task automatic dsm_nsze_case(int unsigned nsid, bit alone, longint unsigned slba,
                             int unsigned len, bit check, bit pass);
  string what;
  int unsigned zeros;
  what = $sformatf("ns %0d NSZE %0d: SLBA %h length %0d", nsid, ns_nsze[nsid-1], slba, len);
  dsm_clear();
  zeros = alone ? 0 : host_rng.range(0, 3);
  for (int unsigned z = 0; z < zeros; z++) dsm_add(host_rng.next32(), 0);
  dsm_add(slba, len);
  if (!alone && host_rng.chance(50)) dsm_add({host_rng.next32(), host_rng.next32()}, 0);
  dsm_place_prp();
  dsm_run(1, nsid, DsmAd, pass ? StSuccess : DsmStLbaRange,
          pass ? DsmFrameWhole : DsmFrameRangeErr, what);
  if (!pass) dsm_check_log(dsm_key_last, nsid, DsmLocNone, what);
  if (check && slba < ns_nsze[nsid-1] && len != 0) begin
    longint unsigned first;
    longint unsigned last;
    // the filled blocks named by the range and one on each side
    first = (slba == 0) ? 0 : slba - 1;
    last = slba + ((len > 8) ? 8 : len);
    if (last > ns_nsze[nsid-1]) last = ns_nsze[nsid-1];
    dsm_read_all(2, nsid, first, last - first, what);
  end
endtask

// SLVERR ON THE LIST
// An error response to a list read completes with Data Transfer Error, the
// frame's last beat is flagged and nothing is deallocated: on either PRP
// page, on a data block of an SGL, on the first descriptor of its only
// segment, where the frame is a single beat, and on the second of chained
// segments.
task automatic test_dsm_slverr();
  dsm_bring_up();
  for (int unsigned round = 0; round < 6; round++) begin
    longint unsigned lba;
    longint unsigned span;
    longint unsigned line;
    int unsigned     count;
    string           what;
    count = host_rng.range(40, 200);
    dsm_clear();
    lba  = dsm_claim(count * 4);
    span = dsm_add_run(lba, count, 3) - lba;
    dsm_fill(DsmNsBig, lba, span);
    case (round)
      0, 1: begin
        dsm_place_prp(4096 - 16 * host_rng.range(4, 20));
        line = (round == 0) ? dsm_addr[0] : dsm_addr[16*count-1];
        what = (round == 0) ? "SLVERR on the PRP1 page" : "SLVERR on the PRP2 page";
      end
      2, 3: begin
        dsm_plan_sgl(host_rng.range(3, 8), 3);
        dsm_place_sgl();
        line = dsm_addr[host_rng.range(0, 16 * count - 1)];
        what = "SLVERR on an SGL data block";
      end
      default: begin
        dsm_plan_sgl(host_rng.range(4, 8), (round == 4) ? 100 : 2);
        dsm_place_sgl();
        // on the only segment the first descriptor fails, so no list byte
        // can be read before the error
        line = (round == 4) ? sgl_segment_addr[0] :
            sgl_segment_addr[1] + 16 * host_rng.range(0, sgl_counts[1] - 1);
        what = (round == 4) ? "SLVERR on the only segment" : "SLVERR on a chained segment";
      end
    endcase
    what = $sformatf("%s, %0d ranges", what, count);
    err_window({line[63:4], 4'h0}, 16, 1);
    dsm_run(1 + round % 2, DsmNsBig, dsm_random_attrs(), DsmStDataXfer,
            (round == 4) ? DsmFrameListErr : DsmFrameFlagged, what);
    dsm_check_log(dsm_key_last, DsmNsBig, DsmLocNone, what);
    err_window({line[63:4], 4'h0}, 16, 0);
    dsm_read_all(2 - round % 2, DsmNsBig, lba, span, what);
  end
  wait_idle();
  err_check_log("after the list errors");
endtask

// WRITE AND DEALLOCATE
// Written blocks are deallocated and read back as the pattern, then written
// again and read back with their data, on a plain and a Type 1 namespace.
task automatic test_dsm_rewrite();
  int unsigned key;
  dsm_bring_up();
  for (int unsigned round = 0; round < 4; round++) begin
    int unsigned     nsid;
    longint unsigned lba;
    int unsigned     cdw12;
    string           what;
    nsid  = (round % 2 == 0) ? DsmNsBig : DsmNsPi;
    lba   = (nsid == DsmNsPi) ? 64 * round : dsm_claim(32);
    cdw12 = (nsid == DsmNsPi) ? (1 << 29) | (32'h7 << 26) : 0;
    what  = $sformatf("ns %0d LBA %0d", nsid, lba);

    // write, read, deallocate, read the pattern
    io_command(1, pln_pkg::OPC_NVM_WRITE, nsid, lba, 12, key, 'hFFFF_FFFF, 0, cdw12, 1,
               lba[31:0], 'hFFFF_0000 | round);
    wait_cmd(key);
    io_command(2, pln_pkg::OPC_NVM_READ, nsid, lba, 12, key, 'hFFFF_FFFF, 0, 32'h7 << 26, 1,
               lba[31:0], 'hFFFF_0000 | round);
    wait_cmd(key);
    dsm_clear();
    dsm_add(lba + 2, 4);
    dsm_add(lba + 8, 3);
    dsm_add(lba, 1);
    dsm_place_prp();
    dsm_run(1, nsid, dsm_random_attrs(), StSuccess, DsmFrameWhole, {what, ", written"});
    for (int unsigned pract = 0; pract < 2; pract++) begin
      dsm_read(2, nsid, lba, 1, key, (pract << 29) | (32'h7 << 26), lba[31:0],
               'hFFFF_0000 | round);
      dsm_check_read(key, nsid, lba, 1, pract, {what, ", block 0 deallocated"});
      dsm_read(2, nsid, lba + 2, 4, key, (pract << 29) | (32'h7 << 26), lba[31:0] + 2);
      dsm_check_read(key, nsid, lba + 2, 4, pract, {what, ", blocks 2 to 5 deallocated"});
    end

    // blocks 1, 6, 7 and 11 still hold what was written
    io_command(1, pln_pkg::OPC_NVM_READ, nsid, lba, 12, key, 'hFFFF_FFFF, 0, 32'h7 << 26, 1,
               lba[31:0], 'hFFFF_0000 | round);
    wait_cmd(key);
    if (cmds[key].status != StSuccess)
      tb_fail($sformatf("%s: read of written and deallocated blocks ended with %s", what,
                        status_text(cmds[key].status)));

    // deallocated blocks written again read back their new data
    io_command(1, pln_pkg::OPC_NVM_WRITE, nsid, lba + 3, 6, key, 'hFFFF_FFFF, 0, cdw12, 1,
               lba[31:0] + 3, 'hFFFF_0000 | round);
    wait_cmd(key);
    io_command(2, pln_pkg::OPC_NVM_READ, nsid, lba, 12, key, 'hFFFF_FFFF, 0, 32'h7 << 26, 1,
               lba[31:0], 'hFFFF_0000 | round);
    wait_cmd(key);
    if (cmds[key].status != StSuccess)
      tb_fail($sformatf("%s: read after the second write ended with %s", what,
                        status_text(cmds[key].status)));

    // deallocate, then write into the middle of the range
    dsm_clear();
    dsm_add(lba + 16, 8);
    dsm_place_prp();
    dsm_run(2, nsid, DsmAd, StSuccess, DsmFrameWhole, {what, ", never written"});
    io_command(1, pln_pkg::OPC_NVM_WRITE, nsid, lba + 18, 2, key, 'hFFFF_FFFF, 0, cdw12, 1,
               lba[31:0] + 18, 'hFFFF_0000 | round);
    wait_cmd(key);
    io_command(2, pln_pkg::OPC_NVM_READ, nsid, lba + 16, 8, key, 'hFFFF_FFFF, 0, 32'h7 << 26, 1,
               lba[31:0] + 16, 'hFFFF_0000 | round);
    wait_cmd(key);
    dsm_read(1, nsid, lba + 20, 4, key, 32'h7 << 26, lba[31:0] + 20);
    dsm_check_read(key, nsid, lba + 20, 4, 0, {what, ", blocks 20 to 23"});
  end
  wait_idle();
endtask

// READS OF DEALLOCATED AND NEVER-WRITTEN BLOCKS, PLAN REVIEW CASE D3
// Both read as zero data and metadata with the PI field all FFh, which the
// check disable passes under PRCHK 111b and STC on every PI type, both guard
// formats and either PI position, with PRACT 0 and 1.
task automatic test_dsm_pi_read();
  // lba4k, ms, ext, pif, sts
  int unsigned formats[6][5];
  longint unsigned lba;
  bring_up();
  create_pair(1, 16);
  create_pair(2, 16);
  formats = '{
      '{0, 8, 1, 0, 0},
      '{1, 8, 0, 0, 0},
      '{0, 16, 1, 0, 0},
      '{1, 16, 1, 2, 16},
      '{1, 16, 0, 2, 0},
      '{1, 32, 1, 2, 40}
  };
  lba = 16;
  for (int unsigned pit = 1; pit <= 3; pit++) begin
    for (int unsigned f = 0; f < 6; f++) begin
      for (int unsigned first = 0; first < 2; first++) begin
        int unsigned     nsid;
        longint unsigned lbstm;
        nsid  = 1 + (2 * f + first) % NumNs;
        lbstm = (formats[f][3] == 2) ? {host_rng.next32(), host_rng.next32()} : 0;
        set_namespace(nsid, 64'h10_0000, formats[f][0], formats[f][1], formats[f][2], pit, first,
                      1, formats[f][3], formats[f][4], lbstm);
        dsm_pi_case(nsid, lba, $sformatf("Type %0d, %0d-bit guard, %0d bytes of %s metadata, PI %s",
                                         pit, (formats[f][3] == 2) ? 64 : 16, formats[f][1],
                                         formats[f][2] ? "extended" : "separate",
                                         first ? "first" : "last"));
        lba += 16;
        wait_idle();
      end
    end
  end
  wait_idle();
endtask

task automatic dsm_pi_case(int unsigned nsid, longint unsigned lba, string what);
  int unsigned key;
  dsm_fill(nsid, lba, 4);
  dsm_clear();
  dsm_add(lba, 4);
  dsm_place_prp();
  dsm_run(1, nsid, dsm_random_attrs(), StSuccess, DsmFrameWhole, what);
  for (int unsigned pract = 0; pract < 2; pract++) begin
    // deallocated at lba, never written at lba + 8
    for (int unsigned side = 0; side < 2; side++) begin
      longint unsigned slba;
      longint unsigned tag;
      int unsigned     r;
      int unsigned     stag;
      slba = lba + 8 * side + host_rng.range(0, 1);
      r    = (ns_pif[nsid-1] == 2) ? 48 - ns_sts[nsid-1] : 32;
      stag = host_rng.next32();
      tag  = (ns_pit[nsid-1] == 1) ? slba : {host_rng.next32(), host_rng.next32()};
      tag  = (tag & ((64'h1 << r) - 1)) | ((longint'(stag) << r) & 64'hFFFF_FFFF_FFFF);
      if (ns_pif[nsid-1] != 2) tag &= 64'hFFFF_FFFF;
      dsm_read(1 + side, nsid, slba, 2, key, (pract << 29) | (32'h7 << 26) | (1 << 24), tag[31:0],
               host_rng.next32(), tag[47:32]);
      dsm_check_read(key, nsid, slba, 2, pract,
                     $sformatf("%s, PRACT %0d, %s", what, pract,
                               side ? "never written" : "deallocated"));
    end
  end
endtask

// AMID TRAFFIC
// Deallocates on two queues, up to three in flight, while Reads and Writes
// of other blocks run on two more queues at random host latency. The
// deallocated regions are read back once the traffic has stopped.
task automatic test_dsm_mix();
  longint unsigned region;
  longint unsigned traffic;
  int unsigned     keys    [$];
  dsm_range_t      named   [$];
  int unsigned     counts  [$];
  bit              done;
  dsm_bring_up();
  create_pair(3, 16);
  create_pair(4, 16);
  u_mem.read_latency_min = 10;
  u_mem.read_latency_max = 300;
  region = dsm_claim(2000);
  dsm_fill(DsmNsBig, region, 2000);
  traffic = dsm_claim(4000);
  done = 0;
  fork
    begin
      int unsigned key;
      for (int unsigned i = 0; i < 120; i++) begin
        longint unsigned lba;
        int unsigned     blocks;
        blocks = host_rng.range(1, 24);
        lba = traffic + 32 * i;
        io_command(3 + i % 2, host_rng.chance(50) ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_READ,
                   DsmNsBig, lba, blocks, key);
        if (i % 8 == 7) wait_idle();
      end
      done = 1;
    end
    begin
      longint unsigned lba;
      lba = region;
      while (!done && lba + 60 < region + 2000) begin
        int unsigned batch;
        batch = host_rng.range(1, 3);
        for (int unsigned b = 0; b < batch; b++) begin
          int unsigned key;
          dsm_clear();
          lba = dsm_add_run(lba, host_rng.range(1, 12), 4) + 1;
          if (host_rng.chance(30)) begin
            dsm_plan_sgl(host_rng.range(1, 4), 2);
            dsm_place_sgl();
          end else dsm_place_prp();
          dsm_submit(1 + b % 2, DsmNsBig, key, dsm_random_attrs());
          keys.push_back(key);
          counts.push_back(dsm_ranges.size());
          foreach (dsm_ranges[r]) named.push_back(dsm_ranges[r]);
        end
        while (keys.size() != 0) begin
          int unsigned key;
          key = keys.pop_front();
          wait_cmd(key);
          if (cmds[key].status != StSuccess)
            tb_fail($sformatf("Deallocate amid traffic ended with %s",
                              status_text(cmds[key].status)));
          for (int unsigned r = counts.pop_front(); r > 0; r--) begin
            dsm_range_t range;
            range = named.pop_front();
            dsm_forget(DsmNsBig, range.slba, range.len);
          end
        end
      end
    end
  join
  wait_idle();
  u_mem.read_latency_min = 20;
  u_mem.read_latency_max = 120;
  dsm_read_all(1, DsmNsBig, region, 2000, "after the traffic");
  wait_idle();
endtask
