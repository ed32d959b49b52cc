-- Memory ordering of the data side at message level: gated store buffer with
-- regions, commit, rollback, drain and forwarding, protected table, runahead store
-- cache, MSHRs, writeback buffer, walker reads and the AXI channels behind them.
-- A message that arrives in a state that does not expect it is an error.

const
  SB_SIZE: 2;          -- store buffer entries
  NUM_LINES: 2;        -- physical lines, both mapping to the one cache frame
  NUM_MSHRS: 2;
  NUM_REGIONS: 3;      -- region numbers wrap modulo this
  OP_BUDGET: 3;        -- memory operations issued per run

  -- Each switch re-creates one fault of an earlier plan; all false is the design.
  BUG_REFILL_BEFORE_B: false;     -- refill may read while its writeback has no B
  BUG_WALKER_OWN_REFILL: false;   -- walker misses bypass the MSHRs
  BUG_STORE_ERROR_BLOCKS: false;  -- store refill error keeps the store
  BUG_COMMIT_ALL_REGIONS: false;  -- commit ignores the region number
  BUG_RUNAHEAD_INTO_SB: false;    -- runahead stores enter the store buffer

type
  line_t: 0..NUM_LINES-1;
  byte_t: 0..1;
  region_t: 0..NUM_REGIONS-1;
  sb_index_t: 0..SB_SIZE-1;
  sb_count_t: 0..SB_SIZE;
  mshr_t: 0..NUM_MSHRS-1;
  budget_t: 0..OP_BUDGET;
  data_t: array [byte_t] of 0..1;
  mask_t: array [byte_t] of boolean;

  sb_entry_t: record
    line: line_t;
    mask: mask_t;
    data: data_t;
    region: region_t;
    committed: boolean;
    may_commit: boolean; -- ghost: its region's commit point has passed
    runahead: boolean;   -- ghost: written while in runahead
  end;

  mshr_state_t: enum { M_IDLE, M_WAIT_WB, M_READ, M_SENT };
  mshr_entry_t: record
    state: mshr_state_t;
    line: line_t;
    for_load: boolean;
    for_store: boolean;
    for_walker: boolean;
  end;

  -- read channel of one ID: the request and its response
  read_msg_t: record
    ar: boolean;
    line: line_t;
    r: boolean;
    data: data_t;
    fail: boolean;
  end;

  wb_state_t: enum { W_IDLE, W_SENT };
  wb_entry_t: record
    state: wb_state_t;
    line: line_t;
    data: data_t;
  end;

  frame_t: record
    valid: boolean;
    line: line_t;
    data: data_t;
    dirty: boolean;
  end;

  load_state_t: enum { L_NONE, L_ISSUE, L_WAIT_DRAIN, L_WAIT_REFILL };
  load_t: record
    state: load_state_t;
    line: line_t;
    expect: data_t;
    mshr: mshr_t;
    runahead: boolean;
    older: sb_count_t;      -- store buffer entries older than the load
    region: region_t;
  end;

  walk_state_t: enum { K_NONE, K_ISSUE, K_WAIT_REFILL };
  walk_t: record
    state: walk_state_t;
    line: line_t;
    mshr: mshr_t;
  end;

  rsc_entry_t: record
    valid: mask_t;
    data: data_t;
  end;

  alias_entry_t: record
    valid: boolean;
    line: line_t;
    region: region_t;
  end;

var
  sb: array [sb_index_t] of sb_entry_t;
  sb_count: sb_count_t;
  frame: frame_t;
  mshr: array [mshr_t] of mshr_entry_t;
  wb: wb_entry_t;
  read_bus: array [mshr_t] of read_msg_t;
  write_bus: boolean;                    -- AW and W of the writeback in flight
  b_msg: boolean;
  memory: array [line_t] of data_t;
  drained: array [line_t] of data_t;     -- ghost: value of the last drained stores
  ld: load_t;
  walk: walk_t;
  rsc: array [line_t] of rsc_entry_t;
  protected: alias_entry_t;
  issue_region: region_t;
  oldest_region: region_t;               -- region of the oldest uncommitted bundle
  native_mode: boolean;
  runahead: boolean;
  trigger: mshr_t;
  bus_error: boolean;
  budget: budget_t;

