const
  HOST_COUNT: 3;
  LINE_COUNT: 2;
  WAY_COUNT: 1;
  TRACKER_COUNT: 1;
  RESET_LIMIT: 0;
  ACK_IN_FLIGHT: true;

  -- host rule: 0 as specified, 1 holds the acknowledgment until its own
  -- write completes, 2 keeps the line it wrote after a snoop, 3 also keeps
  -- the line after a write sent without a valid copy
  HOST_RULE: 0;

type
  Host: scalarset(HOST_COUNT);
  Line: scalarset(LINE_COUNT);
  Way: 0..WAY_COUNT - 1;
  Tracker: 0..TRACKER_COUNT - 1;
  QueueIndex: 0..HOST_COUNT - 1;
  QueueCount: 0..HOST_COUNT;

  Op: enum { OP_NONE, OP_READ, OP_WRITE };
  PortState: enum { PORT_UP, PORT_RESET, PORT_DRAIN };
  Phase: enum { PHASE_FILTER, PHASE_ACK_WAIT };
  SnoopState: enum { SNOOP_NONE, SNOOP_SENT, SNOOP_HELD, SNOOP_ACK };

  CacheLine: record
    valid: boolean;
    current: boolean;
  end;

  HostRequest: record
    op: Op;
    line: Line;
    held: boolean;
    snooped: boolean;
  end;

  BlockRequest: record
    valid: boolean;
    op: Op;
    line: Line;
    dropped: boolean;
  end;

  Completion: record
    valid: boolean;
    op: Op;
    current: boolean;
  end;

  LineQueue: record
    count: QueueCount;
    entry: array [QueueIndex] of Host;
    phase: Phase;
    tracker: Tracker;
  end;

  FilterWay: record
    valid: boolean;
    line: Line;
    present: array [Host] of boolean;
  end;

  TrackerEntry: record
    valid: boolean;
    line: Line;
    pending: array [Host] of boolean;
  end;

var
  port: array [Host] of PortState;
  cache: array [Host] of array [Line] of CacheLine;
  request: array [Host] of HostRequest;
  completion: array [Host] of Completion;
  snoop: array [Host] of array [Tracker] of SnoopState;

  block: array [Host] of BlockRequest;
  queue: array [Line] of LineQueue;
  filter: array [Way] of FilterWay;
  tracker: array [Tracker] of TrackerEntry;
  resets: 0..RESET_LIMIT;

-- helpers

function tracker_match(line: Line): boolean;
begin
  return exists t: Tracker do tracker[t].valid & tracker[t].line = line endexists;
end;

function tracker_free(): boolean;
begin
  return exists t: Tracker do !tracker[t].valid endexists;
end;

function free_tracker(): Tracker;
begin
  for t: Tracker do
    if !tracker[t].valid then
      return t;
    endif;
  endfor;
  error "no free tracker entry";
end;

function filter_hit(line: Line): boolean;
begin
  return exists w: Way do filter[w].valid & filter[w].line = line endexists;
end;

function hit_way(line: Line): Way;
begin
  for w: Way do
    if filter[w].valid & filter[w].line = line then
      return w;
    endif;
  endfor;
  error "filter miss";
end;

function invalid_way_exists(): boolean;
begin
  return exists w: Way do !filter[w].valid endexists;
end;

function victim_exists(): boolean;
begin
  return exists w: Way do !filter[w].valid | !tracker_match(filter[w].line) endexists;
end;

function victim_way(): Way;
begin
  for w: Way do
    if !filter[w].valid then
      return w;
    endif;
  endfor;
  for w: Way do
    if !tracker_match(filter[w].line) then
      return w;
    endif;
  endfor;
  error "no victim";
end;

function others_present(w: Way; h: Host): boolean;
begin
  return exists o: Host do o != h & filter[w].present[o] endexists;
end;

function victim_needs_tracker(w: Way): boolean;
begin
  return filter[w].valid & exists o: Host do filter[w].present[o] endexists;
end;

-- a request at the filter stage parks on a pending invalidation of its line,
-- and on a full tracker when it needs an entry
function filter_can_pass(line: Line): boolean;
var
  h: Host;
  w: Way;
