-- SIZES
const
  NumSq: 1;          -- SQs, all posting to one CQ
  SqSize: 3;         -- entries per SQ
  CqSize: 3;         -- entries of the CQ
  NumCid: 3;         -- command identifiers per SQ
  NumCtx: 3;         -- contexts
  MaxBatch: 2;       -- entries per fetch
  NumResets: 1;      -- controller resets in one run
  FwCommands: true;  -- the host also submits commands that firmware serves

  -- A nonzero fault breaks one rule of the controller, to show that the checks can fail.
  -- 1: head moves at fetch issue, 2: completion before the data write response,
  -- 3: message before the CQE write response, 4: no CQ credit, 5: no epoch check,
  -- 6: an entry runs before the last beat of its read returns.
  Fault: 0;

-- TYPES
type
  SqId: scalarset(NumSq);
  Slot: 0..SqSize-1;
  CqSlot: 0..CqSize-1;
  Cid: scalarset(NumCid);
  Ctx: scalarset(NumCtx);
  Epoch: 0..NumResets;
  Count: 0..NumCtx;
  Batch: 1..MaxBatch;
  Credit: -NumCtx..CqSize;

  Kind: enum { KIND_HW, KIND_FW };

  SqEntry: record
    published: boolean;
    cid: Cid;
    kind: Kind;
  end;

  CqEntry: record
    phase: boolean;
    fresh: boolean;    -- written since the host last read this slot
    sq: SqId;
    cid: Cid;
    sqhd: Slot;
  end;

  HostCmd: record
    busy: boolean;
    data: boolean;     -- the command's data is in host memory
    passed: boolean;   -- a reported head has passed the command's entry
    slot: Slot;
  end;

  CtxState: enum { CTX_FREE, CTX_EXEC, CTX_FWD, CTX_FW_HELD, CTX_DONE, CTX_POSTED };
  WriteState: enum { WR_NONE, WR_ISSUED, WR_DONE };

  Context: record
    state: CtxState;
    write: WriteState;
    sq: SqId;
    cid: Cid;
    kind: Kind;
  end;

  Fetch: record
    active: boolean;
    start: Slot;
    count: Batch;
    served: 0..MaxBatch;
  end;

  CqeWrite: record
    ctx: Ctx;
    slot: CqSlot;
    phase: boolean;
    sqhd: Slot;
  end;

  FwState: enum { FW_NONE, FW_HELD, FW_XFER, FW_XFER_DONE };


  HostMode: enum { HOST_RUN, HOST_WAIT_OFF };
  CtrlMode: enum { CTRL_RUN, CTRL_DRAIN, CTRL_OFF };

-- STATE
var
  -- host memory and driver
  sq_mem: array [SqId] of array [Slot] of SqEntry;
  host_tail: array [SqId] of Slot;
  host_head: array [SqId] of Slot;
  host_cmd: array [SqId] of array [Cid] of HostCmd;
  cq_mem: array [CqSlot] of CqEntry;
  host_cq_head: CqSlot;
  host_phase: boolean;
  host_cq_unrung: boolean;   -- entries read and not yet given back by a doorbell
  host_mode: HostMode;
  resets_left: 0..NumResets;

  -- controller queues
  mode: CtrlMode;
  epoch: Epoch;
  sq_tail: array [SqId] of Slot;
  sq_fetch: array [SqId] of Slot;
  sq_head: array [SqId] of Slot;
  sq_inflight: array [SqId] of Count;
  cq_tail: CqSlot;
  cq_head: CqSlot;
  cq_phase: boolean;
  credit: Credit;
  fetch: array [SqId] of Fetch;

  -- commands and completions
  ctx: array [Ctx] of Context;
  pending: array [0..NumCtx-1] of Ctx;
  pending_len: Count;
  cqe_write: array [0..CqSize-1] of CqeWrite;
  cqe_len: 0..CqSize;
  xfer_busy: boolean;
  msix_pending: boolean;
  msix_valid: boolean;
  msix_cover: 0..CqSize;     -- unwritten CQEs that the pending event covers
  msix_wait: 0..CqSize;      -- unwritten CQEs that the message covers

  -- firmware, which may still hold commands of an earlier epoch
  fw: array [Epoch] of array [Ctx] of FwState;
  fw_acked: boolean;

