const
  NCORE : 2;
  NWALK : 2;
  NPAGE : 2;

  -- fence slots of a core, and whether cores send INVAL and ORDER beside FENCE
  NSLOT : 2;
  SVINVAL : true;
  -- 1: only the first core to send an operation sends any
  FENCE_CORES : NCORE;
  -- operations of another context, which match no entry and no walker
  OTHER_CONTEXT : true;
  -- operations with an address. with one page such an operation acts as one
  -- without address and marks fewer copies, so leaving it out loses no error
  ADDR_FENCES : true;
  -- operations of different cores run one at a time; a core's own overlap
  SERIAL_CORES : true;
  -- marks are set at acceptance, as the property is stated, or at the broadcast,
  -- which is stricter and is how the release 1.3 runs set them
  MARK_AT_ACCEPT : SVINVAL;

  -- software gives the ASID a new root once and issues a fence without address
  CTX_SWITCH : false;
  -- L1 entries, filled from kept responses and hit by later requests
  L1_FILL : CTX_SWITCH;

  -- 0: no fence starts while a restarted walk is unfinished
  -- 1: fences start at once, a stale MSHR keeps a fresh walk response, and
  --    fence ready is withheld while a walk has restarted RESTART_HOLD times
  FENCE_RULE : 1;
  RESTART_HOLD : 2;

  -- fence ready is also withheld while a request has been discarded this many times, 0 is off
  DISCARD_HOLD : 2;

  -- fixes found by this model, false brings the counterexample back
  HELD_DRAIN : true;
  IDLE_INSERT_CANCEL : true;

  -- rules of the fence slots, false brings the failing case back: the done of a
  -- FENCE or ORDER waits for the earlier operations of its core, and a core
  -- has at most one operation waiting for its broadcast
  EARLIER_WAIT : true;
  ONE_QUEUED : true;

  -- detach at a fence, false brings back the path that caches old-context work
  WHOLE_CONTEXT_MATCH : true;
  DETACH_WALKER : true;
  DETACH_QUEUED : true;
  DETACH_MSHR : true;
  -- true lets a detached walk start from a walk-cache entry of the new context
  DETACH_PWC_LOOKUP : false;

  -- progress bounds
  RESTART_LIMIT : (FENCE_RULE = 0 ? 1 : RESTART_HOLD + NCORE);
  DISCARD_LIMIT : DISCARD_HOLD + NCORE;

type
  core_t : scalarset(NCORE);
  walker_t : scalarset(NWALK);
  page_t : scalarset(NPAGE);
  slot_t : scalarset(NCORE);
  fence_slot_t : scalarset(NSLOT);
  lane_t : 0..NCORE*NSLOT-1;
  ctx_t : 0..1;
  restart_t : 0..RESTART_LIMIT;
  discard_t : 0..DISCARD_LIMIT;

  fence_kind_t : enum { F_ADDR, F_WIDE, F_OTHER };

  fence_t : record
    kind : fence_kind_t;
    page : page_t;
  end;

  op_t : enum { O_FENCE, O_INVAL, O_ORDER };

  -- P_WAIT: a FENCE or ORDER of the core waits for its done
  port_t : enum { P_IDLE, P_VALID, P_WAIT };

  -- a FENCE or INVAL in its slot: waiting for its broadcast, running, or a
  -- complete FENCE waiting for the earlier operations of its core
  fence_state_t : enum { FS_FREE, FS_QUEUED, FS_RUNNING, FS_COMPLETE };

  -- bank_op: its L2 op is still to come; before: requests sent before its
  -- broadcast, which may pass the bank op; drain: held responses that must
  -- leave before it is complete
  fence_slot_rec_t : record
    state : fence_state_t;
    op : op_t;
    fence : fence_t;
    ctx_fence : boolean;
    bank_op : boolean;
    lane : lane_t;
    before : array [core_t] of boolean;
    drain : array [core_t] of boolean;
  end;

  -- one mark per core: PTE data read before an operation of that core was
  -- accepted or broadcast
  marks_t : array [core_t] of boolean;

  -- work of a request accepted before an operation of a core that matches its
  -- context, per core until that core's next FENCE or ORDER is done, and then
  -- whichever core it was
  early_t : record
    running : array [core_t] of boolean;
    done : boolean;
  end;

  mshr_t : record
    busy : boolean;
    page : page_t;
    ctx : ctx_t;
    stale : boolean;
    detach : boolean;
    early : early_t;
    discards : discard_t;
  end;

  req_t : record
    valid : boolean;
    page : page_t;
  end;

  rsp_t : record
    valid : boolean;
    page : page_t;
    pre : marks_t;
    fresh : boolean;
    ctx : ctx_t;
    detach : boolean;
  end;

  held_t : record
    valid : boolean;
    page : page_t;
    pre : marks_t;
  end;

  entry_t : record
    valid : boolean;
    pre : marks_t;
    ctx : ctx_t;
  end;

  l1_t : record
    valid : boolean;
    page : page_t;
    pre : marks_t;
    ctx : ctx_t;
  end;

  miss_state_t : enum { MT_FREE, MT_QUEUED, MT_WALKING };

  miss_t : record
    state : miss_state_t;
    page : page_t;
    ctx : ctx_t;
    detach : boolean;
    early : early_t;
    waiters : array [core_t] of boolean;
    walker : walker_t;
    restarts : restart_t;
    hold : boolean;
  end;

  walk_state_t : enum { W_IDLE, W_ROOT, W_LEAF, W_RESULT };

  -- root_ctx: the context whose root PTE the walk uses
  walker_rec_t : record
    state : walk_state_t;
    slot : slot_t;
    page : page_t;
    stale : boolean;
    restarted : boolean;
    root_pre : marks_t;
    root_ctx : ctx_t;
    result_pre : marks_t;
    insert : boolean;
    insert_pre : marks_t;
    insert_ctx : ctx_t;
  end;

  read_t : record
    valid : boolean;
    leaf : boolean;
  end;

