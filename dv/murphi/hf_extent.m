-- Extent add, release and quiesce

const
  HOST_COUNT : 2;
  EXTENT_COUNT : 2;
  SLOT_COUNT : 1;

type
  host_t : scalarset(HOST_COUNT);
  extent_t : scalarset(EXTENT_COUNT);
  slot_t : scalarset(SLOT_COUNT);

  perm_t : enum { PERM_NONE, PERM_READ, PERM_WRITE };
  table_state_t : enum { EXT_FREE, EXT_OWNED, EXT_SHARED, EXT_RELEASING };
  op_t : enum { OP_READ, OP_WRITE };
  stage_t : enum { REQ_IDLE, REQ_CARRIED, REQ_LIVE, REQ_MEM_DONE, REQ_ERROR };
  cmd_kind_t : enum { CMD_ADD_OWNED, CMD_ADD_SHARED, CMD_RELEASE };
  status_t : enum { ST_ADD_DONE, ST_ADD_REFUSED, ST_RELEASE_STARTED, ST_RELEASE_REFUSED };
  event_kind_t : enum { EV_RELEASE_DONE, EV_RELEASE_TIMEOUT };
  cmd_engine_t : enum { ENG_IDLE, ENG_GRANT_WAIT, ENG_REVOKE_WAIT };
  host_mask_t : array[host_t] of boolean;

  extent_entry_t : record
    state : table_state_t;
    owner : host_t;
    share : host_mask_t;
    was_owned : boolean;
  end;

  request_t : record
    stage : stage_t;
    extent : extent_t;
    op : op_t;
    carried : perm_t;
    hung : boolean;
    in_snapshot : boolean;
  end;

  update_t : record
    valid : boolean;
    extent : extent_t;
    perm : perm_t;
  end;

var
  table : array[extent_t] of extent_entry_t;
  copy : array[host_t] of array[extent_t] of perm_t;
  request : array[host_t] of array[slot_t] of request_t;
  withhold : array[host_t] of boolean;

  -- software to extent manager
  cmd_valid : boolean;
  cmd_kind : cmd_kind_t;
  cmd_extent : extent_t;
  cmd_host : host_t;
  status_valid : boolean;
  status : status_t;
  event_valid : boolean;
  event_kind : event_kind_t;
  sw_waiting : boolean;
  sw_asked_release : boolean;
  sw_release_running : 0 .. 2;
  sw_early_event : boolean;

  -- extent manager to permission copies
  update : array[host_t] of update_t;
  ack : array[host_t] of boolean;
  ack_wait : host_mask_t;
  engine : cmd_engine_t;
  engine_extent : extent_t;

  -- release drain
  draining : boolean;
  drain_extent : extent_t;

-- Helpers

function holds(e : extent_t; h : host_t) : boolean;
begin
  return (table[e].state = EXT_OWNED | (table[e].state = EXT_RELEASING & table[e].was_owned))
         & table[e].owner = h
       | (table[e].state = EXT_SHARED | (table[e].state = EXT_RELEASING & !table[e].was_owned))
         & table[e].share[h];
end;

function allowed(p : perm_t; o : op_t) : boolean;
begin
  return o = OP_READ & p != PERM_NONE | o = OP_WRITE & p = PERM_WRITE;
end;

function perm_rank(p : perm_t) : 0 .. 2;
begin
  switch p
  case PERM_NONE: return 0;
  case PERM_READ: return 1;
  else return 2;
  end;
end;

procedure clear_request(h : host_t; s : slot_t);
begin
  request[h][s].stage := REQ_IDLE;
  request[h][s].hung := false;
  request[h][s].in_snapshot := false;
  undefine request[h][s].extent;
  undefine request[h][s].op;
  undefine request[h][s].carried;
end;

procedure send_status(s : status_t);
begin
  assert !status_valid "status channel overrun";
  status_valid := true;
  status := s;
end;

procedure send_event(k : event_kind_t);
begin
  assert !event_valid "event channel overrun";
  event_valid := true;
  event_kind := k;
end;

procedure send_update(h : host_t; e : extent_t; p : perm_t);
begin
  assert !update[h].valid "update channel overrun";
  update[h].valid := true;
  update[h].extent := e;
  update[h].perm := p;
  ack_wait[h] := true;
end;

function no_acks_pending() : boolean;
begin
  return forall h : host_t do !ack_wait[h] end;
end;

-- Initial state

procedure reset_state();
begin
  for h : host_t do
    withhold[h] := false;
    for e : extent_t do
      copy[h][e] := PERM_NONE;
    end;
    for s : slot_t do
      clear_request(h, s);
    end;
    update[h].valid := false;
    undefine update[h].extent;
    undefine update[h].perm;
    ack[h] := false;
    ack_wait[h] := false;
  end;
  for e : extent_t do
    table[e].state := EXT_FREE;
    undefine table[e].owner;
    undefine table[e].share;
    undefine table[e].was_owned;
  end;
  cmd_valid := false;
  undefine cmd_kind;
  undefine cmd_extent;
  undefine cmd_host;
  status_valid := false;
  undefine status;
  event_valid := false;
  undefine event_kind;
  sw_waiting := false;
  sw_asked_release := false;
  sw_release_running := 0;
  sw_early_event := false;
  engine := ENG_IDLE;
  undefine engine_extent;
  draining := false;
  undefine drain_extent;
