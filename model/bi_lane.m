const
  HOST_COUNT: 2;
  SLOT_COUNT: 2;
  LINE_COUNT: 2;
  WAY_COUNT: 1;
  HAZ_COUNT: 2;
  TRACKER_COUNT: 1;
  PARK_QUOTA: 1;
  PARK_SIZE: 2;
  REQUEST_COUNT: 3;

  -- design features that a negative run switches off
  FILTER_BYPASS: true;
  HAZ_FORWARD: true;
  REINJECT_TRACKER_CHECK: true;
  QUOTA_RESERVATION: true;

type
  Host: 0..HOST_COUNT - 1;
  Slot: 0..SLOT_COUNT - 1;
  Line: scalarset(LINE_COUNT);
  Way: 0..WAY_COUNT - 1;
  HazIndex: 0..HAZ_COUNT - 1;
  Tracker: 0..TRACKER_COUNT - 1;
  ListIndex: 0..REQUEST_COUNT - 1;
  ListCount: 0..REQUEST_COUNT;
  SlotCount: 0..SLOT_COUNT;

  Op: enum { OP_READ, OP_WRITE };

  RequestState: enum {
    RQ_IDLE,
    RQ_BUFFER,
    RQ_LOOKUP,
    RQ_PARK_HAZ,
    RQ_PARK_TRACKER,
    RQ_PARK_FULL,
    RQ_PARK_ACK,
    RQ_READY,
    RQ_MEMORY
  };

  SnoopState: enum { SNOOP_NONE, SNOOP_SENT };

  Rid: record
    host: Host;
    slot: Slot;
  end;

  Request: record
    state: RequestState;
    op: Op;
    line: Line;
    reserved: boolean;
    entry: HazIndex;
    tracker: Tracker;
    held: boolean;
    snooped: boolean;
    current: boolean;
    ahead: array [Host] of array [Slot] of boolean;
  end;

  FilterWay: record
    valid: boolean;
    line: Line;
    present: array [Host] of boolean;
  end;

  FilterRow: array [Way] of FilterWay;

  HazTags: array [HazIndex] of Line;

  Stage: record
    valid: boolean;
    rid: Rid;
    reinjected: boolean;
    row: FilterRow;
    tags: HazTags;
  end;

  HazEntry: record
    valid: boolean;
    holder: Rid;
    count: ListCount;
    waiter: array [ListIndex] of Rid;
  end;

  TrackerEntry: record
    valid: boolean;
    line: Line;
    pending: array [Host] of boolean;
  end;

  CacheLine: record
    valid: boolean;
    current: boolean;
  end;

var
  request: array [Host] of array [Slot] of Request;
  buffer: array [Host] of record
    count: SlotCount;
    entry: array [Slot] of Slot;
  end;

  stage1: Stage;
  stage2: Stage;

  filter: FilterRow;
  filter_update: record
    valid: boolean;
    row: FilterRow;
  end;

  haz: array [HazIndex] of HazEntry;
  haz_tags: HazTags;
  haz_insert: record
    valid: boolean;
    entry: HazIndex;
    line: Line;
  end;

  tracker: array [Tracker] of TrackerEntry;
  snoop: array [Host] of array [Tracker] of SnoopState;

  ready: record
    count: ListCount;
    entry: array [ListIndex] of Rid;
  end;

  cache: array [Host] of array [Line] of CacheLine;

-- counts

function reserved_count(h: Host): SlotCount;
var
  n: SlotCount;
begin
  n := 0;
  for s: Slot do
    if request[h][s].reserved then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function is_parked(state: RequestState): boolean;
begin
  return state = RQ_PARK_HAZ | state = RQ_PARK_TRACKER | state = RQ_PARK_FULL
       | state = RQ_PARK_ACK | state = RQ_READY;
end;

function parked_count_of(h: Host): SlotCount;
var
  n: SlotCount;
begin
  n := 0;
  for s: Slot do
    if is_parked(request[h][s].state) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function parked_count(): ListCount;
var
  n: ListCount;
begin
  n := 0;
  for h: Host do
    for s: Slot do
      if is_parked(request[h][s].state) then
        n := n + 1;
      endif;
    endfor;
  endfor;
  return n;
end;

