-- Cycle-by-cycle model of the two load/store pipes from E2 to W in guest mode:
-- E2 pick by virtual address and array read, E3 physical check, store address
-- in E3 and data in E5, held stages, the store buffer drain by read-modify-write,
-- refills with eviction, writeback and synonym probe, over one array port, and
-- one prefetch request whose tag check borrows that port.

const
  SB_SIZE: 3;
  NUM_MSHRS: 2;
  NUM_VA: 2;            -- virtual lines, one per set
  NUM_PA: 2;
  NUM_VALUES: 4;        -- data values; stores take them in turn from 1
  OP_BUDGET: 5;
  PREFETCH_OP_BUDGET: 3;       -- operations of a run with a prefetch request

  BUG_E2_NO_REREAD: false;     -- a held E2 keeps array data across a write
  BUG_E3_PICK_ONLY: false;     -- E3 checks only the picked entry
  BUG_NO_SYNONYM_PROBE: false; -- a miss allocates without probing the other set
  BUG_FORWARD_EARLY: false;    -- forward before the store data is captured
  BUG_CHECK_SURVIVES_FILL: false;  -- a refill of its line after the compare cycle keeps the check
  BUG_CHECK_NEVER_CLEARED: false;  -- no refill of its line clears the check

type
  va_t: 0..NUM_VA-1;
  pa_t: 0..NUM_PA-1;
  value_t: 0..NUM_VALUES-1;
  sb_index_t: 0..SB_SIZE-1;
  sb_ptr_t: 0..SB_SIZE;          -- SB_SIZE means none
  sb_count_t: 0..SB_SIZE;
  mshr_t: 0..NUM_MSHRS-1;
  mshr_ptr_t: 0..NUM_MSHRS;
  pipe_t: 0..1;
  budget_t: 0..OP_BUDGET;
  op_t: enum { OP_NONE, OP_LOAD, OP_STORE };
  status_t: enum { S_E2, S_DONE, S_WAIT_DATA, S_WAIT_DRAIN, S_LOOKUP, S_WAIT_REFILL };
  sb_mask_t: array [sb_index_t] of boolean;

  slot_t: record
    op: op_t;
    va: va_t;
    value: value_t;         -- store data or load result
    status: status_t;
    pick: sb_ptr_t;         -- E2 pick, then E3 confirmed forward source
    fresh: boolean;         -- array data below was read after the last write
    array_valid: boolean;
    array_pa: pa_t;
    array_value: value_t;
    expect: value_t;        -- ghost: value in program order
    wait: sb_mask_t;        -- older stores it waits on
    mshr: mshr_ptr_t;
    sb: sb_ptr_t;           -- entry of a store
  end;

  stage_t: record
    valid: boolean;
    slot: array [pipe_t] of slot_t;
  end;

  sb_entry_t: record
    valid: boolean;
    pa: pa_t;
    va: va_t;
    data_valid: boolean;
    value: value_t;         -- data, zero until captured
    ghost: value_t;         -- the store's value in program order
    committed: boolean;
  end;

  set_t: record
    valid: boolean;
    pa: pa_t;
    value: value_t;
    dirty: boolean;
  end;

  mshr_state_t: enum { M_IDLE, M_EVICT_SYNONYM, M_READ, M_ARRIVED };
  mshr_entry_t: record
    state: mshr_state_t;
    pa: pa_t;
    va: va_t;
    value: value_t;
    prefetch: boolean;
  end;

  -- A request reads its set's tags in a cycle the port is idle, compares them
  -- in the next and may allocate from the one after
  request_state_t: enum { P_NONE, P_WAIT, P_COMPARE, P_CHECKED };
  request_t: record
    state: request_state_t;
    va: va_t;
    tag_valid: boolean;
    tag_pa: pa_t;
  end;

  engine_t: enum { G_IDLE, G_DRAIN_READ };

