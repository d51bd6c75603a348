const
  NWALK : 2;

  -- fence ports, fence slots of each, and whether the ports send INVAL and
  -- ORDER beside FENCE
  NPORT : 2;
  NSLOT : 2;
  SVINVAL : true;
  -- 1: only the first port to send an INVAL or ORDER sends them, the others FENCE
  INVAL_PORTS : NPORT;

  -- the walk hold closes the fence port after this many restarts of one walk
  RESTART_HOLD : 2;
  RESTART_LIMIT : RESTART_HOLD + 1;
  DISCARD_HOLD : 2;
  DISCARD_LIMIT : DISCARD_HOLD + 1;

  -- exclusive pairs of one update
  PAIR_LIMIT : 2;

  -- a pending exclusive write of a walker that a fence marks:
  -- 0 issued and not waited for, 1 waited for from its valid, 2 withdrawn
  AW_PENDING : 1;

  -- rules of the update; false, or true for RETRY_IS_RESTART, brings the
  -- failing case back
  FENCE_WRITE_WAIT : true;
  -- false: an operation waits only for the writes of walkers that it marked itself
  WRITE_WAIT_ALL : true;
  STALE_NO_ISSUE : true;
  RETRY_RULE : true;
  RETRY_REQUEUE : true;
  RETRY_IS_RESTART : false;

  -- what a retry does to the discard count of its request:
  -- 0 clears it, 1 keeps it, 2 adds one
  RETRY_DISCARDS : 0;

type
  core_t : 0..1;
  walker_t : 0..NWALK-1;
  value_t : 0..2;
  pair_t : 0..PAIR_LIMIT;
  seen_t : 0..2;
  restart_t : 0..RESTART_LIMIT;
  discard_t : 0..DISCARD_LIMIT;
  wait_t : 0..1;
  fence_port_t : scalarset(NPORT);
  fence_slot_t : scalarset(NSLOT);

  op_t : enum { O_FENCE, O_INVAL, O_ORDER };

  -- P_WAIT: a FENCE or ORDER of the port waits for its done
  port_t : enum { P_IDLE, P_VALID, P_WAIT };

  -- a FENCE or INVAL from its acceptance, which is its broadcast here, until
  -- it is complete, and a complete FENCE until its done. marked: walkers that
  -- it marked itself, kept only for the per-slot wait
  fence_state_t : enum { FS_FREE, FS_RUNNING, FS_COMPLETE };

  fence_slot_rec_t : record
    state : fence_state_t;
    op : op_t;
    marked : array [walker_t] of boolean;
  end;

  miss_state_t : enum { MT_FREE, MT_QUEUED, MT_WALKING };

  -- restarts and hold belong to the request's walk and are cleared when it
  -- ends, unless a retry is counted as a restart
  request_t : record
    busy : boolean;
    stale : boolean;
    lookup : boolean;
    hit_rsp : boolean;
    retry_rsp : boolean;
    miss : miss_state_t;
    walker : walker_t;
    restarts : restart_t;
    hold : boolean;
    discards : discard_t;
    held_pairs : pair_t;
    waited : wait_t;
  end;

  walk_state_t : enum { W_IDLE, W_READ, W_XREAD, W_AWREQ, W_WRITE, W_B, W_RESULT };

  bresp_t : enum { B_EXOKAY, B_OKAY, B_SLVERR };

  -- seen: an operation of the port matched this attempt, marking it or
  -- finding it marked; done_seen: such a port has since raised done
  walker_rec_t : record
    state : walk_state_t;
    core : core_t;
    used : value_t;
    monitor : boolean;
    stale : boolean;
    seen : array [fence_port_t] of boolean;
    done_seen : boolean;
    pairs : pair_t;
    changes : seen_t;
    losses : seen_t;
    bresp : bresp_t;
  end;

var
  request : array [core_t] of request_t;
  walker : array [walker_t] of walker_rec_t;
  pte : array [core_t] of value_t;
  last_domain : core_t;

  port : array [fence_port_t] of port_t;
  port_op : array [fence_port_t] of op_t;
  port_domain : array [fence_port_t] of core_t;
  fences : array [fence_port_t] of array [fence_slot_t] of fence_slot_rec_t;
  inval_port : fence_port_t;

-- a value that still passes the checks of its level and needs the update
function passes(v : value_t) : boolean;
begin
  return v != 2;
