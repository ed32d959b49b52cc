// Assertions of the load/store unit, bound into every lod_lsu instance
module lod_lsu_checker
  import lod_pkg::*;
  import lod_lsu_pkg::*;
#(
  parameter int unsigned MSHR_ENTRIES = NUM_MSHRS + 2,
  localparam int unsigned LINE_W = PADDR_W - LINE_OFFSET_W
) (
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic                               runahead_active,
  input  logic                               runahead_enter,
  input  logic                               runahead_exit,
  input  pend_record_t [ST_W:ST_E3][NUM_LS-1:0] pending_record,
  input  logic [NUM_STAGES-1:0]              pipe_valid,
  input  logic [NUM_STAGES-1:0]              pipe_hold,
  input  logic [NUM_STAGES-1:0]              pipe_kill,
  input  logic                               pending_oldest_valid,
  input  logic [3:0]                         pending_oldest_stage,
  input  pend_kind_e                         pending_oldest_kind,
  input  axi_ar_t                            lsu_biu_ar,
  input  logic                               biu_lsu_ar_ready,
  input  axi_aw_t                            lsu_biu_aw,
  input  logic                               biu_lsu_aw_ready,
  input  axi_w_t                             lsu_biu_w,
  input  logic                               biu_lsu_w_ready,
  input  logic [NUM_LS-1:0]                  sb_alloc_valid_e3,
  input  logic                               sb_head_pop,
  input  logic                               sb_head_ready,
  input  logic [SB_INDEX_W:0]                sb_free_count,
  input  logic [SB_ENTRIES-1:0]              sb_valid,
  input  logic [SB_ENTRIES-1:0]              sb_committed,
  input  logic [SB_INDEX_W-1:0]              sb_head,
  input  logic [SB_INDEX_W:0]                sb_count,
  input  logic [MSHR_ENTRIES-1:0][2:0]       mshr_state,
  input  logic [MSHR_ENTRIES-1:0][LINE_W-1:0] mshr_line,
  input  logic                               wb_busy,
  input  logic [LINE_W-1:0]                  wb_line,
  input  logic [NUM_LS-1:0]                  engine_port_read,
  input  logic [NUM_LS-1:0]                  array_write,

  // Regions, classes and the alias table
  /* verilator lint_off UNUSEDSIGNAL */
  input  csr_cfg_t                           csr_cfg,
  input  commit_lsu_t                        commit_lsu_ctrl,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [REGION_W-1:0]                e3_region,
  input  ls_resp_t [NUM_LS-1:0]              e3_resp,
  input  logic [NUM_LS-1:0]                  e3_native_class,
  input  logic [NUM_LS-1:0][SB_INDEX_W-1:0]  sb_alloc_index_e3,
  input  logic [NUM_LS-1:0][LSU_DWORD_W-1:0] sb_alloc_dword_e3,
  input  logic [NUM_LS-1:0][7:0]             sb_alloc_mask_e3,
  input  logic [SB_ENTRIES-1:0]              sb_commit_now,
  input  logic                               sb_cut_tail,
  input  logic [SB_INDEX_W-1:0]              sb_cut_index,
  input  logic                               atomic_store,
  input  logic [PADDR_W-1:0]                 atomic_address,
  input  logic [ALIAS_ENTRIES-1:0]           alias_valid,
  input  logic [ALIAS_ENTRIES-1:0][REGION_W-1:0] alias_region,
  input  logic [ALIAS_ENTRIES-1:0][LSU_DWORD_W-1:0] alias_dword,
  input  logic [ALIAS_ENTRIES-1:0][7:0]      alias_mask,
  input  logic                               alias_write_allowed,
  input  alias_load_t [NUM_LS-1:0]           alias_w_load,

  // Alias check of the LS0 store and the kind of LS1 in E3
  input  logic                               e3_leave,
  input  logic                               ls0_valid_e3,
  input  logic                               ls0_first_e3,
  input  logic                               ls0_check_e3,
  input  logic                               ls0_alias_fault_e3,
  input  logic                               ls1_load_e3,

  // Device reads
  input  logic                               device_read_sent,
  input  logic                               pending_oldest_pipe,
  input  logic                               pending_oldest_native,
  input  logic                               pending_return_valid,
  input  logic                               pending_return_pipe,
  input  logic                               pending_return_fault
);

  // Bus handshakes: a valid stays with its payload until taken
  property p_held(logic valid, logic ready, logic [AXI_DATA_W+PADDR_W+31:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
      payload
    );
  endproperty

  a_ar_held :
  assert property (p_held(
    lsu_biu_ar.valid,
    biu_lsu_ar_ready,
    (AXI_DATA_W + PADDR_W + 32)'({
      lsu_biu_ar.id, lsu_biu_ar.addr, lsu_biu_ar.len, lsu_biu_ar.size
    })
  ))
  else $error("AR changed before it was taken");
  a_aw_held :
  assert property (p_held(
    lsu_biu_aw.valid,
    biu_lsu_aw_ready,
    (AXI_DATA_W + PADDR_W + 32)'({
      lsu_biu_aw.id, lsu_biu_aw.addr, lsu_biu_aw.len, lsu_biu_aw.size
    })
  ))
  else $error("AW changed before it was taken");
  a_w_held :
  assert property (p_held(
    lsu_biu_w.valid,
    biu_lsu_w_ready,
    (AXI_DATA_W + PADDR_W + 32)'({
      lsu_biu_w.data, lsu_biu_w.strb, lsu_biu_w.last
    })
  ))
  else $error("W changed before it was taken");

  // No bus request comes out of reset
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> !lsu_biu_ar.valid && !lsu_biu_aw.valid && !lsu_biu_w.valid)
  else $error("bus valid during reset");

  // Store buffer occupancy and order
  logic [SB_INDEX_W:0] valid_count;
  logic                order_ok;

  always_comb begin
    logic seen_gated;
    valid_count = '0;
    seen_gated = 1'b0;
    order_ok = 1'b1;
    for (int i = 0; i < SB_ENTRIES; i++) begin
      valid_count = valid_count + (SB_INDEX_W + 1)'(sb_valid[i]);
    end
    for (int k = 0; k < SB_ENTRIES; k++) begin
      logic [SB_INDEX_W-1:0] slot;
      slot = sb_head + SB_INDEX_W'(k);
      if (sb_valid[slot] && !sb_committed[slot]) begin
        seen_gated = 1'b1;
      end else if (sb_valid[slot] && sb_committed[slot] && seen_gated) begin
        order_ok = 1'b0;
      end
    end
  end

  a_sb_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_count == sb_count && sb_free_count == (SB_INDEX_W+1)'(SB_ENTRIES) - sb_count)
  else $error("store buffer count differs from its valid entries");

  a_sb_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok)
  else $error("a committed store buffer entry is younger than a gated one");

  a_sb_drain_committed :
  assert property (@(posedge clk) disable iff (!rst_n) sb_head_pop |-> sb_head_ready)
  else $error("store buffer drained an entry that is gated or has no data");

  // Runahead starts on a refill of the oldest bundle in the pipe
  logic older_than_oldest_pending;

  always_comb begin
    older_than_oldest_pending = 1'b0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (s > int'(pending_oldest_stage) && pipe_valid[s]) begin
        older_than_oldest_pending = 1'b1;
      end
    end
  end

  a_enter_oldest_refill :
  assert property (@(posedge clk) disable iff (!rst_n)
    runahead_enter |-> (pending_oldest_valid && pending_oldest_kind == PEND_REFILL
                        && !older_than_oldest_pending))
  else $error("runahead entry without a refill of the oldest bundle in the pipe");

  // Runahead waits for no refill or drain, and no pending load outlives the exit
  logic pending_waits;
  logic pending_any;

  always_comb begin
    pending_waits = 1'b0;
    pending_any = 1'b0;
    for (int s = int'(ST_E3); s <= int'(ST_W); s++) begin
      for (int p = 0; p < NUM_LS; p++) begin
        if (pending_record[s][p].valid) begin
          pending_any = pending_any || pending_record[s][p].pend.kind != PEND_NONE;
          pending_waits = pending_waits || pending_record[s][p].pend.kind == PEND_REFILL
                          || pending_record[s][p].pend.kind == PEND_DRAIN;
        end
      end
    end
  end

  a_runahead_no_refill_wait :
  assert property (@(posedge clk) disable iff (!rst_n) runahead_active |-> !pending_waits)
  else $error("a load waits for a refill or a drain in runahead");

  a_runahead_exit_no_pending :
  assert property (@(posedge clk) disable iff (!rst_n) runahead_exit |=> !pending_any)
  else $error("a load pending in runahead survived the exit");

  a_sb_no_runahead :
  assert property (@(posedge clk) disable iff (!rst_n) runahead_active |-> !(|sb_alloc_valid_e3))
  else $error("a runahead store entered the store buffer");

  // One MSHR per line, and no refill read while its line is being written back
  logic mshr_unique;
  always_comb begin
    mshr_unique = 1'b1;
    for (int a = 0; a < MSHR_ENTRIES; a++) begin
      for (int b = a + 1; b < MSHR_ENTRIES; b++) begin
        if (mshr_state[a] != '0 && mshr_state[b] != '0 && mshr_line[a] == mshr_line[b]) begin
          mshr_unique = 1'b0;
        end
      end
    end
  end

  a_mshr_unique :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_unique)
  else $error("two MSHRs hold one line");

  a_refill_after_writeback :
  assert property (@(posedge clk) disable iff (!rst_n)
      lsu_biu_ar.valid && lsu_biu_ar.len != '0 && wb_busy
      |-> lsu_biu_ar.addr[PADDR_W-1:LINE_OFFSET_W] != wb_line)
  else $error("refill read of a line whose writeback has no response");

  // A registered array write owns the port in its cycle
  a_write_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) |array_write |-> !(|engine_port_read))
  else $error("fill engine read in the cycle of a registered array write");

  // Store buffer regions. A bundle in E3 never belongs to the region that W
  // commits, and a rollback leaves no gated entry behind.
  a_sb_alloc_not_committing :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_lsu_ctrl.commit && |sb_alloc_valid_e3 |-> e3_region != commit_lsu_ctrl.commit_region)
  else $error("a store of the committing region entered the store buffer after its commit point");

  // A kill cut drops gated entries only, never one that is committed or
  // committing in the same cycle
  logic sb_cut_drops_committed;

  always_comb begin
    sb_cut_drops_committed = 1'b0;
    for (int i = 0; i < SB_ENTRIES; i++) begin
      if (sb_valid[i] && (sb_committed[i] || sb_commit_now[i])
          && SB_INDEX_W'(SB_INDEX_W'(i) - sb_head) >= SB_INDEX_W'(sb_cut_index - sb_head)) begin
        sb_cut_drops_committed = 1'b1;
      end
    end
  end

  a_sb_cut_gated_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_cut_tail && !commit_lsu_ctrl.discard_gated |-> !sb_cut_drops_committed)
  else $error("a kill cut the store buffer tail into a committed store");

  a_sb_discard_all_gated :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_lsu_ctrl.discard_gated |=> !(|(sb_valid & ~sb_committed)))
  else $error("a gated store survived a rollback");

  // Shadow flags per entry: the store's own E3 fault, and a guest-class store
  // that touched the translation cache range when it was allocated
  logic [SB_ENTRIES-1:0] faulted_q;
  logic [SB_ENTRIES-1:0] guest_in_range_q;

  function automatic logic in_tc_range(logic [PADDR_W-1:0] first, logic [PADDR_W-1:0] last,
                                       logic [PADDR_W-1:0] base, logic [PADDR_W-1:0] mask);
    return |mask && last >= base && first <= (base | ~mask);
  endfunction

  function automatic logic [2:0] last_byte(logic [7:0] mask);
    last_byte = '0;
    for (int b = 0; b < 8; b++) begin
      if (mask[b]) begin
        last_byte = 3'(b);
      end
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      faulted_q <= '0;
      guest_in_range_q <= '0;
    end else begin
      for (int p = 0; p < NUM_LS; p++) begin
        if (sb_alloc_valid_e3[p]) begin
          faulted_q[sb_alloc_index_e3[p]] <= e3_resp[p].fault.valid;
          guest_in_range_q[sb_alloc_index_e3[p]] <= !e3_native_class[p]
              && in_tc_range({sb_alloc_dword_e3[p], first_byte(sb_alloc_mask_e3[p])},
                             {sb_alloc_dword_e3[p], last_byte(sb_alloc_mask_e3[p])},
                             csr_cfg.tc_base, csr_cfg.tc_mask);
        end
      end
    end
  end

  a_sb_faulted_never_commits :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(sb_commit_now & faulted_q)))
  else $error("a store whose access faulted was committed");

  a_sb_faulted_never_drains :
  assert property (@(posedge clk) disable iff (!rst_n) sb_head_pop |-> !faulted_q[sb_head])
  else $error("a store whose access faulted left the store buffer");

  // Translation cache protection where store data enters the arrays or the bus
  a_tc_guest_store :
  assert property (@(posedge clk) disable iff (!rst_n) sb_head_pop |-> !guest_in_range_q[sb_head])
  else $error("a guest-class store wrote the translation cache range");

  a_tc_guest_atomic :
  assert property (@(posedge clk) disable iff (!rst_n) atomic_store |-> !in_tc_range(
    atomic_address, atomic_address | PADDR_W'(7), csr_cfg.tc_base, csr_cfg.tc_mask
  ))
  else $error("a guest atomic wrote the translation cache range");

  // Alias table: a commit clears its own region only, a clear empties the table
  logic                commit_q;
  logic [REGION_W-1:0] commit_region_q;
  logic                clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
      commit_region_q <= '0;
      clear_q <= 1'b0;
    end else begin
      commit_q <= commit_lsu_ctrl.commit;
      commit_region_q <= commit_lsu_ctrl.commit_region;
      clear_q <= commit_lsu_ctrl.clear_alias || commit_lsu_ctrl.clear_runahead;
    end
  end

  a_alias_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear_q |-> alias_valid == '0)
  else $error("an alias entry survived a rollback or runahead exit");

  for (genvar i = 0; i < ALIAS_ENTRIES; i++) begin : g_alias
    logic written;
    assign written = alias_write_allowed
                     && ((alias_w_load[0].protect && alias_w_load[0].index == ALIAS_INDEX_W'(i))
                         || (alias_w_load[1].protect && alias_w_load[1].index == ALIAS_INDEX_W'(i)));

    a_alias_commit_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_q |-> !(alias_valid[i] && alias_region[i] == commit_region_q))
    else $error("alias entry %0d of the committed region survived its commit", i);

    a_alias_younger_survive :
    assert property (@(posedge clk) disable iff (!rst_n)
        alias_valid[i] && !written && !commit_lsu_ctrl.clear_alias
        && !commit_lsu_ctrl.clear_runahead
        && !(commit_lsu_ctrl.commit && alias_region[i] == commit_lsu_ctrl.commit_region)
        |=> alias_valid[i] && $stable(
      alias_region[i]
    ) && $stable(
      alias_dword[i]
    ) && $stable(
      alias_mask[i]
    ))
    else $error("alias entry %0d of another region was lost or changed", i);
  end

  // A checking store in LS0 whose alias check hits leaves E3 with its alias
  // fault, or with the illegal bundle that a valid load in LS1 reports. The
  // hit is taken at the store's first E3 decision, which can come before the
  // bundle leaves.
  logic alias_hit_q;
  logic alias_hit_e3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alias_hit_q <= 1'b0;
    end else if (ls0_first_e3) begin
      alias_hit_q <= ls0_check_e3 && ls0_alias_fault_e3;
    end
  end

  assign alias_hit_e3 = ls0_first_e3 ? ls0_check_e3 && ls0_alias_fault_e3 : alias_hit_q;

  a_alias_fault_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      e3_leave && ls0_valid_e3 && alias_hit_e3
      |-> (e3_resp[0].fault.valid && e3_resp[0].fault.cause == EVT_ALIAS_FAULT)
          || (ls1_load_e3 && e3_resp[1].fault.valid
              && e3_resp[1].fault.cause == EVT_ILLEGAL_BUNDLE))
  else $error("the alias fault of the LS0 checking store was lost");

  // A device read goes out for the oldest pending load of the oldest bundle
  // in flight, from E4 on
  a_device_read_oldest_bundle :
  assert property (@(posedge clk) disable iff (!rst_n)
      device_read_sent
      |-> pending_oldest_valid && pending_oldest_kind == PEND_DEVICE
          && pending_oldest_stage >= 4'(ST_E4) && pending_oldest_stage <= 4'(ST_W)
          && pipe_valid[pending_oldest_stage] && !older_than_oldest_pending)
  else $error("a device read went out for a bundle that is not the oldest in flight from E4 on");

  // The bundles whose device read has been sent, followed from stage to stage
  // until they leave W, with the LS0 reads of native bundles apart
  logic [ST_W:ST_E3] read_bundle_q;
  logic [ST_W:ST_E3] read_bundle;
  logic [ST_W:ST_E3] native_read_bundle_q;
  logic [ST_W:ST_E3] native_read_bundle;
  logic              native_ls0_read;

  assign native_ls0_read = device_read_sent && !pending_oldest_pipe && pending_oldest_native;

  always_comb begin
    for (int s = int'(ST_E3); s <= int'(ST_W); s++) begin
      read_bundle[s] = read_bundle_q[s] || (device_read_sent && pending_oldest_stage == 4'(s));
      native_read_bundle[s] = native_read_bundle_q[s]
                              || (native_ls0_read && pending_oldest_stage == 4'(s));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bundle_q <= '0;
      native_read_bundle_q <= '0;
    end else begin
      for (int s = int'(ST_E3); s <= int'(ST_W); s++) begin
        if (pipe_hold[s]) begin
          read_bundle_q[s] <= read_bundle[s] && !pipe_kill[s];
          native_read_bundle_q[s] <= native_read_bundle[s] && !pipe_kill[s];
        end else if (s == int'(ST_E3)) begin
          read_bundle_q[s] <= 1'b0;
          native_read_bundle_q[s] <= 1'b0;
        end else begin
          read_bundle_q[s] <= read_bundle[s-1] && pipe_valid[s-1] && !pipe_hold[s-1]
                              && !pipe_kill[s-1];
          native_read_bundle_q[s] <= native_read_bundle[s-1] && pipe_valid[s-1] && !pipe_hold[s-1]
                                     && !pipe_kill[s-1];
        end
      end
    end
  end

  // Nothing kills a bundle whose device read has been sent before it reaches
  // W, so the read is never repeated. Commit's own checks cover W, where a
  // flush also ends a bundle that retires or traps on the load's fault.
  a_device_read_bundle_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(|(read_bundle[ST_E7:ST_E3] & pipe_kill[ST_E7:ST_E3])))
  else $error("a bundle whose device read has been sent was killed");

  a_device_read_one_bundle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_bundle))
  else $error("device reads were sent for two bundles in flight");

  // The LS0 device read of a native bundle goes out only once LS1 can no
  // longer fault, and LS1 then returns no exception, which would discard it
  a_device_read_partner_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      native_ls0_read
      |-> !(pending_record[pending_oldest_stage][1].valid
            && pending_record[pending_oldest_stage][1].pend.kind
               inside {PEND_LOOKUP, PEND_REFILL, PEND_DRAIN, PEND_DEVICE}))
  else $error("the LS0 device read went out while LS1 of its bundle could still fault");

  a_device_read_partner_no_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      native_read_bundle_q[pending_oldest_stage] && pending_return_valid && pending_return_pipe
      |-> !pending_return_fault)
  else $error("LS1 faulted after the LS0 device read of its native bundle went out");

