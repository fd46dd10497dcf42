-- Subchannel request pipeline

-- Line 0 sits in extent 0, owned by host 0 and later handed to host 1. Line 1
-- sits in extent 1, shared read-only by both hosts, and is the scrub target.
-- Source 2 is the scrubber. Each source owns one read and one write context.

const
  HOST_COUNT : 2;
  LINE_COUNT : 2;
  QUEUE_DEPTH : 1;
  SOURCE_COUNT : 3;
  SCRUB : 2;
  NO_CONTEXT : 6;

  -- Set to true for the plan's rule that a write context stays in matching
  -- until its completion leaves the host port.
  WRITE_MATCH_UNTIL_RESPONSE : false;

type
  host_t : 0 .. HOST_COUNT - 1;
  line_t : 0 .. LINE_COUNT - 1;
  source_t : 0 .. SOURCE_COUNT - 1;
  depth_t : 0 .. QUEUE_DEPTH;
  slot_t : 0 .. QUEUE_DEPTH - 1;
  context_t : 0 .. NO_CONTEXT;
  value_t : 0 .. 4;

  op_t : enum { OP_READ, OP_WRITE, OP_PARTIAL };
  perm_t : enum { PERM_NONE, PERM_READ, PERM_WRITE };
  read_state_t : enum { RC_FREE, RC_AR, RC_DATA };
  write_state_t : enum { WC_FREE, WC_WAIT, WC_AW, WC_DONE };
  release_t : enum { REL_NONE, REL_DRAIN, REL_DONE };

  request_t : record
    valid : boolean;
    op : op_t;
    line : line_t;
    value : value_t;
  end;

  stage_t : record
    valid : boolean;
    op : op_t;
    line : line_t;
    carried : perm_t;
  end;

  read_context_t : record
    state : read_state_t;
    line : line_t;
    match : boolean;
    sequence : boolean;
    value : value_t;
  end;

  write_context_t : record
    state : write_state_t;
    line : line_t;
    match : boolean;
    value : value_t;
  end;

  host_state_t : record
    stage : stage_t;
    queue : array[slot_t] of request_t;
    count : depth_t;
    error_pending : boolean;
    withhold : boolean;
    last_write : array[line_t] of value_t;
  end;

  head_state_t : record
    parked : boolean;
    parked_on : context_t;
    pending : boolean;
  end;

var
  host : array[host_t] of host_state_t;
  head : array[source_t] of head_state_t;
  read_context : array[source_t] of read_context_t;
  write_context : array[source_t] of write_context_t;
  copy : array[host_t] of array[line_t] of perm_t;
  memory : array[line_t] of value_t;
  scrub_line : line_t;
  scrub_requested : boolean;
  last_issue : context_t;
  release : release_t;
  overtaken : boolean;

-- Values

-- Value 0 is the initial line. Host h writes 1 + 2h and 2 + 2h in turn.
function value_host(v : value_t) : host_t;
begin
  return (v - 1) / 2;
end;

function next_value(h : host_t; v : value_t) : value_t;
begin
  if v = 1 + 2 * h then
    return 2 + 2 * h;
  else
    return 1 + 2 * h;
  end;
end;

-- Context references: 0 to 2 read contexts, 3 to 5 write contexts

function context_line(c : context_t) : line_t;
begin
  if c < SOURCE_COUNT then
    return read_context[c].line;
  else
    return write_context[c - SOURCE_COUNT].line;
  end;
end;

function context_match(c : context_t) : boolean;
begin
  if c = NO_CONTEXT then
    return false;
  elsif c < SOURCE_COUNT then
    return read_context[c].match;
  else
    return write_context[c - SOURCE_COUNT].match;
  end;
end;

-- Memory access not yet complete (line lock of a sequence included)
function context_open(c : context_t) : boolean;
begin
  if c < SOURCE_COUNT then
    return read_context[c].state = RC_AR;
  else
    return write_context[c - SOURCE_COUNT].state = WC_WAIT
         | write_context[c - SOURCE_COUNT].state = WC_AW;
  end;
end;

-- Conflict of a new command with the busy contexts and the last command
function conflict(l : line_t; write_class : boolean) : context_t;
begin
  for c : context_t do
    if c != NO_CONTEXT
       & (context_match(c) | c = last_issue)
       & context_line(c) = l
       & (write_class | c >= SOURCE_COUNT) then
      return c;
    end;
  end;
  return NO_CONTEXT;