begin
  if tracker_match(line) then
    return false;
  endif;

  h := queue[line].entry[0];
  if block[h].op = OP_READ then
    if filter_hit(line) | invalid_way_exists() then
      return true;
    endif;
    if !victim_exists() then
      return false;
    endif;
    w := victim_way();
    return !victim_needs_tracker(w) | tracker_free();
  endif;

  if filter_hit(line) then
    w := hit_way(line);
    if others_present(w, h) then
      return tracker_free();
    endif;
  endif;
  return true;
end;

-- snoops to a port in reset are acknowledged by the block at once
procedure start_invalidation(t: Tracker; line: Line; w: Way; h: Host; writer: boolean);
begin
  tracker[t].valid := true;
  tracker[t].line := line;
  for o: Host do
    tracker[t].pending[o] := false;
    if filter[w].present[o] & !(writer & o = h) then
      if port[o] = PORT_UP then
        tracker[t].pending[o] := true;
        snoop[o][t] := SNOOP_SENT;
      endif;
    endif;
  endfor;
end;

procedure release_tracker_if_done(t: Tracker);
var
  line: Line;
begin
  if tracker[t].valid & forall o: Host do !tracker[t].pending[o] endforall then
    line := tracker[t].line;
    undefine tracker[t];
    tracker[t].valid := false;

    -- the last acknowledgment re-injects the write waiting on this entry
    if queue[line].count > 0 & queue[line].phase = PHASE_ACK_WAIT then
      if queue[line].tracker = t then
        queue[line].phase := PHASE_FILTER;
        undefine queue[line].tracker;
      endif;
    endif;
  endif;
end;

procedure send_completion(h: Host; op: Op);
begin
  if !block[h].dropped then
    completion[h].valid := true;
    completion[h].op := op;
    completion[h].current := true;
  endif;
end;

procedure retire(line: Line);
var
  h: Host;
begin
  h := queue[line].entry[0];
  undefine block[h];
  block[h].valid := false;

  for i: QueueIndex do
    if i + 1 < queue[line].count then
      queue[line].entry[i] := queue[line].entry[i + 1];
    endif;
  endfor;
  undefine queue[line].entry[HOST_COUNT - 1];
  queue[line].count := queue[line].count - 1;
  if queue[line].count = 0 then
    undefine queue[line].phase;
    undefine queue[line].entry;
  else
    queue[line].phase := PHASE_FILTER;
  endif;
end;

procedure memory_write(line: Line);
var
  h: Host;
begin
  h := queue[line].entry[0];
  for o: Host do
    if o != h then
      assert !cache[o][line].valid "another host holds a valid copy when a write takes effect";
    endif;
  endfor;

  -- data is tracked as currency: every copy, returned line and written line
  -- of this line other than the writer's own is now out of date
  for o: Host do
    if cache[o][line].valid then
      cache[o][line].current := false;
    endif;
    if completion[o].valid & request[o].op != OP_NONE & request[o].line = line then
      completion[o].current := false;
    endif;
  endfor;
  send_completion(h, OP_WRITE);
  retire(line);
end;

procedure memory_read(line: Line);
var
  h: Host;
begin
  h := queue[line].entry[0];
  send_completion(h, OP_READ);
  retire(line);
end;

procedure enqueue(h: Host; line: Line);
begin
  queue[line].entry[queue[line].count] := h;
  if queue[line].count = 0 then
    queue[line].phase := PHASE_FILTER;
  endif;
  queue[line].count := queue[line].count + 1;
end;

procedure acknowledge(h: Host; t: Tracker);
begin
  if ACK_IN_FLIGHT then
    snoop[h][t] := SNOOP_ACK;
  else
    snoop[h][t] := SNOOP_NONE;
    tracker[t].pending[h] := false;
    release_tracker_if_done(t);
  endif;
end;

-- start state

startstate
begin
  for h: Host do
    port[h] := PORT_UP;
    for l: Line do
      undefine cache[h][l];
      cache[h][l].valid := false;
    endfor;
    undefine request[h];
    request[h].op := OP_NONE;
    undefine completion[h];
    completion[h].valid := false;
    for t: Tracker do
      snoop[h][t] := SNOOP_NONE;
    endfor;
    undefine block[h];
    block[h].valid := false;
  endfor;

  for l: Line do
    undefine queue[l];
    queue[l].count := 0;
  endfor;

  for w: Way do
    undefine filter[w];
    filter[w].valid := false;
  endfor;

  for t: Tracker do
    undefine tracker[t];
    tracker[t].valid := false;
  endfor;

  resets := 0;
