// SGL DESCRIPTORS
// The type byte holds the descriptor type [7:4] and subtype [3:0].
localparam int unsigned SglDataBlock = 'h00;
localparam int unsigned SglBitBucket = 'h10;
localparam int unsigned SglSegment = 'h20;
localparam int unsigned SglLastSegment = 'h30;
localparam int unsigned SglKeyed = 'h40;
localparam int unsigned SglTransport = 'h50;
localparam int unsigned SglReserved = 'h60;
localparam int unsigned SglVendor = 'hF0;

localparam int unsigned PsdtPrp = 0;
localparam int unsigned PsdtSglBuffer = 1;  // MPTR is a contiguous buffer
localparam int unsigned PsdtSglDesc = 2;  // MPTR points to one descriptor

typedef struct {
  longint unsigned addr;
  int unsigned     len;
  int unsigned     kind;
} sgl_desc_t;

// LAYOUT PLAN
// A plan is the list of data blocks and bit buckets in transfer order and
// the number of them in each segment. No segments means SGL1 is the only
// piece. Extra descriptors after the transfer are placed but never reached.
sgl_desc_t       sgl_pieces        [$];
int unsigned     sgl_counts        [$];
bit              sgl_cross_pages = 0;  // place every segment across a 4 KiB boundary

// where the last build put things, for tests that break them
longint unsigned sgl_piece_addr    [$];  // descriptor of each piece, 0 for SGL1
longint unsigned sgl_segment_addr  [$];
int unsigned     sgl_segment_len   [$];
longint unsigned sgl_link_addr     [$];  // descriptor at the end of segment i
longint unsigned sgl_piece_start   [$];  // stream position of each piece
bit      [127:0] sgl_first;
longint unsigned sgl_meta_base;  // separate metadata buffer of the last command
longint unsigned sgl_meta_desc;  // MPTR descriptor of the last PSDT 10b command

// ARENAS
// Pieces are packed into runs of data pages with random gaps, so they land
// at any byte address and cross pages. Each run is checked whole.
longint unsigned sgl_arena_next;
longint unsigned sgl_arena_end;

function automatic longint unsigned sgl_arena(int unsigned len, int unsigned align = 1);
  return host_calls::sgl_arena(len, align);
endfunction

// A segment of len bytes at a qword address, across a page boundary when
// sgl_cross_pages is set.
function automatic longint unsigned sgl_segment_place(int unsigned len);
  longint unsigned base;
  int unsigned     pages;
  if (!sgl_cross_pages) return sgl_arena(len, 8);
  pages = (len + 4095) / 4096 + 1;
  base  = alloc_pages(pages);
  fill_random(base, pages * 4096);
  for (int unsigned p = 0; p < pages; p++) check_pages.push_back(base + p * 4096);
  // at least one descriptor on each side of the boundary when there are two
  return base + 4096 - 8 * host_rng.range(1, (len > 16) ? (len - 16) / 8 : 1);
endfunction

// PLANS
function automatic void sgl_plan_clear();
  sgl_pieces.delete();
  sgl_counts.delete();
endfunction

function automatic void sgl_add(longint unsigned addr, int unsigned len, int unsigned kind);
  sgl_desc_t desc;
  desc.addr = addr;
  desc.len  = len;
  desc.kind = kind;
  sgl_pieces.push_back(desc);
endfunction

function automatic void sgl_add_data(int unsigned len);
  sgl_add(sgl_arena(len), len, SglDataBlock);
endfunction

function automatic void sgl_add_bucket(int unsigned len);
  sgl_add(0, len, SglBitBucket);
endfunction

// One data block for the whole transfer in SGL1.
function automatic void sgl_plan_single(int unsigned bytes);
  sgl_plan_clear();
  sgl_add_data(bytes);
endfunction

// Pieces of a fixed size, with segments of per_segment pieces.
function automatic void sgl_plan_even(int unsigned bytes, int unsigned piece,
                                      int unsigned per_segment);
  sgl_plan_clear();
  for (int unsigned done = 0; done < bytes; done += piece)
  sgl_add_data((bytes - done < piece) ? bytes - done : piece);
  sgl_split(per_segment);
endfunction

// Segments of per_segment pieces each, the last one taking the rest.
function automatic void sgl_split(int unsigned per_segment);
  int unsigned left;
  sgl_counts.delete();
  left = sgl_pieces.size();
  while (left != 0) begin
    sgl_counts.push_back((left < per_segment) ? left : per_segment);
    left -= sgl_counts[$];
  end
endfunction