function in_lane(state: RequestState): boolean;
begin
  return state = RQ_LOOKUP | is_parked(state);
end;

function line_busy_at_host(h: Host; l: Line): boolean;
begin
  return exists s: Slot do
    request[h][s].state != RQ_IDLE & request[h][s].line = l
  endexists;
end;

-- tracker

function tracker_match(l: Line): boolean;
begin
  return exists t: Tracker do tracker[t].valid & tracker[t].line = l endexists;
end;

function tracker_of(l: Line): Tracker;
begin
  for t: Tracker do
    if tracker[t].valid & tracker[t].line = l then
      return t;
    endif;
  endfor;
  error "no tracker entry for line";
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

-- park and wake

procedure park(r: Rid; state: RequestState);
begin
  assert parked_count() < PARK_SIZE "park buffer overflow";
  request[r.host][r.slot].state := state;
end;

procedure make_ready(r: Rid);
begin
  request[r.host][r.slot].state := RQ_READY;
  ready.entry[ready.count] := r;
  ready.count := ready.count + 1;
end;

-- host 0 may have two requests in flight and host 1 one
function slot_limit(h: Host): SlotCount;
begin
  if h = 0 then
    return SLOT_COUNT;
  endif;
  return 1;
end;

function make_rid(h: Host; s: Slot): Rid;
var
  r: Rid;
begin
  r.host := h;
  r.slot := s;
  return r;
end;

-- the last acknowledgment re-injects the entry's waiters, and a freed entry
-- also wakes every request parked on a full tracker
procedure tracker_released(t: Tracker);
begin
  for h: Host do
    for s: Slot do
      if ((request[h][s].state = RQ_PARK_TRACKER | request[h][s].state = RQ_PARK_ACK)
          & request[h][s].tracker = t)
         | request[h][s].state = RQ_PARK_FULL then
        undefine request[h][s].tracker;
        make_ready(make_rid(h, s));
      endif;
    endfor;
  endfor;
end;

-- memory effect and checks

procedure pass_to_memory(r: Rid);
var
  l: Line;
begin
  l := request[r.host][r.slot].line;

  for h: Host do
    for s: Slot do
      if !(h = r.host & s = r.slot) then
        assert !(request[h][s].state = RQ_MEMORY & request[h][s].line = l)
          "same-line requests overlap at memory";
        request[h][s].ahead[r.host][r.slot] := false;
      endif;
    endfor;
  endfor;
  assert forall h: Host do forall s: Slot do !request[r.host][r.slot].ahead[h][s] endforall endforall
    "request takes effect out of grant order";

  request[r.host][r.slot].state := RQ_MEMORY;
  request[r.host][r.slot].reserved := false;
  request[r.host][r.slot].current := true;
  undefine request[r.host][r.slot].ahead;

  -- data is tracked as currency: a write makes every other copy and every
  -- returned line of this line out of date
  if request[r.host][r.slot].op = OP_WRITE then
    for h: Host do
      if h != r.host then
        assert !cache[h][l].valid "another host holds a valid copy when a write takes effect";
      endif;
      if cache[h][l].valid then
        cache[h][l].current := false;
      endif;
      for s: Slot do
        if request[h][s].state = RQ_MEMORY & !(h = r.host & s = r.slot)
           & request[h][s].line = l then
          request[h][s].current := false;
        endif;
      endfor;
    endfor;
  endif;
end;

-- filter stage, for new requests past the hazard check and for re-injected ones

procedure filter_stage(r: Rid; reinjected: boolean; var row: FilterRow; var wrote: boolean);
var
  l: Line;
  h: Host;
  t: Tracker;
  hit: boolean;
  victim_found: boolean;
  w: Way;
  others: boolean;
  needs_tracker: boolean;