var
  e2: stage_t;
  e3: stage_t;
  e4: stage_t;
  e5: stage_t;
  wb: stage_t;                   -- the W stage
  sb: array [sb_index_t] of sb_entry_t;
  sb_head: sb_index_t;
  sb_count: sb_count_t;
  cache: array [va_t] of set_t;
  mshr: array [mshr_t] of mshr_entry_t;
  memory: array [pa_t] of value_t;
  drained: array [pa_t] of value_t;  -- ghost
  engine: engine_t;
  request: request_t;
  translate: array [va_t] of pa_t;   -- fixed per run; equal entries are synonyms
  next_value: value_t;
  budget: budget_t;
  requests: 0..1;

-- Helpers

procedure clear_slot(var s: slot_t);
begin
  s.op := OP_NONE;
  undefine s.va;
  undefine s.value;
  undefine s.status;
  undefine s.pick;
  undefine s.fresh;
  undefine s.array_valid;
  undefine s.array_pa;
  undefine s.array_value;
  undefine s.expect;
  undefine s.wait;
  undefine s.mshr;
  undefine s.sb;
end;

procedure clear_stage(var s: stage_t);
begin
  s.valid := false;
  for p: pipe_t do clear_slot(s.slot[p]); end;
end;

function sb_slot(k: sb_count_t): sb_index_t;
begin
  return (sb_head + k) % SB_SIZE;
end;

-- Youngest valid entry with this virtual line, or none
function pick_by_va(v: va_t): sb_ptr_t;
var found: sb_ptr_t;
begin
  found := SB_SIZE;
  for k: 0..SB_SIZE-1 do
    if k < sb_count then
      if sb[sb_slot(k)].va = v then found := sb_slot(k); end;
    end;
  end;
  return found;
end;

function expected_value(a: pa_t): value_t;
var v: value_t;
begin
  v := drained[a];
  for k: 0..SB_SIZE-1 do
    if k < sb_count then
      if sb[sb_slot(k)].pa = a then v := sb[sb_slot(k)].ghost; end;
    end;
  end;
  return v;
end;

function mshr_for(a: pa_t): mshr_ptr_t;
begin
  for m: mshr_t do
    if mshr[m].state != M_IDLE & mshr[m].pa = a then return m; end;
  end;
  return NUM_MSHRS;
end;

function free_mshr(): mshr_ptr_t;
begin
  for m: mshr_t do
    if mshr[m].state = M_IDLE then return m; end;
  end;
  return NUM_MSHRS;
end;

procedure allocate(m: mshr_t; v: va_t; is_prefetch: boolean);
var a: pa_t;
begin
  a := translate[v];
  mshr[m].pa := a;
  mshr[m].va := v;
  undefine mshr[m].value;
  mshr[m].prefetch := is_prefetch;
  mshr[m].state := M_READ;
  for o: va_t do
    if o != v & cache[o].valid & cache[o].pa = a & !BUG_NO_SYNONYM_PROBE then
      mshr[m].state := M_EVICT_SYNONYM;
    end;
  end;
end;

procedure clear_request();
begin
  request.state := P_NONE;
  undefine request.va;
  undefine request.tag_valid;
  undefine request.tag_pa;
end;

function lookup_waiting(): boolean;
begin
  for p: pipe_t do
    if e3.slot[p].op = OP_LOAD & e3.slot[p].status = S_LOOKUP
       | e4.slot[p].op = OP_LOAD & e4.slot[p].status = S_LOOKUP
       | e5.slot[p].op = OP_LOAD & e5.slot[p].status = S_LOOKUP
       | wb.slot[p].op = OP_LOAD & wb.slot[p].status = S_LOOKUP then
      return true;
    end;
  end;
  return false;
end;

-- Start or merge a line miss for virtual line v
function start_miss(v: va_t): mshr_ptr_t;
var m: mshr_ptr_t; a: pa_t;
begin
  a := translate[v];
  m := mshr_for(a);
  if m = NUM_MSHRS then
    m := free_mshr();
    if m != NUM_MSHRS then
      allocate(m, v, false);
    end;
  else
    mshr[m].prefetch := false;
  end;
  return m;
