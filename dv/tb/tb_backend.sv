module tb_backend #(
    parameter int unsigned NumNs = 16
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         desc_valid,
    output logic         desc_ready,
    input  logic [  2:0] desc_op,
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
    output logic [  2:0] status_code,
    output logic [ 15:0] status_blk,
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
    OP_DEALLOCATE = 7
  } op_e;

  typedef enum int unsigned {
    ST_SUCCESS = 0,
    ST_WRITE_FAULT = 1,
    ST_UNREC_READ = 2,
    ST_COMPARE_FAIL = 3,
    ST_ABORTED = 4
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
  longint unsigned cycle;
  tb_rng rng;

  // OBSERVATION
  int unsigned desc_count[8];
  longint unsigned last_desc_cycle;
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

  // DESCRIPTORS
  function automatic void take_desc();
    int unsigned tag;
    op_e         op;
    cmd_t        blank;
    tag = desc_tag;
    op  = op_e'(desc_op);
    desc_count[op]++;
    last_desc_cycle = cycle;
    if (abort_req) fail($sformatf("descriptor tag %0h during abort", tag));
    if (op == OP_CANCEL) begin
      if (!cmds[tag].active) return;  // status already returned, ignored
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
    if ((op <= OP_FLUSH || op == OP_DEALLOCATE) && desc_ns >= NumNs)
      fail($sformatf("descriptor ns %0d", desc_ns));
    else if (op <= OP_WRITE_ZEROES) check_desc_format(tag);
    else if (op == OP_DEALLOCATE) check_desc_dealloc(tag);
    cmds[tag] = blank;
    cmds[tag].active = 1;
    cmds[tag].op = op;
    cmds[tag].ns = desc_ns;
    cmds[tag].slba = desc_slba;
    cmds[tag].blocks = desc_nlb + 1;
    cmds[tag].pract = desc_pract;
    cmds[tag].srtag = desc_srtag;
    cmds[tag].lbat = desc_lbat;
    case (op)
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
    lba = cmds[tag].slba + blk;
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
    if (cmds[tag].op == OP_WRITE && !cmds[tag].failed && fault_of(ns, lba) == 2) begin
      cmds[tag].failed = 1;
      cmds[tag].code = ST_WRITE_FAULT;
      cmds[tag].fail_blk = blk;
    end
    if (cmds[tag].op == OP_COMPARE && !cmds[tag].failed && fault_of(ns, lba) == 1) begin
      cmds[tag].failed = 1;
      cmds[tag].code = ST_UNREC_READ;
      cmds[tag].fail_blk = blk;
    end
    if (cmds[tag].op == OP_WRITE && !cmds[tag].failed) block_written(ns, lba);
    for (int unsigned offset = 0; offset < block_bytes(ns); offset += 4) begin
      int unsigned data;
      data = wr_block[offset/16][(offset%16)*8+:32];
      if (cmds[tag].op == OP_WRITE && !cmds[tag].failed) media_write32(ns, lba, offset, data);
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
        (cmds[tag].op != OP_WRITE && cmds[tag].op != OP_COMPARE && cmds[tag].op != OP_DEALLOCATE))
    begin
      fail($sformatf("write data for tag %0h, which has no write outstanding", tag));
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
      abort_ack <= 1'b0;
      frame_busy = 0;
      status_busy = 0;
      cycle = 0;
      drop_all();
    end else begin
      cycle++;

      // inputs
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

      // status taken
      if (status_valid && status_ready) begin
        cmds[status_tag].active = 0;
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
        if (!frame_busy && !status_busy && statuses.size() == 0) begin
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

      // status offered
      if (!status_busy && statuses.size() != 0 &&
          (abort_req || (statuses[0].due <= cycle && !status_hold)) && rng.chance(valid_percent)) begin
        status_t status;
        status = statuses.pop_front();
        status_busy = 1;
        status_valid <= 1'b1;
        status_tag   <= status.tag[8:0];
        status_code  <= status.code[2:0];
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
          "backend: tag %0h op %0d blocks %0d credited %0d sent %0d received %0d%s%s",
          t,
          cmds[t].op,
          cmds[t].blocks,
          cmds[t].queued,
          cmds[t].sent,
          cmds[t].received,
          cmds[t].cancelled ? " cancelled" : "",
          cmds[t].done ? " status queued" : ""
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