end;

function pending_on(l : line_t) : boolean;
begin
  for s : source_t do
    if head[s].pending then
      if s = SCRUB then
        if scrub_line = l then
          return true;
        end;
      elsif host[s].queue[0].line = l then
        return true;
      end;
    end;
  end;
  return false;
end;

function extent_allows(p : perm_t; o : op_t) : boolean;
begin
  return o = OP_READ & p != PERM_NONE | o != OP_READ & p = PERM_WRITE;
end;

-- Issue checks

procedure check_issue(l : line_t; write_class : boolean; own_write : context_t);
begin
  for c : context_t do
    if c != NO_CONTEXT & c != own_write & context_open(c) & context_line(c) = l then
      assert !write_class & c < SOURCE_COUNT "two accesses to one line overlap with a write";
    end;
  end;
end;

-- Queue helpers

procedure clear_request(var r : request_t);
begin
  r.valid := false;
  undefine r.op;
  undefine r.line;
  undefine r.value;
end;

procedure pop_queue(h : host_t);
begin
  for s : slot_t do
    if s + 1 < QUEUE_DEPTH then
      host[h].queue[s] := host[h].queue[s + 1];
    end;
  end;
  clear_request(host[h].queue[QUEUE_DEPTH - 1]);
  host[h].count := host[h].count - 1;
end;

procedure clear_head(s : source_t);
begin
  head[s].parked := false;
  head[s].parked_on := NO_CONTEXT;
  head[s].pending := false;
end;

-- Initial state

procedure reset_state(withhold_host0 : boolean);
begin
  for h : host_t do
    host[h].stage.valid := false;
    undefine host[h].stage.op;
    undefine host[h].stage.line;
    undefine host[h].stage.carried;
    for s : slot_t do
      clear_request(host[h].queue[s]);
    end;
    host[h].count := 0;
    host[h].error_pending := false;
    host[h].withhold := (h = 0 & withhold_host0);
    for l : line_t do
      host[h].last_write[l] := 0;
    end;
  end;
  for s : source_t do
    clear_head(s);
    read_context[s].state := RC_FREE;
    read_context[s].match := false;
    read_context[s].sequence := false;
    undefine read_context[s].line;
    undefine read_context[s].value;
    write_context[s].state := WC_FREE;
    write_context[s].match := false;
    undefine write_context[s].line;
    undefine write_context[s].value;
  end;
  copy[0][0] := PERM_WRITE;
  copy[0][1] := PERM_READ;
  copy[1][0] := PERM_NONE;
  copy[1][1] := PERM_READ;
  for l : line_t do
    memory[l] := 0;
  end;
  scrub_line := 1;
  scrub_requested := false;
  last_issue := NO_CONTEXT;
  release := REL_NONE;
  overtaken := false;
end;

startstate "every host takes responses"
  reset_state(false);
end;

startstate "host 0 withholds responses"
  reset_state(true);
end;

-- Environment

-- The request reads its host's permission copy as it enters the check stage
ruleset h : host_t; o : op_t; l : line_t do
rule "host request reads permission"
  !host[h].stage.valid & (o = OP_READ | l = 0) & (h = 0 | o != OP_PARTIAL)
==>
begin
  host[h].stage.valid := true;
  host[h].stage.op := o;
  host[h].stage.line := l;
  host[h].stage.carried := copy[h][l];
end;
end;

rule "scrubber requests line"
  !scrub_requested & read_context[SCRUB].state = RC_FREE & write_context[SCRUB].state = WC_FREE
==>
begin
  scrub_requested := true;
end;

-- Revoke host 0's copy and clear the permission carried in its check stage
-- in the same cycle.
rule "software releases extent 0"
  release = REL_NONE
==>
begin
  copy[0][0] := PERM_NONE;
  if host[0].stage.valid & host[0].stage.line = 0 then
    host[0].stage.carried := PERM_NONE;
  end;
  release := REL_DRAIN;
end;

-- The snapshot drains when every access of host 0 to line 0 has completed
-- at memory, whatever its response is doing.
rule "software re-adds extent 0 to host 1"
  release = REL_DRAIN
  & !(host[0].stage.valid & host[0].stage.line = 0 & host[0].stage.carried != PERM_NONE)
  & forall s : slot_t do !(host[0].queue[s].valid & host[0].queue[s].line = 0) end
  & !(read_context[0].state = RC_AR & read_context[0].line = 0)
  & !((write_context[0].state = WC_WAIT | write_context[0].state = WC_AW) & write_context[0].line = 0)
