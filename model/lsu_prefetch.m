-- Prefetch fills among the demand misses, store drains, victims, synonym probes
-- and writebacks of the D-cache, at message level. A message that arrives in a
-- state that does not expect it is an error.

const
  NUM_LINES: 2;        -- physical lines, each may sit in either set
  NUM_SETS: 2;         -- candidate sets of a line, one way each
  NUM_MSHRS: 2;        -- MSHRs that can hold the modelled lines
  MSHR_TOTAL: 4;       -- the same plus those held by misses to other lines
  PREFETCH_CAP: 1;     -- MSHRs that prefetches may hold
  PREFETCH_FREE: 3;    -- a prefetch allocates only while this many are free
  NUM_VALUES: 3;       -- 0 is the reset value; stores write 1 and 2 in turn
  OP_BUDGET: 4;        -- loads, stores, prefetch requests and other misses
  RESET_BUDGET: 1;

  -- Each switch re-creates one fault; all false is the design.
  BUG_JOIN_STAYS_PREFETCH: false;  -- a demand join leaves the MSHR a prefetch
  BUG_STALE_TAG_CHECK: false;      -- a tag check survives a refill of its line
  BUG_PREFETCH_NO_PROBE: false;    -- a prefetch skips the synonym probe
  BUG_PREFETCH_IGNORES_WB: false;  -- a prefetch reads past a writeback of its line
  BUG_WB_CHECK_BEFORE_PROBE: false; -- the refill waits for writebacks, then probes
  BUG_BUS_NOT_RESET: false;        -- reset of the core alone, not of the bus
  BUG_FREE_AT_CYCLE_START: false;  -- three free counted before the cycle's demand misses
  BUG_MERGE_AT_ERROR_WAITS: false; -- a merge in the cycle of an error response waits

type
  line_t: 0..NUM_LINES-1;
  set_t: 0..NUM_SETS-1;
  mshr_t: 0..NUM_MSHRS-1;
  mshr_ptr_t: 0..NUM_MSHRS;          -- NUM_MSHRS means none
  value_t: 0..NUM_VALUES-1;
  budget_t: 0..OP_BUDGET;
  other_t: 0..MSHR_TOTAL-NUM_MSHRS;
  count_t: 0..MSHR_TOTAL;

  frame_t: record
    valid: boolean;
    line: line_t;
    value: value_t;
    dirty: boolean;
  end;

  mshr_state_t: enum { M_IDLE, M_PROBE, M_WAIT_WB, M_READ, M_SENT };
  mshr_entry_t: record
    state: mshr_state_t;
    line: line_t;
    set: set_t;            -- the set the fill allocates in
    prefetch: boolean;     -- no demand has joined
    for_store: boolean;
  end;

  read_msg_t: record
    ar: boolean;
    line: line_t;
    r: boolean;
    value: value_t;
    fail: boolean;
  end;

  wb_state_t: enum { W_IDLE, W_SENT };
  wb_entry_t: record
    state: wb_state_t;
    line: line_t;
    value: value_t;
  end;

  -- one committed store, waiting to drain
  store_t: record
    valid: boolean;
    line: line_t;
    set: set_t;
    value: value_t;
  end;

  load_state_t: enum { L_NONE, L_LOOKUP, L_WAIT_REFILL };
  load_t: record
    state: load_state_t;
    line: line_t;
    set: set_t;
    mshr: mshr_t;
    expect: value_t;
  end;

  walk_state_t: enum { K_NONE, K_LOOKUP, K_WAIT_REFILL };
  walk_t: record
    state: walk_state_t;
    line: line_t;
    set: set_t;
    mshr: mshr_t;
  end;

  request_t: record
    valid: boolean;
    line: line_t;
    set: set_t;
    checked: boolean;     -- passed its tag check, not yet allocated
  end;

var
  cache: array [set_t] of frame_t;
  mshr: array [mshr_t] of mshr_entry_t;
  read_bus: array [mshr_t] of read_msg_t;
  wb: wb_entry_t;
  write_bus: boolean;                -- AW and W of the writeback in flight
  b_msg: boolean;
  memory: array [line_t] of value_t;
  drained: array [line_t] of value_t; -- ghost: value of the last drained store
  store: store_t;
  next_value: value_t;
  ld: load_t;
  walk: walk_t;
  queue: request_t;
  other_busy: other_t;               -- MSHRs held by misses to other lines
  native_mode: boolean;
  runahead: boolean;
  trigger: mshr_t;
  budget: budget_t;
  resets: 0..RESET_BUDGET;

