// Predictor array port discipline, prediction shape and queue bounds
/* verilator lint_off UNUSEDSIGNAL */
// A checker watches only part of each struct it is given
module lod_bpu_checker
  import lod_pkg::*;
  import lod_bpu_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  fetch_bpu_t                    fetch_bpu,
  input  block_pred_t                   bpu_fetch_pred,
  input  nfp_pred_t                     bpu_fetch_nfp,
  input  logic                          valid_f2,
  input  logic [XLEN-1:0]               pc_f2,
  input  logic                          read_valid_f1,
  input  logic                          write_done,
  input  logic                          merge_read,
  input  logic                          check_read_all,
  input  logic                          check_update_any,
  input  bpu_write_t                    write_request,
  input  logic                          sweep_done,
  input  logic [NFP_ENTRIES-1:0]        nfp_hit,
  input  logic [WRITE_QUEUE_PTR_W:0]    write_queue_count,
  input  uint_req_t                     bpu_commit_uint,
  input  logic                          commit_bpu_uint_ack,
  input  csr_cfg_t                      csr_cfg,
  input  runahead_ctrl_t                runahead_ctrl,
  input  logic                          check_hot_count,
  input  logic                          check_flip_count,
  input  logic                          check_raise,
  input  logic                          probe_valid,
  input  logic                          probe_valid_q,
  input  logic                          invalidate_valid,
  input  logic                          correct_busy,
  input  logic [RAS_RING_PTR_W-1:0]     ras_ring_used,
  input  logic [RAS_PENDING_PTR_W:0]    ras_pending_count,
  input  logic                          ras_pending_lost,
  input  logic                          ras_retire_ctrl,
  input  logic                          ras_flush,
  input  logic                          ras_restart,
  input  logic                          ras_push,
  input  logic                          ras_pop,
  input  logic                          ras_resolve,
  input  logic                          ras_commit_point
);

  // Single-port arrays: a write never takes a cycle that F1 reads in
  array_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) write_done |-> !read_valid_f1 && sweep_done);
  array_read_swept :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid_f1 |-> sweep_done);
  array_merge_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_read |-> !read_valid_f1 && !probe_valid && sweep_done);

  // No F1 read is lost: every RAM reads the F1 address, and nothing writes
  array_f1_read_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_valid_f1 |-> check_read_all && !check_update_any);

  // A merged write's two tagged writes go to different tables
  array_tage_tables_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_done && (&write_request.tage_valid)
    |-> write_request.tage_table[0] != write_request.tage_table[1]);

  // A taken block ends after its fetch offset and inside the block
  pred_finish :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_f2 && bpu_fetch_pred.taken
    |-> bpu_fetch_pred.finish > {1'b0, pc_f2[FETCH_OFFSET_W-1:0]}
        && bpu_fetch_pred.finish <= 6'd32 && bpu_fetch_pred.pred.taken);
  pred_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_f2 && !bpu_fetch_pred.taken |-> bpu_fetch_pred.finish == 6'd32);

  // A probe match names an exit return and its guest target
  pred_probe_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    bpu_fetch_pred.probe_match
    |-> bpu_fetch_pred.taken && bpu_fetch_pred.pred.exit
        && bpu_fetch_pred.pred.kind == CT_EXIT_RETURN);

  // Next-fetch guesses
  nfp_single_hit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(nfp_hit));
  nfp_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    bpu_fetch_nfp.hit |-> bpu_fetch_nfp.taken
                          && bpu_fetch_nfp.finish > {1'b0, fetch_bpu.f1_pc[FETCH_OFFSET_W-1:0]});

  // Decode corrections: F1 stays off the arrays from the correction until
  // the stale BTB way is cleared, and that write is never held up
  correct_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) correct_busy |-> !read_valid_f1);
  correct_probe_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    probe_valid |-> !read_valid_f1 && !write_done);
  correct_probe_f2_empty :
  assert property (@(posedge clk) disable iff (!rst_n) probe_valid_q |-> !valid_f2);
  correct_write_at_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    invalidate_valid && !probe_valid |-> write_done);

  // Update queue
  write_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_queue_count <= (WRITE_QUEUE_PTR_W + 1)'(WRITE_QUEUE_DEPTH));

  // Return stack: the ring never over-full, and both the ring and the pending
  // resolutions empty after a commit flush or runahead exit
  ras_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    ras_ring_used <= RAS_RING_PTR_W'(RAS_RING_ENTRIES));
  ras_flush_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    ras_flush |-> ##2 ras_pending_count == '0 && ras_ring_used == '0);

  // The restart comes in the cycle after the flush, which must be quiet
  ras_restart_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    ras_restart |-> !ras_push && !ras_pop && !ras_resolve && !ras_retire_ctrl && !ras_commit_point);

  // Every control transfer that retires was resolved in E5 and is still
  // pending, and one entry per stage from E5 to W is always enough
  ras_retire_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    ras_retire_ctrl && !runahead_ctrl.active |-> ras_pending_count != '0);
  ras_pending_room :
  assert property (@(posedge clk) disable iff (!rst_n) !ras_pending_lost);

  // Profiling request: held unchanged until the acknowledgment, then dropped
  uint_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    bpu_commit_uint.valid && !commit_bpu_uint_ack |=> $stable(
    bpu_commit_uint
  ));
  uint_released :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_bpu_uint_ack |=> !bpu_commit_uint.valid);
  uint_ack_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_bpu_uint_ack |-> bpu_commit_uint.valid);
  uint_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    bpu_commit_uint.valid |-> bpu_commit_uint.cause inside {UINT_HOT, UINT_FLIP});

  // Nothing is counted or raised in firmware context, in runahead or with
  // profiling off, and a zero threshold or interval turns its source off
  profile_count_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_hot_count || check_flip_count || check_raise
    |-> csr_cfg.profile_enable && !csr_cfg.firmware && !runahead_ctrl.active);
  profile_hot_off :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_cfg.hot_threshold == '0 |-> !check_hot_count);
  profile_flip_off :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_cfg.flip_interval == '0 |-> !check_flip_count);
  uint_raise_empty :
  assert property (@(posedge clk) disable iff (!rst_n) check_raise |-> !bpu_commit_uint.valid);
  uint_rise_raised :
  assert property (@(posedge clk) disable iff (!rst_n)
    !bpu_commit_uint.valid ##1 bpu_commit_uint.valid |-> $past(
    check_raise
  ));

  // Counting has no path to the arrays, so an F1 read in a counting cycle
  // still reaches every RAM
  profile_f1_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_valid_f1 && (check_hot_count || check_flip_count) |-> check_read_all);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind lod_bpu lod_bpu_checker u_bpu_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .fetch_bpu         (fetch_bpu),
  .bpu_fetch_pred    (bpu_fetch_pred),
  .bpu_fetch_nfp     (bpu_fetch_nfp),
  .valid_f2          (valid_f2_q),
  .pc_f2             (pc_f2_q),
  .read_valid_f1     (read_valid_f1),
  .write_done        (write_done),
  .merge_read        (merge_read),
  .check_read_all    (check_read_all),
  .check_update_any  (check_update_any),
  .write_request     (write_request),
  .sweep_done        (sweep_done),
  .nfp_hit           (nfp_hit),
  .write_queue_count (write_queue_count),
  .bpu_commit_uint   (bpu_commit_uint),
  .commit_bpu_uint_ack (commit_bpu_uint_ack),
  .csr_cfg           (csr_cfg),
  .runahead_ctrl     (runahead_ctrl),
  .check_hot_count   (check_hot_count),
  .check_flip_count  (check_flip_count),
  .check_raise       (check_raise),
  .probe_valid       (probe_valid),
  .probe_valid_q     (probe_valid_q),
  .invalidate_valid  (invalidate_valid_q),
  .correct_busy      (correct_busy),
  .ras_ring_used     (ras_ring_used),
  .ras_pending_count (ras_pending_count),
  .ras_pending_lost  (ras_pending_lost),
  .ras_retire_ctrl   (retire_ctrl),
  .ras_flush         (ras_flush),
  .ras_restart       (ras_restart),
  .ras_push          (u_ras.push_f2),
  .ras_pop           (u_ras.pop_f2),
  .ras_resolve       (update_live.valid),
  .ras_commit_point  (commit_retire.valid && commit_retire.commit_point)
);
