// DATASET MANAGEMENT
localparam int unsigned DsmIdr = 1 << 0;  // CDW11 attributes
localparam int unsigned DsmIdw = 1 << 1;
localparam int unsigned DsmAd = 1 << 2;

// what the backend must see of one command
localparam int unsigned DsmFrameNone = 0;  // no Deallocate descriptor
localparam int unsigned DsmFrameWhole = 1;  // NR + 1 beats, the ranges, none flagged
localparam int unsigned DsmFrameRangeErr = 2;  // NR + 1 beats, the last one flagged
localparam int unsigned DsmFrameListErr = 3;  // a single flagged beat
localparam int unsigned DsmFrameFlagged = 4;  // NR + 1 beats or a single one, the last flagged

typedef struct {
  int unsigned     attr;
  int unsigned     len;
  longint unsigned slba;
} dsm_range_t;

// the list of the next command, in list order
dsm_range_t      dsm_ranges   [$];

// the list as last placed in host memory
bit        [7:0] dsm_bytes    [];  // every placed byte, NR + 1 ranges or more
longint unsigned dsm_addr     [];  // host address of each byte, all ones in a bit bucket
int unsigned     dsm_nr;
int unsigned     dsm_psdt;
longint unsigned dsm_dptr     [2];  // DW6 to DW9 of the entry
int unsigned     dsm_pages    [longint unsigned];  // 4 KiB pages of the list and its segments

// media as filled by dsm_fill, key {ns, lba, dword}, and the blocks that must keep it
bit        [31:0] dsm_saved  [longint unsigned];
bit               dsm_kept   [longint unsigned];

