// The two load/store pipes from E1 to E3. E1 adds the address, E2 translates
// it, reads the arrays of the pipe's own D-cache copy and picks a store buffer
// entry, and E3 checks hits, forwards, allocates store buffer entries and MSHRs
// and decides each access. A load that cannot finish in E3 hands its record to
// the pending stage registers.
module lod_lsu_pipe
  import lod_pkg::*;
  import lod_lsu_pkg::*;
(
  input  logic                                      clk,
  input  logic                                      rst_n,
  input  csr_cfg_t                                  csr_cfg,
  input  pipe_ctrl_t                                issue_pipe,
  input  runahead_ctrl_t                            runahead_ctrl,
  input  ls_req_t [NUM_LS-1:0]                      issue_lsu_e1,
  input  pf_name_t [NUM_LS-1:0]                     name_is,
  input  logic                                      w_long_wait,
  output ls_resp_t [NUM_LS-1:0]                     lsu_issue_e3,
  output logic                                      e2_stall_any,
  output logic                                      e3_stall_any,

  // DTLB requests and fills
  output tlb_req_t [NUM_LS-1:0]                     lsu_mmu_dtlb_req,
  output logic [NUM_LS-1:0]                         lsu_mmu_dtlb_bare,
  input  logic [NUM_LS-1:0]                         mmu_lsu_dtlb_ready,
  input  tlb_fill_t                                 mmu_lsu_dtlb_fill,
  input  tlb_flush_t                                mmu_tlb_flush,
  input  logic                                      walk_to_memory,

  // Array reads
  output logic [NUM_LS-1:0][LSU_SET_W-1:0]          read_set,
  output logic [NUM_LS-1:0][1:0]                    read_row,
  input  logic [NUM_LS-1:0]                         read_granted,
  input  logic [NUM_LS-1:0][LSU_WAYS-1:0][LSU_TAG_W-1:0] tag_read_data,
  input  logic [NUM_LS-1:0][LSU_WAYS-1:0][LSU_ROW_W-1:0] data_read_data,
  output logic [NUM_LS-1:0][LSU_SET_W-1:0]          state_read_set,
  input  logic [NUM_LS-1:0][LSU_WAYS-1:0]           state_read_valid,
  input  logic [NUM_LS-1:0][LSU_WAYS-1:0]           state_read_mark,

  // Prefetcher: tag checks on idle ports, training, and marked lines used
  input  logic                                      pf_read_valid,
  input  logic [LSU_SET_W-1:0]                      pf_read_set,
  output logic [NUM_LS-1:0]                         pf_read_taken,
  output pf_event_t [NUM_LS-1:0]                    pf_event_e3,
  output logic [NUM_LS-1:0]                         mark_clear,
  output logic [NUM_LS-1:0][LSU_SET_W-1:0]          mark_clear_set,
  output logic [NUM_LS-1:0][LSU_WAYS-1:0]           mark_clear_way,
  output logic [PF_USED_W-1:0]                      used_hit,

  // Writes on their way to a set
  input  logic                                      engine_busy_write,
  input  logic [LSU_SET_W-1:0]                      engine_busy_write_set,
  input  logic                                      write_busy,
  input  logic [LSU_SET_W-1:0]                      write_set,

  // Store buffer
  output logic [NUM_LS-1:0][LSU_VINDEX_W-1:0]       sb_pick_vindex_e2,
  output logic [NUM_LS-1:0][7:0]                    sb_pick_mask_e2,
  input  logic [NUM_LS-1:0]                         sb_pick_valid_e2,
  input  logic [NUM_LS-1:0][SB_INDEX_W-1:0]         sb_pick_index_e2,
  output logic [NUM_LS-1:0][LSU_DWORD_W-1:0]        sb_check_dword_e3,
  output logic [NUM_LS-1:0][7:0]                    sb_check_mask_e3,
  output logic [NUM_LS-1:0][LSU_VINDEX_W-1:0]       sb_check_vindex_e3,
  input  logic [NUM_LS-1:0][SB_ENTRIES-1:0]         sb_check_overlap_e3,
  input  logic [NUM_LS-1:0][SB_ENTRIES-1:0]         sb_check_synonym_e3,
  input  logic [SB_ENTRIES-1:0]                     sb_entry_gated,
  input  logic [SB_ENTRIES-1:0]                     sb_entry_data_valid,
  input  logic [SB_ENTRIES-1:0]                     sb_entry_data_invalid,
  input  logic [SB_ENTRIES-1:0][XLEN-1:0]           sb_entry_data,
  input  logic [SB_ENTRIES-1:0][7:0]                sb_entry_mask,
  input  logic [SB_INDEX_W:0]                       sb_free_count,
  input  logic                                      sb_committed_empty,
  output logic [NUM_LS-1:0]                         sb_alloc_valid_e3,
  output logic [NUM_LS-1:0][LSU_DWORD_W-1:0]        sb_alloc_dword_e3,
  output logic [NUM_LS-1:0][LSU_VINDEX_W-1:0]       sb_alloc_vindex_e3,
  output logic [NUM_LS-1:0][7:0]                    sb_alloc_mask_e3,
  output logic [NUM_LS-1:0]                         sb_alloc_device_e3,
  output logic [NUM_LS-1:0][1:0]                    sb_alloc_size_e3,

  // Alias checks
  output alias_load_t [NUM_LS-1:0]                  e3_alias,
  output logic [NUM_LS-1:0]                         e3_check,
  output logic [NUM_LS-1:0][ALIAS_ENTRIES-1:0]      e3_check_mask,
  input  logic [NUM_LS-1:0]                         e3_alias_fault,

  // MSHR allocation of misses
  output logic [NUM_LS-1:0]                         mshr_alloc_valid,
  output logic [NUM_LS-1:0][LSU_LINE_W-1:0]         mshr_alloc_line,
  output logic [NUM_LS-1:0][LSU_SET_W-1:0]          mshr_alloc_set,
  input  logic [NUM_LS-1:0]                         mshr_alloc_granted,
  input  logic [NUM_LS-1:0][LSU_MSHR_INDEX_W-1:0]   mshr_alloc_index,
  input  logic                                      mshr_fill_done,
  input  logic [LSU_MSHR_INDEX_W-1:0]               mshr_fill_index,

  // Runahead store cache
  output logic [NUM_LS-1:0]                         rsc_mark_valid_e3,
  input  logic [NUM_LS-1:0][7:0]                    rsc_valid_e3,
  input  logic [NUM_LS-1:0][7:0]                    rsc_invalid_e3,
  input  logic [NUM_LS-1:0][XLEN-1:0]               rsc_data_e3,

  // E3 decisions for the pending stage registers
  output logic [NUM_LS-1:0]                         e3_valid,
  output logic [NUM_LS-1:0]                         e3_first,
  output pend_t [NUM_LS-1:0]                        e3_pend,
  output logic [NUM_LS-1:0][2:0]                    e3_offset,
  output logic [NUM_LS-1:0][LSU_DWORD_W-1:0]        e3_dword,
  output logic [NUM_LS-1:0][7:0]                    e3_mask,
  output logic [NUM_LS-1:0]                         e3_runahead_store
);

  localparam int unsigned WAYS = LSU_WAYS;
  localparam int unsigned TAG_W = LSU_TAG_W;
  localparam int unsigned ROW_W = LSU_ROW_W;

  typedef struct packed {
    logic                     valid;
    logic                     is_load;
    logic                     is_store;
    logic                     is_atomic;
    mem_op_e                  op;
    logic                     native_class;
    mem_size_e                size;
    logic                     is_unsigned;
    logic                     nan_box;
    logic [XLEN-1:0]          vaddr;
    logic                     invalid;
    logic                     native;
    logic                     protect;
    logic [ALIAS_INDEX_W-1:0] alias_index;
    logic                     check;
    logic [ALIAS_ENTRIES-1:0] check_mask;
    pf_name_t                 name;
  } e2_t;

  typedef struct packed {
    e2_t                        access;
    logic [PADDR_W-1:0]         paddr;
    excp_t                      fault;
    logic                       pick_valid;
    logic [SB_INDEX_W-1:0]      pick_index;
    logic [WAYS-1:0]            line_valid;
    logic [WAYS-1:0]            line_mark;
    logic [WAYS-1:0][TAG_W-1:0] tags;
    logic [WAYS-1:0][ROW_W-1:0] rows;
    logic                       resolved;
    ls_resp_t                   resp;
  } e3_t;

  // ---------------------------------------------------------------------------
  // E1: address
  // ---------------------------------------------------------------------------

  logic [NUM_LS-1:0][XLEN-1:0] vaddr_e1;
  logic [NUM_LS-1:0]           enter_e2;
  pf_name_t [NUM_LS-1:0]       name_e1_q;

  // Names follow the issue unit's own E1 bundle register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      name_e1_q <= '0;
    end else if (!issue_pipe.hold[ST_E1]) begin
      name_e1_q <= name_is;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      vaddr_e1[p] = issue_lsu_e1[p].base + {{32{issue_lsu_e1[p].uop.imm[31]}},
                                            issue_lsu_e1[p].uop.imm};
      enter_e2[p] = issue_lsu_e1[p].valid && issue_pipe.valid[ST_E1]
                    && !issue_pipe.hold[ST_E1] && !issue_pipe.kill[ST_E1];
    end
  end

  // ---------------------------------------------------------------------------
  // E2: translation, array read results, store buffer pick
  // ---------------------------------------------------------------------------

  e2_t [NUM_LS-1:0]  e2_q;
  logic [NUM_LS-1:0] e2_fresh_q;
  logic [NUM_LS-1:0] e2_stall;
  logic [NUM_LS-1:0] e2_tlb_wait;
  logic              e2_moves;
  logic              e3_moves;

  assign e2_moves = !issue_pipe.hold[ST_E2];
  assign e3_moves = !issue_pipe.hold[ST_E3];

  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      sb_pick_vindex_e2[p] = e2_q[p].vaddr[13:3];
      sb_pick_mask_e2[p] = access_mask(e2_q[p].size, e2_q[p].vaddr[2:0]);
      state_read_set[p] = e2_q[p].vaddr[13:6];
      // Data read before an engine write to the same set is stale, and the
      // write lands one cycle after the engine issues it. A plain store never
      // uses the array read, so it does not wait for the port.
      e2_stall[p] = e2_q[p].valid
                    && (e2_tlb_wait[p]
                        || (!e2_q[p].is_store
                            && (!e2_fresh_q[p]
                                || (engine_busy_write
                                    && engine_busy_write_set == e2_q[p].vaddr[13:6])
                                || (write_busy && write_set == e2_q[p].vaddr[13:6]))));
    end
  end

  // The prefetcher's tag check takes a port, LS1 first, that no load needs:
  // nothing or a plain store enters E2 or stays there. A load held in E2 while
  // W waits on a long refill reads its row again after the check, well before
  // the hold ends.
  logic [NUM_LS-1:0] port_idle;
  logic [NUM_LS-1:0] pf_take;

  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      port_idle[p] = !(enter_e2[p] && issue_lsu_e1[p].uop.op != MEM_STORE)
                     && !(issue_pipe.hold[ST_E2] && e2_q[p].valid && !e2_q[p].is_store
                          && !w_long_wait);
    end
    pf_take[1] = pf_read_valid && port_idle[1];
    pf_take[0] = pf_read_valid && port_idle[0] && !port_idle[1];
    pf_read_taken = pf_take & read_granted;
  end

  // Array read for E2, or for the op entering it
  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      if (pf_take[p]) begin
        read_set[p] = pf_read_set;
        read_row[p] = '0;
      end else if (issue_pipe.hold[ST_E2] || !enter_e2[p]) begin
        read_set[p] = e2_q[p].vaddr[13:6];
        read_row[p] = e2_q[p].vaddr[5:4];
      end else begin
        read_set[p] = vaddr_e1[p][13:6];
        read_row[p] = vaddr_e1[p][5:4];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2_q <= '0;
      e2_fresh_q <= '0;
    end else begin
      for (int p = 0; p < NUM_LS; p++) begin
        if (e2_moves) begin
          e2_q[p] <= '0;
          if (enter_e2[p]) begin
            e2_q[p].valid <= 1'b1;
            e2_q[p].is_load <= issue_lsu_e1[p].uop.op == MEM_LOAD;
            e2_q[p].is_store <= issue_lsu_e1[p].uop.op == MEM_STORE;
            e2_q[p].is_atomic <= issue_lsu_e1[p].uop.op != MEM_LOAD
                                 && issue_lsu_e1[p].uop.op != MEM_STORE;
            e2_q[p].op <= mem_op_e'(issue_lsu_e1[p].uop.op);
            e2_q[p].native_class <= issue_lsu_e1[p].uop.mem.native_class;
            e2_q[p].size <= issue_lsu_e1[p].uop.mem.size;
            e2_q[p].is_unsigned <= issue_lsu_e1[p].uop.mem.is_unsigned;
            // single-precision FP loads are NaN-boxed into the 64-bit register
            e2_q[p].nan_box <= issue_lsu_e1[p].uop.rd_type == RT_FP
                               && issue_lsu_e1[p].uop.mem.size == SIZE_W;
            e2_q[p].vaddr <= vaddr_e1[p];
            e2_q[p].invalid <= issue_lsu_e1[p].base_invalid;
            e2_q[p].native <= issue_lsu_e1[p].native_mode;
            e2_q[p].protect <= issue_lsu_e1[p].uop.mem.protect;
            e2_q[p].alias_index <= issue_lsu_e1[p].uop.mem.alias_index;
            e2_q[p].check <= issue_lsu_e1[p].uop.mem.check;
            e2_q[p].check_mask <= issue_lsu_e1[p].uop.mem.check_mask;
            e2_q[p].name <= name_e1_q[p];
          end
        end else if (issue_pipe.kill[ST_E2]) begin
          e2_q[p].valid <= 1'b0;
        end
        e2_fresh_q[p] <= read_granted[p] && !pf_take[p];

        // In runahead a walk that goes to memory makes the waiting access invalid
        if (runahead_ctrl.active && walk_to_memory && e2_tlb_wait[p] && !e2_moves) begin
          e2_q[p].invalid <= 1'b1;
        end
      end
    end
  end

  // Translation and permission checks of E2, registered into E3
  logic [NUM_LS-1:0][XLEN-1:0]    vaddr_e2;
  mem_size_e [NUM_LS-1:0]         size_e2;
  logic [NUM_LS-1:0]              valid_e2;
  logic [NUM_LS-1:0]              write_e2;
  logic [NUM_LS-1:0]              native_class_e2;
  logic [NUM_LS-1:0]              native_e2;
  logic [NUM_LS-1:0]              invalid_e2;
  logic [NUM_LS-1:0][PADDR_W-1:0] paddr_e2;
  excp_t [NUM_LS-1:0]             fault_e2;

  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      valid_e2[p] = e2_q[p].valid;
      vaddr_e2[p] = e2_q[p].vaddr;
      size_e2[p] = e2_q[p].size;
      write_e2[p] = !e2_q[p].is_load && e2_q[p].op != MEM_LR;
      native_class_e2[p] = e2_q[p].native_class;
      native_e2[p] = e2_q[p].native;
      invalid_e2[p] = e2_q[p].invalid;
    end
  end

  lod_lsu_translate u_translate (
    .clk                (clk),
    .rst_n              (rst_n),
    .csr_cfg            (csr_cfg),
    .kill_e2            (issue_pipe.kill[ST_E2]),
    .moves_e2           (e2_moves),
    .valid_e2           (valid_e2),
    .vaddr_e2           (vaddr_e2),
    .size_e2            (size_e2),
    .write_e2           (write_e2),
    .native_class_e2    (native_class_e2),
    .native_e2          (native_e2),
    .invalid_e2         (invalid_e2),
    .tlb_wait_e2        (e2_tlb_wait),
    .paddr_e2           (paddr_e2),
    .fault_e2           (fault_e2),
    .lsu_mmu_dtlb_req   (lsu_mmu_dtlb_req),
    .lsu_mmu_dtlb_bare  (lsu_mmu_dtlb_bare),
    .mmu_lsu_dtlb_ready (mmu_lsu_dtlb_ready),
    .mmu_lsu_dtlb_fill  (mmu_lsu_dtlb_fill),
    .mmu_tlb_flush      (mmu_tlb_flush)
  );

  // ---------------------------------------------------------------------------
  // E3: hit, forwarding and outcome
  // ---------------------------------------------------------------------------

  e3_t [NUM_LS-1:0]      e3_q;
  ls_resp_t [NUM_LS-1:0] e3_resp;
  logic [NUM_LS-1:0][WAYS-1:0] mark_cleared_e2;
  logic [NUM_LS-1:0]     e3_stall_pipe;
  logic                  first_late_fault;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e3_q <= '0;
    end else begin
      for (int p = 0; p < NUM_LS; p++) begin
        if (e3_moves) begin
          e3_q[p] <= '0;
          if (e2_q[p].valid && !issue_pipe.hold[ST_E2] && !issue_pipe.kill[ST_E2]) begin
            e3_q[p].access <= e2_q[p];
            e3_q[p].paddr <= paddr_e2[p];
            e3_q[p].fault <= fault_e2[p];
            e3_q[p].pick_valid <= sb_pick_valid_e2[p];
            e3_q[p].pick_index <= sb_pick_index_e2[p];
            e3_q[p].line_valid <= state_read_valid[p];
            e3_q[p].line_mark <= state_read_mark[p] & ~mark_cleared_e2[p];
            e3_q[p].tags <= tag_read_data[p];
            e3_q[p].rows <= data_read_data[p];
          end
        end else if (issue_pipe.kill[ST_E3]) begin
          e3_q[p].access.valid <= 1'b0;
        end else if (e3_first[p]) begin
          e3_q[p].resolved <= 1'b1;
          e3_q[p].resp <= e3_resp[p];
        end
      end
    end
  end

  // Lookup results of E3, before any allocation
  logic [NUM_LS-1:0]           e3_hit;
  logic [NUM_LS-1:0][XLEN-1:0] e3_cache_dword;
  logic [NUM_LS-1:0]           e3_forward;
  logic [NUM_LS-1:0]           e3_device;
  logic [NUM_LS-1:0]           e3_fault;
  logic [NUM_LS-1:0]           e3_dropped;
  logic [NUM_LS-1:0]           e3_miss;
  logic [NUM_LS-1:0]           e3_native_region;
  logic [NUM_LS-1:0]           e3_gated_overlap;
  logic [NUM_LS-1:0]           e3_same_bundle;
  logic                        e3_pair_overlap;
  logic                        e3_device_pair;
  logic [NUM_LS-1:0]           sb_full_gated;

  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      logic [WAYS-1:0] hit_way;
      logic [ROW_W-1:0] row;
      e3_first[p] = e3_q[p].access.valid && !e3_q[p].resolved && !e3_stall_pipe[p]
                    && !issue_pipe.kill[ST_E3];
      e3_mask[p] = access_mask(e3_q[p].access.size, e3_q[p].paddr[2:0]);
      sb_check_dword_e3[p] = e3_q[p].paddr[PADDR_W-1:3];
      sb_check_mask_e3[p] = e3_mask[p];
      sb_check_vindex_e3[p] = e3_q[p].access.vaddr[13:3];
      e3_device[p] = e3_q[p].paddr < MEMORY_BASE;
      for (int w = 0; w < WAYS; w++) begin
        hit_way[w] = e3_q[p].line_valid[w]
                     && e3_q[p].tags[w] == e3_q[p].paddr[PADDR_W-1:PAGE_OFFSET_W];
      end
      row = '0;
      for (int w = 0; w < WAYS; w++) begin
        if (hit_way[w]) begin
          row = row | e3_q[p].rows[w];
        end
      end
      e3_hit[p] = |hit_way;
      e3_cache_dword[p] = row[int'(e3_q[p].paddr[3]) * 64 +: 64];
      // Older stores under the pick's own virtual index do not matter when the
      // pick covers every byte, because the pick is the youngest of them.
      e3_forward[p] = e3_q[p].pick_valid && sb_check_overlap_e3[p][e3_q[p].pick_index]
                      && !(|sb_check_synonym_e3[p])
                      && (sb_entry_mask[e3_q[p].pick_index] & e3_mask[p]) == e3_mask[p];
      // an exception of LS0 stops the younger access of the bundle too
      e3_fault[p] = e3_q[p].fault.valid || (p == 1 && e3_q[0].access.valid && e3_q[0].fault.valid);
      e3_dropped[p] = runahead_ctrl.active
                      && (e3_q[p].access.invalid || e3_fault[p] || e3_device[p]
                          || e3_q[p].access.is_atomic);
      // Rollback causes belong to native bundles outside firmware context, where
      // a gated store may stay gated until after the load that needs it
      e3_native_region[p] = e3_q[p].access.native && !csr_cfg.firmware;
      e3_gated_overlap[p] = |(sb_check_overlap_e3[p] & sb_entry_gated);
    end
    e3_pair_overlap = e3_q[0].paddr[PADDR_W-1:3] == e3_q[1].paddr[PADDR_W-1:3]
                      && |(e3_mask[0] & e3_mask[1]);
  end

  // A load in LS1 overlapping the store in LS0 makes the bundle illegal. The
  // store drops its alias fault in favour of it, so we ask for everything LS1
  // needs to report it: a valid load without an E2 fault, and no full store
  // buffer of gated stores in LS0, which would keep LS1 quiet.
  assign e3_same_bundle[0] = 1'b0;
  assign e3_same_bundle[1] = e3_q[0].access.valid && e3_q[0].access.is_store
                             && !e3_q[0].fault.valid && !sb_full_gated[0]
                             && e3_q[1].access.valid && e3_q[1].access.is_load
                             && !e3_q[1].fault.valid && e3_pair_overlap;

  // A native bundle may read one device. With device loads in both pipes an
  // error response to the second read would discard the first one's value, so
  // LS1 makes the bundle illegal before either read is sent.
  assign e3_device_pair = e3_q[0].access.valid && e3_q[0].access.is_load && e3_q[0].access.native
                          && !e3_q[0].fault.valid && e3_device[0]
                          && e3_q[1].access.valid && e3_q[1].access.is_load && e3_q[1].access.native
                          && !e3_q[1].fault.valid && e3_device[1] && !runahead_ctrl.active;

  // Protected loads and checking stores of native region bundles
  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      logic eligible;
      eligible = e3_q[p].access.valid && e3_native_region[p] && !runahead_ctrl.active
                 && !e3_fault[p];
      e3_alias[p].protect = eligible && e3_q[p].access.is_load && e3_q[p].access.protect;
      e3_alias[p].index = e3_q[p].access.alias_index;
      e3_alias[p].dword = e3_q[p].paddr[PADDR_W-1:3];
      e3_alias[p].mask = e3_mask[p];
      e3_check[p] = eligible && e3_q[p].access.is_store && e3_q[p].access.check;
      e3_check_mask[p] = e3_q[p].access.check_mask;
    end
  end

  // MSHR allocation of loads that miss
  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      mshr_alloc_valid[p] = e3_miss[p] && !issue_pipe.kill[ST_E3];
      mshr_alloc_line[p] = e3_q[p].paddr[PADDR_W-1:LINE_OFFSET_W];
      mshr_alloc_set[p] = e3_q[p].access.vaddr[13:6];
    end
  end

  // Store buffer allocation in slot order
  logic first_allocates;

  // An exception that LS0 finds in E3 keeps LS1 out of the store buffer too
  assign first_late_fault = e3_q[0].access.valid && !e3_q[0].resolved && !e3_fault[0]
                            && !e3_dropped[0] && e3_native_region[0]
                            && ((e3_q[0].access.is_load && e3_gated_overlap[0] && !e3_forward[0])
                                || (e3_q[0].access.is_store && sb_committed_empty
                                    && sb_free_count == '0));

  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      e3_miss[p] = e3_q[p].access.valid && !e3_q[p].resolved && e3_q[p].access.is_load
                   && !e3_fault[p] && !(p == 1 && first_late_fault)
                   && !(e3_q[p].access.invalid && runahead_ctrl.active) && !e3_device[p]
                   && !(|sb_check_overlap_e3[p]) && !e3_hit[p];
    end
  end
  assign first_allocates = e3_q[0].access.valid && !e3_q[0].resolved && e3_q[0].access.is_store
                           && !e3_fault[0] && !runahead_ctrl.active && sb_free_count != '0
                           && !issue_pipe.kill[ST_E3];

  // A store in LS1 over a missing LS0 load of its bundle waits one cycle, or longer
  // while the load waits for an MSHR. Written earlier, it would overlap the
  // undecided load as a younger gated store, which the load would then wait on
  // forever. The MSHR grant is left out of the condition because it arrives late.
  logic first_load_waits;
  assign first_load_waits = e3_miss[0] && e3_pair_overlap;

  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      logic wants;
      logic behind_first;
      logic [SB_INDEX_W:0] needed;
      wants = e3_q[p].access.valid && !e3_q[p].resolved && e3_q[p].access.is_store && !e3_fault[p]
              && !runahead_ctrl.active && !(p == 1 && first_late_fault);
      behind_first = p == 1 && first_load_waits;
      needed = (SB_INDEX_W+1)'(1) + (SB_INDEX_W+1)'(p == 1 && first_allocates);
      sb_alloc_valid_e3[p] = wants && !behind_first && sb_free_count >= needed
                             && !issue_pipe.kill[ST_E3];
      sb_alloc_dword_e3[p] = e3_q[p].paddr[PADDR_W-1:3];
      sb_alloc_vindex_e3[p] = e3_q[p].access.vaddr[13:3];
      sb_alloc_mask_e3[p] = e3_mask[p];
      sb_alloc_device_e3[p] = e3_device[p];
      sb_alloc_size_e3[p] = e3_q[p].access.size;
      // In a native region a buffer full of gated stores can never drain: roll back
      sb_full_gated[p] = wants && !behind_first && sb_free_count < needed
                         && e3_native_region[p] && sb_committed_empty;
      e3_stall_pipe[p] = wants && (behind_first || (sb_free_count < needed && !sb_full_gated[p]));
      if (e3_miss[p] && !runahead_ctrl.active && !mshr_alloc_granted[p]) begin
        e3_stall_pipe[p] = 1'b1;
      end
    end
  end

  // Outcome
  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      logic [XLEN-1:0] dword;
      logic rsc_blocked;
      e3_resp[p] = '0;
      e3_resp[p].valid = e3_q[p].access.valid;
      e3_resp[p].status = LS_DONE;
      e3_resp[p].fault = e3_q[p].fault;
      e3_pend[p] = '0;
      e3_pend[p].atomic = e3_q[p].access.is_atomic;
      e3_pend[p].op = e3_q[p].access.op;
      e3_pend[p].paddr = e3_q[p].paddr;
      e3_pend[p].vaddr = e3_q[p].access.vaddr;
      e3_pend[p].set = e3_q[p].access.vaddr[13:6];
      e3_pend[p].size = e3_q[p].access.size;
      e3_pend[p].is_unsigned = e3_q[p].access.is_unsigned;
      e3_pend[p].nan_box = e3_q[p].access.nan_box;
      e3_pend[p].device = e3_device[p];
      e3_pend[p].sb_index = e3_q[p].pick_index;
      e3_pend[p].wait_mask = sb_check_overlap_e3[p];
      e3_pend[p].mshr = mshr_alloc_index[p];

      // runahead loads see the store cache over everything else
      dword = e3_forward[p] ? sb_entry_data[e3_q[p].pick_index] : e3_cache_dword[p];
      for (int b = 0; b < 8; b++) begin
        if (runahead_ctrl.active && rsc_valid_e3[p][b]) begin
          dword[b*8+:8] = rsc_data_e3[p][b*8+:8];
        end
      end
      rsc_blocked = runahead_ctrl.active && |(rsc_invalid_e3[p] & e3_mask[p]);

      if (!e3_q[p].access.valid || e3_q[p].resolved) begin
        e3_resp[p] = e3_q[p].resp;
      end else if (e3_dropped[p]) begin
        e3_resp[p].status = e3_q[p].access.is_store ? LS_DONE : LS_INVALID;
        e3_resp[p].fault = '0;
      end else if (e3_fault[p] || (p == 1 && first_late_fault)) begin
        e3_resp[p].fault.valid = e3_q[p].fault.valid;
      end else if (p == 1 && e3_device_pair) begin
        e3_resp[p].fault.valid = 1'b1;
        e3_resp[p].fault.cause = EVT_ILLEGAL_BUNDLE;
      end else if (e3_q[p].access.is_atomic) begin
        if (e3_device[p]) begin
          e3_resp[p].fault.valid = 1'b1;
          e3_resp[p].fault.cause = EXC_STORE_ACCESS;
        end else begin
          e3_resp[p].status = LS_PENDING;
          e3_pend[p].kind = PEND_ATOMIC;
        end
      end else if (e3_q[p].access.is_store) begin
        e3_resp[p].status = LS_DONE;
        // an LS1 load over this store makes the bundle illegal, which LS1 reports
        if (e3_alias_fault[p] && !(p == 0 && e3_same_bundle[1])) begin
          e3_resp[p].fault.valid = 1'b1;
          e3_resp[p].fault.cause = EVT_ALIAS_FAULT;
        end else if (sb_full_gated[p]) begin
          e3_resp[p].fault.valid = 1'b1;
          e3_resp[p].fault.cause = EVT_SB_FULL_GATED;
        end
      end else if (e3_same_bundle[p]) begin
        e3_resp[p].fault.valid = 1'b1;
        e3_resp[p].fault.cause = EVT_ILLEGAL_BUNDLE;
      end else if (rsc_blocked) begin
        e3_resp[p].status = LS_INVALID;
      end else if (e3_device[p]) begin
        // a device load reads the device, after any overlapping store has gone out
        e3_resp[p].status = LS_PENDING;
        e3_pend[p].kind = (|sb_check_overlap_e3[p]) ? PEND_DRAIN : PEND_DEVICE;
      end else if (runahead_ctrl.active && e3_forward[p]
                   && sb_entry_data_invalid[e3_q[p].pick_index]) begin
        e3_resp[p].status = LS_INVALID;
      end else if (e3_forward[p] && sb_entry_data_valid[e3_q[p].pick_index]) begin
        e3_resp[p].data = align_load(
          dword,
          e3_q[p].paddr[2:0],
          e3_q[p].access.size,
          e3_q[p].access.is_unsigned,
          e3_q[p].access.nan_box
        );
      end else if (e3_forward[p]) begin
        e3_resp[p].status = LS_PENDING;
        e3_pend[p].kind = PEND_DATA;
      end else if (|sb_check_overlap_e3[p]) begin
        if (runahead_ctrl.active) begin
          e3_resp[p].status = LS_INVALID;
        end else if (e3_native_region[p] && e3_gated_overlap[p]) begin
          e3_resp[p].fault.valid = 1'b1;
          e3_resp[p].fault.cause = EVT_NO_FORWARD;
        end else begin
          e3_resp[p].status = LS_PENDING;
          e3_pend[p].kind = PEND_DRAIN;
        end
      end else if (e3_hit[p]) begin
        e3_resp[p].data = align_load(
          dword,
          e3_q[p].paddr[2:0],
          e3_q[p].access.size,
          e3_q[p].access.is_unsigned,
          e3_q[p].access.nan_box
        );
      end else if (runahead_ctrl.active) begin
        e3_resp[p].status = LS_INVALID;
      end else begin
        e3_resp[p].status = LS_PENDING;
        // a refill that completes now wrote the line after our array read
        e3_pend[p].kind = (mshr_fill_done && mshr_fill_index == mshr_alloc_index[p])
                          ? PEND_LOOKUP : PEND_REFILL;
      end
      e3_resp[p].fault.tval = e3_q[p].fault.tval;

      // The record keeps an exception from E2, which discards a device load of
      // the same bundle before its read is sent. We take it from the E3
      // register and not from the E3 outcome, to keep the alias and store
      // buffer checks off the record's path. The outcome adds the device
      // pair, which is cheap and added here, and native region events, which
      // never come with a device read.
      e3_pend[p].native = e3_q[p].access.native;
      e3_pend[p].fault.valid = e3_q[p].access.valid
                               && (e3_q[p].fault.valid || (p == 1 && e3_device_pair));
    end
  end

  assign lsu_issue_e3 = e3_resp;

  // Records for the pending stage registers and the runahead store cache
  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      e3_valid[p] = e3_q[p].access.valid;
      e3_dword[p] = e3_q[p].paddr[PADDR_W-1:3];
      e3_offset[p] = e3_q[p].paddr[2:0];
      e3_runahead_store[p] = runahead_ctrl.active && e3_q[p].access.is_store && !e3_dropped[p];
      rsc_mark_valid_e3[p] = e3_first[p] && e3_runahead_store[p];
    end
  end

  // Prefetcher events of the first E3 decision
  logic [NUM_LS-1:0] used_hit_pipe;

  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      logic [WAYS-1:0] hit_way;
      logic            has_address;
      for (int w = 0; w < WAYS; w++) begin
        hit_way[w] = e3_q[p].line_valid[w]
                     && e3_q[p].tags[w] == e3_q[p].paddr[PADDR_W-1:PAGE_OFFSET_W];
      end
      has_address = e3_first[p] && e3_q[p].access.is_load && !e3_fault[p] && !e3_q[p].access.invalid;
      pf_event_e3[p].train = has_address;
      pf_event_e3[p].predict = e3_first[p] && e3_q[p].access.is_load && e3_q[p].access.invalid
                               && runahead_ctrl.active;
      pf_event_e3[p].name = e3_q[p].access.name;
      pf_event_e3[p].vaddr = e3_q[p].access.vaddr[PF_LAST_W-1:0];
      pf_event_e3[p].page = e3_q[p].paddr[PADDR_W-1:PAGE_OFFSET_W];
      used_hit_pipe[p] = has_address && |(hit_way & e3_q[p].line_mark);
      mark_clear[p] = used_hit_pipe[p];
      mark_clear_set[p] = e3_q[p].access.vaddr[13:6];
      mark_clear_way[p] = hit_way;
    end
    // one line used by both pipes counts once
    used_hit = PF_USED_W'(used_hit_pipe[0])
               + PF_USED_W'(used_hit_pipe[1] && !(used_hit_pipe[0]
                                                  && mark_clear_set[0] == mark_clear_set[1]
                                                  && mark_clear_way[0] == mark_clear_way[1]));
  end

  // A mark cleared in E3 now is not seen by the access that reads it in E2
  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      mark_cleared_e2[p] = '0;
      for (int c = 0; c < NUM_LS; c++) begin
        if (mark_clear[c] && mark_clear_set[c] == e2_q[p].vaddr[13:6]) begin
          mark_cleared_e2[p] = mark_cleared_e2[p] | mark_clear_way[c];
        end
      end
    end
  end

  assign e2_stall_any = |e2_stall;
  assign e3_stall_any = |e3_stall_pipe;

  // Class of each E3 access, for the protection assertion of the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_LS-1:0] e3_native_class;
  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      e3_native_class[p] = e3_q[p].access.native_class;
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Stages and runahead events that other blocks follow
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_control;
  assign unused_control = ^{issue_pipe, runahead_ctrl};
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [XLEN-1:0] align_load(logic [XLEN-1:0] dword, logic [2:0] offset,
                                                 mem_size_e size, logic is_unsigned, logic nan_box);
    logic [XLEN-1:0] shifted;
    shifted = dword >> (8 * int'(offset));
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