end;

-- Physical check of a load in E3 against every older entry
procedure load_e3(var s: slot_t);
var a: pa_t; youngest: sb_ptr_t; overlaps: 0..SB_SIZE; synonym: boolean; m: mshr_ptr_t;
begin
  a := translate[s.va];
  s.expect := expected_value(a);
  youngest := SB_SIZE;
  overlaps := 0;
  synonym := false;
  for i: sb_index_t do s.wait[i] := false; end;
  for k: 0..SB_SIZE-1 do
    if k < sb_count then
      if sb[sb_slot(k)].pa = a then
        youngest := sb_slot(k);
        overlaps := overlaps + 1;
        s.wait[sb_slot(k)] := true;
        if sb[sb_slot(k)].va != s.va then synonym := true; end;
      end;
    end;
  end;
  if BUG_E3_PICK_ONLY then
    synonym := false;
    if s.pick != SB_SIZE then
      youngest := s.pick;
      overlaps := 1;
    else
      youngest := SB_SIZE;
      overlaps := 0;
    end;
  end;

  -- older stores of the same virtual line may overlap too: the pick is the
  -- youngest of them
  if overlaps > 0 & youngest = s.pick & !synonym then
    -- forward, now or when the data arrives
    if sb[youngest].data_valid | BUG_FORWARD_EARLY then
      s.value := sb[youngest].value;
      s.status := S_DONE;
    else
      s.status := S_WAIT_DATA;
    end;
  elsif overlaps > 0 then
    s.status := S_WAIT_DRAIN;
  elsif s.array_valid & s.array_pa = a then
    s.value := s.array_value;
    s.status := S_DONE;
  else
    m := start_miss(s.va);
    s.mshr := m;
    if m = NUM_MSHRS then
      s.status := S_LOOKUP;
    else
      s.status := S_WAIT_REFILL;
    end;
  end;
  if s.status != S_WAIT_DATA then undefine s.pick; end;
  if s.status != S_WAIT_DRAIN then undefine s.wait; end;
  if s.status != S_WAIT_REFILL then undefine s.mshr; end;
  undefine s.fresh;
  undefine s.array_valid;
  undefine s.array_pa;
  undefine s.array_value;
end;

procedure check_load(var s: slot_t);
begin
  if s.op = OP_LOAD & s.status = S_DONE then
    assert s.value = s.expect "load returns a value out of program order";
  end;
end;

-- Pending loads, in any stage from E4 to W
procedure advance_pending(var s: slot_t; port_free: boolean);
var empty: boolean; m: mshr_ptr_t;
begin
  if s.op = OP_LOAD then
    switch s.status
    case S_WAIT_DATA:
      if sb[s.pick].data_valid then
        s.value := sb[s.pick].value;
        s.status := S_DONE;
        undefine s.pick;
      end;
    case S_WAIT_DRAIN:
      empty := true;
      for i: sb_index_t do if s.wait[i] then empty := false; end; end;
      if empty then
        s.status := S_LOOKUP;
        undefine s.wait;
      end;
    case S_LOOKUP:
      -- the retried lookup reads the tags through the fill engine's port
      if !port_free then
        -- wait for a free port
      elsif cache[s.va].valid & cache[s.va].pa = translate[s.va] then
        s.value := cache[s.va].value;
        s.status := S_DONE;
      else
        m := start_miss(s.va);
        if m != NUM_MSHRS then
          s.mshr := m;
          s.status := S_WAIT_REFILL;
        end;
      end;
    else
    end;
    check_load(s);
  end;
end;

procedure refill_done(var s: slot_t; m: mshr_t);
begin
  if s.op = OP_LOAD & s.status = S_WAIT_REFILL then
    if s.mshr = m then
      s.value := mshr[m].value;
      s.status := S_DONE;
      undefine s.mshr;
      check_load(s);
    end;
  end;