==>
begin
  copy[1][0] := PERM_WRITE;
  release := REL_DONE;
end;

-- Clock

-- Any host may have priority in a cycle, which covers every fair arbiter.
ruleset r : context_t; b : context_t; first : host_t do
rule "clock"
  (r = NO_CONTEXT | r < SOURCE_COUNT & read_context[r].state = RC_AR)
  & (b = NO_CONTEXT | b >= SOURCE_COUNT & b < NO_CONTEXT
     & write_context[b - SOURCE_COUNT].state = WC_AW)
==>
var
  w : source_t;
  winner : source_t;
  found : boolean;
  write_class : boolean;
  l : line_t;
  o : op_t;
  hit : context_t;
  eligible : boolean;
  old_last : context_t;
  new_last : context_t;
  old_read : array[source_t] of read_context_t;
  old_write : array[source_t] of write_context_t;
  old_head : array[source_t] of head_state_t;
begin
  old_last := last_issue;
  old_read := read_context;
  old_write := write_context;
  old_head := head;

  new_last := NO_CONTEXT;

  -- Arbitrate: write-backs, then the scrub read, then the hosts
  found := false;
  for s : source_t do
    if !found & old_read[s].state = RC_DATA & old_read[s].sequence
       & old_write[s].state = WC_WAIT then
      found := true;
      l := old_write[s].line;
      check_issue(l, true, s + SOURCE_COUNT);
      if s = SCRUB then
        assert memory[l] = old_read[s].value "scrub lost its line lock";
        write_context[s].value := old_read[s].value;
      else
        assert memory[l] = old_read[s].value "RMW lost its line lock";
      end;
      write_context[s].state := WC_AW;
      read_context[s].state := RC_FREE;
      read_context[s].sequence := false;
      undefine read_context[s].line;
      undefine read_context[s].value;
    end;
  end;

  if !found & scrub_requested & old_read[SCRUB].state = RC_FREE & !old_head[SCRUB].parked then
    found := true;
    hit := conflict(scrub_line, true);
    if hit != NO_CONTEXT then
      head[SCRUB].parked := true;
      head[SCRUB].parked_on := hit;
      head[SCRUB].pending := true;
    else
      check_issue(scrub_line, true, NO_CONTEXT);
      clear_head(SCRUB);
      read_context[SCRUB].state := RC_AR;
      read_context[SCRUB].line := scrub_line;
      read_context[SCRUB].sequence := true;
      write_context[SCRUB].state := WC_WAIT;
      write_context[SCRUB].line := scrub_line;
      new_last := SCRUB + SOURCE_COUNT;
    end;
  end;

  for i : host_t do
    winner := (first + i) % HOST_COUNT;
    if !found & host[winner].count > 0 & !old_head[winner].parked then
      o := host[winner].queue[0].op;
      l := host[winner].queue[0].line;
      write_class := (o != OP_READ);
      eligible := (o = OP_WRITE | old_read[winner].state = RC_FREE)
                & (o = OP_READ | old_write[winner].state = WC_FREE)
                & (write_class | !pending_on(l));
      if eligible then
        found := true;
        hit := conflict(l, write_class);
        if hit != NO_CONTEXT then
          head[winner].parked := true;
          head[winner].parked_on := hit;
          head[winner].pending := write_class;
        else
          check_issue(l, write_class, NO_CONTEXT);
          if o = OP_READ & pending_on(l) then
            overtaken := true;
          end;
          clear_head(winner);
          if o != OP_WRITE then
            read_context[winner].state := RC_AR;
            read_context[winner].line := l;
            read_context[winner].sequence := (o = OP_PARTIAL);
            if o = OP_READ then
              read_context[winner].value := host[winner].queue[0].value;
              new_last := winner;
            end;
          end;
          if o != OP_READ then
            write_context[winner].line := l;
            write_context[winner].value := host[winner].queue[0].value;
            if o = OP_WRITE then
              write_context[winner].state := WC_AW;
            else
              write_context[winner].state := WC_WAIT;
            end;
            new_last := winner + SOURCE_COUNT;
          end;
          pop_queue(winner);
        end;
      end;
    end;
  end;

  -- Write the last command into the context table
  if old_last != NO_CONTEXT then
    if old_last < SOURCE_COUNT then
      read_context[old_last].match := !read_context[old_last].sequence;
    else
      write_context[old_last - SOURCE_COUNT].match := true;
    end;
  end;

  -- Take read data into the return buffer slot
  if r != NO_CONTEXT then
    l := read_context[r].line;
    if read_context[r].sequence then
      read_context[r].value := memory[l];
    else
      if memory[l] = 0 then
        assert read_context[r].value = 0 "read returned the line before its host's write";
      elsif value_host(memory[l]) = r then
        assert memory[l] = read_context[r].value "read returned another write of its host";
      end;
    end;
    read_context[r].state := RC_DATA;
    read_context[r].match := false;
  end;

  -- Take a write response
  if b != NO_CONTEXT then
    w := b - SOURCE_COUNT;
    l := write_context[w].line;
    if w = SCRUB then
      assert memory[l] = write_context[w].value "scrub write-back lost a write";
      write_context[w].state := WC_FREE;
      write_context[w].match := false;
      undefine write_context[w].line;
      undefine write_context[w].value;
      scrub_requested := false;
    else
      memory[l] := write_context[w].value;
      write_context[w].state := WC_DONE;
      undefine write_context[w].value;
      write_context[w].match := WRITE_MATCH_UNTIL_RESPONSE;
    end;
  end;

  -- Send one response per host, none from a withholding host
  for h : host_t do
    if !host[h].withhold then
      if host[h].error_pending then
        host[h].error_pending := false;
      elsif old_read[h].state = RC_DATA & !old_read[h].sequence then
        read_context[h].state := RC_FREE;
        undefine read_context[h].line;
        undefine read_context[h].value;
      elsif old_write[h].state = WC_DONE then
        write_context[h].state := WC_FREE;
        write_context[h].match := false;
        undefine write_context[h].line;
      end;
    end;
  end;

  -- Release parked heads whose context has left matching
  for s : source_t do
    if head[s].parked & !context_match(head[s].parked_on)
       & head[s].parked_on != new_last then
      head[s].parked := false;
      head[s].parked_on := NO_CONTEXT;
    end;
  end;

  last_issue := new_last;

  -- Check permission and allocate
  for h : host_t do
    if host[h].stage.valid then
      o := host[h].stage.op;
      l := host[h].stage.line;
      if !extent_allows(host[h].stage.carried, o) then
        if !host[h].error_pending then
          host[h].error_pending := true;
          host[h].stage.valid := false;
        end;
      elsif host[h].count < QUEUE_DEPTH then
        host[h].queue[host[h].count].valid := true;
        host[h].queue[host[h].count].op := o;
        host[h].queue[host[h].count].line := l;
        if o = OP_READ then
          host[h].queue[host[h].count].value := host[h].last_write[l];
        else
          host[h].last_write[l] := next_value(h, host[h].last_write[l]);
          host[h].queue[host[h].count].value := host[h].last_write[l];
        end;
        host[h].count := host[h].count + 1;
        host[h].stage.valid := false;
      end;
    end;
    if !host[h].stage.valid then
      undefine host[h].stage.op;
      undefine host[h].stage.line;
      undefine host[h].stage.carried;
    end;
  end;