var
  mshr : array [core_t] of mshr_t;
  req : array [core_t] of req_t;
  rsp : array [core_t] of rsp_t;
  held : array [core_t] of held_t;

  port : array [core_t] of port_t;
  port_op : array [core_t] of op_t;
  port_fence : array [core_t] of fence_t;
  port_switch : array [core_t] of boolean;
  fence_core : core_t;
  fences : array [core_t] of array [fence_slot_t] of fence_slot_rec_t;
  -- operations accepted in the current cycle are still waiting for their broadcast
  batch_open : boolean;

  l1 : array [core_t] of l1_t;
  l2 : array [page_t] of entry_t;
  miss : array [slot_t] of miss_t;
  walker : array [walker_t] of walker_rec_t;
  read_req : array [walker_t] of read_t;
  pwc : entry_t;

  cur_ctx : ctx_t;
  switched : boolean;
  switch_done : boolean;

-- fence filters

function hits_page(f : fence_t; page : page_t) : boolean;
begin
  return f.kind = F_WIDE | (f.kind = F_ADDR & f.page = page);
end;

-- the root PTE is a non-leaf PTE, which only a fence without address orders
function hits_root(f : fence_t) : boolean;
begin
  return f.kind = F_WIDE;
end;

function hits_context(f : fence_t) : boolean;
begin
  return f.kind != F_OTHER;
end;

function hold_ready() : boolean;
begin
  if DISCARD_HOLD > 0 & exists c : core_t do mshr[c].busy & mshr[c].discards >= DISCARD_HOLD end then
    return true;
  end;
  if FENCE_RULE = 1 then
    return exists s : slot_t do miss[s].state != MT_FREE & miss[s].hold end;
  end;
  return false;
end;

function restart_pending() : boolean;
begin
  return exists w : walker_t do walker[w].stale | walker[w].restarted end;
end;

function queued() : boolean;
begin
  return exists c : core_t do exists k : fence_slot_t do fences[c][k].state = FS_QUEUED end end;
end;

function queued_count() : 0..NCORE*NSLOT;
var n : 0..NCORE*NSLOT;
begin
  n := 0;
  for c : core_t do for k : fence_slot_t do
    if fences[c][k].state = FS_QUEUED then n := n + 1; end;
  end end;
  return n;
end;

function free_slot(c : core_t) : boolean;
begin
  return exists k : fence_slot_t do fences[c][k].state = FS_FREE end;
end;

-- s_fence_ready: a free slot, no hold, and no operation accepted in an
-- earlier cycle still waiting for its broadcast
function ready(c : core_t) : boolean;
begin
  return free_slot(c) & !hold_ready()
         & (!queued()
            | (batch_open
               & (!ONE_QUEUED | forall k : fence_slot_t do fences[c][k].state != FS_QUEUED end)));
end;

function lane_count() : lane_t;
var n : lane_t;
begin
  n := 0;
  for c : core_t do for k : fence_slot_t do
    if fences[c][k].state = FS_RUNNING & fences[c][k].bank_op then n := n + 1; end;
  end end;
  return n;
end;

function bank_op_passes(c : core_t) : boolean;
begin
  return forall d : core_t do forall k : fence_slot_t do
    !(fences[d][k].state = FS_RUNNING & fences[d][k].bank_op) | fences[d][k].before[c]
  end end;
end;

-- clearing and sending

procedure clear_marks(var m : marks_t);
begin
  for c : core_t do m[c] := false; end;
end;

procedure clear_read(var r : read_t);
begin
  r.valid := false;
  undefine r.leaf;
end;

procedure clear_early(var e : early_t);
begin
  for c : core_t do e.running[c] := false; end;
  e.done := false;
end;

procedure join_early(var e : early_t; other : early_t);
begin
  e.done := e.done | other.done;
  for c : core_t do e.running[c] := !e.done & (e.running[c] | other.running[c]); end;
end;

procedure early_done(var e : early_t; c : core_t);
begin
  if e.running[c] then
    for d : core_t do e.running[d] := false; end;
    e.done := true;
  end;
end;

function joinable(s : slot_t; c : core_t; p : page_t) : boolean;
begin
  return miss[s].state != MT_FREE & miss[s].page = p & !miss[s].detach
         & (!WHOLE_CONTEXT_MATCH | miss[s].ctx = mshr[c].ctx);