end;

procedure drain_done(var s: slot_t; i: sb_index_t);
begin
  if s.op = OP_LOAD & s.status = S_WAIT_DRAIN then
    s.wait[i] := false;
  end;
end;

function slot_incomplete(s: slot_t): boolean;
begin
  return s.op = OP_LOAD & s.status != S_DONE;
end;

-- A run either has the synonym mapping or two distinct lines, and either has
-- the full budget or a shorter one with one prefetch request
ruleset synonyms: boolean; prefetching: boolean do
startstate
begin
  clear_stage(e2);
  clear_stage(e3);
  clear_stage(e4);
  clear_stage(e5);
  clear_stage(wb);
  for i: sb_index_t do
    sb[i].valid := false;
    undefine sb[i].pa;
    undefine sb[i].va;
    undefine sb[i].data_valid;
    undefine sb[i].value;
    undefine sb[i].ghost;
    undefine sb[i].committed;
  end;
  sb_head := 0;
  sb_count := 0;
  for v: va_t do
    cache[v].valid := false;
    undefine cache[v].pa;
    undefine cache[v].value;
    cache[v].dirty := false;
  end;
  for m: mshr_t do
    mshr[m].state := M_IDLE;
    undefine mshr[m].pa;
    undefine mshr[m].va;
    undefine mshr[m].value;
    mshr[m].prefetch := false;
  end;
  clear_request();
  for a: pa_t do
    memory[a] := 0;
    drained[a] := 0;
  end;
  engine := G_IDLE;
  translate[0] := 0;
  translate[1] := (synonyms ? 0 : 1);
  next_value := 1;
  if prefetching then
    budget := PREFETCH_OP_BUDGET;
    requests := 1;
  else
    budget := OP_BUDGET;
    requests := 0;
  end;
end;
end;


-- One clock cycle. The parameters are the inputs of the cycle: the bundle that
-- enters E2, whether the store data operand of E5 is late, and whether memory
-- answers the oldest outstanding read. Every decision reads the state at the
-- start of the cycle, as registers would; array and buffer writes land at its end.
ruleset op0: op_t; va0: va_t; op1: op_t; va1: va_t; data_late: boolean;
        answer: boolean; ask: 0..NUM_VA; passed: boolean do
rule "cycle"
  -- guest pairing: never a store followed by a load
  !(op0 = OP_STORE & op1 = OP_LOAD)
  & !(op0 = OP_NONE & op1 != OP_NONE)
  & (op0 = OP_NONE | budget >= (op1 = OP_NONE ? 1 : 2))
  & (ask = NUM_VA | request.state = P_NONE & requests > 0)
  & (!passed | request.state = P_CHECKED)
  & !(data_late & !e5.valid)
  & !(answer & !exists m: mshr_t do mshr[m].state = M_READ end)
==>
var
  hold_w, hold_e5, hold_e4, hold_e3, hold_e2: boolean;
  port_busy: boolean;
  action: enum { A_NONE, A_DRAIN_READ, A_DRAIN_WRITE, A_REFILL, A_SYNONYM, A_DRAIN_MISS };
  refill: mshr_ptr_t;
  synonym: mshr_ptr_t;
  m: mshr_ptr_t;
  i: sb_index_t;
  victim: va_t;
  incoming: stage_t;
  written: array [va_t] of boolean;
  compare_now: boolean;
  offered: boolean;
  port_lookup: boolean;
  filled: boolean;
  filled_pa: pa_t;
