const
  NCORE : 2;
  NWALK : 2;
  NPAGE : 2;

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
  ctx_t : 0..1;
  restart_t : 0..RESTART_LIMIT;
  discard_t : 0..DISCARD_LIMIT;

  fence_kind_t : enum { F_ADDR, F_WIDE, F_OTHER };

  fence_t : record
    kind : fence_kind_t;
    page : page_t;
  end;

  port_t : enum { P_IDLE, P_VALID, P_QUEUED, P_ACTIVE };

  -- work of a request accepted before a fence of its context, and whether
  -- that fence is done
  early_t : enum { E_NONE, E_RUNNING, E_DONE };

  -- pre: PTE data read before the running fence started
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
    pre : boolean;
    fresh : boolean;
    ctx : ctx_t;
    detach : boolean;
  end;

  held_t : record
    valid : boolean;
    page : page_t;
    pre : boolean;
    drain : boolean;
  end;

  entry_t : record
    valid : boolean;
    pre : boolean;
    ctx : ctx_t;
  end;

  l1_t : record
    valid : boolean;
    page : page_t;
    pre : boolean;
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
    root_pre : boolean;
    root_ctx : ctx_t;
    result_pre : boolean;
    insert : boolean;
    insert_pre : boolean;
    insert_ctx : ctx_t;
  end;

  read_t : record
    valid : boolean;
    leaf : boolean;
  end;

  active_t : record
    valid : boolean;
    core : core_t;
    fence : fence_t;
    bank_op : boolean;
    ctx_fence : boolean;
    before : array [core_t] of boolean;
  end;

var
  mshr : array [core_t] of mshr_t;
  req : array [core_t] of req_t;
  rsp : array [core_t] of rsp_t;
  held : array [core_t] of held_t;

  port : array [core_t] of port_t;
  port_fence : array [core_t] of fence_t;
  port_switch : array [core_t] of boolean;
  queue : array [0..NCORE-1] of core_t;
  queue_count : 0..NCORE;
  active : active_t;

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

function held_drain() : boolean;
begin
  return exists c : core_t do held[c].drain end;
end;

function restart_pending() : boolean;
begin
  return exists w : walker_t do walker[w].stale | walker[w].restarted end;
end;

-- clearing and sending

procedure clear_read(var r : read_t);
begin
  r.valid := false;
  undefine r.leaf;
end;

function later(a : early_t; b : early_t) : early_t;
begin
  if a = E_DONE | b = E_DONE then return E_DONE; end;
  if a = E_RUNNING | b = E_RUNNING then return E_RUNNING; end;
  return E_NONE;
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
  undefine rsp[c].pre;
  undefine rsp[c].fresh;
  rsp[c].ctx := 0;
  rsp[c].detach := false;
end;

procedure clear_l1(c : core_t);
begin
  l1[c].valid := false;
  undefine l1[c].page;
  undefine l1[c].pre;
  l1[c].ctx := 0;
end;

procedure clear_held(c : core_t);
begin
  held[c].valid := false;
  undefine held[c].page;
  undefine held[c].pre;
  held[c].drain := false;
end;

procedure clear_entry(var e : entry_t);
begin
  e.valid := false;
  undefine e.pre;
  e.ctx := 0;
end;

procedure fill_entry(var e : entry_t; pre : boolean; ctx : ctx_t);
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
  miss[s].early := E_NONE;
  for c : core_t do miss[s].waiters[c] := false; end;
  undefine miss[s].walker;
  miss[s].restarts := 0;
  miss[s].hold := false;
end;

procedure clear_insert(w : walker_t);
begin
  walker[w].insert := false;
  undefine walker[w].insert_pre;
  walker[w].insert_ctx := 0;
end;

procedure send_read(w : walker_t; leaf : boolean);
begin
  assert !read_req[w].valid "second read from one walker";
  read_req[w].valid := true;
  read_req[w].leaf := leaf;
end;

