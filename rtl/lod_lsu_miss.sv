// Miss handling and bus side of the D-cache: eight data MSHRs and two walker
// MSHRs in one table merged by physical line, the AR, AW, W and B traffic to the
// bus interface, the writeback buffer and the device read and write channels.
// A refill waits for the B response of a writeback of its own line. Prefetches
// allocate last, never merge, and become demand misses when anything merges.
module lod_lsu_miss
  import lod_pkg::*;
#(
  localparam int unsigned LINE_W = PADDR_W - LINE_OFFSET_W,
  localparam int unsigned SET_W = 8,
  localparam int unsigned ENTRIES = NUM_MSHRS + 2,
  localparam int unsigned INDEX_W = $clog2(ENTRIES),
  localparam int unsigned BEATS = 4
) (
  input  logic                            clk,
  input  logic                            rst_n,

  // Allocation: port 0 and 1 from E3, port 2 from the fill engine
  input  logic [2:0]                      alloc_valid,
  input  logic [2:0][LINE_W-1:0]          alloc_line,
  input  logic [2:0][SET_W-1:0]           alloc_set,
  input  logic [2:0]                      alloc_walker,
  input  logic [2:0]                      alloc_walk_id,
  output logic [2:0]                      alloc_granted,
  output logic [2:0][INDEX_W-1:0]         alloc_index,

  // Prefetch allocation, served after the three ports above
  input  logic                            prefetch_valid,
  input  logic [LINE_W-1:0]               prefetch_line,
  input  logic [SET_W-1:0]                prefetch_set,
  input  logic [PF_LIMIT_W-1:0]           prefetch_limit,
  output logic                            prefetch_granted,
  output logic                            prefetch_match,
  output logic [ENTRIES-1:0]              entry_prefetch,
  output logic [PF_USED_W-1:0]            prefetch_used_merge,

  // Entries as the fill engine sees them
  output logic [ENTRIES-1:0]              entry_probe,
  output logic [ENTRIES-1:0]              entry_filled,
  output logic [ENTRIES-1:0]              entry_waiting,
  output logic [ENTRIES-1:0]              entry_error,
  output logic [ENTRIES-1:0][LINE_W-1:0]  entry_line,
  output logic [ENTRIES-1:0][SET_W-1:0]   entry_set,
  output logic [ENTRIES-1:0][LINE_BYTES*8-1:0] entry_data,
  input  logic                            probe_done,
  input  logic [INDEX_W-1:0]              probe_index,
  input  logic                            fill_done,
  input  logic [INDEX_W-1:0]              fill_index,

  // Writeback buffer
  input  logic                            writeback_valid,
  input  logic [LINE_W-1:0]               writeback_line,
  input  logic [LINE_BYTES*8-1:0]         writeback_data,
  output logic                            writeback_ready,
  output logic                            writeback_idle,

  // Device accesses
  input  logic                            device_read_valid,
  input  logic [PADDR_W-1:0]              device_read_address,
  input  logic [1:0]                      device_read_size,
  output logic                            device_read_done,
  output logic [AXI_DATA_W-1:0]           device_read_data,
  output logic                            device_read_error,
  input  logic                            device_write_valid,
  input  logic [PADDR_W-1:0]              device_write_address,
  input  logic [1:0]                      device_write_size,
  input  logic [AXI_DATA_W-1:0]           device_write_data,
  input  logic [AXI_STRB_W-1:0]           device_write_strobe,
  output logic                            device_write_done,

  // Bus
  output axi_ar_t                         lsu_biu_ar,
  input  logic                            biu_lsu_ar_ready,
  input  axi_r_t                          biu_lsu_r,
  output axi_aw_t                         lsu_biu_aw,
  input  logic                            biu_lsu_aw_ready,
  output axi_w_t                          lsu_biu_w,
  input  logic                            biu_lsu_w_ready,
  input  axi_b_t                          biu_lsu_b
);

  typedef enum logic [2:0] {
    MSHR_IDLE,
    MSHR_PROBE,
    MSHR_READY,
    MSHR_SENT,
    MSHR_FILLED
  } mshr_state_e;

  mshr_state_e [ENTRIES-1:0]               state_q;
  logic [ENTRIES-1:0][LINE_W-1:0]          line_q;
  logic [ENTRIES-1:0][SET_W-1:0]           set_q;
  logic [ENTRIES-1:0]                      error_q;
  logic [ENTRIES-1:0][1:0]                 beat_q;
  logic [ENTRIES-1:0][LINE_BYTES*8-1:0]    data_q;
  logic [NUM_MSHRS-1:0]                    prefetch_q;

  // Merge by line, then a free data entry or the walker's own entry
  logic [2:0]                 merge_hit;
  logic [2:0][INDEX_W-1:0]    merge_index;
  logic [ENTRIES-1:0]         taken;

  always_comb begin
    taken = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      taken[e] = (state_q[e] != MSHR_IDLE);
    end
    for (int a = 0; a < 3; a++) begin
      merge_hit[a] = 1'b0;
      merge_index[a] = '0;
      alloc_granted[a] = 1'b0;
      alloc_index[a] = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (state_q[e] != MSHR_IDLE && line_q[e] == alloc_line[a]) begin
          merge_hit[a] = 1'b1;
          merge_index[a] = INDEX_W'(e);
        end
      end
      // a line allocated by an earlier port in this cycle merges too
      for (int b = 0; b < a; b++) begin
        if (alloc_valid[b] && alloc_granted[b] && alloc_line[b] == alloc_line[a]) begin
          merge_hit[a] = 1'b1;
          merge_index[a] = alloc_index[b];
        end
      end
      if (alloc_valid[a]) begin
        if (merge_hit[a]) begin
          alloc_granted[a] = 1'b1;
          alloc_index[a] = merge_index[a];
        end else if (alloc_walker[a]) begin
          if (!taken[NUM_MSHRS+int'(alloc_walk_id[a])]) begin
            alloc_granted[a] = 1'b1;
            alloc_index[a] = INDEX_W'(NUM_MSHRS + int'(alloc_walk_id[a]));
            taken[NUM_MSHRS + int'(alloc_walk_id[a])] = 1'b1;
          end
        end else begin
          for (int e = NUM_MSHRS - 1; e >= 0; e--) begin
            if (!taken[e] && !alloc_granted[a]) begin
              alloc_granted[a] = 1'b1;
              alloc_index[a] = INDEX_W'(e);
            end
          end
          if (alloc_granted[a]) begin
            taken[alloc_index[a]] = 1'b1;
          end
        end
      end
    end
  end

  // Prefetch port: the limit from the registers, the free entries from what the
  // other ports left, so that two stay free after a prefetch
  localparam int unsigned COUNT_W = $clog2(NUM_MSHRS + 1);
  localparam int unsigned PREFETCH_FREE_MIN = 3;

  logic [NUM_MSHRS-1:0]   prefetch_held;
  logic [COUNT_W-1:0]     free_count;
  logic [COUNT_W-1:0]     prefetch_count;
  logic                   prefetch_room;
  logic [INDEX_W-1:0]     prefetch_index;
  logic [NUM_MSHRS-1:0]   demand_merge;

  always_comb begin
    free_count = '0;
    prefetch_count = '0;
    for (int e = 0; e < NUM_MSHRS; e++) begin
      prefetch_held[e] = prefetch_q[e] && (state_q[e] != MSHR_IDLE);
      free_count = free_count + COUNT_W'(!taken[e]);
      prefetch_count = prefetch_count + COUNT_W'(prefetch_held[e]);
    end
    prefetch_room = free_count >= COUNT_W'(PREFETCH_FREE_MIN)
                    && (PF_LIMIT_W+1)'(prefetch_count) < (PF_LIMIT_W+1)'(prefetch_limit);

    prefetch_match = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (state_q[e] != MSHR_IDLE && line_q[e] == prefetch_line) begin
        prefetch_match = 1'b1;
      end
    end
    for (int a = 0; a < 3; a++) begin
      if (alloc_valid[a] && alloc_granted[a] && alloc_line[a] == prefetch_line) begin
        prefetch_match = 1'b1;
      end
    end
    prefetch_match = prefetch_valid && prefetch_match;

    prefetch_granted = 1'b0;
    prefetch_index = '0;
    for (int e = NUM_MSHRS - 1; e >= 0; e--) begin
      if (!taken[e] && !prefetch_granted) begin
        prefetch_granted = 1'b1;
        prefetch_index = INDEX_W'(e);
      end
    end
    prefetch_granted = prefetch_granted && prefetch_valid && !prefetch_match && prefetch_room;

    // Any merge of the other ports makes an entry a demand miss
    demand_merge = '0;
    for (int e = 0; e < NUM_MSHRS; e++) begin
      for (int a = 0; a < 3; a++) begin
        if (alloc_valid[a] && alloc_granted[a] && merge_hit[a] && merge_index[a] == INDEX_W'(e)) begin
          demand_merge[e] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    entry_prefetch = '0;
    for (int e = 0; e < NUM_MSHRS; e++) begin
      entry_prefetch[e] = prefetch_held[e] && !demand_merge[e];
    end
  end

  // Loads of the pipes that merge into a prefetch, once per entry
  logic [1:0] pipe_merge_prefetch;

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      pipe_merge_prefetch[a] = 1'b0;
      for (int e = 0; e < NUM_MSHRS; e++) begin
        if (alloc_valid[a] && alloc_granted[a] && merge_hit[a] && merge_index[a] == INDEX_W'(e)
            && prefetch_held[e]) begin
          pipe_merge_prefetch[a] = 1'b1;
        end
      end
    end
    prefetch_used_merge = PF_USED_W'(pipe_merge_prefetch[0])
                          + PF_USED_W'(pipe_merge_prefetch[1]
                                        && !(pipe_merge_prefetch[0] && merge_index[0] == merge_index[1]));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_q <= '0;
    end else begin
      for (int e = 0; e < NUM_MSHRS; e++) begin
        if (demand_merge[e]) begin
          prefetch_q[e] <= 1'b0;
        end
        for (int a = 0; a < 3; a++) begin
          if (alloc_valid[a] && alloc_granted[a] && !merge_hit[a] && alloc_index[a] == INDEX_W'(e)) begin
            prefetch_q[e] <= 1'b0;
          end
        end
        if (prefetch_granted && prefetch_index == INDEX_W'(e)) begin
          prefetch_q[e] <= 1'b1;
        end
      end
    end
  end

  // Writeback buffer
  logic                       wb_valid_q;
  logic                       wb_wait_b_q;
  logic [LINE_W-1:0]          wb_line_q;
  logic [LINE_BYTES*8-1:0]    wb_data_q;

  logic wb_busy;
  assign wb_busy = wb_valid_q || wb_wait_b_q;
  assign writeback_ready = !wb_busy;
  assign writeback_idle = !wb_busy;

  // Read address arbitration
  logic                  ar_pending_q;
  axi_ar_t               ar_q;
  logic [ENTRIES-1:0]    ar_candidate;
  logic                  ar_pick_valid;
  logic [INDEX_W-1:0]    ar_pick;
  logic                  device_read_sent_q;
  logic                  device_request_q;
  logic [PADDR_W-1:0]    device_address_q;
  logic [1:0]            device_size_q;
  logic                  ar_take;
  logic [LINE_W-1:0]     ar_pick_line;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      ar_candidate[e] = (state_q[e] == MSHR_READY) && !(wb_busy && wb_line_q == line_q[e]);
    end
    ar_pick_valid = 1'b0;
    ar_pick = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (ar_candidate[e]) begin
        ar_pick_valid = 1'b1;
        ar_pick = INDEX_W'(e);
      end
    end
  end

  assign ar_take = !ar_pending_q || biu_lsu_ar_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_pending_q <= 1'b0;
      ar_q <= '0;
    end else if (ar_take) begin
      ar_pending_q <= 1'b0;
      ar_q.valid <= 1'b0;
      if (device_request_q && !device_read_sent_q) begin
        ar_pending_q <= 1'b1;
        ar_q.valid <= 1'b1;
        ar_q.id <= AXI_ID_DEVICE_READ;
        ar_q.addr <= device_address_q;
        ar_q.len <= '0;
        ar_q.size <= {1'b0, device_size_q};
      end else if (ar_pick_valid) begin
        ar_pending_q <= 1'b1;
        ar_q.valid <= 1'b1;
        ar_q.id <= (int'(ar_pick) < NUM_MSHRS)
                   ? AXI_ID_DREFILL0 + AXI_ID_W'(ar_pick)
                   : AXI_ID_WALK0 + AXI_ID_W'(int'(ar_pick) - NUM_MSHRS);
        ar_q.addr <= {ar_pick_line, {LINE_OFFSET_W{1'b0}}};
        ar_q.len <= AXI_LEN_W'(BEATS - 1);
        ar_q.size <= 3'd4;
      end
    end
  end

  assign lsu_biu_ar = ar_q;

  logic ar_sends_device;
  logic ar_sends_mshr;
  assign ar_sends_device = ar_take && device_request_q && !device_read_sent_q;
  assign ar_sends_mshr = ar_take && !ar_sends_device && ar_pick_valid;

  // Read data routing
  logic                  r_mshr;
  logic [INDEX_W-1:0]    r_index;

  always_comb begin
    r_mshr = 1'b0;
    r_index = '0;
    if (biu_lsu_r.valid) begin
      if (biu_lsu_r.id >= AXI_ID_DREFILL0
          && biu_lsu_r.id < AXI_ID_DREFILL0 + AXI_ID_W'(NUM_MSHRS)) begin
        r_mshr = 1'b1;
        r_index = INDEX_W'(biu_lsu_r.id - AXI_ID_DREFILL0);
      end else if (biu_lsu_r.id == AXI_ID_WALK0 || biu_lsu_r.id == AXI_ID_WALK1) begin
        r_mshr = 1'b1;
        r_index = INDEX_W'(NUM_MSHRS) + INDEX_W'(biu_lsu_r.id - AXI_ID_WALK0);
      end
    end
  end

  // Fields by index; the table has no power-of-two size
  logic [1:0] r_beat;

  always_comb begin
    ar_pick_line = '0;
    r_beat = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (ar_pick == INDEX_W'(e)) begin
        ar_pick_line = line_q[e];
      end
      if (r_index == INDEX_W'(e)) begin
        r_beat = beat_q[e];
      end
    end
  end

  // MSHR state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < ENTRIES; e++) begin
        state_q[e] <= MSHR_IDLE;
      end
      error_q <= '0;
      beat_q <= '0;
    end else begin
      for (int a = 0; a < 3; a++) begin
        if (alloc_valid[a] && alloc_granted[a] && !merge_hit[a]) begin
          state_q[alloc_index[a]] <= MSHR_PROBE;
          error_q[alloc_index[a]] <= 1'b0;
          beat_q[alloc_index[a]] <= '0;
        end
      end
      if (prefetch_granted) begin
        state_q[prefetch_index] <= MSHR_PROBE;
        error_q[prefetch_index] <= 1'b0;
        beat_q[prefetch_index] <= '0;
      end
      if (probe_done) begin
        state_q[probe_index] <= MSHR_READY;
      end
      if (ar_sends_mshr) begin
        state_q[ar_pick] <= MSHR_SENT;
      end
      for (int e = 0; e < ENTRIES; e++) begin
        if (r_mshr && r_index == INDEX_W'(e)) begin
          beat_q[e] <= r_beat + 2'd1;
          if (biu_lsu_r.resp != AXI_RESP_OKAY) begin
            error_q[e] <= 1'b1;
          end
          if (biu_lsu_r.last) begin
            state_q[e] <= MSHR_FILLED;
          end
        end
      end
      if (fill_done) begin
        state_q[fill_index] <= MSHR_IDLE;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < 3; a++) begin
      if (alloc_valid[a] && alloc_granted[a] && !merge_hit[a]) begin
        line_q[alloc_index[a]] <= alloc_line[a];
        set_q[alloc_index[a]] <= alloc_set[a];
      end
    end
    if (prefetch_granted) begin
      line_q[prefetch_index] <= prefetch_line;
      set_q[prefetch_index] <= prefetch_set;
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (r_mshr && r_index == INDEX_W'(e)) begin
        data_q[e][int'(r_beat)*AXI_DATA_W+:AXI_DATA_W] <= biu_lsu_r.data;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_probe[e] = (state_q[e] == MSHR_PROBE);
      entry_filled[e] = (state_q[e] == MSHR_FILLED);
      entry_waiting[e] = (state_q[e] == MSHR_PROBE) || (state_q[e] == MSHR_READY)
                         || (state_q[e] == MSHR_SENT);
    end
  end

  assign entry_error = error_q;
  assign entry_line = line_q;
  assign entry_set = set_q;
  assign entry_data = data_q;

  // Device read: the request is held here until the read address goes out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      device_read_sent_q <= 1'b0;
      device_request_q <= 1'b0;
      device_address_q <= '0;
      device_size_q <= '0;
    end else begin
      if (device_read_valid) begin
        device_request_q <= 1'b1;
        device_address_q <= device_read_address;
        device_size_q <= device_read_size;
      end else if (ar_sends_device) begin
        device_request_q <= 1'b0;
      end
      if (ar_sends_device) begin
        device_read_sent_q <= 1'b1;
      end else if (device_read_done) begin
        device_read_sent_q <= 1'b0;
      end
    end
  end

  assign device_read_done = biu_lsu_r.valid && biu_lsu_r.id == AXI_ID_DEVICE_READ;
  assign device_read_data = biu_lsu_r.data;
  assign device_read_error = biu_lsu_r.resp != AXI_RESP_OKAY;

  // Write address and data: one writeback burst or one device store at a time
  typedef enum logic [1:0] {
    WRITE_IDLE,
    WRITE_BACK,
    WRITE_DEVICE,
    WRITE_DEVICE_WAIT
  } write_state_e;

  write_state_e          write_state_q;
  logic                  aw_sent_q;
  logic [1:0]            w_beat_q;
  logic                  w_done_q;
  axi_aw_t               aw_out;
  axi_w_t                w_out;

  always_comb begin
    aw_out = '0;
    w_out = '0;
    case (write_state_q)
      WRITE_BACK: begin
        aw_out.valid = !aw_sent_q;
        aw_out.id = AXI_ID_WRITEBACK;
        aw_out.addr = {wb_line_q, {LINE_OFFSET_W{1'b0}}};
        aw_out.len = AXI_LEN_W'(BEATS - 1);
        aw_out.size = 3'd4;
        w_out.valid = !w_done_q;
        w_out.data = wb_data_q[int'(w_beat_q) * AXI_DATA_W +: AXI_DATA_W];
        w_out.strb = '1;
        w_out.last = (w_beat_q == 2'(BEATS - 1));
      end
      WRITE_DEVICE: begin
        aw_out.valid = !aw_sent_q;
        aw_out.id = AXI_ID_DEVICE_WRITE;
        aw_out.addr = device_write_address;
        aw_out.len = '0;
        aw_out.size = {1'b0, device_write_size};
        w_out.valid = (w_beat_q == '0);
        w_out.data = device_write_data;
        w_out.strb = device_write_strobe;
        w_out.last = 1'b1;
      end
      default: begin
      end
    endcase
  end

  assign lsu_biu_aw = aw_out;
  assign lsu_biu_w = w_out;

  logic write_back_start;
  assign write_back_start = writeback_valid && writeback_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_state_q <= WRITE_IDLE;
      aw_sent_q <= 1'b0;
      w_beat_q <= '0;
      w_done_q <= 1'b0;
      wb_valid_q <= 1'b0;
      wb_wait_b_q <= 1'b0;
    end else begin
      if (aw_out.valid && biu_lsu_aw_ready) begin
        aw_sent_q <= 1'b1;
      end
      case (write_state_q)
        WRITE_IDLE: begin
          aw_sent_q <= 1'b0;
          w_beat_q <= '0;
          w_done_q <= 1'b0;
          if (wb_valid_q) begin
            write_state_q <= WRITE_BACK;
          end else if (device_write_valid && !write_back_start) begin
            write_state_q <= WRITE_DEVICE;
          end
        end
        WRITE_BACK: begin
          if (w_out.valid && biu_lsu_w_ready) begin
            w_beat_q <= w_beat_q + 2'd1;
            if (w_out.last) begin
              w_done_q <= 1'b1;
            end
          end
          if ((aw_sent_q || (aw_out.valid && biu_lsu_aw_ready))
              && (w_done_q || (w_out.valid && w_out.last && biu_lsu_w_ready))) begin
            write_state_q <= WRITE_IDLE;
            wb_valid_q <= 1'b0;
            wb_wait_b_q <= 1'b1;
          end
        end
        WRITE_DEVICE: begin
          if (w_out.valid && biu_lsu_w_ready) begin
            w_beat_q <= 2'd1;
          end
          if ((aw_sent_q || (aw_out.valid && biu_lsu_aw_ready))
              && (w_beat_q != '0 || (w_out.valid && biu_lsu_w_ready))) begin
            write_state_q <= WRITE_DEVICE_WAIT;
          end
        end
        default: begin
          if (device_write_done) begin
            write_state_q <= WRITE_IDLE;
          end
        end
      endcase
      if (biu_lsu_b.valid && biu_lsu_b.id == AXI_ID_WRITEBACK) begin
        wb_wait_b_q <= 1'b0;
      end
      // the buffer takes a victim whenever it is free, even during a device store
      if (write_back_start) begin
        wb_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_back_start) begin
      wb_line_q <= writeback_line;
      wb_data_q <= writeback_data;
    end
  end

  assign device_write_done = biu_lsu_b.valid && biu_lsu_b.id == AXI_ID_DEVICE_WRITE;

  // The bus interface reports write errors itself
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] unused_b_resp;
  assign unused_b_resp = biu_lsu_b.resp;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
