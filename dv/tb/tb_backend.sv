module tb_backend #(
    parameter int unsigned NumNs = 16
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         desc_valid,
    output logic         desc_ready,
    input  logic [  3:0] desc_op,
    input  logic [  8:0] desc_tag,
    input  logic [  3:0] desc_ns,
    input  logic [ 63:0] desc_slba,
    input  logic [ 15:0] desc_nlb,
    input  logic         desc_fua,
    input  logic         desc_pract,
    input  logic [  2:0] desc_prchk,
    input  logic [ 47:0] desc_srtag,
    input  logic [  1:0] desc_pif,
    input  logic [  5:0] desc_sts,
    input  logic [ 15:0] desc_lbat,
    input  logic [ 15:0] desc_lbatm,
    input  logic         wr_valid,
    output logic         wr_ready,
    input  logic [  8:0] wr_tag,
    input  logic [127:0] wr_data,
    input  logic         wr_last,
    input  logic         wr_err,
    input  logic         credit_valid,
    input  logic [  8:0] credit_tag,
    output logic         rd_valid,
    input  logic         rd_ready,
    output logic [  8:0] rd_tag,
    output logic [127:0] rd_data,
    output logic         rd_last,
    output logic         status_valid,
    input  logic         status_ready,
    output logic [  8:0] status_tag,
    output logic [  3:0] status_code,
    output logic [ 15:0] status_blk,
    output logic         alloc_valid,
    input  logic         alloc_ready,
    output logic [  8:0] alloc_tag,
    output logic [ 63:0] alloc_lba,
    output logic [  3:0] alloc_code,
    input  logic         abort_req,
    output logic         abort_ack
);
  import tb_pkg::*;

  `include "pln_model_dpi.svh"

  localparam int unsigned NumTags = 512;
  localparam int unsigned TagFlushAll = 'h1FF;

  typedef enum int unsigned {
    OP_READ = 0,
    OP_WRITE = 1,
    OP_COMPARE = 2,
    OP_WRITE_ZEROES = 3,
    OP_FLUSH = 4,
    OP_FLUSH_ALL = 5,
    OP_CANCEL = 6,
    OP_DEALLOCATE = 7,
    OP_APPEND = 8
  } op_e;

  typedef enum int unsigned {
    ST_SUCCESS = 0,
    ST_WRITE_FAULT = 1,
    ST_UNREC_READ = 2,
    ST_COMPARE_FAIL = 3,
    ST_ABORTED = 4,
    ST_ZONE_BOUNDARY = 5,
    ST_ZONE_FULL = 6,
    ST_ZONE_READ_ONLY = 7,
    ST_ZONE_OFFLINE = 8,
    ST_ZONE_INVALID_WRITE = 9,
    ST_ZONE_TOO_MANY_ACTIVE = 10,
    ST_ZONE_TOO_MANY_OPEN = 11
  } code_e;

  typedef struct {
    bit              active;
    op_e             op;
    int unsigned     ns;
    longint unsigned slba;
    int unsigned     blocks;     // ranges of a Deallocate
    bit              pract;
    longint unsigned srtag;
    int unsigned     lbat;
    int unsigned     credits;    // granted, not yet queued for delivery
    int unsigned     queued;     // blocks queued or sent on be_rd
    int unsigned     sent;       // blocks fully sent on be_rd
    int unsigned     received;   // blocks taken on be_wr, or beats of a range list
    bit              cancelled;
    bit              done;       // status decided
    code_e           code;
    int unsigned     fail_blk;
    bit              failed;
    bit              answered;   // an append's allocation was taken
    bit              alloc_ok;
    longint unsigned alba;
  } cmd_t;

  typedef struct {
    int unsigned     tag;
    int unsigned     blk;
    longint unsigned due;
  } job_t;

  typedef struct {
    int unsigned     tag;
    code_e           code;
    int unsigned     blk;
    longint unsigned due;
  } status_t;

  // SETTINGS, changed by tests
  int unsigned latency_min = 10;  // credit to first beat and last block to status
  int unsigned latency_max = 80;
  int unsigned ready_percent = 85;
  int unsigned wr_ready_percent = 85;
  int unsigned valid_percent = 90;

  // NAMESPACE FORMATS, index is NSID minus one
  bit fmt_lba4k[NumNs];
  int unsigned fmt_ms[NumNs];
  int unsigned fmt_pit[NumNs];
  bit fmt_pi_first[NumNs];
  bit fmt_pi64[NumNs];
  int unsigned fmt_sts[NumNs];
  longint unsigned fmt_nsze[NumNs];

  // CRC-64 guards of zero bytes, key is the byte count
  longint unsigned zero_guard[int unsigned];

  // MEDIA, key is {ns, lba, dword}
  // A block holds data once its key with dword 0 is in written, and reads as
  // deallocated otherwise.
  bit [31:0] media[longint unsigned];
  bit written[longint unsigned];
  int unsigned fault[longint unsigned];  // 1 unrecovered read, 2 write fault

  // STATE
  cmd_t cmds[NumTags];
  job_t jobs[$];
  status_t statuses[$];
  bit [127:0] frame[$];
  int unsigned frame_tag;
  int unsigned frame_beat;
  bit frame_busy;
  bit [127:0] wr_block[$];
  int unsigned wr_block_tag;
  bit status_busy;
  bit status_taken[NumTags];  // status taken, no new descriptor for the tag since
  longint unsigned status_cycle[NumTags];  // when the status of the tag was last taken
  bit cancel_flagged;  // the cancel on be_desc was reported
  longint unsigned cycle;
  tb_rng rng;

  // OBSERVATION
  int unsigned desc_count[16];
  int unsigned read_blocks;
  int unsigned write_blocks;
  int unsigned errors;
  bit abort_seen;
  bit abort_hold;  // a test keeps abort_ack low while set
  bit status_hold;  // a test keeps statuses back while set, except during an abort

  initial begin
    rng = new(plusarg_int("seed", 1), 41);
    foreach (fmt_ms[n]) begin
      fmt_lba4k[n] = 0;
      fmt_ms[n] = 0;
      fmt_pit[n] = 0;
      fmt_pi_first[n] = 0;
      fmt_pi64[n] = 0;
      fmt_sts[n] = 0;
      fmt_nsze[n] = 0;
    end
    foreach (desc_count[i]) desc_count[i] = 0;
  end

  function automatic void fail(string text);
    errors++;
    $error("backend: %s", text);
  endfunction

  function automatic void set_format(int unsigned ns, bit lba4k, int unsigned ms, int unsigned pit,
                                     bit pi_first, bit pi64 = 0, int unsigned sts = 0);
    fmt_lba4k[ns] = lba4k;
    fmt_ms[ns] = ms;
    fmt_pit[ns] = pit;
    fmt_pi_first[ns] = pi_first;
    fmt_pi64[ns] = pi64;
    fmt_sts[ns] = sts;
  endfunction

  function automatic void set_size(int unsigned ns, longint unsigned nsze);
    fmt_nsze[ns] = nsze;
  endfunction

  function automatic int unsigned pi_bytes(int unsigned ns);
    return fmt_pi64[ns] ? 16 : 8;
  endfunction

  // reference tag bits of the storage and reference space
  function automatic longint unsigned ref_mask(int unsigned ns);
    int unsigned width;
    width = fmt_pi64[ns] ? 48 - fmt_sts[ns] : 32;
    return (64'd1 << width) - 1;
  endfunction

  function automatic longint unsigned zero_crc64(int unsigned bytes);
    longint unsigned crc;
    if (zero_guard.exists(bytes)) return zero_guard[bytes];
    crc = pm_crc64_start();
    for (int unsigned i = 0; i < bytes; i++) crc = pm_crc64_byte(crc, 0);
    zero_guard[bytes] = pm_crc64_final(crc);
    return zero_guard[bytes];
  endfunction

  function automatic int unsigned block_bytes(int unsigned ns);
    return (fmt_lba4k[ns] ? 4096 : 512) + fmt_ms[ns];
  endfunction

  function automatic int unsigned block_beats(int unsigned ns);
    return (block_bytes(ns) + 15) / 16;
  endfunction

  function automatic longint unsigned key(int unsigned ns, longint unsigned lba,
                                          int unsigned dword);
    return (longint'(ns) << 60) | (lba[47:0] << 12) | dword;
  endfunction

  // MEDIA ACCESS
  // A deallocated or never-written block reads as zeros with the PI field
  // all FFh, in the format the namespace has at the read.
  function automatic int unsigned blank32(int unsigned ns, int unsigned offset);
    int unsigned pi_offset;
    int unsigned data;
    data = 0;
    if (fmt_pit[ns] == 0 || fmt_ms[ns] < pi_bytes(ns)) return 0;
    pi_offset = (fmt_lba4k[ns] ? 4096 : 512) + (fmt_pi_first[ns] ? 0 : fmt_ms[ns] - pi_bytes(ns));
    for (int unsigned b = 0; b < 4; b++)
    if (offset + b >= pi_offset && offset + b < pi_offset + pi_bytes(ns)) data[8*b+:8] = 8'hFF;
    return data;
  endfunction

  function automatic int unsigned media_read32(int unsigned ns, longint unsigned lba,
                                               int unsigned offset);
    longint unsigned k;
    if (!written.exists(key(ns, lba, 0))) return blank32(ns, offset);
    k = key(ns, lba, offset / 4);
    return media.exists(k) ? media[k] : 0;
  endfunction

  // The first write to a deallocated block starts from what it reads.
  function automatic void media_write32(int unsigned ns, longint unsigned lba, int unsigned offset,
                                        int unsigned data);
    if (!written.exists(key(ns, lba, 0))) begin
      for (int unsigned o = 0; o < block_bytes(ns); o += 4) media[key(ns, lba, o/4)] = blank32(ns, o);
      written[key(ns, lba, 0)] = 1;
    end
    media[key(ns, lba, offset/4)] = data;
  endfunction

  // a whole block follows, so nothing needs to be filled first
  function automatic void block_written(int unsigned ns, longint unsigned lba);
    written[key(ns, lba, 0)] = 1;
  endfunction

  // Keys hold 48 LBA bits, so a long range is matched on those bits.
  function automatic void deallocate(int unsigned ns, longint unsigned slba, longint unsigned count);
    longint unsigned lbas[$];
    if (count <= written.num()) begin
      for (longint unsigned i = 0; i < count; i++)
      if (written.exists(key(ns, slba + i, 0))) lbas.push_back(slba + i);
    end else begin
      foreach (written[k]) begin
        longint unsigned lba;
        lba = (k >> 12) & 64'hFFFF_FFFF_FFFF;
        if ((k >> 60) == ns && ((lba - slba) & 64'hFFFF_FFFF_FFFF) < count) lbas.push_back(lba);
      end
    end
    foreach (lbas[i]) begin
      written.delete(key(ns, lbas[i], 0));
      for (int unsigned o = 0; o < block_bytes(ns); o += 4) media.delete(key(ns, lbas[i], o / 4));
    end
  endfunction

  function automatic void set_fault(int unsigned ns, longint unsigned lba, int unsigned kind);
    if (kind == 0) fault.delete(key(ns, lba, 0));
    else fault[key(ns, lba, 0)] = kind;
  endfunction

  function automatic int unsigned fault_of(int unsigned ns, longint unsigned lba);
    longint unsigned k;
    k = key(ns, lba, 0);
    return fault.exists(k) ? fault[k] : 0;
  endfunction

  // Write Zeroes metadata: a generated PI with PRACT on a PI namespace, zero otherwise.
  // The guard covers the zero bytes ahead of the PI.
  function automatic void write_zero_block(int unsigned tag, int unsigned index);
    int unsigned     ns;
    longint unsigned lba;
    int unsigned     data_bytes;
    int unsigned     pi_offset;
    ns = cmds[tag].ns;
    lba = cmds[tag].slba + index;
    data_bytes = fmt_lba4k[ns] ? 4096 : 512;
    block_written(ns, lba);
    for (int unsigned offset = 0; offset < block_bytes(ns); offset += 4)
    media_write32(ns, lba, offset, 0);
    if (cmds[tag].pract && fmt_pit[ns] != 0 && fmt_ms[ns] >= pi_bytes(ns)) begin
      bit              [ 7:0] pi   [16];
      bit              [63:0] guard;
      bit              [47:0] space;
      longint unsigned        mask;
      pi_offset = data_bytes + (fmt_pi_first[ns] ? 0 : fmt_ms[ns] - pi_bytes(ns));
      mask = ref_mask(ns);
      if (fmt_pit[ns] == 3) space = cmds[tag].srtag & mask;
      else space = (cmds[tag].srtag + index) & mask;
      if (fmt_pi64[ns]) space |= cmds[tag].srtag & ~mask;
      guard = fmt_pi64[ns] ? zero_crc64(pi_offset) : 0;
      foreach (pi[b]) pi[b] = 0;
      if (fmt_pi64[ns]) begin
        for (int b = 0; b < 8; b++) pi[b] = guard[63-8*b-:8];
        pi[8] = cmds[tag].lbat[15:8];
        pi[9] = cmds[tag].lbat[7:0];
        for (int b = 0; b < 6; b++) pi[10+b] = space[47-8*b-:8];
      end else begin
        pi[2] = cmds[tag].lbat[15:8];
        pi[3] = cmds[tag].lbat[7:0];
        for (int b = 0; b < 4; b++) pi[4+b] = space[31-8*b-:8];
      end
      // bytes are most significant first, dwords little endian
      for (int unsigned b = 0; b < pi_bytes(ns); b += 4)
      media_write32(ns, lba, pi_offset + b, {pi[b+3], pi[b+2], pi[b+1], pi[b]});
    end
  endfunction

  // The PI format and STS of a data descriptor are those of its namespace,
  // and a 16-bit guard command has no tag bits above CDW14.
  function automatic void check_desc_format(int unsigned tag);
    int unsigned ns;
    int unsigned pif;
    int unsigned sts;
    ns  = desc_ns;
    pif = (fmt_pit[ns] != 0 && fmt_pi64[ns]) ? 2 : 0;
    sts = (fmt_pit[ns] != 0 && fmt_pi64[ns]) ? fmt_sts[ns] : 0;
    if (desc_pif != pif || desc_sts != sts)
      fail($sformatf("tag %0h ns %0d: descriptor PIF %0d STS %0d, expected %0d and %0d", tag, ns,
                     desc_pif, desc_sts, pif, sts));
    if (fmt_pit[ns] != 0 && !fmt_pi64[ns] && desc_srtag[47:32] != 0)
      fail($sformatf("tag %0h ns %0d: tag field %h on a 16-bit guard namespace", tag, ns,
                     desc_srtag));
  endfunction

  // A Deallocate carries its tag, namespace and NR alone.
  function automatic void check_desc_dealloc(int unsigned tag);
    if (desc_slba != 0 || desc_nlb[15:8] != 0 || desc_fua || desc_pract || desc_prchk != 0 ||
        desc_srtag != 0 || desc_pif != 0 || desc_sts != 0 || desc_lbat != 0 || desc_lbatm != 0)
      fail($sformatf({"tag %0h: Deallocate with slba %h nlb %h fua %b pract %b prchk %b srtag %h ",
                      "pif %0d sts %0d lbat %h lbatm %h"}, tag, desc_slba, desc_nlb, desc_fua,
                     desc_pract, desc_prchk, desc_srtag, desc_pif, desc_sts, desc_lbat, desc_lbatm));
  endfunction

  function automatic void finish(int unsigned tag, code_e code, int unsigned blk);
    status_t status;
    cmds[tag].done = 1;
    status.tag = tag;
    status.code = code;
    // the block number of an aborted status is don't care
    status.blk = (code == ST_ABORTED) ? rng.range(0, 'hFFFF) : blk;
    status.due = cycle + rng.range(latency_min, latency_max);
    foreach (statuses[i]) if (statuses[i].due > status.due) status.due = statuses[i].due;
    statuses.push_back(status);
  endfunction

  // ZONES
  // A zoned namespace has zones of 2^zse blocks whose capacity is the zone
  // size, the last ending at NSZE. A zone missing from the table is empty
  // with its write pointer at its start.
  localparam int unsigned ZoneEmpty = 'h1;
  localparam int unsigned ZoneImplicitOpen = 'h2;
  localparam int unsigned ZoneExplicitOpen = 'h3;
  localparam int unsigned ZoneClosed = 'h4;
  localparam int unsigned ZoneReadOnly = 'hD;
  localparam int unsigned ZoneFull = 'hE;
  localparam int unsigned ZoneOffline = 'hF;

  typedef struct {
    int unsigned     state;
    longint unsigned wp;
  } zone_t;

  typedef struct {
    int unsigned     tag;
    longint unsigned due;
    bit              held;
  } answer_t;

  typedef struct {
    int unsigned     tag;
    longint unsigned lba;
    int unsigned     code;
  } inject_t;

  bit          zone_on          [NumNs];
  int unsigned zone_shift       [NumNs];
  int unsigned zone_max_active  [NumNs];  // 0 for no limit
  int unsigned zone_max_open    [NumNs];
  zone_t       zones            [longint unsigned];  // key zone_key
  int unsigned forced_codes     [longint unsigned][$];  // by zone_key, used first to last

  // ANSWER SETTINGS, changed by tests
  int unsigned alloc_delay_min = 0;  // descriptor to answer, in cycles
  int unsigned alloc_delay_max = 200;
  bit          alloc_hold = 0;  // new answers wait for alloc_release

  // ANSWER STATE
  answer_t answers[$];
  inject_t injects[$];
  bit alloc_busy;  // an answer is on the wire
  bit alloc_injected;  // and it was injected
  int unsigned alloc_ready_low;
  int unsigned answer_count;  // answers taken, injected ones apart
  int unsigned inject_taken;
  longint unsigned inject_taken_cycle;

  function automatic longint unsigned zone_key(int unsigned ns, longint unsigned lba);
    return (longint'(ns) << 56) | ((lba >> zone_shift[ns]) & 64'h00FF_FFFF_FFFF_FFFF);
  endfunction

  function automatic longint unsigned zone_size(int unsigned ns);
    return 64'd1 << zone_shift[ns];
  endfunction

  function automatic longint unsigned zone_start(int unsigned ns, longint unsigned lba);
    return lba & ~(zone_size(ns) - 1);
  endfunction

  function automatic longint unsigned zone_end(int unsigned ns, longint unsigned zslba);
    longint unsigned last;
    last = zslba + zone_size(ns);
    return (last > fmt_nsze[ns]) ? fmt_nsze[ns] : last;
  endfunction

  function automatic zone_t zone_get(int unsigned ns, longint unsigned zslba);
    zone_t zone;
    if (zones.exists(zone_key(ns, zslba))) return zones[zone_key(ns, zslba)];
    zone.state = ZoneEmpty;
    zone.wp = zone_start(ns, zslba);
    return zone;
  endfunction

  function automatic int unsigned zone_state_of(int unsigned ns, longint unsigned zslba);
    zone_t zone;
    zone = zone_get(ns, zslba);
    return zone.state;
  endfunction

  function automatic longint unsigned zone_wp_of(int unsigned ns, longint unsigned zslba);
    zone_t zone;
    zone = zone_get(ns, zslba);
    return zone.wp;
  endfunction

  function automatic void zone_put(int unsigned ns, longint unsigned zslba, zone_t zone);
    zones[zone_key(ns, zslba)] = zone;
  endfunction

  // A new ZONED or ZSE empties every zone of the namespace.
  function automatic void set_zoned(int unsigned ns, bit zoned, int unsigned zse);
    longint unsigned keys[$];
    if (zone_on[ns] == zoned && (!zoned || zone_shift[ns] == zse)) return;
    foreach (zones[k]) if ((k >> 56) == ns) keys.push_back(k);
    foreach (keys[i]) zones.delete(keys[i]);
    zone_on[ns] = zoned;
    zone_shift[ns] = zoned ? zse : 0;
  endfunction

  function automatic void set_zone_limits(int unsigned ns, int unsigned max_active,
                                          int unsigned max_open);
    zone_max_active[ns] = max_active;
    zone_max_open[ns] = max_open;
  endfunction

  function automatic void zone_set_state(int unsigned ns, longint unsigned zslba,
                                         int unsigned state, longint wp);
    zone_t zone;
    zone = zone_get(ns, zslba);
    zone.state = state;
    if (wp >= 0) zone.wp = wp;
    else if (state == ZoneEmpty) zone.wp = zone_start(ns, zslba);
    else if (state == ZoneFull) zone.wp = zone_end(ns, zone_start(ns, zslba));
    zone_put(ns, zslba, zone);
  endfunction

  function automatic void zone_counts(int unsigned ns, output int unsigned active,
                                      output int unsigned open);
    active = 0;
    open   = 0;
    foreach (zones[k]) begin
      if ((k >> 56) != ns) continue;
      if (zones[k].state == ZoneImplicitOpen || zones[k].state == ZoneExplicitOpen) open++;
      if (zones[k].state == ZoneImplicitOpen || zones[k].state == ZoneExplicitOpen ||
          zones[k].state == ZoneClosed)
        active++;
    end
  endfunction

  // A zone that is closed with nothing written returns to empty.
  function automatic void zone_close(inout zone_t zone, input longint unsigned zslba);
    zone.state = (zone.wp == zslba) ? ZoneEmpty : ZoneClosed;
  endfunction

  // Opening for a write (explicit 0) or an Open action. When the open
  // resources are used up, the implicitly opened zone with the lowest ZSLBA
  // is closed. Nothing changes on a failure.
  function automatic int unsigned zone_open(int unsigned ns, longint unsigned zslba,
                                            bit explicit_open);
    zone_t           zone;
    int unsigned     active;
    int unsigned     open;
    longint unsigned victim;
    bit              found;
    zone = zone_get(ns, zslba);
    if (zone.state == ZoneImplicitOpen || zone.state == ZoneExplicitOpen) begin
      if (explicit_open) zone.state = ZoneExplicitOpen;
      zone_put(ns, zslba, zone);
      return 0;
    end
    zone_counts(ns, active, open);
    if (zone.state == ZoneEmpty && zone_max_active[ns] != 0 && active >= zone_max_active[ns])
      return ST_ZONE_TOO_MANY_ACTIVE;
    if (zone_max_open[ns] != 0 && open >= zone_max_open[ns]) begin
      found = 0;
      foreach (zones[k]) begin
        longint unsigned start;
        start = (k & 64'h00FF_FFFF_FFFF_FFFF) << zone_shift[ns];
        if ((k >> 56) == ns && start != zslba && zones[k].state == ZoneImplicitOpen &&
            (!found || start < victim)) begin
          victim = start;
          found  = 1;
        end
      end
      if (!found) return ST_ZONE_TOO_MANY_OPEN;
      begin
        zone_t closing;
        closing = zone_get(ns, victim);
        zone_close(closing, victim);
        zone_put(ns, victim, closing);
      end
    end
    zone.state = explicit_open ? ZoneExplicitOpen : ZoneImplicitOpen;
    zone_put(ns, zslba, zone);
    return 0;
  endfunction

  function automatic void zone_advance(int unsigned ns, longint unsigned zslba,
                                       int unsigned blocks);
    zone_t zone;
    zone = zone_get(ns, zslba);
    zone.wp += blocks;
    if (zone.wp >= zone_end(ns, zslba)) zone.state = ZoneFull;
    zone_put(ns, zslba, zone);
  endfunction

  function automatic int unsigned zone_state_code(int unsigned state);
    case (state)
      ZoneOffline: return ST_ZONE_OFFLINE;
      ZoneReadOnly: return ST_ZONE_READ_ONLY;
      ZoneFull: return ST_ZONE_FULL;
      default: return 0;
    endcase
  endfunction

  // A Write or Write Zeroes: zone state, the zone's end, the write pointer,
  // then the resources.
  function automatic int unsigned zone_write(int unsigned ns, longint unsigned slba,
                                             int unsigned blocks);
    longint unsigned zslba;
    zone_t           zone;
    int unsigned     code;
    zslba = zone_start(ns, slba);
    zone  = zone_get(ns, zslba);
    code  = zone_state_code(zone.state);
    if (code != 0) return code;
    if (slba + blocks > zone_end(ns, zslba)) return ST_ZONE_BOUNDARY;
    if (slba != zone.wp) return ST_ZONE_INVALID_WRITE;
    code = zone_open(ns, zslba, 0);
    if (code != 0) return code;
    zone_advance(ns, zslba, blocks);
    return 0;
  endfunction

  function automatic int unsigned zone_allocate(int unsigned ns, longint unsigned zslba,
                                                int unsigned blocks, output longint unsigned alba);
    zone_t       zone;
    int unsigned code;
    alba = 0;
    zone = zone_get(ns, zslba);
    code = zone_state_code(zone.state);
    if (code != 0) return code;
    if (zone.wp + blocks > zone_end(ns, zslba)) return ST_ZONE_BOUNDARY;
    code = zone_open(ns, zslba, 0);
    if (code != 0) return code;
    alba = zone.wp;
    zone_advance(ns, zslba, blocks);
    return 0;
  endfunction

  function automatic void force_code(int unsigned ns, longint unsigned zslba, int unsigned code,
                                     int unsigned count);
    for (int unsigned i = 0; i < count; i++) forced_codes[zone_key(ns, zslba)].push_back(code);
  endfunction

  function automatic void alloc_release(int tag);
    foreach (answers[i]) if (tag < 0 || answers[i].tag == tag) answers[i].held = 0;
  endfunction

  function automatic void inject_answer(int unsigned tag, longint unsigned lba, int unsigned code);
    inject_t inject;
    inject.tag  = tag;
    inject.lba  = lba;
    inject.code = code;
    injects.push_back(inject);
  endfunction

  // An append descriptor of the zone that waits for its answer, or -1
  function automatic int waiting_tag(int unsigned ns, longint unsigned zslba);
    foreach (answers[i]) begin
      int unsigned tag;
      tag = answers[i].tag;
      if (cmds[tag].active && cmds[tag].ns == ns && cmds[tag].slba == zslba) return tag;
    end
    return -1;
  endfunction

  // ZONE MANAGEMENT, as firmware carries it out
  // Returns the completion status, DNR in bit 14.
  localparam int unsigned StZoneInvalidTransition = 'h41BF;
  localparam int unsigned StZoneReadOnlyAction = 'h41BA;
  localparam int unsigned StZoneOfflineAction = 'h41BB;

  function automatic int unsigned zone_status_of(int unsigned code);
    case (code)
      ST_ZONE_BOUNDARY: return 'h41B8;
      ST_ZONE_FULL: return 'h41B9;
      ST_ZONE_READ_ONLY: return 'h41BA;
      ST_ZONE_OFFLINE: return 'h41BB;
      ST_ZONE_INVALID_WRITE: return 'h41BC;
      ST_ZONE_TOO_MANY_ACTIVE: return 'h01BD;
      ST_ZONE_TOO_MANY_OPEN: return 'h01BE;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned zone_action(int unsigned ns, longint unsigned zslba,
                                              int unsigned action);
    zone_t zone;
    zone = zone_get(ns, zslba);
    if (zone.state == ZoneOffline) return StZoneOfflineAction;
    if (zone.state == ZoneReadOnly) return StZoneReadOnlyAction;
    case (action)
      1: begin
        if (zone.state == ZoneImplicitOpen || zone.state == ZoneExplicitOpen) begin
          zone_close(zone, zslba);
          zone_put(ns, zslba, zone);
        end else if (zone.state != ZoneClosed) return StZoneInvalidTransition;
        return 0;
      end
      2: begin
        zone.state = ZoneFull;
        zone.wp = zone_end(ns, zslba);
        zone_put(ns, zslba, zone);
        return 0;
      end
      3: begin
        if (zone.state == ZoneFull) return StZoneInvalidTransition;
        return zone_status_of(zone_open(ns, zslba, 1));
      end
      4: begin
        deallocate(ns, zslba, zone_size(ns));
        zone.state = ZoneEmpty;
        zone.wp = zslba;
        zone_put(ns, zslba, zone);
        return 0;
      end
      default: return 'h4002;
    endcase
  endfunction

  function automatic bit select_all_applies(int unsigned state, int unsigned action);
    case (action)
      1: return state == ZoneImplicitOpen || state == ZoneExplicitOpen;
      2: return state == ZoneImplicitOpen || state == ZoneExplicitOpen || state == ZoneClosed;
      3: return state == ZoneClosed;
      4:
      return state == ZoneImplicitOpen || state == ZoneExplicitOpen || state == ZoneClosed ||
          state == ZoneFull;
      default: return 0;
    endcase
  endfunction

  function automatic void zone_action_all(int unsigned ns, int unsigned action);
    longint unsigned starts[$];
    foreach (zones[k])
    if ((k >> 56) == ns && select_all_applies(zones[k].state, action))
      starts.push_back((k & 64'h00FF_FFFF_FFFF_FFFF) << zone_shift[ns]);
    starts.sort();
    foreach (starts[i]) void'(zone_action(ns, starts[i], action));
  endfunction

  // Report Zones data: header of 64 bytes, then a 64-byte descriptor per
  // zone from the one holding slba on whose state passes the filter.
  function automatic bit report_matches(int unsigned state, int unsigned filter);
    int unsigned states[8] = '{0, ZoneEmpty, ZoneImplicitOpen, ZoneExplicitOpen, ZoneClosed,
                               ZoneFull, ZoneReadOnly, ZoneOffline};
    return filter == 0 || states[filter] == state;
  endfunction

  function automatic void put_le(ref bit [7:0] bytes[], input int unsigned offset,
                                 input longint unsigned value);
    for (int unsigned b = 0; b < 8; b++) bytes[offset+b] = value[8*b+:8];
  endfunction

  function automatic void zone_report(int unsigned ns, longint unsigned slba, int unsigned filter,
                                      bit partial, int unsigned len, ref bit [7:0] bytes[]);
    longint unsigned total;
    longint unsigned index;
    longint unsigned counted;
    longint unsigned starts[$];
    int unsigned     fit;
    int unsigned     placed;
    int unsigned     next;
    bytes = new[len];
    foreach (bytes[b]) bytes[b] = 0;
    fit = (len < 64) ? 0 : (len - 64) / 64;
    total = (fmt_nsze[ns] + zone_size(ns) - 1) >> zone_shift[ns];
    index = slba >> zone_shift[ns];
    foreach (zones[k])
    if ((k >> 56) == ns && (k & 64'h00FF_FFFF_FFFF_FFFF) >= index)
      starts.push_back((k & 64'h00FF_FFFF_FFFF_FFFF) << zone_shift[ns]);
    starts.sort();
    counted = 0;
    placed = 0;
    next = 0;
    while (index < total) begin
      longint unsigned zslba;
      zone_t           zone;
      zslba = index << zone_shift[ns];
      if (next < starts.size() && starts[next] == zslba) next++;
      zone = zone_get(ns, zslba);
      if (report_matches(zone.state, filter)) begin
        if (placed < fit) begin
          int unsigned offset;
          offset = 64 + 64 * placed;
          bytes[offset] = 8'h02;
          bytes[offset+1] = 8'(zone.state << 4);
          put_le(bytes, offset + 8, zone_end(ns, zslba) - zslba);
          put_le(bytes, offset + 16, zslba);
          put_le(bytes, offset + 24, zone.wp);
          placed++;
        end
        counted++;
      end
      // the zones past the table are empty
      if (next == starts.size()) begin
        if (filter > 1) break;
        if (placed == fit) begin
          counted += total - index - 1;
          break;
        end
      end else if (filter > 1) begin
        index = starts[next] >> zone_shift[ns];
        continue;
      end
      index++;
    end
    if (len >= 8) put_le(bytes, 0, partial ? placed : counted);
  endfunction

  // Every zoned namespace: no block written at or above its zone's write
  // pointer. Returns the number of such blocks, reporting the first few.
  function automatic int unsigned zone_stray_blocks();
    int unsigned count;
    count = 0;
    foreach (written[k]) begin
      int unsigned     ns;
      longint unsigned lba;
      zone_t           zone;
      ns = k >> 60;
      if (ns >= NumNs || !zone_on[ns]) continue;
      lba  = (k >> 12) & 64'hFFFF_FFFF_FFFF;
      zone = zone_get(ns, zone_start(ns, lba));
      if (lba >= zone.wp) begin
        if (count < 4)
          fail($sformatf("ns %0d lba %0h written at or above the write pointer %0h", ns, lba,
                         zone.wp));
        count++;
      end
    end
    return count;
  endfunction

  // LATE CANCEL
  // The controller sends a cancel only while the command's status is not in.
  // From the edge that takes a status until a new descriptor reuses the tag,
  // a cancel of that tag could reach the wrong command, so presenting one is
  // an error, once per cancel.
  function automatic void check_cancel();
    bit taken;
    if (!(desc_valid && desc_op == OP_CANCEL)) begin
      cancel_flagged = 0;
      return;
    end
    taken = status_taken[desc_tag] || (status_valid && status_ready && status_tag == desc_tag);
    if (taken && !cancel_flagged)
      fail($sformatf("cancel of tag %0h %0d cycles after its status was taken", desc_tag,
                     status_taken[desc_tag] ? cycle - status_cycle[desc_tag] : 0));
    cancel_flagged = taken;
    if (desc_ready) cancel_flagged = 0;
  endfunction

  // DESCRIPTORS
  function automatic void take_desc();
    int unsigned tag;
    op_e         op;
    cmd_t        blank;
    tag = desc_tag;
    op  = op_e'(desc_op);
    desc_count[op]++;
    if (abort_req) fail($sformatf("descriptor tag %0h during abort", tag));
    if (op == OP_CANCEL) begin
      if (!cmds[tag].active) return;  // status already returned, ignored
      // An append keeps its answer, and the aborted status follows it.
      if (cmds[tag].op == OP_APPEND && !cmds[tag].answered) begin
        cmds[tag].cancelled = 1;
        return;
      end
      if (cmds[tag].op == OP_APPEND && !cmds[tag].alloc_ok)
        fail($sformatf("cancel of append tag %0h after its failed allocation", tag));
      if (cmds[tag].op == OP_DEALLOCATE && !cmds[tag].cancelled &&
          (cmds[tag].received != 0 || (wr_block.size() != 0 && wr_block_tag == tag)))
        fail($sformatf("cancel of Deallocate tag %0h after its frame started", tag));
      cmds[tag].cancelled = 1;
      if (!cmds[tag].done) begin
        // blocks not yet on the wire are dropped
        for (int i = jobs.size() - 1; i >= 0; i--) if (jobs[i].tag == tag) jobs.delete(i);
        if (!(frame_busy && frame_tag == tag)) finish(tag, ST_ABORTED, 0);
      end
      return;
    end
    if (op == OP_FLUSH_ALL && tag != TagFlushAll) fail($sformatf("flush-all with tag %0h", tag));
    if (cmds[tag].active) begin
      fail($sformatf("descriptor for tag %0h, which has not returned its status", tag));
      return;
    end
    if ((op <= OP_FLUSH || op == OP_DEALLOCATE || op == OP_APPEND) && desc_ns >= NumNs)
      fail($sformatf("descriptor ns %0d", desc_ns));
    else if (op <= OP_WRITE_ZEROES || op == OP_APPEND) check_desc_format(tag);
    else if (op == OP_DEALLOCATE) check_desc_dealloc(tag);
    cmds[tag] = blank;
    cmds[tag].active = 1;
    status_taken[tag] = 0;
    cmds[tag].op = op;
    cmds[tag].ns = desc_ns;
    cmds[tag].slba = desc_slba;
    cmds[tag].blocks = desc_nlb + 1;
    cmds[tag].pract = desc_pract;
    cmds[tag].srtag = desc_srtag;
    cmds[tag].lbat = desc_lbat;
    if (desc_ns < NumNs && zone_on[desc_ns] && (op == OP_WRITE || op == OP_WRITE_ZEROES)) begin
      int unsigned code;
      code = zone_write(desc_ns, desc_slba, desc_nlb + 1);
      if (code != 0) begin
        // refused whole: a Write takes its frame and writes nothing
        cmds[tag].failed = 1;
        cmds[tag].code = code_e'(code);
        cmds[tag].fail_blk = 0;
        if (op == OP_WRITE_ZEROES) finish(tag, code_e'(code), 0);
        return;
      end
    end
    case (op)
      OP_APPEND: begin
        answer_t answer;
        if (desc_ns >= NumNs || !zone_on[desc_ns] ||
            (desc_slba & (zone_size(desc_ns) - 1)) != 0)
          fail($sformatf("append tag %0h to ns %0d at %0h, which is no zone start", tag, desc_ns,
                         desc_slba));
        answer.tag  = tag;
        answer.due  = cycle + rng.range(alloc_delay_min, alloc_delay_max);
        answer.held = alloc_hold;
        answers.push_back(answer);
      end
      OP_WRITE_ZEROES: begin
        // a write fault stops the writing at its block
        int fault_blk;
        fault_blk = -1;
        for (int unsigned i = 0; i < cmds[tag].blocks && fault_blk < 0; i++) begin
          if (fault_of(cmds[tag].ns, cmds[tag].slba + i) == 2) fault_blk = i;
          else write_zero_block(tag, i);
        end
        if (fault_blk >= 0) finish(tag, ST_WRITE_FAULT, fault_blk);
        else finish(tag, ST_SUCCESS, 0);
      end
      OP_FLUSH, OP_FLUSH_ALL: finish(tag, ST_SUCCESS, 0);
      default: ;
    endcase
  endfunction

  // CREDITS
  function automatic void take_credit();
    int unsigned tag;
    job_t        job;
    tag = credit_tag;
    if (abort_req) begin
      fail($sformatf("credit for tag %0h during abort", tag));
      return;
    end
    if (!cmds[tag].active || cmds[tag].op != OP_READ) begin
      fail($sformatf("credit for tag %0h, which has no read outstanding", tag));
      return;
    end
    if (cmds[tag].cancelled) return;
    if (cmds[tag].queued >= cmds[tag].blocks) begin
      fail($sformatf("credit for tag %0h beyond its %0d blocks", tag, cmds[tag].blocks));
      return;
    end
    job.tag = tag;
    job.blk = cmds[tag].queued;
    job.due = cycle + rng.range(latency_min, latency_max);
    foreach (jobs[i]) if (jobs[i].tag == tag && jobs[i].due > job.due) job.due = jobs[i].due;
    jobs.push_back(job);
    cmds[tag].queued++;
  endfunction

  // Blocks with an injected read error carry a recognizable pattern.
  function automatic void build_frame(int unsigned tag, int unsigned blk);
    int unsigned             ns;
    longint unsigned         lba;
    bit              [127:0] beat;
    ns  = cmds[tag].ns;
    lba = cmds[tag].slba + blk;
    frame.delete();
    if (fault_of(ns, lba) == 1 && !cmds[tag].failed) begin
      cmds[tag].failed   = 1;
      cmds[tag].fail_blk = blk;
    end
    for (int unsigned b = 0; b < block_beats(ns); b++) begin
      for (int unsigned d = 0; d < 4; d++) begin
        int unsigned offset;
        offset = b * 16 + d * 4;
        if (fault_of(ns, lba) == 1) beat[d*32+:32] = 32'hDEAD_0000 | offset;
        else if (offset < block_bytes(ns)) beat[d*32+:32] = media_read32(ns, lba, offset);
        else beat[d*32+:32] = rng.next32();
      end
      frame.push_back(beat);
    end
    frame_tag  = tag;
    frame_beat = 0;
    frame_busy = 1;
  endfunction

  // WRITE DATA
  function automatic void take_write_block(int unsigned tag, bit err);
    int unsigned     ns;
    int unsigned     blk;
    longint unsigned lba;
    ns  = cmds[tag].ns;
    blk = cmds[tag].received;
    lba = (cmds[tag].op == OP_APPEND ? cmds[tag].alba : cmds[tag].slba) + blk;
    cmds[tag].received++;
    write_blocks++;
    // A flagged block is neither written nor compared, so a fault marked on
    // it or on a later block is never reported.
    if (err) begin
      if (wr_block.size() != 1 && wr_block.size() != block_beats(ns))
        fail($sformatf("tag %0h block %0d failed with %0d beats", tag, blk, wr_block.size()));
      if (!cmds[tag].done)
        finish(tag, cmds[tag].failed ? cmds[tag].code : ST_SUCCESS,
               cmds[tag].failed ? cmds[tag].fail_blk : 0);
      return;
    end
    if (wr_block.size() != block_beats(ns))
      fail($sformatf(
           "tag %0h block %0d has %0d beats, expected %0d",
           tag,
           blk,
           wr_block.size(),
           block_beats(
               ns
           )
           ));
    if ((cmds[tag].op == OP_WRITE || cmds[tag].op == OP_APPEND) && !cmds[tag].failed &&
        fault_of(ns, lba) == 2) begin
      cmds[tag].failed = 1;
      cmds[tag].code = ST_WRITE_FAULT;
      cmds[tag].fail_blk = blk;
    end
    if (cmds[tag].op == OP_COMPARE && !cmds[tag].failed && fault_of(ns, lba) == 1) begin
      cmds[tag].failed = 1;
      cmds[tag].code = ST_UNREC_READ;
      cmds[tag].fail_blk = blk;
    end
    if ((cmds[tag].op == OP_WRITE || cmds[tag].op == OP_APPEND) && !cmds[tag].failed)
      block_written(ns, lba);
    for (int unsigned offset = 0; offset < block_bytes(ns); offset += 4) begin
      int unsigned data;
      data = wr_block[offset/16][(offset%16)*8+:32];
      if ((cmds[tag].op == OP_WRITE || cmds[tag].op == OP_APPEND) && !cmds[tag].failed)
        media_write32(ns, lba, offset, data);
      if (cmds[tag].op == OP_COMPARE && !cmds[tag].failed && data != media_read32(
              ns, lba, offset
          )) begin
        cmds[tag].failed = 1;
        cmds[tag].code = ST_COMPARE_FAIL;
        cmds[tag].fail_blk = blk;
      end
    end
    if (cmds[tag].received == cmds[tag].blocks)
      finish(tag, cmds[tag].failed ? cmds[tag].code : ST_SUCCESS,
             cmds[tag].failed ? cmds[tag].fail_blk : 0);
  endfunction

  // RANGE LISTS
  // Beat k holds range k: length in bits 63:32, starting LBA in bits 127:64.
  // Only a whole unflagged frame deallocates, and the block flags every frame
  // with a range past NSZE, so an unflagged one is a failure.
  function automatic void take_range_frame(int unsigned tag, bit err);
    int unsigned ns;
    bit          bad;
    ns = cmds[tag].ns;
    cmds[tag].received = wr_block.size();
    if (err) begin
      if (wr_block.size() != 1 && wr_block.size() != cmds[tag].blocks)
        fail($sformatf("tag %0h: flagged range list of %0d beats, NR %0d", tag, wr_block.size(),
                       cmds[tag].blocks - 1));
    end else if (wr_block.size() != cmds[tag].blocks) begin
      fail($sformatf("tag %0h: range list of %0d beats, NR %0d", tag, wr_block.size(),
                     cmds[tag].blocks - 1));
    end else if (ns < NumNs) begin
      bad = 0;
      foreach (wr_block[k]) begin
        longint unsigned blocks;
        longint unsigned slba;
        longint unsigned last;
        blocks = wr_block[k][63:32];
        slba = wr_block[k][127:64];
        last = slba + blocks;
        if (blocks != 0 && (last < slba || last > fmt_nsze[ns])) begin
          fail($sformatf("tag %0h: unflagged range %0d of %0d blocks at %0h runs past NSZE %0h",
                         tag, k, blocks, slba, fmt_nsze[ns]));
          bad = 1;
        end
      end
      if (!bad) foreach (wr_block[k]) deallocate(ns, wr_block[k][127:64], wr_block[k][63:32]);
    end
    finish(tag, ST_SUCCESS, 0);
  endfunction

  function automatic void take_write_beat();
    int unsigned tag;
    tag = wr_tag;
    if (abort_req) begin
      fail($sformatf("write data for tag %0h during abort", tag));
      return;
    end
    if (!cmds[tag].active ||
        (cmds[tag].op != OP_WRITE && cmds[tag].op != OP_COMPARE && cmds[tag].op != OP_DEALLOCATE &&
         cmds[tag].op != OP_APPEND))
    begin
      fail($sformatf("write data for tag %0h, which has no write outstanding", tag));
      return;
    end
    if (cmds[tag].op == OP_APPEND && !(cmds[tag].answered && cmds[tag].alloc_ok)) begin
      fail($sformatf("write data for append tag %0h %s", tag,
                     cmds[tag].answered ? "after its failed allocation" : "before its allocation"));
      return;
    end
    if (cmds[tag].cancelled) fail($sformatf("write data for cancelled tag %0h", tag));
    if (cmds[tag].done) fail($sformatf("write data for tag %0h after its last block", tag));
    wr_block.push_back(wr_data);
    if (wr_last) begin
      if (cmds[tag].op == OP_DEALLOCATE) take_range_frame(tag, wr_err);
      else take_write_block(tag, wr_err);
      wr_block.delete();
    end else if (wr_err) begin
      fail($sformatf("write error flag on tag %0h without last", tag));
    end
  endfunction

  // ABORT
  // Half of the aborts finish the block on the wire and offer the queued
  // statuses before the acknowledgement, which the controller must take and
  // drop.
  bit          abort_quiet;
  int unsigned abort_delay;
  bit          abort_started;
  bit          abort_present;

  function automatic void drop_all();
    foreach (cmds[t]) cmds[t].active = 0;
    jobs.delete();
    statuses.delete();
    wr_block.delete();
    answers.delete();
  endfunction

  // ALLOCATION ANSWERS
  // The zone state moves when an answer is offered, so answers fill a zone
  // in the order they go out. Its status follows once the answer is taken.
  function automatic void offer_answer(int unsigned tag);
    int unsigned     ns;
    longint unsigned zslba;
    longint unsigned alba;
    longint unsigned k;
    int unsigned     code;
    bit              forced;
    ns = cmds[tag].ns;
    zslba = cmds[tag].slba;
    k = zone_key(ns, zslba);
    forced = forced_codes.exists(k) && forced_codes[k].size() != 0;
    alba = 0;
    if (forced) code = forced_codes[k].pop_front();
    else code = zone_allocate(ns, zslba, cmds[tag].blocks, alba);
    if (pm_zone_alloc(ns + 1, zslba, cmds[tag].blocks, code, alba, forced) != 0)
      fail($sformatf("answer of tag %0h: %s", tag, pm_zone_text()));
    cmds[tag].alloc_ok = code == 0;
    cmds[tag].alba = alba;
    alloc_busy = 1;
    alloc_injected = 0;
    alloc_valid <= 1'b1;
    alloc_tag <= tag[8:0];
    alloc_lba <= alba;
    alloc_code <= code[3:0];
  endfunction

  function automatic void answer_taken(int unsigned tag);
    answer_count++;
    if (!cmds[tag].active || cmds[tag].op != OP_APPEND || cmds[tag].answered) return;
    cmds[tag].answered = 1;
    if (cmds[tag].cancelled) finish(tag, ST_ABORTED, 0);
    else if (!cmds[tag].alloc_ok) finish(tag, code_e'(alloc_code), 0);
  endfunction

  function automatic void offer_inject();
    inject_t inject;
    inject = injects.pop_front();
    alloc_busy = 1;
    alloc_injected = 1;
    alloc_valid <= 1'b1;
    alloc_tag <= inject.tag[8:0];
    alloc_lba <= inject.lba;
    alloc_code <= inject.code[3:0];
  endfunction

  // Due answers go out in random order. During an abort that offers its
  // queued work, every answer that is not held goes out at once.
  function automatic void pick_answer();
    int pick;
    pick = -1;
    foreach (answers[i]) begin
      if (answers[i].held || !(abort_req || answers[i].due <= cycle)) continue;
      if (pick < 0 || rng.chance(40)) pick = i;
    end
    if (pick < 0) return;
    begin
      int unsigned tag;
      tag = answers[pick].tag;
      answers.delete(pick);
      if (cmds[tag].active) offer_answer(tag);
    end
  endfunction

  // MAIN
  always @(posedge clk) begin
    if (!rst_n) begin
      desc_ready <= 1'b0;
      wr_ready <= 1'b0;
      rd_valid <= 1'b0;
      rd_tag <= '0;
      rd_data <= '0;
      rd_last <= 1'b0;
      status_valid <= 1'b0;
      status_tag <= '0;
      status_code <= '0;
      status_blk <= '0;
      alloc_valid <= 1'b0;
      alloc_tag <= '0;
      alloc_lba <= '0;
      alloc_code <= '0;
      abort_ack <= 1'b0;
      frame_busy = 0;
      status_busy = 0;
      alloc_busy = 0;
      alloc_ready_low = 0;
      injects.delete();
      cycle = 0;
      drop_all();
      foreach (status_taken[t]) status_taken[t] = 0;
      cancel_flagged = 0;
    end else begin
      cycle++;

      // inputs
      check_cancel();
      if (desc_valid && desc_ready) take_desc();
      if (credit_valid) take_credit();
      if (wr_valid && wr_ready) begin
        if (wr_block.size() != 0 && wr_tag != wr_block_tag)
          fail($sformatf("tag %0h write beat inside a block of tag %0h", wr_tag, wr_block_tag));
        wr_block_tag = wr_tag;
        take_write_beat();
      end

      // read beat taken
      if (rd_valid && rd_ready) begin
        frame_beat++;
        if (frame_beat == frame.size()) begin
          int unsigned tag;
          tag = frame_tag;
          frame_busy = 0;
          read_blocks++;
          if (!abort_req && cmds[tag].active) begin
            cmds[tag].sent++;
            if (cmds[tag].cancelled && !cmds[tag].done) finish(tag, ST_ABORTED, 0);
            else if (cmds[tag].sent == cmds[tag].blocks && !cmds[tag].done)
              finish(tag, cmds[tag].failed ? ST_UNREC_READ : ST_SUCCESS, cmds[tag].fail_blk);
          end
        end
      end

      // answer taken
      if (alloc_valid && alloc_ready) begin
        alloc_busy = 0;
        alloc_ready_low = 0;
        if (alloc_injected) begin
          inject_taken++;
          inject_taken_cycle = cycle;
        end else answer_taken(alloc_tag);
      end else if (alloc_valid) begin
        alloc_ready_low++;
        if (alloc_ready_low == 64) fail($sformatf("be_alloc_ready low for 64 cycles"));
      end

      // status taken
      if (status_valid && status_ready) begin
        cmds[status_tag].active = 0;
        status_taken[status_tag] = 1;
        status_cycle[status_tag] = cycle;
        status_busy = 0;
      end

      // abort handshake
      if (abort_req) begin
        if (!abort_started) begin
          abort_started = 1;
          abort_present = rng.chance(50);
        end
        abort_seen = 1;
        jobs.delete();
        if (!abort_present) statuses.delete();
        if (!abort_present) answers.delete();
        for (int i = answers.size() - 1; i >= 0; i--) if (answers[i].held) answers.delete(i);
        if (!frame_busy && !status_busy && statuses.size() == 0 && !alloc_busy &&
            answers.size() == 0) begin
          drop_all();
          if (abort_hold) abort_ack <= 1'b0;
          else if (abort_delay == 0) abort_ack <= 1'b1;
          else abort_delay--;
        end
      end else begin
        abort_ack <= 1'b0;
        abort_delay = rng.range(0, 20);
        abort_started = 0;
      end

      // read beat offered
      // An abort stops the frame after the beat on the wire, because nothing
      // more of a dropped command may be sent.
      if (frame_busy && abort_req && !abort_present && !(rd_valid && !rd_ready)) begin
        frame_busy = 0;
      end
      if (!frame_busy && !abort_req) begin
        int pick;
        pick = -1;
        foreach (jobs[i]) begin
          if (jobs[i].due <= cycle) begin
            bit blocked;
            blocked = 0;
            for (int j = 0; j < i; j++) if (jobs[j].tag == jobs[i].tag) blocked = 1;
            if (!blocked && (pick < 0 || rng.chance(40))) pick = i;
          end
        end
        if (pick >= 0) begin
          build_frame(jobs[pick].tag, jobs[pick].blk);
          jobs.delete(pick);
        end
      end
      if (frame_busy) begin
        if (!(rd_valid && !rd_ready)) begin
          if (rng.chance(valid_percent)) begin
            rd_valid <= 1'b1;
            rd_tag   <= frame_tag[8:0];
            rd_data  <= frame[frame_beat];
            rd_last  <= (frame_beat + 1 == frame.size());
          end else begin
            rd_valid <= 1'b0;
          end
        end
      end else if (!(rd_valid && !rd_ready)) begin
        rd_valid <= 1'b0;
        rd_last  <= 1'b0;
      end

      // answer offered
      if (!alloc_busy) begin
        if (injects.size() != 0) offer_inject();
        else if (!abort_ack) pick_answer();
      end
      if (!alloc_busy) alloc_valid <= 1'b0;

      // status offered
      if (!status_busy && statuses.size() != 0 &&
          (abort_req || (statuses[0].due <= cycle && !status_hold)) && rng.chance(valid_percent)) begin
        status_t status;
        status = statuses.pop_front();
        status_busy = 1;
        status_valid <= 1'b1;
        status_tag   <= status.tag[8:0];
        status_code  <= status.code[3:0];
        status_blk   <= status.blk[15:0];
      end else if (!status_busy) begin
        status_valid <= 1'b0;
      end

      desc_ready <= rng.chance(ready_percent);
      wr_ready   <= rng.chance(wr_ready_percent);
    end
  end

  function automatic void dump();
    $display("backend: abort_req %0d abort_ack %0d read frame %0d status pending %0d", abort_req,
             abort_ack, frame_busy, status_busy);
    foreach (cmds[t])
    if (cmds[t].active)
      $display(
          "backend: tag %0h op %0d blocks %0d credited %0d sent %0d received %0d%s%s%s",
          t,
          cmds[t].op,
          cmds[t].blocks,
          cmds[t].queued,
          cmds[t].sent,
          cmds[t].received,
          cmds[t].cancelled ? " cancelled" : "",
          cmds[t].done ? " status queued" : "",
          (cmds[t].op == OP_APPEND && !cmds[t].answered) ? " not answered" : ""
      );
  endfunction

  // Commands whose descriptor was accepted on be_desc and whose status has
  // not been taken, which is also the count of distinct live tags.
  function automatic int unsigned active_count();
    int unsigned count;
    count = 0;
    foreach (cmds[t]) if (cmds[t].active) count++;
    return count;
  endfunction

endmodule