endstartstate;

-- host side

ruleset h: Host; l: Line do

  rule "host sends read"
    port[h] = PORT_UP & request[h].op = OP_NONE & !cache[h][l].valid
  ==>
  begin
    request[h].op := OP_READ;
    request[h].line := l;
    request[h].held := false;
    request[h].snooped := false;
    block[h].valid := true;
    block[h].op := OP_READ;
    block[h].line := l;
    block[h].dropped := false;
    enqueue(h, l);
  endrule;

  rule "host sends write"
    port[h] = PORT_UP & request[h].op = OP_NONE
  ==>
  begin
    request[h].op := OP_WRITE;
    request[h].line := l;
    request[h].held := cache[h][l].valid;
    request[h].snooped := false;
    undefine cache[h][l];
    cache[h][l].valid := false;
    block[h].valid := true;
    block[h].op := OP_WRITE;
    block[h].line := l;
    block[h].dropped := false;
    enqueue(h, l);
  endrule;

  rule "host drops a clean copy"
    port[h] = PORT_UP & cache[h][l].valid
  ==>
  begin
    undefine cache[h][l];
    cache[h][l].valid := false;
  endrule;

endruleset;

ruleset h: Host; t: Tracker do

  rule "host receives snoop"
    snoop[h][t] = SNOOP_SENT
  ==>
  var
    line: Line;
  begin
    if !tracker[t].valid | !tracker[t].pending[h] then
      error "snoop with no pending invalidation";
    endif;
    line := tracker[t].line;
    undefine cache[h][line];
    cache[h][line].valid := false;

    if request[h].op = OP_NONE | request[h].line != line then
      acknowledge(h, t);
    elsif request[h].op = OP_READ then
      request[h].snooped := true;
      acknowledge(h, t);
    elsif HOST_RULE = 1 then
      snoop[h][t] := SNOOP_HELD;
    elsif HOST_RULE = 2 then
      acknowledge(h, t);
    else
      request[h].snooped := true;
      acknowledge(h, t);
    endif;
  endrule;

endruleset;

ruleset h: Host do

  rule "host receives completion"
    completion[h].valid
  ==>
  var
    line: Line;
    keep: boolean;
  begin
    if request[h].op != completion[h].op then
      error "completion with no matching request";
    endif;
    line := request[h].line;

    if request[h].op = OP_READ then
      if !request[h].snooped then
        assert completion[h].current "read data is not the last completed write";
        cache[h][line].valid := true;
        cache[h][line].current := true;
      endif;
    else
      if HOST_RULE = 2 then
        keep := request[h].held;
      elsif HOST_RULE = 3 then
        keep := !request[h].snooped;
      else
        keep := request[h].held & !request[h].snooped;
      endif;

      for t: Tracker do
        if snoop[h][t] = SNOOP_HELD then
          acknowledge(h, t);
          keep := false;
        endif;
      endfor;

      if keep then
        cache[h][line].valid := true;
        cache[h][line].current := completion[h].current;
      endif;
    endif;

    undefine request[h];
    request[h].op := OP_NONE;
    undefine completion[h];
    completion[h].valid := false;
  endrule;

  -- a port reset loses the host's copies, its outstanding request and every
  -- message on the link
  rule "port reset asserted"
    port[h] = PORT_UP & resets < RESET_LIMIT
  ==>
  begin
    resets := resets + 1;
    port[h] := PORT_RESET;
    for l: Line do
      undefine cache[h][l];
      cache[h][l].valid := false;
    endfor;
    undefine request[h];
    request[h].op := OP_NONE;
    undefine completion[h];
    completion[h].valid := false;
    if block[h].valid then
      block[h].dropped := true;
    endif;

    for t: Tracker do
      if snoop[h][t] != SNOOP_NONE then
        snoop[h][t] := SNOOP_NONE;
      endif;
      if tracker[t].valid then
        tracker[t].pending[h] := false;
      endif;
      release_tracker_if_done(t);
    endfor;
  endrule;

  rule "port reset released"
    port[h] = PORT_RESET
  ==>
  begin
    port[h] := PORT_DRAIN;
  endrule;

  rule "port leaves reset"
    port[h] = PORT_DRAIN & !block[h].valid
  ==>
  begin
    port[h] := PORT_UP;
  endrule;

