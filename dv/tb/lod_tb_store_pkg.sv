// Store scoreboard shared by the bound store monitors and the memory model
/* verilator lint_off UNUSEDSIGNAL */ // records keep fields for the messages
package lod_tb_store_pkg;

  // A committed store as the program sees it
  typedef struct {
    longint       number;
    logic [63:0]  va;
    logic [39:0]  pa;
    bit           pa_known;
    int unsigned  size;
    logic [63:0]  data;
    bit           atomic;
    bit           sent;
  } store_t;

  // A D-cache row write, checked by the memory model against its own contents
  typedef struct {
    longint       cycle;
    logic [39:0]  address;
    logic [127:0] data;
    int unsigned  copy;
  } row_write_t;

  // How long a drained store may take to appear in the D-cache, and how long a
  // row write may wait for the store that explains it (an atomic's result is
  // known only when its old value returns)
  localparam longint PENDING_LIMIT = 2000;
  localparam longint ROW_WINDOW = 64;

  // Set by the store monitor, so the memory model's own self-test runs without it
  bit          enabled = 0;

  // Cleared where the drain and D-cache monitors cannot bind (a netlist keeps
  // the load/store unit as one module). Committed stores then go to the store
  // log alone, and bus writes are not checked against them.
  bit          drain_checked = 1;
  int          store_log = 0;
  bit          trace = 0;
  longint      cycle = 0;
  longint      committed = 0;
  longint      drained = 0;
  longint      row_writes = 0;
  longint      bus_writes = 0;
  longint      errors = 0;

  // Invalid store data in store buffer entries during runahead
  longint      invalid_data = 0;
  longint      invalid_data_younger = 0;
  longint      invalid_data_loads = 0;

  // Committed stores waiting for their drain, and drained device stores
  // waiting for the bus
  store_t      drain_queue [$];
  store_t      device_queue [$];

  // Byte state: the value the D-cache and memory must hold (once a store has
  // reached the D-cache) and the drained values still on their way
  bit [7:0]    byte_base [bit [39:0]];
  bit [7:0]    byte_pending [bit [39:0]][$];
  longint      byte_pending_since [bit [39:0]];

  // Row writes not yet explained, kept until the atomic window closes
  row_write_t  row_queue [$];
  row_write_t  row_suspect [$];

  // Row writes that passed within the window, for atomics whose result is
  // known only after their row was written
  row_write_t  recent_rows [$];

  // Lines of every load and store that left W outside runahead, for the
  // runahead prefetch count
  bit          needed_line [bit [33:0]];

  // Lines with a bus error: their stores may be lost
  bit          error_line [bit [33:0]];

  function automatic void fail(string message);
    errors++;
    $error("stores: %s", message);
  endfunction

  function automatic string show(store_t store);
    return $sformatf("store %0d va %h pa %h size %0d data %h%s", store.number, store.va,
                     store.pa, store.size, store.data, store.atomic ? " atomic" : "");
  endfunction

  function automatic logic [63:0] size_mask(int unsigned size);
    return size >= 8 ? '1 : (64'(1) << (size * 8)) - 1;
  endfunction

  function automatic bit is_device_address(logic [39:0] address);
    return address < 40'h00_8000_0000;
  endfunction

  // Commit, in program order
  function automatic void commit_store(store_t store);
    store.number = committed++;
    store.sent = 0;
    store.data &= size_mask(store.size);
    if (store_log != 0) begin
      $fdisplay(store_log, "store 0x%016h %0d 0x%016h", store.va, store.size, store.data);
    end
    if (trace) begin
      $display("stores: cycle %0d commit %s", cycle, show(store));
    end
    if (!store.atomic && drain_checked) begin
      drain_queue.push_back(store);
    end
  endfunction

  function automatic void add_pending(logic [39:0] address, bit [7:0] value);
    if (!byte_pending.exists(address) || byte_pending[address].size() == 0) begin
      byte_pending_since[address] = cycle;
    end
    byte_pending[address].push_back(value);
  endfunction

  // An atomic or a successful SC: its result is written into the D-cache
  // directly, and may be written before its result reaches the monitor
  function automatic void atomic_result(logic [39:0] address, int unsigned size,
                                        logic [63:0] value);
    if (!drain_checked) begin
      return;
    end
    for (int unsigned i = 0; i < size; i++) begin
      logic [39:0] byte_address = address + 40'(i);
      add_pending(byte_address, value[i*8+:8]);
      // A row write that already carried the result confirms it now; a byte
      // the atomic leaves unchanged passed that check as memory's own value
      for (int r = recent_rows.size() - 1; r >= 0; r--) begin
        if (recent_rows[r].address[39:4] == byte_address[39:4]) begin
          if (recent_rows[r].data[int'(byte_address[3:0])*8+:8] == value[i*8+:8]) begin
            confirm(byte_address, byte_pending[byte_address].size() - 1);
          end
          break;
        end
      end
    end
  endfunction

  // A store leaves the store buffer: it must be the oldest committed store
  function automatic void drain(logic [39:0] dword_address, logic [7:0] mask, logic [63:0] data,
                                bit device);
    store_t expected;
    logic [7:0] expected_mask;
    logic [63:0] expected_data;
    int unsigned offset;
    drained++;
    if (drain_queue.size() == 0) begin
      fail($sformatf("cycle %0d: a store left the store buffer with no committed store waiting (pa %h mask %b data %h)",
                     cycle, dword_address, mask, data));
      return;
    end
    expected = drain_queue.pop_front();
    offset = int'(expected.pa[2:0]);
    expected_mask = 8'((16'(1) << expected.size) - 1) << offset;
    expected_data = expected.data << (offset * 8);
    if (trace) begin
      $display("stores: cycle %0d drain pa %h mask %b data %h device %0d", cycle, dword_address,
               mask, data, device);
    end
    if (mask != expected_mask
        || (expected.pa_known && dword_address[39:3] != expected.pa[39:3])
        || (!expected.pa_known && dword_address[11:3] != expected.pa[11:3])) begin
      fail($sformatf("cycle %0d: drain of pa %h mask %b does not match the oldest committed %s",
                     cycle, dword_address, mask, show(expected)));
      return;
    end
    for (int i = 0; i < 8; i++) begin
      if (mask[i] && data[i*8+:8] != expected_data[i*8+:8]) begin
        fail($sformatf("cycle %0d: drain data %h does not match the oldest committed %s", cycle,
                       data, show(expected)));
        return;
      end
    end
    expected.pa = {dword_address[39:3], expected.pa[2:0]};
    if (device || is_device_address(dword_address)) begin
      if (!expected.sent) begin
        device_queue.push_back(expected);
      end
    end else begin
      for (int i = 0; i < 8; i++) begin
        if (mask[i]) begin
          add_pending({dword_address[39:3], 3'(i)}, data[i*8+:8]);
        end
      end
    end
  endfunction

  // The value a byte must hold, given memory's own byte
  function automatic bit byte_allowed(logic [39:0] address, bit [7:0] value, bit [7:0] memory_byte,
                                      output int match);
    match = -1;
    if (byte_pending.exists(address)) begin
      for (int i = 0; i < byte_pending[address].size(); i++) begin
        if (byte_pending[address][i] == value) begin
          match = i;
        end
      end
    end
    if (match >= 0) begin
      return 1;
    end
    return value == (byte_base.exists(address) ? byte_base[address] : memory_byte);
  endfunction

  // A drained value seen in the D-cache replaces the base, with every value
  // drained before it
  function automatic void confirm(logic [39:0] address, int match);
    if (match < 0) begin
      return;
    end
    byte_base[address] = byte_pending[address][match];
    for (int i = 0; i <= match; i++) begin
      void'(byte_pending[address].pop_front());
    end
    byte_pending_since[address] = cycle;
  endfunction

  // A D-cache row write; memory_row is what memory holds for that row
  function automatic bit check_row(row_write_t write, logic [127:0] memory_row, bit final_check);
    int match [16];
    bit good = 1;
    for (int i = 0; i < 16; i++) begin
      if (!byte_allowed(write.address + 40'(i), write.data[i*8+:8], memory_row[i*8+:8], match[i])
          && !error_line.exists(write.address[39:6])) begin
        good = 0;
      end
    end
    if (!good && !final_check) begin
      return 0;
    end
    if (!good) begin
      for (int i = 0; i < 16; i++) begin
        if (!byte_allowed(write.address + 40'(i), write.data[i*8+:8], memory_row[i*8+:8], match[i])
            && !error_line.exists(write.address[39:6])) begin
          fail($sformatf("cycle %0d: D-cache copy %0d row %h byte %0d written with %h, expected %h%s",
                         write.cycle, write.copy, write.address, i, write.data[i*8+:8],
                         byte_base.exists(write.address + 40'(i)) ? byte_base[write.address + 40'(i)]
                                                                : memory_row[i*8+:8],
                         (byte_pending.exists(write.address + 40'(i))
                          && byte_pending[write.address + 40'(i)].size() != 0)
                           ? " or a drained store on its way" : " (no committed store wrote it)"));
          return 0;
        end
      end
    end
    for (int i = 0; i < 16; i++) begin
      confirm(write.address + 40'(i), match[i]);
    end
    recent_rows.push_back(write);
    while (recent_rows.size() != 0 && cycle - recent_rows[0].cycle > ROW_WINDOW) begin
      void'(recent_rows.pop_front());
    end
    return 1;
  endfunction

  // A write burst beat to memory; memory_row is what memory holds before it
  function automatic void bus_write(logic [39:0] address, logic [127:0] data, logic [15:0] strb,
                                    logic [127:0] memory_row, logic [3:0] id);
    int match;
    if (!enabled || !drain_checked) begin
      return;
    end
    bus_writes++;
    if (is_device_address(address)) begin
      store_t expected;
      logic [63:0] lane_data = address[3] ? data[127:64] : data[63:0];
      logic [7:0] lane_strb = address[3] ? strb[15:8] : strb[7:0];
      logic [7:0] expected_mask;
      // A device store may reach the bus before it leaves the store buffer,
      // and must then be the oldest committed store
      if (device_queue.size() != 0) begin
        expected = device_queue.pop_front();
      end else if (drain_queue.size() != 0 && !drain_queue[0].sent) begin
        drain_queue[0].sent = 1;
        expected = drain_queue[0];
      end else begin
        fail($sformatf("cycle %0d: device write at %h with no committed device store", cycle, address));
        return;
      end
      expected_mask = 8'((16'(1) << expected.size) - 1) << expected.pa[2:0];
      if (address[39:3] != expected.pa[39:3] || lane_strb != expected_mask
          || ((lane_data ^ (expected.data << (expected.pa[2:0] * 8)))
              & {{8{expected_mask[7]}}, {8{expected_mask[6]}}, {8{expected_mask[5]}},
                 {8{expected_mask[4]}}, {8{expected_mask[3]}}, {8{expected_mask[2]}},
                 {8{expected_mask[1]}}, {8{expected_mask[0]}}}) != '0) begin
        fail($sformatf("cycle %0d: device write at %h strobe %b data %h, expected %s", cycle,
                       address, strb, data, show(expected)));
      end
      return;
    end
    for (int i = 0; i < 16; i++) begin
      if (strb[i] && !byte_allowed(address + 40'(i), data[i*8+:8], memory_row[i*8+:8], match)
          && !error_line.exists(address[39:6])) begin
        fail($sformatf("cycle %0d: bus write (id %0d) at %h byte %0d carries %h, expected %h", cycle,
                       id, address, i, data[i*8+:8],
                       byte_base.exists(address + 40'(i)) ? byte_base[address + 40'(i)]
                                                        : memory_row[i*8+:8]));
        return;
      end
    end
  endfunction

  // An error response on a line: its stores may be lost
  function automatic void line_error(logic [39:0] address);
    if (!enabled) begin
      return;
    end
    error_line[address[39:6]] = 1;
    for (int i = 0; i < 64; i++) begin
      logic [39:0] byte_address = {address[39:6], 6'(i)};
      if (byte_base.exists(byte_address)) begin
        byte_base.delete(byte_address);
      end
      if (byte_pending.exists(byte_address)) begin
        byte_pending.delete(byte_address);
      end
    end
  endfunction


  // A reset drops the store buffer and the D-cache, dirty lines included, so
  // memory holds what the program sees afterwards
  function automatic void reset();
    drain_queue.delete();
    device_queue.delete();
    byte_base.delete();
    byte_pending.delete();
    byte_pending_since.delete();
    row_queue.delete();
    row_suspect.delete();
  endfunction

  // Drained stores that never reached the D-cache
  function automatic void check_pending(bit at_end);
    foreach (byte_pending[address]) begin
      if (byte_pending[address].size() != 0 && !error_line.exists(address[39:6])
          && cycle - byte_pending_since[address] > PENDING_LIMIT) begin
        fail($sformatf("drained store to %h (value %h) not seen in the D-cache after %0d cycles",
                       address, byte_pending[address][0], cycle - byte_pending_since[address]));
        byte_pending[address].delete();
      end
    end
    if (at_end) begin
      $display("stores: %0d committed, %0d drained, %0d D-cache row writes, %0d bus write beats checked, %0d errors",
               committed, drained, row_writes, bus_writes, errors);
    end
  endfunction

endpackage