end;

procedure clear_rsp(c : core_t);
begin
  rsp[c].valid := false;
  undefine rsp[c].page;
  clear_marks(rsp[c].pre);
  undefine rsp[c].fresh;
  rsp[c].ctx := 0;
  rsp[c].detach := false;
end;

procedure clear_l1(c : core_t);
begin
  l1[c].valid := false;
  undefine l1[c].page;
  clear_marks(l1[c].pre);
  l1[c].ctx := 0;
end;

procedure clear_held(c : core_t);
begin
  held[c].valid := false;
  undefine held[c].page;
  clear_marks(held[c].pre);
end;

procedure clear_entry(var e : entry_t);
begin
  e.valid := false;
  clear_marks(e.pre);
  e.ctx := 0;
end;

procedure fill_entry(var e : entry_t; pre : marks_t; ctx : ctx_t);
begin
  if switch_done & ctx = 0 then
    error "old-context walk filled after done";
  end;
  e.valid := true;
  e.pre := pre;
  e.ctx := ctx;
end;

procedure clear_miss(s : slot_t);
begin
  miss[s].state := MT_FREE;
  undefine miss[s].page;
  miss[s].ctx := 0;
  miss[s].detach := false;
  clear_early(miss[s].early);
  for c : core_t do miss[s].waiters[c] := false; end;
  undefine miss[s].walker;
  miss[s].restarts := 0;
  miss[s].hold := false;
end;

procedure clear_insert(w : walker_t);
begin
  walker[w].insert := false;
  clear_marks(walker[w].insert_pre);
  walker[w].insert_ctx := 0;
end;

procedure clear_slot(c : core_t; k : fence_slot_t);
begin
  fences[c][k].state := FS_FREE;
  undefine fences[c][k].op;
  undefine fences[c][k].fence;
  fences[c][k].ctx_fence := false;
  fences[c][k].bank_op := false;
  undefine fences[c][k].lane;
  for d : core_t do
    fences[c][k].before[d] := false;
    fences[c][k].drain[d] := false;
  end;
end;

procedure clear_port(c : core_t);
begin
  undefine port_op[c];
  undefine port_fence[c];
  port_switch[c] := false;
end;

procedure send_read(w : walker_t; leaf : boolean);
begin
  assert !read_req[w].valid "second read from one walker";
  read_req[w].valid := true;
  read_req[w].leaf := leaf;
end;

procedure send_rsp(c : core_t; p : page_t; pre : marks_t; fresh : boolean;
                   ctx : ctx_t; detach : boolean);
begin
  if rsp[c].valid then
    error "second response for one MSHR";
  end;
  if !mshr[c].busy then
    error "response for an idle MSHR";
  end;
  rsp[c].valid := true;
  rsp[c].page := p;
  rsp[c].pre := pre;
  rsp[c].fresh := fresh;
  rsp[c].ctx := ctx;
  rsp[c].detach := detach;
end;

-- walker steps

procedure begin_attempt(w : walker_t);
begin
  walker[w].stale := false;
  clear_marks(walker[w].result_pre);
  if pwc.valid & (!miss[walker[w].slot].detach | DETACH_PWC_LOOKUP) then
    walker[w].root_pre := pwc.pre;
    walker[w].root_ctx := pwc.ctx;
    walker[w].state := W_LEAF;
    send_read(w, true);
  else
    clear_marks(walker[w].root_pre);
    walker[w].root_ctx := 0;
    walker[w].state := W_ROOT;
    send_read(w, false);
  end;
end;

procedure restart(w : walker_t);
var s : slot_t;
begin
  s := walker[w].slot;
  if !(miss[s].state = MT_WALKING & miss[s].walker = w) then
    error "stale walker without its miss entry";
  end;
  if miss[s].restarts = RESTART_LIMIT then
    error "walk restarted past its limit";
  end;
  miss[s].restarts := miss[s].restarts + 1;
  if FENCE_RULE = 1 & miss[s].restarts >= RESTART_HOLD then
    miss[s].hold := true;
  end;
  walker[w].restarted := true;
  begin_attempt(w);
end;

procedure free_walker(w : walker_t);
begin
  walker[w].state := W_IDLE;
  walker[w].stale := false;
  walker[w].restarted := false;
  undefine walker[w].slot;
  undefine walker[w].page;
  clear_marks(walker[w].root_pre);
  walker[w].root_ctx := 0;
  clear_marks(walker[w].result_pre);
end;