-- Helpers

-- Value a load must return: own older stores over the drained state
function expected_value(l: line_t; count: sb_count_t): data_t;
var v: data_t;
begin
  v := drained[l];
  for i: sb_index_t do
    if i < count & sb[i].line = l then
      for b: byte_t do
        if sb[i].mask[b] then v[b] := sb[i].data[b]; end;
      end;
    end;
  end;
  return v;
end;

function mshr_for_line(l: line_t): 0..NUM_MSHRS;
begin
  for m: mshr_t do
    if mshr[m].state != M_IDLE & mshr[m].line = l then return m; end;
  end;
  return NUM_MSHRS;
end;

function free_mshr(): 0..NUM_MSHRS;
begin
  for m: mshr_t do
    if mshr[m].state = M_IDLE then return m; end;
  end;
  return NUM_MSHRS;
end;

function writeback_busy(l: line_t): boolean;
begin
  return wb.state != W_IDLE & wb.line = l;
end;

procedure clear_mshr(m: mshr_t);
begin
  mshr[m].state := M_IDLE;
  undefine mshr[m].line;
  mshr[m].for_load := false;
  mshr[m].for_store := false;
  mshr[m].for_walker := false;
end;

procedure clear_load();
begin
  ld.state := L_NONE;
  undefine ld.line;
  undefine ld.expect;
  undefine ld.mshr;
  undefine ld.older;
  undefine ld.region;
  ld.runahead := false;
end;

procedure sb_pop();
begin
  for i: sb_index_t do
    if i + 1 < sb_count then sb[i] := sb[i + 1]; end;
  end;
  sb_count := sb_count - 1;
  undefine sb[sb_count];
  if ld.state != L_NONE then
    if ld.older > 0 then ld.older := ld.older - 1; end;
  end;
end;

-- Start or merge a line miss; returns the MSHR or NUM_MSHRS when none is free
function start_miss(l: line_t): 0..NUM_MSHRS;
var m: 0..NUM_MSHRS;
begin
  m := mshr_for_line(l);
  if m = NUM_MSHRS then
    m := free_mshr();
    if m != NUM_MSHRS then
      mshr[m].line := l;
      if writeback_busy(l) & !BUG_REFILL_BEFORE_B then
        mshr[m].state := M_WAIT_WB;
      else
        mshr[m].state := M_READ;
      end;
    end;
  end;
  return m;
end;

procedure rollback();
var keep: sb_count_t;
begin
  -- gated entries are always the youngest, so they form the tail
  keep := 0;
  for i: sb_index_t do
    if i < sb_count & sb[i].committed then keep := i + 1; end;
  end;
  for i: sb_index_t do
    if i >= keep then undefine sb[i]; end;
  end;
  sb_count := keep;
  protected.valid := false;
  undefine protected.line;
  undefine protected.region;
  if ld.state != L_NONE & !ld.runahead then
    clear_load();
  end;
  oldest_region := issue_region;
end;

procedure leave_runahead();
begin
  runahead := false;
  undefine trigger;
  for l: line_t do
    rsc[l].valid[0] := false;
    rsc[l].valid[1] := false;
    undefine rsc[l].data;
  end;
  -- the exit flushes the pipeline, runahead loads included
  clear_load();
  rollback();
end;

startstate
begin
  for i: sb_index_t do undefine sb[i]; end;
  sb_count := 0;
  frame.valid := false;
  undefine frame.line;
  undefine frame.data;
  frame.dirty := false;
  for m: mshr_t do
    clear_mshr(m);
    read_bus[m].ar := false;
    undefine read_bus[m].line;
    read_bus[m].r := false;
    undefine read_bus[m].data;
    undefine read_bus[m].fail;
  end;
  wb.state := W_IDLE;
  undefine wb.line;
  undefine wb.data;
  write_bus := false;
  b_msg := false;
  for l: line_t do
    memory[l][0] := 0;
    memory[l][1] := 0;
    drained[l] := memory[l];
    rsc[l].valid[0] := false;
    rsc[l].valid[1] := false;
    undefine rsc[l].data;
  end;
  clear_load();
  walk.state := K_NONE;
  undefine walk.line;
  undefine walk.mshr;
  protected.valid := false;
  undefine protected.line;
  undefine protected.region;
  issue_region := 0;
  oldest_region := 0;
  native_mode := false;
  runahead := false;
  undefine trigger;
  bus_error := false;
  budget := OP_BUDGET;
