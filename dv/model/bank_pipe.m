const
  -- 0: no fence starts while a restarted walk is unfinished
  -- 1: fences start at once, a stale MSHR keeps a fresh walk response, and
  --    fence ready is withheld while a walk has restarted RESTART_HOLD times
  FENCE_RULE : 1;
  RESTART_HOLD : 2;

  -- fence ready is also withheld while a request has been discarded this many times, 0 is off
  DISCARD_HOLD : 2;

  -- rules of the architecture, false gives the failing case of the design review back
  RESPONSE_A1_STALE : true;
  INSERT_A1_CHECK : true;
  FILL_WRITE_CHECK : true;

  -- the superpage array writes a fill in the cycle after its S3, and drops the write
  -- when the fence of A+1 matches it; false gives that check back
  SP_WRITE_CHECK : true;

  -- fixes found by these models, false gives the counterexample back
  HELD_DRAIN : true;
  HIT_A1_DRAIN : true;
  IDLE_INSERT_CANCEL : true;
  VALID_AT_S3 : true;
  WALK_CACHE_A1_MISS : true;

  -- progress bounds
  RESTART_LIMIT : (FENCE_RULE = 0 ? 1 : RESTART_HOLD);
  DISCARD_LIMIT : DISCARD_HOLD;

  -- true counts fence latency in place of the liveness check, which is too slow beside it
  LATENCY_CHECK : false;
  LATENCY_LIMIT : 7;
  LATENCY_MAX : LATENCY_LIMIT + 1;

type
  core_t : 0..1;
  vpn_t : 0..1;
  walker_t : 0..1;
  way_t : 0..1;
  sp_t : 0..0;
  queue_t : 0..1;
  restart_t : 0..RESTART_LIMIT;
  discard_t : 0..DISCARD_LIMIT;
  latency_t : 0..LATENCY_MAX;
  waiters_t : array [core_t] of boolean;
  mem_t : array [walker_t] of boolean;
  translate_t : 0..4;
  fence_choice_t : 0..3;

  size_t : enum { SZ_4K, SZ_SUPER };

  fence_kind_t : enum { F_ADDR, F_WIDE };

  fence_t : record
    kind : fence_kind_t;
    vpn : vpn_t;
  end;

  -- pre: PTE data read before the running fence was accepted
  entry_t : record
    valid : boolean;
    pre : boolean;
  end;

  response_t : record
    valid : boolean;
    vpn : vpn_t;
    size : size_t;
    pre : boolean;
    fresh : boolean;
  end;

  held_t : record
    valid : boolean;
    vpn : vpn_t;
    size : size_t;
    pre : boolean;
    drain : boolean;
  end;

  mshr_state_t : enum { M_IDLE, M_REQ, M_SENT };

  mshr_t : record
    state : mshr_state_t;
    vpn : vpn_t;
    stale : boolean;
    discards : discard_t;
  end;

  l1_t : record
    page : array [vpn_t] of entry_t;
    super : entry_t;
  end;

  input_t : record
    valid : boolean;
    core : core_t;
    vpn : vpn_t;
  end;

  op_kind_t : enum { OP_NONE, OP_LOOKUP, OP_FILL, OP_PROBE };

  -- lookup uses core, vpn, way_hit, way, sp_hit and pre
  -- fill uses vpn, size, pre, fresh and drop
  -- probe uses vpn as its set, and fence
  stage_t : record
    kind : op_kind_t;
    core : core_t;
    vpn : vpn_t;
    way_hit : boolean;
    way : way_t;
    sp_hit : boolean;
    size : size_t;
    pre : boolean;
    fresh : boolean;
    drop : boolean;
    fence : fence_t;
  end;

  out_t : record
    valid : boolean;
    vpn : vpn_t;
    size : size_t;
    pre : boolean;
    fresh : boolean;
    waiters : waiters_t;
  end;

  miss_state_t : enum { MT_FREE, MT_QUEUED, MT_WALKING, MT_FILLING };

  miss_t : record
    state : miss_state_t;
    waiters : array [core_t] of boolean;
    walker : walker_t;
    restarts : restart_t;
    hold : boolean;
  end;

  walk_state_t : enum { W_IDLE, W_ROOT, W_LEAF, W_RESULT };

  walker_rec_t : record
    state : walk_state_t;
    vpn : vpn_t;
    stale : boolean;
    restarted : boolean;
    root_pre : boolean;
    size : size_t;
    result_pre : boolean;
    insert : boolean;
    insert_pre : boolean;
  end;

  port_t : enum { P_IDLE, P_VALID, P_ACTIVE };

  active_t : record
    valid : boolean;
    first : boolean;
    fence : fence_t;
    sets : array [vpn_t] of boolean;
  end;