// Random pieces: mostly tens to hundreds of bytes, some single bytes, some
// whole pages, a few of length 0, and bit buckets on reads. Segments are
// cut at random.
function automatic void sgl_plan_random(int unsigned bytes, bit to_host, int unsigned bucket_percent = 15);
  int unsigned done;
  int unsigned left;
  sgl_plan_clear();
  done = 0;
  while (done < bytes) begin
    int unsigned len;
    int unsigned pick;
    pick = host_rng.range(0, 99);
    if (pick < 10) len = host_rng.range(1, 16);
    else if (pick < 70) len = host_rng.range(17, 700);
    else if (pick < 90) len = host_rng.range(701, 3000);
    else len = host_rng.range(3001, 9000);
    if (len > bytes - done) len = bytes - done;
    if (host_rng.chance(4)) sgl_add(sgl_arena(1), 0, SglDataBlock);
    if (to_host && host_rng.chance(bucket_percent)) sgl_add_bucket(len);
    else sgl_add_data(len);
    done += len;
  end
  // the last piece may run past the transfer
  if (host_rng.chance(20) && sgl_pieces[$].kind == SglDataBlock) begin
    int unsigned extra;
    extra = host_rng.range(1, 300);
    sgl_pieces[$].addr = sgl_arena(sgl_pieces[$].len + extra);
    sgl_pieces[$].len += extra;
  end
  if (sgl_pieces.size() == 1 && host_rng.chance(50)) return;
  sgl_counts.delete();
  left = sgl_pieces.size();
  while (left != 0) begin
    int unsigned take;
    take = host_rng.chance(20) ? host_rng.range(1, 40) : host_rng.range(1, 6);
    if (take > left) take = left;
    sgl_counts.push_back(take);
    left -= take;
  end
endfunction

// BUILD
// A descriptor that is wrong in some way other than being a segment, which
// a read-ahead could follow.
function automatic sgl_desc_t sgl_junk();
  int unsigned kinds[6];
  kinds = '{SglBitBucket, SglKeyed, SglTransport, SglReserved, SglVendor, SglDataBlock | 1};
  return sgl_desc({host_rng.next32(), host_rng.next32()}, host_rng.next32(),
                  kinds[host_rng.range(0, 5)]);
endfunction

function automatic void sgl_write_desc(longint unsigned addr, sgl_desc_t desc);
  host_write32(addr, desc.addr[31:0]);
  host_write32(addr + 4, desc.addr[63:32]);
  host_write32(addr + 8, desc.len);
  host_write32(addr + 12, desc.kind << 24);
endfunction

function automatic sgl_desc_t sgl_desc(longint unsigned addr, int unsigned len, int unsigned kind);
  sgl_desc_t desc;
  desc.addr = addr;
  desc.len  = len;
  desc.kind = kind;
  return desc;
endfunction

// Writes the segments of the plan into host memory and returns SGL1. Each
// segment but the last ends in a descriptor pointing to the next, of type
// Last Segment when the next is the last one.
function automatic bit [127:0] sgl_build(int unsigned junk_after = 0);
  return host_calls::sgl_build(junk_after);
endfunction

// Host address of a transfer byte in the last build, or all ones in a bucket.
function automatic longint unsigned sgl_stream_addr(longint unsigned pos);
  for (int i = sgl_pieces.size() - 1; i >= 0; i--) begin
    if (sgl_piece_start[i] <= pos && pos < sgl_piece_start[i] + sgl_pieces[i].len) begin
      if (sgl_pieces[i].kind != SglDataBlock) return '1;
      return sgl_pieces[i].addr + (pos - sgl_piece_start[i]);
    end
  end
  return '1;
endfunction

// SEPARATE METADATA
// PSDT 01b gets a byte address, PSDT 10b a descriptor of at least the
// buffer's length.
function automatic longint unsigned sgl_meta(int unsigned psdt, int unsigned bytes);
  longint unsigned desc;
  sgl_meta_base = sgl_arena(bytes + 300);
  if (psdt == PsdtSglBuffer) return sgl_meta_base;
  desc = sgl_arena(16, 8);
  sgl_meta_desc = desc;
  sgl_write_desc(desc, sgl_desc(sgl_meta_base, bytes + host_rng.range(0, 3) * 100, SglDataBlock));
  return desc + host_rng.range(0, 7);
endfunction

