// Load/store unit: two pipes that add the address in E1, read the DTLB, the
// arrays of their own D-cache copy and pick a store buffer entry in E2, and
// check, forward and align in E3. Loads that cannot finish in E3 stay pending
// in the LSU stage registers, which follow the stage control, and return in
// program order. The fill engine, MSHRs, store buffer and array write stage
// sit behind the pipes, and the stride prefetcher beside them.
module lod_lsu
  import lod_pkg::*;
  import lod_lsu_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  csr_cfg_t csr_cfg,
  input  pipe_ctrl_t issue_pipe,
  input  ls_req_t [1:0] issue_lsu_e1,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the addresses and modes of the IS bundle name the loads
  input  bundle_t gdec_issue_bundle,
  input  bundle_t ndec_issue_bundle,
  /* verilator lint_on UNUSEDSIGNAL */
  output ls_resp_t [1:0] lsu_issue_e3,
  input  ls_data_t [1:0] issue_lsu_e5,
  output ls_return_t lsu_issue_return,
  output lsu_status_t lsu_issue_status,
  input  commit_lsu_t commit_lsu_ctrl,
  output lsu_commit_t lsu_commit_status,
  output logic lsu_commit_device_sent_w,
  output tlb_req_t [1:0] lsu_mmu_dtlb_req,
  output logic [1:0] lsu_mmu_dtlb_bare,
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
  logic [NUM_LS-1:0][WAYS-1:0]         state_read_mark;
  logic [SET_W-1:0]                    pf_check_set;
  logic [WAYS-1:0]                     pf_check_valid;
  logic                                mark_write;
  logic                                mark_write_value;
  logic [NUM_LS-1:0]                   mark_clear;
  logic [NUM_LS-1:0][SET_W-1:0]        mark_clear_set;
  logic [NUM_LS-1:0][WAYS-1:0]         mark_clear_way;

  logic [NUM_LS-1:0]                   engine_port_enable;
  logic [NUM_LS-1:0]                   engine_port_tag_write;
  logic [NUM_LS-1:0][WAYS-1:0]         engine_port_data_write;
  logic [SET_W-1:0]                    engine_port_set;
  logic [1:0]                          engine_port_row;
  logic [WAYS-1:0][TAG_W-1:0]          engine_tag_write_data;
  logic [ROW_W-1:0]                    engine_data_write_data;
  logic [WAYS-1:0][TAG_W-1:0]          write_tags;
  logic [ROW_W-1:0]                    write_data;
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
    .tag_write_data    (write_tags),
    .data_write_data   (write_data),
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
    .state_write_dirty (state_write_dirty),
    .state_read_mark   (state_read_mark),
    .check_set         (pf_check_set),
    .check_valid       (pf_check_valid),
    .mark_write        (mark_write),
    .mark_write_value  (mark_write_value),
    .mark_clear        (mark_clear),
    .mark_clear_set    (mark_clear_set),
    .mark_clear_way    (mark_clear_way)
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
  logic [NUM_LS-1:0]                 sb_data_invalid_e5;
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
  logic [NUM_LS-1:0][VINDEX_W-1:0]   sb_check_vindex_e3;
  logic [NUM_LS-1:0][SB_ENTRIES-1:0] sb_check_overlap_e3;
  logic [NUM_LS-1:0][SB_ENTRIES-1:0] sb_check_synonym_e3;
  logic [SB_ENTRIES-1:0]             sb_entry_gated;
  logic [SB_ENTRIES-1:0]             sb_entry_data_valid;
  logic [SB_ENTRIES-1:0]             sb_entry_data_invalid;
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
    .data_invalid_e5       (sb_data_invalid_e5),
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
    .check_vindex_e3       (sb_check_vindex_e3),
    .check_overlap_e3      (sb_check_overlap_e3),
    .check_synonym_e3      (sb_check_synonym_e3),
    .entry_data_valid      (sb_entry_data_valid),
    .entry_data_invalid    (sb_entry_data_invalid),
    .entry_data            (sb_entry_data),
    .entry_mask            (sb_entry_mask),
    .entry_freed           (sb_entry_freed),
    .entry_gated           (sb_entry_gated),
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
  logic [MSHR_ENTRIES-1:0]           mshr_entry_waiting;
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
  logic [PADDR_W-1:0]                device_write_address;
  logic                              pf_alloc_valid;
  logic [LINE_W-1:0]                 pf_alloc_line;
  logic [SET_W-1:0]                  pf_alloc_set;
  logic                              pf_alloc_granted;
  logic                              pf_alloc_match;
  logic [MSHR_ENTRIES-1:0]           mshr_entry_prefetch;
  logic [PF_USED_W-1:0]              pf_used_merge;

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
    .prefetch_valid       (pf_alloc_valid),
    .prefetch_line        (pf_alloc_line),
    .prefetch_set         (pf_alloc_set),
    .prefetch_limit       (csr_cfg.prefetch_limit),
    .prefetch_granted     (pf_alloc_granted),
    .prefetch_match       (pf_alloc_match),
    .entry_prefetch       (mshr_entry_prefetch),
    .prefetch_used_merge  (pf_used_merge),
    .entry_probe          (mshr_entry_probe),
    .entry_filled         (mshr_entry_filled),
    .entry_waiting        (mshr_entry_waiting),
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
    .device_write_address (device_write_address),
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
    .mark_write        (mark_write),
    .mark_write_value  (mark_write_value),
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
    .entry_prefetch    (mshr_entry_prefetch),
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


  // ---------------------------------------------------------------------------
  // Pipes E1 to E3
  // ---------------------------------------------------------------------------

  logic [NUM_LS-1:0][SET_W-1:0]   pipe_read_set;
  logic [NUM_LS-1:0][1:0]         pipe_read_row;
  logic [NUM_LS-1:0]              pipe_read_granted;
  logic                           write_busy;
  logic [SET_W-1:0]               write_set;
  logic [NUM_LS-1:0]              e3_valid;
  logic [NUM_LS-1:0]              e3_first;
  pend_t [NUM_LS-1:0]             e3_pend;
  logic [NUM_LS-1:0][2:0]         e3_offset;
  logic [NUM_LS-1:0][DWORD_W-1:0] e3_dword;
  logic [NUM_LS-1:0][7:0]         e3_mask;
  logic [NUM_LS-1:0]              e3_runahead_store;
  logic [NUM_LS-1:0]              rsc_mark_valid_e3;
  logic [NUM_LS-1:0][7:0]         rsc_valid_e3;
  logic [NUM_LS-1:0][7:0]         rsc_invalid_e3;
  logic [NUM_LS-1:0][XLEN-1:0]    rsc_data_e3;
  logic                           e2_stall_any;
  logic                           e3_stall_any;
  alias_load_t [NUM_LS-1:0]       e3_alias;
  logic [NUM_LS-1:0]              e3_check;
  logic [NUM_LS-1:0][ALIAS_ENTRIES-1:0] e3_check_mask;
  logic [NUM_LS-1:0]              e3_alias_fault;
  alias_load_t [LSU_FLIGHT_STAGES-1:0][NUM_LS-1:0] alias_flight;
  pf_name_t [NUM_LS-1:0]          name_is;
  logic [MSHR_INDEX_W-1:0]        w_miss_mshr;
  logic                           w_long_wait;
  logic                           pf_read_valid;
  logic [SET_W-1:0]               pf_read_set;
  logic [NUM_LS-1:0]              pf_read_taken;
  pf_event_t [NUM_LS-1:0]         pf_event_e3;
  logic [PF_USED_W-1:0]           pf_used_hit;

  // Load names from the bundle in IS, as the issue unit picks it
  always_comb begin
    logic              guest;
    logic              native;
    logic [16:1]       pc;
    logic [16:1]       pc_second;
    logic [NUM_LS-1:0] second;
    guest = gdec_issue_bundle.valid;
    native = guest ? gdec_issue_bundle.native : ndec_issue_bundle.native;
    pc = guest ? gdec_issue_bundle.pc[16:1] : ndec_issue_bundle.pc[16:1];
    pc_second = guest ? gdec_issue_bundle.pc_second[16:1] : ndec_issue_bundle.pc_second[16:1];
    for (int p = 0; p < NUM_LS; p++) begin
      second[p] = guest ? gdec_issue_bundle.slot[p].seq : ndec_issue_bundle.slot[p].seq;
      name_is[p] = pf_name(second[p] ? pc_second : pc, native, native && p == 1);
    end
  end

  lod_lsu_pipe u_pipe (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .csr_cfg                 (csr_cfg),
    .issue_pipe              (issue_pipe),
    .runahead_ctrl           (runahead_ctrl),
    .issue_lsu_e1            (issue_lsu_e1),
    .name_is                 (name_is),
    .w_long_wait             (w_long_wait),
    .lsu_issue_e3            (lsu_issue_e3),
    .e2_stall_any            (e2_stall_any),
    .e3_stall_any            (e3_stall_any),
    .lsu_mmu_dtlb_req        (lsu_mmu_dtlb_req),
    .lsu_mmu_dtlb_bare       (lsu_mmu_dtlb_bare),
    .mmu_lsu_dtlb_ready      (mmu_lsu_dtlb_ready),
    .mmu_lsu_dtlb_fill       (mmu_lsu_dtlb_fill),
    .mmu_tlb_flush           (mmu_tlb_flush),
    .walk_to_memory          (walk_to_memory),
    .read_set                (pipe_read_set),
    .read_row                (pipe_read_row),
    .read_granted            (pipe_read_granted),
    .tag_read_data           (tag_read_data),
    .data_read_data          (data_read_data),
    .state_read_set          (state_read_set),
    .state_read_valid        (state_read_valid),
    .state_read_mark         (state_read_mark),
    .pf_read_valid           (pf_read_valid),
    .pf_read_set             (pf_read_set),
    .pf_read_taken           (pf_read_taken),
    .pf_event_e3             (pf_event_e3),
    .mark_clear              (mark_clear),
    .mark_clear_set          (mark_clear_set),
    .mark_clear_way          (mark_clear_way),
    .used_hit                (pf_used_hit),
    .engine_busy_write       (engine_busy_write),
    .engine_busy_write_set   (engine_busy_write_set),
    .write_busy              (write_busy),
    .write_set               (write_set),
    .sb_pick_vindex_e2       (sb_pick_vindex_e2),
    .sb_pick_mask_e2         (sb_pick_mask_e2),
    .sb_pick_valid_e2        (sb_pick_valid_e2),
    .sb_pick_index_e2        (sb_pick_index_e2),
    .sb_check_dword_e3       (sb_check_dword_e3),
    .sb_check_mask_e3        (sb_check_mask_e3),
    .sb_check_vindex_e3      (sb_check_vindex_e3),
    .sb_check_overlap_e3     (sb_check_overlap_e3),
    .sb_check_synonym_e3     (sb_check_synonym_e3),
    .sb_entry_gated          (sb_entry_gated),
    .sb_entry_data_valid     (sb_entry_data_valid),
    .sb_entry_data_invalid   (sb_entry_data_invalid),
    .sb_entry_data           (sb_entry_data),
    .sb_entry_mask           (sb_entry_mask),
    .sb_free_count           (sb_free_count),
    .sb_committed_empty      (sb_committed_empty),
    .sb_alloc_valid_e3       (sb_alloc_valid_e3),
    .sb_alloc_dword_e3       (sb_alloc_dword_e3),
    .sb_alloc_vindex_e3      (sb_alloc_vindex_e3),
    .sb_alloc_mask_e3        (sb_alloc_mask_e3),
    .sb_alloc_device_e3      (sb_alloc_device_e3),
    .sb_alloc_size_e3        (sb_alloc_size_e3),
    .e3_alias                (e3_alias),
    .e3_check                (e3_check),
    .e3_check_mask           (e3_check_mask),
    .e3_alias_fault          (e3_alias_fault),
    .mshr_alloc_valid        (mshr_alloc_valid[1:0]),
    .mshr_alloc_line         (mshr_alloc_line[1:0]),
    .mshr_alloc_set          (mshr_alloc_set[1:0]),
    .mshr_alloc_granted      (mshr_alloc_granted[1:0]),
    .mshr_alloc_index        (mshr_alloc_index[1:0]),
    .mshr_fill_done          (mshr_fill_done),
    .mshr_fill_index         (mshr_fill_index),
    .rsc_mark_valid_e3       (rsc_mark_valid_e3),
    .rsc_valid_e3            (rsc_valid_e3),
    .rsc_invalid_e3          (rsc_invalid_e3),
    .rsc_data_e3             (rsc_data_e3),
    .e3_valid                (e3_valid),
    .e3_first                (e3_first),
    .e3_pend                 (e3_pend),
    .e3_offset               (e3_offset),
    .e3_dword                (e3_dword),
    .e3_mask                 (e3_mask),
    .e3_runahead_store       (e3_runahead_store)
  );

  // The fill engine's allocation port follows the two pipes
  assign mshr_alloc_valid[2] = engine_alloc_valid;
  assign mshr_alloc_line[2] = engine_alloc_line;
  assign mshr_alloc_set[2] = engine_alloc_set;
  assign mshr_alloc_walker = {engine_alloc_walker, 2'b00};
  assign mshr_alloc_walk_id = {engine_alloc_walk_id, 2'b00};

  // ---------------------------------------------------------------------------
  // Stride prefetcher
  // ---------------------------------------------------------------------------

  lod_lsu_prefetch u_prefetch (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .enable                (csr_cfg.prefetch_enable),
    .clear                 (commit_lsu_ctrl.prefetch_clear),
    .runahead              (runahead_ctrl.active),
    .distance              (csr_cfg.prefetch_distance),
    .tc_base               (csr_cfg.tc_base),
    .tc_mask               (csr_cfg.tc_mask),
    .event_e3              (pf_event_e3),
    .read_valid            (pf_read_valid),
    .read_set              (pf_read_set),
    .read_taken            (pf_read_taken),
    .tag_read_data         (tag_read_data),
    .check_set             (pf_check_set),
    .check_valid           (pf_check_valid),
    .engine_busy_write     (engine_busy_write),
    .engine_busy_write_set (engine_busy_write_set),
    .write_busy            (write_busy),
    .write_set             (write_set),
    .fill_done             (mshr_fill_done),
    .fill_line             (mshr_fill_line),
    .alloc_valid           (pf_alloc_valid),
    .alloc_line            (pf_alloc_line),
    .alloc_set             (pf_alloc_set),
    .alloc_granted         (pf_alloc_granted),
    .alloc_match           (pf_alloc_match),
    .used_hit              (pf_used_hit),
    .used_merge            (pf_used_merge),
    .prefetch_issued       (lsu_commit_status.prefetch_issued),
    .prefetch_dropped      (lsu_commit_status.prefetch_dropped),
    .prefetch_used         (lsu_commit_status.prefetch_used)
  );

  // ---------------------------------------------------------------------------
  // Array write stage and drain
  // ---------------------------------------------------------------------------

  lod_lsu_write u_write (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .engine_port_enable     (engine_port_enable),
    .engine_port_tag_write  (engine_port_tag_write),
    .engine_port_data_write (engine_port_data_write),
    .engine_port_set        (engine_port_set),
    .engine_port_row        (engine_port_row),
    .engine_tag_write_data  (engine_tag_write_data),
    .engine_data_write_data (engine_data_write_data),
    .pipe_read_set          (pipe_read_set),
    .pipe_read_row          (pipe_read_row),
    .pipe_read_granted      (pipe_read_granted),
    .write_busy             (write_busy),
    .write_set              (write_set),
    .port_enable            (port_enable),
    .port_tag_write         (port_tag_write),
    .port_data_write        (port_data_write),
    .port_set               (port_set),
    .port_row               (port_row),
    .tag_write_data         (write_tags),
    .data_write_data        (write_data),
    .sb_head_ready          (sb_head_ready),
    .sb_head_device         (sb_head_device),
    .sb_head_dword          (sb_head_dword),
    .sb_head_mask           (sb_head_mask),
    .sb_head_data           (sb_head_data),
    .sb_head_pop            (sb_head_pop),
    .sb_committed_valid     (sb_committed_valid),
    .sb_committed_dword     (sb_committed_dword),
    .engine_drain_ready     (engine_drain_ready),
    .engine_drain_pop       (engine_drain_pop),
    .device_write_valid     (device_write_valid),
    .device_write_address   (device_write_address),
    .device_write_data      (device_write_data),
    .device_write_strobe    (device_write_strobe),
    .device_write_done      (device_write_done),
    .clean_line             (commit_lsu_ctrl.clean_line),
    .clean_address          (commit_lsu_ctrl.address[PADDR_W-1:LINE_OFFSET_W]),
    .clean_line_blocked     (clean_line_blocked)
  );

  assign lsu_commit_status.store_bus_error = engine_drain_error;

  // ---------------------------------------------------------------------------
  // Runahead store cache
  // ---------------------------------------------------------------------------

  logic [NUM_LS-1:0]              rsc_write_valid_e5;
  logic [NUM_LS-1:0][DWORD_W-1:0] rsc_write_dword_e5;
  logic [NUM_LS-1:0][7:0]         rsc_write_mask_e5;
  logic [NUM_LS-1:0][XLEN-1:0]    rsc_write_data_e5;
  logic [NUM_LS-1:0]              rsc_write_invalid_e5;

  logic [NUM_LS-1:0]              rsc_mark_valid_entry;
  logic [NUM_LS-1:0][DWORD_W-1:0] rsc_mark_dword_entry;
  logic [NUM_LS-1:0][7:0]         rsc_mark_mask_entry;
  logic [NUM_LS-1:0]              rsc_mark_valid;
  logic [NUM_LS-1:0][DWORD_W-1:0] rsc_mark_dword;
  logic [NUM_LS-1:0][7:0]         rsc_mark_mask;

  // E3 marks belong to runahead, entry marks to the cycle before it
  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      rsc_mark_valid[p] = rsc_mark_valid_e3[p] || rsc_mark_valid_entry[p];
      rsc_mark_dword[p] = rsc_mark_valid_e3[p] ? e3_dword[p] : rsc_mark_dword_entry[p];
      rsc_mark_mask[p] = rsc_mark_valid_e3[p] ? e3_mask[p] : rsc_mark_mask_entry[p];
    end
  end

  lod_lsu_rsc u_rsc (
    .clk              (clk),
    .rst_n            (rst_n),
    .clear            (commit_lsu_ctrl.clear_runahead),
    .mark_valid_e3    (rsc_mark_valid),
    .mark_dword_e3    (rsc_mark_dword),
    .mark_mask_e3     (rsc_mark_mask),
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
    .e3_alias             (e3_alias),
    .alias_flight         (alias_flight),
    .sb_entry_data_valid  (sb_entry_data_valid),
    .sb_entry_data_invalid (sb_entry_data_invalid),
    .sb_entry_data        (sb_entry_data),
    .sb_entry_freed       (sb_entry_freed),
    .sb_empty             (sb_empty),
    .sb_committed_empty   (sb_committed_empty),
    .sb_data_valid_e5     (sb_data_valid_e5),
    .sb_data_invalid_e5   (sb_data_invalid_e5),
    .sb_data_index_e5     (sb_data_index_e5),
    .sb_data_e5           (sb_data_e5),
    .sb_cut_tail          (sb_cut_tail),
    .sb_cut_index         (sb_cut_index),
    .rsc_write_valid_e5   (rsc_write_valid_e5),
    .rsc_write_dword_e5   (rsc_write_dword_e5),
    .rsc_write_mask_e5    (rsc_write_mask_e5),
    .rsc_write_data_e5    (rsc_write_data_e5),
    .rsc_write_invalid_e5 (rsc_write_invalid_e5),
    .rsc_mark_valid_entry (rsc_mark_valid_entry),
    .rsc_mark_dword_entry (rsc_mark_dword_entry),
    .rsc_mark_mask_entry  (rsc_mark_mask_entry),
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
    .w_miss_mshr          (w_miss_mshr),
    .lsu_runahead         (lsu_runahead),
    .device_sent_w        (lsu_commit_device_sent_w)
  );

  // W waits on a refill whose data has not all arrived, so the stages behind it
  // hold for at least three more cycles
  always_comb begin
    w_long_wait = 1'b0;
    for (int e = 0; e < MSHR_ENTRIES; e++) begin
      if (w_miss_mshr == MSHR_INDEX_W'(e) && mshr_entry_waiting[e]) begin
        w_long_wait = lsu_runahead.w_miss_wait;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Alias table
  // ---------------------------------------------------------------------------

  lod_lsu_alias u_alias (
    .clk            (clk),
    .rst_n          (rst_n),
    .e3_load        (e3_alias),
    .e3_check       (e3_check),
    .e3_check_mask  (e3_check_mask),
    .e3_dword       (e3_dword),
    .e3_mask        (e3_mask),
    .e3_alias_fault (e3_alias_fault),
    .flight         (alias_flight),
    .w_leave        (issue_pipe.valid[ST_W] && !issue_pipe.hold[ST_W]),
    .w_region       (issue_pipe.region[ST_W]),
    .commit         (commit_lsu_ctrl.commit),
    .commit_region  (commit_lsu_ctrl.commit_region),
    .clear          (commit_lsu_ctrl.clear_alias || commit_lsu_ctrl.clear_runahead)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  always_comb begin
    lsu_issue_status = '0;
    lsu_issue_status.e2_stall = e2_stall_any;
    lsu_issue_status.e3_stall = e3_stall_any;
    lsu_issue_status.sb_empty = sb_empty;
    lsu_issue_status.sb_committed_empty = sb_committed_empty;
  end

  assign lsu_commit_status.drain_done = sb_committed_empty;

  // Configuration and control fields that belong to other units
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{csr_cfg, commit_lsu_ctrl, sb_head_vindex[2:0]};
  /* verilator lint_on UNUSEDSIGNAL */


endmodule