var
  mshr : array [core_t] of mshr_t;
  l1 : array [core_t] of l1_t;
  held : array [core_t] of held_t;
  l2rsp : array [core_t] of response_t;
  input : input_t;
  grant_next : core_t;

  s2 : stage_t;
  s3 : stage_t;
  ways : array [vpn_t] of array [way_t] of entry_t;
  sp : array [sp_t] of entry_t;
  sp_write : entry_t;
  outq : array [queue_t] of out_t;
  miss : array [vpn_t] of miss_t;

  walker : array [walker_t] of walker_rec_t;
  pwc : entry_t;
  root_leaf : boolean;

  port : port_t;
  port_fence : fence_t;
  latency : latency_t;
  active : active_t;

-- fence filters

function hits_entry(f : fence_t; vpn : vpn_t; size : size_t) : boolean;
begin
  return f.kind = F_WIDE | (f.kind = F_ADDR & (size = SZ_SUPER | f.vpn = vpn));
end;

function kept(stale : boolean; fresh : boolean) : boolean;
begin
  return !stale | (FENCE_RULE = 1 & fresh);
end;

function restart_pending() : boolean;
begin
  return exists w : walker_t do walker[w].stale | walker[w].restarted end;
end;

function hold_ready() : boolean;
begin
  if DISCARD_HOLD > 0 & exists c : core_t do mshr[c].state != M_IDLE & mshr[c].discards >= DISCARD_HOLD end then
    return true;
  end;
  if FENCE_RULE = 1 then
    return exists v : vpn_t do miss[v].state != MT_FREE & miss[v].hold end;
  end;
  return false;
end;

function held_drain() : boolean;
begin
  return exists c : core_t do held[c].drain end;
end;

function probe_in_pipe() : boolean;
begin
  return s2.kind = OP_PROBE | s3.kind = OP_PROBE;
end;

function fill_in_pipe() : boolean;
begin
  return s2.kind = OP_FILL | s3.kind = OP_FILL;
end;

function sets_left() : boolean;
begin
  return exists v : vpn_t do active.sets[v] end;
end;

-- the running fence checks fills until A+1 has passed and its last probe has left S3,
-- whatever held responses it still waits for
function checks_fills() : boolean;
begin
  return active.valid & (active.first | sets_left() | probe_in_pipe());
end;

-- clearing

procedure clear_entry(var e : entry_t);
begin
  e.valid := false;
  undefine e.pre;
end;

procedure set_entry(var e : entry_t; pre : boolean);
begin
  e.valid := true;
  e.pre := pre;
end;

procedure clear_response(var r : response_t);
begin
  r.valid := false;
  undefine r.vpn;
  undefine r.size;
  undefine r.pre;
  undefine r.fresh;
end;

procedure clear_held(c : core_t);
begin
  held[c].valid := false;
  undefine held[c].vpn;
  undefine held[c].size;
  undefine held[c].pre;
  held[c].drain := false;
end;

procedure clear_stage(var s : stage_t);
begin
  s.kind := OP_NONE;
  undefine s.core;
  undefine s.vpn;
  undefine s.way_hit;
  undefine s.way;
  undefine s.sp_hit;
  undefine s.size;
  undefine s.pre;
  undefine s.fresh;
  undefine s.drop;
  undefine s.fence;
end;

procedure clear_out(i : queue_t);
begin
  outq[i].valid := false;
  undefine outq[i].vpn;
  undefine outq[i].size;
  undefine outq[i].pre;
  undefine outq[i].fresh;
  for c : core_t do outq[i].waiters[c] := false; end;
end;

procedure clear_miss(v : vpn_t);
begin
  miss[v].state := MT_FREE;
  for c : core_t do miss[v].waiters[c] := false; end;
  undefine miss[v].walker;
  miss[v].restarts := 0;
  miss[v].hold := false;
end;

procedure clear_insert(w : walker_t);
begin
  walker[w].insert := false;
  undefine walker[w].insert_pre;