function automatic longint unsigned dsm_block_key(int unsigned n, longint unsigned lba);
  return (longint'(n) << 56) | (lba[43:0] << 12);
endfunction

// 1 when a byte of range r of the placed list lies in a bit bucket
function automatic bit dsm_in_bucket(int unsigned r);
  for (int unsigned b = 16 * r; b < 16 * r + 16 && b < dsm_addr.size(); b++)
  if (dsm_addr[b] == '1) return 1;
  return 0;
endfunction

// host buffer of the last dsm_read
int unsigned     dsm_read_offset;
longint unsigned dsm_read_pages [$];
longint unsigned dsm_read_mptr;

// BACKEND AND BUS WATCH
int unsigned     dsm_desc_total;  // descriptors of any operation
int unsigned     dsm_dealloc_total;
int unsigned     dsm_last_tag;  // tag of the newest Deallocate descriptor
int unsigned     dsm_tag_ns     [512];
int unsigned     dsm_tag_nlb    [512];
bit              dsm_tag_live   [512];  // the newest descriptor of the tag is a Deallocate
bit      [127:0] dsm_frame      [512][$];
bit              dsm_frame_err  [512][$];
bit              dsm_frame_last [512][$];
int unsigned     dsm_page_reads;  // host reads that touch a page of dsm_pages

// snapshot of dsm_mark
int unsigned     dsm_mark_desc;
int unsigned     dsm_mark_dealloc;
int unsigned     dsm_mark_reads;

always @(posedge clk) begin
  if (rst_n && be_desc_valid && be_desc_ready) begin
    dsm_desc_total++;
    if (be_desc_op != 3'(pln_pkg::BE_OP_CANCEL)) dsm_tag_live[be_desc_tag] = 0;
    if (be_desc_op == 3'(pln_pkg::BE_OP_DEALLOCATE)) begin
      dsm_dealloc_total++;
      dsm_last_tag = be_desc_tag;
      dsm_tag_live[be_desc_tag] = 1;
      dsm_tag_ns[be_desc_tag] = be_desc_ns;
      dsm_tag_nlb[be_desc_tag] = be_desc_nlb;
      dsm_frame[be_desc_tag].delete();
      dsm_frame_err[be_desc_tag].delete();
      dsm_frame_last[be_desc_tag].delete();
      if (be_desc_slba != '0 || be_desc_fua || be_desc_pract || be_desc_prchk != '0 ||
          be_desc_srtag != '0 || be_desc_pif != '0 || be_desc_sts != '0 || be_desc_lbat != '0 ||
          be_desc_lbatm != '0)
        tb_fail($sformatf("Deallocate descriptor of tag %0h with fields that are not 0",
                          be_desc_tag));
    end
  end
  if (rst_n && be_wr_valid && be_wr_ready && dsm_tag_live[be_wr_tag]) begin
    dsm_frame[be_wr_tag].push_back(be_wr_data);
    dsm_frame_err[be_wr_tag].push_back(be_wr_err);
    dsm_frame_last[be_wr_tag].push_back(be_wr_last);
  end
  if (rst_n && m_axi_arvalid && m_axi_arready) begin
    longint unsigned first;
    longint unsigned last;
    first = m_axi_araddr >> 12;
    last  = (m_axi_araddr + 16 * (m_axi_arlen + 1) - 1) >> 12;
    if (dsm_pages.exists(first) || dsm_pages.exists(last)) dsm_page_reads++;
  end
end

class dsm_calls;

  static function void host_byte(longint unsigned addr, bit [7:0] data);
    u_mem.write8(addr, data);
    pm_host_write8(addr, data);
  endfunction

  static function void put(int unsigned index, longint unsigned value, int unsigned bytes);
    for (int unsigned b = 0; b < bytes; b++) dsm_bytes[index+b] = value[8*b+:8];
  endfunction

  // Ranges 0 to NR in host order, and random bytes past the ranges given.
  static function void encode(int unsigned nr);
    int unsigned count;
    count = (dsm_ranges.size() > nr + 1) ? dsm_ranges.size() : nr + 1;
    dsm_bytes = new[16 * count];
    foreach (dsm_bytes[i]) dsm_bytes[i] = host_rng.next32();
    foreach (dsm_ranges[r]) begin
      put(16 * r, dsm_ranges[r].attr, 4);
      put(16 * r + 4, dsm_ranges[r].len, 4);
      put(16 * r + 8, dsm_ranges[r].slba, 8);
    end
    dsm_nr = nr;
    dsm_pages.delete();
  endfunction

  static function void write_list();
    foreach (dsm_bytes[i]) begin
      if (dsm_addr[i] == '1) continue;
      host_byte(dsm_addr[i], dsm_bytes[i]);
      dsm_pages[dsm_addr[i]>>12] = 1;
    end
  endfunction

  static task place_prp(int unsigned offset, int nr);
    longint unsigned prp1;
    longint unsigned prp2;
    if (nr < 0) nr = dsm_ranges.size() - 1;
    if (offset == 'hFFFF_FFFF) offset = host_rng.range(0, 1023) * 4;
    encode(nr);
    build_prp(dsm_bytes.size(), offset, 0, prp1, prp2);
    dsm_addr = new[dsm_bytes.size()];
    foreach (dsm_addr[i]) dsm_addr[i] = stream_addr(offset, i);
    write_list();
    dsm_psdt = PsdtPrp;
    dsm_dptr[0] = prp1;
    dsm_dptr[1] = prp2;
  endtask

  // The list bytes cut into data blocks at random bytes, per_segment of
  // them a segment (0 puts one data block in SGL1), and range bucket_range
  // in a bit bucket of its own.
  static function void plan_sgl(int unsigned pieces, int unsigned per_segment, int bucket_range,
                                int unsigned bytes);
    int unsigned cuts[$];
    int unsigned start;
    sgl_plan_clear();
    cuts.push_back(0);
    if (bucket_range >= 0) begin
      cuts.push_back(16 * bucket_range);
      cuts.push_back(16 * bucket_range + 16);
    end
    for (int unsigned p = 1; p < pieces && p < bytes; p++) begin
      int unsigned cut;
      cut = host_rng.range(1, bytes - 1);
      if (bucket_range >= 0 && cut > 16 * bucket_range && cut < 16 * bucket_range + 16) continue;
      cuts.push_back(cut);
    end
    cuts.push_back(bytes);
    cuts.sort();
    start = 0;
    foreach (cuts[c]) begin
      if (cuts[c] <= start) continue;
      if (bucket_range >= 0 && start == 16 * bucket_range && cuts[c] == start + 16)
        sgl_add_bucket(16);
      else sgl_add_data(cuts[c] - start);
      start = cuts[c];
    end
    if (per_segment == 0) begin
      if (sgl_pieces.size() != 1) tb_fail("dsm: an SGL1-only plan needs a single data block");
    end else sgl_split(per_segment);
  endfunction

  // Places the list through the SGL plan of tb_sgl.svh, which must describe
  // at least (NR + 1) x 16 bytes.
  static function void place_sgl(int nr);
    bit [127:0] first;
    if (nr < 0) nr = dsm_ranges.size() - 1;
    encode(nr);
    first = sgl_build();
    dsm_addr = new[dsm_bytes.size()];
    foreach (dsm_addr[i]) dsm_addr[i] = sgl_stream_addr(i);
    write_list();
    foreach (sgl_segment_addr[s]) begin
      dsm_pages[sgl_segment_addr[s]>>12] = 1;
      dsm_pages[(sgl_segment_addr[s]+sgl_segment_len[s]-1)>>12] = 1;
    end
    dsm_psdt = PsdtSglBuffer;
    dsm_dptr[0] = first[63:0];
    dsm_dptr[1] = first[127:64];
  endfunction

  // Fields that Dataset Management does not use get random bits.
  static task send(int unsigned sqid, int unsigned nsid, output int unsigned key,
                   input int unsigned attrs, int unsigned cdw0_extra, bit ring);
    sqe_t sqe;
    sqe_init(sqe, pln_pkg::OPC_NVM_DSM, nsid);
    sqe[0] |= (dsm_psdt << 14) | cdw0_extra;
    sqe[2] = host_rng.next32();
    sqe[3] = host_rng.next32();
    sqe[4] = host_rng.next32();
    sqe[5] = host_rng.next32();
    sqe[6] = dsm_dptr[0][31:0];
    sqe[7] = dsm_dptr[0][63:32];
    sqe[8] = dsm_dptr[1][31:0];
    sqe[9] = dsm_dptr[1][63:32];
    sqe[10] = dsm_nr;
    sqe[11] = attrs;
    for (int i = 12; i < 16; i++) sqe[i] = host_rng.next32();
    if (nsid >= 1 && nsid <= NumNs) begin
      for (int unsigned r = 0; r <= dsm_nr && r < dsm_ranges.size(); r++) begin
        if (dsm_ranges[r].len == 0 || dsm_ranges[r].slba >= ns_nsze[nsid-1] || dsm_in_bucket(r))
          continue;
        media_check_ns.push_back(nsid);
        media_check_lba.push_back(dsm_ranges[r].slba);
        media_check_count.push_back((dsm_ranges[r].len > 16) ? 16 : dsm_ranges[r].len);
      end
    end
    submit(sqid, sqe, key, ring);
  endtask

  // Expected host bytes of a read block: the media as filled while the block
  // is kept, else zero data and metadata with the PI field all FFh.
  static function bit [7:0] expected_byte(int unsigned nsid, longint unsigned lba,
                                          int unsigned b);
    int unsigned     n;
    int unsigned     pi_offset;
    longint unsigned k;
    n = nsid - 1;
    k = dsm_block_key(n, lba);
    if (dsm_kept.exists(k)) begin
      bit [31:0] word;
      word = dsm_saved[k|(b/4)];
      return word[8*(b%4)+:8];
    end
    if (ns_pit[n] == 0 || b < ns_data_bytes(nsid)) return 0;
    pi_offset = ns_pi_offset(nsid);
    return (b >= pi_offset && b < pi_offset + ns_pi_bytes(nsid)) ? 8'hFF : 8'h00;
  endfunction

  static function void check_read(int unsigned key, int unsigned nsid, longint unsigned slba,
                                  int unsigned blocks, bit pract, string what);
    int unsigned n;
    int unsigned data_bytes;
    int unsigned host_ms;
    int unsigned wrong;
    n = nsid - 1;
    data_bytes = ns_data_bytes(nsid);
    host_ms = host_block_bytes(nsid, pract) - data_bytes + (needs_mptr(nsid, pract) ? ns_ms[n] : 0);
    if (cmds[key].status != StSuccess)
      tb_fail($sformatf("%s: read back ended with %s", what, status_text(cmds[key].status)));
    wrong = 0;
    for (int unsigned i = 0; i < blocks; i++) begin
      for (int unsigned b = 0; b < data_bytes + host_ms; b++) begin
        longint unsigned addr;
        bit        [7:0] seen;
        bit        [7:0] want;
        if (ns_ext[n] || b < data_bytes) begin
          longint unsigned pos;
          pos  = i * host_block_bytes(nsid, pract) + b;
          addr = dsm_read_pages[(dsm_read_offset+pos)/4096] + (dsm_read_offset + pos) % 4096;
        end else addr = dsm_read_mptr + i * ns_ms[n] + (b - data_bytes);
        seen = u_mem.read8(addr);
        want = expected_byte(nsid, slba + i, b);
        if (seen != want) begin
          if (wrong < 4)
            tb_fail($sformatf("%s: block %0d byte %0d reads %02h, expected %02h", what, i, b,
                              seen, want));
          wrong++;
        end
      end
    end
    if (wrong != 0) tb_fail($sformatf("%s: %0d host bytes differ", what, wrong));
  endfunction

  // where the flags of a frame sit, for a failure message
  static function string frame_text(int unsigned tag);
    int unsigned lasts;
    int unsigned errs;
    int          first_err;
    lasts = 0;
    errs = 0;
    first_err = -1;
    foreach (dsm_frame_err[tag][k]) begin
      lasts += dsm_frame_last[tag][k];
      errs  += dsm_frame_err[tag][k];
      if (dsm_frame_err[tag][k] && first_err < 0) first_err = k;
    end
    return $sformatf("%0d with last, %0d flagged, the first at beat %0d", lasts, errs, first_err);
  endfunction

  static function void check_frame(int unsigned kind, int unsigned nsid, string what);
    int unsigned tag;
    int unsigned beats;
    if (kind == DsmFrameNone) begin
      if (dsm_dealloc_total != dsm_mark_dealloc)
        tb_fail($sformatf("%s: %0d Deallocate descriptors, expected none", what,
                          dsm_dealloc_total - dsm_mark_dealloc));
      return;
    end
    if (dsm_dealloc_total != dsm_mark_dealloc + 1) begin
      tb_fail($sformatf("%s: %0d Deallocate descriptors, expected one", what,
                        dsm_dealloc_total - dsm_mark_dealloc));
      return;
    end
    tag = dsm_last_tag;
    beats = dsm_frame[tag].size();
    if (dsm_tag_ns[tag] != nsid - 1 || dsm_tag_nlb[tag] != dsm_nr)
      tb_fail($sformatf("%s: Deallocate of ns %0d NR %0d, expected ns %0d NR %0d", what,
                        dsm_tag_ns[tag], dsm_tag_nlb[tag], nsid - 1, dsm_nr));
    if (kind == DsmFrameListErr || (kind == DsmFrameFlagged && beats == 1)) begin
      if (beats != 1 || !dsm_frame_err[tag][0] || !dsm_frame_last[tag][0])
        tb_fail($sformatf("%s: frame of %0d beats (%s), expected a single flagged beat", what,
                          beats, frame_text(tag)));
      return;
    end
    if (beats != dsm_nr + 1) begin
      tb_fail($sformatf("%s: frame of %0d beats (%s), expected %0d", what, beats, frame_text(tag),
                        dsm_nr + 1));
      return;
    end
    for (int unsigned k = 0; k < beats; k++) begin
      bit [127:0] want;
      bit         flag;
      for (int unsigned b = 0; b < 16; b++) want[8*b+:8] = dsm_bytes[16*k+b];
      flag = (kind == DsmFrameRangeErr || kind == DsmFrameFlagged) && k == beats - 1;
      if (dsm_frame_last[tag][k] != (k == beats - 1) || dsm_frame_err[tag][k] != flag)
        tb_fail($sformatf("%s: beat %0d last %0d err %0d, expected last %0d err %0d", what, k,
                          dsm_frame_last[tag][k], dsm_frame_err[tag][k], k == beats - 1, flag));
      // the beats of a failed list read are don't care
      if (!flag && kind != DsmFrameFlagged && !dsm_in_bucket(k) && dsm_frame[tag][k] != want)
        tb_fail($sformatf("%s: beat %0d holds %h, expected range %0d as %h", what, k,
                          dsm_frame[tag][k], k, want));
    end
  endfunction

endclass

// RANGES
function automatic void dsm_clear();
  dsm_ranges.delete();
endfunction

function automatic void dsm_add_attr(int unsigned attr, int unsigned len, longint unsigned slba);
  dsm_range_t range;
  range.attr = attr;
  range.len  = len;
  range.slba = slba;
  dsm_ranges.push_back(range);
endfunction

// with random context attributes, which the block must ignore
function automatic void dsm_add(longint unsigned slba, int unsigned len);
  dsm_add_attr(host_rng.next32(), len, slba);
endfunction

// count disjoint ranges of 1 to max_len blocks from first on, with gaps and
// in random order. Returns the first LBA past them.
function automatic longint unsigned dsm_add_run(longint unsigned first, int unsigned count,
                                                int unsigned max_len);
  dsm_range_t run[$];
  dsm_range_t range;
  for (int unsigned r = 0; r < count; r++) begin
    range.attr = host_rng.next32();
    range.len  = host_rng.range(1, max_len);
    range.slba = first + host_rng.range(0, 2);
    first = range.slba + range.len;
    run.push_back(range);
  end
  for (int unsigned r = run.size(); r > 1; r--) begin
    int unsigned pick;
    pick = host_rng.range(0, r - 1);
    range = run[pick];
    run[pick] = run[r-1];
    run[r-1] = range;
  end
  foreach (run[r]) dsm_ranges.push_back(run[r]);
  return first;
endfunction

// PLACEMENT
// PRP1 at a byte offset into its page, any offset (the default is a random
// dword), and PRP2 the next page when the list crosses into it. nr -1 names
// every range given.
task automatic dsm_place_prp(input int unsigned offset = 'hFFFF_FFFF, input int nr = -1);
  dsm_calls::place_prp(offset, nr);
endtask

function automatic void dsm_plan_sgl(int unsigned pieces, int unsigned per_segment,
                                     int bucket_range = -1, int nr = -1);
  if (nr < 0) nr = dsm_ranges.size() - 1;
  dsm_calls::plan_sgl(pieces, per_segment, bucket_range, 16 * (nr + 1));
endfunction

function automatic void dsm_place_sgl(int nr = -1);
  dsm_calls::place_sgl(nr);
endfunction

// SUBMISSION
// The placed list with NSID nsid, CDW11 attrs and CDW0 bits cdw0_extra
// (FUSE, or a PSDT on top of the placement's).
task automatic dsm_submit(int unsigned sqid, int unsigned nsid, output int unsigned key,
                          input int unsigned attrs = DsmAd, input int unsigned cdw0_extra = 0,
                          input bit ring = 1);
  dsm_calls::send(sqid, nsid, key, attrs, cdw0_extra, ring);
endtask

task automatic dsm_prp(int unsigned sqid, int unsigned nsid, output int unsigned key,
                       input int unsigned offset = 'hFFFF_FFFF, input int unsigned attrs = DsmAd,
                       input int nr = -1, input int unsigned cdw0_extra = 0, input bit ring = 1);
  dsm_calls::place_prp(offset, nr);
  dsm_calls::send(sqid, nsid, key, attrs, cdw0_extra, ring);
endtask

task automatic dsm_sgl(int unsigned sqid, int unsigned nsid, output int unsigned key,
                       input int unsigned pieces = 3, input int unsigned per_segment = 2,
                       input int bucket_range = -1, input int unsigned attrs = DsmAd,
                       input int nr = -1, input bit ring = 1);
  dsm_plan_sgl(pieces, per_segment, bucket_range, nr);
  dsm_calls::place_sgl(nr);
  dsm_calls::send(sqid, nsid, key, attrs, 0, ring);
endtask

// CHECKS
// The case's status must be the model's, and then the controller's.
task automatic dsm_expect(int unsigned key, int unsigned status, string what);
  if ((cmds[key].expect_status & 'h7FFF) != status)
    tb_fail($sformatf("%s: the model expects %s, the case needs %s", what,
                      status_text(cmds[key].expect_status), status_text(status)));
  wait_cmd(key);
  if (cmds[key].status != status)
    tb_fail($sformatf("%s: status %s, expected %s", what, status_text(cmds[key].status),
                      status_text(status)));
endtask

// The newest error log entry is this command's, with its location, LBA 0
// and the NSID as written.
task automatic dsm_check_log(int unsigned key, int unsigned nsid, int unsigned location,
                             string what);
  int unsigned count;
  int unsigned entry[8];
  int unsigned index;
  fw_read(FwErrorCount, count);
  if (count != pm_err_log_count())
    tb_fail($sformatf("%s: ERROR_COUNT %0d, expected %0d", what, count, pm_err_log_count()));
  if (count == 0) return;
  index = (count - 1) % 16;
  for (int j = 0; j < 8; j++) fw_read(FwErrorLog + 64 * index + 4 * j, entry[j]);
  if (entry[0] != count || entry[2] != ((cmds[key].cid << 16) | cmds[key].sqid) ||
      entry[3][15:1] != cmds[key].status || entry[3][31:16] != location || entry[4] != 0 ||
      entry[5] != 0 || entry[6] != nsid)
    tb_fail($sformatf({"%s: error log entry %0d count %0d SQ/CID %h status %04h location %04h",
                       " LBA %h_%h NSID %0h, expected status %04h location %04h LBA 0 NSID %0h"},
                      what, index, entry[0], entry[2], entry[3][15:1], entry[3][31:16], entry[5],
                      entry[4], entry[6], cmds[key].status, location, nsid));
endtask

// Counts of descriptors and list reads from here on.
function automatic void dsm_mark();
  dsm_mark_desc    = dsm_desc_total;
  dsm_mark_dealloc = dsm_dealloc_total;
  dsm_mark_reads   = dsm_page_reads;
endfunction

// What the backend got since dsm_mark, for a command run alone.
function automatic void dsm_check_frame(int unsigned kind, int unsigned nsid, string what);
  dsm_calls::check_frame(kind, nsid, what);
endfunction

// With AD clear nothing reaches the backend and the list is not read.
function automatic void dsm_check_untouched(string what);
  if (dsm_desc_total != dsm_mark_desc)
    tb_fail($sformatf("%s: %0d backend descriptors, expected none", what,
                      dsm_desc_total - dsm_mark_desc));
  if (dsm_page_reads != dsm_mark_reads)
    tb_fail($sformatf("%s: %0d host reads of the list pages", what,
                      dsm_page_reads - dsm_mark_reads));
endfunction

// MEDIA STATE
// Blocks filled here must read back as filled until a Deallocate that
// succeeds names them (dsm_forget).
function automatic void dsm_fill(int unsigned nsid, longint unsigned slba, int unsigned blocks);
  int unsigned bytes;
  media_fill(nsid, slba, blocks);
  bytes = ns_data_bytes(nsid) + ns_ms[nsid-1];
  for (int unsigned i = 0; i < blocks; i++) begin
    longint unsigned k;
    k = dsm_block_key(nsid - 1, slba + i);
    dsm_kept[k] = 1;
    for (int unsigned b = 0; b < bytes; b += 4)
    dsm_saved[k|(b/4)] = u_be.media_read32(nsid - 1, slba + i, b);
  end
endfunction

function automatic void dsm_forget(int unsigned nsid, longint unsigned slba, int unsigned blocks);
  longint unsigned keys[$];
  if (blocks <= 4096) begin
    for (int unsigned i = 0; i < blocks; i++) dsm_kept.delete(dsm_block_key(nsid - 1, slba + i));
    return;
  end
  // long ranges look up the kept blocks instead of every block
  foreach (dsm_kept[k]) begin
    longint unsigned lba;
    lba = k[55:12];
    if (k[59:56] == nsid - 1 && lba >= slba[43:0] && lba - slba[43:0] < blocks) keys.push_back(k);
  end
  foreach (keys[i]) dsm_kept.delete(keys[i]);
endfunction

// The ranges of the last placed list, once it succeeded. A range in a bit
// bucket is left out, because its bytes never reach the controller.
function automatic void dsm_forget_list(int unsigned nsid);
  for (int unsigned r = 0; r <= dsm_nr && r < dsm_ranges.size(); r++)
  if (!dsm_in_bucket(r)) dsm_forget(nsid, dsm_ranges[r].slba, dsm_ranges[r].len);
endfunction

// READ BACK
// A Read at a random dword offset whose host buffer is kept for dsm_check_read.
task automatic dsm_read(int unsigned sqid, int unsigned nsid, longint unsigned slba,
                        int unsigned blocks, output int unsigned key,
                        input int unsigned cdw12_extra = 0, input int unsigned cdw14 = 0,
                        input int unsigned cdw15 = 0, input int unsigned cdw3 = 0);
  longint unsigned entry;
  dsm_read_offset = host_rng.range(0, 1023) * 4;
  io_command(sqid, pln_pkg::OPC_NVM_READ, nsid, slba, blocks, key, dsm_read_offset, 0,
             cdw12_extra, 1, cdw14, cdw15, 0, ErrNone, cdw3);
  dsm_read_pages = last_data_pages;
  entry = sq_base[sqid] + cmds[key].slot * 64;
  dsm_read_mptr = {u_mem.read32(entry + 20), u_mem.read32(entry + 16)};
endtask

// After the read completes: success, and every host byte as dsm_fill left
// it or as a deallocated block reads.
task automatic dsm_check_read(int unsigned key, int unsigned nsid, longint unsigned slba,
                              int unsigned blocks, bit pract, string what);
  wait_cmd(key);
  dsm_calls::check_read(key, nsid, slba, blocks, pract, what);
endtask
