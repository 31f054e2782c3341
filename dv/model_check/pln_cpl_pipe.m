-- SIZES
const
  NumCq: 2;          -- CQ 0 sends events, CQ 1 has IEN clear
  NumCtx: 3;
  CqEntries: 2;      -- entries per CQ, one of them always empty
  PostDepth: 4;      -- posts waiting for post_rsp plus CQEs waiting for the DMA
  WriteDepth: 8;     -- CQE writes waiting for cdone
  NumResets: 1;

  -- A nonzero fault breaks one rule of the RTL, to show that the checks can fail.
  -- 1: no post_held, 2: no link skip when a pop empties the list it appends to.
  Fault: 0;
  PostRoomCheck: true;   -- off, fault 1 must be caught by the liveness property

-- TYPES
type
  Cq: 0..NumCq-1;
  Ctx: scalarset(NumCtx);
  CtxCount: 0..NumCtx;
  Occ: 0..CqEntries-1;

  Ghost: enum { G_FREE, G_LISTED, G_POPPED, G_POSTED, G_BUILT, G_WRITING, G_WRITTEN };

  Item: record
    ctx: Ctx;
    cq: Cq;
  end;

  PostStage: enum { QP_IDLE, QP_WAIT, QP_RD, QP_P1, QP_P2, QP_P3 };
  Mode: enum { M_RUN, M_HALT };

-- STATE
var
  -- intake and append
  acc_valid: boolean;
  acc: Item;
  app_valid: boolean;
  app: Item;

  -- pending lists and RAMs
  nonempty: array [Cq] of boolean;
  head: array [Cq] of Ctx;
  tail: array [Cq] of Ctx;
  next_ram: array [Ctx] of Ctx;
  rec_ram: array [Ctx] of Item;     -- the record stands for the CQE fields of the request

  -- CQ pick
  pick_phase: 0..3;
  snap: array [Cq] of boolean;
  prefer_high: boolean;             -- group arbiter mask after a grant of CQ 0
  held_valid: boolean;
  held_idx: Cq;
  offer_full: boolean;
  offer_cq: Cq;

  -- pop and post
  pop_valid: boolean;
  popped: Item;
  popped_more: boolean;
  next_rd: Ctx;
  rec_rd: Item;
  post_valid: boolean;
  post: Item;

  -- FIFOs
  wait_fifo: array [0..PostDepth-1] of Item;
  wait_count: 0..PostDepth;
  cqe_fifo: array [0..PostDepth-1] of Item;
  cqe_count: 0..PostDepth;
  write_fifo: array [0..WriteDepth-1] of Item;
  write_count: 0..WriteDepth;
  done_count: 0..WriteDepth;
  rel_sent: boolean;
  ev_sent: boolean;

  -- pln_queue post side
  qp_stage: PostStage;
  qp_cq: Cq;
  rsp_valid: boolean;
  cq_room_r: array [Cq] of boolean;
  post_held: array [Cq] of boolean;
  occ: array [Cq] of Occ;           -- posted and not freed by a head doorbell
  seen: array [Cq] of Occ;          -- written and not freed

  -- DMA and control
  dma_out: 0..WriteDepth;
  mode: Mode;
  resets_left: 0..NumResets;
  halt_reqs: 0..1;                  -- completion requests still arriving after halt

  -- ghost
  ghost: array [Ctx] of Ghost;
  order: array [Cq] of array [0..NumCtx-1] of Ctx;   -- append order of each list
  order_len: array [Cq] of CtxCount;

-- HELPERS
function room_out(q: Cq): boolean;
begin
  return cq_room_r[q] & (Fault = 1 | !post_held[q]);
end;

function cq_ready(q: Cq): boolean;
begin
  return nonempty[q] & room_out(q);
end;

function cpl_idle(): boolean;
begin
  return !acc_valid & !app_valid & !pop_valid & !post_valid
         & wait_count = 0 & cqe_count = 0 & write_count = 0;
end;

function post_ready(): boolean;
begin
  return post_valid & qp_stage = QP_IDLE & cq_room_r[post.cq];
end;

function pop_go(): boolean;
begin
  return pick_phase = 3 & offer_full & cq_ready(offer_cq) & mode = M_RUN
         & !pop_valid & !post_valid & wait_count + cqe_count < PostDepth;
end;

function row_reads_cq(q: Cq): boolean;
begin
  if qp_stage = QP_IDLE | qp_stage = QP_WAIT then return false; end;
  return qp_cq = q;
end;

procedure order_pop(q: Cq);
begin
  for i: 0..NumCtx-2 do
    if i + 1 < order_len[q] then order[q][i] := order[q][i + 1]; end;
  end;
  order_len[q] := order_len[q] - 1;
  undefine order[q][order_len[q]];