-- Helpers

function mshr_for_line(l: line_t): mshr_ptr_t;
begin
  for m: mshr_t do
    if mshr[m].state != M_IDLE & mshr[m].line = l then return m; end;
  end;
  return NUM_MSHRS;
end;

function idle_mshr(): mshr_ptr_t;
begin
  for m: mshr_t do
    if mshr[m].state = M_IDLE then return m; end;
  end;
  return NUM_MSHRS;
end;

function free_count(): count_t;
var n: count_t;
begin
  n := MSHR_TOTAL - other_busy;
  for m: mshr_t do
    if mshr[m].state != M_IDLE then n := n - 1; end;
  end;
  return n;
end;

function prefetch_mshrs(): count_t;
var n: count_t;
begin
  n := 0;
  for m: mshr_t do
    if mshr[m].state != M_IDLE & mshr[m].prefetch then n := n + 1; end;
  end;
  return n;
end;

function prefetch_pending(l: line_t): boolean;
var m: mshr_ptr_t;
begin
  m := mshr_for_line(l);
  return m != NUM_MSHRS & mshr[m].prefetch;
end;

function writeback_busy(l: line_t): boolean;
begin
  return wb.state != W_IDLE & wb.line = l;
end;

function cached_in(l: line_t; s: set_t): boolean;
begin
  return cache[s].valid & cache[s].line = l;
end;

function synonym_dirty(m: mshr_t): boolean;
begin
  for o: set_t do
    if o != mshr[m].set & cached_in(mshr[m].line, o) & cache[o].dirty then
      return true;
    end;
  end;
  return false;
end;

procedure clear_mshr(m: mshr_t);
begin
  mshr[m].state := M_IDLE;
  undefine mshr[m].line;
  undefine mshr[m].set;
  mshr[m].prefetch := false;
  mshr[m].for_store := false;
end;

procedure clear_load();
begin
  ld.state := L_NONE;
  undefine ld.line;
  undefine ld.set;
  undefine ld.mshr;
  undefine ld.expect;
end;

procedure clear_walk();
begin
  walk.state := K_NONE;
  undefine walk.line;
  undefine walk.set;
  undefine walk.mshr;
end;

procedure clear_request();
begin
  queue.valid := false;
  undefine queue.line;
  undefine queue.set;
  queue.checked := false;
end;

procedure clear_frame(s: set_t);
begin
  cache[s].valid := false;
  undefine cache[s].line;
  undefine cache[s].value;
  cache[s].dirty := false;
end;

procedure send_writeback(s: set_t);
begin
  assert wb.state = W_IDLE "writeback buffer overrun";
  wb.state := W_SENT;
  wb.line := cache[s].line;
  wb.value := cache[s].value;
  write_bus := true;
end;

procedure allocate(m: mshr_t; l: line_t; s: set_t; is_prefetch: boolean);
begin
  mshr[m].line := l;
  mshr[m].set := s;
  mshr[m].prefetch := is_prefetch;
  mshr[m].for_store := false;
  if BUG_WB_CHECK_BEFORE_PROBE & writeback_busy(l) then
    mshr[m].state := M_WAIT_WB;
  elsif is_prefetch & BUG_PREFETCH_NO_PROBE then
    mshr[m].state := M_READ;
  else
    mshr[m].state := M_PROBE;
  end;
end;

-- A demand miss: join the MSHR of its line or take a free one
function demand_miss(l: line_t; s: set_t): mshr_ptr_t;
var m: mshr_ptr_t;
begin
  m := mshr_for_line(l);
  if m != NUM_MSHRS then
    if !BUG_JOIN_STAYS_PREFETCH then mshr[m].prefetch := false; end;
  elsif free_count() > 0 then
    m := idle_mshr();
    allocate(m, l, s, false);
  end;
  return m;
end;