end;

procedure free_walker(w : walker_t);
begin
  walker[w].state := W_IDLE;
  undefine walker[w].vpn;
  walker[w].stale := false;
  walker[w].restarted := false;
  undefine walker[w].root_pre;
  undefine walker[w].size;
  undefine walker[w].result_pre;
end;

procedure clear_mshr(c : core_t);
begin
  mshr[c].state := M_IDLE;
  undefine mshr[c].vpn;
  mshr[c].stale := false;
  mshr[c].discards := 0;
end;

procedure push_out(vpn : vpn_t; size : size_t; pre : boolean; fresh : boolean; waiters : waiters_t);
var i : queue_t;
begin
  if outq[0].valid & outq[1].valid then
    error "bank output queue overflow";
  end;
  if outq[0].valid then i := 1; else i := 0; end;
  outq[i].valid := true;
  outq[i].vpn := vpn;
  outq[i].size := size;
  outq[i].pre := pre;
  outq[i].fresh := fresh;
  outq[i].waiters := waiters;
end;

-- walker attempt, the walk cache is read in the same cycle

procedure begin_attempt(w : walker_t; cache_ok : boolean);
begin
  walker[w].stale := false;
  undefine walker[w].size;
  undefine walker[w].result_pre;
  if pwc.valid & cache_ok then
    walker[w].root_pre := pwc.pre;
    walker[w].state := W_LEAF;
  else
    undefine walker[w].root_pre;
    walker[w].state := W_ROOT;
  end;
end;

procedure restart(w : walker_t; cache_ok : boolean);
var v : vpn_t;
begin
  v := walker[w].vpn;
  if !(miss[v].state = MT_WALKING & miss[v].walker = w) then
    error "stale walker without its miss entry";
  end;
  if miss[v].restarts = RESTART_LIMIT then
    error "walk restarted past its limit";
  end;
  miss[v].restarts := miss[v].restarts + 1;
  if FENCE_RULE = 1 & miss[v].restarts >= RESTART_HOLD then
    miss[v].hold := true;
  end;
  walker[w].restarted := true;
  begin_attempt(w, cache_ok);
end;

-- copies of PTE data read up to cycle A

procedure mark_pre(f : fence_t);
begin
  for c : core_t do
    for v : vpn_t do
      if l1[c].page[v].valid & hits_entry(f, v, SZ_4K) then l1[c].page[v].pre := true; end;
    end;
    if l1[c].super.valid & hits_entry(f, 0, SZ_SUPER) then l1[c].super.pre := true; end;
    if held[c].valid & hits_entry(f, held[c].vpn, held[c].size) then held[c].pre := true; end;
    if l2rsp[c].valid & hits_entry(f, l2rsp[c].vpn, l2rsp[c].size) then l2rsp[c].pre := true; end;
  end;
  for i : queue_t do
    if outq[i].valid & hits_entry(f, outq[i].vpn, outq[i].size) then outq[i].pre := true; end;
  end;
  for v : vpn_t do
    for y : way_t do
      if ways[v][y].valid & hits_entry(f, v, SZ_4K) then ways[v][y].pre := true; end;
    end;
  end;
  for e : sp_t do
    if sp[e].valid & hits_entry(f, 0, SZ_SUPER) then sp[e].pre := true; end;
  end;
  if sp_write.valid & hits_entry(f, 0, SZ_SUPER) then sp_write.pre := true; end;
  if s2.kind = OP_FILL & hits_entry(f, s2.vpn, s2.size) then s2.pre := true; end;
  if s3.kind = OP_FILL & hits_entry(f, s3.vpn, s3.size) then s3.pre := true; end;
  if s2.kind = OP_LOOKUP & s2.way_hit & hits_entry(f, s2.vpn, SZ_4K) then s2.pre := true; end;
  if s3.kind = OP_LOOKUP & s3.way_hit & hits_entry(f, s3.vpn, SZ_4K) then s3.pre := true; end;
  if s2.kind = OP_LOOKUP & s2.sp_hit & hits_entry(f, 0, SZ_SUPER) then s2.pre := true; end;
  if s3.kind = OP_LOOKUP & s3.sp_hit & hits_entry(f, 0, SZ_SUPER) then s3.pre := true; end;
  for w : walker_t do
    if (walker[w].state = W_LEAF | (walker[w].state = W_RESULT & walker[w].size = SZ_4K))
       & f.kind = F_WIDE then
      walker[w].root_pre := true;
    end;
    if walker[w].state = W_RESULT & hits_entry(f, walker[w].vpn, walker[w].size) then
      walker[w].result_pre := true;
    end;
    if walker[w].insert & f.kind = F_WIDE then walker[w].insert_pre := true; end;
  end;
  if pwc.valid & f.kind = F_WIDE then pwc.pre := true; end;
