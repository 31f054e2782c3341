// ERROR LOG FIELDS UNDER RANDOM ERROR TRAFFIC
// Namespace 1 is plain, 2 is Type 1 with extended LBAs and 3 has separate
// metadata. Queue pairs 1 to 3 carry the traffic, and queue 4 is held behind
// a full CQ for Abort and SQ deletion targets.
localparam int unsigned ErrLogHoldQueue = 4;
localparam int unsigned ErrLogApptag = 'h3C5A;

longint unsigned err_log_lba[4];
int unsigned err_log_targets[$];

function automatic longint unsigned err_log_next_lba(int unsigned nsid, int unsigned blocks);
  longint unsigned lba;
  lba = err_log_lba[nsid];
  err_log_lba[nsid] += blocks + host_rng.range(0, 3);
  return lba;
endfunction

// Flips one bit of a media dword in both the backend and the model.
function automatic void err_log_media_flip(int unsigned nsid, longint unsigned lba,
                                           int unsigned offset, int unsigned mask);
  int unsigned word;
  word = u_be.media_read32(nsid - 1, lba, offset) ^ mask;
  u_be.media_write32(nsid - 1, lba, offset, word);
  pm_media_write32(nsid, lba, offset, word);
endfunction

function automatic void err_log_host_flip(longint unsigned addr, int unsigned mask);
  bit [7:0] value;
  value = u_mem.read8(addr) ^ mask;
  u_mem.write8(addr, value);
  pm_host_write8(addr, value);
endfunction