-- marks of core c's operation f on every copy of a matching PTE read so far,
-- and on the work of requests already accepted
procedure mark(c : core_t; f : fence_t);
begin
  for d : core_t do
    if rsp[d].valid & hits_page(f, rsp[d].page) then rsp[d].pre[c] := true; end;
    if held[d].valid & hits_page(f, held[d].page) then held[d].pre[c] := true; end;
    if l1[d].valid & hits_page(f, l1[d].page) then l1[d].pre[c] := true; end;
  end;
  for p : page_t do
    if l2[p].valid & hits_page(f, p) then l2[p].pre[c] := true; end;
  end;
  if pwc.valid & hits_root(f) then pwc.pre[c] := true; end;
  for w : walker_t do
    if walker[w].state = W_LEAF | walker[w].state = W_RESULT then
      if hits_root(f) then walker[w].root_pre[c] := true; end;
    end;
    if walker[w].state = W_RESULT & hits_page(f, walker[w].page) then
      walker[w].result_pre[c] := true;
    end;
    if walker[w].insert & hits_root(f) then walker[w].insert_pre[c] := true; end;
  end;

  for d : core_t do
    if mshr[d].busy & hits_context(f) then
      mshr[d].early.running[c] := !mshr[d].early.done;
    end;
  end;
  for s : slot_t do
    if miss[s].state != MT_FREE & hits_context(f) then
      miss[s].early.running[c] := !miss[s].early.done;
    end;
  end;
end;

-- broadcast, the work of cycles A and A+1 in one step

procedure broadcast(c : core_t; k : fence_slot_t);
var f : fence_t;
begin
  if fences[c][k].state != FS_QUEUED then
    error "broadcast of an operation that waits for none";
  end;
  batch_open := false;
  f := fences[c][k].fence;
  fences[c][k].lane := lane_count();
  fences[c][k].state := FS_RUNNING;
  fences[c][k].bank_op := true;
  if !MARK_AT_ACCEPT then mark(c, f); end;

  for d : core_t do
    if l1[d].valid & hits_page(f, l1[d].page) then clear_l1(d); end;
  end;

  -- detach of the work of requests accepted before the operation
  for d : core_t do
    if mshr[d].busy & hits_context(f) & DETACH_MSHR then
      mshr[d].detach := true;
    end;
  end;
  for s : slot_t do
    if miss[s].state = MT_QUEUED & hits_context(f) & DETACH_QUEUED then
      miss[s].detach := true;
    end;
    if miss[s].state = MT_WALKING & hits_context(f) & DETACH_WALKER then
      miss[s].detach := true;
    end;
  end;

  -- MSHRs and responses
  for d : core_t do
    if mshr[d].busy & (FENCE_RULE = 0 | hits_context(f)) then
      mshr[d].stale := true;
    end;
    if rsp[d].valid & hits_context(f) then
      rsp[d].fresh := false;
    end;
    fences[c][k].drain[d] := HELD_DRAIN & held[d].valid & hits_page(f, held[d].page);
  end;

  -- walk cache and walkers
  if pwc.valid & hits_context(f) then
    clear_entry(pwc);
  end;
  for w : walker_t do
    if walker[w].state != W_IDLE & hits_context(f) then
      walker[w].stale := true;
      clear_insert(w);
      if DETACH_WALKER then
        miss[walker[w].slot].detach := true;
      end;
      if walker[w].state = W_RESULT then
        restart(w);
      end;
    end;
    if IDLE_INSERT_CANCEL & walker[w].insert & hits_context(f) then
      clear_insert(w);
    end;
  end;

  -- requests sent before A+1 may pass the bank op
  for d : core_t do
    fences[c][k].before[d] := req[d].valid;
  end;
end;

-- at done every copy read before an operation of the core must be on its
-- way to a discard

procedure check_done(c : core_t; ctx_fence : boolean);
begin
  for d : core_t do
    if held[d].valid & held[d].pre[c] then
      error "translation read before the fence is returned after done";
    end;
    if rsp[d].valid & rsp[d].pre[c] then
      if !mshr[d].stale | (FENCE_RULE = 1 & rsp[d].fresh) then
        error "L2 response read before the fence is kept after done";
      end;
    end;
  end;
  for p : page_t do
    if l2[p].valid & l2[p].pre[c] then
      error "L2 entry read before the fence survives done";
    end;
  end;
  for d : core_t do
    if l1[d].valid & l1[d].pre[c] then
      error "L1 entry read before the fence survives done";
    end;
  end;
  if pwc.valid & pwc.pre[c] then
    error "walk-cache entry read before the fence survives done";
  end;
  if ctx_fence then
    for p : page_t do
      if l2[p].valid & l2[p].ctx = 0 then
        error "old-context entry survives done";
      end;
    end;
    for d : core_t do
      if l1[d].valid & l1[d].ctx = 0 then
        error "old-context entry survives done";
      end;
    end;
    if pwc.valid & pwc.ctx = 0 then
      error "old-context entry survives done";
    end;
  end;
  for w : walker_t do
    if walker[w].insert & walker[w].insert_pre[c] then
      error "walk-cache insert read before the fence is pending at done";
    end;
    if walker[w].state != W_IDLE & !walker[w].stale then
      if walker[w].root_pre[c] | (walker[w].state = W_RESULT & walker[w].result_pre[c]) then
        error "live walk holds a PTE read before the fence at done";
      end;
    end;
  end;
end;

-- the marks of core c have been checked, and every copy that still carries
-- one is on its way to a discard
procedure unmark(c : core_t);
begin
  for d : core_t do
    rsp[d].pre[c] := false;
    held[d].pre[c] := false;
    l1[d].pre[c] := false;
  end;
  for p : page_t do
    l2[p].pre[c] := false;
  end;
  pwc.pre[c] := false;
  for w : walker_t do
    walker[w].root_pre[c] := false;
    walker[w].result_pre[c] := false;
    walker[w].insert_pre[c] := false;
  end;
