// Outputs of the fill engine for its current state and job: the array port
// and valid/dirty writes, the MSHR allocation of a miss, and the results sent
// back to the MSHRs, the store drain, the pending load, the walker and the
// writeback buffer.
module lod_lsu_fill_drive
  import lod_pkg::*;
  import lod_lsu_pkg::*;
  import lod_lsu_fill_pkg::*;
(
  // Engine registers
  input  engine_state_e                              state_q,
  input  job_e                                       job_q,
  input  logic [LSU_MSHR_INDEX_W-1:0]                mshr_q,
  input  logic [LSU_SET_W-1:0]                       set_q,
  input  logic [1:0]                                 row_q,
  input  logic [1:0]                                 candidate_q,
  input  logic [LSU_LINE_W-1:0]                      line_q,
  input  logic [LSU_WAYS-1:0][LSU_TAG_W-1:0]         tags_q,
  input  logic [LSU_WAYS-1:0]                        victim_q,
  input  logic [LSU_LINE_W-1:0]                      victim_line_q,
  input  logic                                       victim_invalidate_q,
  input  logic                                       victim_dirty_q,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the walk number and address are read
  input  ptw_req_t                                   walk_q,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                       walk_wait_q,
  input  logic [LSU_MSHR_INDEX_W-1:0]                walk_mshr_q,
  input  logic                                       drain_wait_q,
  input  logic [LSU_MSHR_INDEX_W-1:0]                drain_mshr_q,
  input  logic [LSU_ROW_W-1:0]                       atomic_row_q,
  input  logic [1:0]                                 atomic_way_q,
  input  logic                                       atomic_q,
  input  logic [PADDR_W-1:0]                         lookup_address_q,

  // Read results, merged rows and decisions of this cycle
  input  logic                                       read_hit,
  input  logic [1:0]                                 hit_way,
  input  logic [LSU_ROW_W-1:0]                       hit_row,
  input  logic [LSU_ROW_W-1:0]                       drain_row,
  input  logic [LSU_ROW_W-1:0]                       atomic_row,
  input  logic                                       atomic_store,
  input  logic                                       probe_more,
  input  logic [LSU_SET_W-1:0]                       probe_next_set,
  input  logic [LINE_BYTES*8-1:0]                    fill_data,
  input  logic [LINE_BYTES*8-1:0]                    victim_data,
  input  logic                                       refill_waiting,
  input  logic [LSU_MSHR_INDEX_W-1:0]                refill_pick,
  input  logic                                       refill_error,
  input  logic [LSU_LINE_W-1:0]                      refill_line,
  input  logic [LSU_MSHR_ENTRIES-1:0]                entry_prefetch,

  // Array ports
  output logic [NUM_LS-1:0]                          port_enable,
  output logic [NUM_LS-1:0]                          port_tag_write,
  output logic [NUM_LS-1:0][LSU_WAYS-1:0]            port_data_write,
  output logic [LSU_SET_W-1:0]                       port_set,
  output logic [1:0]                                 port_row,
  output logic [LSU_WAYS-1:0][LSU_TAG_W-1:0]         tag_write_data,
  output logic [LSU_ROW_W-1:0]                       data_write_data,
  output logic [LSU_SET_W-1:0]                       state_set,
  output logic                                       state_write,
  output logic [LSU_WAYS-1:0]                        state_write_way,
  output logic                                       state_write_valid,
  output logic                                       state_write_dirty,
  output logic                                       mark_write,
  output logic                                       mark_write_value,
  output logic                                       busy_write,
  output logic [LSU_SET_W-1:0]                       busy_write_set,

  // MSHRs
  output logic                                       alloc_valid,
  output logic [LSU_LINE_W-1:0]                      alloc_line,
  output logic [LSU_SET_W-1:0]                       alloc_set,
  output logic                                       alloc_walker,
  output logic                                       alloc_walk_id,
  input  logic                                       alloc_granted,
  input  logic [LSU_MSHR_INDEX_W-1:0]                alloc_index,
  output logic                                       walk_to_memory,
  output logic                                       probe_done,
  output logic [LSU_MSHR_INDEX_W-1:0]                probe_index,
  output logic                                       fill_error_now,
  output logic                                       fill_done,
  output logic [LSU_MSHR_INDEX_W-1:0]                fill_index,
  output logic                                       fill_error,
  output logic [LSU_LINE_W-1:0]                      fill_line,

  // Store drain, pending load, walker and writeback buffer
  output logic                                       drain_pop,
  output logic                                       drain_error,
  output logic                                       lookup_done,
  output logic [PADDR_W-1:0]                         lookup_done_address,
  output logic                                       lookup_hit,
  output logic [XLEN-1:0]                            lookup_data,
  output logic [LSU_MSHR_INDEX_W-1:0]                lookup_mshr,
  output logic [XLEN-1:0]                            atomic_old,
  output ptw_resp_t                                  ptw_resp,
  output logic                                       writeback_valid,
  output logic [LSU_LINE_W-1:0]                      writeback_line,
  output logic [LINE_BYTES*8-1:0]                    writeback_data,
  output logic                                       evict_valid,
  output logic [LSU_LINE_W-1:0]                      evict_line
);

  localparam int unsigned SET_W = LSU_SET_W;
  localparam int unsigned WAYS = LSU_WAYS;
  localparam int unsigned ROW_W = LSU_ROW_W;

  // A store drain or atomic writes one row of one way in both copies and
  // leaves the line dirty
  typedef struct packed {
    logic [NUM_LS-1:0]           port_enable;
    logic [NUM_LS-1:0][WAYS-1:0] port_data_write;
    logic [ROW_W-1:0]            data;
    logic [WAYS-1:0]             way;
  } row_write_t;

  function automatic row_write_t dirty_row_write(logic [1:0] way, logic [ROW_W-1:0] row);
    row_write_t write;
    write.port_enable = '1;
    write.port_data_write = '0;
    write.port_data_write[0][way] = 1'b1;
    write.port_data_write[1][way] = 1'b1;
    write.data = row;
    write.way = WAYS'(1) << way;
    return write;
  endfunction

  logic       row_write;
  row_write_t row_write_drive;

  always_comb begin
    row_write = 1'b0;
    row_write_drive = dirty_row_write(hit_way, drain_row);
    if (state_q == ENG_DECIDE && !probe_more && job_q == JOB_DRAIN && read_hit) begin
      row_write = 1'b1;
    end
    if (state_q == ENG_ATOMIC_WRITE && atomic_store) begin
      row_write = 1'b1;
      row_write_drive = dirty_row_write(atomic_way_q, atomic_row);
    end
  end

  // Port and state drive
  always_comb begin
    port_enable = '0;
    port_tag_write = '0;
    port_data_write = '0;
    port_set = set_q;
    port_row = row_q;
    tag_write_data = tags_q;
    data_write_data = fill_data[int'(row_q) * ROW_W +: ROW_W];
    state_set = set_q;
    state_write = 1'b0;
    state_write_way = victim_q;
    state_write_valid = 1'b1;
    state_write_dirty = 1'b0;
    busy_write = 1'b0;
    case (state_q)
      ENG_READ, ENG_EVICT: begin
        port_enable[0] = 1'b1;
      end
      ENG_DECIDE: begin
        if (probe_more) begin
          port_enable[0] = 1'b1;
          port_set = probe_next_set;
        end
      end
      ENG_EVICT_LAST: begin
        if (victim_invalidate_q) begin
          state_write = 1'b1;
          state_write_valid = (job_q == JOB_CLEAN_ALL || job_q == JOB_CLEAN_LINE);
          state_write_dirty = 1'b0;
          busy_write = 1'b1;
        end
      end
      ENG_WRITE_LINE: begin
        port_enable = '1;
        port_data_write[0] = victim_q;
        port_data_write[1] = victim_q;
        port_tag_write = (row_q == 2'd0) ? '1 : '0;
        busy_write = 1'b1;
        if (row_q == 2'd3) begin
          state_write = 1'b1;
          state_write_valid = 1'b1;
          state_write_dirty = 1'b0;
        end
      end
      default: begin
      end
    endcase
    if (row_write) begin
      port_enable = row_write_drive.port_enable;
      port_data_write = row_write_drive.port_data_write;
      data_write_data = row_write_drive.data;
      state_write = 1'b1;
      state_write_way = row_write_drive.way;
      state_write_dirty = 1'b1;
      busy_write = 1'b1;
    end
  end

  // The mark of an installed line says whether a prefetch brought it
  always_comb begin
    mark_write = state_q == ENG_WRITE_LINE && row_q == 2'd3;
    mark_write_value = 1'b0;
    for (int e = 0; e < LSU_MSHR_ENTRIES; e++) begin
      if (mshr_q == LSU_MSHR_INDEX_W'(e)) begin
        mark_write_value = entry_prefetch[e];
      end
    end
  end

  assign busy_write_set = set_q;

  // MSHR allocation from the engine
  always_comb begin
    alloc_valid = 1'b0;
    alloc_line = line_q;
    alloc_set = set_q;
    alloc_walker = 1'b0;
    alloc_walk_id = walk_q.walk_id;
    if (state_q == ENG_DECIDE && !read_hit) begin
      case (job_q)
        JOB_DRAIN: begin
          alloc_valid = 1'b1;
        end
        JOB_LOOKUP: begin
          alloc_valid = 1'b1;
        end
        JOB_WALK: begin
          if (candidate_q == 2'd3) begin
            alloc_valid = 1'b1;
            alloc_walker = 1'b1;
            alloc_set = walk_q.paddr[LINE_OFFSET_W +: SET_W];
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign walk_to_memory = alloc_valid && alloc_walker && alloc_granted;

  // Results
  assign fill_error_now = state_q == ENG_IDLE && refill_waiting && refill_error;

  always_comb begin
    probe_done = 1'b0;
    probe_index = mshr_q;
    fill_done = 1'b0;
    fill_index = mshr_q;
    fill_error = 1'b0;
    fill_line = line_q;
    drain_pop = 1'b0;
    drain_error = 1'b0;
    lookup_done = 1'b0;
    lookup_hit = 1'b0;
    lookup_data = hit_row[int'(lookup_address_q[3]) * 64 +: 64];
    lookup_done_address = lookup_address_q;
    lookup_mshr = alloc_index;
    atomic_old = atomic_row_q[int'(lookup_address_q[3]) * 64 +: 64];
    ptw_resp = '0;
    ptw_resp.walk_id = walk_q.walk_id;
    ptw_resp.data = hit_row[int'(walk_q.paddr[3]) * 64 +: 64];
    writeback_valid = 1'b0;
    writeback_line = victim_line_q;
    writeback_data = victim_data;
    evict_valid = 1'b0;
    evict_line = victim_line_q;

    if (fill_error_now) begin
      fill_done = 1'b1;
      fill_index = refill_pick;
      fill_error = 1'b1;
      fill_line = refill_line;
    end
    if (state_q == ENG_DECIDE) begin
      case (job_q)
        JOB_DRAIN: begin
          drain_pop = read_hit;
        end
        JOB_LOOKUP: begin
          lookup_done = (read_hit && !atomic_q) || (!read_hit && alloc_granted);
          lookup_hit = read_hit;
        end
        JOB_WALK: begin
          ptw_resp.valid = read_hit;
        end
        JOB_PROBE: begin
          probe_done = !read_hit && candidate_q == 2'd2;
        end
        default: begin
        end
      endcase
    end
    if (state_q == ENG_ATOMIC_WRITE) begin
      lookup_done = 1'b1;
      lookup_hit = 1'b1;
      lookup_data = atomic_old;
    end
    if (state_q == ENG_EVICT_LAST) begin
      writeback_valid = victim_dirty_q;
      probe_done = (job_q == JOB_PROBE);
      evict_valid = victim_invalidate_q;
    end
    if (state_q == ENG_WRITE_LINE && row_q == 2'd0) begin
      evict_valid = 1'b1;
    end
    if (state_q == ENG_WRITE_LINE && row_q == 2'd3) begin
      fill_done = 1'b1;
    end
    if (drain_wait_q && fill_done && fill_index == drain_mshr_q && fill_error) begin
      drain_pop = 1'b1;
      drain_error = 1'b1;
    end
    if (walk_wait_q && fill_done && fill_index == walk_mshr_q && fill_error) begin
      ptw_resp.valid = 1'b1;
      ptw_resp.access_fault = 1'b1;
    end
  end

endmodule