end;

procedure clear_unit();
begin
  acc_valid := false;
  undefine acc;
  app_valid := false;
  undefine app;
  for q: Cq do
    nonempty[q] := false;
    undefine head[q];
    undefine tail[q];
    snap[q] := false;
    for i: 0..NumCtx-1 do undefine order[q][i]; end;
    order_len[q] := 0;
  end;
  pick_phase := 0;
  held_valid := false;
  undefine held_idx;
  offer_full := false;
  undefine offer_cq;
  pop_valid := false;
  undefine popped;
  popped_more := false;
  undefine next_rd;
  undefine rec_rd;
  post_valid := false;
  undefine post;
  for i: 0..PostDepth-1 do
    undefine wait_fifo[i];
    undefine cqe_fifo[i];
  end;
  wait_count := 0;
  cqe_count := 0;
  for i: 0..WriteDepth-1 do undefine write_fifo[i]; end;
  write_count := 0;
  done_count := 0;
  rel_sent := false;
  ev_sent := false;
end;

-- The queue is recreated with an empty CQ after a reset, so its own state starts over.
procedure clear_queue();
begin
  qp_stage := QP_IDLE;
  undefine qp_cq;
  rsp_valid := false;
  for q: Cq do
    cq_room_r[q] := true;
    post_held[q] := false;
    occ[q] := 0;
    seen[q] := 0;
  end;
end;

startstate
begin
  clear_unit();
  clear_queue();
  undefine next_ram;
  undefine rec_ram;
  prefer_high := false;
  dma_out := 0;
  mode := M_RUN;
  resets_left := NumResets;
  halt_reqs := 0;
  for t: Ctx do ghost[t] := G_FREE; end;
end;