end;

-- done of core c's FENCE or ORDER, which retires the complete FENCE
procedure finish_done(c : core_t);
var ctx_fence : boolean;
begin
  if port[c] != P_WAIT then
    error "done for a port without a FENCE or ORDER";
  end;
  ctx_fence := exists k : fence_slot_t do
    fences[c][k].state = FS_COMPLETE & fences[c][k].ctx_fence end;
  check_done(c, ctx_fence);
  unmark(c);
  for d : core_t do
    early_done(mshr[d].early, c);
  end;
  for s : slot_t do
    early_done(miss[s].early, c);
  end;
  if ctx_fence then
    switch_done := true;
  end;
  for k : fence_slot_t do
    if fences[c][k].state = FS_COMPLETE then clear_slot(c, k); end;
  end;
  port[c] := P_IDLE;
end;

-- a FENCE is done once it and every earlier operation of its core are
-- complete, an ORDER once every earlier INVAL is
procedure try_done(c : core_t);
begin
  if port[c] = P_WAIT then
    if (forall k : fence_slot_t do
          fences[c][k].state = FS_FREE | fences[c][k].state = FS_COMPLETE end)
       | (!EARLIER_WAIT & exists k : fence_slot_t do fences[c][k].state = FS_COMPLETE end) then
      finish_done(c);
    end;
  end;
end;

-- an operation is complete once its bank op is done and its held responses
-- have left; an INVAL frees its slot then
procedure settle();
begin
  for c : core_t do
    for k : fence_slot_t do
      if fences[c][k].state = FS_RUNNING & !fences[c][k].bank_op
         & forall d : core_t do !fences[c][k].drain[d] end then
        if fences[c][k].op = O_INVAL then
          clear_slot(c, k);
        else
          fences[c][k].state := FS_COMPLETE;
          for d : core_t do fences[c][k].before[d] := false; end;
        end;
      end;
    end;
  end;
  for c : core_t do
    try_done(c);
  end;
end;

procedure accept(c : core_t);
var taken : boolean;
begin
  if port_op[c] = O_ORDER then
    clear_port(c);
    port[c] := P_WAIT;
    if EARLIER_WAIT then
      try_done(c);
    else
      finish_done(c);
    end;
  else
    if MARK_AT_ACCEPT then mark(c, port_fence[c]); end;
    taken := false;
    for k : fence_slot_t do
      if !taken & fences[c][k].state = FS_FREE then
        taken := true;
        fences[c][k].state := FS_QUEUED;
        fences[c][k].op := port_op[c];
        fences[c][k].fence := port_fence[c];
        fences[c][k].ctx_fence := port_switch[c];
      end;
    end;
    if !taken then
      error "operation accepted without a free slot";
    end;
    batch_open := true;
    if port_op[c] = O_FENCE then
      port[c] := P_WAIT;
    else
      port[c] := P_IDLE;
    end;
    clear_port(c);
  end;
end;

startstate
begin
  for c : core_t do
    mshr[c].busy := false;
    undefine mshr[c].page;
    mshr[c].ctx := 0;
    mshr[c].stale := false;
    mshr[c].detach := false;
    clear_early(mshr[c].early);
    mshr[c].discards := 0;
    req[c].valid := false;
    undefine req[c].page;
    clear_rsp(c);
    clear_held(c);
    clear_l1(c);
    port[c] := P_IDLE;
    clear_port(c);
    for k : fence_slot_t do
      clear_slot(c, k);
    end;
  end;
  batch_open := false;
  undefine fence_core;
  for p : page_t do
    clear_entry(l2[p]);
  end;
  for s : slot_t do
    clear_miss(s);
  end;
  for w : walker_t do
    free_walker(w);
    clear_insert(w);
    clear_read(read_req[w]);
  end;
  clear_entry(pwc);
  cur_ctx := 0;
  switched := false;
  switch_done := false;
end;

-- cores

ruleset c : core_t; p : page_t do
  rule "translate"
    !mshr[c].busy & !held[c].valid & !(L1_FILL & l1[c].valid & l1[c].page = p)
  ==>
  begin
    mshr[c].busy := true;
    mshr[c].page := p;
    mshr[c].ctx := cur_ctx;
    mshr[c].stale := false;
    mshr[c].detach := false;
    clear_early(mshr[c].early);
    mshr[c].discards := 0;
    req[c].valid := true;
    req[c].page := p;
  end;

  rule "L1 hit"
    L1_FILL & !mshr[c].busy & !held[c].valid & l1[c].valid & l1[c].page = p
  ==>
  begin
    if switch_done & cur_ctx = 1 & l1[c].ctx = 0 then
      error "new-context request gets an old-context translation after done";
    end;
    held[c].valid := true;
    held[c].page := p;
    held[c].pre := l1[c].pre;
  end;
end;