endruleset;

-- block side

ruleset h: Host; t: Tracker do

  rule "block receives snoop response"
    snoop[h][t] = SNOOP_ACK
  ==>
  begin
    if !tracker[t].valid | !tracker[t].pending[h] then
      error "snoop response with no pending bit";
    endif;
    snoop[h][t] := SNOOP_NONE;
    tracker[t].pending[h] := false;
    release_tracker_if_done(t);
  endrule;

endruleset;

ruleset l: Line do

  rule "filter stage"
    queue[l].count > 0 & queue[l].phase = PHASE_FILTER & filter_can_pass(l)
  ==>
  var
    h: Host;
    w: Way;
    t: Tracker;
  begin
    h := queue[l].entry[0];

    if block[h].op = OP_READ then
      if filter_hit(l) then
        w := hit_way(l);
      else
        w := victim_way();
        if victim_needs_tracker(w) then
          t := free_tracker();
          start_invalidation(t, filter[w].line, w, h, false);
          release_tracker_if_done(t);
        endif;
        filter[w].valid := true;
        filter[w].line := l;
        for o: Host do
          filter[w].present[o] := false;
        endfor;
      endif;
      filter[w].present[h] := true;
      memory_read(l);

    elsif filter_hit(l) & others_present(hit_way(l), h) then
      w := hit_way(l);
      t := free_tracker();
      start_invalidation(t, l, w, h, true);
      for o: Host do
        if o != h then
          filter[w].present[o] := false;
        endif;
      endfor;
      queue[l].phase := PHASE_ACK_WAIT;
      queue[l].tracker := t;
      release_tracker_if_done(t);

    else
      memory_write(l);
    endif;
  endrule;

endruleset;

-- properties

invariant "no host holds a stale copy"
  forall h: Host do
    forall l: Line do
      cache[h][l].valid -> cache[h][l].current
    endforall
  endforall;

invariant "every valid copy is tracked or being snooped"
  forall h: Host do
    forall l: Line do
      cache[h][l].valid ->
        (exists w: Way do
           filter[w].valid & filter[w].line = l & filter[w].present[h]
         endexists
         | exists t: Tracker do
             tracker[t].valid & tracker[t].line = l & snoop[h][t] = SNOOP_SENT
           endexists)
    endforall
  endforall;

invariant "no line is in two filter ways"
  forall v: Way do
    forall w: Way do
      (v != w & filter[v].valid & filter[w].valid) -> filter[v].line != filter[w].line
    endforall
  endforall;

invariant "a pending bit has a snoop or response in flight"
  forall t: Tracker do
    forall h: Host do
      (tracker[t].valid & tracker[t].pending[h]) -> snoop[h][t] != SNOOP_NONE
    endforall
  endforall;

liveness "every request completes"
  forall h: Host do
    !block[h].valid & request[h].op = OP_NONE
  endforall;

-- scenarios the run must reach

cover "a write waits for acknowledgments"
  exists l: Line do queue[l].count > 0 & queue[l].phase = PHASE_ACK_WAIT endexists;

cover "an eviction is in flight"
  exists t: Tracker do
    tracker[t].valid & !exists w: Way do filter[w].valid & filter[w].line = tracker[t].line endexists
  endexists;

cover "a request waits behind a pending invalidation"
  exists l: Line do
    queue[l].count > 0 & queue[l].phase = PHASE_FILTER & tracker_match(l)
  endexists;

cover "a read waits for a tracker entry to free"
  exists l: Line do
    queue[l].count > 0 & queue[l].phase = PHASE_FILTER & !tracker_match(l)
    & block[queue[l].entry[0]].op = OP_READ & !filter_can_pass(l)
  endexists;

cover "a snoop meets an outstanding read"
  exists h: Host do request[h].op = OP_READ & request[h].snooped endexists;

cover "a snoop meets an outstanding write"
  exists h: Host do request[h].op = OP_WRITE & request[h].snooped endexists;

cover "a port in reset still has a request in the block"
  RESET_LIMIT = 0 | exists h: Host do port[h] != PORT_UP & block[h].valid endexists;

cover "an invalidation runs while a port is in reset"
  RESET_LIMIT = 0
  | exists h: Host do
      port[h] != PORT_UP & exists t: Tracker do tracker[t].valid endexists
    endexists;
