// Fill engine: the one agent besides the pipes that uses the D-cache ports.
// One job at a time, it performs refills with victim writeback, synonym probes
// before a miss goes to the bus, walker reads, retried lookups and atomics of
// pending loads, store drains by read-modify-write, and cleans. Reads use
// copy 0 and writes go to both copies, so the copies stay identical. A drain or
// walk that misses waits on its MSHR without holding the engine. The tag
// compare and the array, MSHR and result outputs are built in their own
// modules from the engine registers kept here.
module lod_lsu_fill
  import lod_pkg::*;
  import lod_lsu_fill_pkg::*;
#(
  localparam int unsigned LINE_W = PADDR_W - LINE_OFFSET_W,
  localparam int unsigned SET_W = 8,
  localparam int unsigned WAYS = 4,
  localparam int unsigned TAG_W = PPN_W,
  localparam int unsigned ROW_W = 128,
  localparam int unsigned ENTRIES = NUM_MSHRS + 2,
  localparam int unsigned INDEX_W = $clog2(ENTRIES),
  localparam int unsigned DWORD_W = PADDR_W - 3
) (
  input  logic                               clk,
  input  logic                               rst_n,

  // Array ports
  output logic [NUM_LS-1:0]                  port_enable,
  output logic [NUM_LS-1:0]                  port_tag_write,
  output logic [NUM_LS-1:0][WAYS-1:0]        port_data_write,
  output logic [SET_W-1:0]                   port_set,
  output logic [1:0]                         port_row,
  output logic [WAYS-1:0][TAG_W-1:0]         tag_write_data,
  output logic [ROW_W-1:0]                   data_write_data,
  input  logic [WAYS-1:0][TAG_W-1:0]         tag_read_data,
  input  logic [WAYS-1:0][ROW_W-1:0]         data_read_data,
  output logic [SET_W-1:0]                   state_set,
  input  logic [WAYS-1:0]                    state_valid,
  input  logic [WAYS-1:0]                    state_dirty,
  output logic                               state_write,
  output logic [WAYS-1:0]                    state_write_way,
  output logic                               state_write_valid,
  output logic                               state_write_dirty,
  output logic                               mark_write,
  output logic                               mark_write_value,

  // MSHRs
  output logic                               alloc_valid,
  output logic [LINE_W-1:0]                  alloc_line,
  output logic [SET_W-1:0]                   alloc_set,
  output logic                               alloc_walker,
  output logic                               alloc_walk_id,
  input  logic                               alloc_granted,
  input  logic [INDEX_W-1:0]                 alloc_index,
  input  logic [ENTRIES-1:0]                 entry_probe,
  input  logic [ENTRIES-1:0]                 entry_filled,
  input  logic [ENTRIES-1:0]                 entry_error,
  input  logic [ENTRIES-1:0][LINE_W-1:0]     entry_line,
  input  logic [ENTRIES-1:0][SET_W-1:0]      entry_set,
  input  logic [ENTRIES-1:0][LINE_BYTES*8-1:0] entry_data,
  input  logic [ENTRIES-1:0]                 entry_prefetch,
  output logic                               probe_done,
  output logic [INDEX_W-1:0]                 probe_index,
  output logic                               fill_done,
  output logic [INDEX_W-1:0]                 fill_index,
  output logic                               fill_error,
  output logic [LINE_W-1:0]                  fill_line,

  // Writeback buffer
  output logic                               writeback_valid,
  output logic [LINE_W-1:0]                  writeback_line,
  output logic [LINE_BYTES*8-1:0]            writeback_data,
  input  logic                               writeback_ready,
  input  logic                               writeback_idle,

  // Store drain
  input  logic                               drain_ready,
  input  logic [DWORD_W-1:0]                 drain_dword,
  input  logic [SET_W-1:0]                   drain_set,
  input  logic [7:0]                         drain_mask,
  input  logic [XLEN-1:0]                    drain_data,
  output logic                               drain_pop,
  output logic                               drain_error,

  // Retried lookup or atomic of the oldest pending load
  input  logic                               lookup_valid,
  input  logic                               lookup_atomic,
  input  logic [PADDR_W-1:0]                 lookup_address,
  input  logic [SET_W-1:0]                   lookup_set,
  output logic                               lookup_done,
  output logic [PADDR_W-1:0]                 lookup_done_address,
  output logic                               lookup_hit,
  output logic [XLEN-1:0]                    lookup_data,
  output logic [INDEX_W-1:0]                 lookup_mshr,
  output logic [XLEN-1:0]                    atomic_old,
  input  logic                               atomic_write,
  input  logic [7:0]                         atomic_mask,
  input  logic [XLEN-1:0]                    atomic_data,

  // Walker reads
  input  ptw_req_t                           ptw_req,
  output logic                               ptw_ready,
  output ptw_resp_t                          ptw_resp,
  output logic                               walk_to_memory,

  // Cleans
  input  logic                               clean_all,
  input  logic                               clean_line,
  input  logic [PADDR_W-1:0]                 clean_address,
  input  logic                               clean_line_blocked,
  output logic                               clean_done,

  // Lines leaving the cache, for the reservation
  output logic                               evict_valid,
  output logic [LINE_W-1:0]                  evict_line,

  output logic                               busy_write,
  output logic [SET_W-1:0]                   busy_write_set
);

  engine_state_e          state_q;
  job_e                   job_q;
  logic [INDEX_W-1:0]     mshr_q;
  logic [SET_W-1:0]       set_q;
  logic [1:0]             row_q;
  logic [1:0]             candidate_q;
  logic [TAG_W-1:0]       tag_q;
  logic [LINE_W-1:0]      line_q;
  logic [WAYS-1:0]        victim_q;
  logic [LINE_W-1:0]      victim_line_q;
  logic                   victim_invalidate_q;
  logic                   victim_dirty_q;
  logic [WAYS-1:0][TAG_W-1:0] tags_q;
  logic                   walk_pending_q;
  logic                   walk_wait_q;
  logic [INDEX_W-1:0]     walk_mshr_q;
  ptw_req_t               walk_q;
  logic                   drain_wait_q;
  logic [INDEX_W-1:0]     drain_mshr_q;
  logic                   clean_all_q;
  logic                   clean_line_q;
  logic                   clean_all_seen_q;
  logic                   clean_line_seen_q;
  logic [PADDR_W-1:0]     clean_address_q;
  logic [SET_W+2:0]       sweep_q;
  logic [ROW_W-1:0]       atomic_row_q;
  logic [1:0]             atomic_way_q;
  logic                   atomic_q;
  logic [PADDR_W-1:0]     lookup_address_q;


  // Waiting refills and probes
  logic                    refill_waiting;
  logic [INDEX_W-1:0]      refill_pick;
  logic                    refill_error;
  logic [LINE_W-1:0]       refill_line;
  logic [SET_W-1:0]        refill_set;
  logic                    probe_waiting;
  logic [INDEX_W-1:0]      probe_pick;
  logic [LINE_W-1:0]       probe_line;
  logic [SET_W-1:0]        probe_set;
  logic [LINE_BYTES*8-1:0] fill_data;

  lod_lsu_fill_select u_select (
    .entry_probe    (entry_probe),
    .entry_filled   (entry_filled),
    .entry_error    (entry_error),
    .entry_line     (entry_line),
    .entry_set      (entry_set),
    .entry_data     (entry_data),
    .refill_waiting (refill_waiting),
    .refill_pick    (refill_pick),
    .refill_error   (refill_error),
    .refill_line    (refill_line),
    .refill_set     (refill_set),
    .probe_waiting  (probe_waiting),
    .probe_pick     (probe_pick),
    .probe_line     (probe_line),
    .probe_set      (probe_set),
    .data_index     (mshr_q),
    .data           (fill_data)
  );

  // Read results and merged rows
  logic [WAYS-1:0]  way_match;
  logic             read_hit;
  logic [1:0]       hit_way;
  logic [ROW_W-1:0] hit_row;
  logic [ROW_W-1:0] drain_row;
  logic [ROW_W-1:0] atomic_row;

  lod_lsu_fill_read u_read (
    .state_valid    (state_valid),
    .tag_read_data  (tag_read_data),
    .data_read_data (data_read_data),
    .tag_q          (tag_q),
    .way_match      (way_match),
    .read_hit       (read_hit),
    .hit_way        (hit_way),
    .hit_row        (hit_row),
    .drain_upper    (drain_dword[0]),
    .drain_mask     (drain_mask),
    .drain_data     (drain_data),
    .drain_row      (drain_row),
    .atomic_row_q   (atomic_row_q),
    .atomic_upper   (lookup_address_q[3]),
    .atomic_mask    (atomic_mask),
    .atomic_data    (atomic_data),
    .atomic_row     (atomic_row)
  );

  // Victim choice and eviction rows
  logic [1:0]             refill_way;
  logic                   victim_advance;
  logic [LINE_BYTES*8-1:0] victim_data;

  assign victim_advance = state_q == ENG_DECIDE && job_q == JOB_REFILL
                          && (!(state_valid[refill_way] && state_dirty[refill_way])
                              || writeback_ready);

  lod_lsu_victim u_victim (
    .clk            (clk),
    .rst_n          (rst_n),
    .state_valid    (state_valid),
    .refill_way     (refill_way),
    .advance        (victim_advance),
    .victim         (victim_q),
    .evict_read     (state_q == ENG_EVICT),
    .evict_row      (row_q),
    .data_read_data (data_read_data),
    .victim_data    (victim_data)
  );

  // Next candidate set of a probe: the two bits above the page offset step
  function automatic logic [SET_W-1:0] next_candidate(logic [SET_W-1:0] set);
    return {set[SET_W-1:SET_W-2] + 2'd1, set[SET_W-3:0]};
  endfunction

  logic probe_more;
  assign probe_more = state_q == ENG_DECIDE && !read_hit
                      && ((job_q == JOB_PROBE && candidate_q != 2'd2)
                          || ((job_q == JOB_WALK || job_q == JOB_CLEAN_LINE) && candidate_q != 2'd3));

  // An atomic writes its row unless it is an LR
  logic atomic_store;
  assign atomic_store = state_q == ENG_ATOMIC_WRITE && atomic_write;

  // Ports, MSHR allocation and results
  logic             fill_error_now;
  logic [SET_W-1:0] probe_next_set;

  assign probe_next_set = next_candidate(set_q);

  lod_lsu_fill_drive u_drive (
    .state_q             (state_q),
    .job_q               (job_q),
    .mshr_q              (mshr_q),
    .set_q               (set_q),
    .row_q               (row_q),
    .candidate_q         (candidate_q),
    .line_q              (line_q),
    .tags_q              (tags_q),
    .victim_q            (victim_q),
    .victim_line_q       (victim_line_q),
    .victim_invalidate_q (victim_invalidate_q),
    .victim_dirty_q      (victim_dirty_q),
    .walk_q              (walk_q),
    .walk_wait_q         (walk_wait_q),
    .walk_mshr_q         (walk_mshr_q),
    .drain_wait_q        (drain_wait_q),
    .drain_mshr_q        (drain_mshr_q),
    .atomic_row_q        (atomic_row_q),
    .atomic_way_q        (atomic_way_q),
    .atomic_q            (atomic_q),
    .lookup_address_q    (lookup_address_q),
    .read_hit            (read_hit),
    .hit_way             (hit_way),
    .hit_row             (hit_row),
    .drain_row           (drain_row),
    .atomic_row          (atomic_row),
    .atomic_store        (atomic_store),
    .probe_more          (probe_more),
    .probe_next_set      (probe_next_set),
    .fill_data           (fill_data),
    .victim_data         (victim_data),
    .refill_waiting      (refill_waiting),
    .refill_pick         (refill_pick),
    .refill_error        (refill_error),
    .refill_line         (refill_line),
    .entry_prefetch      (entry_prefetch),
    .port_enable         (port_enable),
    .port_tag_write      (port_tag_write),
    .port_data_write     (port_data_write),
    .port_set            (port_set),
    .port_row            (port_row),
    .tag_write_data      (tag_write_data),
    .data_write_data     (data_write_data),
    .state_set           (state_set),
    .state_write         (state_write),
    .state_write_way     (state_write_way),
    .state_write_valid   (state_write_valid),
    .state_write_dirty   (state_write_dirty),
    .mark_write          (mark_write),
    .mark_write_value    (mark_write_value),
    .busy_write          (busy_write),
    .busy_write_set      (busy_write_set),
    .alloc_valid         (alloc_valid),
    .alloc_line          (alloc_line),
    .alloc_set           (alloc_set),
    .alloc_walker        (alloc_walker),
    .alloc_walk_id       (alloc_walk_id),
    .alloc_granted       (alloc_granted),
    .alloc_index         (alloc_index),
    .walk_to_memory      (walk_to_memory),
    .probe_done          (probe_done),
    .probe_index         (probe_index),
    .fill_error_now      (fill_error_now),
    .fill_done           (fill_done),
    .fill_index          (fill_index),
    .fill_error          (fill_error),
    .fill_line           (fill_line),
    .drain_pop           (drain_pop),
    .drain_error         (drain_error),
    .lookup_done         (lookup_done),
    .lookup_done_address (lookup_done_address),
    .lookup_hit          (lookup_hit),
    .lookup_data         (lookup_data),
    .lookup_mshr         (lookup_mshr),
    .atomic_old          (atomic_old),
    .ptw_resp            (ptw_resp),
    .writeback_valid     (writeback_valid),
    .writeback_line      (writeback_line),
    .writeback_data      (writeback_data),
    .evict_valid         (evict_valid),
    .evict_line          (evict_line)
  );

  // Job selection
  logic idle_pick;
  job_e idle_job;

  always_comb begin
    idle_pick = 1'b1;
    idle_job = JOB_REFILL;
    if (refill_waiting) begin
      idle_job = JOB_REFILL;
    end else if (probe_waiting) begin
      idle_job = JOB_PROBE;
    end else if (walk_pending_q && !walk_wait_q) begin
      idle_job = JOB_WALK;
    end else if (lookup_valid) begin
      idle_job = JOB_LOOKUP;
    end else if (drain_ready && !drain_wait_q) begin
      idle_job = JOB_DRAIN;
    end else if (clean_all_q && writeback_ready) begin
      idle_job = JOB_CLEAN_ALL;
    end else if (clean_line_q && !clean_line_blocked && writeback_ready) begin
      idle_job = JOB_CLEAN_LINE;
    end else begin
      idle_pick = 1'b0;
    end
  end

  assign ptw_ready = !walk_pending_q;

  // Sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ENG_IDLE;
      job_q <= JOB_REFILL;
      mshr_q <= '0;
      set_q <= '0;
      row_q <= '0;
      candidate_q <= '0;
      tag_q <= '0;
      line_q <= '0;
      walk_pending_q <= 1'b0;
      walk_wait_q <= 1'b0;
      walk_mshr_q <= '0;
      drain_wait_q <= 1'b0;
      drain_mshr_q <= '0;
      clean_all_q <= 1'b0;
      clean_line_q <= 1'b0;
      clean_all_seen_q <= 1'b0;
      clean_line_seen_q <= 1'b0;
      sweep_q <= '0;
      victim_dirty_q <= 1'b0;
      victim_invalidate_q <= 1'b0;
      atomic_q <= 1'b0;
    end else begin
      if (ptw_req.valid && ptw_ready) begin
        walk_pending_q <= 1'b1;
      end
      // A clean request may be held until its done pulse: start on its first cycle
      clean_all_seen_q <= clean_all;
      clean_line_seen_q <= clean_line;
      if (clean_all && !clean_all_seen_q) begin
        clean_all_q <= 1'b1;
        sweep_q <= '0;
      end
      if (clean_line && !clean_line_seen_q) begin
        clean_line_q <= 1'b1;
      end
      if (drain_wait_q && fill_done && fill_index == drain_mshr_q) begin
        drain_wait_q <= 1'b0;
      end
      if (walk_wait_q && fill_done && fill_index == walk_mshr_q) begin
        walk_wait_q <= 1'b0;
        if (fill_error) begin
          walk_pending_q <= 1'b0;
        end
      end

      case (state_q)
        ENG_IDLE: begin
          candidate_q <= '0;
          atomic_q <= 1'b0;
          if (idle_pick && !fill_error_now) begin
            job_q <= idle_job;
            row_q <= '0;
            state_q <= ENG_READ;
            case (idle_job)
              JOB_REFILL: begin
                mshr_q <= refill_pick;
                set_q <= refill_set;
                line_q <= refill_line;
                tag_q <= refill_line[LINE_W-1 -: TAG_W];
              end
              JOB_PROBE: begin
                mshr_q <= probe_pick;
                set_q <= next_candidate(probe_set);
                line_q <= probe_line;
                tag_q <= probe_line[LINE_W-1 -: TAG_W];
              end
              JOB_WALK: begin
                set_q <= {2'd0, walk_q.paddr[LINE_OFFSET_W +: SET_W-2]};
                row_q <= walk_q.paddr[5:4];
                line_q <= walk_q.paddr[PADDR_W-1:LINE_OFFSET_W];
                tag_q <= walk_q.paddr[PADDR_W-1:PAGE_OFFSET_W];
              end
              JOB_LOOKUP: begin
                set_q <= lookup_set;
                row_q <= lookup_address[5:4];
                line_q <= lookup_address[PADDR_W-1:LINE_OFFSET_W];
                tag_q <= lookup_address[PADDR_W-1:PAGE_OFFSET_W];
                atomic_q <= lookup_atomic;
                lookup_address_q <= lookup_address;
              end
              JOB_DRAIN: begin
                set_q <= drain_set;
                row_q <= drain_dword[2:1];
                line_q <= drain_dword[DWORD_W-1:3];
                tag_q <= drain_dword[DWORD_W-1 -: TAG_W];
              end
              JOB_CLEAN_ALL: begin
                set_q <= sweep_q[SET_W+1:2];
                candidate_q <= sweep_q[1:0];
                if (sweep_q[SET_W+2]) begin
                  state_q <= ENG_CLEAN_WAIT;
                  clean_all_q <= 1'b0;
                end
              end
              default: begin
                set_q <= {2'd0, clean_address_q[LINE_OFFSET_W +: SET_W-2]};
                line_q <= clean_address_q[PADDR_W-1:LINE_OFFSET_W];
                tag_q <= clean_address_q[PADDR_W-1:PAGE_OFFSET_W];
              end
            endcase
          end
        end

        ENG_READ: begin
          state_q <= ENG_DECIDE;
        end

        ENG_DECIDE: begin
          tags_q <= tag_read_data;
          state_q <= ENG_IDLE;
          if (probe_more) begin
            candidate_q <= candidate_q + 2'd1;
            set_q <= next_candidate(set_q);
            state_q <= ENG_DECIDE;
          end else begin
            case (job_q)
              JOB_REFILL: begin
                victim_q <= WAYS'(1) << refill_way;
                victim_line_q <= {tag_read_data[refill_way], set_q[SET_W-3:0]};
                tags_q[refill_way] <= tag_q;
                victim_invalidate_q <= 1'b0;
                victim_dirty_q <= state_valid[refill_way] && state_dirty[refill_way];
                row_q <= '0;
                if (state_valid[refill_way] && state_dirty[refill_way]) begin
                  state_q <= writeback_ready ? ENG_EVICT : ENG_READ;
                end else begin
                  state_q <= ENG_WRITE_LINE;
                  victim_line_q <= {tag_read_data[refill_way], set_q[SET_W-3:0]};
                end
              end
              JOB_PROBE, JOB_CLEAN_LINE: begin
                if (read_hit) begin
                  victim_q <= way_match;
                  victim_line_q <= line_q;
                  victim_invalidate_q <= (job_q == JOB_PROBE) || state_dirty[hit_way];
                  victim_dirty_q <= state_dirty[hit_way];
                  row_q <= '0;
                  if (state_dirty[hit_way] && !writeback_ready) begin
                    state_q <= ENG_READ;
                  end else if (state_dirty[hit_way] || job_q == JOB_PROBE) begin
                    state_q <= ENG_EVICT;
                  end else begin
                    clean_line_q <= 1'b0;
                    state_q <= ENG_CLEAN_WAIT;
                  end
                end else if (job_q == JOB_CLEAN_LINE) begin
                  clean_line_q <= 1'b0;
                  state_q <= ENG_CLEAN_WAIT;
                end
              end
              JOB_WALK: begin
                if (read_hit) begin
                  walk_pending_q <= 1'b0;
                end else if (alloc_granted) begin
                  walk_wait_q <= 1'b1;
                  walk_mshr_q <= alloc_index;
                end
              end
              JOB_LOOKUP: begin
                if (read_hit && atomic_q) begin
                  atomic_row_q <= hit_row;
                  atomic_way_q <= hit_way;
                  state_q <= ENG_ATOMIC_WRITE;
                end
              end
              JOB_DRAIN: begin
                if (!read_hit && alloc_granted) begin
                  drain_wait_q <= 1'b1;
                  drain_mshr_q <= alloc_index;
                end
              end
              default: begin
                // clean sweep, one way per visit
                if (state_valid[candidate_q] && state_dirty[candidate_q]) begin
                  if (writeback_ready) begin
                    victim_q <= WAYS'(1) << candidate_q;
                    victim_line_q <= {tag_read_data[candidate_q], set_q[SET_W-3:0]};
                    victim_invalidate_q <= 1'b1;
                    victim_dirty_q <= 1'b1;
                    row_q <= '0;
                    state_q <= ENG_EVICT;
                    sweep_q <= sweep_q + (SET_W+3)'(1);
                  end
                end else begin
                  sweep_q <= sweep_q + (SET_W + 3)'(1);
                end
              end
            endcase
          end
        end

        ENG_EVICT: begin
          row_q <= row_q + 2'd1;
          if (row_q == 2'd3) begin
            state_q <= ENG_EVICT_LAST;
          end
        end

        ENG_EVICT_LAST: begin
          row_q <= '0;
          state_q <= (job_q == JOB_REFILL) ? ENG_WRITE_LINE : ENG_IDLE;
          if (job_q == JOB_CLEAN_LINE) begin
            clean_line_q <= 1'b0;
            state_q <= ENG_CLEAN_WAIT;
          end
        end

        ENG_WRITE_LINE: begin
          row_q <= row_q + 2'd1;
          if (row_q == 2'd3) begin
            state_q <= ENG_IDLE;
          end
        end

        ENG_ATOMIC_WRITE: begin
          state_q <= ENG_IDLE;
        end

        default: begin
          if (writeback_idle) begin
            state_q <= ENG_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (ptw_req.valid && ptw_ready) begin
      walk_q <= ptw_req;
    end
    if (clean_line && !clean_line_seen_q) begin
      clean_address_q <= clean_address;
    end
  end

  assign clean_done = (state_q == ENG_CLEAN_WAIT) && writeback_idle;

  // Byte offsets below the dword and the walker's flags are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{lookup_address[3:0], walk_q.valid, walk_q.bitmap,
                           clean_address_q[LINE_OFFSET_W-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