end;

-- Issue side

ruleset l: line_t; m0: boolean; m1: boolean; d0: byte_t; d1: byte_t do
  rule "store issues"
    budget > 0 & (m0 | m1)
    & (runahead & !BUG_RUNAHEAD_INTO_SB | sb_count < SB_SIZE)
    & (native_mode | runahead | (issue_region + 1) % NUM_REGIONS != oldest_region)
  ==>
  var guest_bundle_ends: boolean;
  begin
    budget := budget - 1;
    guest_bundle_ends := !native_mode & !runahead;
    if runahead & !BUG_RUNAHEAD_INTO_SB then
      if m0 then rsc[l].valid[0] := true; rsc[l].data[0] := d0; end;
      if m1 then rsc[l].valid[1] := true; rsc[l].data[1] := d1; end;
    else
      sb[sb_count].line := l;
      sb[sb_count].mask[0] := m0;
      sb[sb_count].mask[1] := m1;
      sb[sb_count].data[0] := d0;
      sb[sb_count].data[1] := d1;
      if !m0 then undefine sb[sb_count].data[0]; end;
      if !m1 then undefine sb[sb_count].data[1]; end;
      sb[sb_count].region := issue_region;
      sb[sb_count].committed := false;
      sb[sb_count].may_commit := false;
      sb[sb_count].runahead := runahead;
      sb_count := sb_count + 1;
      -- every native_mode store checks the protected table
      if native_mode & protected.valid & protected.line = l then
        rollback();
      end;
    end;
    -- in guest mode every bundle is a commit point
    if guest_bundle_ends then
      issue_region := (issue_region + 1) % NUM_REGIONS;
    end;
  end;
end;

ruleset l: line_t; protect: boolean do
  rule "load issues"
    budget > 0 & ld.state = L_NONE & (native_mode | !protect)
    & (native_mode | runahead | (issue_region + 1) % NUM_REGIONS != oldest_region)
  ==>
  begin
    budget := budget - 1;
    ld.state := L_ISSUE;
    ld.line := l;
    ld.runahead := runahead;
    ld.older := sb_count;
    ld.region := issue_region;
    if runahead then
      undefine ld.expect;
    else
      ld.expect := expected_value(l, sb_count);
    end;
    if protect & !runahead then
      protected.valid := true;
      protected.line := l;
      protected.region := issue_region;
    end;
    if !native_mode & !runahead then
      issue_region := (issue_region + 1) % NUM_REGIONS;
    end;
  end;
end;

rule "commit point passes"
  !runahead & oldest_region != issue_region
  & (ld.state = L_NONE | ld.runahead | ld.region != oldest_region)
==>
begin
  for i: sb_index_t do
    if i < sb_count & !sb[i].committed & sb[i].region = oldest_region then
      sb[i].may_commit := true;
    end;
  end;
  for i: sb_index_t do
    if i < sb_count & !sb[i].committed
       & (sb[i].region = oldest_region | BUG_COMMIT_ALL_REGIONS) then
      sb[i].committed := true;
    end;
  end;
  if protected.valid & protected.region = oldest_region then
    protected.valid := false;
    undefine protected.line;
    undefine protected.region;
  end;
  oldest_region := (oldest_region + 1) % NUM_REGIONS;
end;

rule "commit bundle issues"
  native_mode & !runahead & (issue_region + 1) % NUM_REGIONS != oldest_region
==>
begin
  issue_region := (issue_region + 1) % NUM_REGIONS;
end;

rule "mode changes"
  !runahead & ld.state = L_NONE & oldest_region = issue_region
  & forall i: sb_index_t do i < sb_count -> sb[i].committed end
==>
begin
  native_mode := !native_mode;
end;

rule "interrupt rolls back"
  native_mode & !runahead
==>
begin
  rollback();
end;

-- Load handling

rule "load looks up"
  ld.state = L_ISSUE
