// AXI4 slave memory model with L2/DRAM latency, backpressure, errors and the device region
//
// Main memory is an image array loaded from the program's hex file plus a
// sparse array for everything above it. Reads are answered in order per ID and
// in random order across IDs; a burst is sent whole unless +interleave is set.
/* verilator lint_off BLKSEQ */ // testbench processes update their own bookkeeping at once
/* verilator lint_off PROCASSINIT */ // testbench variables start from their declared values
/* verilator lint_off UNUSEDSIGNAL */ // models read only the fields they check
module lod_tb_axi_mem
  import lod_tb_pkg::*;
  import lod_tb_store_pkg::*;
#(
  parameter int unsigned IMAGE_WORDS = 262144,
  parameter int unsigned L2_LINES = 4096
) (
  input  logic         clk,
  input  logic         rst_n,

  input  logic         axi_awvalid,
  output logic         axi_awready,
  input  logic [3:0]   axi_awid,
  input  logic [39:0]  axi_awaddr,
  input  logic [7:0]   axi_awlen,
  input  logic [2:0]   axi_awsize,
  input  logic [1:0]   axi_awburst,

  input  logic         axi_wvalid,
  output logic         axi_wready,
  input  logic [127:0] axi_wdata,
  input  logic [15:0]  axi_wstrb,
  input  logic         axi_wlast,

  output logic         axi_bvalid,
  input  logic         axi_bready,
  output logic [3:0]   axi_bid,
  output logic [1:0]   axi_bresp,

  input  logic         axi_arvalid,
  output logic         axi_arready,
  input  logic [3:0]   axi_arid,
  input  logic [39:0]  axi_araddr,
  input  logic [7:0]   axi_arlen,
  input  logic [2:0]   axi_arsize,
  input  logic [1:0]   axi_arburst,

  output logic         axi_rvalid,
  input  logic         axi_rready,
  output logic [3:0]   axi_rid,
  output logic [127:0] axi_rdata,
  output logic [1:0]   axi_rresp,
  output logic         axi_rlast,

  // Device register port
  output logic         dev_read_valid,
  output logic [11:0]  dev_read_offset,
  input  logic [63:0]  dev_read_data,
  output logic         dev_write_valid,
  output logic [11:0]  dev_write_offset,
  output logic [63:0]  dev_write_data,
  output logic [7:0]   dev_write_strb,

  // Data refills outstanding, for the runahead figure
  output int unsigned  data_reads_outstanding
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam int unsigned NUM_IDS = 16;
  localparam int unsigned IMAGE_INDEX_W = $clog2(IMAGE_WORDS);

  typedef struct {
    logic [3:0]   id;
    logic [39:0]  addr;
    logic [7:0]   len;
    logic [2:0]   size;
    longint       due;
    logic [1:0]   resp;
    logic [127:0] device_data;
    logic [127:0] early_data [4];
  } burst_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } wbeat_t;

  typedef struct {
    logic [3:0]   id;
    longint       due;
    logic [1:0]   resp;
  } bresp_t;

  // Storage
  bit [127:0] image_mem [IMAGE_WORDS];
  bit [127:0] sparse_mem [bit [35:0]];
  bit [33:0]  l2_tag [L2_LINES];
  bit         l2_valid [L2_LINES];

  // Settings
  int unsigned l2_latency = 20;
  int unsigned dram_latency = 60;
  int unsigned device_latency = 8;
  // Upper end of a random device latency, drawn per access when above device_latency
  int unsigned device_latency_high = 0;
  int unsigned ready_percent = 70;
  int unsigned valid_percent = 80;
  bit          interleave = 0;
  bit          read_trace = 0;
  // Read data taken at the AR handshake rather than when each beat leaves, so
  // a read accepted before a write to its line returns the old data
  bit          read_early = 0;
  // Latency of every lookup refill read (ID 12) when not zero
  int unsigned lookup_latency = 0;
  bit          slverr_once = 0;
  bit          slverr_seen [bit [33:0]];
  logic [39:0] slverr_low = '1;
  logic [39:0] slverr_high = '0;
  logic [39:0] decerr_low = '1;
  logic [39:0] decerr_high = '0;
  logic [39:0] write_error_low = '1;
  logic [39:0] write_error_high = '0;
  string       image_file;
  string       native_image_file;

  // Channel state
  burst_t  read_queue [NUM_IDS][$];
  burst_t  aw_queue [$];
  wbeat_t  w_queue [$];
  bresp_t  b_queue [NUM_IDS][$];
  bit      r_active;
  int      r_id;
  int      r_beat [NUM_IDS];
  int      w_beat;
  longint  cycle;
  int unsigned reads_accepted;
  int unsigned writes_accepted;

  // Loading and settings
  initial begin
    for (int i = 0; i < IMAGE_WORDS; i++) begin
      image_mem[i] = '0;
    end
    if ($value$plusargs("image=%s", image_file)) begin
      $readmemh(image_file, image_mem);
    end
    // Translation cache contents: routines, hash buckets and bitmap, laid over the program
    if ($value$plusargs("native_image=%s", native_image_file)) begin
      $readmemh(native_image_file, image_mem);
    end
    void'($value$plusargs("l2_latency=%d", l2_latency));
    void'($value$plusargs("dram_latency=%d", dram_latency));
    void'($value$plusargs("device_latency=%d", device_latency));
    void'($value$plusargs("device_latency_high=%d", device_latency_high));
    void'($value$plusargs("ready_percent=%d", ready_percent));
    void'($value$plusargs("valid_percent=%d", valid_percent));
    void'($value$plusargs("interleave=%d", interleave));
    read_trace = $test$plusargs("read_trace");
    read_early = $test$plusargs("read_early");
    void'($value$plusargs("lookup_latency=%d", lookup_latency));
    void'($value$plusargs("slverr_low=%h", slverr_low));
    void'($value$plusargs("slverr_high=%h", slverr_high));
    void'($value$plusargs("slverr_once=%d", slverr_once));
    void'($value$plusargs("decerr_low=%h", decerr_low));
    void'($value$plusargs("decerr_high=%h", decerr_high));
    void'($value$plusargs("write_error_low=%h", write_error_low));
    void'($value$plusargs("write_error_high=%h", write_error_high));
    for (int i = 0; i < L2_LINES; i++) begin
      l2_valid[i] = 0;
      l2_tag[i] = '0;
    end
  end

  // Word access
  function automatic bit [127:0] read_word(logic [39:0] address);
    bit [35:0] index = address[39:4] - TB_MEMORY_BASE[39:4];
    if (index < 36'(IMAGE_WORDS)) begin
      return image_mem[index[IMAGE_INDEX_W-1:0]];
    end
    if (sparse_mem.exists(index)) begin
      return sparse_mem[index];
    end
    return '0;
  endfunction

  function automatic void write_word(logic [39:0] address, logic [127:0] data, logic [15:0] strb);
    bit [35:0] index = address[39:4] - TB_MEMORY_BASE[39:4];
    bit [127:0] word = read_word(address);
    for (int i = 0; i < 16; i++) begin
      if (strb[i]) begin
        word[i*8+:8] = data[i*8+:8];
      end
    end
    if (index < 36'(IMAGE_WORDS)) begin
      image_mem[index[IMAGE_INDEX_W-1:0]] = word;
    end else begin
      sparse_mem[index] = word;
    end
  endfunction

  function automatic logic [1:0] response_for(logic [39:0] address);
    if (address >= slverr_low && address <= slverr_high) begin
      return RESP_SLVERR;
    end
    if (address >= decerr_low && address <= decerr_high) begin
      return RESP_DECERR;
    end
    if (!is_memory(address) && !is_device(address)) begin
      return RESP_DECERR;
    end
    return RESP_OKAY;
  endfunction

  function automatic longint device_delay();
    if (device_latency_high > device_latency) begin
      return longint'($urandom_range(device_latency_high, device_latency));
    end
    return longint'(device_latency);
  endfunction

  // A line seen before is an L2 hit
  function automatic longint latency_for(logic [39:0] address);
    int unsigned index;
    if (is_device(address)) begin
      return device_delay();
    end
    index = int'(address[39:6]) % L2_LINES;
    if (l2_valid[index] && l2_tag[index] == address[39:6]) begin
      return longint'(l2_latency);
    end
    l2_valid[index] = 1;
    l2_tag[index] = address[39:6];
    return longint'(dram_latency);
  endfunction

  function automatic logic [39:0] beat_address(burst_t burst, int beat);
    logic [39:0] step = 40'(1) << burst.size;
    return (burst.addr & ~(step - 1)) + 40'(beat) * step;
  endfunction

  function automatic bit is_data_refill(logic [3:0] id);
    return id >= 4'd2 && id <= 4'd9;
  endfunction

  // Row writes wait while no committed store explains them, up to the window
  function automatic void check_rows();
    row_write_t waiting [$];
    lod_tb_store_pkg::cycle = cycle;
    foreach (row_suspect[i]) begin
      if (!check_row(row_suspect[i], read_word(row_suspect[i].address),
                     cycle - row_suspect[i].cycle > ROW_WINDOW)
          && cycle - row_suspect[i].cycle <= ROW_WINDOW) begin
        waiting.push_back(row_suspect[i]);
      end
    end
    while (row_queue.size() != 0) begin
      automatic row_write_t write = row_queue.pop_front();
      write.cycle = cycle;
      if (!check_row(write, read_word(write.address), 0)) begin
        waiting.push_back(write);
      end
    end
    row_suspect = waiting;
  endfunction

  // Device read decode, sampled at the AR handshake
  assign dev_read_valid = axi_arvalid && axi_arready && is_device(axi_araddr)
                          && response_for(axi_araddr) == RESP_OKAY;
  assign dev_read_offset = axi_araddr[11:0];

  // Channels
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_IDS; i++) begin
        read_queue[i].delete();
        b_queue[i].delete();
        r_beat[i] = 0;
      end
      aw_queue.delete();
      w_queue.delete();
      r_active = 0;
      r_id = 0;
      w_beat = 0;
      data_reads_outstanding = 0;
      // With full readiness the readies stay high through reset, so a request in
      // the first cycle after reset is taken at once.
      axi_arready <= ready_percent >= 100;
      axi_awready <= ready_percent >= 100;
      axi_wready <= ready_percent >= 100;
      axi_rvalid <= 1'b0;
      axi_rid <= '0;
      axi_rdata <= '0;
      axi_rresp <= '0;
      axi_rlast <= 1'b0;
      axi_bvalid <= 1'b0;
      axi_bid <= '0;
      axi_bresp <= '0;
      dev_write_valid <= 1'b0;
      dev_write_offset <= '0;
      dev_write_data <= '0;
      dev_write_strb <= '0;
    end else begin
      cycle++;
      dev_write_valid <= 1'b0;

      // Read address
      if (axi_arvalid && axi_arready) begin
        burst_t burst;
        burst.id = axi_arid;
        burst.addr = axi_araddr;
        burst.len = axi_arlen;
        burst.size = axi_arsize;
        burst.resp = response_for(axi_araddr);
        if (slverr_once && burst.resp == RESP_SLVERR && is_memory(axi_araddr)) begin
          if (slverr_seen.exists(axi_araddr[39:6])) begin
            burst.resp = RESP_OKAY;
          end
          slverr_seen[axi_araddr[39:6]] = 1;
        end
        burst.due = cycle + latency_for(axi_araddr);
        if (axi_arid == 4'd12 && lookup_latency != 0) begin
          burst.due = cycle + longint'(lookup_latency);
        end
        if (burst.resp != RESP_OKAY && is_memory(axi_araddr)) begin
          line_error(axi_araddr);
        end
        burst.device_data = '0;
        if (is_device(axi_araddr)) begin
          burst.device_data = {dev_read_data, dev_read_data};
        end
        for (int beat = 0; beat < 4; beat++) begin
          burst.early_data[beat] = read_word(beat_address(burst, beat));
        end
        read_queue[axi_arid].push_back(burst);
        if (read_trace) begin
          $display("memory: cycle %0d read id %0d address %h due %0d", cycle, axi_arid, axi_araddr, burst.due);
        end
        reads_accepted++;
        if (is_data_refill(axi_arid)) begin
          data_reads_outstanding++;
        end
      end
      axi_arready <= chance(ready_percent);

      // Read data
      if (axi_rvalid && axi_rready) begin
        r_beat[r_id]++;
        if (axi_rlast) begin
          void'(read_queue[r_id].pop_front());
          r_beat[r_id] = 0;
          r_active = 0;
          if (is_data_refill(4'(r_id))) begin
            data_reads_outstanding--;
          end
        end else if (interleave) begin
          r_active = 0;
        end
      end
      if (!axi_rvalid || axi_rready) begin
        axi_rvalid <= 1'b0;
        if (!r_active) begin
          automatic int candidates [$];
          for (int i = 0; i < NUM_IDS; i++) begin
            if (read_queue[i].size() > 0 && read_queue[i][0].due <= cycle) begin
              candidates.push_back(i);
            end
          end
          if (candidates.size() > 0) begin
            r_id = candidates[$urandom_range(candidates.size() - 1)];
            r_active = 1;
          end
        end
        if (r_active && chance(valid_percent)) begin
          automatic burst_t burst = read_queue[r_id][0];
          automatic logic [39:0] address = beat_address(burst, r_beat[r_id]);
          axi_rvalid <= 1'b1;
          axi_rid <= 4'(r_id);
          axi_rresp <= burst.resp;
          axi_rlast <= r_beat[r_id] == int'(burst.len);
          if (burst.resp != RESP_OKAY) begin
            axi_rdata <= {4{32'hdead_beef}};
          end else if (is_device(burst.addr)) begin
            axi_rdata <= burst.device_data;
          end else if (read_early && r_beat[r_id] < 4) begin
            axi_rdata <= burst.early_data[r_beat[r_id]];
          end else begin
            axi_rdata <= read_word(address);
          end
        end
      end

      // Write address and data
      if (axi_awvalid && axi_awready) begin
        burst_t burst;
        burst.id = axi_awid;
        burst.addr = axi_awaddr;
        burst.len = axi_awlen;
        burst.size = axi_awsize;
        burst.resp = response_for(axi_awaddr);
        if (axi_awaddr >= write_error_low && axi_awaddr <= write_error_high) begin
          burst.resp = RESP_SLVERR;
        end
        burst.due = 0;
        burst.device_data = '0;
        aw_queue.push_back(burst);
        writes_accepted++;
      end
      if (axi_wvalid && axi_wready) begin
        wbeat_t beat;
        beat.data = axi_wdata;
        beat.strb = axi_wstrb;
        beat.last = axi_wlast;
        w_queue.push_back(beat);
      end
      axi_awready <= chance(ready_percent);
      axi_wready <= chance(ready_percent);

      // Apply beats in AW order; at most one device write a cycle
      while (aw_queue.size() > 0 && w_queue.size() > 0) begin
        automatic burst_t burst = aw_queue[0];
        automatic wbeat_t beat = w_queue.pop_front();
        automatic logic [39:0] address = beat_address(burst, w_beat);
        automatic bit device_write = 0;
        if (beat.last != (w_beat == int'(burst.len))) begin
          $error("memory: WLAST %0d on beat %0d of a burst of %0d at %h",
                 beat.last, w_beat, burst.len + 1, burst.addr);
        end
        if (burst.resp == RESP_OKAY || !is_memory(burst.addr)) begin
          bus_write(address, beat.data, beat.strb, is_memory(address) ? read_word(address) : '0,
                    burst.id);
        end
        if (burst.resp != RESP_OKAY && is_memory(burst.addr)) begin
          line_error(address);
        end
        if (burst.resp == RESP_OKAY) begin
          if (is_device(burst.addr)) begin
            device_write = 1;
            dev_write_valid <= 1'b1;
            dev_write_offset <= {address[11:3], 3'b000};
            dev_write_data <= address[3] ? beat.data[127:64] : beat.data[63:0];
            dev_write_strb <= address[3] ? beat.strb[15:8] : beat.strb[7:0];
          end else begin
            write_word(address, beat.data, beat.strb);
            void'(latency_for(address));
          end
        end
        w_beat++;
        if (beat.last || w_beat > int'(burst.len)) begin
          bresp_t response;
          response.id = burst.id;
          response.resp = burst.resp;
          response.due = cycle + (is_device(burst.addr) ? device_delay() : longint'(l2_latency));
          b_queue[burst.id].push_back(response);
          void'(aw_queue.pop_front());
          w_beat = 0;
        end
        if (device_write) begin
          break;
        end
      end

      // D-cache row writes against memory and the committed stores
      check_rows();

      // Write response
      if (axi_bvalid && axi_bready) begin
        void'(b_queue[axi_bid].pop_front());
      end
      if (!axi_bvalid || axi_bready) begin
        automatic int candidates [$];
        axi_bvalid <= 1'b0;
        for (int i = 0; i < NUM_IDS; i++) begin
          if (b_queue[i].size() > 0 && b_queue[i][0].due <= cycle) begin
            candidates.push_back(i);
          end
        end
        if (candidates.size() > 0 && chance(valid_percent)) begin
          automatic int id = candidates[$urandom_range(candidates.size() - 1)];
          axi_bvalid <= 1'b1;
          axi_bid <= 4'(id);
          axi_bresp <= b_queue[id][0].resp;
        end
      end
    end
  end

  // Cover points
  c_ar_stalled: cover property (@(posedge clk) disable iff (!rst_n) axi_arvalid && !axi_arready);
  c_r_stalled: cover property (@(posedge clk) disable iff (!rst_n) axi_rvalid && !axi_rready);
  c_w_before_aw: cover property (@(posedge clk) disable iff (!rst_n)
    axi_wvalid && axi_wready && aw_queue.size() == 0 && !(axi_awvalid && axi_awready));
  c_read_error: cover property (@(posedge clk) disable iff (!rst_n)
    axi_rvalid && axi_rready && axi_rresp != RESP_OKAY);
  c_write_error: cover property (@(posedge clk) disable iff (!rst_n)
    axi_bvalid && axi_bready && axi_bresp != RESP_OKAY);
  c_four_refills: cover property (@(posedge clk) disable iff (!rst_n) data_reads_outstanding >= 4);
  c_eight_refills: cover property (@(posedge clk) disable iff (!rst_n) data_reads_outstanding >= 8);
  c_device_read: cover property (@(posedge clk) disable iff (!rst_n) dev_read_valid);
  c_writeback: cover property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid && axi_awready && axi_awlen == 8'd3);
  c_reset_in_traffic: cover property (@(posedge clk) $fell(rst_n) && $past(axi_arvalid || axi_rvalid));

  // Slave-side protocol checks

  // Once the core has raised rready after a reset, it keeps it high until the
  // next reset, so R is never held by the core
  bit rready_raised = 0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_raised <= 0;
    end else if (axi_rready) begin
      rready_raised <= 1;
    end
  end
  a_rready_held: assert property (@(posedge clk) disable iff (!rst_n || !lod_tb_store_pkg::enabled)
    rready_raised |-> axi_rready)
    else $error("memory: rready dropped after it was raised");

  a_no_valid_in_reset: assert property (@(posedge clk)
    !rst_n |-> !axi_arvalid && !axi_awvalid && !axi_wvalid)
    else $error("memory: master valid asserted in reset");
  a_valid_known: assert property (@(posedge clk)
    rst_n |-> !$isunknown({axi_arvalid, axi_awvalid, axi_wvalid, axi_rready, axi_bready}))
    else $error("memory: unknown valid or ready");
  a_ar_stable: assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid && !axi_arready |=> axi_arvalid
      && $stable({axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst}))
    else $error("memory: AR dropped or changed before ready");
  a_aw_stable: assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid && !axi_awready |=> axi_awvalid
      && $stable({axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst}))
    else $error("memory: AW dropped or changed before ready");
  a_w_stable: assert property (@(posedge clk) disable iff (!rst_n)
    axi_wvalid && !axi_wready |=> axi_wvalid && $stable({axi_wdata, axi_wstrb, axi_wlast}))
    else $error("memory: W dropped or changed before ready");
  a_ar_shape: assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> axi_arburst == 2'b01
      && ((axi_arlen == 8'd3 && axi_arsize == 3'd4 && axi_araddr[5:0] == 6'd0)
          || (axi_arlen == 8'd0 && axi_arsize <= 3'd3
              && (axi_araddr & ((40'(1) << axi_arsize) - 1)) == '0)))
    else $error("memory: AR is neither a line nor one aligned beat: addr %h len %0d size %0d",
                axi_araddr, axi_arlen, axi_arsize);
  a_aw_shape: assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid |-> axi_awburst == 2'b01
      && ((axi_awlen == 8'd3 && axi_awsize == 3'd4 && axi_awaddr[5:0] == 6'd0)
          || (axi_awlen == 8'd0 && axi_awsize <= 3'd3
              && (axi_awaddr & ((40'(1) << axi_awsize) - 1)) == '0)))
    else $error("memory: AW is neither a line nor one aligned beat: addr %h len %0d size %0d",
                axi_awaddr, axi_awlen, axi_awsize);
  a_device_single: assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid && !is_memory(axi_araddr) |-> axi_arlen == 8'd0)
    else $error("memory: burst read of device address %h", axi_araddr);
  a_device_single_write: assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid && !is_memory(axi_awaddr) |-> axi_awlen == 8'd0)
    else $error("memory: burst write of device address %h", axi_awaddr);
  a_data_ids: assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid && is_device(axi_araddr) |-> axi_arid == 4'd13)
    else $error("memory: device read with ID %0d", axi_arid);

endmodule