end;

function write_outstanding(w : walker_t) : boolean;
begin
  return walker[w].state = W_WRITE | walker[w].state = W_B
         | (AW_PENDING = 1 & walker[w].state = W_AWREQ);
end;

function write_wait() : boolean;
begin
  return exists w : walker_t do walker[w].stale & write_outstanding(w) end;
end;

function slot_write_wait(q : fence_port_t; k : fence_slot_t) : boolean;
begin
  if WRITE_WAIT_ALL then
    return write_wait();
  end;
  return exists w : walker_t do
    fences[q][k].marked[w] & walker[w].stale & write_outstanding(w)
  end;
end;

function fence_waits() : boolean;
begin
  return exists q : fence_port_t do port[q] = P_VALID end;
end;

function free_slot(q : fence_port_t) : boolean;
begin
  return exists k : fence_slot_t do fences[q][k].state = FS_FREE end;
end;

function holds(c : core_t) : boolean;
begin
  return request[c].hold | request[c].discards >= DISCARD_HOLD;
end;

function hold_ready() : boolean;
begin
  return exists c : core_t do holds(c) end;
end;

-- walker steps

procedure free_walker(w : walker_t);
begin
  walker[w].state := W_IDLE;
  undefine walker[w].core;
  undefine walker[w].used;
  walker[w].monitor := false;
  walker[w].stale := false;
  for q : fence_port_t do walker[w].seen[q] := false; end;
  walker[w].done_seen := false;
  walker[w].pairs := 0;
  walker[w].changes := 0;
  walker[w].losses := 0;
  undefine walker[w].bresp;
end;

procedure begin_attempt(w : walker_t);
begin
  walker[w].state := W_READ;
  undefine walker[w].used;
  walker[w].monitor := false;
  walker[w].stale := false;
  for q : fence_port_t do walker[w].seen[q] := false; end;
  walker[w].done_seen := false;
  walker[w].pairs := 0;
  walker[w].changes := 0;
  walker[w].losses := 0;
  undefine walker[w].bresp;
end;

procedure restart(w : walker_t);
var c : core_t;
begin
  c := walker[w].core;
  if request[c].restarts = RESTART_LIMIT then
    error "walk restarted past its limit";
  end;
  request[c].restarts := request[c].restarts + 1;
  if request[c].restarts >= RESTART_HOLD then
    request[c].hold := true;
  end;
  begin_attempt(w);
end;

-- walks of other domains begun while a walk of c is queued
procedure walk_began(c : core_t);
begin
  for d : core_t do
    if d != c & request[d].miss = MT_QUEUED then
      if request[d].waited = 1 then
        error "walk of another domain waited past its limit";
      end;
      request[d].waited := 1;
    end;
  end;
end;

procedure issue_xread(w : walker_t);
var c : core_t;
begin
  c := walker[w].core;
  if walker[w].pairs = PAIR_LIMIT then
    error "exclusive pairs of one update past their limit";
  end;
  walker[w].pairs := walker[w].pairs + 1;
  if holds(c) & fence_waits() then
    if request[c].held_pairs = PAIR_LIMIT then
      error "fence held past its limit";
    end;
    request[c].held_pairs := request[c].held_pairs + 1;
  else
    request[c].held_pairs := 0;
  end;
  walker[w].monitor := false;
  walker[w].state := W_XREAD;
end;

procedure finish(w : walker_t);
var c : core_t;
begin
  c := walker[w].core;
  request[c].busy := false;
  request[c].stale := false;
  request[c].miss := MT_FREE;
  undefine request[c].walker;
  request[c].restarts := 0;
  request[c].hold := false;
  request[c].discards := 0;
  request[c].held_pairs := 0;
  request[c].waited := 0;
  free_walker(w);
end;

procedure retry(w : walker_t);
var c : core_t;
begin
  c := walker[w].core;
  if !RETRY_REQUEUE then
    walk_began(c);
    begin_attempt(w);
  else
    request[c].miss := MT_FREE;
    undefine request[c].walker;
    request[c].retry_rsp := true;
    request[c].stale := false;
    request[c].waited := 0;
    if RETRY_IS_RESTART then
      if request[c].restarts < RESTART_LIMIT then
        request[c].restarts := request[c].restarts + 1;
      end;
      if request[c].restarts >= RESTART_HOLD then
        request[c].hold := true;
      end;
    else
      request[c].restarts := 0;
      request[c].hold := false;
    end;
    if RETRY_DISCARDS = 0 then
      request[c].discards := 0;
    elsif RETRY_DISCARDS = 2 & request[c].discards < DISCARD_LIMIT then
      request[c].discards := request[c].discards + 1;
    end;
    free_walker(w);
  end;
