// Branch prediction for the fetch unit
//
// In F1 the next-fetch predictor answers at once from flops while the BTB,
// TAGE and indirect arrays are read with a hash of the block address and the
// global history. In F2 we pick the first predicted-taken control transfer at
// or after the fetch offset; fetch compares it with what the next-fetch
// predictor said and redirects F1 when they differ. History and the return
// stack move when fetch accepts a block; a mispredict repairs history from the
// block's record and sends the return stack back to its resolved state. For a
// decode correction we drop the stale next-fetch entry at once, then read its
// BTB set and clear the matching way while F1 waits. Fetch also gets the
// return stack top of the cycle before, which it looks up in the TLC beside a
// native block, and F2 tells it when an exit return goes to that address.
module lod_bpu
  import lod_pkg::*;
  import lod_bpu_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  csr_cfg_t csr_cfg,
  input  fetch_bpu_t fetch_bpu,
  output nfp_pred_t bpu_fetch_nfp,
  output block_pred_t bpu_fetch_pred,
  output logic [XLEN-1:0] bpu_fetch_return,
  input  bpu_update_t int_bpu_update,
  input  runahead_ctrl_t runahead_ctrl,
  input  runahead_bpu_t runahead_bpu_ctrl,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only what retired, the W bundle's control transfer, the flush and the
  // decoders' redirects with their bundles are used
  input  retire_t commit_retire,
  input  w_bundle_t issue_commit_w,
  input  commit_ctrl_t commit_issue_ctrl,
  input  redirect_t gdec_fetch_redirect,
  input  bundle_t gdec_issue_bundle,
  input  redirect_t ndec_fetch_redirect,
  input  bundle_t ndec_issue_bundle,
  /* verilator lint_on UNUSEDSIGNAL */
  output uint_req_t bpu_commit_uint,
  input  logic commit_bpu_uint_ack
);

  /* verilator lint_off UNUSEDSIGNAL */
  // Fetch status and runahead pulses that the predictor does not need
  logic unused_fetch_status;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_fetch_status = fetch_bpu.f1_stall ^ fetch_bpu.f2_kill ^ runahead_ctrl.enter
                               ^ runahead_ctrl.exit;

  // Global history and its runahead copy
  logic [GHIST_W-1:0]   ghist_q;
  logic [GHIST_W-1:0]   ghist_saved_q;
  logic [GHIST_W-1:0]   ghist_d;
  logic                 ghist_shift;

  // F1 hash and array read
  logic                 valid_f2_q;
  bpu_hash_t            hash_f1;
  logic                 read_valid_f1;
  logic                 sweep_done;

  // The index history leaves out the youngest block that moved it. While a
  // block sits in F2 its bits are not in yet, so we take the low bits; once
  // it has gone we drop its two bits. The record notes which case applied.
  logic [HIST_W-1:0]    history_f1;
  logic                 history_drop_f1;

  assign history_drop_f1 = !valid_f2_q || ghist_shift;
  assign history_f1 = valid_f2_q ? ghist_q[HIST_W-1:0] : ghist_q[GHIST_W-1:BLOCK_HIST_W];
  assign hash_f1 = bpu_hash(fetch_bpu.f1_pc, fetch_bpu.f1_native, history_f1);
  assign read_valid_f1 = fetch_bpu.f1_valid && sweep_done;

  btb_entry_t [BTB_WAYS-1:0]                     btb_f2;
  logic [BTB_WAYS-1:0][BIMODAL_CTR_W-1:0]        bimodal_f2;
  tage_entry_t [TAGE_TABLES-1:0][BTB_WAYS-1:0]   tage_f2;
  ind_entry_t                                    ind_f2;
  logic                                          write_valid;
  bpu_write_t                                    write_request;
  logic                                          write_done;
  logic                                          queue_write_valid;
  bpu_write_t                                    queue_write_request;
  logic                                          queue_write_done;

  // Decode corrections: BTB probe, then the invalidating write
  /* verilator lint_off UNUSEDSIGNAL */
  // The probe needs the BTB index and tag only
  bpu_hash_t                  probe_hash;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       probe_valid;
  logic                       probe_valid_q;
  logic [BTB_TAG_W-1:0]       probe_tag_q;
  logic [FETCH_OFFSET_W-1:0]  probe_last_q;
  logic [BTB_INDEX_W-1:0]     probe_index_q;
  logic [BTB_WAYS-1:0]        probe_match;
  logic                       probe_found;
  logic [WAY_W-1:0]           probe_way;
  logic                       invalidate_valid_q;
  logic [WAY_W-1:0]           invalidate_way_q;
  logic [BTB_INDEX_W-1:0]     invalidate_index_q;
  logic                       correct_busy;
  bpu_write_t                 invalidate_request;

  assign probe_hash = bpu_hash(fetch_bpu.dec_correct_pc, fetch_bpu.dec_correct_native, '0);
  assign probe_valid = fetch_bpu.dec_correct_valid && sweep_done;
  assign correct_busy = fetch_bpu.dec_correct_valid || probe_valid_q || invalidate_valid_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // Watched by the bound checker
  logic [NFP_ENTRIES-1:0]        nfp_hit;
  logic [WRITE_QUEUE_PTR_W:0]    write_queue_count;
  logic                          merge_read;
  logic                          check_read_all;
  logic                          check_update_any;
  logic                          check_hot_count;
  logic                          check_flip_count;
  logic                          check_raise;
  logic [RAS_RING_PTR_W-1:0]     ras_ring_used;
  logic [RAS_PENDING_PTR_W:0]    ras_pending_count;
  logic                          ras_pending_lost;
  logic                          ras_restart;
  /* verilator lint_on UNUSEDSIGNAL */

  lod_bpu_arrays u_arrays (
    .clk           (clk),
    .rst_n         (rst_n),
    .read_valid_f1    (read_valid_f1),
    .read_hash_f1     (hash_f1),
    .btb_f2           (btb_f2),
    .bimodal_f2       (bimodal_f2),
    .tage_f2          (tage_f2),
    .ind_f2           (ind_f2),
    .probe_valid      (probe_valid),
    .probe_index      (probe_hash.btb_index),
    .write_valid      (write_valid),
    .write_request    (write_request),
    .write_done       (write_done),
    .merge_read       (merge_read),
    .check_read_all   (check_read_all),
    .check_update_any (check_update_any),
    .sweep_done       (sweep_done)
  );

  logic                          write_queue_full;

  // Next-fetch predictor
  logic                        nfp_train_f2;
  logic                        nfp_train_f3_q;
  logic                        nfp_train_f3;
  logic [XLEN-1:0]             nfp_pc_f3_q;
  logic                        nfp_native_f3_q;
  nfp_pred_t                   nfp_guess_f3_q;
  logic                        nfp_taken_f3_q;
  logic                        nfp_exit_f3_q;
  logic [FETCH_OFFSET_W-1:0]   nfp_last_f3_q;
  logic [XLEN-1:0]             nfp_target_f3_q;
  logic                        taken_f2;
  logic [FETCH_OFFSET_W-1:0]   taken_last_f2;
  logic [XLEN-1:0]             taken_target_f2;
  logic [XLEN-1:0]             pc_f2_q;
  logic                        native_f2_q;
  nfp_pred_t                   nfp_f2_q;
  logic                        accept_f2;
  logic [TARGET_W-1:0]         probe_f1_q;
  logic [TARGET_W-1:0]         probe_f2_q;

  lod_bpu_nfp u_nfp (
    .clk              (clk),
    .rst_n            (rst_n),
    .lookup_pc_f1     (fetch_bpu.f1_pc),
    .lookup_native_f1 (fetch_bpu.f1_native),
    .lookup_pred_f1   (bpu_fetch_nfp),
    .lookup_hit_f1    (nfp_hit),
    .train_valid_f3   (nfp_train_f3),
    .train_pc_f3      (nfp_pc_f3_q),
    .train_native_f3  (nfp_native_f3_q),
    .train_nfp_f3     (nfp_guess_f3_q),
    .train_taken_f3   (nfp_taken_f3_q),
    .train_exit_f3    (nfp_exit_f3_q),
    .train_last_f3    (nfp_last_f3_q),
    .train_target_f3  (nfp_target_f3_q),
    .clear_valid      (fetch_bpu.dec_correct_valid),
    .clear_pc         (fetch_bpu.dec_correct_pc),
    .clear_native     (fetch_bpu.dec_correct_native)
  );

  // The probe data comes back while F2 is empty, because F1 read nothing
  always_comb begin
    probe_found = 1'b0;
    probe_way = '0;
    for (int way = BTB_WAYS - 1; way >= 0; way--) begin
      probe_match[way] = btb_f2[way].valid && btb_f2[way].tag == probe_tag_q
                         && btb_f2[way].last == probe_last_q;
      if (probe_match[way]) begin
        probe_found = 1'b1;
        probe_way = WAY_W'(way);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_valid_q <= 1'b0;
      invalidate_valid_q <= 1'b0;
    end else begin
      probe_valid_q <= probe_valid;
      if (probe_valid_q && probe_found) begin
        invalidate_valid_q <= 1'b1;
      end else if (write_done) begin
        invalidate_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (probe_valid) begin
      probe_tag_q <= probe_hash.btb_tag;
      probe_last_q <= fetch_bpu.dec_correct_pc[FETCH_OFFSET_W-1:0];
      probe_index_q <= probe_hash.btb_index;
    end
    if (probe_valid_q && probe_found) begin
      invalidate_way_q <= probe_way;
      invalidate_index_q <= probe_index_q;
    end
  end

  // The invalidating write goes ahead of queued training writes
  always_comb begin
    invalidate_request = '0;
    invalidate_request.btb_valid = 1'b1;
    invalidate_request.btb_way = invalidate_way_q;
    invalidate_request.btb_index = invalidate_index_q;
  end

  assign write_valid = invalidate_valid_q || queue_write_valid;
  assign write_request = invalidate_valid_q ? invalidate_request : queue_write_request;
  assign queue_write_done = write_done && !invalidate_valid_q;

  // F1 to F2
  logic                          drop_f2_q;
  logic [BTB_TAG_W-1:0]          btb_tag_f2_q;
  logic [TAGE_TABLES-1:0][TAGE_TAG_W-1:0] tage_tag_f2_q;
  logic [IND_TAG_W-1:0]          ind_tag_f2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f2_q <= 1'b0;
    end else begin
      valid_f2_q <= read_valid_f1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_f1) begin
      pc_f2_q <= fetch_bpu.f1_pc;
      native_f2_q <= fetch_bpu.f1_native;
      nfp_f2_q <= bpu_fetch_nfp;
      probe_f2_q <= probe_f1_q;
      drop_f2_q <= history_drop_f1;
      btb_tag_f2_q <= hash_f1.btb_tag;
      tage_tag_f2_q <= hash_f1.tage_tag;
      ind_tag_f2_q <= hash_f1.ind_tag;
    end
  end

  // F2: per-way direction from the longest matching table
  logic [FETCH_OFFSET_W-1:0]      start_f2;
  logic [BTB_WAYS-1:0]            match_f2;
  logic [BTB_WAYS-1:0]            in_range_f2;
  logic [BTB_WAYS-1:0]            way_taken_f2;
  logic [BTB_WAYS-1:0]            first_f2;
  way_record_t [BTB_WAYS-1:0]     way_record_f2;
  logic                           ind_hit_f2;
  ras_checkpoint_t                ras_checkpoint;
  logic [TARGET_W-1:0]            ras_top;

  // Return address for the lookup beside a native block. The top is taken a
  // cycle late, to keep the ring's read off the F1 address of the TLC, so a
  // call or return in the block just ahead leaves the probe stale and F2
  // finds no match.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_f1_q <= '0;
    end else begin
      probe_f1_q <= ras_top;
    end
  end

  assign bpu_fetch_return = target_expand(probe_f1_q);

  assign start_f2 = pc_f2_q[FETCH_OFFSET_W-1:0];
  assign ind_hit_f2 = ind_f2.valid && ind_f2.tag == ind_tag_f2_q;

  always_comb begin
    for (int way = 0; way < BTB_WAYS; way++) begin
      logic [PROVIDER_W-1:0] provider;
      logic                  provider_taken;
      logic                  alt_taken;
      logic [TAGE_CTR_W-1:0] provider_ctr;

      match_f2[way] = btb_f2[way].valid && btb_f2[way].tag == btb_tag_f2_q;
      in_range_f2[way] = match_f2[way] && btb_f2[way].last >= start_f2;

      provider = '0;
      provider_ctr = '0;
      for (int table_index = 0; table_index < TAGE_TABLES; table_index++) begin
        if (tage_f2[table_index][way].valid
            && tage_f2[table_index][way].tag == tage_tag_f2_q[table_index]) begin
          provider = PROVIDER_W'(table_index + 1);
          provider_ctr = tage_f2[table_index][way].ctr;
        end
      end

      alt_taken = bimodal_f2[way][BIMODAL_CTR_W-1];
      for (int table_index = 0; table_index < TAGE_TABLES; table_index++) begin
        if (tage_f2[table_index][way].valid
            && tage_f2[table_index][way].tag == tage_tag_f2_q[table_index]
            && PROVIDER_W'(table_index + 1) != provider) begin
          alt_taken = tage_f2[table_index][way].ctr[TAGE_CTR_W-1];
        end
      end

      provider_taken = (provider != '0) ? provider_ctr[TAGE_CTR_W-1]
                                        : bimodal_f2[way][BIMODAL_CTR_W-1];

      case (btb_f2[way].kind)
        CT_BRANCH: way_taken_f2[way] = in_range_f2[way] && provider_taken;
        CT_JAL, CT_JALR, CT_CALL, CT_RETURN, CT_EXIT, CT_EXIT_RETURN:
        way_taken_f2[way] = in_range_f2[way];
        default: way_taken_f2[way] = 1'b0;
      endcase

      way_record_f2[way] = '{
        valid: btb_f2[way].valid,
        match: match_f2[way],
        last: btb_f2[way].last,
        kind: btb_f2[way].kind,
        indirect: btb_f2[way].indirect,
        provider: provider,
        provider_ctr: provider_ctr,
        alt_taken: alt_taken,
        bimodal_ctr: bimodal_f2[way]
      };
    end
  end

  // First taken transfer: the smallest last byte, lower way on a tie
  always_comb begin
    for (int way = 0; way < BTB_WAYS; way++) begin
      first_f2[way] = way_taken_f2[way];
      for (int other = 0; other < BTB_WAYS; other++) begin
        if (other != way && way_taken_f2[other]
            && (btb_f2[other].last < btb_f2[way].last
                || (btb_f2[other].last == btb_f2[way].last && other < way))) begin
          first_f2[way] = 1'b0;
        end
      end
    end
  end

  logic [WAY_W-1:0]   taken_way_f2;
  ctrl_kind_e         taken_kind_f2;
  logic               taken_exit_f2;
  logic               taken_return_f2;
  logic               shift_f2;
  logic [XLEN-1:0]    block_base_f2;
  logic [XLEN-1:0]    return_address_f2;
  meta_fields_t       meta_f2;

  assign taken_f2 = |first_f2;
  assign block_base_f2 = {pc_f2_q[XLEN-1:FETCH_OFFSET_W], FETCH_OFFSET_W'(0)};

  always_comb begin
    taken_way_f2 = '0;
    taken_last_f2 = '0;
    taken_kind_f2 = CT_NONE;
    taken_target_f2 = '0;
    for (int way = 0; way < BTB_WAYS; way++) begin
      if (first_f2[way]) begin
        taken_way_f2 = WAY_W'(way);
        taken_last_f2 = btb_f2[way].last;
        taken_kind_f2 = btb_f2[way].kind;
        if (btb_f2[way].kind == CT_RETURN || btb_f2[way].kind == CT_EXIT_RETURN) begin
          taken_target_f2 = target_expand(ras_top);
        end else if ((btb_f2[way].indirect || btb_f2[way].kind == CT_JALR) && ind_hit_f2) begin
          taken_target_f2 = target_expand(ind_f2.target);
        end else begin
          taken_target_f2 = target_expand(btb_f2[way].target);
        end
      end
    end
  end

  // A block with a transfer at or before its exit adds one history bit
  always_comb begin
    shift_f2 = 1'b0;
    for (int way = 0; way < BTB_WAYS; way++) begin
      if (in_range_f2[way] && (!taken_f2 || btb_f2[way].last <= taken_last_f2)) begin
        shift_f2 = 1'b1;
      end
    end
  end

  assign return_address_f2 = block_base_f2 + XLEN'({1'b0, taken_last_f2} + 1'b1);

  // An exit leaves native mode at its target. A guest block that hits an exit
  // entry through a partial tag match keeps guest mode.
  assign taken_exit_f2 = taken_f2 && native_f2_q
                         && (taken_kind_f2 == CT_EXIT || taken_kind_f2 == CT_EXIT_RETURN);
  assign taken_return_f2 = taken_f2
                           && (taken_kind_f2 == CT_RETURN || taken_kind_f2 == CT_EXIT_RETURN);

  // Block prediction to fetch. Valid clear asks F1 to leave the arrays alone
  // for this cycle: during the reset sweep, when the write queue is full, so
  // training cannot starve behind a fetch stream that never pauses, and from
  // a decode correction until its BTB write is done, so the refetch after it
  // can never see the stale entry again.
  always_comb begin
    bpu_fetch_pred = '0;
    bpu_fetch_pred.valid = sweep_done && !write_queue_full && !correct_busy;
    bpu_fetch_pred.taken = taken_f2;
    bpu_fetch_pred.probe_match = taken_exit_f2 && taken_kind_f2 == CT_EXIT_RETURN
                                 && ras_top == probe_f2_q;
    bpu_fetch_pred.finish = taken_f2 ? {1'b0, taken_last_f2} + 1'b1
                                     : (FETCH_OFFSET_W + 1)'(FETCH_BYTES);
    bpu_fetch_pred.pred.taken = taken_f2;
    bpu_fetch_pred.pred.exit = taken_exit_f2;
    bpu_fetch_pred.pred.target = taken_f2 ? taken_target_f2 : block_base_f2 + XLEN'(FETCH_BYTES);
    bpu_fetch_pred.pred.kind = taken_f2 ? taken_kind_f2 : CT_NONE;
    bpu_fetch_pred.pred.meta = bpu_meta_t'(meta_f2);
  end

  // Accepted blocks move history, the return stack and the next-fetch predictor
  assign accept_f2 = fetch_bpu.f2_accept && valid_f2_q;
  assign nfp_train_f2 = accept_f2 && !runahead_ctrl.active;

  // The next-fetch predictor trains a cycle later, off the F2 array path. A
  // decode correction in either cycle drops the training, which may hold the
  // entry being cleared.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nfp_train_f3_q <= 1'b0;
    end else begin
      nfp_train_f3_q <= nfp_train_f2 && !fetch_bpu.dec_correct_valid;
    end
  end

  assign nfp_train_f3 = nfp_train_f3_q && !fetch_bpu.dec_correct_valid;

  always_ff @(posedge clk) begin
    if (nfp_train_f2) begin
      nfp_pc_f3_q <= pc_f2_q;
      nfp_native_f3_q <= native_f2_q;
      nfp_guess_f3_q <= nfp_f2_q;
      nfp_taken_f3_q <= taken_f2;
      nfp_exit_f3_q <= taken_exit_f2;
      nfp_last_f3_q <= taken_last_f2;
      nfp_target_f3_q <= taken_target_f2;
    end
  end
  assign ghist_shift = accept_f2 && shift_f2;

  // A runahead exit wins over a resolution in the same cycle. The exit kills
  // the E5 bundle anyway; we drop its update here too, so neither history nor
  // the return stack is repaired from it and nothing trains on it.
  bpu_update_t update_live;

  always_comb begin
    update_live = int_bpu_update;
    update_live.valid = int_bpu_update.valid && !runahead_bpu_ctrl.restore;
  end

  logic                       repair_valid;
  logic [GHIST_W-1:0]         repair_ghist;
  logic                       resolve_ras_valid;
  logic [RAS_RING_PTR_W-1:0]  resolve_ras_alloc;

  always_comb begin
    ghist_d = ghist_q;
    if (runahead_bpu_ctrl.restore) begin
      ghist_d = ghist_saved_q;
    end else if (repair_valid) begin
      ghist_d = repair_ghist;
    end else if (ghist_shift) begin
      ghist_d = {ghist_q[HIST_W-1:0], block_history(taken_f2, taken_last_f2[3:2])};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghist_q <= '0;
      ghist_saved_q <= '0;
    end else begin
      ghist_q <= ghist_d;
      if (runahead_bpu_ctrl.save) begin
        ghist_saved_q <= ghist_q;
      end
    end
  end

  // Any redirect from E5 drops the speculative pushes
  logic  resolve_redirect;
  logic  retire_ctrl;
  logic  ras_flush;
  logic  ras_rollback;

  // A decoder that redirects holds the bundle of that redirect in its output
  // register in the same cycle. A jump it found goes back to its block's
  // return stack checkpoint and pushes if it is a call; a stale taken mark goes
  // back to the checkpoint alone. A refetch correction has no bundle and
  // repairs nothing.
  /* verilator lint_off UNUSEDSIGNAL */
  // The redirect's valid and kind, the bundle's prediction and next PC
  redirect_t        decode_redirect;
  bundle_t          decode_bundle;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             decode_record_ok;
  ras_checkpoint_t  decode_ras;
  logic             decode_ras_valid;
  logic             decode_ras_push;

  assign decode_redirect = gdec_fetch_redirect.valid ? gdec_fetch_redirect : ndec_fetch_redirect;
  assign decode_bundle = gdec_fetch_redirect.valid ? gdec_issue_bundle : ndec_issue_bundle;
  assign decode_ras_valid = decode_redirect.valid && decode_bundle.valid && decode_record_ok;
  assign decode_ras_push = !decode_redirect.no_lookup && decode_bundle.pred.kind == CT_CALL;

  assign resolve_redirect = update_live.mispredict;

  // A guest bundle stopped by a code-modification micro-interrupt reports
  // without a trap, so in guest mode we go by the retired count. Native
  // bundles between commit points retire with a count of 0.
  assign retire_ctrl = commit_retire.valid && !commit_retire.trap && !commit_retire.rollback
                       && issue_commit_w.has_ctrl
                       && (commit_retire.native || commit_retire.guest_count != '0);
  // A runahead exit is reported as a rollback too
  assign ras_rollback = (commit_retire.valid && commit_retire.rollback)
                        || runahead_bpu_ctrl.restore;
  assign ras_flush = commit_issue_ctrl.flush || ras_rollback;

  lod_bpu_ras u_ras (
    .clk                 (clk),
    .rst_n               (rst_n),
    .push_f2             (accept_f2 && taken_f2 && taken_kind_f2 == CT_CALL),
    .pop_f2              (accept_f2 && taken_return_f2),
    .push_address_f2     (target_pack(return_address_f2)),
    .resolve_valid       (update_live.valid),
    .resolve_push        (update_live.taken && update_live.kind == CT_CALL),
    .resolve_pop         (update_live.taken && (update_live.kind == CT_RETURN
                                                || update_live.kind == CT_EXIT_RETURN)),
    .resolve_address     (target_pack(update_live.pc_next)),
    .resolve_redirect    (resolve_redirect),
    .resolve_ring_valid  (resolve_ras_valid),
    .resolve_ring_alloc  (resolve_ras_alloc),
    .runahead_active     (runahead_ctrl.active),
    .retire_ctrl         (retire_ctrl),
    .retire_commit_point (commit_retire.valid && commit_retire.commit_point),
    .retire_firmware     (commit_retire.valid && commit_retire.firmware),
    .commit_flush        (ras_flush),
    .commit_rollback     (ras_rollback),
    .firmware_active     (csr_cfg.firmware),
    .decode_valid        (decode_ras_valid),
    .decode_checkpoint   (decode_ras),
    .decode_push         (decode_ras_push),
    .decode_address      (target_pack(decode_bundle.pc_next)),
    .ras_checkpoint      (ras_checkpoint),
    .ras_top             (ras_top),
    .ring_used           (ras_ring_used),
    .pending_count       (ras_pending_count),
    .pending_lost        (ras_pending_lost),
    .restart_busy        (ras_restart)
  );

  // Record of the accepted block
  pred_record_t record_f2;

  always_comb begin
    record_f2 = '{
      lap: meta_f2.lap,
      block_check: block_address(pc_f2_q, native_f2_q) [REC_CHECK_W-1:0],
      ghist: ghist_q,
      drop: drop_f2_q,
      ras: ras_checkpoint,
      taken: taken_f2,
      taken_way: taken_way_f2,
      taken_target: target_pack(taken_target_f2),
      way: way_record_f2
    };
  end

  // Native conditional branches at training, for the flip detector
  logic                 branch_valid;
  logic [XLEN-1:0]      branch_address;
  logic                 branch_predicted_taken;

  lod_bpu_update u_update (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .record_write_f2        (accept_f2),
    .record_data_f2         (record_f2),
    .record_meta_f2         (meta_f2),
    .int_bpu_update         (update_live),
    .runahead_active        (runahead_ctrl.active),
    .repair_valid           (repair_valid),
    .repair_ghist           (repair_ghist),
    .resolve_ras_valid      (resolve_ras_valid),
    .resolve_ras_alloc      (resolve_ras_alloc),
    .decode_meta            (decode_bundle.pred.meta),
    .decode_record_ok       (decode_record_ok),
    .decode_ras             (decode_ras),
    .write_queue_count      (write_queue_count),
    .write_queue_full       (write_queue_full),
    .write_valid            (queue_write_valid),
    .write_request          (queue_write_request),
    .write_done             (queue_write_done),
    .branch_valid           (branch_valid),
    .branch_address         (branch_address),
    .branch_predicted_taken (branch_predicted_taken)
  );

  // Profiling: hot targets from retirement, flips from training
  logic retire_taken_valid;

  // A taken transfer ends the W bundle, so the bundle's own target is the one
  assign retire_taken_valid = commit_retire.valid && !commit_retire.trap
                              && !commit_retire.rollback && !commit_retire.native
                              && issue_commit_w.has_ctrl && issue_commit_w.ctrl_taken;

  lod_bpu_profile u_profile (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .csr_cfg                (csr_cfg),
    .runahead_active        (runahead_ctrl.active),
    .retire_taken_valid     (retire_taken_valid),
    .retire_taken_target    (issue_commit_w.ctrl_target),
    .branch_valid           (branch_valid),
    .branch_address         (branch_address),
    .branch_predicted_taken (branch_predicted_taken),
    .bpu_commit_uint        (bpu_commit_uint),
    .commit_bpu_uint_ack    (commit_bpu_uint_ack),
    .check_hot_count        (check_hot_count),
    .check_flip_count       (check_flip_count),
    .check_raise            (check_raise)
  );

endmodule
