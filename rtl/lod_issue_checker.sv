// Assertions on the issue stage control, scoreboard, operands and write-back order
module lod_issue_checker
  import lod_pkg::*;
  import lod_issue_pkg::*;
(
  /* verilator lint_off UNUSEDSIGNAL */
  // The properties read only some fields of each struct
  input  logic                                                         clk,
  input  logic                                                         rst_n,
  input  pipe_ctrl_t                                                   pipe,
  input  bundle_t   [NUM_STAGES-1:0]                                   stage_bundle,
  input  slot_selects_t [NUM_STAGES-1:0]                               stage_select,
  input  bypass_t   [NUM_SLOTS-1:0][NUM_OPERANDS-1:0]                  operand,
  input  slot_values_t                                                 operand_q,
  input  logic      [NUM_LS-1:0]                                       base_invalid_e3,
  input  result_array_t                                                stage_result,
  input  logic                                                         w_complete,
  input  reg_write_t [NUM_SLOTS-1:0]                                   register_write_w,
  input  reg_write_t [NUM_SLOTS-1:0]                                   register_write_wr,
  input  commit_ctrl_t                                                 commit_issue_ctrl,
  input  logic [NUM_ARCH_REGS-1:0][XLEN-1:0]                           commit_issue_shadow_x,
  input  logic [NUM_ARCH_REGS-1:0][FLEN-1:0]                           commit_issue_shadow_f,
  input  ls_resp_t  [1:0]                                              lsu_issue_e3,
  input  ls_return_t                                                   lsu_issue_return,
  input  int_result_t                                                  int_issue_div,
  input  fp_result_t                                                   fpu_issue_divsqrt,
  input  logic                                                         issue_dec_stall,
  input  csr_cfg_t                                                     csr_cfg,
  input  runahead_ctrl_t                                               runahead_ctrl,
  input  issue_runahead_t                                              issue_runahead
  /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned TAG_W = 16;

  logic in_reset;
  assign in_reset = ~rst_n;

  logic [NUM_STAGES-1:0] leave;
  always_comb begin
    for (int s = 0; s < NUM_STAGES; s++) begin
      leave[s] = pipe.valid[s] & ~pipe.hold[s] & ~pipe.kill[s];
    end
  end

  // Hold is a thermometer from IS upwards
  for (genvar s = 0; s < NUM_STAGES - 1; s++) begin : g_thermometer
    a_hold_thermometer :
    assert property (@(posedge clk) disable iff (in_reset) pipe.hold[s+1] |-> pipe.hold[s]);
  end

  // Issue order tags follow the bundles, and W must retire them in order
  logic [NUM_STAGES-1:0][TAG_W-1:0] tag;
  logic [NUM_STAGES-1:0][TAG_W-1:0] tag_q;
  logic [TAG_W-1:0]                 next_tag_q;
  logic [TAG_W-1:0]                 last_retired_q;
  logic                             retired_any_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
      next_tag_q <= '0;
      last_retired_q <= '0;
      retired_any_q <= 1'b0;
    end else begin
      for (int s = 1; s < NUM_STAGES; s++) begin
        if (!pipe.hold[s]) begin
          tag_q[s] <= tag[s-1];
        end
      end
      if (leave[ST_IS]) begin
        next_tag_q <= next_tag_q + 1'b1;
      end
      if (leave[ST_W]) begin
        last_retired_q <= tag_q[ST_W];
        retired_any_q <= 1'b1;
      end
    end
  end

  // The IS tag is combinational so a held IS bundle keeps its number
  always_comb begin
    tag = tag_q;
    tag[ST_IS] = next_tag_q;
  end

  a_w_in_order :
  assert property (@(posedge clk) disable iff (in_reset)
    (leave[ST_W] && retired_any_q) |-> (tag_q[ST_W] - last_retired_q) < TAG_W'(NUM_STAGES * 4) &&
                                      tag_q[ST_W] != last_retired_q);

  // W leaves only when complete, and writes only when it leaves
  a_w_complete :
  assert property (@(posedge clk) disable iff (in_reset) leave[ST_W] |-> w_complete);

  logic any_write;
  always_comb begin
    any_write = 1'b0;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      any_write = any_write | register_write_w[k].valid;
    end
  end

  a_write_at_retire :
  assert property (@(posedge clk) disable iff (in_reset)
    any_write |-> (pipe.valid[ST_W] && w_complete && !commit_issue_ctrl.w_hold));

  // A select points at a live bundle, at or after its consumer's stage, or at
  // a write register entry, whose slot writes the operand's register
  logic [NUM_STAGES-1:0] select_fault;
  logic [NUM_STAGES-1:0] read_fault;
  always_comb begin
    for (int s = 0; s < NUM_STAGES; s++) begin
      select_fault[s] = 1'b0;
      read_fault[s] = 1'b0;
      for (int k = 0; k < NUM_SLOTS; k++) begin
        for (int j = 0; j < NUM_OPERANDS; j++) begin
          select_t select;
          uop_t    consumer;
          select = stage_select[s][k][j];
          consumer = stage_bundle[s].slot[k];
          if (pipe.valid[s] && s <= int'(read_stage(
              k, j
            )) && operand_used(
              consumer, k, j
            ) && select.stage != '0) begin
            if (!$onehot(select.stage) || !$onehot(select.slot)) begin
              select_fault[s] = 1'b1;
            end
            for (int t = 0; t < NUM_SOURCES; t++) begin
              for (int m = 0; m < NUM_SLOTS; m++) begin
                if (select.stage[t] && select.slot[m]) begin
                  if (t == SRC_WR) begin
                    if (!write_hit(
                        register_write_wr[m],
                        operand_register(
                          consumer, j
                        ),
                        operand_type(
                          consumer, j)
                      )) begin
                      select_fault[s] = 1'b1;
                    end
                  end else if (t < s || !pipe.valid[t] || !writes_register(
                      stage_bundle[t].slot[m]
                    ) || stage_bundle[t].slot[m].rd != operand_register(
                      consumer, j
                    ) || stage_bundle[t].slot[m].rd_type != operand_type(
                      consumer, j
                    )) begin
                    select_fault[s] = 1'b1;
                  end
                end
              end
            end
          end
          if (leave[s] && s == int'(read_stage(
              k, j
            )) && operand_used(
              consumer, k, j
            ) && !operand[k][j].ready) begin
            read_fault[s] = 1'b1;
          end
        end
      end
    end
  end

  a_select_live :
  assert property (@(posedge clk) disable iff (in_reset) select_fault == '0);

  a_read_ready :
  assert property (@(posedge clk) disable iff (in_reset) read_fault == '0);

  // Reference copy of the files, written from the write register and by a
  // restore. A register is compared only once it has been written since reset.
  logic [NUM_WORK_REGS-1:0][XLEN-1:0] model_x;
  logic [NUM_WORK_REGS-1:0][FLEN-1:0] model_f;
  logic [NUM_WORK_REGS-1:0]           model_x_invalid;
  logic [NUM_WORK_REGS-1:0]           model_f_invalid;
  logic [NUM_WORK_REGS-1:0]           known_x;
  logic [NUM_WORK_REGS-1:0]           known_f;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_x <= NUM_WORK_REGS'(1);
      known_f <= '0;
      model_x <= '0;
      model_f <= '0;
      model_x_invalid <= '0;
      model_f_invalid <= '0;
    end else begin
      for (int k = 0; k < NUM_SLOTS; k++) begin
        if (register_write_wr[k].valid && register_write_wr[k].rd_type == RT_INT) begin
          model_x[register_write_wr[k].rd] <= register_write_wr[k].data;
          model_x_invalid[register_write_wr[k].rd] <= register_write_wr[k].data_invalid;
          known_x[register_write_wr[k].rd] <= 1'b1;
        end
        if (register_write_wr[k].valid && register_write_wr[k].rd_type == RT_FP) begin
          model_f[register_write_wr[k].rd] <= register_write_wr[k].data;
          model_f_invalid[register_write_wr[k].rd] <= register_write_wr[k].data_invalid;
          known_f[register_write_wr[k].rd] <= 1'b1;
        end
      end
      if (commit_issue_ctrl.restore) begin
        for (int r = 1; r < NUM_ARCH_REGS; r++) begin
          model_x[r] <= commit_issue_shadow_x[r];
          known_x[r] <= 1'b1;
        end
        for (int r = 0; r < NUM_ARCH_REGS; r++) begin
          model_f[r] <= commit_issue_shadow_f[r];
          known_f[r] <= 1'b1;
        end
        model_x_invalid <= '0;
        model_f_invalid <= '0;
      end
    end
  end

  // The write register never writes x0
  for (genvar k = 0; k < NUM_SLOTS; k++) begin : g_no_x0
    a_no_x0_write :
    assert property (@(posedge clk) disable iff (in_reset)
      !(register_write_wr[k].valid && register_write_wr[k].rd_type == RT_INT &&
        register_write_wr[k].rd == '0));
  end

  // An operand in its read stage whose select is zero holds exactly the
  // register's value in the file, however long the stage has held
  logic stale_operand;
  always_comb begin
    stale_operand = 1'b0;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      for (int j = 0; j < NUM_OPERANDS; j++) begin
        int unsigned      stage;
        uop_t             consumer;
        logic [REG_W-1:0] register;
        stage = int'(read_stage(k, j));
        consumer = stage_bundle[stage].slot[k];
        register = operand_register(consumer, j);
        if (pipe.valid[stage] && operand_used(
            consumer, k, j
          ) && stage_select[stage][k][j].stage == '0) begin
          if (operand_type(
              consumer, j
            ) == RT_INT && known_x[register] &&
              (operand_q[k][j].data != model_x[register] ||
               operand_q[k][j].invalid != model_x_invalid[register])) begin
            stale_operand = 1'b1;
          end
          if (operand_type(
              consumer, j
            ) == RT_FP && known_f[register] &&
              (operand_q[k][j].data != model_f[register] ||
               operand_q[k][j].invalid != model_f_invalid[register])) begin
            stale_operand = 1'b1;
          end
        end
      end
    end
  end

  a_operand_current :
  assert property (@(posedge clk) disable iff (in_reset) !stale_operand);

  // In its read stage an operand never waits on a select that names a stage
  // at or past E5 outside its bypass list, because such a result never comes
  logic unlisted_select;
  always_comb begin
    unlisted_select = 1'b0;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      for (int j = 0; j < NUM_OPERANDS; j++) begin
        int unsigned stage;
        stage = int'(read_stage(k, j));
        if (pipe.valid[stage] && operand_used(stage_bundle[stage].slot[k], k, j)) begin
          for (int t = int'(ST_E5); t < NUM_SOURCES; t++) begin
            for (int m = 0; m < NUM_SLOTS; m++) begin
              if (stage_select[stage][k][j].stage[t] && stage_select[stage][k][j].slot[m] &&
                  !source_listed(
                  k, j, t, m
                )) begin
                unlisted_select = 1'b1;
              end
            end
          end
        end
      end
    end
  end

  a_select_listed :
  assert property (@(posedge clk) disable iff (in_reset) !unlisted_select);

  // A restore comes with an empty write mask, so nothing from the W bundle
  // lands on the restored registers in the next cycle
  logic any_write_wr;
  always_comb begin
    any_write_wr = 1'b0;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      any_write_wr = any_write_wr | register_write_wr[k].valid;
    end
  end

  a_restore_no_write :
  assert property (@(posedge clk) disable iff (in_reset) commit_issue_ctrl.restore |-> !any_write);

  a_restore_write_register_empty :
  assert property (@(posedge clk) disable iff (in_reset) commit_issue_ctrl.restore |=> !any_write_wr);

  // Every pending result has an owner
  logic [NUM_LS-1:0] load_pending;
  logic              divide_pending;
  logic              divsqrt_pending;
  always_comb begin
    load_pending = '0;
    divide_pending = 1'b0;
    divsqrt_pending = 1'b0;
    for (int s = int'(ST_E3); s < NUM_STAGES; s++) begin
      for (int p = 0; p < NUM_LS; p++) begin
        load_pending[p] = load_pending[p] | (pipe.valid[s] & stage_result[s][p].pending);
      end
      if (s >= int'(ST_E5)) begin
        divide_pending = divide_pending | (pipe.valid[s] & stage_result[s][SLOT_MD].pending);
        divsqrt_pending = divsqrt_pending | (pipe.valid[s] &
                                             (stage_result[s][SLOT_FP0].pending |
                                              stage_result[s][SLOT_FP1].pending));
      end
    end
  end

  a_return_owned :
  assert property (@(posedge clk) disable iff (in_reset)
    lsu_issue_return.valid |-> load_pending[lsu_issue_return.pipe]);

  a_divide_owned :
  assert property (@(posedge clk) disable iff (in_reset)
    (int_issue_div.valid && !pipe.kill[ST_W]) |-> divide_pending);

  a_divsqrt_owned :
  assert property (@(posedge clk) disable iff (in_reset)
    (fpu_issue_divsqrt.valid && !pipe.kill[ST_W]) |-> divsqrt_pending);

  // One FP divide or square root per bundle, since the unit holds one
  a_one_divsqrt :
  assert property (@(posedge clk) disable iff (in_reset) pipe.valid[ST_E4] |-> !(is_fp_divsqrt(
    stage_bundle[ST_E4].slot[SLOT_FP0]
  ) && is_fp_divsqrt(
    stage_bundle[ST_E4].slot[SLOT_FP1]
  )));

  // A memory micro-op gets its E3 outcome before it moves on
  for (genvar p = 0; p < NUM_LS; p++) begin : g_outcome
    a_e3_outcome :
    assert property (@(posedge clk) disable iff (in_reset)
      (leave[ST_E3] && stage_bundle[ST_E3].slot[p].valid) |->
      (stage_result[ST_E3][p].seen || lsu_issue_e3[p].valid || base_invalid_e3[p]));
  end

  // Regions in flight: each live bundle carries the number of the one ahead of
  // it, plus one when that one is a commit point, so a kill never renumbers a
  // live region and a commit names exactly its own region
  logic [NUM_STAGES-1:0] stage_commit_point;
  logic                  region_gap;

  always_comb begin
    for (int s = 0; s < NUM_STAGES; s++) begin
      stage_commit_point[s] = !stage_bundle[s].native || stage_bundle[s].commit.valid || csr_cfg.firmware;
    end
  end

  always_comb begin
    logic                found;
    logic [REGION_W-1:0] expected;
    region_gap = 1'b0;
    found = 1'b0;
    expected = '0;
    for (int s = NUM_STAGES - 1; s >= 1; s--) begin
      if (pipe.valid[s]) begin
        if (found && pipe.region[s] != expected) begin
          region_gap = 1'b1;
        end
        found = 1'b1;
        expected = pipe.region[s] + REGION_W'(stage_commit_point[s]);
      end
    end
  end

  a_region_sequence :
  assert property (@(posedge clk) disable iff (in_reset) !region_gap);

  // The decoder is held exactly while IS holds a bundle
  a_dec_stall :
  assert property (@(posedge clk) disable iff (in_reset)
    issue_dec_stall == (pipe.valid[ST_IS] && pipe.hold[ST_IS]));

  // Runahead entry from the held bundle. Every older bundle has left W and
  // the write register is empty. In the next cycle the held bundle, where it
  // has moved to, waits for no load, and its loads that were pending read
  // as invalid through the bypass.
  logic                         entered_q;
  logic [3:0]                   released_stage_q;
  logic [NUM_LS-1:0]            dropped_q;
  logic                         older_valid;

  always_comb begin
    older_valid = 1'b0;
    for (int s = int'(ST_E3); s < NUM_STAGES; s++) begin
      if (s > int'(issue_runahead.held_stage) && pipe.valid[s]) begin
        older_valid = 1'b1;
      end
    end
  end

  a_entry_oldest :
  assert property (@(posedge clk) disable iff (in_reset)
    runahead_ctrl.enter |-> (issue_runahead.held_stage >= ST_E3 && pipe.valid[issue_runahead.held_stage]
                             && !older_valid))
  else $error("runahead entry with a bundle older than the held one in the pipe");

  logic write_register_busy;

  always_comb begin
    write_register_busy = 1'b0;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      write_register_busy = write_register_busy | register_write_wr[k].valid;
    end
  end

  a_entry_write_register_empty :
  assert property (@(posedge clk) disable iff (in_reset) runahead_ctrl.enter |-> !write_register_busy)
  else $error("runahead entry while the write register holds results");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entered_q <= 1'b0;
      released_stage_q <= '0;
      dropped_q <= '0;
    end else begin
      entered_q <= runahead_ctrl.enter && !pipe.kill[issue_runahead.held_stage];
      released_stage_q <= pipe.hold[issue_runahead.held_stage] ? 4'(issue_runahead.held_stage)
                                                                 : 4'(issue_runahead.held_stage) + 4'd1;
      for (int p = 0; p < NUM_LS; p++) begin
        dropped_q[p] <= stage_result[issue_runahead.held_stage][p].pending;
      end
    end
  end

  a_entry_releases_held :
  assert property (@(posedge clk) disable iff (in_reset)
    entered_q |-> !(stage_result[released_stage_q][SLOT_LS0].pending
                    || stage_result[released_stage_q][SLOT_LS1].pending))
  else $error("the held bundle still waits for a load after runahead entry");

  a_entry_drops_invalid :
  assert property (@(posedge clk) disable iff (in_reset)
    entered_q |-> ((!dropped_q[0] || (stage_result[released_stage_q][SLOT_LS0].ready
                                      && stage_result[released_stage_q][SLOT_LS0].invalid))
                   && (!dropped_q[1] || (stage_result[released_stage_q][SLOT_LS1].ready
                                         && stage_result[released_stage_q][SLOT_LS1].invalid))))
  else $error("a load dropped at runahead entry did not become an invalid result");

endmodule

bind lod_issue lod_issue_checker u_issue_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .pipe              (pipe),
  .stage_bundle      (stage_bundle),
  .stage_select      (stage_select),
  .operand           (operand),
  .operand_q         (operand_q),
  .base_invalid_e3   (base_invalid_q[ST_E3]),
  .stage_result      (stage_result),
  .w_complete        (w_complete),
  .register_write_w  (register_write_w),
  .register_write_wr (register_write_wr),
  .commit_issue_ctrl (commit_issue_ctrl),
  .commit_issue_shadow_x (commit_issue_shadow_x),
  .commit_issue_shadow_f (commit_issue_shadow_f),
  .lsu_issue_e3      (lsu_issue_e3),
  .lsu_issue_return  (lsu_issue_return),
  .int_issue_div     (int_issue_div),
  .fpu_issue_divsqrt (fpu_issue_divsqrt),
  .issue_dec_stall   (issue_dec_stall),
  .csr_cfg           (csr_cfg),
  .runahead_ctrl     (runahead_ctrl),
  .issue_runahead    (issue_runahead)
);