begin
  h := r.host;
  l := request[h][r.slot].line;
  wrote := false;

  if (REINJECT_TRACKER_CHECK | !reinjected) & tracker_match(l) then
    request[h][r.slot].tracker := tracker_of(l);
    park(r, RQ_PARK_TRACKER);
    return;
  endif;

  hit := false;
  for v: Way do
    if row[v].valid & row[v].line = l then
      hit := true;
      w := v;
    endif;
  endfor;

  if request[h][r.slot].op = OP_READ then
    if !hit then
      victim_found := false;
      for v: Way do
        if !victim_found & !row[v].valid then
          victim_found := true;
          w := v;
        endif;
      endfor;
      for v: Way do
        if !victim_found & !tracker_match(row[v].line) then
          victim_found := true;
          w := v;
        endif;
      endfor;
      if !victim_found then
        park(r, RQ_PARK_FULL);
        return;
      endif;

      needs_tracker := row[w].valid & exists o: Host do row[w].present[o] endexists;
      if needs_tracker then
        if !tracker_free() then
          park(r, RQ_PARK_FULL);
          return;
        endif;
        t := free_tracker();
        tracker[t].valid := true;
        tracker[t].line := row[w].line;
        for o: Host do
          tracker[t].pending[o] := row[w].present[o];
          if row[w].present[o] then
            snoop[o][t] := SNOOP_SENT;
          endif;
        endfor;
      endif;

      row[w].valid := true;
      row[w].line := l;
      for o: Host do
        row[w].present[o] := false;
      endfor;
    endif;
    row[w].present[h] := true;
    wrote := true;
    pass_to_memory(r);
    return;
  endif;

  others := hit & exists o: Host do o != h & row[w].present[o] endexists;
  if others then
    if !tracker_free() then
      park(r, RQ_PARK_FULL);
      return;
    endif;
    t := free_tracker();
    tracker[t].valid := true;
    tracker[t].line := l;
    for o: Host do
      tracker[t].pending[o] := o != h & row[w].present[o];
      if o != h & row[w].present[o] then
        snoop[o][t] := SNOOP_SENT;
        row[w].present[o] := false;
      endif;
    endfor;
    wrote := true;
    request[h][r.slot].tracker := t;
    park(r, RQ_PARK_ACK);
    return;
  endif;

  pass_to_memory(r);
end;

-- one clock of the lane

procedure clock(grant: boolean; g: Host);
var
  row: FilterRow;
  tags: HazTags;
  snapshot_row: FilterRow;
  snapshot_tags: HazTags;
  wrote: boolean;
  inserted: boolean;
  insert_entry: HazIndex;
  r: Rid;
  l: Line;
  matched: boolean;
  found: boolean;
  e: HazIndex;
  s: Slot;
begin
  -- stage 1 reads the RAMs before this cycle's writes land
  snapshot_row := filter;
  snapshot_tags := haz_tags;
  wrote := false;
  inserted := false;

  -- stage 2
  if stage2.valid then
    r := stage2.rid;
    l := request[r.host][r.slot].line;
    matched := false;

    if !stage2.reinjected then
      tags := stage2.tags;
      if HAZ_FORWARD & haz_insert.valid then
        tags[haz_insert.entry] := haz_insert.line;
      endif;
      for v: HazIndex do
        if haz[v].valid & !isundefined(tags[v]) then
          if tags[v] = l then
            matched := true;
            e := v;
          endif;
        endif;
      endfor;

      if matched then
        request[r.host][r.slot].entry := e;
        haz[e].waiter[haz[e].count] := r;
        haz[e].count := haz[e].count + 1;
        park(r, RQ_PARK_HAZ);
      else
        found := false;
        for v: HazIndex do
          if !found & !haz[v].valid then
            found := true;
            e := v;
          endif;
        endfor;
        assert found "hazard set full";
        haz[e].valid := true;
        haz[e].holder := r;
        haz[e].count := 0;
        haz_tags[e] := l;
        inserted := true;
        insert_entry := e;
        request[r.host][r.slot].entry := e;
      endif;
    endif;

    if !matched then
      if FILTER_BYPASS & filter_update.valid then
        row := filter_update.row;
      else
        row := stage2.row;
      endif;
      filter_stage(r, stage2.reinjected, row, wrote);
      if wrote then
        filter := row;
      endif;
    endif;
  endif;

  -- bypass registers for the next lookup
  undefine filter_update;
  filter_update.valid := wrote;
  if wrote then
    filter_update.row := filter;
  endif;
  undefine haz_insert;
  haz_insert.valid := inserted;
  if inserted then
    haz_insert.entry := insert_entry;
    haz_insert.line := haz_tags[insert_entry];
  endif;

  -- stage 1 to stage 2
  stage2 := stage1;
  if stage2.valid then
    stage2.row := snapshot_row;
    stage2.tags := snapshot_tags;
  endif;

  -- entry: re-injection has priority over a new grant
  undefine stage1;
  stage1.valid := false;
  if ready.count > 0 then
    r := ready.entry[0];
    for i: ListIndex do
      if i + 1 < ready.count then
        ready.entry[i] := ready.entry[i + 1];
      endif;
    endfor;
    ready.count := ready.count - 1;
    undefine ready.entry[ready.count];
    request[r.host][r.slot].state := RQ_LOOKUP;
    stage1.valid := true;
    stage1.rid := r;
    stage1.reinjected := true;
  elsif grant then
    s := buffer[g].entry[0];
    for i: Slot do
      if i + 1 < buffer[g].count then
        buffer[g].entry[i] := buffer[g].entry[i + 1];
      endif;
    endfor;
    buffer[g].count := buffer[g].count - 1;
    undefine buffer[g].entry[buffer[g].count];

    l := request[g][s].line;
    for h: Host do
      for q: Slot do
        request[g][s].ahead[h][q] := in_lane(request[h][q].state) & request[h][q].line = l;
      endfor;
    endfor;
    request[g][s].state := RQ_LOOKUP;
    request[g][s].reserved := true;
    stage1.valid := true;
    stage1.rid := make_rid(g, s);
    stage1.reinjected := false;
  endif;