ruleset c : core_t do
  rule "core takes response"
    held[c].valid
  ==>
  begin
    clear_held(c);
    for d : core_t do
      for k : fence_slot_t do
        fences[d][k].drain[c] := false;
      end;
    end;
    settle();
  end;

  rule "L2 response at L1"
    rsp[c].valid
  ==>
  var p : page_t;
  begin
    if !mshr[c].busy then
      error "L2 response reached an idle MSHR";
    end;
    p := rsp[c].page;
    if p != mshr[c].page then
      error "L2 response for another page";
    end;
    if mshr[c].stale & !(FENCE_RULE = 1 & rsp[c].fresh) then
      mshr[c].stale := false;
      if !DETACH_MSHR then
        mshr[c].detach := false;
      end;
      if mshr[c].discards = DISCARD_LIMIT then
        error "request discarded past its limit";
      end;
      mshr[c].discards := mshr[c].discards + 1;
      if req[c].valid then
        error "request still queued while its response arrives";
      end;
      req[c].valid := true;
      req[c].page := p;
      clear_rsp(c);
    else
      if held[c].valid then
        error "no place for an L2 response";
      end;
      if switch_done & mshr[c].ctx = 1 & rsp[c].ctx = 0 then
        error "new-context request gets an old-context translation after done";
      end;
      if mshr[c].detach & rsp[c].ctx != mshr[c].ctx then
        error "detached request gets a translation of another context";
      end;
      if L1_FILL & !mshr[c].detach & !rsp[c].detach then
        if mshr[c].early.done then
          error "fill walked for a request accepted before the fence lands after done";
        end;
        if switch_done & rsp[c].ctx = 0 then
          error "old-context walk filled after done";
        end;
        l1[c].valid := true;
        l1[c].page := p;
        l1[c].pre := rsp[c].pre;
        l1[c].ctx := rsp[c].ctx;
      end;
      held[c].valid := true;
      held[c].page := p;
      held[c].pre := rsp[c].pre;
      mshr[c].busy := false;
      mshr[c].stale := false;
      mshr[c].detach := false;
      clear_early(mshr[c].early);
      mshr[c].ctx := 0;
      undefine mshr[c].page;
      mshr[c].discards := 0;
      clear_rsp(c);
    end;
  end;
end;

-- fence ports. a core presents an operation while it has a free slot and no
-- FENCE or ORDER waiting for done

procedure request_fence(c : core_t);
begin
  if ready(c) then
    accept(c);
  else
    port[c] := P_VALID;
  end;
end;

ruleset c : core_t; o : op_t; k : fence_kind_t; p : page_t do
  rule "fence request"
    port[c] = P_IDLE & free_slot(c)
    & (SVINVAL | o = O_FENCE) & (o != O_ORDER | k = F_WIDE) & (OTHER_CONTEXT | k != F_OTHER)
    & (ADDR_FENCES | k != F_ADDR)
    & (FENCE_CORES = NCORE | isundefined(fence_core) | fence_core = c)
  ==>
  begin
    if FENCE_CORES != NCORE then
      fence_core := c;
    end;
    port_op[c] := o;
    if o = O_ORDER then
      undefine port_fence[c];
    else
      port_fence[c].kind := k;
      if k = F_ADDR then
        port_fence[c].page := p;
      else
        undefine port_fence[c].page;
      end;
    end;
    request_fence(c);
  end;
end;

-- satp, vsatp or hgatp gets a new mode or root under the same ASID or VMID,
-- and the fence for it follows on the same port
ruleset c : core_t do
  rule "context switch"
    CTX_SWITCH & !switched & port[c] = P_IDLE & free_slot(c)
  ==>
  begin
    cur_ctx := 1;
    switched := true;
    port_op[c] := O_FENCE;
    port_fence[c].kind := F_WIDE;
    undefine port_fence[c].page;
    port_switch[c] := true;
    request_fence(c);
  end;
end;

ruleset c : core_t do
  rule "fence accepted"
    port[c] = P_VALID & ready(c)
  ==>
  begin
    accept(c);
  end;
end;

-- one broadcast per step, in acceptance order; operations accepted in one
-- cycle are taken in any order
ruleset c : core_t; k : fence_slot_t do
  rule "fence broadcast"
    fences[c][k].state = FS_QUEUED & (FENCE_RULE = 1 | !restart_pending())
    & (!SERIAL_CORES
       | forall d : core_t do forall j : fence_slot_t do d = c | fences[d][j].state != FS_RUNNING end end)
  ==>
  begin
    broadcast(c, k);
  end;
end;

-- bank. the L2 ops take the fence lane in broadcast order

ruleset c : core_t; k : fence_slot_t do
  rule "bank fence op"
    fences[c][k].state = FS_RUNNING & fences[c][k].bank_op & fences[c][k].lane = 0
  ==>
  begin
    for d : core_t do for j : fence_slot_t do
      if fences[d][j].state = FS_RUNNING & fences[d][j].bank_op & fences[d][j].lane > 0 then
        fences[d][j].lane := fences[d][j].lane - 1;
      end;
    end end;
    for p : page_t do
      if l2[p].valid & hits_page(fences[c][k].fence, p) then
        clear_entry(l2[p]);
      end;
    end;
    fences[c][k].bank_op := false;
    undefine fences[c][k].lane;
    for d : core_t do fences[c][k].before[d] := false; end;
    settle();
  end;