end;

-- a lookup whose hit still stands in S3 and goes to an MSHR that keeps it
function answers_pre(s : stage_t) : boolean;
begin
  if s.kind != OP_LOOKUP then return false; end;
  if !s.pre | !kept(mshr[s.core].stale, false) then return false; end;
  if s.sp_hit then return true; end;
  return s.way_hit & (!VALID_AT_S3 | ways[s.vpn][s.way].valid);
end;

-- at done every copy read before the fence must be on its way to a discard

procedure check_done();
begin
  for c : core_t do
    for v : vpn_t do
      if l1[c].page[v].valid & l1[c].page[v].pre then
        error "L1 entry read before the fence survives done";
      end;
    end;
    if l1[c].super.valid & l1[c].super.pre then
      error "L1 entry read before the fence survives done";
    end;
    if held[c].valid & held[c].pre then
      error "translation read before the fence is returned after done";
    end;
    if l2rsp[c].valid & l2rsp[c].pre & kept(mshr[c].stale, l2rsp[c].fresh) then
      error "L2 response read before the fence is kept after done";
    end;
  end;
  for i : queue_t do
    if outq[i].valid & outq[i].pre then
      for c : core_t do
        if outq[i].waiters[c] & kept(mshr[c].stale, outq[i].fresh) then
          error "queued L2 response read before the fence is kept after done";
        end;
      end;
    end;
  end;
  for v : vpn_t do
    for y : way_t do
      if ways[v][y].valid & ways[v][y].pre then
        error "set-array entry read before the fence survives done";
      end;
    end;
  end;
  for e : sp_t do
    if sp[e].valid & sp[e].pre then
      error "superpage entry read before the fence survives done";
    end;
  end;
  if sp_write.valid & sp_write.pre then
    error "superpage write read before the fence is pending at done";
  end;
  if s2.kind = OP_FILL & s2.pre | s3.kind = OP_FILL & s3.pre then
    error "fill read before the fence still in the pipeline at done";
  end;
  if answers_pre(s2) | answers_pre(s3) then
    error "lookup of an entry read before the fence answers a live MSHR after done";
  end;
  if pwc.valid & pwc.pre then
    error "walk-cache entry read before the fence survives done";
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

-- one clock cycle

procedure clock(tr : translate_t; fc : fence_choice_t; mem : mem_t; stall : boolean);
var a1 : boolean;
    f : fence_t;
    live : boolean;
    busy_at_start : array [core_t] of boolean;
    new_req : array [core_t] of boolean;
    c : core_t;
    v : vpn_t;
    stale_now : boolean;
    fresh_now : boolean;
    blocked : boolean;
    op : stage_t;
    walker_busy : array [walker_t] of boolean;
    inserted : boolean;
    insert_pre : boolean;
    granted : boolean;
    one : waiters_t;
    hit_now : array [core_t] of boolean;