endmodule

bind lod_lsu lod_lsu_checker u_lsu_checker (
  .csr_cfg             (csr_cfg),
  .commit_lsu_ctrl     (commit_lsu_ctrl),
  .e3_region           (issue_pipe.region[ST_E3]),
  .e3_resp             (lsu_issue_e3),
  .e3_native_class     (u_pipe.e3_native_class),
  .sb_alloc_index_e3   (sb_alloc_index_e3),
  .sb_alloc_dword_e3   (sb_alloc_dword_e3),
  .sb_alloc_mask_e3    (sb_alloc_mask_e3),
  .sb_commit_now       (u_sb.commit_now),
  .sb_cut_tail         (sb_cut_tail),
  .sb_cut_index        (sb_cut_index),
  .atomic_store        (u_fill.atomic_store),
  .atomic_address      (u_fill.lookup_address_q),
  .alias_valid         (u_alias.valid_q),
  .alias_region        (u_alias.region_q),
  .alias_dword         (u_alias.dword_q),
  .alias_mask          (u_alias.mask_q),
  .alias_write_allowed (u_alias.write_allowed),
  .alias_w_load        (alias_flight[LSU_FLIGHT_STAGES-1]),
  .e3_leave            (!issue_pipe.hold[ST_E3] && !issue_pipe.kill[ST_E3]),
  .ls0_valid_e3        (e3_valid[0]),
  .ls0_first_e3        (e3_first[0]),
  .ls0_check_e3        (e3_check[0]),
  .ls0_alias_fault_e3  (e3_alias_fault[0]),
  .ls1_load_e3         (u_pipe.e3_q[1].access.valid && u_pipe.e3_q[1].access.is_load),
  .device_read_sent    (device_read_valid),
  .pending_oldest_pipe (u_pending.oldest_pipe),
  .pending_oldest_native (u_pending.oldest.native),
  .pending_return_valid (u_pending.lsu_issue_return.valid),
  .pending_return_pipe (u_pending.lsu_issue_return.pipe),
  .pending_return_fault (u_pending.lsu_issue_return.fault.valid),
  .clk               (clk),
  .rst_n             (rst_n),
  .runahead_active   (runahead_ctrl.active),
  .runahead_enter    (runahead_ctrl.enter),
  .runahead_exit     (runahead_ctrl.exit),
  .pending_record    (u_pending.record_q),
  .pipe_valid        (issue_pipe.valid),
  .pipe_hold         (issue_pipe.hold),
  .pipe_kill         (issue_pipe.kill),
  .pending_oldest_valid (u_pending.oldest_valid),
  .pending_oldest_stage (u_pending.oldest_stage),
  .pending_oldest_kind  (u_pending.oldest.kind),
  .lsu_biu_ar        (lsu_biu_ar),
  .biu_lsu_ar_ready  (biu_lsu_ar_ready),
  .lsu_biu_aw        (lsu_biu_aw),
  .biu_lsu_aw_ready  (biu_lsu_aw_ready),
  .lsu_biu_w         (lsu_biu_w),
  .biu_lsu_w_ready   (biu_lsu_w_ready),
  .sb_alloc_valid_e3 (sb_alloc_valid_e3),
  .sb_head_pop       (sb_head_pop),
  .sb_head_ready     (sb_head_ready),
  .sb_free_count     (sb_free_count),
  .sb_valid          (u_sb.valid_q),
  .sb_committed      (u_sb.committed_q),
  .sb_head           (u_sb.head_q),
  .sb_count          (u_sb.count_q),
  .mshr_state        (u_miss.state_q),
  .mshr_line         (u_miss.line_q),
  .wb_busy           (u_miss.wb_busy),
  .wb_line           (u_miss.wb_line_q),
  .engine_port_read  (u_write.engine_port_read),
  .array_write       (u_write.write_port_q)
);