end;

startstate "every host takes responses"
  reset_state();
end;

ruleset h : host_t do
startstate "one host withholds responses"
  reset_state();
  withhold[h] := true;
end;
end;

-- Software command issuer

ruleset e : extent_t; h : host_t do
rule "software adds owned extent"
  !sw_waiting & !cmd_valid
==>
begin
  cmd_valid := true;
  cmd_kind := CMD_ADD_OWNED;
  cmd_extent := e;
  cmd_host := h;
  sw_waiting := true;
end;
end;

ruleset e : extent_t do
rule "software adds shared extent"
  !sw_waiting & !cmd_valid
==>
begin
  cmd_valid := true;
  cmd_kind := CMD_ADD_SHARED;
  cmd_extent := e;
  undefine cmd_host;
  sw_waiting := true;
end;

rule "software releases extent"
  !sw_waiting & !cmd_valid
==>
begin
  cmd_valid := true;
  cmd_kind := CMD_RELEASE;
  cmd_extent := e;
  undefine cmd_host;
  sw_waiting := true;
  sw_asked_release := true;
end;
end;

rule "software reads status"
  status_valid
==>
begin
  assert sw_waiting "status without a command";
  switch status
  case ST_RELEASE_STARTED:
    assert sw_asked_release "release status for an add";
    if sw_early_event then
      sw_early_event := false;
    else
      sw_release_running := sw_release_running + 1;
    end;
  case ST_RELEASE_REFUSED:
    assert sw_asked_release & !sw_early_event "release status for an add";
  else
    assert !sw_asked_release "add status for a release";
  end;
  sw_waiting := false;
  sw_asked_release := false;
  status_valid := false;
  undefine status;
end;

-- The end event of a release can arrive before software has read the status
-- that started it, and a new release can start before software has read the
-- end event of the last one.
rule "software reads event"
  event_valid
==>
begin
  if sw_release_running > 0 then
    sw_release_running := sw_release_running - 1;
  else
    assert sw_waiting & sw_asked_release & !sw_early_event "release event without a release";
    sw_early_event := true;
  end;
  event_valid := false;
  undefine event_kind;
end;

-- Extent manager command engine

rule "manager takes command"
  cmd_valid & engine = ENG_IDLE
==>
var e : extent_t;
begin
  e := cmd_extent;
  switch cmd_kind
  case CMD_ADD_OWNED:
    if table[e].state = EXT_FREE then
      table[e].state := EXT_OWNED;
      table[e].owner := cmd_host;
      for h : host_t do
        table[e].share[h] := false;
      end;
      table[e].was_owned := true;
      send_update(cmd_host, e, PERM_WRITE);
      engine := ENG_GRANT_WAIT;
      engine_extent := e;
    else
      send_status(ST_ADD_REFUSED);
    end;
  case CMD_ADD_SHARED:
    if table[e].state = EXT_FREE then
      table[e].state := EXT_SHARED;
      undefine table[e].owner;
      for h : host_t do
        table[e].share[h] := true;
        send_update(h, e, PERM_READ);
      end;
      table[e].was_owned := false;
      engine := ENG_GRANT_WAIT;
      engine_extent := e;
    else
      send_status(ST_ADD_REFUSED);
    end;
  case CMD_RELEASE:
    -- Keep the holders in the entry while it is releasing, because a repeated
    -- release of a closed extent must snapshot the same hosts.
    if table[e].state = EXT_FREE | draining then
      send_status(ST_RELEASE_REFUSED);
    else
      table[e].state := EXT_RELEASING;
      for h : host_t do
        if holds(e, h) then
          send_update(h, e, PERM_NONE);
        end;
      end;
      engine := ENG_REVOKE_WAIT;
      engine_extent := e;
    end;
  end;
  cmd_valid := false;
  undefine cmd_kind;
  undefine cmd_extent;
  undefine cmd_host;
end;

ruleset h : host_t do
rule "manager takes ack"
  ack[h]
==>
begin
  assert engine != ENG_IDLE & ack_wait[h] "unexpected ack";
  ack[h] := false;
  ack_wait[h] := false;
end;
end;

rule "manager finishes add"
  engine = ENG_GRANT_WAIT & no_acks_pending()
==>
begin
  send_status(ST_ADD_DONE);
  engine := ENG_IDLE;
  undefine engine_extent;
end;

-- Snapshot the live entries of the holders once every copy has dropped the
-- extent. An entry leaves the snapshot when its memory access completes.
rule "manager snapshots tracker"
  engine = ENG_REVOKE_WAIT & no_acks_pending()