end;
end;

-- Properties

invariant "no read overtakes a parked write-class head"
  !overtaken;

invariant "a sequence read holds its write context"
  forall h : host_t do
    (read_context[h].sequence -> write_context[h].state = WC_WAIT)
  end;

function context_source(c : context_t) : source_t;
begin
  if c < SOURCE_COUNT then
    return c;
  else
    return c - SOURCE_COUNT;
  end;
end;

function head_ready(h : host_t) : boolean;
begin
  return (host[h].queue[0].op = OP_WRITE | read_context[h].state = RC_FREE)
         & (host[h].queue[0].op = OP_READ | write_context[h].state = WC_FREE);
end;

-- A head may wait on another source's context only while that context's
-- memory access is open, so a host that takes no responses never holds up
-- another source.
invariant "no head waits on a withheld response"
  forall s : source_t do
    head[s].parked & head[s].parked_on != NO_CONTEXT
    & context_source(head[s].parked_on) != s
    & context_source(head[s].parked_on) != SCRUB
    & host[context_source(head[s].parked_on)].withhold
      -> context_open(head[s].parked_on) | head[s].parked_on = last_issue
  end;

invariant "a pending host head keeps its contexts"
  forall h : host_t do
    head[h].pending -> host[h].count > 0 & head_ready(h)
  end;