begin
  -- fence done, raised the cycle after the last bank op left S3 and the held responses
  -- that it marked left the core ports
  if active.valid & !checks_fills() & !held_drain() then
    if port != P_ACTIVE then
      error "done for a port without an active fence";
    end;
    if LATENCY_CHECK & latency > LATENCY_LIMIT then
      error "fence took longer than its latency limit";
    end;
    check_done();
    port := P_IDLE;
    undefine port_fence;
    latency := 0;
    active.valid := false;
    active.first := false;
    undefine active.fence;
    for u : vpn_t do active.sets[u] := false; end;
  end;

  a1 := active.valid & active.first;
  live := checks_fills();
  if active.valid then
    f := active.fence;
  else
    undefine f;
  end;
  for d : core_t do
    busy_at_start[d] := mshr[d].state != M_IDLE;
    new_req[d] := false;
    hit_now[d] := false;
  end;
  for w : walker_t do
    walker_busy[w] := walker[w].state != W_IDLE;
  end;

  -- core takes its response
  for d : core_t do
    if held[d].valid & !(stall & d = 0) then
      clear_held(d);
    end;
  end;

  -- translate request, cycle 0
  if tr != 0 then
    c := (tr - 1) / 2;
    v := (tr - 1) % 2;
    if mshr[c].state != M_IDLE | held[c].valid then
      error "translate accepted without room";
    end;
    if l1[c].super.valid then
      held[c].valid := true;
      held[c].vpn := v;
      held[c].size := SZ_SUPER;
      held[c].pre := l1[c].super.pre;
      held[c].drain := false;
      hit_now[c] := true;
    elsif l1[c].page[v].valid then
      held[c].valid := true;
      held[c].vpn := v;
      held[c].size := SZ_4K;
      held[c].pre := l1[c].page[v].pre;
      held[c].drain := false;
      hit_now[c] := true;
    else
      mshr[c].state := M_REQ;
      mshr[c].vpn := v;
      mshr[c].stale := false;
      mshr[c].discards := 0;
      new_req[c] := true;
    end;
  end;

  -- L1 marks in A+1
  if a1 then
    for d : core_t do
      for u : vpn_t do
        if l1[d].page[u].valid & hits_entry(f, u, SZ_4K) then clear_entry(l1[d].page[u]); end;
      end;
      if l1[d].super.valid & hits_entry(f, 0, SZ_SUPER) then clear_entry(l1[d].super); end;
      if busy_at_start[d] & mshr[d].state = M_SENT & !l2rsp[d].valid then
        mshr[d].stale := true;
      end;
      if busy_at_start[d] & mshr[d].state = M_REQ & !new_req[d] then
        mshr[d].stale := true;
      end;
      if HELD_DRAIN & held[d].valid & hits_entry(f, held[d].vpn, held[d].size)
         & (!hit_now[d] | HIT_A1_DRAIN) then
        held[d].drain := true;
      end;
    end;
  end;

  -- L2 response at the L1, cycle 6
  for d : core_t do
    if l2rsp[d].valid then
      if mshr[d].state != M_SENT then
        error "L2 response reached an MSHR that sent nothing";
      end;
      if l2rsp[d].vpn != mshr[d].vpn then
        error "L2 response for another page";
      end;
      stale_now := mshr[d].stale | (a1 & RESPONSE_A1_STALE);
      fresh_now := l2rsp[d].fresh & !a1;
      if !kept(stale_now, fresh_now) then
        if mshr[d].discards = DISCARD_LIMIT then
          error "request discarded past its limit";
        end;
        mshr[d].discards := mshr[d].discards + 1;
        mshr[d].stale := false;
        mshr[d].state := M_REQ;
        new_req[d] := true;
      else
        if held[d].valid then
          error "no place for an L2 response";
        end;
        v := l2rsp[d].vpn;
        if !l1[d].page[v].valid & !l1[d].super.valid then
          if l2rsp[d].size = SZ_4K then
            set_entry(l1[d].page[v], l2rsp[d].pre);
          else
            set_entry(l1[d].super, l2rsp[d].pre);
          end;
        end;
        held[d].valid := true;
        held[d].vpn := v;
        held[d].size := l2rsp[d].size;
        held[d].pre := l2rsp[d].pre;
        held[d].drain := false;
        clear_mshr(d);
      end;
      clear_response(l2rsp[d]);
    end;
  end;

  -- response return, cycle 5
  if outq[0].valid then
    for d : core_t do
      if outq[0].waiters[d] then
        l2rsp[d].valid := true;
        l2rsp[d].vpn := outq[0].vpn;
        l2rsp[d].size := outq[0].size;
        l2rsp[d].pre := outq[0].pre;
        l2rsp[d].fresh := outq[0].fresh;
      end;
    end;
    outq[0] := outq[1];
    clear_out(1);
  end;

  -- S1 reads flops and RAM as they stood at the start of the cycle
  -- bank ops first, then fill, then lookup, none while a fill is in S2 or S3
  blocked := fill_in_pipe();
  clear_stage(op);
  if !blocked then
    if active.valid & sets_left() then
      op.kind := OP_PROBE;
      if active.sets[0] then v := 0; else v := 1; end;
      op.vpn := v;
      op.fence := active.fence;
      active.sets[v] := false;
    else
      for w : walker_t do
        if op.kind = OP_NONE & walker[w].state = W_RESULT & !walker[w].stale & !a1 then
          v := walker[w].vpn;
          op.kind := OP_FILL;
          op.vpn := v;
          op.size := walker[w].size;
          op.pre := walker[w].result_pre;
          op.fresh := true;
          op.drop := false;
          miss[v].state := MT_FILLING;
          undefine miss[v].walker;
          free_walker(w);
        end;
      end;
      if op.kind = OP_NONE & input.valid then
        v := input.vpn;
        op.kind := OP_LOOKUP;
        op.core := input.core;
        op.vpn := v;
        op.way_hit := false;
        op.pre := false;
        for y : way_t do
          if !op.way_hit & ways[v][y].valid then
            op.way_hit := true;
            op.way := y;
            op.pre := ways[v][y].pre;
          end;
        end;
        op.sp_hit := false;
        for e : sp_t do
          if !op.sp_hit & sp[e].valid then
            op.sp_hit := true;
            op.pre := sp[e].pre;
          end;
        end;
        input.valid := false;
        undefine input.core;
        undefine input.vpn;
      end;
    end;
  end;

  -- superpage array flush in A+1, before this cycle's write
  if a1 then
    for e : sp_t do
      if sp[e].valid & hits_entry(f, 0, SZ_SUPER) then clear_entry(sp[e]); end;
    end;
  end;

  -- superpage write of the last cycle's S3
  if sp_write.valid then
    if !(SP_WRITE_CHECK & a1 & hits_entry(f, 0, SZ_SUPER)) then
      if !(exists e : sp_t do sp[e].valid end) then
        set_entry(sp[0], sp_write.pre);
      end;
    end;
    clear_entry(sp_write);
  end;

  -- S3
  switch s3.kind
  case OP_LOOKUP:
    v := s3.vpn;
    c := s3.core;
    if s3.sp_hit then
      for d : core_t do one[d] := d = c; end;
      push_out(v, SZ_SUPER, s3.pre, false, one);
    elsif s3.way_hit & (!VALID_AT_S3 | ways[v][s3.way].valid) then
      for d : core_t do one[d] := d = c; end;
      push_out(v, SZ_4K, s3.pre, false, one);
    elsif miss[v].state = MT_FREE then
      miss[v].state := MT_QUEUED;
      miss[v].waiters[c] := true;
    else
      if miss[v].waiters[c] then
        error "MSHR already waits on this miss";
      end;
      miss[v].waiters[c] := true;
    end;
  case OP_FILL:
    v := s3.vpn;
    if miss[v].state != MT_FILLING then
      error "fill without its miss entry";
    end;
    if !(FILL_WRITE_CHECK & live & hits_entry(f, v, s3.size)) then
      if s3.size = SZ_4K then
        if !s3.drop then
          if !ways[v][0].valid then
            set_entry(ways[v][0], s3.pre);
          elsif !ways[v][1].valid then
            set_entry(ways[v][1], s3.pre);
          end;
        end;
      else
        set_entry(sp_write, s3.pre);
      end;
    end;
    push_out(v, s3.size, s3.pre, s3.fresh, miss[v].waiters);
    clear_miss(v);
  case OP_PROBE:
    v := s3.vpn;
    for y : way_t do
      if ways[v][y].valid & hits_entry(s3.fence, v, SZ_4K) then clear_entry(ways[v][y]); end;
    end;
  else
  end;

  -- S2
  if s2.kind = OP_FILL & s2.size = SZ_4K then
    s2.drop := exists y : way_t do ways[s2.vpn][y].valid end;
  end;

  s3 := s2;
  s2 := op;

  -- bank grant, cycle 1
  if !input.valid then
    granted := false;
    for k : 0..1 do
      c := (grant_next + k) % 2;
      if !granted & mshr[c].state = M_REQ & !new_req[c] then
        input.valid := true;
        input.core := c;
        input.vpn := mshr[c].vpn;
        mshr[c].state := M_SENT;
        grant_next := (c + 1) % 2;
        granted := true;
      end;
    end;
  end;

  -- walk-cache insert port, one grant a cycle from the requests at its start
  inserted := false;
  for w : walker_t do
    if !inserted & walker[w].insert then
      inserted := true;
      insert_pre := walker[w].insert_pre;
      clear_insert(w);
    end;
  end;

  -- walkers: marks in A+1, then read data
  for w : walker_t do
    if a1 & walker_busy[w] then
      walker[w].stale := true;
      clear_insert(w);
      if walker[w].state = W_RESULT then
        restart(w, !WALK_CACHE_A1_MISS);
      end;
    end;
    if a1 & IDLE_INSERT_CANCEL & walker[w].insert then
      clear_insert(w);
    end;
    if mem[w] then
      if walker[w].stale then
        restart(w, !(a1 & WALK_CACHE_A1_MISS));
      elsif walker[w].state = W_ROOT then
        if root_leaf then
          walker[w].state := W_RESULT;
          walker[w].size := SZ_SUPER;
          walker[w].result_pre := false;
          undefine walker[w].root_pre;
        else
          walker[w].root_pre := false;
          if !walker[w].insert then
            walker[w].insert := true;
            walker[w].insert_pre := false;
          end;
          walker[w].state := W_LEAF;
        end;
      elsif walker[w].state = W_LEAF then
        walker[w].state := W_RESULT;
        walker[w].size := SZ_4K;
        walker[w].result_pre := walker[w].root_pre;
      else
        error "read data reached a walker that expects none";
      end;
    end;
  end;

  -- walker allocator, one a cycle
  for u : vpn_t do
    if miss[u].state = MT_QUEUED then
      for w : walker_t do
        if miss[u].state = MT_QUEUED & !walker_busy[w] & walker[w].state = W_IDLE then
          miss[u].state := MT_WALKING;
          miss[u].walker := w;
          walker[w].vpn := u;
          walker[w].restarted := false;
          begin_attempt(w, !(a1 & WALK_CACHE_A1_MISS));
          walker_busy[w] := true;
        end;
      end;
    end;
  end;

  -- walk cache invalidation in A+1
  if a1 & pwc.valid then
    clear_entry(pwc);
  end;

  -- walk-cache insert written at the end of the cycle
  if inserted & !(a1 & INSERT_A1_CHECK) then
    set_entry(pwc, insert_pre);
  end;

  -- responses and fills in flight lose fresh in A+1
  if a1 then
    for d : core_t do
      if l2rsp[d].valid then l2rsp[d].fresh := false; end;
    end;
    for i : queue_t do
      if outq[i].valid then outq[i].fresh := false; end;
    end;
    if s2.kind = OP_FILL then s2.fresh := false; end;
    if s3.kind = OP_FILL then s3.fresh := false; end;
  end;
  if a1 then
    active.first := false;
  end;

  -- fence port: request, with a PTE write before a wide fence
  if fc != 0 then
    if port != P_IDLE then
      error "fence requested on a busy port";
    end;
    port := P_VALID;
    latency := 0;
    if fc = 3 then
      port_fence.kind := F_WIDE;
      undefine port_fence.vpn;
      root_leaf := !root_leaf;
    else
      port_fence.kind := F_ADDR;
      port_fence.vpn := fc - 1;
    end;
  end;

  -- fence accepted and started, cycle A
  if port = P_VALID & !active.valid & !hold_ready() & (FENCE_RULE = 1 | !restart_pending()) then
    port := P_ACTIVE;
    latency := 0;
    active.valid := true;
    active.first := true;
    active.fence := port_fence;
    for u : vpn_t do
      if port_fence.kind = F_WIDE then
        active.sets[u] := true;
      else
        active.sets[u] := port_fence.vpn = u;
      end;
    end;
    mark_pre(port_fence);
  end;

  -- cycles at the port, then cycles from acceptance, without a held response's wait
  if LATENCY_CHECK & port != P_IDLE & !held_drain() & latency < LATENCY_MAX then
    latency := latency + 1;
  end;