end;

function grant_eligible(g: Host): boolean;
begin
  if buffer[g].count = 0 then
    return false;
  endif;
  if QUOTA_RESERVATION then
    return reserved_count(g) < PARK_QUOTA;
  endif;
  return parked_count_of(g) < PARK_QUOTA;
end;

-- start state

startstate
begin
  for h: Host do
    for s: Slot do
      undefine request[h][s];
      request[h][s].state := RQ_IDLE;
      request[h][s].reserved := false;
    endfor;
    undefine buffer[h];
    buffer[h].count := 0;
    for l: Line do
      undefine cache[h][l];
      cache[h][l].valid := false;
    endfor;
    for t: Tracker do
      snoop[h][t] := SNOOP_NONE;
    endfor;
  endfor;

  undefine stage1;
  stage1.valid := false;
  undefine stage2;
  stage2.valid := false;

  for w: Way do
    undefine filter[w];
    filter[w].valid := false;
  endfor;
  undefine filter_update;
  filter_update.valid := false;

  for e: HazIndex do
    undefine haz[e];
    haz[e].valid := false;
  endfor;
  undefine haz_tags;
  undefine haz_insert;
  haz_insert.valid := false;

  for t: Tracker do
    undefine tracker[t];
    tracker[t].valid := false;
  endfor;

  undefine ready;
  ready.count := 0;
endstartstate;

-- lane clock

rule "clock"
  true
==>
var
  g: Host;
begin
  undefine g;
  clock(false, g);
endrule;

ruleset g: Host do
  rule "clock with grant"
    ready.count = 0 & grant_eligible(g)
  ==>
  begin
    clock(true, g);
  endrule;
endruleset;

-- hosts

ruleset h: Host; l: Line; op: Op do
  rule "host sends request"
    exists s: Slot do s < slot_limit(h) & request[h][s].state = RQ_IDLE endexists
    & !line_busy_at_host(h, l)
    & !(op = OP_READ & cache[h][l].valid)
  ==>
  var
    s: Slot;
    found: boolean;
  begin
    found := false;
    for q: Slot do
      if !found & q < slot_limit(h) & request[h][q].state = RQ_IDLE then
        found := true;
        s := q;
      endif;
    endfor;

    request[h][s].state := RQ_BUFFER;
    request[h][s].op := op;
    request[h][s].line := l;
    request[h][s].reserved := false;
    request[h][s].snooped := false;
    request[h][s].held := cache[h][l].valid;
    if op = OP_WRITE then
      undefine cache[h][l];
      cache[h][l].valid := false;
    endif;
    buffer[h].entry[buffer[h].count] := s;
    buffer[h].count := buffer[h].count + 1;
  endrule;
endruleset;