==>
var n: 0..SB_SIZE; pick: sb_index_t; m: 0..NUM_MSHRS; v: data_t;
begin
  n := 0;
  for i: sb_index_t do
    if i < ld.older & sb[i].line = ld.line then n := n + 1; pick := i; end;
  end;
  if ld.runahead then
    -- runahead: store buffer and store cache over the array, or invalid
    if n = 0 & !(frame.valid & frame.line = ld.line) then
      m := start_miss(ld.line);
      if m != NUM_MSHRS then mshr[m].for_load := true; end;
    end;
    clear_load();
  elsif n = 1 & sb[pick].mask[0] & sb[pick].mask[1] then
    assert sb[pick].data[0] = ld.expect[0] & sb[pick].data[1] = ld.expect[1]
      "forwarded data differs from program order";
    clear_load();
  elsif n > 0 & native_mode then
    rollback();
  elsif n > 0 then
    ld.state := L_WAIT_DRAIN;
  elsif frame.valid & frame.line = ld.line then
    v := frame.data;
    assert v[0] = ld.expect[0] & v[1] = ld.expect[1] "hit data is stale";
    clear_load();
  else
    m := start_miss(ld.line);
    if m != NUM_MSHRS then
      mshr[m].for_load := true;
      ld.mshr := m;
      ld.state := L_WAIT_REFILL;
    end;
  end;
end;

rule "load stops waiting for drain"
  ld.state = L_WAIT_DRAIN
  & forall i: sb_index_t do !(i < ld.older & sb[i].line = ld.line) end
==>
begin
  ld.state := L_ISSUE;
end;

rule "runahead starts"
  ld.state = L_WAIT_REFILL & !runahead & !native_mode
==>
begin
  runahead := true;
  trigger := ld.mshr;
  clear_load();
end;

-- Walker reads see drained data only

ruleset l: line_t do
  rule "walker reads"
    walk.state = K_NONE & budget > 0
  ==>
  begin
    budget := budget - 1;
    walk.state := K_ISSUE;
    walk.line := l;
  end;
end;

rule "walker looks up"
  walk.state = K_ISSUE
==>
var m: 0..NUM_MSHRS;
begin
  if frame.valid & frame.line = walk.line then
    assert frame.data[0] = drained[walk.line][0]
         & frame.data[1] = drained[walk.line][1] "walker reads stale data";
    walk.state := K_NONE;
    undefine walk.line;
  elsif BUG_WALKER_OWN_REFILL then
    -- the earlier plan: its own bus read, allocating when it returns
    if mshr_for_line(walk.line) != NUM_MSHRS then
      error "walker and an MSHR fetch the same line";
    end;
    m := free_mshr();
    if m != NUM_MSHRS then
      mshr[m].line := walk.line;
      mshr[m].state := M_READ;
      mshr[m].for_walker := true;
      walk.mshr := m;
      walk.state := K_WAIT_REFILL;
    end;
  else
    m := start_miss(walk.line);
    if m != NUM_MSHRS then
      mshr[m].for_walker := true;
      walk.mshr := m;
      walk.state := K_WAIT_REFILL;
    end;
  end;
end;

-- Store buffer drain

rule "store drains"
  sb_count > 0 & sb[0].committed
==>
var m: 0..NUM_MSHRS;
begin
  assert !sb[0].runahead "runahead store reaches the drain";
  assert sb[0].may_commit "store of an uncommitted region drains";
  if frame.valid & frame.line = sb[0].line then
    for b: byte_t do
      if sb[0].mask[b] then
        frame.data[b] := sb[0].data[b];
        drained[sb[0].line][b] := sb[0].data[b];
      end;
    end;
    frame.dirty := true;
    sb_pop();
  else
    m := start_miss(sb[0].line);
    if m != NUM_MSHRS then mshr[m].for_store := true; end;
  end;
end;

rule "clean line"
  frame.valid & frame.dirty & wb.state = W_IDLE
==>
begin
  wb.state := W_SENT;
  wb.line := frame.line;
  wb.data := frame.data;
  write_bus := true;
  frame.dirty := false;
end;

-- Bus side