end;

startstate
begin
  for c : core_t do
    clear_mshr(c);
    for v : vpn_t do clear_entry(l1[c].page[v]); end;
    clear_entry(l1[c].super);
    clear_held(c);
    clear_response(l2rsp[c]);
  end;
  input.valid := false;
  undefine input.core;
  undefine input.vpn;
  grant_next := 0;
  clear_stage(s2);
  clear_stage(s3);
  for v : vpn_t do
    for y : way_t do clear_entry(ways[v][y]); end;
    clear_miss(v);
  end;
  for e : sp_t do clear_entry(sp[e]); end;
  clear_entry(sp_write);
  for i : queue_t do clear_out(i); end;
  for w : walker_t do
    free_walker(w);
    clear_insert(w);
  end;
  clear_entry(pwc);
  root_leaf := false;
  port := P_IDLE;
  undefine port_fence;
  latency := 0;
  active.valid := false;
  active.first := false;
  undefine active.fence;
  for v : vpn_t do active.sets[v] := false; end;
end;

ruleset tr : translate_t; fc : fence_choice_t; m0 : boolean; m1 : boolean; stall : boolean do
  rule "cycle"
    (tr = 0 | (mshr[(tr - 1) / 2].state = M_IDLE
               & (!held[(tr - 1) / 2].valid | !(stall & tr <= 2))))
    & (fc = 0 | port = P_IDLE)
    & (!m0 | walker[0].state = W_ROOT | walker[0].state = W_LEAF)
    & (!m1 | walker[1].state = W_ROOT | walker[1].state = W_LEAF)
    & (!stall | held[0].valid)
  ==>
  var mem : mem_t;
  begin
    mem[0] := m0;
    mem[1] := m1;
    clock(tr, fc, mem, stall);
  end;