procedure leave_runahead();
begin
  -- the exit is a rollback; the prefetch queue and the MSHRs are kept
  runahead := false;
  undefine trigger;
  clear_load();
end;

procedure reset_core();
begin
  for s: set_t do clear_frame(s); end;
  for m: mshr_t do
    clear_mshr(m);
    if !BUG_BUS_NOT_RESET then
      read_bus[m].ar := false;
      undefine read_bus[m].line;
      read_bus[m].r := false;
      undefine read_bus[m].value;
      undefine read_bus[m].fail;
    end;
  end;
  wb.state := W_IDLE;
  undefine wb.line;
  undefine wb.value;
  if !BUG_BUS_NOT_RESET then
    write_bus := false;
    b_msg := false;
  end;
  store.valid := false;
  undefine store.line;
  undefine store.set;
  undefine store.value;
  clear_load();
  clear_walk();
  clear_request();
  other_busy := 0;
  native_mode := false;
  runahead := false;
  undefine trigger;
  -- dirty lines and unfinished writebacks are lost with the reset
  for l: line_t do drained[l] := memory[l]; end;
end;

startstate
begin
  for m: mshr_t do
    read_bus[m].ar := false;
    undefine read_bus[m].line;
    read_bus[m].r := false;
    undefine read_bus[m].value;
    undefine read_bus[m].fail;
  end;
  write_bus := false;
  b_msg := false;
  for l: line_t do memory[l] := 0; end;
  next_value := 1;
  budget := OP_BUDGET;
  resets := RESET_BUDGET;
  reset_core();
end;

-- Requests

ruleset l: line_t; s: set_t do
  rule "store commits"
    budget > 0 & !store.valid & ld.state = L_NONE & !runahead
  ==>
  begin
    budget := budget - 1;
    store.valid := true;
    store.line := l;
    store.set := s;
    store.value := next_value;
    next_value := next_value % (NUM_VALUES - 1) + 1;
  end;

  rule "load issues"
    budget > 0 & ld.state = L_NONE
  ==>
  begin
    budget := budget - 1;
    ld.state := L_LOOKUP;
    ld.line := l;
    ld.set := s;
  end;

  rule "walker reads"
    budget > 0 & walk.state = K_NONE
  ==>
  begin
    budget := budget - 1;
    walk.state := K_LOOKUP;
    walk.line := l;
    walk.set := s;
  end;

  -- a trained entry, or in runahead a load whose address is invalid
  rule "prefetch requested"
    budget > 0 & !queue.valid
  ==>
  begin
    budget := budget - 1;
    queue.valid := true;
    queue.line := l;
    queue.set := s;
    queue.checked := false;
  end;
end;

rule "other miss allocates"
  budget > 0 & free_count() > 0 & other_busy < MSHR_TOTAL - NUM_MSHRS
==>
begin
  budget := budget - 1;
  other_busy := other_busy + 1;
end;

rule "other miss completes"
  other_busy > 0
==>
begin
  other_busy := other_busy - 1;
end;

rule "mode changes"
  budget > 0 & ld.state = L_NONE & !runahead
==>
begin
  budget := budget - 1;
  native_mode := !native_mode;
end;

rule "interrupt rolls back"
  native_mode & !runahead & ld.state != L_NONE
==>
begin
  cover ld.state = L_WAIT_REFILL & !mshr[ld.mshr].prefetch & queue.valid
    "a rollback leaves a demand MSHR and a queued prefetch";
  clear_load();
end;

rule "reset"
  resets > 0
==>
begin
  resets := resets - 1;
  reset_core();
end;

-- Demand load

-- A miss that finds no MSHR, or a drain that has already joined, retries
-- later; these guards keep such retries from counting as progress.
function miss_can_act(l: line_t): boolean;
var m: mshr_ptr_t;
begin
  m := mshr_for_line(l);
  return m != NUM_MSHRS | free_count() > 0;
end;

function load_misses(): boolean;
begin
  return !(store.valid & store.line = ld.line) & !cached_in(ld.line, ld.set);
end;