procedure send_rsp(c : core_t; p : page_t; pre : boolean; fresh : boolean;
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
  undefine walker[w].result_pre;
  if pwc.valid & (!miss[walker[w].slot].detach | DETACH_PWC_LOOKUP) then
    walker[w].root_pre := pwc.pre;
    walker[w].root_ctx := pwc.ctx;
    walker[w].state := W_LEAF;
    send_read(w, true);
  else
    undefine walker[w].root_pre;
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
  undefine walker[w].root_pre;
  walker[w].root_ctx := 0;
  undefine walker[w].result_pre;
end;

procedure accept_fence(c : core_t);
begin
  if queue_count = NCORE then
    error "fence queue overflow";
  end;
  queue[queue_count] := c;
  queue_count := queue_count + 1;
  port[c] := P_QUEUED;
end;

-- fence start, the work of cycles A and A+1 in one step

procedure start_fence();
var c : core_t;
    f : fence_t;
begin
  c := queue[0];
  if queue_count = 2 then
    queue[0] := queue[1];
  end;
  undefine queue[queue_count - 1];
  queue_count := queue_count - 1;

  if port[c] != P_QUEUED then
    error "fence started for a port that holds none";
  end;
  f := port_fence[c];
  port[c] := P_ACTIVE;
  active.valid := true;
  active.core := c;
  active.fence := f;
  active.bank_op := true;
  active.ctx_fence := port_switch[c];

  -- every copy of a matching PTE read so far
  for d : core_t do
    if rsp[d].valid & hits_page(f, rsp[d].page) then rsp[d].pre := true; end;
    if held[d].valid & hits_page(f, held[d].page) then held[d].pre := true; end;
  end;
  for p : page_t do
    if l2[p].valid & hits_page(f, p) then l2[p].pre := true; end;
  end;
  for d : core_t do
    if l1[d].valid & hits_page(f, l1[d].page) then clear_l1(d); end;
  end;
  if pwc.valid & hits_root(f) then pwc.pre := true; end;
  for w : walker_t do
    if walker[w].state = W_LEAF | walker[w].state = W_RESULT then
      if hits_root(f) then walker[w].root_pre := true; end;
    end;
    if walker[w].state = W_RESULT & hits_page(f, walker[w].page) then
      walker[w].result_pre := true;
    end;
    if walker[w].insert & hits_root(f) then walker[w].insert_pre := true; end;
  end;

  -- work of requests accepted before the fence, and detach
  for d : core_t do
    if mshr[d].busy & hits_context(f) then
      mshr[d].early := later(mshr[d].early, E_RUNNING);
      if DETACH_MSHR then
        mshr[d].detach := true;
      end;
    end;
  end;
  for s : slot_t do
    if miss[s].state != MT_FREE & hits_context(f) then
      miss[s].early := later(miss[s].early, E_RUNNING);
      if miss[s].state = MT_QUEUED & DETACH_QUEUED then
        miss[s].detach := true;
      end;
      if miss[s].state = MT_WALKING & DETACH_WALKER then
        miss[s].detach := true;
      end;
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
    if HELD_DRAIN & held[d].valid & hits_page(f, held[d].page) then
      held[d].drain := true;
    end;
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
    active.before[d] := req[d].valid;
  end;
end;

-- at done every copy read before the fence must be on its way to a discard

procedure check_done();
begin
  for d : core_t do
    if held[d].valid & held[d].pre then
      error "translation read before the fence is returned after done";
    end;
    if rsp[d].valid & rsp[d].pre then
      if !mshr[d].stale | (FENCE_RULE = 1 & rsp[d].fresh) then
        error "L2 response read before the fence is kept after done";
      end;
    end;
  end;
  for p : page_t do
    if l2[p].valid & l2[p].pre then
      error "L2 entry read before the fence survives done";
    end;
  end;
  for d : core_t do
    if l1[d].valid & l1[d].pre then
      error "L1 entry read before the fence survives done";
    end;
  end;
  if pwc.valid & pwc.pre then
    error "walk-cache entry read before the fence survives done";
  end;
  if active.ctx_fence then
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
    if walker[w].insert & walker[w].insert_pre then
      error "walk-cache insert read before the fence is pending at done";
    end;
    if walker[w].state != W_IDLE & !walker[w].stale then
      if (!isundefined(walker[w].root_pre) & walker[w].root_pre)
         | (walker[w].state = W_RESULT & walker[w].result_pre) then
        error "live walk holds a PTE read before the fence at done";
      end;
    end;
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
    mshr[c].early := E_NONE;
    mshr[c].discards := 0;
    req[c].valid := false;
    undefine req[c].page;
    clear_rsp(c);
    clear_held(c);
    clear_l1(c);
    port[c] := P_IDLE;
    undefine port_fence[c];
    port_switch[c] := false;
  end;
  for i : 0..NCORE-1 do
    undefine queue[i];
  end;
  queue_count := 0;
  active.valid := false;
  undefine active.core;
  undefine active.fence;
  active.bank_op := false;
  active.ctx_fence := false;
  for c : core_t do
    active.before[c] := false;
  end;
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
    mshr[c].early := E_NONE;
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
    held[c].drain := false;
  end;
end;

ruleset c : core_t do
  rule "core takes response"
    held[c].valid
  ==>
  begin
    clear_held(c);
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
        if mshr[c].early = E_DONE then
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
      held[c].drain := false;
      mshr[c].busy := false;
      mshr[c].stale := false;
      mshr[c].detach := false;
      mshr[c].early := E_NONE;
      mshr[c].ctx := 0;
      undefine mshr[c].page;
      mshr[c].discards := 0;
      clear_rsp(c);
    end;
  end;
end;

-- fence ports

procedure request_fence(c : core_t);
begin
  if hold_ready() then
    port[c] := P_VALID;
  else
    accept_fence(c);
  end;
end;

ruleset c : core_t; k : fence_kind_t; p : page_t do
  rule "fence request"
    port[c] = P_IDLE
  ==>
  begin
    port_fence[c].kind := k;
    if k = F_ADDR then
      port_fence[c].page := p;
    else
      undefine port_fence[c].page;
    end;
    request_fence(c);
  end;
end;

-- satp, vsatp or hgatp gets a new mode or root under the same ASID or VMID,
-- and the fence for it follows on the same port
ruleset c : core_t do
  rule "context switch"
    CTX_SWITCH & !switched & port[c] = P_IDLE
  ==>
  begin
    cur_ctx := 1;
    switched := true;
    port_fence[c].kind := F_WIDE;
    undefine port_fence[c].page;
    port_switch[c] := true;
    request_fence(c);
  end;
end;

ruleset c : core_t do
  rule "fence accepted"
    port[c] = P_VALID & !hold_ready()
  ==>
  begin
    accept_fence(c);
  end;
end;

rule "fence start"
  !active.valid & queue_count > 0 & (FENCE_RULE = 1 | !restart_pending())
==>
begin
  start_fence();
end;

procedure finish_fence();
var c : core_t;
begin
  c := active.core;
  if port[c] != P_ACTIVE then
    error "done for a port without an active fence";
  end;
  check_done();
  for d : core_t do
    if mshr[d].early = E_RUNNING then mshr[d].early := E_DONE; end;
  end;
  for s : slot_t do
    if miss[s].early = E_RUNNING then miss[s].early := E_DONE; end;
  end;
  if active.ctx_fence then
    switch_done := true;
  end;
  port[c] := P_IDLE;
  undefine port_fence[c];
  port_switch[c] := false;
  active.valid := false;
  undefine active.core;
  undefine active.fence;
  active.ctx_fence := false;
  for d : core_t do active.before[d] := false; end;
end;

-- bank

rule "bank fence op"
  active.valid & active.bank_op
==>
begin
  for p : page_t do
    if l2[p].valid & hits_page(active.fence, p) then
      clear_entry(l2[p]);
    end;
  end;
  active.bank_op := false;
  for d : core_t do active.before[d] := false; end;
  if !held_drain() then
    finish_fence();
  end;
end;

rule "fence done"
  active.valid & !active.bank_op & !held_drain()
==>
begin
  finish_fence();
end;

-- a lookup that misses joins a walk, or takes the free entry s; a detached
-- request neither hits nor joins
ruleset c : core_t; s : slot_t do
  rule "bank lookup"
    req[c].valid & (!active.valid | !active.bank_op | active.before[c])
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
    active.before[c] := false;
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
          miss[j].early := later(miss[j].early, mshr[c].early);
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
  var pre : boolean;
      leaf : boolean;
  begin
    pre := false;
    leaf := read_req[w].leaf;
    clear_read(read_req[w]);
    if walker[w].state = W_ROOT & !leaf then
      if walker[w].stale then
        restart(w);
      else
        walker[w].root_pre := pre;
        walker[w].root_ctx := miss[walker[w].slot].ctx;
        if !walker[w].insert & !miss[walker[w].slot].detach then
          walker[w].insert := true;
          walker[w].insert_pre := pre;
          walker[w].insert_ctx := walker[w].root_ctx;
        end;
        walker[w].state := W_LEAF;
        send_read(w, true);
      end;
    elsif walker[w].state = W_LEAF & leaf then
      if walker[w].stale then
        restart(w);
      else
        walker[w].result_pre := walker[w].root_pre | pre;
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
      pre : boolean;
  begin
    p := walker[w].page;
    s := walker[w].slot;
    pre := walker[w].result_pre;
    if !(miss[s].state = MT_WALKING & miss[s].walker = w) then
      error "fill without its miss entry";
    end;
    if !miss[s].detach then
      if miss[s].early = E_DONE then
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

liveness "all fences done and all translations returned"
  !active.valid & queue_count = 0
  & forall c : core_t do
      !mshr[c].busy & !held[c].valid & port[c] != P_QUEUED & port[c] != P_ACTIVE
    end;

cover "walk restarted twice" FENCE_RULE = 0 | exists s : slot_t do miss[s].restarts >= 2 end;
cover "stale MSHR receives a fresh walk response" exists c : core_t do mshr[c].stale & rsp[c].valid & rsp[c].fresh end;
cover "fence waits for a restarted walk" FENCE_RULE = 1 | (!active.valid & queue_count > 0 & restart_pending());
cover "detached walk answers its waiter"
  exists c : core_t do rsp[c].valid & rsp[c].detach end;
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