-- HELPERS
function next_slot(s: Slot): Slot;
begin
  return (s + 1) % SqSize;
end;

function next_cq(s: CqSlot): CqSlot;
begin
  return (s + 1) % CqSize;
end;

function sq_dist(a: Slot; b: Slot): 0..SqSize-1;
begin
  return (b + SqSize - a) % SqSize;
end;

function cq_dist(a: CqSlot; b: CqSlot): 0..CqSize-1;
begin
  return (b + CqSize - a) % CqSize;
end;

function free_ctx(): Count;
var n: Count;
begin
  n := 0;
  for t: Ctx do
    if ctx[t].state = CTX_FREE then n := n + 1; end;
  end;
  return n;
end;

function reserved_ctx(): Count;
var n: Count;
begin
  n := 0;
  for s: SqId do
    if fetch[s].active then n := n + fetch[s].count - fetch[s].served; end;
  end;
  return n;
end;

function total_inflight(): 0..NumSq*NumCtx;
var n: 0..NumSq*NumCtx;
begin
  n := 0;
  for s: SqId do n := n + sq_inflight[s]; end;
  return n;
end;

function bus_idle(): boolean;
begin
  for s: SqId do
    if fetch[s].active then return false; end;
  end;
  for t: Ctx do
    if ctx[t].write = WR_ISSUED then return false; end;
  end;
  return cqe_len = 0 & !msix_valid;
end;

procedure clear_ctx(t: Ctx);
begin
  ctx[t].state := CTX_FREE;
  ctx[t].write := WR_NONE;
  undefine ctx[t].sq;
  undefine ctx[t].cid;
  undefine ctx[t].kind;
end;

procedure append_pending(t: Ctx);
begin
  assert pending_len < NumCtx "pending list overflow";
  ctx[t].state := CTX_DONE;
  pending[pending_len] := t;
  pending_len := pending_len + 1;
end;


procedure queues_reset();
begin
  for s: SqId do
    sq_tail[s] := 0;
    sq_fetch[s] := 0;
    sq_head[s] := 0;
    sq_inflight[s] := 0;
    fetch[s].active := false;
    undefine fetch[s].start;
    undefine fetch[s].count;
    undefine fetch[s].served;
  end;
  cq_tail := 0;
  cq_head := 0;
  cq_phase := true;
  credit := CqSize - 1;
  for t: Ctx do clear_ctx(t); end;
  for i: 0..NumCtx-1 do undefine pending[i]; end;
  pending_len := 0;
  for i: 0..CqSize-1 do undefine cqe_write[i]; end;
  cqe_len := 0;
  xfer_busy := false;
  msix_pending := false;
  msix_valid := false;
  msix_cover := 0;
  msix_wait := 0;
end;

procedure host_reset();
begin
  for s: SqId do
    for i: Slot do
      sq_mem[s][i].published := false;
      undefine sq_mem[s][i].cid;
      undefine sq_mem[s][i].kind;
    end;
    host_tail[s] := 0;
    host_head[s] := 0;
    for c: Cid do
      host_cmd[s][c].busy := false;
      host_cmd[s][c].data := false;
      host_cmd[s][c].passed := false;
      undefine host_cmd[s][c].slot;
    end;
  end;
  for i: CqSlot do
    cq_mem[i].phase := false;
    cq_mem[i].fresh := false;
    undefine cq_mem[i].sq;
    undefine cq_mem[i].cid;
    undefine cq_mem[i].sqhd;
  end;
  host_cq_head := 0;
  host_phase := true;
  host_cq_unrung := false;
end;

startstate "enabled"
begin
  host_reset();
  host_mode := HOST_RUN;
  resets_left := NumResets;
  mode := CTRL_RUN;
  epoch := 0;
  queues_reset();
  for e: Epoch do
    for t: Ctx do fw[e][t] := FW_NONE; end;
  end;
  fw_acked := false;
end;