end;

-- properties

function in_flight(c : core_t) : 0..8;
var n : 0..8;
begin
  n := 0;
  if input.valid & input.core = c then n := n + 1; end;
  if s2.kind = OP_LOOKUP & s2.core = c then n := n + 1; end;
  if s3.kind = OP_LOOKUP & s3.core = c then n := n + 1; end;
  for v : vpn_t do
    if miss[v].state != MT_FREE & miss[v].waiters[c] then n := n + 1; end;
  end;
  for i : queue_t do
    if outq[i].valid & outq[i].waiters[c] then n := n + 1; end;
  end;
  if l2rsp[c].valid then n := n + 1; end;
  return n;
end;

invariant "a sent request is in exactly one place"
  forall c : core_t do
    in_flight(c) = (mshr[c].state = M_SENT ? 1 : 0)
  end;

invariant "a busy MSHR leaves no response held"
  forall c : core_t do mshr[c].state != M_IDLE -> !held[c].valid end;

invariant "a walking miss entry has its walker"
  forall v : vpn_t do
    (miss[v].state = MT_WALKING ->
       (walker[miss[v].walker].state != W_IDLE & walker[miss[v].walker].vpn = v))
    & (miss[v].state = MT_FILLING ->
       ((s2.kind = OP_FILL & s2.vpn = v)
        | (s3.kind = OP_FILL & s3.vpn = v)))
  end;