-- One cycle. The rule parameters are the inputs of that cycle: a completion request,
-- the ready of the DMA, release and event ports, a cdone, the queue's grant of the
-- post, a head doorbell that frees every written entry of a CQ, and a reset step.
ruleset req: 0..NumCq; cwr_ready: boolean; cdone: boolean;
        rel_ready: boolean; ev_ready: boolean; grant: boolean; db: 0..NumCq; rst: boolean do
  rule "clock"
    -- Unused inputs take one value, to avoid repeating the same step. The
    -- cheap terms come first because every combination is tried in every state.
    (!grant | qp_stage = QP_WAIT)
    & (!cdone | dma_out > 0)
    & (!rel_ready | done_count > 0)
    & (!ev_ready | done_count > 0)
    & (!cwr_ready | (cqe_count > 0 & mode = M_RUN))
    & (db = 0 | (mode = M_RUN & seen[db - 1] > 0 & !row_reads_cq(db - 1)))
    & (!rst | (mode = M_RUN & resets_left > 0) | (mode = M_HALT & cpl_idle() & dma_out = 0))
    & (req = 0 | ((mode = M_RUN | halt_reqs > 0) & exists t: Ctx do ghost[t] = G_FREE end))
  ==>
  var
    go: boolean;
    fire: boolean;
    cwr_fire: boolean;
    cwr_drop: boolean;
    retire: boolean;
    need_ev: boolean;
    rel_over: boolean;
    ev_over: boolean;
    push_wait: boolean;
    pop_wait: boolean;
    app_same: boolean;
    pop_last: boolean;
    n_acc_valid: boolean;
    n_acc: Item;
    n_pop_valid: boolean;
    n_popped: Item;
    n_popped_more: boolean;
    n_next_rd: Ctx;
    n_rec_rd: Item;
    n_post_valid: boolean;
    n_post: Item;
    n_nonempty: array [Cq] of boolean;
    n_head: array [Cq] of Ctx;
    n_tail: array [Cq] of Ctx;
    n_rsp_valid: boolean;
    head_item: Item;
    q: Cq;
  begin
    -- COMBINATIONAL
    go := pop_go();
    fire := post_ready();
    cwr_fire := cwr_ready & cqe_count > 0 & write_count < WriteDepth & mode = M_RUN;
    cwr_drop := cqe_count > 0 & mode = M_HALT;
    need_ev := false;
    if done_count > 0 then need_ev := write_fifo[0].cq = 0; end;
    rel_over := rel_sent | rel_ready;
    ev_over := !need_ev | ev_sent | ev_ready;
    retire := done_count > 0 & rel_over & ev_over;
    push_wait := fire;
    pop_wait := rsp_valid;
    app_same := false;
    pop_last := false;
    if go then
      pop_last := head[offer_cq] = tail[offer_cq];
      if app_valid then app_same := app.cq = offer_cq; end;
    end;

    -- RESET PULSE
    -- init_req clears the unit, pln_ctx frees every context and the queues start again.
    if rst & mode = M_HALT then
      assert dma_out = 0 "init_req with a CQE write in flight";
      clear_unit();
      clear_queue();
      for t: Ctx do ghost[t] := G_FREE; end;
      undefine next_ram;
      undefine rec_ram;
      mode := M_RUN;
      halt_reqs := 0;
      return;
    end;

    -- INTAKE
    undefine n_acc;
    n_acc_valid := req > 0;
    if req > 0 then
      -- Free contexts hold no state, so any of them stands for all.
      for t: Ctx do
        if ghost[t] = G_FREE & isundefined(n_acc.ctx) then n_acc.ctx := t; end;
      end;
      n_acc.cq := req - 1;
      ghost[n_acc.ctx] := G_LISTED;
      if mode = M_HALT then halt_reqs := halt_reqs - 1; end;
    end;
    if acc_valid then rec_ram[acc.ctx] := acc; end;

    -- PENDING LISTS
    n_nonempty := nonempty;
    for c: Cq do
      if nonempty[c] then
        n_head[c] := head[c];
        n_tail[c] := tail[c];
      else
        undefine n_head[c];
        undefine n_tail[c];
      end;
    end;
    if go & pop_last & !app_same then n_nonempty[offer_cq] := false; end;
    if app_valid then n_nonempty[app.cq] := true; end;
    if app_valid then
      n_tail[app.cq] := app.ctx;
      if !nonempty[app.cq] | (go & app_same & pop_last & Fault != 2) then
        n_head[app.cq] := app.ctx;
      end;
      if nonempty[app.cq] & !(go & app_same & pop_last & Fault != 2) then
        next_ram[tail[app.cq]] := app.ctx;
      end;
      order[app.cq][order_len[app.cq]] := app.ctx;
      order_len[app.cq] := order_len[app.cq] + 1;
    end;
    if pop_valid & popped_more then n_head[popped.cq] := next_rd; end;
    for c: Cq do
      if !n_nonempty[c] then undefine n_head[c]; undefine n_tail[c]; end;
    end;

    -- POP
    n_pop_valid := go;
    if go then
      q := offer_cq;
      assert order_len[q] > 0 & order[q][0] = head[q] "pop out of order";
      order_pop(q);
      n_popped.ctx := head[q];
      n_popped.cq := q;
      n_popped_more := !pop_last;
      if pop_last then undefine n_next_rd; else n_next_rd := next_ram[head[q]]; end;
      n_rec_rd := rec_ram[head[q]];
      ghost[head[q]] := G_POPPED;
    else
      undefine n_popped;
      n_popped_more := false;
      undefine n_next_rd;
      undefine n_rec_rd;
    end;

    -- POST
    n_post_valid := post_valid;
    if post_valid then n_post := post; else undefine n_post; end;
    if pop_valid then
      assert rec_rd.ctx = popped.ctx & rec_rd.cq = popped.cq "record of another context";
      n_post_valid := true;
      n_post := popped;
    elsif fire then
      n_post_valid := false;
      undefine n_post;
    end;

    -- QUEUE PIPELINE
    n_rsp_valid := false;
    if fire then
      post_held[post.cq] := true;
      for c: Cq do
        if c != post.cq then post_held[c] := false; end;
      end;
      ghost[post.ctx] := G_POSTED;
    end;
    switch qp_stage
    case QP_WAIT: if grant then qp_stage := QP_RD; end;
    case QP_RD: qp_stage := QP_P1;
    case QP_P1: qp_stage := QP_P2;
    case QP_P2: qp_stage := QP_P3;
    case QP_P3:
      assert occ[qp_cq] < CqEntries - 1 "CQE posted to a full CQ";
      occ[qp_cq] := occ[qp_cq] + 1;
      cq_room_r[qp_cq] := occ[qp_cq] < CqEntries - 1;
      for c: Cq do post_held[c] := false; end;
      qp_stage := QP_IDLE;
      undefine qp_cq;
      n_rsp_valid := true;
    else
    endswitch;
    if fire then
      qp_stage := QP_WAIT;
      qp_cq := post.cq;
    end;
    if db > 0 then
      occ[db - 1] := occ[db - 1] - seen[db - 1];
      seen[db - 1] := 0;
      cq_room_r[db - 1] := occ[db - 1] < CqEntries - 1;
    end;

    -- WAIT AND CQE FIFOS
    if pop_wait then
      head_item := wait_fifo[0];
      for i: 0..PostDepth-2 do
        if i + 1 < wait_count then wait_fifo[i] := wait_fifo[i + 1]; end;
      end;
      wait_count := wait_count - 1;
      undefine wait_fifo[wait_count];
      assert cqe_count < PostDepth | cwr_fire | cwr_drop "CQE FIFO overflow";
    end;
    if push_wait then
      assert wait_count < PostDepth "wait FIFO overflow";
      wait_fifo[wait_count] := post;
      wait_count := wait_count + 1;
    end;
    if cwr_fire | cwr_drop then
      if cwr_fire then
        write_fifo[write_count] := cqe_fifo[0];
        write_count := write_count + 1;
        dma_out := dma_out + 1;
        ghost[cqe_fifo[0].ctx] := G_WRITING;
      end;
      for i: 0..PostDepth-2 do
        if i + 1 < cqe_count then cqe_fifo[i] := cqe_fifo[i + 1]; end;
      end;
      cqe_count := cqe_count - 1;
      undefine cqe_fifo[cqe_count];
    end;
    if pop_wait then
      cqe_fifo[cqe_count] := head_item;
      cqe_count := cqe_count + 1;
      ghost[head_item.ctx] := G_BUILT;
    end;

    -- CDONE, RELEASE AND EVENT
    if retire then
      assert ghost[write_fifo[0].ctx] = G_WRITTEN "release before the CQE write is done";
      ghost[write_fifo[0].ctx] := G_FREE;
      -- A released row must be written again before it is read.
      undefine next_ram[write_fifo[0].ctx];
      undefine rec_ram[write_fifo[0].ctx];
      for i: 0..WriteDepth-2 do
        if i + 1 < write_count then write_fifo[i] := write_fifo[i + 1]; end;
      end;
      write_count := write_count - 1;
      undefine write_fifo[write_count];
      done_count := done_count - 1;
      rel_sent := false;
      ev_sent := false;
    elsif done_count > 0 then
      if rel_ready then rel_sent := true; end;
      if need_ev & ev_ready then ev_sent := true; end;
    end;
    if cdone then
      assert done_count < WriteDepth "done FIFO overflow";
      ghost[write_fifo[done_count].ctx] := G_WRITTEN;
      seen[write_fifo[done_count].cq] := seen[write_fifo[done_count].cq] + 1;
      done_count := done_count + 1;
      dma_out := dma_out - 1;
    end;

    -- CQ PICK
    switch pick_phase
    case 0:
      for c: Cq do snap[c] := cq_ready(c); end;
    case 1:
      held_valid := snap[0] | snap[1];
      if snap[1] & (!snap[0] | prefer_high) then
        held_idx := 1;
      elsif snap[0] then
        held_idx := 0;
      else
        undefine held_idx;
      end;
    case 2:
      offer_full := held_valid;
      if held_valid then offer_cq := held_idx; else undefine offer_cq; end;
    case 3:
      if go then prefer_high := offer_cq = 0; end;
    endswitch;
    pick_phase := (pick_phase + 1) % 4;

    -- REGISTERS
    app_valid := acc_valid;
    if acc_valid then app := acc; else undefine app; end;
    acc_valid := n_acc_valid;
    if n_acc_valid then acc := n_acc; else undefine acc; end;
    nonempty := n_nonempty;
    for c: Cq do
      if n_nonempty[c] then
        head[c] := n_head[c];
        tail[c] := n_tail[c];
      else
        undefine head[c];
        undefine tail[c];
      end;
    end;
    pop_valid := n_pop_valid;
    popped_more := n_popped_more;
    if n_pop_valid then
      popped := n_popped;
      rec_rd := n_rec_rd;
    else
      undefine popped;
      undefine rec_rd;
    end;
    if n_pop_valid & n_popped_more then next_rd := n_next_rd; else undefine next_rd; end;
    post_valid := n_post_valid;
    if n_post_valid then post := n_post; else undefine post; end;
    rsp_valid := n_rsp_valid;

    -- HALT
    if rst & mode = M_RUN then
      mode := M_HALT;
      resets_left := resets_left - 1;
      halt_reqs := 1;
    end;
  end;
end;

-- PROPERTIES
invariant "lists hold their contexts in append order"
  forall q: Cq do
    (pop_valid & popped.cq = q)
    | (nonempty[q] = (order_len[q] > 0)
       & (nonempty[q] -> (head[q] = order[q][0] & tail[q] = order[q][order_len[q] - 1])))
  end;

-- Doorbells are dropped during a reset, so a post that waited for room would hold the drain.
invariant "a shown post never waits for CQ room"
  !PostRoomCheck | !post_valid | cq_room_r[post.cq];

invariant "FIFO room is reserved for every post"
  wait_count + cqe_count + (post_valid ? 1 : 0) + (pop_valid ? 1 : 0) <= PostDepth;

liveness "every context can be released"
  forall t: Ctx do ghost[t] = G_FREE end;
