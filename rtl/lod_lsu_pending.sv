// Loads that did not finish in E3, kept in stage registers E3 to W that follow
// the stage control. Each waits for store data, a drain, a refill or a retried
// lookup. A device load is read once it is the oldest pending load and its
// bundle the oldest in E4 to W, and an atomic once it is the oldest in W, both
// with the store buffer drained. Results return oldest first. The same
// registers carry store buffer indices for the E5 data and for kills.
module lod_lsu_pending
  import lod_pkg::*;
  import lod_lsu_pkg::*;
(
  input  logic                                  clk,
  input  logic                                  rst_n,
  input  pipe_ctrl_t                            issue_pipe,
  input  runahead_ctrl_t                        runahead_ctrl,

  // E3 decisions
  input  logic [NUM_LS-1:0]                     e3_valid,
  input  logic [NUM_LS-1:0]                     e3_first,
  input  pend_t [NUM_LS-1:0]                    e3_pend,
  input  logic [NUM_LS-1:0]                     e3_sb_valid,
  input  logic [NUM_LS-1:0][SB_INDEX_W-1:0]     e3_sb_index,
  input  logic [NUM_LS-1:0][2:0]                e3_offset,
  input  logic [NUM_LS-1:0][LSU_DWORD_W-1:0]   e3_dword,
  input  logic [NUM_LS-1:0][7:0]                e3_mask,
  input  logic [NUM_LS-1:0]                     e3_runahead_store,
  input  alias_load_t [NUM_LS-1:0]              e3_alias,
  output alias_load_t [LSU_FLIGHT_STAGES-1:0][NUM_LS-1:0] alias_flight,

  // Store buffer
  input  logic [SB_ENTRIES-1:0]                 sb_entry_data_valid,
  input  logic [SB_ENTRIES-1:0]                 sb_entry_data_invalid,
  input  logic [SB_ENTRIES-1:0][XLEN-1:0]       sb_entry_data,
  input  logic [SB_ENTRIES-1:0]                 sb_entry_freed,
  input  logic                                  sb_empty,
  input  logic                                  sb_committed_empty,
  output logic [NUM_LS-1:0]                     sb_data_valid_e5,
  output logic [NUM_LS-1:0]                     sb_data_invalid_e5,
  output logic [NUM_LS-1:0][SB_INDEX_W-1:0]     sb_data_index_e5,
  output logic [NUM_LS-1:0][XLEN-1:0]           sb_data_e5,
  output logic                                  sb_cut_tail,
  output logic [SB_INDEX_W-1:0]                 sb_cut_index,

  // Runahead store cache data
  output logic [NUM_LS-1:0]                     rsc_write_valid_e5,
  output logic [NUM_LS-1:0][LSU_DWORD_W-1:0]   rsc_write_dword_e5,
  output logic [NUM_LS-1:0][7:0]                rsc_write_mask_e5,
  output logic [NUM_LS-1:0][XLEN-1:0]           rsc_write_data_e5,
  output logic [NUM_LS-1:0]                     rsc_write_invalid_e5,
  output logic [NUM_LS-1:0]                     rsc_mark_valid_entry,
  output logic [NUM_LS-1:0][LSU_DWORD_W-1:0]   rsc_mark_dword_entry,
  output logic [NUM_LS-1:0][7:0]                rsc_mark_mask_entry,

  // Store data from issue
  input  ls_data_t [NUM_LS-1:0]                 issue_lsu_e5,

  // Fill engine
  output logic                                  lookup_valid,
  output logic                                  lookup_atomic,
  output logic [PADDR_W-1:0]                    lookup_address,
  output logic [LSU_SET_W-1:0]                  lookup_set,
  input  logic                                  lookup_done,
  input  logic [PADDR_W-1:0]                    lookup_done_address,
  input  logic                                  lookup_hit,
  input  logic [XLEN-1:0]                       lookup_data,
  input  logic [LSU_MSHR_INDEX_W-1:0]           lookup_mshr,
  input  logic [XLEN-1:0]                       atomic_old,
  output logic                                  atomic_write,
  output logic [7:0]                            atomic_mask,
  output logic [XLEN-1:0]                       atomic_data,
  input  logic                                  evict_valid,
  input  logic [LSU_LINE_W-1:0]                 evict_line,

  // MSHRs
  input  logic                                  fill_done,
  input  logic [LSU_MSHR_INDEX_W-1:0]           fill_index,
  input  logic                                  fill_error,
  input  logic [LSU_LINE_W-1:0]                 fill_line,

  // Device reads
  output logic                                  device_read_valid,
  output logic [PADDR_W-1:0]                    device_read_address,
  output logic [1:0]                            device_read_size,
  input  logic                                  device_read_done,
  input  logic [AXI_DATA_W-1:0]                 device_read_data,
  input  logic                                  device_read_error,

  output ls_return_t                            lsu_issue_return,
  output logic [LSU_MSHR_INDEX_W-1:0]           w_miss_mshr,
  output lsu_runahead_t                         lsu_runahead,
  output logic                                  device_sent_w
);

  localparam int unsigned FIRST = int'(ST_E3);
  localparam int unsigned LAST = int'(ST_W);

  pend_record_t [LAST:FIRST][NUM_LS-1:0] record_q;

  // Oldest pending load: W first, LS0 before LS1. The exceptions of its
  // bundle and the LS1 record beside it are picked in the same loop, so no
  // mux indexed by its stage lies on the lookup address.
  logic                 oldest_valid;
  logic [3:0]           oldest_stage;
  logic                 oldest_pipe;
  pend_t                oldest;
  logic                 first_fault;
  logic                 second_fault;
  logic                 second_valid;
  pend_kind_e           second_kind;
  logic [PADDR_W-1:0]   second_paddr;
  logic [LSU_SET_W-1:0] second_set;

  always_comb begin
    oldest_valid = 1'b0;
    oldest_stage = 4'(FIRST);
    oldest_pipe = 1'b0;
    oldest = '0;
    first_fault = 1'b0;
    second_fault = 1'b0;
    second_valid = 1'b0;
    second_kind = PEND_NONE;
    second_paddr = '0;
    second_set = '0;
    for (int s = FIRST; s <= LAST; s++) begin
      for (int p = NUM_LS - 1; p >= 0; p--) begin
        if (record_q[s][p].valid && record_q[s][p].pend.kind != PEND_NONE) begin
          oldest_valid = 1'b1;
          oldest_stage = 4'(s);
          oldest_pipe = 1'(p);
          oldest = record_q[s][p].pend;
          first_fault = record_q[s][0].valid && record_q[s][0].pend.fault.valid;
          second_fault = record_q[s][1].valid && record_q[s][1].pend.fault.valid;
          second_valid = record_q[s][1].valid;
          second_kind = record_q[s][1].pend.kind;
          second_paddr = record_q[s][1].pend.paddr;
          second_set = record_q[s][1].pend.set;
        end
      end
    end
  end

  logic oldest_in_w;
  assign oldest_in_w = oldest_valid && oldest_stage == 4'(LAST);

  // Stage of the oldest bundle in E3 to W, which runahead entry releases
  logic [LAST:FIRST] held_stage;

  logic oldest_held;

  always_comb begin
    logic older;
    older = 1'b0;
    oldest_held = 1'b0;
    for (int s = LAST; s >= FIRST; s--) begin
      held_stage[s] = issue_pipe.valid[s] && !older;
      older = older || issue_pipe.valid[s];
      if (held_stage[s] && oldest_valid && oldest_stage == 4'(s)) begin
        oldest_held = 1'b1;
      end
    end
  end

  // The oldest pending load's bundle leads the pipe from E4 on. Nothing older
  // is left to discard it, and a consumer in its own bundle may hold it in E4
  // or E5, so the device read cannot wait for W.
  logic oldest_leads;

  assign oldest_leads = oldest_held && oldest_stage != 4'(FIRST);

  // Reservation of LR/SC
  logic                  reservation_q;
  logic [LSU_LINE_W-1:0] reservation_line_q;
  logic                  sc_success;

  assign sc_success = reservation_q && reservation_line_q == oldest.paddr[PADDR_W-1:LINE_OFFSET_W];

  // Work of the oldest load with the engine and the bus
  logic atomic_now;
  logic sc_fail_now;

  assign atomic_now = oldest_in_w && oldest.kind == PEND_ATOMIC && sb_empty
                      && !(oldest.op == MEM_SC && !sc_success);
  assign sc_fail_now = oldest_in_w && oldest.kind == PEND_ATOMIC && sb_empty
                       && oldest.op == MEM_SC && !sc_success;

  // A device load that its own bundle discards is answered without a read:
  // LS1 behind an exception of LS0, or either pipe of a native bundle whose
  // other access faulted. A guest LS0 load still reads, because an exception
  // of the second instruction of a pair retires the first.
  logic oldest_discarded;

  assign oldest_discarded = oldest_leads
                            && (oldest_pipe ? first_fault : oldest.native && second_fault);

  // The LS0 device load of a native bundle also waits while the LS1 load can
  // still fault through its refill, because that fault discards the whole
  // bundle. LS1 takes the lookup engine meanwhile, so it never waits on us.
  logic device_waits_partner;
  logic partner_lookup;

  assign device_waits_partner = oldest_leads && !oldest_pipe && oldest.native
                                && oldest.kind == PEND_DEVICE && second_valid
                                && (second_kind == PEND_LOOKUP || second_kind == PEND_REFILL
                                    || second_kind == PEND_DRAIN);
  assign partner_lookup = device_waits_partner && second_kind == PEND_LOOKUP;

  assign lookup_valid = (oldest_valid && oldest.kind == PEND_LOOKUP) || atomic_now || partner_lookup;
  assign lookup_atomic = atomic_now;
  assign lookup_address = partner_lookup ? second_paddr : oldest.paddr;
  assign lookup_set = partner_lookup ? second_set : oldest.set;

  // Stage of the bundle whose device read has been sent, until it leaves W.
  // At most one bundle is marked, because a read goes out only for the
  // oldest bundle in flight.
  logic [LAST:FIRST] sent_q;
  logic [LAST:FIRST] sent_now;

  always_comb begin
    for (int s = FIRST; s <= LAST; s++) begin
      sent_now[s] = sent_q[s] || (device_read_valid && oldest_stage == 4'(s));
    end
  end

  // One device read at a time; the answer to a read whose load was killed is dropped
  logic device_inflight_q;
  logic device_drop_q;
  logic device_answer;

  assign device_read_valid = oldest_leads && oldest.kind == PEND_DEVICE && sb_committed_empty
                             && !device_inflight_q && !runahead_ctrl.active && !oldest_discarded
                             && !device_waits_partner;
  assign device_answer = device_read_done && !device_drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      device_inflight_q <= 1'b0;
      device_drop_q <= 1'b0;
    end else if (device_read_done) begin
      device_inflight_q <= 1'b0;
      device_drop_q <= 1'b0;
    end else begin
      if (device_read_valid) begin
        device_inflight_q <= 1'b1;
      end
      if ((device_inflight_q || device_read_valid) && |(sent_now & issue_pipe.kill[LAST:FIRST])) begin
        device_drop_q <= 1'b1;
      end
    end
  end
  assign device_read_address = oldest.paddr;
  assign device_read_size = oldest.size;

  // Atomic result from the old value
  logic [XLEN-1:0] amo_old;
  logic [XLEN-1:0] amo_operand;
  logic [XLEN-1:0] amo_new;
  logic            amo_word;

  always_comb begin
    amo_word = oldest.size == SIZE_W;
    amo_old = atomic_old >> (8 * int'(oldest.paddr[2:0]));
    amo_operand = oldest.data;
    if (amo_word) begin
      amo_old = {{32{amo_old[31]}}, amo_old[31:0]};
      amo_operand = {{32{oldest.data[31]}}, oldest.data[31:0]};
    end
    case (oldest.op)
      MEM_AMOSWAP, MEM_SC: amo_new = amo_operand;
      MEM_AMOADD:  amo_new = amo_old + amo_operand;
      MEM_AMOXOR:  amo_new = amo_old ^ amo_operand;
      MEM_AMOAND:  amo_new = amo_old & amo_operand;
      MEM_AMOOR:   amo_new = amo_old | amo_operand;
      MEM_AMOMIN:  amo_new = ($signed(amo_old) < $signed(amo_operand)) ? amo_old : amo_operand;
      MEM_AMOMAX:  amo_new = ($signed(amo_old) > $signed(amo_operand)) ? amo_old : amo_operand;
      MEM_AMOMINU: amo_new = (amo_old < amo_operand) ? amo_old : amo_operand;
      MEM_AMOMAXU: amo_new = (amo_old > amo_operand) ? amo_old : amo_operand;
      default:     amo_new = amo_old;
    endcase
    atomic_write = oldest.op != MEM_LR;
    atomic_mask = (amo_word ? 8'h0f : 8'hff) << oldest.paddr[2:0];
    atomic_data = amo_new << (8 * int'(oldest.paddr[2:0]));
  end

  // One record steps forward
  function automatic pend_t advance(pend_t value, logic owner, logic lookup_owner);
    pend_t result;
    result = value;
    case (value.kind)
      PEND_DATA: begin
        if (sb_entry_data_valid[value.sb_index]) begin
          result.kind = PEND_READY;
          result.data = sb_entry_data[value.sb_index];
          result.data_invalid = runahead_ctrl.active && sb_entry_data_invalid[value.sb_index];
        end
      end
      PEND_DRAIN: begin
        result.wait_mask = value.wait_mask & ~sb_entry_freed;
        if (!(|result.wait_mask)) begin
          result.kind = value.device ? PEND_DEVICE : PEND_LOOKUP;
        end
      end
      PEND_LOOKUP, PEND_ATOMIC: begin
        if (owner && value.kind == PEND_ATOMIC && sc_fail_now) begin
          result.kind = PEND_READY;
          result.data = 64'd1;
        end else if (lookup_owner && lookup_done && lookup_done_address == value.paddr) begin
          if (lookup_hit) begin
            result.kind = PEND_READY;
            result.data = lookup_data;
            // atomic results return already shifted down
            if (value.atomic) begin
              result.data = lookup_data >> (8 * int'(value.paddr[2:0]));
            end
            if (value.op == MEM_SC) begin
              result.data = '0;
            end
          end else begin
            result.kind = PEND_REFILL;
            result.mshr = lookup_mshr;
          end
        end
      end
      PEND_REFILL: begin
        if (fill_done && fill_index == value.mshr) begin
          if (fill_error) begin
            result.kind = PEND_READY;
            result.fault.valid = 1'b1;
            result.fault.cause = value.atomic ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
            result.fault.tval = value.vaddr;
          end else begin
            result.kind = value.atomic ? PEND_ATOMIC : PEND_LOOKUP;
          end
        end
      end
      PEND_DEVICE: begin
        // Runahead never reads a device; a read already sent still answers
        if (runahead_ctrl.active && !(owner && device_inflight_q)) begin
          result.kind = PEND_READY;
          result.data_invalid = 1'b1;
        end else if (owner && device_answer) begin
          result.kind = PEND_READY;
          result.data = device_read_data[int'(value.paddr[3]) * 64 +: 64];
          if (device_read_error) begin
            result.fault.valid = 1'b1;
            result.fault.cause = EXC_LOAD_ACCESS;
            result.fault.tval = value.vaddr;
          end
        end else if (owner && oldest_discarded && !device_inflight_q) begin
          result.kind = PEND_READY;
          result.data = '0;
        end
      end
      default: begin
      end
    endcase
    return result;
  endfunction

  // Return
  always_comb begin
    lsu_issue_return = '0;
    lsu_issue_return.valid = oldest_valid && oldest.kind == PEND_READY;
    lsu_issue_return.pipe = oldest_pipe;
    lsu_issue_return.data = align_load(oldest.data, oldest.paddr[2:0], oldest.size,
                                       oldest.is_unsigned, oldest.nan_box, oldest.atomic);
    lsu_issue_return.data_invalid = oldest.data_invalid;
    lsu_issue_return.fault = oldest.fault;
  end

  // Stage registers: each record is updated in place, then moves with its bundle
  pend_record_t [LAST:FIRST][NUM_LS-1:0] current;

  always_comb begin
    for (int s = FIRST; s <= LAST; s++) begin
      for (int p = 0; p < NUM_LS; p++) begin
        logic owner;
        logic lookup_owner;
        owner = oldest_valid && s == int'(oldest_stage) && p == int'(oldest_pipe);
        lookup_owner = partner_lookup ? s == int'(oldest_stage) && p == 1 : owner;
        if (s == FIRST && e3_first[p]) begin
          current[s][p].valid = e3_valid[p];
          current[s][p].pend = e3_pend[p];
          current[s][p].sb_valid = e3_sb_valid[p];
          current[s][p].sb_index = e3_sb_index[p];
          current[s][p].offset = e3_offset[p];
          current[s][p].dword = e3_dword[p];
          current[s][p].mask = e3_mask[p];
          current[s][p].runahead_store = e3_runahead_store[p];
          current[s][p].alias_load = e3_alias[p];
        end else begin
          current[s][p] = record_q[s][p];
        end
        current[s][p].pend = advance(current[s][p].pend, owner, lookup_owner);
        if (owner && lsu_issue_return.valid) begin
          current[s][p].pend.kind = PEND_NONE;
        end
        // At runahead entry issue marks the pending loads of the held bundle
        // invalid itself, so they are dropped here without a return. Its
        // stores that still wait for data write it to the runahead store cache.
        if (runahead_ctrl.enter && held_stage[s]) begin
          current[s][p].pend.kind = PEND_NONE;
          if (s <= int'(ST_E5) && current[s][p].valid && current[s][p].sb_valid) begin
            current[s][p].runahead_store = 1'b1;
          end
        end
        // In runahead a younger bundle no longer waits for its refill or for
        // a drain: the load returns invalid, and the refill only fills the cache
        if ((runahead_ctrl.active || runahead_ctrl.enter) && current[s][p].valid
            && (current[s][p].pend.kind == PEND_REFILL || current[s][p].pend.kind == PEND_DRAIN)) begin
          current[s][p].pend.kind = PEND_READY;
          current[s][p].pend.data_invalid = 1'b1;
        end
        // AMO operand and SC data come with the store data in E5
        if (s == int'(ST_E5) && issue_lsu_e5[p].valid && current[s][p].pend.atomic) begin
          current[s][p].pend.data = issue_lsu_e5[p].data;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_q <= '0;
    end else begin
      for (int s = FIRST; s <= LAST; s++) begin
        for (int p = 0; p < NUM_LS; p++) begin
          if (issue_pipe.hold[s]) begin
            record_q[s][p] <= issue_pipe.kill[s] ? '0 : current[s][p];
          end else if (s == FIRST) begin
            record_q[s][p] <= '0;
          end else if (issue_pipe.valid[s - 1] && !issue_pipe.hold[s - 1]
                       && !issue_pipe.kill[s - 1]) begin
            record_q[s][p] <= current[s-1][p];
          end else begin
            record_q[s][p] <= '0;
          end
        end
      end
    end
  end

  // Store data in E5, to the store buffer or the runahead store cache
  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      sb_data_valid_e5[p] = record_q[ST_E5][p].valid && record_q[ST_E5][p].sb_valid
                            && issue_lsu_e5[p].valid;
      sb_data_invalid_e5[p] = issue_lsu_e5[p].data_invalid && runahead_ctrl.active;
      sb_data_index_e5[p] = record_q[ST_E5][p].sb_index;
      sb_data_e5[p] = issue_lsu_e5[p].data << (8 * int'(record_q[ST_E5][p].offset));
      rsc_write_valid_e5[p] = record_q[ST_E5][p].valid && record_q[ST_E5][p].runahead_store
                              && issue_lsu_e5[p].valid && runahead_ctrl.active;
      rsc_write_dword_e5[p] = record_q[ST_E5][p].dword;
      rsc_write_mask_e5[p] = record_q[ST_E5][p].mask;
      rsc_write_data_e5[p] = sb_data_e5[p];
      rsc_write_invalid_e5[p] = issue_lsu_e5[p].data_invalid;
    end
  end

  // The held bundle's stores take their runahead store cache entries at entry,
  // in a cycle when no runahead store marks one in E3
  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      rsc_mark_valid_entry[p] = 1'b0;
      rsc_mark_dword_entry[p] = '0;
      rsc_mark_mask_entry[p] = '0;
      for (int s = FIRST; s <= int'(ST_E5); s++) begin
        if (held_stage[s]) begin
          rsc_mark_valid_entry[p] = runahead_ctrl.enter && current[s][p].valid && current[s][p].sb_valid;
          rsc_mark_dword_entry[p] = current[s][p].dword;
          rsc_mark_mask_entry[p] = current[s][p].mask;
        end
      end
    end
  end

  // Entries of killed bundles: cut the tail back to the oldest killed store.
  // W is left out because its stores are either committed or discarded by
  // commit in the same cycle, and a cut there would drop a committing store.
  always_comb begin
    sb_cut_tail = 1'b0;
    sb_cut_index = '0;
    for (int s = FIRST; s < LAST; s++) begin
      for (int p = NUM_LS - 1; p >= 0; p--) begin
        if (record_q[s][p].valid && record_q[s][p].sb_valid && issue_pipe.kill[s]) begin
          sb_cut_tail = 1'b1;
          sb_cut_index = record_q[s][p].sb_index;
        end
      end
    end
  end

  // Protected loads on their way to the alias table
  always_comb begin
    for (int s = 0; s < LSU_FLIGHT_STAGES; s++) begin
      for (int p = 0; p < NUM_LS; p++) begin
        alias_flight[s][p] = record_q[FIRST + 1 + s][p].alias_load;
        alias_flight[s][p].protect = record_q[FIRST + 1 + s][p].valid
                                     && record_q[FIRST + 1 + s][p].alias_load.protect;
      end
    end
  end

  // Reservation and runahead trigger
  logic                  trigger_q;
  logic                  trigger_arrived_q;
  logic [LSU_LINE_W-1:0] trigger_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reservation_q <= 1'b0;
      reservation_line_q <= '0;
      trigger_q <= 1'b0;
      trigger_arrived_q <= 1'b0;
      trigger_line_q <= '0;
    end else begin
      if (lookup_done && lookup_hit && lookup_done_address == oldest.paddr
          && oldest.kind == PEND_ATOMIC && oldest.op == MEM_LR) begin
        reservation_q <= 1'b1;
        reservation_line_q <= oldest.paddr[PADDR_W-1:LINE_OFFSET_W];
      end
      if ((oldest_in_w && oldest.kind == PEND_ATOMIC && oldest.op == MEM_SC
           && (sc_fail_now || (lookup_done && lookup_hit)))
          || issue_pipe.kill[ST_W]
          || (evict_valid && evict_line == reservation_line_q)) begin
        reservation_q <= 1'b0;
      end
      // A line that arrived by the time of entry is reported in the next cycle
      if (runahead_ctrl.enter) begin
        trigger_q <= 1'b1;
        trigger_line_q <= oldest.paddr[PADDR_W-1:LINE_OFFSET_W];
        trigger_arrived_q <= !(oldest_held && oldest.kind == PEND_REFILL)
                             || (fill_done && fill_line == oldest.paddr[PADDR_W-1:LINE_OFFSET_W]);
      end else if (runahead_ctrl.exit || lsu_runahead.trigger_returned) begin
        trigger_q <= 1'b0;
        trigger_arrived_q <= 1'b0;
      end
    end
  end

  // A bundle whose device read has been sent must not be discarded. No
  // runahead starts while it is in flight, because the rollback would read
  // the device a second time, and commit takes no interrupt in front of it.
  // The mark moves with the bundle like the records.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else begin
      for (int s = FIRST; s <= LAST; s++) begin
        if (issue_pipe.hold[s]) begin
          sent_q[s] <= sent_now[s] && !issue_pipe.kill[s];
        end else if (s == FIRST) begin
          sent_q[s] <= 1'b0;
        end else begin
          sent_q[s] <= sent_now[s-1] && issue_pipe.valid[s-1] && !issue_pipe.hold[s-1]
                       && !issue_pipe.kill[s-1];
        end
      end
    end
  end

  assign device_sent_w = sent_q[LAST];

  assign lsu_runahead.w_miss_wait = oldest_in_w && oldest.kind == PEND_REFILL && !sent_q[LAST];
  // The runahead control matches the stage with the held bundle, which keeps
  // the pipe control off the entry path
  assign lsu_runahead.oldest_miss_wait = oldest_valid && oldest.kind == PEND_REFILL && !(|sent_q);
  assign lsu_runahead.oldest_stage = stage_e'(oldest_stage);
  assign w_miss_mshr = oldest.mshr;
  assign lsu_runahead.trigger_returned = trigger_q
                                         && (trigger_arrived_q
                                             || (fill_done && fill_line == trigger_line_q));

  // Region numbers and the wait details of the oldest are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{issue_pipe.region, oldest.wait_mask, oldest.sb_index,
                          oldest.vaddr, oldest.device};
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [XLEN-1:0] align_load(logic [XLEN-1:0] dword, logic [2:0] offset,
                                                 mem_size_e size, logic is_unsigned, logic nan_box,
                                                 logic aligned);
    logic [XLEN-1:0] shifted;
    shifted = aligned ? dword : (dword >> (8 * int'(offset)));
    case (size)
      SIZE_B: return is_unsigned ? {56'd0, shifted[7:0]} : {{56{shifted[7]}}, shifted[7:0]};
      SIZE_H: return is_unsigned ? {48'd0, shifted[15:0]} : {{48{shifted[15]}}, shifted[15:0]};
      SIZE_W: return nan_box ? {32'hffff_ffff, shifted[31:0]}
                             : is_unsigned ? {32'd0, shifted[31:0]}
                                           : {{32{shifted[31]}}, shifted[31:0]};
      default: return shifted;
    endcase
  endfunction

endmodule