-- HOST SUBMISSION
-- The entry is written before its doorbell, and PCIe keeps the two in order.
ruleset s: SqId; c: Cid; k: Kind do
  rule "host submits"
    host_mode = HOST_RUN & !host_cmd[s][c].busy & next_slot(host_tail[s]) != host_head[s]
    & (FwCommands | k = KIND_HW)
  ==>
  begin
    sq_mem[s][host_tail[s]].published := true;
    sq_mem[s][host_tail[s]].cid := c;
    sq_mem[s][host_tail[s]].kind := k;
    host_cmd[s][c].busy := true;
    host_cmd[s][c].data := false;
    host_cmd[s][c].passed := false;
    host_cmd[s][c].slot := host_tail[s];
    host_tail[s] := next_slot(host_tail[s]);
    if mode = CTRL_RUN then
      sq_tail[s] := host_tail[s];
    end;
  end;
end;

-- HOST REAP
rule "host reads a CQE"
  host_mode = HOST_RUN & cq_mem[host_cq_head].phase = host_phase
==>
var s: SqId; c: Cid; hd: Slot;
begin
  alias e: cq_mem[host_cq_head] do
    assert e.fresh "host reads a stale CQE with the current phase";
    s := e.sq;
    c := e.cid;
    hd := e.sqhd;
    assert host_cmd[s][c].busy "CQE for a command that is not outstanding";
    assert host_cmd[s][c].data "CQE visible before the command's data";
    assert sq_dist(host_head[s], hd) <= sq_dist(host_head[s], host_tail[s])
      "SQ head reported past the host's tail";

    -- Slots before the reported head go back to the host.
    while host_head[s] != hd do
      assert !(fetch[s].active &
               sq_dist(fetch[s].start, host_head[s]) >= fetch[s].served &
               sq_dist(fetch[s].start, host_head[s]) < fetch[s].count)
        "SQ slot handed back while its fetch is still reading it";
      for other: Cid do
        if host_cmd[s][other].busy & !host_cmd[s][other].passed then
          if host_cmd[s][other].slot = host_head[s] then
            host_cmd[s][other].passed := true;
            undefine host_cmd[s][other].slot;
          end;
        end;
      end;
      sq_mem[s][host_head[s]].published := false;
      undefine sq_mem[s][host_head[s]].cid;
      undefine sq_mem[s][host_head[s]].kind;
      host_head[s] := next_slot(host_head[s]);
    end;

    assert host_cmd[s][c].passed "SQ head in a CQE has not passed the command's own entry";
    host_cmd[s][c].busy := false;
    host_cmd[s][c].data := false;
    host_cmd[s][c].passed := false;
    e.fresh := false;
    undefine e.sq;
    undefine e.cid;
    undefine e.sqhd;
  end;
  host_cq_head := next_cq(host_cq_head);
  if host_cq_head = 0 then host_phase := !host_phase; end;
  host_cq_unrung := true;
end;

rule "host rings the CQ head doorbell"
  host_mode = HOST_RUN & host_cq_unrung
==>
begin
  host_cq_unrung := false;
  if mode = CTRL_RUN then
    assert cq_dist(cq_head, host_cq_head) <= cq_dist(cq_head, cq_tail) "invalid CQ head doorbell";
    if Fault != 4 then credit := credit + cq_dist(cq_head, host_cq_head); end;
    cq_head := host_cq_head;
  end;
end;

-- CONTROLLER RESET
rule "host clears CC.EN"
  host_mode = HOST_RUN & mode = CTRL_RUN & resets_left > 0
==>
begin
  resets_left := resets_left - 1;
  host_mode := HOST_WAIT_OFF;
  mode := CTRL_DRAIN;
  fw_acked := false;
  msix_pending := false;
  msix_cover := 0;
end;

rule "reset ends with the acknowledgement"
  mode = CTRL_DRAIN & bus_idle() & fw_acked
==>
begin
  queues_reset();
  mode := CTRL_OFF;
end;

rule "reset ends on the acknowledgement timeout"
  mode = CTRL_DRAIN & bus_idle() & !fw_acked
==>
begin
  queues_reset();
  mode := CTRL_OFF;
end;

rule "host sees RDY low and enables again"
  host_mode = HOST_WAIT_OFF & mode = CTRL_OFF
==>
begin
  assert bus_idle() "host memory still in use after RDY fell";
  host_reset();
  host_mode := HOST_RUN;
  mode := CTRL_RUN;
  epoch := epoch + 1;
  fw_acked := false;
end;

