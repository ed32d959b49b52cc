// Load/store unit: two pipes that add the address in E1, read the DTLB, the
// arrays of their own D-cache copy and pick a store buffer entry in E2, and
// check, forward and align in E3. Loads that cannot finish in E3 stay pending
// in the LSU stage registers, which follow the stage control, and return in
// program order. The fill engine, MSHRs and store buffer sit behind the pipes.
module lod_lsu
  import lod_pkg::*;
  import lod_lsu_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  csr_cfg_t csr_cfg,
  input  pipe_ctrl_t issue_pipe,
  input  ls_req_t [1:0] issue_lsu_e1,
  output ls_resp_t [1:0] lsu_issue_e3,
  input  ls_data_t [1:0] issue_lsu_e5,
  output ls_return_t lsu_issue_return,
  output lsu_status_t lsu_issue_status,
  input  commit_lsu_t commit_lsu_ctrl,
  output lsu_commit_t lsu_commit_status,
  output tlb_req_t [1:0] lsu_mmu_dtlb_req,
  input  logic [1:0] mmu_lsu_dtlb_ready,
  input  tlb_fill_t mmu_lsu_dtlb_fill,
  input  tlb_flush_t mmu_tlb_flush,
  input  ptw_req_t mmu_lsu_ptw_req,
  output logic lsu_mmu_ptw_ready,
  output ptw_resp_t lsu_mmu_ptw_resp,
  output axi_ar_t lsu_biu_ar,
  input  logic biu_lsu_ar_ready,
  input  axi_r_t biu_lsu_r,
  output axi_aw_t lsu_biu_aw,
  input  logic biu_lsu_aw_ready,
  output axi_w_t lsu_biu_w,
  input  logic biu_lsu_w_ready,
  input  axi_b_t biu_lsu_b,
  input  runahead_ctrl_t runahead_ctrl,
  output lsu_runahead_t lsu_runahead
);

  localparam int unsigned WAYS = LSU_WAYS;
  localparam int unsigned SET_W = LSU_SET_W;
  localparam int unsigned TAG_W = LSU_TAG_W;
  localparam int unsigned ROW_W = LSU_ROW_W;
  localparam int unsigned DWORD_W = LSU_DWORD_W;
  localparam int unsigned LINE_W = LSU_LINE_W;
  localparam int unsigned MSHR_ENTRIES = LSU_MSHR_ENTRIES;
  localparam int unsigned MSHR_INDEX_W = LSU_MSHR_INDEX_W;
  localparam int unsigned VINDEX_W = LSU_VINDEX_W;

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
  } e2_t;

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
    logic [PADDR_W-1:0]       paddr;
    excp_t                    fault;
    logic                     pick_valid;
    logic [SB_INDEX_W-1:0]    pick_index;
    logic [WAYS-1:0]          line_valid;
    logic [WAYS-1:0][TAG_W-1:0] tags;
    logic [WAYS-1:0][ROW_W-1:0] rows;
    logic                     resolved;
    ls_resp_t                 resp;
  } e3_t;

  // ---------------------------------------------------------------------------
  // Shared blocks
  // ---------------------------------------------------------------------------

  logic [NUM_LS-1:0]                   port_enable;
  logic [NUM_LS-1:0]                   port_tag_write;
  logic [NUM_LS-1:0][WAYS-1:0]         port_data_write;
  logic [NUM_LS-1:0][SET_W-1:0]        port_set;
  logic [NUM_LS-1:0][1:0]              port_row;
  logic [NUM_LS-1:0][WAYS-1:0][TAG_W-1:0] tag_read_data;
  logic [NUM_LS-1:0][WAYS-1:0][ROW_W-1:0] data_read_data;
  logic [NUM_LS-1:0][SET_W-1:0]        state_read_set;
  logic [NUM_LS-1:0][WAYS-1:0]         state_read_valid;
  logic [SET_W-1:0]                    engine_state_set;
  logic [WAYS-1:0]                     engine_valid;
  logic [WAYS-1:0]                     engine_dirty;
  logic                                state_write;
  logic [WAYS-1:0]                     state_write_way;
  logic                                state_write_valid;
  logic                                state_write_dirty;

  logic [NUM_LS-1:0]                   engine_port_enable;
  logic [NUM_LS-1:0]                   engine_port_tag_write;
  logic [NUM_LS-1:0][WAYS-1:0]         engine_port_data_write;
  logic [SET_W-1:0]                    engine_port_set;
  logic [1:0]                          engine_port_row;
  logic [WAYS-1:0][TAG_W-1:0]          engine_tag_write_data;
  logic [ROW_W-1:0]                    engine_data_write_data;
  logic [WAYS-1:0][TAG_W-1:0]          write_tags_q;
  logic [ROW_W-1:0]                    write_data_q;
  logic                                engine_busy_write;
  logic [SET_W-1:0]                    engine_busy_write_set;

  lod_lsu_arrays u_arrays (
    .clk               (clk),
    .rst_n             (rst_n),
    .port_enable       (port_enable),
    .port_tag_write    (port_tag_write),
    .port_data_write   (port_data_write),
    .port_set          (port_set),
    .port_row          (port_row),
    .tag_write_data    (write_tags_q),
    .data_write_data   (write_data_q),
    .tag_read_data     (tag_read_data),
    .data_read_data    (data_read_data),
    .state_read_set    (state_read_set),
    .state_read_valid  (state_read_valid),
    .engine_set        (engine_state_set),
    .engine_valid      (engine_valid),
    .engine_dirty      (engine_dirty),
    .state_write       (state_write),
    .state_write_set   (engine_state_set),
    .state_write_way   (state_write_way),
    .state_write_valid (state_write_valid),
    .state_write_dirty (state_write_dirty)
  );

  // Store buffer
  logic [NUM_LS-1:0]                 sb_alloc_valid_e3;
  logic [NUM_LS-1:0][DWORD_W-1:0]    sb_alloc_dword_e3;
  logic [NUM_LS-1:0][VINDEX_W-1:0]   sb_alloc_vindex_e3;
  logic [NUM_LS-1:0][7:0]            sb_alloc_mask_e3;
  logic [NUM_LS-1:0]                 sb_alloc_device_e3;
  logic [NUM_LS-1:0][1:0]            sb_alloc_size_e3;
  logic [NUM_LS-1:0][SB_INDEX_W-1:0] sb_alloc_index_e3;
  logic [SB_INDEX_W:0]               sb_free_count;
  logic [NUM_LS-1:0]                 sb_data_valid_e5;
  logic [NUM_LS-1:0][SB_INDEX_W-1:0] sb_data_index_e5;
  logic [NUM_LS-1:0][XLEN-1:0]       sb_data_e5;
  logic                              sb_cut_tail;
  logic [SB_INDEX_W-1:0]             sb_cut_index;
  logic [NUM_LS-1:0][VINDEX_W-1:0]   sb_pick_vindex_e2;
  logic [NUM_LS-1:0][7:0]            sb_pick_mask_e2;
  logic [NUM_LS-1:0]                 sb_pick_valid_e2;
  logic [NUM_LS-1:0][SB_INDEX_W-1:0] sb_pick_index_e2;
  logic [NUM_LS-1:0][DWORD_W-1:0]    sb_check_dword_e3;
  logic [NUM_LS-1:0][7:0]            sb_check_mask_e3;
  logic [NUM_LS-1:0][SB_ENTRIES-1:0] sb_check_overlap_e3;
  logic [NUM_LS-1:0]                 sb_check_same_bundle_e3;
  logic [SB_ENTRIES-1:0]             sb_entry_data_valid;
  logic [SB_ENTRIES-1:0][XLEN-1:0]   sb_entry_data;
  logic [SB_ENTRIES-1:0][7:0]        sb_entry_mask;
  logic [SB_ENTRIES-1:0]             sb_entry_freed;
  logic                              sb_head_ready;
  logic [DWORD_W-1:0]                sb_head_dword;
  logic [VINDEX_W-1:0]               sb_head_vindex;
  logic [7:0]                        sb_head_mask;
  logic [XLEN-1:0]                   sb_head_data;
  logic                              sb_head_device;
  logic [1:0]                        sb_head_size;
  logic                              sb_head_pop;
  logic                              sb_empty;
  logic                              sb_committed_empty;
  logic [SB_ENTRIES-1:0]             sb_committed_valid;
  logic [SB_ENTRIES-1:0][DWORD_W-1:0] sb_committed_dword;

  lod_lsu_sb u_sb (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .alloc_valid_e3        (sb_alloc_valid_e3),
    .alloc_dword_e3        (sb_alloc_dword_e3),
    .alloc_vindex_e3       (sb_alloc_vindex_e3),
    .alloc_mask_e3         (sb_alloc_mask_e3),
    .alloc_device_e3       (sb_alloc_device_e3),
    .alloc_size_e3         (sb_alloc_size_e3),
    .alloc_region_e3       (issue_pipe.region[ST_E3]),
    .alloc_index_e3        (sb_alloc_index_e3),
    .free_count            (sb_free_count),
    .data_valid_e5         (sb_data_valid_e5),
    .data_index_e5         (sb_data_index_e5),
    .data_e5               (sb_data_e5),
    .commit                (commit_lsu_ctrl.commit),
    .commit_region         (commit_lsu_ctrl.commit_region),
    .discard_gated         (commit_lsu_ctrl.discard_gated),
    .cut_tail              (sb_cut_tail),
    .cut_index             (sb_cut_index),
    .pick_vindex_e2        (sb_pick_vindex_e2),
    .pick_mask_e2          (sb_pick_mask_e2),
    .pick_valid_e2         (sb_pick_valid_e2),
    .pick_index_e2         (sb_pick_index_e2),
    .check_dword_e3        (sb_check_dword_e3),
    .check_mask_e3         (sb_check_mask_e3),
    .check_overlap_e3      (sb_check_overlap_e3),
    .check_same_bundle_e3  (sb_check_same_bundle_e3),
    .entry_data_valid      (sb_entry_data_valid),
    .entry_data            (sb_entry_data),
    .entry_mask            (sb_entry_mask),
    .entry_freed           (sb_entry_freed),
    .head_ready            (sb_head_ready),
    .head_dword            (sb_head_dword),
    .head_vindex           (sb_head_vindex),
    .head_mask             (sb_head_mask),
    .head_data             (sb_head_data),
    .head_device           (sb_head_device),
    .head_size             (sb_head_size),
    .head_pop              (sb_head_pop),
    .empty                 (sb_empty),
    .committed_empty       (sb_committed_empty),
    .committed_lines_valid (sb_committed_valid),
    .committed_dword       (sb_committed_dword)
  );

  // MSHRs and bus
  logic [2:0]                        mshr_alloc_valid;
  logic [2:0][LINE_W-1:0]            mshr_alloc_line;
  logic [2:0][SET_W-1:0]             mshr_alloc_set;
  logic [2:0]                        mshr_alloc_walker;
  logic [2:0]                        mshr_alloc_walk_id;
  logic [2:0]                        mshr_alloc_granted;
  logic [2:0][MSHR_INDEX_W-1:0]      mshr_alloc_index;
  logic [MSHR_ENTRIES-1:0]           mshr_entry_probe;
  logic [MSHR_ENTRIES-1:0]           mshr_entry_filled;
  logic [MSHR_ENTRIES-1:0]           mshr_entry_error;
  logic [MSHR_ENTRIES-1:0][LINE_W-1:0] mshr_entry_line;
  logic [MSHR_ENTRIES-1:0][SET_W-1:0]  mshr_entry_set;
  logic [MSHR_ENTRIES-1:0][LINE_BYTES*8-1:0] mshr_entry_data;
  logic                              mshr_probe_done;
  logic [MSHR_INDEX_W-1:0]           mshr_probe_index;
  logic                              mshr_fill_done;
  logic [MSHR_INDEX_W-1:0]           mshr_fill_index;
  logic                              mshr_fill_error;
  logic                              writeback_valid;
  logic [LINE_W-1:0]                 writeback_line;
  logic [LINE_BYTES*8-1:0]           writeback_data;
  logic                              writeback_ready;
  logic                              writeback_idle;
  logic                              device_write_valid;
  logic                              device_write_done;
  logic                              device_read_valid;
  logic [PADDR_W-1:0]                device_read_address;
  logic [1:0]                        device_read_size;
  logic                              device_read_done;
  logic [AXI_DATA_W-1:0]             device_read_data;
  logic                              device_read_error;
  logic [AXI_STRB_W-1:0]             device_write_strobe;
  logic [AXI_DATA_W-1:0]             device_write_data;

  lod_lsu_miss u_miss (
    .clk                  (clk),
    .rst_n                (rst_n),
    .alloc_valid          (mshr_alloc_valid),
    .alloc_line           (mshr_alloc_line),
    .alloc_set            (mshr_alloc_set),
    .alloc_walker         (mshr_alloc_walker),
    .alloc_walk_id        (mshr_alloc_walk_id),
    .alloc_granted        (mshr_alloc_granted),
    .alloc_index          (mshr_alloc_index),
    .entry_probe          (mshr_entry_probe),
    .entry_filled         (mshr_entry_filled),
    .entry_error          (mshr_entry_error),
    .entry_line           (mshr_entry_line),
    .entry_set            (mshr_entry_set),
    .entry_data           (mshr_entry_data),
    .probe_done           (mshr_probe_done),
    .probe_index          (mshr_probe_index),
    .fill_done            (mshr_fill_done),
    .fill_index           (mshr_fill_index),
    .writeback_valid      (writeback_valid),
    .writeback_line       (writeback_line),
    .writeback_data       (writeback_data),
    .writeback_ready      (writeback_ready),
    .writeback_idle       (writeback_idle),
    .device_read_valid    (device_read_valid),
    .device_read_address  (device_read_address),
    .device_read_size     (device_read_size),
    .device_read_done     (device_read_done),
    .device_read_data     (device_read_data),
    .device_read_error    (device_read_error),
    .device_write_valid   (device_write_valid),
    .device_write_address ({sb_head_dword, first_byte(sb_head_mask)}),
    .device_write_size    (sb_head_size),
    .device_write_data    (device_write_data),
    .device_write_strobe  (device_write_strobe),
    .device_write_done    (device_write_done),
    .lsu_biu_ar           (lsu_biu_ar),
    .biu_lsu_ar_ready     (biu_lsu_ar_ready),
    .biu_lsu_r            (biu_lsu_r),
    .lsu_biu_aw           (lsu_biu_aw),
    .biu_lsu_aw_ready     (biu_lsu_aw_ready),
    .lsu_biu_w            (lsu_biu_w),
    .biu_lsu_w_ready      (biu_lsu_w_ready),
    .biu_lsu_b            (biu_lsu_b)
  );

  // Fill engine
  logic                     engine_alloc_valid;
  logic [LINE_W-1:0]        engine_alloc_line;
  logic [SET_W-1:0]         engine_alloc_set;
  logic                     engine_alloc_walker;
  logic                     engine_alloc_walk_id;
  logic                     engine_drain_ready;
  logic                     engine_drain_pop;
  logic                     engine_drain_error;
  logic                     lookup_valid;
  logic                     lookup_atomic;
  logic [XLEN-1:0]          atomic_old;
  logic                     atomic_write;
  logic [7:0]               atomic_mask;
  logic [XLEN-1:0]          atomic_data;
  logic                     walk_to_memory;
  logic                     evict_valid;
  logic [LINE_W-1:0]        evict_line;
  logic [LINE_W-1:0]        mshr_fill_line;
  logic [PADDR_W-1:0]       lookup_address;
  logic [SET_W-1:0]         lookup_set;
  logic                     lookup_done;
  logic [PADDR_W-1:0]       lookup_done_address;
  logic                     lookup_hit;
  logic [XLEN-1:0]          lookup_data;
  logic [MSHR_INDEX_W-1:0]  lookup_mshr;
  logic                     clean_line_blocked;

  lod_lsu_fill u_fill (
    .clk               (clk),
    .rst_n             (rst_n),
    .port_enable       (engine_port_enable),
    .port_tag_write    (engine_port_tag_write),
    .port_data_write   (engine_port_data_write),
    .port_set          (engine_port_set),
    .port_row          (engine_port_row),
    .tag_write_data    (engine_tag_write_data),
    .data_write_data   (engine_data_write_data),
    .tag_read_data     (tag_read_data[0]),
    .data_read_data    (data_read_data[0]),
    .state_set         (engine_state_set),
    .state_valid       (engine_valid),
    .state_dirty       (engine_dirty),
    .state_write       (state_write),
    .state_write_way   (state_write_way),
    .state_write_valid (state_write_valid),
    .state_write_dirty (state_write_dirty),
    .alloc_valid       (engine_alloc_valid),
    .alloc_line        (engine_alloc_line),
    .alloc_set         (engine_alloc_set),
    .alloc_walker      (engine_alloc_walker),
    .alloc_walk_id     (engine_alloc_walk_id),
    .alloc_granted     (mshr_alloc_granted[2]),
    .alloc_index       (mshr_alloc_index[2]),
    .entry_probe       (mshr_entry_probe),
    .entry_filled      (mshr_entry_filled),
    .entry_error       (mshr_entry_error),
    .entry_line        (mshr_entry_line),
    .entry_set         (mshr_entry_set),
    .entry_data        (mshr_entry_data),
    .probe_done        (mshr_probe_done),
    .probe_index       (mshr_probe_index),
    .fill_done         (mshr_fill_done),
    .fill_index        (mshr_fill_index),
    .fill_error        (mshr_fill_error),
    .fill_line         (mshr_fill_line),
    .writeback_valid   (writeback_valid),
    .writeback_line    (writeback_line),
    .writeback_data    (writeback_data),
    .writeback_ready   (writeback_ready),
    .writeback_idle    (writeback_idle),
    .drain_ready       (engine_drain_ready),
    .drain_dword       (sb_head_dword),
    .drain_set         (sb_head_vindex[VINDEX_W-1:3]),
    .drain_mask        (sb_head_mask),
    .drain_data        (sb_head_data),
    .drain_pop         (engine_drain_pop),
    .drain_error       (engine_drain_error),
    .lookup_valid      (lookup_valid),
    .lookup_atomic     (lookup_atomic),
    .lookup_address    (lookup_address),
    .lookup_set        (lookup_set),
    .lookup_done       (lookup_done),
    .lookup_done_address (lookup_done_address),
    .lookup_hit        (lookup_hit),
    .lookup_data       (lookup_data),
    .lookup_mshr       (lookup_mshr),
    .atomic_old        (atomic_old),
    .atomic_write      (atomic_write),
    .atomic_mask       (atomic_mask),
    .atomic_data       (atomic_data),
    .ptw_req           (mmu_lsu_ptw_req),
    .ptw_ready         (lsu_mmu_ptw_ready),
    .ptw_resp          (lsu_mmu_ptw_resp),
    .walk_to_memory    (walk_to_memory),
    .clean_all         (commit_lsu_ctrl.clean_all),
    .clean_line        (commit_lsu_ctrl.clean_line),
    .clean_address     (commit_lsu_ctrl.address[PADDR_W-1:0]),
    .clean_line_blocked (clean_line_blocked),
    .clean_done        (lsu_commit_status.clean_done),
    .evict_valid       (evict_valid),
    .evict_line        (evict_line),
    .busy_write        (engine_busy_write),
    .busy_write_set    (engine_busy_write_set)
  );

  // Drain: cacheable stores through the engine, device stores to the bus
  assign engine_drain_ready = sb_head_ready && !sb_head_device;
  assign device_write_valid = sb_head_ready && sb_head_device;
  assign sb_head_pop = engine_drain_pop || device_write_done;
  assign lsu_commit_status.store_bus_error = engine_drain_error;

  always_comb begin
    device_write_data = {2{sb_head_data}};
    device_write_strobe = '0;
    device_write_strobe[{sb_head_dword[0], 3'b000} +: 8] = sb_head_mask;
  end

  // A line clean waits for committed stores to its line
  logic [LINE_W-1:0] clean_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_line_q <= '0;
    end else if (commit_lsu_ctrl.clean_line) begin
      clean_line_q <= commit_lsu_ctrl.address[PADDR_W-1:LINE_OFFSET_W];
    end
  end

  always_comb begin
    clean_line_blocked = 1'b0;
    for (int i = 0; i < SB_ENTRIES; i++) begin
      if (sb_committed_valid[i] && sb_committed_dword[i][DWORD_W-1:3] == clean_line_q) begin
        clean_line_blocked = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // E1: address
  // ---------------------------------------------------------------------------

  logic [NUM_LS-1:0][XLEN-1:0] vaddr_e1;
  logic [NUM_LS-1:0]           enter_e2;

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

  e2_t [NUM_LS-1:0]          e2_q;
  logic [NUM_LS-1:0]         e2_fresh_q;
  logic [NUM_LS-1:0]         e2_stall;
  logic [NUM_LS-1:0]         e2_tlb_wait;
  logic                      e2_moves;
  logic                      e3_moves;
  logic [NUM_LS-1:0]         pipe_port_read;
  logic [NUM_LS-1:0]         engine_port_write;
  logic [NUM_LS-1:0]         engine_port_read;
  logic [NUM_LS-1:0]         write_port_q;
  logic [NUM_LS-1:0]         write_tag_q;
  logic [NUM_LS-1:0][WAYS-1:0] write_way_q;
  logic [SET_W-1:0]          write_set_q;
  logic [1:0]                write_row_q;

  assign e2_moves = !issue_pipe.hold[ST_E2];
  assign e3_moves = !issue_pipe.hold[ST_E3];

  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      sb_pick_vindex_e2[p] = e2_q[p].vaddr[13:3];
      sb_pick_mask_e2[p] = access_mask(e2_q[p].size, e2_q[p].vaddr[2:0]);
      state_read_set[p] = e2_q[p].vaddr[13:6];
      // Data read before an engine write to the same set is stale, and the
      // write lands one cycle after the engine issues it
      e2_stall[p] = e2_q[p].valid
                    && (!e2_fresh_q[p] || e2_tlb_wait[p]
                        || (engine_busy_write && engine_busy_write_set == e2_q[p].vaddr[13:6])
                        || (|write_port_q && write_set_q == e2_q[p].vaddr[13:6]));
    end
  end

  // Engine writes
  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      engine_port_write[p] = engine_port_tag_write[p] || |engine_port_data_write[p];
      engine_port_read[p] = engine_port_enable[p] && !engine_port_write[p];
    end
  end

  // The array write is registered here and performed in the next cycle, so
  // the macros' write data, address and enables come straight from flops. The
  // engine never reads in the cycle after a write, and E2 holds on the set.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_port_q <= '0;
      write_tag_q <= '0;
      write_way_q <= '0;
    end else begin
      write_port_q <= engine_port_write;
      write_tag_q <= engine_port_tag_write;
      write_way_q <= engine_port_data_write;
    end
  end

  always_ff @(posedge clk) begin
    if (|engine_port_write) begin
      write_set_q <= engine_port_set;
      write_row_q <= engine_port_row;
      write_tags_q <= engine_tag_write_data;
      write_data_q <= engine_data_write_data;
    end
  end

  // Port use: the write buffer first, then engine reads, else the pipe reads
  // for E2 or the op entering it
  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      pipe_port_read[p] = !engine_port_read[p] && !write_port_q[p];
      port_enable[p] = 1'b1;
      port_tag_write[p] = write_tag_q[p];
      port_data_write[p] = write_way_q[p];
      if (write_port_q[p]) begin
        port_set[p] = write_set_q;
        port_row[p] = write_row_q;
      end else if (engine_port_read[p]) begin
        port_set[p] = engine_port_set;
        port_row[p] = engine_port_row;
      end else if (issue_pipe.hold[ST_E2] || !enter_e2[p]) begin
        port_set[p] = e2_q[p].vaddr[13:6];
        port_row[p] = e2_q[p].vaddr[5:4];
      end else begin
        port_set[p] = vaddr_e1[p][13:6];
        port_row[p] = vaddr_e1[p][5:4];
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
          end
        end else if (issue_pipe.kill[ST_E2]) begin
          e2_q[p].valid <= 1'b0;
        end
        e2_fresh_q[p] <= pipe_port_read[p];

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
    .invalid_e2         (invalid_e2),
    .tlb_wait_e2        (e2_tlb_wait),
    .paddr_e2           (paddr_e2),
    .fault_e2           (fault_e2),
    .lsu_mmu_dtlb_req   (lsu_mmu_dtlb_req),
    .mmu_lsu_dtlb_ready (mmu_lsu_dtlb_ready),
    .mmu_lsu_dtlb_fill  (mmu_lsu_dtlb_fill),
    .mmu_tlb_flush      (mmu_tlb_flush)
  );

  // ---------------------------------------------------------------------------
  // E3: hit, forwarding and outcome
  // ---------------------------------------------------------------------------

  e3_t [NUM_LS-1:0]      e3_q;
  ls_resp_t [NUM_LS-1:0] e3_resp;
  pend_t [NUM_LS-1:0]    e3_pend;
  logic [NUM_LS-1:0]     e3_stall_pipe;
  logic [NUM_LS-1:0]     e3_first;
  logic                  first_late_fault;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e3_q <= '0;
    end else begin
      for (int p = 0; p < NUM_LS; p++) begin
        if (e3_moves) begin
          e3_q[p] <= '0;
          if (e2_q[p].valid && !issue_pipe.hold[ST_E2] && !issue_pipe.kill[ST_E2]) begin
            e3_q[p].valid <= 1'b1;
            e3_q[p].is_load <= e2_q[p].is_load;
            e3_q[p].is_store <= e2_q[p].is_store;
            e3_q[p].is_atomic <= e2_q[p].is_atomic;
            e3_q[p].op <= e2_q[p].op;
            e3_q[p].native_class <= e2_q[p].native_class;
            e3_q[p].size <= e2_q[p].size;
            e3_q[p].is_unsigned <= e2_q[p].is_unsigned;
            e3_q[p].nan_box <= e2_q[p].nan_box;
            e3_q[p].vaddr <= e2_q[p].vaddr;
            e3_q[p].invalid <= e2_q[p].invalid;
            e3_q[p].paddr <= paddr_e2[p];
            e3_q[p].fault <= fault_e2[p];
            e3_q[p].pick_valid <= sb_pick_valid_e2[p];
            e3_q[p].pick_index <= sb_pick_index_e2[p];
            e3_q[p].line_valid <= state_read_valid[p];
            e3_q[p].tags <= tag_read_data[p];
            e3_q[p].rows <= data_read_data[p];
          end
        end else if (issue_pipe.kill[ST_E3]) begin
          e3_q[p].valid <= 1'b0;
        end else if (e3_first[p]) begin
          e3_q[p].resolved <= 1'b1;
          e3_q[p].resp <= e3_resp[p];
        end
      end
    end
  end

  // Lookup results of E3, before any allocation
  logic [NUM_LS-1:0][7:0]      e3_mask;
  logic [NUM_LS-1:0]           e3_hit;
  logic [NUM_LS-1:0][XLEN-1:0] e3_cache_dword;
  logic [NUM_LS-1:0]           e3_forward;
  logic [NUM_LS-1:0]           e3_device;
  logic [NUM_LS-1:0]           e3_fault;
  logic [NUM_LS-1:0]           e3_dropped;
  logic [NUM_LS-1:0]           e3_miss;
  logic [NUM_LS-1:0][7:0]      rsc_valid_e3;
  logic [NUM_LS-1:0][7:0]      rsc_invalid_e3;
  logic [NUM_LS-1:0][XLEN-1:0] rsc_data_e3;

  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      logic [WAYS-1:0] hit_way;
      logic [ROW_W-1:0] row;
      e3_first[p] = e3_q[p].valid && !e3_q[p].resolved && !e3_stall_pipe[p]
                    && !issue_pipe.kill[ST_E3];
      e3_mask[p] = access_mask(e3_q[p].size, e3_q[p].paddr[2:0]);
      sb_check_dword_e3[p] = e3_q[p].paddr[PADDR_W-1:3];
      sb_check_mask_e3[p] = e3_mask[p];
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
      e3_forward[p] = e3_q[p].pick_valid
                      && sb_check_overlap_e3[p] == (SB_ENTRIES'(1) << e3_q[p].pick_index)
                      && (sb_entry_mask[e3_q[p].pick_index] & e3_mask[p]) == e3_mask[p];
      // an exception of LS0 stops the younger access of the bundle too
      e3_fault[p] = e3_q[p].fault.valid || (p == 1 && e3_q[0].valid && e3_q[0].fault.valid);
      e3_dropped[p] = runahead_ctrl.active
                      && (e3_q[p].invalid || e3_fault[p] || e3_device[p] || e3_q[p].is_atomic);
    end
  end

  // Allocation ports: the two pipes, then the fill engine
  assign mshr_alloc_valid = {engine_alloc_valid,
                             e3_miss[1] && !issue_pipe.kill[ST_E3],
                             e3_miss[0] && !issue_pipe.kill[ST_E3]};
  assign mshr_alloc_line = {engine_alloc_line,
                            e3_q[1].paddr[PADDR_W-1:LINE_OFFSET_W],
                            e3_q[0].paddr[PADDR_W-1:LINE_OFFSET_W]};
  assign mshr_alloc_set = {engine_alloc_set, e3_q[1].vaddr[13:6], e3_q[0].vaddr[13:6]};
  assign mshr_alloc_walker = {engine_alloc_walker, 2'b00};
  assign mshr_alloc_walk_id = {engine_alloc_walk_id, 2'b00};

  // Store buffer allocation in slot order
  logic [NUM_LS-1:0] sb_full_gated;
  logic first_allocates;

  // An exception that LS0 finds in E3 keeps LS1 out of the store buffer too
  assign first_late_fault = e3_q[0].valid && !e3_q[0].resolved && !e3_fault[0] && !e3_dropped[0]
                            && ((e3_q[0].is_load && csr_cfg.native_mode
                                 && |sb_check_overlap_e3[0] && !e3_forward[0])
                                || (e3_q[0].is_store && csr_cfg.native_mode && sb_committed_empty
                                    && sb_free_count == '0));

  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      e3_miss[p] = e3_q[p].valid && !e3_q[p].resolved && e3_q[p].is_load && !e3_fault[p]
                   && !(p == 1 && first_late_fault)
                   && !(e3_q[p].invalid && runahead_ctrl.active) && !e3_device[p]
                   && !(|sb_check_overlap_e3[p]) && !e3_hit[p];
    end
  end
  assign first_allocates = e3_q[0].valid && !e3_q[0].resolved && e3_q[0].is_store
                           && !e3_fault[0] && !runahead_ctrl.active && sb_free_count != '0
                           && !issue_pipe.kill[ST_E3];

  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      logic wants;
      logic [SB_INDEX_W:0] needed;
      wants = e3_q[p].valid && !e3_q[p].resolved && e3_q[p].is_store && !e3_fault[p]
              && !runahead_ctrl.active && !(p == 1 && first_late_fault);
      needed = (SB_INDEX_W+1)'(1) + (SB_INDEX_W+1)'(p == 1 && first_allocates);
      sb_alloc_valid_e3[p] = wants && sb_free_count >= needed && !issue_pipe.kill[ST_E3];
      sb_alloc_dword_e3[p] = e3_q[p].paddr[PADDR_W-1:3];
      sb_alloc_vindex_e3[p] = e3_q[p].vaddr[13:3];
      sb_alloc_mask_e3[p] = e3_mask[p];
      sb_alloc_device_e3[p] = e3_device[p];
      sb_alloc_size_e3[p] = e3_q[p].size;
      // In native mode a buffer full of gated stores can never drain: roll back
      sb_full_gated[p] = wants && sb_free_count < needed && csr_cfg.native_mode
                         && sb_committed_empty;
      e3_stall_pipe[p] = wants && sb_free_count < needed && !sb_full_gated[p];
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
      e3_resp[p].valid = e3_q[p].valid;
      e3_resp[p].status = LS_DONE;
      e3_resp[p].fault = e3_q[p].fault;
      e3_pend[p] = '0;
      e3_pend[p].atomic = e3_q[p].is_atomic;
      e3_pend[p].op = e3_q[p].op;
      e3_pend[p].paddr = e3_q[p].paddr;
      e3_pend[p].vaddr = e3_q[p].vaddr;
      e3_pend[p].set = e3_q[p].vaddr[13:6];
      e3_pend[p].size = e3_q[p].size;
      e3_pend[p].is_unsigned = e3_q[p].is_unsigned;
      e3_pend[p].nan_box = e3_q[p].nan_box;
      e3_pend[p].device = e3_device[p];
      e3_pend[p].sb_index = e3_q[p].pick_index;
      e3_pend[p].wait_mask = sb_check_overlap_e3[p];
      e3_pend[p].mshr = mshr_alloc_index[p];

      // runahead loads see the store cache over everything else
      dword = e3_forward[p] ? sb_entry_data[e3_q[p].pick_index] : e3_cache_dword[p];
      for (int b = 0; b < 8; b++) begin
        if (runahead_ctrl.active && rsc_valid_e3[p][b]) begin
          dword[b * 8 +: 8] = rsc_data_e3[p][b * 8 +: 8];
        end
      end
      rsc_blocked = runahead_ctrl.active && |(rsc_invalid_e3[p] & e3_mask[p]);

      if (!e3_q[p].valid || e3_q[p].resolved) begin
        e3_resp[p] = e3_q[p].resp;
      end else if (e3_dropped[p]) begin
        e3_resp[p].status = e3_q[p].is_store ? LS_DONE : LS_INVALID;
        e3_resp[p].fault = '0;
      end else if (e3_fault[p] || (p == 1 && first_late_fault)) begin
        e3_resp[p].fault.valid = e3_q[p].fault.valid;
      end else if (e3_q[p].is_atomic) begin
        if (e3_device[p]) begin
          e3_resp[p].fault.valid = 1'b1;
          e3_resp[p].fault.cause = EXC_STORE_ACCESS;
        end else begin
          e3_resp[p].status = LS_PENDING;
          e3_pend[p].kind = PEND_ATOMIC;
        end
      end else if (e3_q[p].is_store) begin
        e3_resp[p].status = LS_DONE;
        if (sb_full_gated[p]) begin
          e3_resp[p].fault.valid = 1'b1;
          e3_resp[p].fault.cause = EVT_SB_FULL_GATED;
        end
      end else if (sb_check_same_bundle_e3[p]) begin
        e3_resp[p].fault.valid = 1'b1;
        e3_resp[p].fault.cause = EVT_ILLEGAL_BUNDLE;
      end else if (rsc_blocked) begin
        e3_resp[p].status = LS_INVALID;
      end else if (e3_device[p]) begin
        // a device load reads the device, after any overlapping store has gone out
        e3_resp[p].status = LS_PENDING;
        e3_pend[p].kind = (|sb_check_overlap_e3[p]) ? PEND_DRAIN : PEND_DEVICE;
      end else if (e3_forward[p] && sb_entry_data_valid[e3_q[p].pick_index]) begin
        e3_resp[p].data = align_load(dword, e3_q[p].paddr[2:0], e3_q[p].size,
                                     e3_q[p].is_unsigned, e3_q[p].nan_box);
      end else if (e3_forward[p]) begin
        e3_resp[p].status = LS_PENDING;
        e3_pend[p].kind = PEND_DATA;
      end else if (|sb_check_overlap_e3[p]) begin
        if (csr_cfg.native_mode) begin
          e3_resp[p].fault.valid = 1'b1;
          e3_resp[p].fault.cause = EVT_NO_FORWARD;
        end else if (runahead_ctrl.active) begin
          e3_resp[p].status = LS_INVALID;
        end else begin
          e3_resp[p].status = LS_PENDING;
          e3_pend[p].kind = PEND_DRAIN;
        end
      end else if (e3_hit[p]) begin
        e3_resp[p].data = align_load(dword, e3_q[p].paddr[2:0], e3_q[p].size,
                                     e3_q[p].is_unsigned, e3_q[p].nan_box);
      end else if (runahead_ctrl.active) begin
        e3_resp[p].status = LS_INVALID;
      end else begin
        e3_resp[p].status = LS_PENDING;
        // a refill that completes now wrote the line after our array read
        e3_pend[p].kind = (mshr_fill_done && mshr_fill_index == mshr_alloc_index[p])
                          ? PEND_LOOKUP : PEND_REFILL;
      end
      e3_resp[p].fault.tval = e3_q[p].fault.tval;
    end
  end

  assign lsu_issue_e3 = e3_resp;

  // ---------------------------------------------------------------------------
  // Runahead store cache
  // ---------------------------------------------------------------------------

  logic [NUM_LS-1:0]              rsc_mark_valid_e3;
  logic [NUM_LS-1:0]              rsc_write_valid_e5;
  logic [NUM_LS-1:0][DWORD_W-1:0] rsc_write_dword_e5;
  logic [NUM_LS-1:0][7:0]         rsc_write_mask_e5;
  logic [NUM_LS-1:0][XLEN-1:0]    rsc_write_data_e5;
  logic [NUM_LS-1:0]              rsc_write_invalid_e5;
  logic [NUM_LS-1:0][DWORD_W-1:0] e3_dword;
  logic [NUM_LS-1:0][2:0]         e3_offset;
  logic [NUM_LS-1:0]              e3_runahead_store;

  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      e3_dword[p] = e3_q[p].paddr[PADDR_W-1:3];
      e3_offset[p] = e3_q[p].paddr[2:0];
      e3_runahead_store[p] = runahead_ctrl.active && e3_q[p].is_store && !e3_dropped[p];
      rsc_mark_valid_e3[p] = e3_first[p] && e3_runahead_store[p];
    end
  end

  lod_lsu_rsc u_rsc (
    .clk              (clk),
    .rst_n            (rst_n),
    .clear            (commit_lsu_ctrl.clear_runahead),
    .mark_valid_e3    (rsc_mark_valid_e3),
    .mark_dword_e3    (e3_dword),
    .mark_mask_e3     (e3_mask),
    .write_valid_e5   (rsc_write_valid_e5),
    .write_dword_e5   (rsc_write_dword_e5),
    .write_mask_e5    (rsc_write_mask_e5),
    .write_data_e5    (rsc_write_data_e5),
    .write_invalid_e5 (rsc_write_invalid_e5),
    .read_dword_e3    (e3_dword),
    .read_valid_e3    (rsc_valid_e3),
    .read_invalid_e3  (rsc_invalid_e3),
    .read_data_e3     (rsc_data_e3)
  );

  // ---------------------------------------------------------------------------
  // Pending loads, store data and returns
  // ---------------------------------------------------------------------------

  logic [NUM_LS-1:0] e3_valid;

  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      e3_valid[p] = e3_q[p].valid;
    end
  end

  lod_lsu_pending u_pending (
    .clk                  (clk),
    .rst_n                (rst_n),
    .issue_pipe           (issue_pipe),
    .runahead_ctrl        (runahead_ctrl),
    .e3_valid             (e3_valid),
    .e3_first             (e3_first),
    .e3_pend              (e3_pend),
    .e3_sb_valid          (sb_alloc_valid_e3),
    .e3_sb_index          (sb_alloc_index_e3),
    .e3_offset            (e3_offset),
    .e3_dword             (e3_dword),
    .e3_mask              (e3_mask),
    .e3_runahead_store    (e3_runahead_store),
    .sb_entry_data_valid  (sb_entry_data_valid),
    .sb_entry_data        (sb_entry_data),
    .sb_entry_freed       (sb_entry_freed),
    .sb_empty             (sb_empty),
    .sb_committed_empty   (sb_committed_empty),
    .sb_data_valid_e5     (sb_data_valid_e5),
    .sb_data_index_e5     (sb_data_index_e5),
    .sb_data_e5           (sb_data_e5),
    .sb_cut_tail          (sb_cut_tail),
    .sb_cut_index         (sb_cut_index),
    .rsc_write_valid_e5   (rsc_write_valid_e5),
    .rsc_write_dword_e5   (rsc_write_dword_e5),
    .rsc_write_mask_e5    (rsc_write_mask_e5),
    .rsc_write_data_e5    (rsc_write_data_e5),
    .rsc_write_invalid_e5 (rsc_write_invalid_e5),
    .issue_lsu_e5         (issue_lsu_e5),
    .lookup_valid         (lookup_valid),
    .lookup_atomic        (lookup_atomic),
    .lookup_address       (lookup_address),
    .lookup_set           (lookup_set),
    .lookup_done          (lookup_done),
    .lookup_done_address  (lookup_done_address),
    .lookup_hit           (lookup_hit),
    .lookup_data          (lookup_data),
    .lookup_mshr          (lookup_mshr),
    .atomic_old           (atomic_old),
    .atomic_write         (atomic_write),
    .atomic_mask          (atomic_mask),
    .atomic_data          (atomic_data),
    .evict_valid          (evict_valid),
    .evict_line           (evict_line),
    .fill_done            (mshr_fill_done),
    .fill_index           (mshr_fill_index),
    .fill_error           (mshr_fill_error),
    .fill_line            (mshr_fill_line),
    .device_read_valid    (device_read_valid),
    .device_read_address  (device_read_address),
    .device_read_size     (device_read_size),
    .device_read_done     (device_read_done),
    .device_read_data     (device_read_data),
    .device_read_error    (device_read_error),
    .lsu_issue_return     (lsu_issue_return),
    .lsu_runahead         (lsu_runahead)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  always_comb begin
    lsu_issue_status = '0;
    lsu_issue_status.e2_stall = |e2_stall;
    lsu_issue_status.e3_stall = |e3_stall_pipe;
    lsu_issue_status.sb_empty = sb_empty;
    lsu_issue_status.sb_committed_empty = sb_committed_empty;
  end

  assign lsu_commit_status.drain_done = sb_committed_empty;

  // Configuration and control fields that belong to other units
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{csr_cfg, commit_lsu_ctrl, sb_head_vindex[2:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic logic [7:0] access_mask(mem_size_e size, logic [2:0] offset);
    logic [7:0] base;
    case (size)
      SIZE_B: base = 8'h01;
      SIZE_H: base = 8'h03;
      SIZE_W: base = 8'h0f;
      default: base = 8'hff;
    endcase
    return base << offset;
  endfunction

  function automatic logic [2:0] first_byte(logic [7:0] mask);
    for (int b = 7; b >= 0; b--) begin
      if (mask[b]) begin
        first_byte = 3'(b);
      end
    end
    if (mask == '0) begin
      first_byte = '0;
    end
  endfunction

  function automatic logic [XLEN-1:0] align_load(logic [XLEN-1:0] dword, logic [2:0] offset,
                                                 mem_size_e size, logic is_unsigned,
                                                 logic nan_box);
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