end;

procedure clear_slot(q : fence_port_t; k : fence_slot_t);
begin
  fences[q][k].state := FS_FREE;
  undefine fences[q][k].op;
  for w : walker_t do fences[q][k].marked[w] := false; end;
end;

procedure try_done(q : fence_port_t);
begin
  if port[q] = P_WAIT
     & forall k : fence_slot_t do
         fences[q][k].state = FS_FREE | fences[q][k].state = FS_COMPLETE end then
    for w : walker_t do
      if walker[w].seen[q] then
        walker[w].seen[q] := false;
        walker[w].done_seen := true;
      end;
    end;
    for k : fence_slot_t do
      if fences[q][k].state = FS_COMPLETE then clear_slot(q, k); end;
    end;
    port[q] := P_IDLE;
  end;
end;

startstate
begin
  for c : core_t do
    request[c].busy := false;
    request[c].stale := false;
    request[c].lookup := false;
    request[c].hit_rsp := false;
    request[c].retry_rsp := false;
    request[c].miss := MT_FREE;
    undefine request[c].walker;
    request[c].restarts := 0;
    request[c].hold := false;
    request[c].discards := 0;
    request[c].held_pairs := 0;
    request[c].waited := 0;
    pte[c] := 0;
  end;
  for w : walker_t do
    free_walker(w);
  end;
  last_domain := 1;
  undefine inval_port;
  for q : fence_port_t do
    port[q] := P_IDLE;
    undefine port_op[q];
    undefine port_domain[q];
    for k : fence_slot_t do
      clear_slot(q, k);
    end;
  end;
end;

-- cores, one domain each. a request of core 0 looks up the L2 and walks
-- privately on a miss; a hit response is never fresh, so a stale MSHR
-- discards it. core 1 always misses, and its lookup is left out

ruleset c : core_t do
  rule "translate"
    !request[c].busy
  ==>
  begin
    request[c].busy := true;
    if c = 0 then
      request[c].lookup := true;
    else
      request[c].miss := MT_QUEUED;
    end;
  end;
end;

ruleset c : core_t; hit : boolean do
  rule "L2 lookup"
    request[c].lookup
  ==>
  begin
    request[c].lookup := false;
    if hit then
      request[c].hit_rsp := true;
    else
      request[c].miss := MT_QUEUED;
    end;
  end;
end;

ruleset c : core_t do
  rule "L2 hit response at L1"
    request[c].hit_rsp
  ==>
  begin
    request[c].hit_rsp := false;
    if request[c].stale then
      if request[c].discards = DISCARD_LIMIT then
        error "request discarded past its limit";
      end;
      request[c].discards := request[c].discards + 1;
      request[c].stale := false;
      request[c].lookup := true;
    else
      request[c].busy := false;
      request[c].discards := 0;
      request[c].held_pairs := 0;
      request[c].waited := 0;
    end;
  end;

  rule "L1 re-sends a retried request as a forced walk"
    request[c].retry_rsp
  ==>
  begin
    request[c].retry_rsp := false;
    request[c].miss := MT_QUEUED;
  end;
end;

-- walkers go round robin over domains

ruleset c : core_t; w : walker_t do
  rule "walker allocated"
    request[c].miss = MT_QUEUED & walker[w].state = W_IDLE
    & !(last_domain = c & exists d : core_t do d != c & request[d].miss = MT_QUEUED end)
  ==>
  begin
    request[c].miss := MT_WALKING;
    request[c].walker := w;
    request[c].waited := 0;
    walk_began(c);
    last_domain := c;
    walker[w].core := c;
    begin_attempt(w);
  end;
end;

-- another master writes the PTE of domain 0, and so clears every monitor on
-- it; writing the same value stands for a lost monitor. the write is offered
-- only while a walk of domain 0 is busy, so that an idle state can be stuck