-- FETCH
ruleset s: SqId; n: Batch do
  rule "fetch claims entries"
    mode = CTRL_RUN & !fetch[s].active
    & n <= sq_dist(sq_fetch[s], sq_tail[s])
    & n <= SqSize - sq_fetch[s]
    & n + reserved_ctx() <= free_ctx()
    & (Fault = 4 | n <= credit)
  ==>
  begin
    fetch[s].active := true;
    fetch[s].start := sq_fetch[s];
    fetch[s].count := n;
    fetch[s].served := 0;
    sq_fetch[s] := (sq_fetch[s] + n) % SqSize;
    sq_inflight[s] := sq_inflight[s] + n;
    if Fault != 4 then credit := credit - n; end;
    if Fault = 1 then sq_head[s] := sq_fetch[s]; end;
  end;
end;

procedure place_entry(s: SqId; slot: Slot);
var placed: boolean;
begin
  placed := false;
  for t: Ctx do
    if !placed & ctx[t].state = CTX_FREE then
      placed := true;
      ctx[t].sq := s;
      ctx[t].cid := sq_mem[s][slot].cid;
      ctx[t].kind := sq_mem[s][slot].kind;
      ctx[t].write := WR_NONE;
      if sq_mem[s][slot].kind = KIND_HW then
        ctx[t].state := CTX_EXEC;
      else
        ctx[t].state := CTX_FWD;
      end;
    end;
  end;
  assert placed "no context for a fetched entry";
end;

-- The entries of a read go to their contexts when its last beat returns, as
-- the head moves. The slots cannot change before that, because the host gets
-- them back only from a later head.
ruleset s: SqId do
  rule "fetch returns an entry"
    fetch[s].active
  ==>
  var slot: Slot;
  begin
    slot := (fetch[s].start + fetch[s].served) % SqSize;
    assert sq_mem[s][slot].published "fetch reads an SQ slot that the host has not published";
    if mode = CTRL_RUN & Fault = 6 then place_entry(s, slot); end;
    fetch[s].served := fetch[s].served + 1;
    if fetch[s].served = fetch[s].count then
      if mode = CTRL_RUN & Fault != 6 then
        for k: 0..MaxBatch-1 do
          if k < fetch[s].count then place_entry(s, (fetch[s].start + k) % SqSize); end;
        end;
      end;
      if Fault != 1 then sq_head[s] := (fetch[s].start + fetch[s].count) % SqSize; end;
      fetch[s].active := false;
      undefine fetch[s].start;
      undefine fetch[s].count;
      undefine fetch[s].served;
    end;
  end;
end;

-- HARDWARE COMMANDS
ruleset t: Ctx do
  rule "command issues its data write"
    mode = CTRL_RUN & ctx[t].state = CTX_EXEC & ctx[t].write = WR_NONE
  ==>
  begin
    ctx[t].write := WR_ISSUED;
    if Fault = 2 then append_pending(t); end;
  end;

  -- Host memory takes the write before it responds, so one step stands for both.
  rule "data write completes"
    ctx[t].write = WR_ISSUED
  ==>
  begin
    ctx[t].write := WR_DONE;
    host_cmd[ctx[t].sq][ctx[t].cid].data := true;
    if ctx[t].kind = KIND_FW then
      xfer_busy := false;
      if fw[epoch][t] = FW_XFER then fw[epoch][t] := FW_XFER_DONE; end;
    elsif mode = CTRL_RUN & Fault != 2 then
      assert ctx[t].state = CTX_EXEC "data response for a command not executing";
      append_pending(t);
    end;
  end;
end;

-- FIRMWARE COMMANDS
ruleset t: Ctx do
  rule "firmware pops a forwarded command"
    mode = CTRL_RUN & ctx[t].state = CTX_FWD & fw[epoch][t] = FW_NONE
  ==>
  begin
    ctx[t].state := CTX_FW_HELD;
    fw[epoch][t] := FW_HELD;
  end;
end;

ruleset e: Epoch; t: Ctx do
  rule "firmware starts the transfer"
    fw[e][t] = FW_HELD & !xfer_busy
  ==>
  begin
    if mode = CTRL_RUN & e = epoch & ctx[t].state = CTX_FW_HELD & ctx[t].write = WR_NONE then
      xfer_busy := true;
      ctx[t].write := WR_ISSUED;
      fw[e][t] := FW_XFER;
    else
      fw[e][t] := FW_NONE;
    end;
  end;

  -- The CPL_STATUS write is held while any transfer runs.
  rule "firmware completes the command"
    fw[e][t] = FW_XFER_DONE & !xfer_busy
  ==>
  begin
    if mode = CTRL_RUN & (Fault = 5 | e = epoch) & ctx[t].state = CTX_FW_HELD then
      append_pending(t);
    end;
    fw[e][t] := FW_NONE;
  end;