==>
begin
  assert !draining "second release draining";
  draining := true;
  drain_extent := engine_extent;
  for h : host_t do
    if holds(engine_extent, h) then
      for s : slot_t do
        request[h][s].in_snapshot := (request[h][s].stage = REQ_LIVE);
      end;
    end;
  end;
  send_status(ST_RELEASE_STARTED);
  engine := ENG_IDLE;
  undefine engine_extent;
end;

rule "release drains"
  draining & !event_valid & forall h : host_t do forall s : slot_t do !request[h][s].in_snapshot end end
==>
begin
  table[drain_extent].state := EXT_FREE;
  undefine table[drain_extent].owner;
  undefine table[drain_extent].share;
  undefine table[drain_extent].was_owned;
  send_event(EV_RELEASE_DONE);
  draining := false;
  undefine drain_extent;
end;

-- The drain timer can expire only while a snapshot entry waits on memory
-- that never answers. The extent stays releasing and closed.
rule "release times out"
  draining & !event_valid & exists h : host_t do exists s : slot_t do
    request[h][s].in_snapshot & request[h][s].hung end end
==>
begin
  for h : host_t do
    for s : slot_t do
      request[h][s].in_snapshot := false;
    end;
  end;
  send_event(EV_RELEASE_TIMEOUT);
  draining := false;
  undefine drain_extent;
end;

-- Permission copies

ruleset h : host_t do
rule "copy applies update"
  update[h].valid & !ack[h]
==>
var e : extent_t;
begin
  e := update[h].extent;
  copy[h][e] := update[h].perm;

  -- Clear the permission carried by requests caught between read and check
  if update[h].perm = PERM_NONE then
    for s : slot_t do
      if request[h][s].stage = REQ_CARRIED & request[h][s].extent = e then
        request[h][s].carried := PERM_NONE;
      end;
    end;
  end;
  update[h].valid := false;
  undefine update[h].extent;
  undefine update[h].perm;
  ack[h] := true;
end;
end;

-- Host request pipeline

ruleset h : host_t; s : slot_t do
ruleset e : extent_t; o : op_t do
rule "host reads permission"
  request[h][s].stage = REQ_IDLE
==>
begin
  request[h][s].stage := REQ_CARRIED;
  request[h][s].extent := e;
  request[h][s].op := o;
  request[h][s].carried := copy[h][e];
end;
end;

rule "host checks and allocates"
  request[h][s].stage = REQ_CARRIED
==>
begin
  if allowed(request[h][s].carried, request[h][s].op) then
    request[h][s].stage := REQ_LIVE;
  else
    request[h][s].stage := REQ_ERROR;
    undefine request[h][s].extent;
    undefine request[h][s].op;
  end;
  undefine request[h][s].carried;
end;

rule "memory completes access"
  request[h][s].stage = REQ_LIVE & !request[h][s].hung
==>
var e : extent_t;
begin
  e := request[h][s].extent;
  assert holds(e, h) "access to a foreign extent";
  assert request[h][s].op = OP_READ | table[e].was_owned "write to a shared extent";
  request[h][s].stage := REQ_MEM_DONE;
  request[h][s].in_snapshot := false;
  undefine request[h][s].extent;
  undefine request[h][s].op;
end;

rule "memory hangs"
  request[h][s].stage = REQ_LIVE
  & forall g : host_t do forall t : slot_t do !request[g][t].hung end end
==>
begin
  request[h][s].hung := true;
end;

rule "host takes response"
  (request[h][s].stage = REQ_MEM_DONE | request[h][s].stage = REQ_ERROR) & !withhold[h]
==>
begin
  clear_request(h, s);
end;
end;

-- Properties

invariant "carried permission never exceeds the copy"
  forall h : host_t do forall s : slot_t do
    request[h][s].stage = REQ_CARRIED
      -> perm_rank(request[h][s].carried) <= perm_rank(copy[h][request[h][s].extent])
  end end;

invariant "copy grants only what the table grants"
  forall h : host_t do forall e : extent_t do
    copy[h][e] != PERM_NONE & !(update[h].valid & update[h].extent = e)
      -> (table[e].state = EXT_OWNED & table[e].owner = h & copy[h][e] = PERM_WRITE
          | table[e].state = EXT_SHARED & table[e].share[h] & copy[h][e] = PERM_READ
          | table[e].state = EXT_RELEASING & engine = ENG_REVOKE_WAIT & engine_extent = e)
  end end;

invariant "releasing extent stays closed"
  forall e : extent_t do
    table[e].state = EXT_RELEASING & !(engine = ENG_REVOKE_WAIT & engine_extent = e)
      -> forall h : host_t do copy[h][e] = PERM_NONE end
  end;

invariant "only one release drains"
  draining -> table[drain_extent].state = EXT_RELEASING
              & !(engine = ENG_REVOKE_WAIT & engine_extent != drain_extent);

invariant "freed extent has no live access"
  forall e : extent_t do
    table[e].state = EXT_FREE
      -> forall h : host_t do forall s : slot_t do
           !(request[h][s].stage = REQ_LIVE & request[h][s].extent = e)
         end end
  end;

liveness "every release ends" !draining & engine = ENG_IDLE;