procedure load_lookup();
var m: mshr_ptr_t;
begin
  if store.valid & store.line = ld.line then
    -- the store is the youngest older one; forwarding is in the other models
    clear_load();
  elsif cached_in(ld.line, ld.set) then
    if !runahead then
      assert cache[ld.set].value = drained[ld.line] "hit returns a stale value";
    end;
    clear_load();
  else
    cover prefetch_pending(ld.line) & !runahead "a load joins a prefetch";
    cover prefetch_pending(ld.line) & runahead "a runahead load joins a prefetch";
    m := demand_miss(ld.line, ld.set);
    if runahead then
      -- the load returns invalid whether or not it got an MSHR
      clear_load();
    elsif m != NUM_MSHRS then
      ld.state := L_WAIT_REFILL;
      ld.mshr := m;
      ld.expect := drained[ld.line];
    end;
  end;
end;

rule "load looks up"
  ld.state = L_LOOKUP & (runahead | !load_misses() | miss_can_act(ld.line))
==>
begin
  load_lookup();
end;

rule "runahead starts"
  ld.state = L_WAIT_REFILL & !runahead
==>
begin
  runahead := true;
  trigger := ld.mshr;
  clear_load();
end;

-- Page-table reads see drained data only

rule "walker looks up"
  walk.state = K_LOOKUP & (cached_in(walk.line, walk.set) | miss_can_act(walk.line))
==>
var m: mshr_ptr_t;
begin
  if cached_in(walk.line, walk.set) then
    assert cache[walk.set].value = drained[walk.line] "walker reads a stale value";
    clear_walk();
  else
    cover prefetch_pending(walk.line) "a walk joins a prefetch";
    m := demand_miss(walk.line, walk.set);
    walk.state := K_WAIT_REFILL;
    walk.mshr := m;
  end;
end;

-- Prefetch queue

rule "prefetch checks the tags"
  queue.valid & !queue.checked
==>
begin
  if cached_in(queue.line, queue.set) | mshr_for_line(queue.line) != NUM_MSHRS then
    clear_request();
  else
    queue.checked := true;
  end;
end;

-- Both counts are taken from the MSHR registers at the start of the cycle
function prefetch_may_allocate(): boolean;
begin
  return queue.valid & queue.checked
         & free_count() >= PREFETCH_FREE & prefetch_mshrs() < PREFETCH_CAP;
end;

procedure prefetch_allocate();
begin
  if mshr_for_line(queue.line) = NUM_MSHRS then
    allocate(idle_mshr(), queue.line, queue.set, true);
    assert free_count() >= PREFETCH_FREE - 1
      "a prefetch takes one of the last two free MSHRs";
  end;
  clear_request();
end;

rule "prefetch allocates"
  prefetch_may_allocate()
==>
begin
  prefetch_allocate();
end;

-- The prefetch port is served after the pipes in the same cycle
rule "load miss and prefetch allocate in one cycle"
  ld.state = L_LOOKUP & !runahead & load_misses() & miss_can_act(ld.line)
  & prefetch_may_allocate()
==>
begin
  load_lookup();
  if mshr_for_line(queue.line) != NUM_MSHRS then
    clear_request();
  elsif BUG_FREE_AT_CYCLE_START & free_count() > 0
        | free_count() >= PREFETCH_FREE then
    prefetch_allocate();
  end;
end;

rule "prefetch queue cleared"
  budget > 0 & queue.valid
==>
begin
  -- ENABLE off, SFENCE.VMA or a satp write
  budget := budget - 1;
  clear_request();
end;

-- Store drain

function drain_can_act(): boolean;
var m: mshr_ptr_t;
begin
  if cached_in(store.line, store.set) then return true; end;
  m := mshr_for_line(store.line);
  if m = NUM_MSHRS then return free_count() > 0; end;
  return !mshr[m].for_store | (mshr[m].prefetch & !BUG_JOIN_STAYS_PREFETCH);
end;

rule "store drains"
  store.valid & drain_can_act()
==>
var m: mshr_ptr_t;
begin
  if cached_in(store.line, store.set) then
    cache[store.set].value := store.value;
    cache[store.set].dirty := true;
    drained[store.line] := store.value;
    store.valid := false;
    undefine store.line;
    undefine store.set;
    undefine store.value;
  else
    -- waits until the line is allocated, then drains again
    cover prefetch_pending(store.line) "a drain joins a prefetch";
    m := demand_miss(store.line, store.set);
    if m != NUM_MSHRS then mshr[m].for_store := true; end;
  end;
