// Fetch queue, bus handshake, line refill and lookup checks
/* verilator lint_off UNUSEDSIGNAL */
// A checker watches only part of each struct it is given
module lod_fetch_checker
  import lod_pkg::*;
#(
  parameter int unsigned QUEUE_DEPTH = 8,
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH) + 1
) (
  input  logic                        clk,
  input  logic                        rst_n,

  // Queue
  input  logic [QUEUE_COUNT_W-1:0]    queue_count,
  input  logic                        queue_push,
  input  logic                        queue_flush,
  input  fetch_block_t [1:0]          window,
  input  fetch_consume_t              consume,
  input  fetch_block_t                push_block,

  // Bus and MMU
  input  axi_ar_t                     fetch_biu_ar,
  input  logic                        biu_fetch_ar_ready,
  input  axi_r_t                      biu_fetch_r,
  input  tlb_req_t                    fetch_mmu_itlb_req,
  input  logic                        mmu_fetch_itlb_ready,

  // Fill buffers: state, line, stale flag and beat count of each
  input  logic [1:0][2:0]             buffer_state,
  input  logic [1:0][PADDR_W-LINE_OFFSET_W-1:0] buffer_line,
  input  logic [1:0]                  buffer_stale,
  input  logic [1:0][2:0]             buffer_beats,
  input  logic [1:0][1:0]             buffer_error,
  input  logic                        install_valid,
  input  logic                        install_id,

  // Commit handshake
  input  logic                        fetch_commit_done,

  // Lookup cache and its refill engine
  input  csr_cfg_t                    csr_cfg,
  input  logic                        tlc_read_f1,
  input  logic                        probe_read_f1,
  input  logic                        probe_taken_f2,
  input  logic                        correct_f2,
  input  logic                        tlc_redirect_f2,
  input  logic                        native_f2,
  input  logic                        blocked_f1,
  input  logic                        install_done,
  input  logic                        lookup_f1,
  input  runahead_ctrl_t              runahead_ctrl,

  // Predictor handshake and the redirect fetch took
  input  fetch_bpu_t                  fetch_bpu,
  input  redirect_t                   redirect,
  input  logic                        issue_redirect
);

  localparam logic [2:0] BUFFER_FREE = 3'd0;
  localparam logic [2:0] BUFFER_ADDRESS = 3'd2;
  localparam logic [2:0] BUFFER_DATA = 3'd3;
  localparam logic [2:0] BUFFER_FULL = 3'd4;

  logic beat_fetch;
  logic beat_id;

  assign beat_fetch = biu_fetch_r.valid
                      && (biu_fetch_r.id == AXI_ID_IFETCH0 || biu_fetch_r.id == AXI_ID_IFETCH1);
  assign beat_id = biu_fetch_r.id == AXI_ID_IFETCH1;

  // Queue occupancy
  queue_bound:
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= QUEUE_COUNT_W'(QUEUE_DEPTH));
  queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_push && !queue_flush |-> queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH)
                                   || (consume.valid && consume.pop != 2'd0));
  queue_window_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    window[0].valid == (queue_count != '0) && window[1].valid == (queue_count > QUEUE_COUNT_W'(1)));
  queue_block_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_push && !push_block.fault.valid |-> {1'b0, push_block.start} < push_block.finish
                                             && push_block.finish <= 6'd32);

  // Consumption never passes the valid bytes
  consume_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    consume.valid && !queue_flush |-> window[0].valid);
  consume_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    consume.valid && !queue_flush |-> consume.pop <= 2'd2
                                      && (consume.pop != 2'd2 || window[1].valid));
  consume_head_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    consume.valid && !queue_flush && consume.pop == 2'd0
    |-> consume.start >= window[0].start && {1'b0, consume.start} <= window[0].finish);
  consume_next_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    consume.valid && !queue_flush && consume.pop == 2'd1 && window[1].valid
    |-> {1'b0, consume.start} <= window[1].finish);

  // Read address held until taken, with a line burst shape
  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_biu_ar.valid && !biu_fetch_ar_ready |=> fetch_biu_ar.valid && $stable(
    fetch_biu_ar
  ));
  ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_biu_ar.valid |-> fetch_biu_ar.len == 8'd3 && fetch_biu_ar.size == 3'd4
                           && fetch_biu_ar.addr[LINE_OFFSET_W-1:0] == '0);
  ar_ids :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_biu_ar.valid |-> fetch_biu_ar.id == AXI_ID_IFETCH0 || fetch_biu_ar.id == AXI_ID_IFETCH1
                           || fetch_biu_ar.id == AXI_ID_TLC);
  ar_line_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_biu_ar.valid && fetch_biu_ar.id != AXI_ID_TLC |-> fetch_biu_ar.addr >= MEMORY_BASE);
  ar_reset :
  assert property (@(posedge clk) !rst_n |-> !fetch_biu_ar.valid);
  itlb_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_mmu_itlb_req.valid && !mmu_fetch_itlb_ready
    |=> fetch_mmu_itlb_req.valid && $stable(
    fetch_mmu_itlb_req.vpn
  ));

  // Refill bookkeeping
  refill_one_address :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(buffer_state[0] == BUFFER_ADDRESS && buffer_state[1] == BUFFER_ADDRESS));
  refill_ar_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_biu_ar.valid && fetch_biu_ar.id != AXI_ID_TLC
    |-> buffer_state[fetch_biu_ar.id[0]] == BUFFER_ADDRESS
                           && fetch_biu_ar.addr[PADDR_W-1:LINE_OFFSET_W] == buffer_line[fetch_biu_ar.id[0]]);
  refill_beat_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_fetch |-> buffer_state[beat_id] == BUFFER_DATA);
  refill_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_fetch |-> biu_fetch_r.last == (buffer_beats[beat_id] == 3'd3));
  refill_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_state[0] != BUFFER_FREE && buffer_state[1] != BUFFER_FREE
    && !buffer_stale[0] && !buffer_stale[1] |-> buffer_line[0] != buffer_line[1]);
  refill_install_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    install_valid |-> buffer_state[install_id] == BUFFER_FULL && buffer_error[install_id] == '0
                      && !buffer_stale[install_id]);

  // A decode correction reaches the predictor two cycles after its decoder
  // redirect, and F1 reads nothing in between
  correct_after_redirect :
  assert property (@(posedge clk) disable iff (!rst_n)
    redirect.valid && !issue_redirect && redirect.cause == RD_DECODE && redirect.no_lookup
    |=> !fetch_bpu.f1_valid ##1 fetch_bpu.dec_correct_valid);
  correct_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_bpu.dec_correct_valid |=> !fetch_bpu.dec_correct_valid);
  correct_f1_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_bpu.dec_correct_valid |-> !fetch_bpu.f1_valid);

  // A TLC write never takes an F1 read
  install_no_read_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
    install_done |-> !tlc_read_f1 && !probe_read_f1);

  // Lookups only in guest mode, never at a blocked rollback PC or a rollback target
  lookup_guest_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    tlc_redirect_f2 |-> !native_f2 && csr_cfg.lookup_enable && csr_cfg.native_enable);
  lookup_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) tlc_read_f1 |-> !blocked_f1);

  // A return address probe reads beside a native block only, under the same
  // enables and block, and its hit sends F1 native only behind a native block
  probe_native_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    probe_read_f1 |-> !tlc_read_f1 && !blocked_f1 && csr_cfg.lookup_enable
                      && csr_cfg.native_enable);
  probe_redirect_native_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    correct_f2 && probe_taken_f2
    |-> native_f2 && csr_cfg.lookup_enable && csr_cfg.native_enable);
  lookup_not_rollback :
  assert property (@(posedge clk) disable iff (!rst_n)
    redirect.valid && redirect.cause == RD_ROLLBACK |=> !lookup_f1);

  // No lookup hit inside a runahead episode entered in guest mode
  logic episode_guest_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      episode_guest_q <= 1'b0;
    end else if (runahead_ctrl.enter) begin
      episode_guest_q <= !csr_cfg.native_mode;
    end
  end

  lookup_not_in_guest_runahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    runahead_ctrl.active && episode_guest_q |-> !tlc_redirect_f2);
  probe_not_in_guest_runahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    runahead_ctrl.active && episode_guest_q |-> !(correct_f2 && probe_taken_f2));

  // Maintenance answers with a single-cycle pulse
  commit_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_commit_done |=> !fetch_commit_done);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind lod_fetch lod_fetch_checker #(
  .QUEUE_DEPTH(QUEUE_DEPTH)
) u_fetch_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .queue_count          (queue_count),
  .queue_push           (valid_f3_q && !redirect_valid),
  .queue_flush          (redirect_valid),
  .window               (fetch_dec_window),
  .consume              (consume),
  .push_block           (block_f3_q),
  .fetch_biu_ar         (fetch_biu_ar),
  .biu_fetch_ar_ready   (biu_fetch_ar_ready),
  .biu_fetch_r          (biu_fetch_r),
  .fetch_mmu_itlb_req   (fetch_mmu_itlb_req),
  .mmu_fetch_itlb_ready (mmu_fetch_itlb_ready),
  .buffer_state         (buffer_state),
  .buffer_line          (buffer_line),
  .buffer_stale         (buffer_stale),
  .buffer_beats         (buffer_beats),
  .buffer_error         (buffer_error),
  .install_valid        (buffer_install_valid),
  .install_id           (buffer_install_id),
  .fetch_commit_done    (fetch_commit_done),
  .csr_cfg              (csr_cfg),
  .tlc_read_f1          (tlc_read_f1),
  .probe_read_f1        (probe_read_f1),
  .probe_taken_f2       (probe_taken_f2),
  .correct_f2           (correct_f2),
  .tlc_redirect_f2      (tlc_redirect_f2),
  .native_f2            (native_f2_q),
  .blocked_f1           (blocked_f1),
  .install_done         (install_done),
  .lookup_f1            (lookup_f1_q),
  .runahead_ctrl        (runahead_ctrl),
  .fetch_bpu            (fetch_bpu),
  .redirect             (redirect),
  .issue_redirect       (issue_fetch_redirect.valid)
);