invariant "a busy walker owns its miss entry"
  forall w : walker_t do
    walker[w].state != W_IDLE -> (miss[walker[w].vpn].state = MT_WALKING & miss[walker[w].vpn].walker = w)
  end;

invariant "no two set-array entries match one lookup"
  forall v : vpn_t do !(ways[v][0].valid & ways[v][1].valid) end;

invariant "no two entries match one lookup once fences are done"
  (port = P_IDLE & !active.valid) ->
    ((forall v : vpn_t do !(sp[0].valid & (ways[v][0].valid | ways[v][1].valid)) end)
     & (forall c : core_t do forall v : vpn_t do !(l1[c].super.valid & l1[c].page[v].valid) end end));

liveness "all fences done and all translations returned"
  LATENCY_CHECK
  | (port = P_IDLE & !active.valid
     & (forall c : core_t do mshr[c].state = M_IDLE & !held[c].valid end)
     & (forall w : walker_t do walker[w].state = W_IDLE end));

cover "superpage and 4K fills both reach the L1"
  exists c : core_t do l1[c].super.valid end & exists c : core_t do exists v : vpn_t do l1[c].page[v].valid end end;
cover "walk restarted" exists v : vpn_t do miss[v].restarts >= 1 end;
cover "fill checked against a running fence" s3.kind = OP_FILL & checks_fills() & hits_entry(active.fence, s3.vpn, s3.size);
cover "fill written past the check window while a held response drains"
  s3.kind = OP_FILL & active.valid & !checks_fills() & held_drain() & hits_entry(active.fence, s3.vpn, s3.size);
cover "fence waits at the port past its latency limit" !LATENCY_CHECK | (port = P_VALID & latency = LATENCY_MAX);