ruleset h: Host; s: Slot do
  rule "memory responds"
    request[h][s].state = RQ_MEMORY
  ==>
  var
    e: HazIndex;
    w: Rid;
    l: Line;
  begin
    e := request[h][s].entry;
    undefine request[h][s].entry;

    -- retirement re-injects the oldest waiter on the entry
    if haz[e].count > 0 then
      w := haz[e].waiter[0];
      for i: ListIndex do
        if i + 1 < haz[e].count then
          haz[e].waiter[i] := haz[e].waiter[i + 1];
        endif;
      endfor;
      haz[e].count := haz[e].count - 1;
      undefine haz[e].waiter[haz[e].count];
      haz[e].holder := w;
      make_ready(w);
    else
      undefine haz[e];
      haz[e].valid := false;
    endif;

    -- the completion reaches the host at once
    l := request[h][s].line;
    if request[h][s].op = OP_READ then
      if !request[h][s].snooped then
        assert request[h][s].current "read data is not the last completed write";
        cache[h][l].valid := true;
        cache[h][l].current := true;
      endif;
    elsif request[h][s].held & !request[h][s].snooped then
      cache[h][l].valid := true;
      cache[h][l].current := request[h][s].current;
    endif;
    undefine request[h][s];
    request[h][s].state := RQ_IDLE;
    request[h][s].reserved := false;
  endrule;
endruleset;

ruleset h: Host; t: Tracker do
  rule "host answers snoop"
    snoop[h][t] = SNOOP_SENT
  ==>
  var
    l: Line;
  begin
    if !tracker[t].valid | !tracker[t].pending[h] then
      error "snoop with no pending invalidation";
    endif;
    l := tracker[t].line;
    undefine cache[h][l];
    cache[h][l].valid := false;
    for s: Slot do
      if request[h][s].state != RQ_IDLE & request[h][s].line = l then
        request[h][s].snooped := true;
      endif;
    endfor;

    snoop[h][t] := SNOOP_NONE;
    tracker[t].pending[h] := false;
    if forall o: Host do !tracker[t].pending[o] endforall then
      undefine tracker[t];
      tracker[t].valid := false;
      tracker_released(t);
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

invariant "no line is in two hazard entries"
  forall u: HazIndex do
    forall v: HazIndex do
      (u != v & haz[u].valid & haz[v].valid) -> haz_tags[u] != haz_tags[v]
    endforall
  endforall;

invariant "reservations stay within the quota"
  QUOTA_RESERVATION -> forall h: Host do reserved_count(h) <= PARK_QUOTA endforall;

invariant "a pending bit has a snoop or response in flight"
  forall t: Tracker do
    forall h: Host do
      (tracker[t].valid & tracker[t].pending[h]) -> snoop[h][t] != SNOOP_NONE
    endforall
  endforall;

liveness "every request completes"
  forall h: Host do
    forall s: Slot do
      request[h][s].state = RQ_IDLE
    endforall
  endforall;

-- scenarios the run must reach

cover "a read evicts a line"
  exists t: Tracker do
    tracker[t].valid & !exists w: Way do filter[w].valid & filter[w].line = tracker[t].line endexists
  endexists;

cover "a write waits for acknowledgments"
  exists h: Host do exists s: Slot do request[h][s].state = RQ_PARK_ACK endexists endexists;

cover "a request parks on a full tracker"
  exists h: Host do exists s: Slot do request[h][s].state = RQ_PARK_FULL endexists endexists;

cover "a request parks behind a pending invalidation"
  exists h: Host do exists s: Slot do request[h][s].state = RQ_PARK_TRACKER endexists endexists;

cover "a re-injected request meets a pending invalidation"
  stage2.valid & stage2.reinjected
  & tracker_match(request[stage2.rid.host][stage2.rid.slot].line);

cover "the hazard lookup takes a forwarded insert"
  stage2.valid & !stage2.reinjected & haz_insert.valid
  & haz_insert.line = request[stage2.rid.host][stage2.rid.slot].line;

cover "the filter lookup takes the bypassed row"
  stage2.valid & filter_update.valid;

cover "re-injection holds back a grant"
  ready.count > 0 & exists h: Host do grant_eligible(h) endexists;

cover "a reservation holds back a grant the parked count would allow"
  exists h: Host do
    buffer[h].count > 0 & reserved_count(h) >= PARK_QUOTA & parked_count_of(h) < PARK_QUOTA
  endexists;