ruleset m: mshr_t do
  rule "writeback response releases the refill"
    mshr[m].state = M_WAIT_WB & !writeback_busy(mshr[m].line)
  ==>
  begin
    mshr[m].state := M_READ;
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
        undefine read_bus[m].data;
      else
        read_bus[m].data := memory[read_bus[m].line];
      end;
      undefine read_bus[m].line;
    end;
  end;

  rule "read response arrives"
    read_bus[m].r
    & (read_bus[m].fail | !frame.valid | !frame.dirty | wb.state = W_IDLE)
  ==>
  var l: line_t;
  begin
    switch mshr[m].state
    case M_SENT:
      l := mshr[m].line;
      if read_bus[m].fail then
        if mshr[m].for_store & sb_count > 0 & sb[0].line = l then
          if BUG_STORE_ERROR_BLOCKS then
            -- the store keeps its entry and asks again
            error "store refill error blocks the store buffer";
          end;
          -- the store is dropped and reported like a writeback error
          sb_pop();
          bus_error := true;
          -- the lost store no longer counts for a younger load
          if ld.state != L_NONE & !ld.runahead & ld.line = l then
            ld.expect := expected_value(l, ld.older);
          end;
        end;
        if ld.state = L_WAIT_REFILL & ld.mshr = m then
          -- precise access fault on the load
          clear_load();
        end;
        if walk.state = K_WAIT_REFILL & walk.mshr = m then
          walk.state := K_NONE;
          undefine walk.line;
          undefine walk.mshr;
        end;
      else
        if frame.valid & frame.line = l then
          error "two refills allocate one line";
        end;
        if frame.valid & frame.dirty then
          wb.state := W_SENT;
          wb.line := frame.line;
          wb.data := frame.data;
          write_bus := true;
        end;
        frame.valid := true;
        frame.line := l;
        frame.data := read_bus[m].data;
        frame.dirty := false;
        if frame.data[0] != drained[l][0] | frame.data[1] != drained[l][1] then
          error "refill returns stale memory";
        end;
        if ld.state = L_WAIT_REFILL & ld.mshr = m then
          assert frame.data[0] = ld.expect[0] & frame.data[1] = ld.expect[1]
            "missed load returns wrong data";
          clear_load();
        end;
        if walk.state = K_WAIT_REFILL & walk.mshr = m then
          walk.state := K_NONE;
          undefine walk.line;
          undefine walk.mshr;
        end;
      end;
      if runahead & trigger = m then
        leave_runahead();
      end;
      clear_mshr(m);
    else
      error "read response for an MSHR that sent no request";
    end;
    read_bus[m].r := false;
    undefine read_bus[m].data;
    undefine read_bus[m].fail;
  end;
end;

rule "memory takes the writeback"
  write_bus
==>
begin
  memory[wb.line] := wb.data;
  write_bus := false;
  b_msg := true;
end;

rule "write response arrives"
  b_msg
==>
begin
  switch wb.state
  case W_SENT:
    wb.state := W_IDLE;
    undefine wb.line;
    undefine wb.data;
  else
    error "write response with no writeback outstanding";
  end;
  b_msg := false;
end;

rule "quiescent"
  budget = 0 & ld.state = L_NONE & walk.state = K_NONE & !runahead
  & forall m: mshr_t do mshr[m].state = M_IDLE end
  & wb.state = W_IDLE
  & forall i: sb_index_t do !(i < sb_count & sb[i].committed) end
==>
begin
end;

-- Properties

invariant "no runahead store in the store buffer"
  forall i: sb_index_t do i < sb_count -> !sb[i].runahead end;

invariant "committed entries precede gated ones"
  forall i: sb_index_t do forall j: sb_index_t do
    (i < j & j < sb_count & sb[j].committed) -> sb[i].committed
  end end;

invariant "committed only after the commit point of its region"
  forall i: sb_index_t do (i < sb_count & sb[i].committed) -> sb[i].may_commit end;

invariant "one MSHR per line"
  forall a: mshr_t do forall b: mshr_t do
    (a != b & mshr[a].state != M_IDLE & mshr[b].state != M_IDLE)
      -> mshr[a].line != mshr[b].line
  end end;

invariant "cached line holds the drained value"
  frame.valid -> (frame.data[0] = drained[frame.line][0]
                  & frame.data[1] = drained[frame.line][1]);