// COMMANDS
// A Read, Write or Compare whose data goes through the last built SGL.
task automatic sgl_submit(int unsigned sqid, int unsigned opcode, int unsigned nsid,
                          longint unsigned slba, int unsigned blocks, int unsigned psdt,
                          output int unsigned key, input longint unsigned mptr = 0,
                          input int unsigned cdw12_extra = 0, input int unsigned cdw14 = 0,
                          input int unsigned cdw15 = 0, input bit ring = 1,
                          input int unsigned cdw3 = 0);
  sqe_t sqe;
  sqe_init(sqe, opcode, nsid);
  sqe[0] |= psdt << 14;
  sqe[3] = cdw3;
  sqe_lba(sqe, slba, blocks);
  sqe[12] |= cdw12_extra;
  sqe[14] = cdw14;
  sqe[15] = cdw15;
  sqe[6]  = sgl_first[31:0];
  sqe[7]  = sgl_first[63:32];
  sqe[8]  = sgl_first[95:64];
  sqe[9]  = sgl_first[127:96];
  sqe_mptr(sqe, mptr);
  if (nsid >= 1 && nsid <= NumNs) begin
    media_check_ns.push_back(nsid);
    media_check_lba.push_back(slba);
    media_check_count.push_back(blocks);
  end
  cover_sgl(opcode, psdt, sgl_counts.size());
  submit(sqid, sqe, key, ring);
endtask

// A whole command: a random or given layout, separate metadata when the
// format needs it, and PI in the host buffer when host_pi is set.
task automatic sgl_io(int unsigned sqid, int unsigned opcode, int unsigned nsid,
                      longint unsigned slba, int unsigned blocks, output int unsigned key,
                      input int unsigned psdt = PsdtSglBuffer, input bit random_layout = 1,
                      input int unsigned cdw12_extra = 0, input int unsigned cdw14 = 0,
                      input int unsigned cdw15 = 0, input bit host_pi = 0, input bit ring = 1,
                      input int unsigned cdw3 = 0);
  host_calls::sgl_io(sqid, opcode, nsid, slba, blocks, key, psdt, random_layout, cdw12_extra, cdw14, cdw15, host_pi, ring, cdw3);
endtask

// Valid PI in the host buffer of the last build: in the data stream with
// extended LBAs, else in the separate buffer at sgl_meta_base. The space
// comes from the tag field tag as in pi_space.
function automatic void sgl_host_pi(int unsigned nsid, int unsigned blocks, longint unsigned tag,
                                    int unsigned apptag);
  int unsigned n;
  int unsigned data_bytes;
  int unsigned ms;
  int unsigned pi_offset;
  int unsigned stride;
  n = nsid - 1;
  data_bytes = ns_data_bytes(nsid);
  ms = ns_ms[n];
  pi_offset = ns_pi_offset(nsid);
  stride = ns_ext[n] ? data_bytes + ms : data_bytes;
  for (int unsigned i = 0; i < blocks; i++) begin
    longint unsigned       guard;
    bit              [7:0] pi   [16];
    guard = guard_start(nsid);
    for (int unsigned b = 0; b < pi_offset; b++) begin
      longint unsigned addr;
      if (b < data_bytes || ns_ext[n]) addr = sgl_stream_addr(i * stride + b);
      else addr = sgl_meta_base + i * ms + (b - data_bytes);
      guard = guard_byte(nsid, guard, u_mem.read8(addr));
    end
    pi_pack(nsid, guard_final(nsid, guard), apptag, pi_space(nsid, tag, i), pi);
    for (int b = 0; b < ns_pi_bytes(nsid); b++) begin
      longint unsigned addr;
      if (ns_ext[n]) addr = sgl_stream_addr(i * stride + pi_offset + b);
      else addr = sgl_meta_base + i * ms + (pi_offset - data_bytes) + b;
      u_mem.write8(addr, pi[b]);
      pm_host_write8(addr, pi[b]);
    end
  end
endfunction

// COVERAGE
covergroup cg_sgl with function sample (int unsigned opcode, int unsigned psdt,
                                        int unsigned segments);
  option.per_instance = 1;
  cp_opcode: coverpoint opcode {
    bins read = {pln_pkg::OPC_NVM_READ};
    bins write = {pln_pkg::OPC_NVM_WRITE};
    bins compare = {pln_pkg::OPC_NVM_COMPARE};
  }
  cp_psdt: coverpoint psdt {bins buffer = {PsdtSglBuffer}; bins desc = {PsdtSglDesc};}
  cp_segments: coverpoint segments {
    bins sgl1 = {0};
    bins one = {1};
    bins two = {2};
    bins chain = {[3 : $]};
  }
  x_all: cross cp_opcode, cp_psdt, cp_segments;
endgroup

cg_sgl cover_sgl_cg = new();

function automatic void cover_sgl(int unsigned opcode, int unsigned psdt, int unsigned segments);
  cover_sgl_cg.sample(opcode, psdt, segments);
endfunction