ruleset v : value_t do
  rule "other master writes the PTE"
    exists w : walker_t do walker[w].state != W_IDLE & walker[w].core = 0 end
  ==>
  begin
    pte[0] := v;
    for w : walker_t do
      if walker[w].state != W_IDLE & walker[w].core = 0 then
        walker[w].monitor := false;
      end;
    end;
  end;
end;

-- memory and walkers

ruleset w : walker_t do
  rule "PTE read data"
    walker[w].state = W_READ
  ==>
  var v : value_t;
  begin
    v := pte[walker[w].core];
    if walker[w].stale then
      restart(w);
    elsif passes(v) then
      walker[w].used := v;
      issue_xread(w);
    else
      walker[w].state := W_RESULT;
    end;
  end;
end;

ruleset w : walker_t; fault : boolean do
  rule "exclusive read data"
    walker[w].state = W_XREAD
  ==>
  var v : value_t;
  begin
    v := pte[walker[w].core];
    if walker[w].stale & STALE_NO_ISSUE then
      restart(w);
    elsif fault then
      walker[w].state := W_RESULT;
    elsif v = walker[w].used then
      walker[w].monitor := true;
      walker[w].state := W_AWREQ;
    else
      walker[w].changes := walker[w].changes + 1;
      if !passes(v) | (RETRY_RULE & walker[w].changes = 2) then
        retry(w);
      else
        walker[w].used := v;
        walker[w].monitor := true;
        walker[w].state := W_AWREQ;
      end;
    end;
  end;
end;

ruleset w : walker_t do
  rule "exclusive write taken"
    walker[w].state = W_AWREQ
  ==>
  begin
    walker[w].state := W_WRITE;
  end;
end;

ruleset w : walker_t; slverr : boolean do
  rule "exclusive write lands"
    walker[w].state = W_WRITE
  ==>
  begin
    if slverr then
      walker[w].bresp := B_SLVERR;
    elsif walker[w].monitor then
      if walker[w].done_seen then
        error "A/D write of a marked walk lands after done";
      end;
      walker[w].bresp := B_EXOKAY;
    else
      walker[w].bresp := B_OKAY;
    end;
    walker[w].monitor := false;
    walker[w].state := W_B;
  end;
end;

ruleset w : walker_t do
  rule "write response at walker"
    walker[w].state = W_B
  ==>
  var b : bresp_t;
  begin
    b := walker[w].bresp;
    undefine walker[w].bresp;
    if walker[w].stale then
      restart(w);
    elsif b = B_OKAY then
      walker[w].losses := walker[w].losses + 1;
      if RETRY_RULE & walker[w].losses = 2 then
        retry(w);
      else
        issue_xread(w);
      end;
    else
      walker[w].state := W_RESULT;
    end;
  end;

  rule "walk result to the core"
    walker[w].state = W_RESULT
  ==>
  begin
    if walker[w].stale then
      restart(w);
    else
      finish(w);
    end;
  end;
end;

-- fence ports, operations of one domain's context. a port presents an
-- operation while it has a free slot and no FENCE or ORDER waiting for done

ruleset q : fence_port_t; d : core_t; o : op_t do
  rule "fence request"
    port[q] = P_IDLE & free_slot(q) & (SVINVAL | o = O_FENCE) & (o != O_ORDER | d = 0)
    & (o = O_FENCE | INVAL_PORTS = NPORT | isundefined(inval_port) | inval_port = q)
  ==>
  begin
    if o != O_FENCE & INVAL_PORTS != NPORT then
      inval_port := q;
    end;
    port_op[q] := o;
    if o != O_ORDER then
      port_domain[q] := d;
    end;
    port[q] := P_VALID;
  end;
end;

-- acceptance is the broadcast. a walker whose restart is pending takes no
-- second mark
ruleset q : fence_port_t do
  rule "fence accepted"
    port[q] = P_VALID & free_slot(q) & !hold_ready()
  ==>
  var d : core_t;
      taken : boolean;
  begin
    for c : core_t do
      request[c].held_pairs := 0;
    end;
    if port_op[q] = O_ORDER then
      port[q] := P_WAIT;
      undefine port_op[q];
      try_done(q);
    else
      d := port_domain[q];
      taken := false;
      for k : fence_slot_t do
        if !taken & fences[q][k].state = FS_FREE then
          taken := true;
          fences[q][k].state := FS_RUNNING;
          fences[q][k].op := port_op[q];
          for c : core_t do
            if (request[c].lookup | request[c].hit_rsp) & c = d then
              request[c].stale := true;
            end;
          end;
          for w : walker_t do
            if walker[w].state != W_IDLE & walker[w].core = d then
              if !walker[w].stale then
                walker[w].stale := true;
                fences[q][k].marked[w] := !WRITE_WAIT_ALL;
              end;
              walker[w].seen[q] := true;
              if walker[w].state = W_RESULT | (AW_PENDING = 2 & walker[w].state = W_AWREQ) then
                restart(w);
              end;
            end;
          end;
        end;
      end;
      if port_op[q] = O_FENCE then
        port[q] := P_WAIT;
      else
        port[q] := P_IDLE;
      end;
      undefine port_op[q];
      undefine port_domain[q];
    end;
  end;