end;

-- a lookup that misses joins a walk, or takes the free entry s; a detached
-- request neither hits nor joins
ruleset c : core_t; s : slot_t do
  rule "bank lookup"
    req[c].valid & bank_op_passes(c)
    & (miss[s].state = MT_FREE
       | (!mshr[c].detach & (l2[req[c].page].valid
                              | exists j : slot_t do joinable(j, c, req[c].page) end)))
  ==>
  var p : page_t;
      joined : boolean;
  begin
    p := req[c].page;
    req[c].valid := false;
    undefine req[c].page;
    for d : core_t do
      for k : fence_slot_t do
        fences[d][k].before[c] := false;
      end;
    end;
    joined := false;
    if !mshr[c].detach & l2[p].valid then
      send_rsp(c, p, l2[p].pre, false, l2[p].ctx, false);
      joined := true;
    end;
    if !joined & !mshr[c].detach then
      for j : slot_t do
        if !joined & joinable(j, c, p) then
          if miss[j].waiters[c] then
            error "MSHR already waits on this miss";
          end;
          miss[j].waiters[c] := true;
          join_early(miss[j].early, mshr[c].early);
          joined := true;
        end;
      end;
    end;
    if !joined then
      miss[s].state := MT_QUEUED;
      miss[s].page := p;
      miss[s].ctx := mshr[c].ctx;
      miss[s].detach := mshr[c].detach;
      miss[s].early := mshr[c].early;
      miss[s].waiters[c] := true;
      miss[s].restarts := 0;
      miss[s].hold := false;
    end;
  end;
end;

ruleset s : slot_t; w : walker_t do
  rule "walker allocated"
    miss[s].state = MT_QUEUED & walker[w].state = W_IDLE
  ==>
  begin
    miss[s].state := MT_WALKING;
    miss[s].walker := w;
    walker[w].slot := s;
    walker[w].page := miss[s].page;
    walker[w].restarted := false;
    begin_attempt(w);
  end;
end;

-- memory and walkers

ruleset w : walker_t do
  -- memory is read in the step that returns the data
  rule "read data at walker"
    read_req[w].valid
  ==>
  var leaf : boolean;
  begin
    leaf := read_req[w].leaf;
    clear_read(read_req[w]);
    if walker[w].state = W_ROOT & !leaf then
      if walker[w].stale then
        restart(w);
      else
        clear_marks(walker[w].root_pre);
        walker[w].root_ctx := miss[walker[w].slot].ctx;
        if !walker[w].insert & !miss[walker[w].slot].detach then
          walker[w].insert := true;
          clear_marks(walker[w].insert_pre);
          walker[w].insert_ctx := walker[w].root_ctx;
        end;
        walker[w].state := W_LEAF;
        send_read(w, true);
      end;
    elsif walker[w].state = W_LEAF & leaf then
      if walker[w].stale then
        restart(w);
      else
        walker[w].result_pre := walker[w].root_pre;
        walker[w].state := W_RESULT;
      end;
    else
      error "read data reached a walker that expects none";
    end;
  end;

  rule "walk-cache insert"
    walker[w].insert
  ==>
  begin
    fill_entry(pwc, walker[w].insert_pre, walker[w].insert_ctx);
    clear_insert(w);
  end;

  rule "fill"
    walker[w].state = W_RESULT & !walker[w].stale
  ==>
  var p : page_t;
      s : slot_t;
      pre : marks_t;
  begin
    p := walker[w].page;
    s := walker[w].slot;
    pre := walker[w].result_pre;
    if !(miss[s].state = MT_WALKING & miss[s].walker = w) then
      error "fill without its miss entry";
    end;
    if !miss[s].detach then
      if miss[s].early.done then
        error "fill walked for a request accepted before the fence lands after done";
      end;
      if !l2[p].valid then
        fill_entry(l2[p], pre, walker[w].root_ctx);
      end;
    end;
    for c : core_t do
      if miss[s].waiters[c] then
        send_rsp(c, p, pre, true, walker[w].root_ctx, miss[s].detach);
      end;
    end;
    clear_miss(s);
    free_walker(w);
  end;
end;

-- properties

invariant "every busy MSHR has exactly one request, waiter bit or response"
  forall c : core_t do
    mshr[c].busy ->
      ((req[c].valid ? 1 : 0)
       + (rsp[c].valid ? 1 : 0)
       + (exists s : slot_t do miss[s].state != MT_FREE & miss[s].waiters[c] end ? 1 : 0)) = 1
  end;

invariant "an idle MSHR has nothing in flight"
  forall c : core_t do
    !mshr[c].busy ->
      (!req[c].valid & !rsp[c].valid
       & forall s : slot_t do miss[s].state = MT_FREE | !miss[s].waiters[c] end)
  end;

invariant "a busy walker owns exactly one walking miss entry"
  forall w : walker_t do
    walker[w].state != W_IDLE ->
      (miss[walker[w].slot].state = MT_WALKING & miss[walker[w].slot].walker = w
       & miss[walker[w].slot].page = walker[w].page)
  end;