end;

rule "firmware acknowledges the reset"
  mode = CTRL_DRAIN & !fw_acked
==>
begin
  for e: Epoch do
    for t: Ctx do fw[e][t] := FW_NONE; end;
  end;
  fw_acked := true;
end;

-- COMPLETIONS
-- The post takes the next CQ slot and builds the CQE with the SQ head of that moment.
rule "post the oldest pending completion"
  mode = CTRL_RUN & pending_len > 0 & next_cq(cq_tail) != cq_head
==>
var t: Ctx;
begin
  t := pending[0];
  for i: 0..NumCtx-2 do
    if i + 1 < pending_len then pending[i] := pending[i + 1]; end;
  end;
  pending_len := pending_len - 1;
  undefine pending[pending_len];

  cqe_write[cqe_len].ctx := t;
  cqe_write[cqe_len].slot := cq_tail;
  cqe_write[cqe_len].phase := cq_phase;
  cqe_write[cqe_len].sqhd := sq_head[ctx[t].sq];
  cqe_len := cqe_len + 1;
  ctx[t].state := CTX_POSTED;
  sq_inflight[ctx[t].sq] := sq_inflight[ctx[t].sq] - 1;
  cq_tail := next_cq(cq_tail);
  if cq_tail = 0 then cq_phase := !cq_phase; end;
  if Fault = 3 then
    msix_pending := true;
    msix_cover := 0;
    msix_cover := cqe_len;
  end;
end;

-- CQE writes share one AXI ID, so host memory takes them in order, each before its response.
rule "CQE write completes"
  cqe_len > 0
==>
var t: Ctx;
begin
  t := cqe_write[0].ctx;
  alias w: cqe_write[0]; e: cq_mem[cqe_write[0].slot] do
    assert !e.fresh "CQE written to a slot that the host has not freed";
    assert ctx[t].state = CTX_POSTED "CQE write for a context that was not posted";
    e.phase := w.phase;
    e.fresh := true;
    e.sq := ctx[t].sq;
    e.cid := ctx[t].cid;
    e.sqhd := w.sqhd;
  end;
  for i: 0..CqSize-2 do
    if i + 1 < cqe_len then cqe_write[i] := cqe_write[i + 1]; end;
  end;
  cqe_len := cqe_len - 1;
  undefine cqe_write[cqe_len];
  if msix_cover > 0 then msix_cover := msix_cover - 1; end;
  if msix_wait > 0 then msix_wait := msix_wait - 1; end;
  clear_ctx(t);
  if mode = CTRL_RUN then msix_pending := true; end;
end;

-- MSI-X
rule "send the MSI-X message"
  mode = CTRL_RUN & msix_pending & !msix_valid
==>
begin
  msix_pending := false;
  msix_valid := true;
  msix_wait := msix_cover;
  msix_cover := 0;
end;

rule "host takes the MSI-X message"
  msix_valid
==>
begin
  assert msix_wait = 0 "MSI-X message seen before the CQE it covers";
  msix_valid := false;
  msix_wait := 0;
end;

-- PROPERTIES
invariant "every command in flight has a free CQ entry"
  mode != CTRL_RUN | total_inflight() <= CqSize - 1 - cq_dist(cq_head, cq_tail);

invariant "credit counts free CQ entries less the commands in flight"
  mode != CTRL_RUN | Fault = 4 | credit = CqSize - 1 - cq_dist(cq_head, cq_tail) - total_inflight();

invariant "controller tail matches the host"
  mode != CTRL_RUN | host_mode != HOST_RUN | forall s: SqId do sq_tail[s] = host_tail[s] end;

invariant "controller CQ state matches host memory"
  mode != CTRL_RUN | host_mode != HOST_RUN |
  cq_dist(host_cq_head, cq_tail) + cq_dist(cq_head, host_cq_head) = cq_dist(cq_head, cq_tail);

liveness "every outstanding command can complete"
  forall s: SqId do forall c: Cid do !host_cmd[s][c].busy end end;