begin
  compare_now := request.state = P_COMPARE;
  -- the queue offers one checked place a cycle, so this one may be passed over
  offered := request.state = P_CHECKED & !passed;
  port_lookup := lookup_waiting();
  filled := false;

  -- Stalls of this cycle
  hold_w := wb.valid & (slot_incomplete(wb.slot[0]) | slot_incomplete(wb.slot[1]));
  hold_e5 := hold_w | (e5.valid & data_late);
  hold_e4 := hold_e5;
  hold_e3 := hold_e4;
  hold_e2 := hold_e3;
  if e2.valid then
    for p: pipe_t do
      -- a store never uses the array read
      if e2.slot[p].op = OP_LOAD & !e2.slot[p].fresh then hold_e2 := true; end;
    end;
  end;

  -- Fill engine choice: drain write, refill write, synonym eviction, drain read
  refill := NUM_MSHRS;
  synonym := NUM_MSHRS;
  for n: mshr_t do
    if mshr[n].state = M_ARRIVED & refill = NUM_MSHRS then refill := n; end;
    if mshr[n].state = M_EVICT_SYNONYM & synonym = NUM_MSHRS then synonym := n; end;
  end;
  action := A_NONE;
  if engine = G_DRAIN_READ then
    action := A_DRAIN_WRITE;
  elsif refill != NUM_MSHRS then
    action := A_REFILL;
  elsif synonym != NUM_MSHRS then
    action := A_SYNONYM;
  elsif sb_count > 0 then
    if sb[sb_head].committed & sb[sb_head].data_valid then
      if cache[sb[sb_head].va].valid & cache[sb[sb_head].va].pa = sb[sb_head].pa then
        action := A_DRAIN_READ;
      else
        action := A_DRAIN_MISS;
      end;
    end;
  end;
  port_busy := action != A_NONE & action != A_DRAIN_MISS;

  -- An op in E2 cannot leave with data read before a write to its set
  for v: va_t do written[v] := false; end;
  switch action
  case A_DRAIN_WRITE:
    written[sb[sb_head].va] := true;
  case A_REFILL:
    written[mshr[refill].va] := true;
  case A_SYNONYM:
    for o: va_t do
      if o != mshr[synonym].va & cache[o].valid & cache[o].pa = mshr[synonym].pa then
        written[o] := true;
      end;
    end;
  else
  end;
  if e2.valid & !BUG_E2_NO_REREAD then
    for p: pipe_t do
      if e2.slot[p].op != OP_NONE then
        if written[e2.slot[p].va] then hold_e2 := true; end;
      end;
    end;
  end;

  -- Pending loads in E3 to W
  for p: pipe_t do
    if e3.slot[p].op = OP_LOAD & e3.slot[p].status != S_E2 then
      advance_pending(e3.slot[p], !port_busy);
    end;
    advance_pending(e4.slot[p], !port_busy);
    advance_pending(e5.slot[p], !port_busy);
    advance_pending(wb.slot[p], !port_busy);
  end;

  -- E3: stores take entries in slot order, loads are checked in their first cycle
  if e3.valid then
    for p: pipe_t do
      if e3.slot[p].op = OP_LOAD & e3.slot[p].status = S_E2 then
        load_e3(e3.slot[p]);
        check_load(e3.slot[p]);
      end;
      if e3.slot[p].op = OP_STORE & e3.slot[p].sb = SB_SIZE then
        if sb_count < SB_SIZE then
          i := sb_slot(sb_count);
          sb[i].valid := true;
          sb[i].pa := translate[e3.slot[p].va];
          sb[i].va := e3.slot[p].va;
          sb[i].data_valid := false;
          sb[i].value := 0;
          sb[i].ghost := e3.slot[p].value;
          sb[i].committed := false;
          sb_count := sb_count + 1;
          e3.slot[p].sb := i;
        else
          hold_e3 := true;
          hold_e2 := true;
        end;
      end;
    end;
  end;

  -- E2 picks by virtual address, seeing this cycle's E3 writes
  if e2.valid then
    for p: pipe_t do
      if e2.slot[p].op = OP_LOAD then
        e2.slot[p].pick := pick_by_va(e2.slot[p].va);
      end;
    end;
  end;

  -- Prefetch compare of the tags read last cycle
  if compare_now then
    if request.tag_valid & request.tag_pa = translate[request.va] then
      clear_request();
    else
      request.state := P_CHECKED;
      undefine request.tag_valid;
      undefine request.tag_pa;
    end;
  end;

  -- Fill engine acts
  switch action
  case A_DRAIN_READ:
    engine := G_DRAIN_READ;
  case A_DRAIN_WRITE:
    i := sb_head;
    cache[sb[i].va].value := sb[i].value;
    cache[sb[i].va].dirty := true;
    drained[sb[i].pa] := sb[i].value;
    sb[i].valid := false;
    undefine sb[i].pa;
    undefine sb[i].va;
    undefine sb[i].data_valid;
    undefine sb[i].value;
    undefine sb[i].ghost;
    undefine sb[i].committed;
    sb_head := (sb_head + 1) % SB_SIZE;
    sb_count := sb_count - 1;
    engine := G_IDLE;
    for p: pipe_t do
      drain_done(e3.slot[p], i);
      drain_done(e4.slot[p], i);
      drain_done(e5.slot[p], i);
      drain_done(wb.slot[p], i);
    end;
  case A_REFILL:
    victim := mshr[refill].va;
    if cache[victim].valid & cache[victim].pa = mshr[refill].pa then
      error "refill allocates a line that is already cached";
    end;
    for o: va_t do
      if o != victim & cache[o].valid & cache[o].pa = mshr[refill].pa then
        error "one line cached in two sets";
      end;
    end;
    if cache[victim].valid & cache[victim].dirty then
      memory[cache[victim].pa] := cache[victim].value;
    end;
    cache[victim].valid := true;
    cache[victim].pa := mshr[refill].pa;
    cache[victim].value := mshr[refill].value;
    cache[victim].dirty := false;
    for p: pipe_t do
      refill_done(e3.slot[p], refill);
      refill_done(e4.slot[p], refill);
      refill_done(e5.slot[p], refill);
      refill_done(wb.slot[p], refill);
    end;
    filled := true;
    filled_pa := mshr[refill].pa;
    if request.state = P_CHECKED & translate[request.va] = filled_pa
       & !BUG_CHECK_NEVER_CLEARED & (compare_now | !BUG_CHECK_SURVIVES_FILL) then
      request.state := P_WAIT;
    end;
    mshr[refill].state := M_IDLE;
    mshr[refill].prefetch := false;
    undefine mshr[refill].pa;
    undefine mshr[refill].va;
    undefine mshr[refill].value;
  case A_SYNONYM:
    for o: va_t do
      if o != mshr[synonym].va & cache[o].valid & cache[o].pa = mshr[synonym].pa then
        if cache[o].dirty then memory[cache[o].pa] := cache[o].value; end;
        cache[o].valid := false;
        undefine cache[o].pa;
        undefine cache[o].value;
        cache[o].dirty := false;
      end;
    end;
    mshr[synonym].state := M_READ;
  case A_DRAIN_MISS:
    m := start_miss(sb[sb_head].va);
  else
  end;

  -- The prefetch port comes after the pipes and the fill engine, and an MSHR
  -- whose refill completes this cycle still counts as a match
  if offered then
    if mshr_for(translate[request.va]) != NUM_MSHRS
       | filled & filled_pa = translate[request.va] then
      clear_request();
    elsif request.state = P_CHECKED & free_mshr() != NUM_MSHRS then
      allocate(free_mshr(), request.va, true);
      clear_request();
    end;
  end;

  -- Memory answers one read
  if answer then
    m := NUM_MSHRS;
    for n: mshr_t do
      if mshr[n].state = M_READ & m = NUM_MSHRS then m := n; end;
    end;
    mshr[m].value := memory[mshr[m].pa];
    mshr[m].state := M_ARRIVED;
  end;

  -- W retires and commits its stores
  if wb.valid & !hold_w then
    for p: pipe_t do
      if wb.slot[p].op = OP_STORE then
        sb[wb.slot[p].sb].committed := true;
      end;
    end;
    clear_stage(wb);
  end;

  -- E5 captures store data
  if e5.valid & !data_late then
    for p: pipe_t do
      if e5.slot[p].op = OP_STORE then
        sb[e5.slot[p].sb].data_valid := true;
        sb[e5.slot[p].sb].value := sb[e5.slot[p].sb].ghost;
      end;
    end;
  end;

  -- Stage movement
  if !hold_w then
    wb := e5;
    if hold_e5 then clear_stage(wb); end;
  end;
  if !hold_e5 then
    e5 := e4;
    if hold_e4 then clear_stage(e5); end;
  end;
  if !hold_e4 then
    e4 := e3;
    if hold_e3 then clear_stage(e4); end;
  end;
  if !hold_e3 then
    e3 := e2;
    if hold_e2 then clear_stage(e3); end;
  end;
  if !hold_e2 then
    clear_stage(incoming);
    if op0 != OP_NONE then
      incoming.valid := true;
      budget := budget - (op1 = OP_NONE ? 1 : 2);
    end;
    for p: pipe_t do
      if (p = 0 & op0 != OP_NONE) | (p = 1 & op1 != OP_NONE) then
        incoming.slot[p].op := (p = 0 ? op0 : op1);
        incoming.slot[p].va := (p = 0 ? va0 : va1);
        incoming.slot[p].status := S_E2;
        incoming.slot[p].fresh := false;
        if incoming.slot[p].op = OP_STORE then
          incoming.slot[p].value := next_value;
          next_value := next_value % (NUM_VALUES - 1) + 1;
          incoming.slot[p].sb := SB_SIZE;
        end;
      end;
    end;
    e2 := incoming;
  end;

  -- Array read for the op in E2 next cycle: it happens only when the port is
  -- free; a write makes earlier read data stale
  if e2.valid then
    for p: pipe_t do
      if e2.slot[p].op != OP_NONE then
        if !port_busy then
          e2.slot[p].fresh := true;
          e2.slot[p].array_valid := cache[e2.slot[p].va].valid;
          if cache[e2.slot[p].va].valid then
            e2.slot[p].array_pa := cache[e2.slot[p].va].pa;
            e2.slot[p].array_value := cache[e2.slot[p].va].value;
          else
            undefine e2.slot[p].array_pa;
            undefine e2.slot[p].array_value;
          end;
        elsif !(BUG_E2_NO_REREAD & hold_e2) then
          e2.slot[p].fresh := false;
        end;
      end;
    end;
  end;

  -- The prefetch reads its tags when neither the engine, a retried lookup
  -- nor an access in E2 uses the port
  if request.state = P_WAIT & !port_busy & !port_lookup & !e2.valid then
    request.state := P_COMPARE;
    request.tag_valid := cache[request.va].valid;
    if cache[request.va].valid then
      request.tag_pa := cache[request.va].pa;
    else
      undefine request.tag_pa;
    end;
  end;
  if ask != NUM_VA then
    requests := requests - 1;
    request.state := P_WAIT;
    request.va := ask;
  end;
end;
end;

rule "quiescent"
  budget = 0 & !e2.valid & !e3.valid & !e4.valid & !e5.valid & !wb.valid
  & sb_count = 0 & forall m: mshr_t do mshr[m].state = M_IDLE end
  & request.state = P_NONE
==>
begin
end;

invariant "store buffer count matches valid entries"
  forall i: sb_index_t do
    sb[i].valid = ((i + SB_SIZE - sb_head) % SB_SIZE < sb_count)
  end;

invariant "one MSHR per line"
  forall a: mshr_t do forall b: mshr_t do
    (a != b & mshr[a].state != M_IDLE & mshr[b].state != M_IDLE)
      -> mshr[a].pa != mshr[b].pa
  end end;

invariant "drain only committed entries in order"
  engine = G_DRAIN_READ -> (sb[sb_head].committed & sb[sb_head].data_valid);

invariant "a cached line holds the drained value"
  forall v: va_t do
    cache[v].valid -> cache[v].value = drained[cache[v].pa]
  end;