end;

-- an operation is complete once no marked walker has a write outstanding,
-- and a FENCE or ORDER is done once every operation of its port is
ruleset q : fence_port_t; k : fence_slot_t do
  rule "operation complete"
    fences[q][k].state = FS_RUNNING & (!FENCE_WRITE_WAIT | !slot_write_wait(q, k))
  ==>
  begin
    if fences[q][k].op = O_INVAL then
      clear_slot(q, k);
    else
      fences[q][k].state := FS_COMPLETE;
    end;
    try_done(q);
  end;
end;

-- properties

invariant "a walking request owns its walker"
  forall c : core_t do
    request[c].miss = MT_WALKING ->
      (walker[request[c].walker].state != W_IDLE & walker[request[c].walker].core = c)
  end;

invariant "a busy walker serves a walking request"
  forall w : walker_t do
    walker[w].state != W_IDLE ->
      (request[walker[w].core].miss = MT_WALKING & request[walker[w].core].walker = w)
  end;

invariant "a walker holds a monitor only between its exclusive read and write"
  forall w : walker_t do
    walker[w].monitor -> (walker[w].state = W_AWREQ | walker[w].state = W_WRITE)
  end;

liveness "all fences done and all translations returned"
  (forall q : fence_port_t do
     port[q] = P_IDLE & forall k : fence_slot_t do fences[q][k].state = FS_FREE end end)
  & forall c : core_t do !request[c].busy end;

cover "fence waits for an A/D write in flight"
  write_wait() & exists q : fence_port_t do port[q] = P_WAIT end;
cover "operations of two ports wait for one marked walker's write"
  NPORT = 1
  | exists w : walker_t do exists q : fence_port_t do exists r : fence_port_t do
      q != r & walker[w].seen[q] & walker[w].seen[r] & walker[w].stale & write_outstanding(w)
      & port[q] = P_WAIT
    end end end;
cover "ORDER waits for an INVAL that waits for a write"
  !SVINVAL
  | (write_wait()
     & exists q : fence_port_t do
         port[q] = P_WAIT
         & (exists k : fence_slot_t do fences[q][k].state = FS_RUNNING end)
         & forall k : fence_slot_t do
             fences[q][k].state = FS_FREE | fences[q][k].op = O_INVAL end
       end);
cover "fence marks a walk with its exclusive read outstanding"
  exists w : walker_t do walker[w].stale & walker[w].state = W_XREAD end;
cover "fence marks a walk with its exclusive write pending"
  AW_PENDING = 2 | exists w : walker_t do walker[w].stale & walker[w].state = W_AWREQ end;
cover "write lands for a walk that a running fence marks"
  exists w : walker_t do walker[w].stale & walker[w].state = W_B & walker[w].bresp = B_EXOKAY end;
cover "changed PTE accepted"
  exists w : walker_t do walker[w].changes = 1 & walker[w].state = W_AWREQ end;
cover "second exclusive pair" exists w : walker_t do walker[w].pairs = 2 end;
cover "update retried" exists c : core_t do request[c].retry_rsp end;
cover "walk hold in effect during an update"
  exists c : core_t do request[c].hold & request[c].miss = MT_WALKING
    & walker[request[c].walker].state = W_XREAD end;
cover "discard hold in effect during an update"
  exists c : core_t do request[c].discards = DISCARD_HOLD & request[c].miss = MT_WALKING
    & walker[request[c].walker].state = W_XREAD end;
cover "retried request re-sent while another domain waits"
  exists c : core_t do request[c].retry_rsp & request[1 - c].miss = MT_QUEUED end;