// PROTECTION ERRORS AT BLOCK K
// field 0 breaks the guard, 1 the application tag and 2 the reference tag.
// The PI is the last 8 bytes of block k, most significant byte first.
task automatic err_log_pi_read(int unsigned sqid, int unsigned field);
  int unsigned     key;
  int unsigned     blocks;
  int unsigned     k;
  longint unsigned slba;
  blocks = host_rng.range(2, 8);
  k = host_rng.range(1, blocks - 1);
  slba = err_log_next_lba(2, blocks);
  media_fill_pi(2, slba, blocks, slba[31:0], ErrLogApptag);
  case (field)
    0: err_log_media_flip(2, slba + k, 4 * host_rng.range(0, 127), 1 << host_rng.range(0, 31));
    1: err_log_media_flip(2, slba + k, 512, 32'h0100_0000);
    default: err_log_media_flip(2, slba + k, 516, 32'h0100_0000);
  endcase
  io_command(sqid, pln_pkg::OPC_NVM_READ, 2, slba, blocks, key, .cdw12_extra(32'h7 << 26),
             .cdw14(slba[31:0]), .cdw15((32'hFFFF << 16) | ErrLogApptag));
endtask

task automatic err_log_pi_write(int unsigned sqid, int unsigned field);
  int unsigned     key;
  int unsigned     blocks;
  int unsigned     k;
  int unsigned     offset;
  int unsigned     bytes;
  longint unsigned slba;
  longint unsigned prp1;
  longint unsigned prp2;
  sqe_t            sqe;
  blocks = host_rng.range(2, 8);
  k = host_rng.range(1, blocks - 1);
  slba = err_log_next_lba(2, blocks);
  bytes = ns_host_bytes(2);
  offset = 4 * host_rng.range(0, 1023);
  build_prp(blocks * bytes, offset, 0, prp1, prp2);
  host_stream_pi(2, blocks, offset, slba[31:0], ErrLogApptag);
  case (field)
    0:
    err_log_host_flip(stream_addr(offset, k * bytes + host_rng.range(0, 511)), 1 << host_rng.range(
                      0, 7));
    1: err_log_host_flip(stream_addr(offset, k * bytes + 515), 1);
    default: err_log_host_flip(stream_addr(offset, k * bytes + 519), 1);
  endcase
  sqe_init(sqe, pln_pkg::OPC_NVM_WRITE, 2);
  sqe_lba(sqe, slba, blocks);
  sqe[12] |= 32'h7 << 26;
  sqe[14] = slba[31:0];
  sqe[15] = (32'hFFFF << 16) | ErrLogApptag;
  sqe_prp(sqe, prp1, prp2);
  media_check_ns.push_back(2);
  media_check_lba.push_back(slba);
  media_check_count.push_back(blocks);
  submit(sqid, sqe, key);
endtask

// MEDIA ERRORS AT BLOCK K
task automatic err_log_media(int unsigned sqid, int unsigned opcode);
  int unsigned     key;
  int unsigned     blocks;
  int unsigned     k;
  longint unsigned slba;
  blocks = host_rng.range(2, 8);
  k = host_rng.range(1, blocks - 1);
  slba = err_log_next_lba(1, blocks);
  media_fill(1, slba, blocks);
  media_error(1, slba + k, (opcode == pln_pkg::OPC_NVM_READ) ? 1 : 2);
  io_command(sqid, opcode, 1, slba, blocks, key);
endtask

// PRP AND SGL FAULTS
task automatic err_log_prp(int unsigned sqid, bit write, int unsigned target);
  int unsigned     key;
  int unsigned     blocks;
  longint unsigned slba;
  blocks = (target == ErrDataLine) ? host_rng.range(2, 16) : host_rng.range(20, 40);
  slba   = err_log_next_lba(1, blocks);
  if (!write) media_fill(1, slba, blocks);
  io_command(sqid, write ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_READ, 1, slba, blocks, key,
             .err_target(target));
  if (verbose)
    $display(
        "%0d PRP fault %0d: SQ %0d CID %0h LBA %0d, %0d blocks, model %s at block %0d",
        cycle,
        target,
        sqid,
        cmds[key].cid,
        slba,
        blocks,
        status_text(
            cmds[key].expect_status
        ),
        pm_last_fail_block()
    );
endtask

task automatic err_log_sgl(int unsigned sqid);
  int unsigned     kind;
  int unsigned     nsid;
  int unsigned     blocks;
  int unsigned     opcode;
  longint unsigned slba;
  opcode = host_rng.chance(50) ? pln_pkg::OPC_NVM_READ : pln_pkg::OPC_NVM_WRITE;
  kind   = host_rng.range(0, SglErrCount - 1);
  if (kind == SglErrBucketWrite) opcode = pln_pkg::OPC_NVM_WRITE;
  nsid = (kind == SglErrMetaType || kind == SglErrMetaShort || kind == SglErrMetaSlverr ||
          host_rng.chance(30)) ? 3 : 1;
  blocks = host_rng.range(8, 16);
  slba = err_log_next_lba(nsid, blocks);
  if (opcode == pln_pkg::OPC_NVM_READ) media_fill(nsid, slba, blocks);
  if (verbose)
    $display(
        "%0d SGL fault %0d: SQ %0d opcode %02h namespace %0d LBA %0d, %0d blocks",
        cycle,
        kind,
        sqid,
        opcode,
        nsid,
        slba,
        blocks
    );
  sgl_error_command(kind, opcode, nsid, slba, sqid, blocks, 0);
endtask

// DECODE FIELD ERRORS
// Every row of the Parameter Error Location table that an I/O or admin
// command can reach without changing the controller state.
localparam int unsigned ErrLogDecodeKinds = 20;

task automatic err_log_decode(int unsigned sqid, int unsigned kind);
  int unsigned     key;
  int unsigned     offset;
  longint unsigned slba;
  sqe_t            sqe;
  case (kind)
    0: begin
      sqe_init(sqe, pln_pkg::OPC_NVM_READ, 1);
      sqe_lba(sqe, host_rng.range(0, 1000), host_rng.range(1, 8));
      sqe[0] |= host_rng.range(1, 3) << 8;
      submit(sqid, sqe, key);
    end
    1: begin
      int unsigned bad[3];
      bad = '{0, NumNs + 1 + host_rng.range(0, 5), 32'hFFFF_FFFF};
      io_command(sqid, host_rng.chance(50) ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_READ,
                 bad[host_rng.range(0, 2)], host_rng.range(0, 1000), host_rng.range(1, 8), key);
    end
    2: io_command(sqid, pln_pkg::OPC_NVM_FLUSH, host_rng.chance(50) ? 0 : 32'hFFFF_FFFF, 0, 1, key);
    3: begin
      sqe_init(sqe, pln_pkg::OPC_NVM_READ, 1);
      sqe_lba(sqe, host_rng.range(0, 1000), host_rng.range(1, 8));
      sqe[0] |= 3 << 14;
      submit(sqid, sqe, key);
    end
    4: begin
      offset = 4 * host_rng.range(0, 1000) + host_rng.range(1, 3);
      io_command(sqid, pln_pkg::OPC_NVM_READ, 1, host_rng.range(0, 1000), host_rng.range(1, 8), key,
                 offset);
    end
    5: io_command(sqid, pln_pkg::OPC_NVM_READ, 1, (1 << 16) - host_rng.range(0, 3), 8, key);
    6: begin
      // SLBA + NLB + 1 wraps past 2^64
      sqe_init(sqe, pln_pkg::OPC_NVM_WRITE, 1);
      sqe_lba(sqe, 64'hFFFF_FFFF_FFFF_FFFF - host_rng.range(0, 2), 4);
      submit(sqid, sqe, key);
    end
    7:
    io_command(sqid, pln_pkg::OPC_NVM_READ, 1, host_rng.range(0, 1000), host_rng.range(257, 400),
               key);
    8: begin
      slba = host_rng.range(0, 1000);
      io_command(sqid, pln_pkg::OPC_NVM_READ, 2, slba, host_rng.range(1, 4), key,
                 .cdw12_extra(32'h1 << 26), .cdw14(slba[31:0] + host_rng.range(1, 100)));
    end
    9: begin
      sqe_init(sqe, pln_pkg::OPC_ADM_CREATE_CQ, 0);
      sqe_prp(sqe, 64'h0000_0040_0000_0000, 0);
      sqe[10] = (15 << 16) | (host_rng.chance(50) ? 0 : host_rng.range(1, 3));
      sqe[11] = 1;
      submit(0, sqe, key);
    end
    10: begin
      sqe_init(sqe, host_rng.chance(50) ? pln_pkg::OPC_ADM_CREATE_CQ : pln_pkg::OPC_ADM_CREATE_SQ,
               0);
      sqe_prp(sqe, 64'h0000_0040_0000_0000, 0);
      sqe[10] = ((host_rng.chance(50) ? 0 : 4096 + host_rng.range(0, 100)) << 16) | NumIoq;
      sqe[11] = (1 << 16) | 1;
      submit(0, sqe, key);
    end
    11: begin
      sqe_init(sqe, host_rng.chance(50) ? pln_pkg::OPC_ADM_CREATE_CQ : pln_pkg::OPC_ADM_CREATE_SQ,
               0);
      sqe_prp(sqe, 64'h0000_0040_0000_0000 + (host_rng.chance(50) ? 0 : host_rng.range(1, 4095)),
              0);
      sqe[10] = (15 << 16) | NumIoq;
      // PC 0 when the base is aligned, PC 1 when it is not
      sqe[11] = (1 << 16) | ((sqe[6] & 'hFFF) != 0);
      submit(0, sqe, key);
    end
    12: begin
      sqe_init(sqe, pln_pkg::OPC_ADM_CREATE_CQ, 0);
      sqe_prp(sqe, 64'h0000_0040_0000_0000, 0);
      sqe[10] = (15 << 16) | NumIoq;
      sqe[11] = ((NumVec + host_rng.range(0, 100)) << 16) | 1;
      submit(0, sqe, key);
    end
    13: begin
      sqe_init(sqe, pln_pkg::OPC_ADM_CREATE_SQ, 0);
      sqe_prp(sqe, 64'h0000_0040_0000_0000, 0);
      sqe[10] = (15 << 16) | NumIoq;
      sqe[11] = ((host_rng.chance(50) ? 0 : NumIoq) << 16) | 1;
      submit(0, sqe, key);
    end
    14: begin
      sqe_init(sqe, host_rng.chance(50) ? pln_pkg::OPC_ADM_DELETE_CQ : pln_pkg::OPC_ADM_DELETE_SQ,
               0);
      sqe[10] = host_rng.chance(50) ? NumIoq : NumIoq + 1 + host_rng.range(0, 10);
      submit(0, sqe, key);
    end
    15: begin
      // CQ 1 still has SQ 1 posting to it
      sqe_init(sqe, pln_pkg::OPC_ADM_DELETE_CQ, 0);
      sqe[10] = host_rng.range(1, 3);
      submit(0, sqe, key);
    end
    16: begin
      int unsigned fids[4];
      fids = '{1, 7, 8, 9};
      sqe_init(sqe, pln_pkg::OPC_ADM_SET_FEAT, 0);
      sqe[10] = (1 << 31) | fids[host_rng.range(0, 3)];
      sqe[11] = 1;
      submit(0, sqe, key);
    end
    17: begin
      sqe_init(sqe, pln_pkg::OPC_ADM_SET_FEAT, 0);
      sqe[10] = 7;
      sqe[11] = host_rng.chance(50) ?
          (host_rng.range(0, 'hFFFF) << 16) | 'hFFFF : (32'hFFFF << 16) | host_rng.range(0, 'hFFFE);
      submit(0, sqe, key);
    end
    18: begin
      sqe_init(sqe, pln_pkg::OPC_ADM_SET_FEAT, 0);
      sqe[10] = 9;
      sqe[11] = host_rng.chance(50) ? NumVec + host_rng.range(0, 100) : 32'h0001_0000;
      submit(0, sqe, key);
    end
    default: begin
      // firmware completes these
      case (host_rng.range(
          0, 2
      ))
        0: io_command(sqid, 8'h7F, 1, host_rng.range(0, 1000), 1, key);
        1: begin
          sqe_init(sqe, 8'hC1, 0);
          submit(0, sqe, key);
        end
        default: begin
          sqe_init(sqe, 8'h06, 0);
          sqe[10] = 'h55;
          submit(0, sqe, key);
        end
      endcase
    end
  endcase
endtask

// HELD QUEUE
// CQ 4 of 4 entries holds three unreaped Flushes, so nothing more of SQ 4 is
// fetched until it is reaped.
task automatic err_log_hold();
  int unsigned key;
  int unsigned status;
  int unsigned posted;
  if (!cq_live[ErrLogHoldQueue]) begin
    msix_program(ErrLogHoldQueue % NumVec);
    create_cq(ErrLogHoldQueue, 4, ErrLogHoldQueue % NumVec, 1, status);
    if (status != StSuccess) tb_fail("Create I/O CQ 4 failed");
  end
  if (!sq_live[ErrLogHoldQueue]) begin
    create_sq(ErrLogHoldQueue, 32, ErrLogHoldQueue, 0, status);
    if (status != StSuccess) tb_fail("Create I/O SQ 4 failed");
  end
  cq_hold[ErrLogHoldQueue] = 1;
  posted = cq_posted[ErrLogHoldQueue];
  for (int unsigned i = 0; i < 3; i++)
    io_command(ErrLogHoldQueue, pln_pkg::OPC_NVM_FLUSH, 1, 0, 1, key);
  for (int unsigned i = 0; i < 5000 && cq_posted[ErrLogHoldQueue] < posted + 3; i++) @(posedge clk);
  if (cq_posted[ErrLogHoldQueue] != posted + 3) tb_fail("the Flushes of SQ 4 did not complete");
endtask

task automatic err_log_release();
  cq_hold[ErrLogHoldQueue] = 0;
  reap(ErrLogHoldQueue);
endtask

// Reads and Writes of namespace 1 that wait unfetched on SQ 4.
task automatic err_log_targets_submit(int unsigned count);
  err_log_targets.delete();
  for (int unsigned i = 0; i < count; i++) begin
    int unsigned     key;
    int unsigned     blocks;
    longint unsigned slba;
    blocks = host_rng.range(1, 8);
    slba   = err_log_next_lba(1, blocks);
    media_fill(1, slba, blocks);
    io_command(ErrLogHoldQueue, host_rng.chance(50
               ) ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_READ, 1, slba, blocks, key);
    err_log_targets.push_back(key);
  end
endtask

task automatic err_log_abort_targets();
  int unsigned aborts[$];
  int unsigned key;
  err_log_hold();
  err_log_targets_submit(host_rng.range(1, 3));
  wait_cycles(300);
  foreach (err_log_targets[i]) begin
    err_abort(ErrLogHoldQueue, cmds[err_log_targets[i]].cid, key);
    aborts.push_back(key);
  end
  wait_cycles(500);
  err_log_release();
  foreach (err_log_targets[i])
    err_expect_outcome(err_log_targets[i], aborts[i], 1, "unfetched target on SQ 4");
endtask

task automatic err_log_delete_targets();
  int unsigned key;
  int unsigned status;
  sqe_t        sqe;
  err_log_hold();
  err_log_targets_submit(host_rng.range(1, 3));
  foreach (err_log_targets[i]) cmds[err_log_targets[i]].expect_status = 'h008;
  wait_cycles(200);
  sqe_init(sqe, pln_pkg::OPC_ADM_DELETE_SQ, 0);
  sqe[10] = ErrLogHoldQueue;
  submit(0, sqe, key);
  wait_cycles(300);
  err_log_release();
  err_wait_done(key, 20000, "Delete I/O SQ 4");
  if (cmds[key].done && cmds[key].status != StSuccess)
    tb_fail($sformatf("Delete I/O SQ 4: %s", status_text(cmds[key].status)));
  sq_live[ErrLogHoldQueue] = 0;
  foreach (err_log_targets[i]) err_wait_done(err_log_targets[i], 20000, "SQ 4 deletion target");
endtask

// LOG CHECK
// Every entry added since the last check must record an error of this batch
// with all its fields, so a batch stays below the 16 entries of the ring.
// Matches are kept from batch to batch, because an invalid doorbell entry
// can repeat an earlier one field for field.
task automatic err_log_check_batch(string when, int unsigned first);
  int unsigned count;
  int unsigned expected;
  err_wait_doorbell_entries();
  fw_read(FwErrorCount, count);
  expected = pm_err_log_count();
  if (count != expected)
    tb_fail($sformatf("%s: ERROR_COUNT %0d, expected %0d", when, count, expected));
  if (expected - first > 16)
    tb_fail($sformatf("%s: %0d entries in one batch", when, expected - first));
  for (int unsigned number = first + 1; number <= expected; number++) begin
    int          entry [16];
    int          index;
    int unsigned slot;
    slot = (number - 1) % 16;
    for (int unsigned j = 0; j < 16; j++) begin
      int unsigned word;
      fw_read(FwErrorLog + 64 * slot + 4 * j, word);
      entry[j] = word;
    end
    if (entry[0] != number || entry[1] != 0) begin
      tb_fail($sformatf(
              "%s: error log entry %0d has count %h_%h, expected %0d",
              when,
              slot,
              entry[1],
              entry[0],
              number
              ));
      continue;
    end
    index = pm_err_log_match(entry);
    if (index < 0) tb_fail($sformatf("%s: error log entry %0d: %s", when, slot, pm_err_log_text()));
    else if (index < first)
      tb_fail($sformatf(
              "%s: error log entry %0d records error %0d of an earlier batch", when, slot, index + 1
              ));
  end
endtask

task automatic test_error_log_random();
  int unsigned batches;
  int unsigned ran                                            [8+ErrLogDecodeKinds];
  int unsigned decode_turn;  // decode kinds are taken in turn
  bring_up();
  pm_err_journal(1);
  set_namespace(1, 1 << 16, 0, 0, 0, 0, 0);
  set_namespace(2, 1 << 16, 0, 8, 1, 1, 0);
  set_namespace(3, 1 << 16, 0, 16, 0, 0, 0);
  for (int unsigned q = 1; q <= 3; q++) create_pair(q, host_rng.range(8, 32));
  foreach (err_log_lba[n]) err_log_lba[n] = 0;
  sgl_arena_next = 0;
  u_mem.err_decode = host_rng.chance(50);
  u_mem.read_latency_min = 10;
  u_mem.read_latency_max = 200;
  batches = plusarg_int("batches", 24);
  foreach (ran[i]) ran[i] = 0;
  decode_turn = 0;

  for (int unsigned batch = 0; batch < batches; batch++) begin
    int unsigned first;
    int unsigned items;
    first = pm_err_log_count();
    items = host_rng.range(4, 11);
    for (int unsigned i = 0; i < items; i++) begin
      int unsigned sqid;
      int unsigned pick;
      int unsigned kind;
      sqid = host_rng.range(1, 3);
      pick = host_rng.range(0, 9);
      kind = decode_turn % ErrLogDecodeKinds;
      if (pick >= 6) decode_turn++;
      ran[(pick<6)?pick : 6+kind]++;
      case (pick)
        0: err_log_pi_read(sqid, host_rng.range(0, 2));
        1: err_log_pi_write(sqid, host_rng.range(0, 2));
        2:
        err_log_media(sqid, host_rng.chance(50) ? pln_pkg::OPC_NVM_READ : (host_rng.chance(50
                      ) ? pln_pkg::OPC_NVM_WRITE : pln_pkg::OPC_NVM_WRITE_ZEROES));
        3: err_log_prp(sqid, host_rng.chance(50), host_rng.chance(50) ? ErrDataLine : ErrListFirst);
        4: err_log_sgl(sqid);
        5: err_bad_doorbell(NumIoq + 1 + host_rng.range(0, 126 - NumIoq), host_rng.range(0, 1), 1);
        default: err_log_decode(sqid, kind);
      endcase
      if (host_rng.chance(20)) wait_cycles(host_rng.range(1, 200));
    end
    case (host_rng.range(
        0, 2
    ))
      0: begin
        err_log_abort_targets();
        ran[6+ErrLogDecodeKinds]++;
      end
      1: begin
        err_log_delete_targets();
        ran[7+ErrLogDecodeKinds]++;
      end
      default: ;
    endcase
    wait_idle();
    err_log_check_batch($sformatf("batch %0d", batch), first);
  end

  // every kind of error must have run at least once
  foreach (ran[i]) if (ran[i] == 0) tb_fail($sformatf("error kind %0d never ran", i));
  pm_err_journal(0);
endtask
