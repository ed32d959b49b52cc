// Data refills at the bus and the demand loads that used them, line by line
/* verilator lint_off BLKSEQ */ // testbench bookkeeping updates at once
/* verilator lint_off PROCASSINIT */ // testbench variables start from their declared values
package lod_tb_line_pkg;

  localparam int unsigned NUM_FORBIDDEN = 4;

  // A response this close to a demand load's E3 may or may not have been seen
  // by it, so the error rule accepts either outcome there
  localparam longint RACE_CYCLES = 4;

  typedef struct {
    int unsigned reads;
    int unsigned read_errors;
    int unsigned runahead_reads;
    longint      first_read;
    longint      first_response;
    bit          first_error;
    bit          responded;
    int unsigned demand_loads;
    int unsigned demand_waits;
    int unsigned demand_faults;
    longint      first_demand;
  } line_t;

  // Settings
  logic [39:0] watch_low = '1;
  logic [39:0] watch_high = '0;
  logic [39:0] forbid_low [NUM_FORBIDDEN];
  logic [39:0] forbid_high [NUM_FORBIDDEN];
  logic [39:0] expect_read [NUM_FORBIDDEN];
  bit          error_rule = 0;
  int unsigned expect_joined_errors = 0;
  int unsigned expect_early_errors = 0;
  int unsigned expect_prefetched_used = 0;
  longint      pair_gap = 0;
  logic [39:0] pair_low = '1;
  logic [39:0] pair_high = '0;
  int unsigned expect_pairs = 0;
  bit          page_rule = 0;
  int          prefetch_limit = -1;
  int unsigned expect_runahead_joined = 0;
  int unsigned expect_pairs_at_limit = 0;
  bit          line_trace = 0;
  logic [39:0] range_wait_line = '1;

  // Clock count, advanced by the bench on the falling edge so that every
  // process of a rising edge sees one value
  longint      now = 0;

  // Data refills against the D-cache rows they write, for runahead entries
  // that meet the write of their trigger's refill
  localparam longint FILL_WINDOW = 16;

  typedef struct {
    bit [33:0] line;
    longint    accepted;
    longint    responded;
    bit        failed;
    longint    entry;
    longint    first_row;
    longint    last_row;
  } fill_t;

  // Records
  line_t       lines [bit [33:0]];
  fill_t       fills [$];
  fill_t       traced [$];
  bit          entry_trace = 0;
  int unsigned errors = 0;
  int unsigned forbidden_reads = 0;
  int unsigned device_reads = 0;
  int unsigned joined_errors = 0;
  int unsigned early_errors = 0;
  int unsigned raced_errors = 0;
  int unsigned runahead_joined = 0;
  int unsigned pairs_at_limit = 0;

  // Writes of range_wait_line on the bus. Once one has been sent, every read
  // of the line must wait for the responses of all of them and fall inside
  // the translation cache range.
  int unsigned range_wait_writes = 0;
  int unsigned range_wait_open = 0;
  bit          range_wait_seen = 0;

  function automatic void configure();
    for (int i = 0; i < NUM_FORBIDDEN; i++) begin
      forbid_low[i] = '1;
      forbid_high[i] = '0;
      void'($value$plusargs($sformatf("forbid%0d_low=%%h", i), forbid_low[i]));
      void'($value$plusargs($sformatf("forbid%0d_high=%%h", i), forbid_high[i]));
      expect_read[i] = '1;
      void'($value$plusargs($sformatf("expect_read%0d=%%h", i), expect_read[i]));
    end
    void'($value$plusargs("watch_low=%h", watch_low));
    void'($value$plusargs("watch_high=%h", watch_high));
    void'($value$plusargs("error_rule=%d", error_rule));
    void'($value$plusargs("expect_joined_errors=%d", expect_joined_errors));
    void'($value$plusargs("expect_early_errors=%d", expect_early_errors));
    void'($value$plusargs("expect_prefetched_used=%d", expect_prefetched_used));
    void'($value$plusargs("pair_gap=%d", pair_gap));
    void'($value$plusargs("pair_low=%h", pair_low));
    void'($value$plusargs("pair_high=%h", pair_high));
    void'($value$plusargs("expect_pairs=%d", expect_pairs));
    void'($value$plusargs("page_rule=%d", page_rule));
    void'($value$plusargs("prefetch_limit=%d", prefetch_limit));
    void'($value$plusargs("expect_runahead_joined=%d", expect_runahead_joined));
    void'($value$plusargs("expect_pairs_at_limit=%d", expect_pairs_at_limit));
    line_trace = $test$plusargs("line_trace");
    entry_trace = $test$plusargs("entry_trace");
    void'($value$plusargs("range_wait_line=%h", range_wait_line));
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("lines: %s", message);
  endfunction

  function automatic bit watched(logic [39:0] address);
    return address >= watch_low && address <= watch_high;
  endfunction

  function automatic line_t empty_line();
    line_t line;
    line.reads = 0;
    line.read_errors = 0;
    line.runahead_reads = 0;
    line.first_read = -1;
    line.first_response = -1;
    line.first_error = 0;
    line.responded = 0;
    line.demand_loads = 0;
    line.demand_waits = 0;
    line.demand_faults = 0;
    line.first_demand = -1;
    return line;
  endfunction

  function automatic void touch(bit [33:0] line);
    if (!lines.exists(line)) begin
      lines[line] = empty_line();
    end
  endfunction

  // A data refill (read IDs 2 to 9) accepted on AR
  function automatic void refill_read(logic [39:0] address, bit runahead, int unsigned outstanding,
                                     bit in_range);
    bit [33:0] line = address[39:6];
    fill_t fill;
    fill.line = line;
    fill.accepted = now;
    fill.responded = -1;
    fill.failed = 0;
    fill.entry = -1;
    fill.first_row = -1;
    fill.last_row = -1;
    while (fills.size() != 0 && now - fills[0].accepted > 4096) begin
      fill_t old = fills.pop_front();
      if (old.entry >= 0) begin
        traced.push_back(old);
      end
    end
    fills.push_back(fill);
    if (line == range_wait_line[39:6] && range_wait_writes != 0) begin
      if (range_wait_open != 0 || !in_range) begin
        fail($sformatf("cycle %0d: line %h read with %0d of its %0d writes unanswered, %s the range",
                       now, address, range_wait_open, range_wait_writes, in_range ? "inside" : "outside"));
      end else begin
        range_wait_seen = 1;
      end
    end
    for (int i = 0; i < NUM_FORBIDDEN; i++) begin
      if (address <= forbid_high[i] && address + 40'd63 >= forbid_low[i]) begin
        forbidden_reads++;
        fail($sformatf("cycle %0d: data refill of line %h inside the forbidden range %h to %h",
                       now, address, forbid_low[i], forbid_high[i]));
      end
    end
    if (!watched(address)) begin
      return;
    end
    touch(line);
    if (lines[line].reads == 0) begin
      lines[line].first_read = now;
    end
    lines[line].reads++;
    lines[line].runahead_reads += runahead;
    if (line_trace) begin
      $display("lines: cycle %0d read %h%s, %0d refills outstanding", now, address,
               runahead ? " in runahead" : "", outstanding);
    end
  endfunction

  // A fill in flight, or answered so recently that its rows may still be
  // on their way into the D-cache
  function automatic bit fill_open(fill_t fill);
    return !fill.failed && (fill.responded < 0 || now - fill.responded <= FILL_WINDOW);
  endfunction

  // Last beat of a data refill
  function automatic void refill_response(logic [39:0] address, bit error);
    bit [33:0] line = address[39:6];
    foreach (fills[i]) begin
      if (fills[i].line == line && fills[i].responded < 0) begin
        fills[i].responded = now;
        fills[i].failed = error;
        break;
      end
    end
    if (!watched(address)) begin
      return;
    end
    touch(line);
    if (!lines[line].responded) begin
      lines[line].responded = 1;
      lines[line].first_response = now;
      lines[line].first_error = error;
    end
    lines[line].read_errors += error;
    if (line_trace) begin
      $display("lines: cycle %0d response %h%s", now, address, error ? " with an error" : "");
    end
  endfunction

  // A write accepted on AW and its response on B
  function automatic void write_request(logic [39:0] address);
    if (address[39:6] == range_wait_line[39:6]) begin
      range_wait_writes++;
      range_wait_open++;
      if (line_trace) begin
        $display("lines: cycle %0d write %h", now, address);
      end
    end
  endfunction

  function automatic void write_response(logic [39:0] address);
    if (address[39:6] == range_wait_line[39:6] && range_wait_open != 0) begin
      range_wait_open--;
      if (line_trace) begin
        $display("lines: cycle %0d write response %h", now, address);
      end
    end
  endfunction

  function automatic void device_read();
    device_reads++;
  endfunction

  // A D-cache data row write of a line, from the D-cache monitor
  function automatic void row_written(bit [33:0] line);
    foreach (fills[i]) begin
      if (fills[i].line == line && fill_open(fills[i])) begin
        if (fills[i].first_row < 0) begin
          fills[i].first_row = now;
        end
        fills[i].last_row = now;
        break;
      end
    end
  endfunction

  // A runahead entry: its trigger is taken to be the oldest refill still open
  function automatic void runahead_entry();
    foreach (fills[i]) begin
      if (fill_open(fills[i]) && fills[i].entry < 0) begin
        fills[i].entry = now;
        if (entry_trace) begin
          $display("lines: cycle %0d runahead entry, trigger line %h accepted at %0d", now,
                   {fills[i].line, 6'd0}, fills[i].accepted);
        end
        return;
      end
    end
  endfunction

  // Entries traced to the D-cache rows of their trigger's fill
  function automatic void report_entries();
    int unsigned entries = 0;
    int unsigned on_write = 0;
    longint low = 0;
    longint high = 0;
    fill_t all [$] = {traced, fills};
    foreach (all[i]) begin
      if (all[i].entry >= 0 && all[i].first_row >= 0) begin
        automatic longint offset = all[i].first_row - all[i].entry;
        if (entries == 0 || offset < low) begin
          low = offset;
        end
        if (entries == 0 || offset > high) begin
          high = offset;
        end
        entries++;
        on_write += all[i].entry >= all[i].first_row && all[i].entry <= all[i].last_row;
        if (entry_trace) begin
          $display("lines: entry at %0d, trigger line %h written from %0d to %0d", all[i].entry,
                   {all[i].line, 6'd0}, all[i].first_row, all[i].last_row);
        end
      end
    end
    $display("lines: %0d runahead entries traced to their trigger's fill, %0d in a cycle that wrote its rows, first row %0d to %0d cycles after the entry",
             entries, on_write, low, high);
  endfunction

  // A load outside runahead leaves W, or traps there. The first read of the
  // line has an error and the memory answers later reads of it (+slverr_once),
  // so the load must fault exactly when it met that read: it sent it itself,
  // or it joined it while it was in flight.
  function automatic void demand_load(logic [39:0] address, longint e3_cycle, bit waited,
                                      bit faulted);
    bit [33:0] line = address[39:6];
    if (!watched(address)) begin
      return;
    end
    touch(line);
    if (lines[line].demand_loads == 0) begin
      lines[line].first_demand = e3_cycle;
    end
    lines[line].demand_loads++;
    lines[line].demand_waits += waited;
    lines[line].demand_faults += faulted;
    if (line_trace) begin
      $display("lines: cycle %0d demand load %h from E3 at %0d%s%s", now, address, e3_cycle,
               waited ? " waited" : " hit", faulted ? " faulted" : "");
    end
    if (!error_rule) begin
      return;
    end
    if (!waited) begin
      if (faulted) begin
        fail($sformatf("cycle %0d: load of %h hit and faulted", now, address));
      end
      return;
    end
    if (lines[line].reads == 0) begin
      fail($sformatf("cycle %0d: load of %h waited for a line that was never read", now, address));
      return;
    end
    if (!lines[line].first_error) begin
      if (lines[line].responded && faulted) begin
        fail($sformatf("cycle %0d: load of %h faulted on a line whose first read had no error",
                       now, address));
      end
      return;
    end
    if (lines[line].first_response >= e3_cycle - RACE_CYCLES
        && lines[line].first_response <= e3_cycle + RACE_CYCLES) begin
      raced_errors++;
      return;
    end
    if (lines[line].first_response > e3_cycle) begin
      if (lines[line].first_read < e3_cycle) begin
        joined_errors++;
      end
      if (!faulted) begin
        fail($sformatf("cycle %0d: load of %h met a read with an error (sent at %0d, answered at %0d) and did not fault",
                       now, address, lines[line].first_read, lines[line].first_response));
      end
    end else begin
      early_errors++;
      if (faulted) begin
        fail($sformatf("cycle %0d: load of %h faulted, but the read with an error ended at %0d before its E3 at %0d",
                       now, address, lines[line].first_response, e3_cycle));
      end
    end
  endfunction

  // A runahead load that misses in E3 while the first read of its line, which
  // has an error, is still in flight joins that read
  function automatic void runahead_load(logic [39:0] address);
    bit [33:0] line = address[39:6];
    if (!watched(address) || !lines.exists(line)) begin
      return;
    end
    if (lines[line].reads != 0 && lines[line].first_read < now
        && (!lines[line].responded || lines[line].first_response > now)) begin
      if (line_trace) begin
        $display("lines: cycle %0d runahead load %h meets the read in flight", now, address);
      end
      runahead_joined += 1;
    end
  endfunction

  // Every line read must lie in a page that a demand load had reached by
  // then, because a request never leaves the page of the load that made it
  // (wrong-path and runahead loads aside, which these tests avoid)
  function automatic void check_page_rule();
    longint first_in_page [bit [27:0]];
    foreach (lines[line]) begin
      bit [27:0] page = line[33:6];
      if (lines[line].demand_loads != 0
          && (!first_in_page.exists(page) || lines[line].first_demand < first_in_page[page])) begin
        first_in_page[page] = lines[line].first_demand;
      end
    end
    foreach (lines[line]) begin
      bit [27:0] page = line[33:6];
      if (lines[line].reads == 0) begin
        continue;
      end
      if (!first_in_page.exists(page)) begin
        fail($sformatf("line %h read at %0d in a page that no load reached", {line, 6'd0},
                       lines[line].first_read));
      end else if (lines[line].first_read < first_in_page[page]) begin
        fail($sformatf("line %h read at %0d, before the first load of its page at %0d", {line, 6'd0},
                       lines[line].first_read, first_in_page[page]));
      end
    end
  endfunction

  // Reads ahead of their line's first demand load, in flight at one time. A
  // demand load that joins one turns it into a demand miss, so it stops
  // counting at the load's E3.
  function automatic int unsigned ahead_in_flight(longint at);
    int unsigned count = 0;
    foreach (lines[line]) begin
      longint ends;
      if (lines[line].reads == 0 || lines[line].runahead_reads != 0 || lines[line].first_read > at
          || (lines[line].demand_loads != 0 && lines[line].first_demand <= lines[line].first_read)) begin
        continue;
      end
      ends = lines[line].responded ? lines[line].first_response : now;
      if (lines[line].demand_loads != 0 && lines[line].first_demand < ends) begin
        ends = lines[line].first_demand;
      end
      count += at < ends;
    end
    return count;
  endfunction

  function automatic int unsigned most_ahead_in_flight();
    int unsigned most = 0;
    foreach (lines[line]) begin
      int unsigned count;
      if (lines[line].reads == 0) begin
        continue;
      end
      count = ahead_in_flight(lines[line].first_read);
      if (count > most) begin
        most = count;
      end
    end
    return most;
  endfunction

  // Lines first read before any demand load reached E3 for them, and then
  // used by one
  function automatic int unsigned prefetched_used();
    int unsigned count = 0;
    foreach (lines[line]) begin
      if (lines[line].demand_loads != 0 && lines[line].reads != 0
          && lines[line].first_read < lines[line].first_demand) begin
        count++;
      end
    end
    return count;
  endfunction

  // The two lines of each paired bundle, an even line and the next one in
  // the pair range, must both be read within the gap
  function automatic int unsigned pairs_within_gap();
    int unsigned close = 0;
    foreach (lines[line]) begin
      if (line[0] == 1'b0 && {line, 6'd0} >= pair_low && {line, 6'd0} <= pair_high
          && lines.exists(line + 1) && lines[line].reads != 0
          && lines[line + 1].reads != 0) begin
        longint gap = lines[line + 1].first_read - lines[line].first_read;
        if (gap < 0) begin
          gap = -gap;
        end
        if (gap <= pair_gap) begin
          longint second = lines[line + 1].first_read > lines[line].first_read ?
              lines[line + 1].first_read : lines[line].first_read;
          close++;
          if (prefetch_limit >= 0 && ahead_in_flight(second - 1) >= prefetch_limit) begin
            pairs_at_limit++;
          end
        end else begin
          fail($sformatf("lines %h and %h of one bundle read %0d cycles apart", {line, 6'd0},
                         {line + 34'd1, 6'd0}, gap));
        end
      end
    end
    return close;
  endfunction

  function automatic void report();
    int unsigned watched_lines = 0;
    int unsigned reads = 0;
    int unsigned runahead_reads = 0;
    int unsigned read_errors = 0;
    int unsigned loads = 0;
    int unsigned waits = 0;
    int unsigned faults = 0;
    int unsigned used = prefetched_used();
    foreach (lines[line]) begin
      watched_lines += lines[line].reads != 0;
      reads += lines[line].reads;
      runahead_reads += lines[line].runahead_reads;
      read_errors += lines[line].read_errors;
      loads += lines[line].demand_loads;
      waits += lines[line].demand_waits;
      faults += lines[line].demand_faults;
    end
    $display("lines: %0d refills of %0d lines in the watched range, %0d in runahead, %0d with an error",
             reads, watched_lines, runahead_reads, read_errors);
    $display("lines: %0d demand loads, %0d waited for a refill, %0d faulted, %0d lines read before their first demand load and then used",
             loads, waits, faults, used);
    $display("lines: %0d forbidden refills, %0d device reads", forbidden_reads, device_reads);
    if (error_rule) begin
      $display("lines: errors met %0d times by a joining load, %0d times ended before the load, %0d too close to call",
               joined_errors, early_errors, raced_errors);
    end
    if (runahead_joined != 0 || expect_runahead_joined != 0) begin
      $display("lines: %0d runahead loads met a read of their line in flight", runahead_joined);
    end
    if (runahead_joined < expect_runahead_joined) begin
      fail($sformatf("%0d runahead loads met a read in flight, fewer than %0d", runahead_joined,
                     expect_runahead_joined));
    end
    if (page_rule) begin
      check_page_rule();
    end
    if (range_wait_line != '1 && !range_wait_seen) begin
      fail($sformatf("line %h was never read after its write response inside the range", range_wait_line));
    end
    for (int i = 0; i < NUM_FORBIDDEN; i++) begin
      if (expect_read[i] != '1 && !(lines.exists(expect_read[i][39:6]) && lines[expect_read[i][39:6]].reads != 0)) begin
        fail($sformatf("line %h was never read", expect_read[i]));
      end
    end
    if (prefetch_limit >= 0) begin
      int unsigned most = most_ahead_in_flight();
      $display("lines: at most %0d reads ahead of their demand load in flight", most);
      if (most > prefetch_limit) begin
        fail($sformatf("%0d reads ahead of their demand load in flight, more than %0d", most,
                       prefetch_limit));
      end
    end
    if (joined_errors < expect_joined_errors) begin
      fail($sformatf("%0d loads joined a read with an error, fewer than %0d", joined_errors,
                     expect_joined_errors));
    end
    if (early_errors < expect_early_errors) begin
      fail($sformatf("%0d reads with an error ended before their line's load, fewer than %0d",
                     early_errors, expect_early_errors));
    end
    if (used < expect_prefetched_used) begin
      fail($sformatf("%0d lines read ahead of their demand load were used, fewer than %0d", used,
                     expect_prefetched_used));
    end
    if (pair_gap > 0) begin
      int unsigned pairs = pairs_within_gap();
      $display("lines: %0d bundles with both lines read within %0d cycles, %0d of them with %0d reads ahead in flight",
               pairs, pair_gap, pairs_at_limit, prefetch_limit);
      if (pairs < expect_pairs) begin
        fail($sformatf("%0d bundles with both lines read, fewer than %0d", pairs, expect_pairs));
      end
      if (pairs_at_limit < expect_pairs_at_limit) begin
        fail($sformatf("%0d bundles read with the prefetches at their limit, fewer than %0d",
                       pairs_at_limit, expect_pairs_at_limit));
      end
    end
  endfunction

  function automatic void reset();
    lines.delete();
    fills.delete();
    traced.delete();
    range_wait_open = 0;
  endfunction

endpackage