end;

-- MSHR and bus

function response_ready(m: mshr_t): boolean;
begin
  return read_bus[m].r
         & (read_bus[m].fail | mshr[m].state != M_SENT
            | !(cache[mshr[m].set].valid & cache[mshr[m].set].dirty)
            | wb.state = W_IDLE);
end;

procedure take_response(m: mshr_t);
var l: line_t; s: set_t; silent: boolean;
begin
  if mshr[m].state != M_SENT then
    error "read response for an MSHR that sent no request";
  end;
  l := mshr[m].line;
  s := mshr[m].set;
  if read_bus[m].fail then
    silent := mshr[m].prefetch;
    cover silent "a prefetch error installs nothing";
    cover !silent & ld.state = L_WAIT_REFILL & ld.mshr = m & ld.line = l
          & native_mode "a refill error rolls back a native load";
    if !silent then
      if mshr[m].for_store & store.valid & store.line = l then
        -- dropped and reported with interrupt 16, as a write-allocate error
        -- always is
        cover mshr[m].for_store "a store error drops the store";
        store.valid := false;
        undefine store.line;
        undefine store.set;
        undefine store.value;
      end;
      if ld.state = L_WAIT_REFILL & ld.mshr = m then
        -- access fault in guest mode, rollback in native mode
        clear_load();
      end;
      if walk.state = K_WAIT_REFILL & walk.mshr = m then
        -- access fault of the access that needed the walk
        clear_walk();
      end;
    end;
  else
    if cached_in(l, s) then
      error "refill allocates a line that is already cached";
    end;
    for o: set_t do
      if o != s & cached_in(l, o) then error "one line cached in two sets"; end;
    end;
    if read_bus[m].value != drained[l] then
      error "refill returns stale memory";
    end;
    cover mshr[m].prefetch & cache[s].valid & cache[s].dirty "a prefetch fill evicts a dirty victim";
    if cache[s].valid & cache[s].dirty then send_writeback(s); end;
    cache[s].valid := true;
    cache[s].line := l;
    cache[s].value := read_bus[m].value;
    cache[s].dirty := false;
    cover queue.valid & queue.checked & queue.line = l & queue.set = s
          "a fill overtakes a checked prefetch of its line";
    if queue.valid & queue.line = l & !BUG_STALE_TAG_CHECK then
      queue.checked := false;
    end;
    if ld.state = L_WAIT_REFILL & ld.mshr = m then
      assert read_bus[m].value = ld.expect "missed load returns a stale value";
      clear_load();
    end;
    if walk.state = K_WAIT_REFILL & walk.mshr = m then
      clear_walk();
    end;
  end;
  if runahead & trigger = m then
    cover queue.valid | exists n: mshr_t do mshr[n].prefetch end
      "a prefetch outlives a runahead exit";
    cover read_bus[m].fail "runahead ends on a failed refill";
    leave_runahead();
  end;
  clear_mshr(m);
  read_bus[m].r := false;
  undefine read_bus[m].value;
  undefine read_bus[m].fail;
end;