invariant "a walking miss entry has its walker"
  forall s : slot_t do
    miss[s].state = MT_WALKING ->
      (walker[miss[s].walker].state != W_IDLE & walker[miss[s].walker].slot = s)
  end;

invariant "a miss entry has a waiter"
  forall s : slot_t do
    miss[s].state != MT_FREE -> exists c : core_t do miss[s].waiters[c] end
  end;

invariant "a detached miss entry has only detached or marked waiters"
  forall s : slot_t do
    (miss[s].state != MT_FREE & miss[s].detach) ->
      forall c : core_t do miss[s].waiters[c] -> (mshr[c].detach | mshr[c].stale | !DETACH_MSHR) end
  end;

invariant "no two joinable miss entries of one page and context"
  forall s : slot_t do forall j : slot_t do
    (s != j & miss[s].state != MT_FREE & miss[j].state != MT_FREE
     & !miss[s].detach & !miss[j].detach & miss[s].page = miss[j].page)
    -> (WHOLE_CONTEXT_MATCH & miss[s].ctx != miss[j].ctx)
  end end;

invariant "a core has at most one FENCE, which waits for its done"
  forall c : core_t do forall k : fence_slot_t do
    (fences[c][k].state != FS_FREE & fences[c][k].op = O_FENCE)
    -> (port[c] = P_WAIT
        & forall j : fence_slot_t do
            j = k | fences[c][j].state = FS_FREE | fences[c][j].op = O_INVAL end)
  end end;

-- an operation broadcast after a hold closes the ports was waiting for its
-- broadcast when it closed them
invariant "at most NCORE operations wait for their broadcast"
  queued_count() <= NCORE;

liveness "all fences done and all translations returned"
  forall c : core_t do
    !mshr[c].busy & !held[c].valid & port[c] != P_WAIT
    & forall k : fence_slot_t do fences[c][k].state = FS_FREE end
  end;

cover "walk restarted twice" FENCE_RULE = 0 | exists s : slot_t do miss[s].restarts >= 2 end;
cover "stale MSHR receives a fresh walk response" exists c : core_t do mshr[c].stale & rsp[c].valid & rsp[c].fresh end;
cover "fence waits for a restarted walk" FENCE_RULE = 1 | (queued() & restart_pending());
cover "detached walk answers its waiter"
  exists c : core_t do rsp[c].valid & rsp[c].detach end;
cover "operations of both cores in flight"
  FENCE_CORES = 1 | SERIAL_CORES
  | forall c : core_t do exists k : fence_slot_t do fences[c][k].state = FS_RUNNING end end;
cover "operation waits for its broadcast under a hold" queued() & hold_ready();
cover "two INVALs of one core in flight"
  !SVINVAL | NSLOT = 1
  | exists c : core_t do
      forall k : fence_slot_t do fences[c][k].state = FS_RUNNING & fences[c][k].op = O_INVAL end
    end;
cover "ORDER waits for an INVAL of its core"
  !SVINVAL
  | exists c : core_t do
      port[c] = P_WAIT
      & (exists k : fence_slot_t do fences[c][k].state = FS_RUNNING end)
      & forall k : fence_slot_t do fences[c][k].state = FS_FREE | fences[c][k].op = O_INVAL end
    end;
cover "FENCE runs beside an earlier INVAL of its core"
  !SVINVAL | NSLOT = 1
  | exists c : core_t do exists k : fence_slot_t do exists j : fence_slot_t do
      fences[c][k].state != FS_FREE & fences[c][k].op = O_FENCE
      & fences[c][j].state = FS_RUNNING & fences[c][j].op = O_INVAL
    end end end;
cover "INVAL waits for a held response of another core"
  !SVINVAL
  | exists c : core_t do exists k : fence_slot_t do exists d : core_t do
      fences[c][k].state = FS_RUNNING & fences[c][k].op = O_INVAL & fences[c][k].drain[d] & d != c
    end end end;
cover "walk of a request accepted before a done operation runs detached"
  exists s : slot_t do
    miss[s].state = MT_WALKING & miss[s].detach & miss[s].early.done
  end;
cover "context switch done with old-context work in flight"
  !CTX_SWITCH | (switch_done & exists s : slot_t do miss[s].state != MT_FREE & miss[s].ctx = 0 end);
cover "detached request of the old context walks after done"
  !CTX_SWITCH
  | (switch_done & exists w : walker_t do
       walker[w].state != W_IDLE & miss[walker[w].slot].detach & miss[walker[w].slot].ctx = 0 end);
cover "new-context request waits beside an old-context walk of its page"
  !CTX_SWITCH
  | exists s : slot_t do exists j : slot_t do
      miss[s].state != MT_FREE & miss[j].state != MT_FREE
      & miss[s].ctx = 0 & miss[j].ctx = 1 & miss[s].page = miss[j].page end end;
cover "new-context request hits an L1 entry after done"
  !CTX_SWITCH | exists c : core_t do switch_done & l1[c].valid & l1[c].ctx = 1 & held[c].valid end;