ruleset m: mshr_t do
  -- copies in the other candidate sets leave before the read goes out
  rule "miss probes the other sets"
    mshr[m].state = M_PROBE & (!synonym_dirty(m) | wb.state = W_IDLE)
  ==>
  begin
    cover mshr[m].prefetch & synonym_dirty(m) "a prefetch evicts a dirty synonym";
    for o: set_t do
      if o != mshr[m].set & cached_in(mshr[m].line, o) then
        if cache[o].dirty then send_writeback(o); end;
        clear_frame(o);
      end;
    end;
    if writeback_busy(mshr[m].line) & !BUG_WB_CHECK_BEFORE_PROBE
       & !(mshr[m].prefetch & BUG_PREFETCH_IGNORES_WB) then
      mshr[m].state := M_WAIT_WB;
    else
      mshr[m].state := M_READ;
    end;
  end;

  rule "writeback response releases the refill"
    mshr[m].state = M_WAIT_WB & !writeback_busy(mshr[m].line)
  ==>
  begin
    cover mshr[m].prefetch "a prefetch waited for a writeback response";
    if BUG_WB_CHECK_BEFORE_PROBE then
      mshr[m].state := M_PROBE;
    else
      mshr[m].state := M_READ;
    end;
  end;

  rule "read request sent"
    mshr[m].state = M_READ & !read_bus[m].ar & !read_bus[m].r
  ==>
  begin
    read_bus[m].ar := true;
    read_bus[m].line := mshr[m].line;
    mshr[m].state := M_SENT;
  end;

  ruleset error_response: boolean do
    rule "memory answers a read"
      read_bus[m].ar
    ==>
    begin
      read_bus[m].ar := false;
      read_bus[m].r := true;
      read_bus[m].fail := error_response;
      if error_response then
        undefine read_bus[m].value;
      else
        read_bus[m].value := memory[read_bus[m].line];
      end;
      undefine read_bus[m].line;
    end;
  end;

  rule "read response arrives"
    response_ready(m)
  ==>
  begin
    take_response(m);
  end;

  -- The merge sees the MSHR as it was at the start of the cycle
  rule "load merges as a prefetch takes an error response"
    ld.state = L_LOOKUP & !runahead & load_misses()
    & mshr_for_line(ld.line) = m & mshr[m].state = M_SENT & mshr[m].prefetch
    & response_ready(m) & read_bus[m].fail
  ==>
  begin
    take_response(m);
    if BUG_MERGE_AT_ERROR_WAITS then
      ld.state := L_WAIT_REFILL;
      ld.mshr := m;
      ld.expect := drained[ld.line];
    end;
  end;
end;

rule "memory takes the writeback"
  write_bus
==>
begin
  memory[wb.line] := wb.value;
  write_bus := false;
  b_msg := true;
end;

rule "write response arrives"
  b_msg
==>
begin
  if wb.state != W_SENT then
    error "write response with no writeback outstanding";
  end;
  wb.state := W_IDLE;
  undefine wb.line;
  undefine wb.value;
  b_msg := false;
end;

rule "quiescent"
  budget = 0 & ld.state = L_NONE & walk.state = K_NONE & !runahead & !store.valid & !queue.valid
  & other_busy = 0 & wb.state = W_IDLE
  & forall m: mshr_t do mshr[m].state = M_IDLE end
==>
begin
end;

-- Properties

cover "a prefetch waits for three free MSHRs"
  queue.valid & queue.checked & prefetch_mshrs() < PREFETCH_CAP
  & free_count() < PREFETCH_FREE;

cover "a prefetch waits for the cap"
  queue.valid & queue.checked & prefetch_mshrs() = PREFETCH_CAP
  & free_count() >= PREFETCH_FREE;

invariant "one MSHR per line"
  forall a: mshr_t do forall b: mshr_t do
    (a != b & mshr[a].state != M_IDLE & mshr[b].state != M_IDLE)
      -> mshr[a].line != mshr[b].line
  end end;

invariant "a line is cached at most once"
  forall a: set_t do forall b: set_t do
    (a != b & cache[a].valid & cache[b].valid) -> cache[a].line != cache[b].line
  end end;

invariant "a cached line holds the drained value"
  forall s: set_t do
    cache[s].valid -> cache[s].value = drained[cache[s].line]
  end;

invariant "a clean line matches memory"
  forall s: set_t do
    (cache[s].valid & !cache[s].dirty & !writeback_busy(cache[s].line))
      -> cache[s].value = memory[cache[s].line]
  end;

invariant "prefetches hold at most the cap"
  prefetch_mshrs() <= PREFETCH_CAP;

invariant "a waiting load has an MSHR of its line"
  ld.state = L_WAIT_REFILL
    -> (mshr[ld.mshr].state != M_IDLE & mshr[ld.mshr].line = ld.line);

invariant "a waiting walk has an MSHR of its line"
  walk.state = K_WAIT_REFILL
    -> (mshr[walk.mshr].state != M_IDLE & mshr[walk.mshr].line = walk.line);

invariant "the runahead trigger is outstanding"
  runahead -> mshr[trigger].state != M_IDLE;
