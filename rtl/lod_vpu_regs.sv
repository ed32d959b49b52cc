// Vector register file, write register, shadow copy and operand bypass
//
// The file is written only from the write register, one cycle after W, and by
// a restore from the shadow copy. Each read port reads the file in the stage
// in front of its read stage, write-through from the write register, and the
// read stage picks its operand flop or one result register by a one-hot select
// that issue keeps with the producer. Result registers follow their bundles
// from E4 to W, so a select only ever names a flop.
module lod_vpu_regs
  import lod_pkg::*;
  import lod_vpu_regs_pkg::*;
(
  input  logic                                  clk,
  input  logic                                  rst_n,

  /* verilator lint_off UNUSEDSIGNAL */
  // Regions are not used here
  input  pipe_ctrl_t                            issue_pipe,
  /* verilator lint_on UNUSEDSIGNAL */

  // Register numbers in the port stages
  input  vpu_read_ls_t                          issue_vpu_read_is,
  input  vpu_read_e3_t                          issue_vpu_read_e3,
  input  vpu_read_ls_t                          issue_vpu_read_e4,

  // Selects and operands in the read stages
  input  vpu_select_t  [NUM_VPORTS-1:0]         port_select,
  input  vpu_select_t  [NUM_VPIPES-1:0]         pipe_mask_select_e4,
  input  vpu_select_t  [NUM_LS-1:0]             access_mask_select_e1,
  output vpu_operand_t [NUM_VPORTS-1:0]         port_operand,
  output vpu_operand_t [NUM_VPIPES-1:0]         pipe_mask_e4,
  output vpu_operand_t [NUM_LS-1:0]             access_mask_e1,

  // Results
  input  vpu_value_t   [NUM_LS-1:0]             load_result_e4,
  input  vpu_value_t   [NUM_VPIPES-1:0]         pipe_result_e7,
  input  vpu_late_t                             late_result,

  // Vector destinations of the W bundle and commit's answer
  input  vpu_port_t    [NUM_VSLOTS-1:0]         write_w,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only write_mask and restore concern the vector file
  input  commit_ctrl_t                          commit_issue_ctrl,
  /* verilator lint_on UNUSEDSIGNAL */
  input  commit_vpu_t                           commit_vpu,

  output vpu_write_t   [NUM_VSLOTS-1:0]         write_wr,
  output vreg_file_t                            vpu_commit_regs
);

  localparam int unsigned FIRST_RESULT = int'(ST_E4);
  localparam int unsigned LAST_RESULT = int'(ST_W);

  typedef logic [LAST_RESULT:FIRST_RESULT][NUM_VSLOTS-1:0] result_bits_t;
  typedef vreg_t [LAST_RESULT:FIRST_RESULT][NUM_VSLOTS-1:0] result_data_t;

  vreg_t [NUM_VREGS-1:0]                          file_data;
  logic  [NUM_VREGS-1:0]                          file_invalid;
  vreg_t                                          v0_data;
  logic                                           v0_invalid;
  vreg_t [NUM_VREGS-1:0]                          shadow_data;
  vpu_write_t [NUM_VSLOTS-1:0]                    write_q;
  logic  [NUM_VSLOTS-1:0]                         write_valid_q;
  logic  [NUM_VSLOTS-1:0][VREG_W-1:0]             write_vreg_q;
  logic  [NUM_VSLOTS-1:0]                         write_invalid_q;
  vreg_t [NUM_VSLOTS-1:0]                         write_data_q;

  // Write register match, at most one entry per register
  function automatic logic [NUM_VSLOTS-1:0] write_match(vpu_write_t [NUM_VSLOTS-1:0] writes,
                                                        logic [VREG_W-1:0] vreg);
    logic [NUM_VSLOTS-1:0] match;
    for (int m = 0; m < NUM_VSLOTS; m++) begin
      match[m] = writes[m].valid && writes[m].vreg == vreg;
    end
    return match;
  endfunction

  function automatic vpu_value_t write_value(vpu_write_t [NUM_VSLOTS-1:0] writes,
                                             logic [NUM_VSLOTS-1:0] match);
    vpu_value_t value;
    value = '0;
    for (int m = 0; m < NUM_VSLOTS; m++) begin
      if (match[m]) begin
        value.valid = 1'b1;
        value.invalid = value.invalid | writes[m].invalid;
        value.data = value.data | writes[m].data;
      end
    end
    return value;
  endfunction

  // Port register numbers
  vpu_port_t [NUM_VPORTS-1:0] port;

  always_comb begin
    for (int v = 0; v < NUM_VPIPES; v++) begin
      for (int j = 0; j < VPIPE_OPERANDS; j++) begin
        port[PORT_PIPE+v*VPIPE_OPERANDS+j] = issue_vpu_read_e3.pipe[v][j];
      end
    end
    for (int l = 0; l < NUM_LS; l++) begin
      port[PORT_LOAD_OLD+l] = issue_vpu_read_e3.load_old[l];
      port[PORT_INDEX+l] = issue_vpu_read_is.ls[l];
      port[PORT_STORE+l] = issue_vpu_read_e4.ls[l];
    end
  end

  // Port reads, write-through from the write register
  vpu_value_t [NUM_VPORTS-1:0] port_read;

  always_comb begin
    for (int p = 0; p < NUM_VPORTS; p++) begin
      logic [NUM_VSLOTS-1:0] match;
      match = write_match(write_q, port[p].vreg);
      if (match != '0) begin
        port_read[p] = write_value(write_q, match);
      end else begin
        port_read[p].valid = 1'b1;
        port_read[p].invalid = file_invalid[port[p].vreg];
        port_read[p].data = file_data[port[p].vreg];
      end
    end
  end

  // Operand flops of the read stages. A held read stage keeps its flop and
  // takes every write register entry of the operand's register, so that the
  // flop equals the file once the select is zero.
  logic  [NUM_VPORTS-1:0]                operand_used_q;
  logic  [NUM_VPORTS-1:0][VREG_W-1:0]    operand_vreg_q;
  logic  [NUM_VPORTS-1:0]                operand_invalid_q;
  vreg_t [NUM_VPORTS-1:0]                operand_data_q;

  for (genvar p = 0; p < NUM_VPORTS; p++) begin : g_port
    localparam int unsigned READ_STAGE = int'(port_read_stage(p));
    logic [NUM_VSLOTS-1:0] held_match;
    logic                  load;
    logic                  follow;
    /* verilator lint_off UNUSEDSIGNAL */
    // Its valid bit repeats the match
    vpu_value_t            held_write;
    /* verilator lint_on UNUSEDSIGNAL */

    assign held_match = write_match(write_q, operand_vreg_q[p]);
    assign held_write = write_value(write_q, held_match);
    assign load = !issue_pipe.hold[READ_STAGE];
    assign follow = issue_pipe.hold[READ_STAGE] && operand_used_q[p] && held_match != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        operand_used_q[p] <= 1'b0;
        operand_vreg_q[p] <= '0;
        operand_invalid_q[p] <= 1'b0;
      end else if (load) begin
        operand_used_q[p] <= port[p].valid;
        operand_vreg_q[p] <= port[p].vreg;
        operand_invalid_q[p] <= port_read[p].invalid;
      end else if (follow) begin
        operand_invalid_q[p] <= held_write.invalid;
      end
    end

    always_ff @(posedge clk) begin
      if (load) begin
        operand_data_q[p] <= port_read[p].data;
      end else if (follow) begin
        operand_data_q[p] <= held_write.data;
      end
    end
  end

  // Result registers, E4 to W. Each is loaded from the stage before it when
  // the bundle moves and from its own stage when it holds, with the result
  // computed in the stage or arriving late for that bundle. A stage that moves
  // on while the one before it holds takes a bubble.
  result_bits_t result_ready_q;
  result_bits_t result_invalid_q;
  result_data_t result_data_q;
  result_bits_t carried_ready;
  result_bits_t carried_invalid;
  result_data_t carried_data;

  always_comb begin
    for (int s = FIRST_RESULT; s <= LAST_RESULT; s++) begin
      for (int m = 0; m < NUM_VSLOTS; m++) begin
        carried_ready[s][m] = result_ready_q[s][m];
        carried_invalid[s][m] = result_invalid_q[s][m];
        carried_data[s][m] = result_data_q[s][m];
        if (s == int'(ST_E4) && load_slot(m) && load_result_e4[m%NUM_LS].valid) begin
          carried_ready[s][m] = 1'b1;
          carried_invalid[s][m] = load_result_e4[m%NUM_LS].invalid;
          carried_data[s][m] = load_result_e4[m%NUM_LS].data;
        end
        if (s == int'(ST_E7) && !load_slot(m) && pipe_result_e7[m%NUM_VPIPES].valid) begin
          carried_ready[s][m] = 1'b1;
          carried_invalid[s][m] = pipe_result_e7[m%NUM_VPIPES].invalid;
          carried_data[s][m] = pipe_result_e7[m%NUM_VPIPES].data;
        end
        if (late_result.valid && late_result.stage[s] && late_result.vslot[m]) begin
          carried_ready[s][m] = 1'b1;
          carried_invalid[s][m] = late_result.invalid;
          carried_data[s][m] = late_result.data;
        end
      end
    end
  end

  for (genvar s = FIRST_RESULT; s <= LAST_RESULT; s++) begin : g_result_stage
    for (genvar m = 0; m < NUM_VSLOTS; m++) begin : g_result_slot
      // Pipe parts have no result in E4, where only a load part computes one
      if (s == FIRST_RESULT && !load_slot(m)) begin : g_none
        assign result_ready_q[s][m] = 1'b0;
        assign result_invalid_q[s][m] = 1'b0;
        assign result_data_q[s][m] = '0;
      end else begin : g_register
        logic  ready_next;
        logic  invalid_next;
        vreg_t data_next;

        logic  ready_in;
        logic  invalid_in;
        vreg_t data_in;

        if (s == FIRST_RESULT) begin : g_first
          assign ready_in = 1'b0;
          assign invalid_in = 1'b0;
          assign data_in = carried_data[s][m];
        end else begin : g_later
          assign ready_in = carried_ready[s-1][m] & ~issue_pipe.kill[s-1] & ~issue_pipe.hold[s-1];
          assign invalid_in = carried_invalid[s-1][m];
          assign data_in = carried_data[s-1][m];
        end

        always_comb begin
          if (issue_pipe.hold[s]) begin
            ready_next = carried_ready[s][m] & ~issue_pipe.kill[s];
            invalid_next = carried_invalid[s][m];
            data_next = carried_data[s][m];
          end else begin
            ready_next = ready_in;
            invalid_next = invalid_in;
            data_next = data_in;
          end
        end

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            result_ready_q[s][m] <= 1'b0;
            result_invalid_q[s][m] <= 1'b0;
          end else begin
            result_ready_q[s][m] <= ready_next;
            result_invalid_q[s][m] <= invalid_next;
          end
        end

        always_ff @(posedge clk) begin
          if (ready_next) begin
            result_data_q[s][m] <= data_next;
          end
        end
      end
    end
  end

  // Write register, loaded when the W bundle leaves. A register written from
  // two slots keeps only the later slot, so every reader finds one entry.
  logic [NUM_VSLOTS-1:0] write_enable;

  always_comb begin
    for (int m = 0; m < NUM_VSLOTS; m++) begin
      write_enable[m] = issue_pipe.valid[ST_W] && !issue_pipe.hold[ST_W] &&
                        commit_issue_ctrl.write_mask[core_slot(m)] && write_w[m].valid;
    end
    for (int m = 0; m < NUM_VSLOTS; m++) begin
      for (int n = m + 1; n < NUM_VSLOTS; n++) begin
        if (write_enable[n] && write_w[n].vreg == write_w[m].vreg) begin
          write_enable[m] = 1'b0;
        end
      end
    end
  end

  for (genvar m = 0; m < NUM_VSLOTS; m++) begin : g_write
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_valid_q[m] <= 1'b0;
        write_vreg_q[m] <= '0;
        write_invalid_q[m] <= 1'b0;
      end else begin
        write_valid_q[m] <= write_enable[m];
        if (write_enable[m]) begin
          write_vreg_q[m] <= write_w[m].vreg;
          write_invalid_q[m] <= carried_invalid[ST_W][m];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (write_enable[m]) begin
        write_data_q[m] <= carried_data[ST_W][m];
      end
    end

    assign write_q[m].valid = write_valid_q[m];
    assign write_q[m].vreg = write_vreg_q[m];
    assign write_q[m].invalid = write_invalid_q[m];
    assign write_q[m].data = write_data_q[m];
  end

  assign write_wr = write_q;

  // File merged with the write register, for the shadow copy and the testbench
  vreg_t [NUM_VREGS-1:0] merged_data;
  logic  [NUM_VREGS-1:0] written;
  vpu_value_t [NUM_VREGS-1:0] written_value;

  always_comb begin
    for (int r = 0; r < NUM_VREGS; r++) begin
      logic [NUM_VSLOTS-1:0] match;
      match = write_match(write_q, VREG_W'(r));
      written[r] = match != '0;
      written_value[r] = write_value(write_q, match);
      merged_data[r] = written[r] ? written_value[r].data : file_data[r];
    end
  end

  assign vpu_commit_regs = merged_data;

  // File and v0 copy. A restore wins over the write register and clears every
  // invalid bit. In the copy cycle the shadow is not yet loaded, so a restore
  // then reads the merged view, which holds the same values.
  vreg_t [NUM_VREGS-1:0] file_next;
  logic  [NUM_VREGS-1:0] file_load;
  logic  [NUM_VREGS-1:0] file_invalid_next;

  always_comb begin
    for (int r = 0; r < NUM_VREGS; r++) begin
      if (commit_issue_ctrl.restore) begin
        file_next[r] = commit_vpu.copy ? merged_data[r] : shadow_data[r];
        file_load[r] = 1'b1;
        file_invalid_next[r] = 1'b0;
      end else begin
        file_next[r] = written_value[r].data;
        file_load[r] = written[r];
        file_invalid_next[r] = written[r] ? written_value[r].invalid : file_invalid[r];
      end
    end
  end

  for (genvar r = 0; r < NUM_VREGS; r++) begin : g_file
    always_ff @(posedge clk) begin
      if (file_load[r]) begin
        file_data[r] <= file_next[r];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (file_load[0]) begin
      v0_data <= file_next[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      file_invalid <= '0;
      v0_invalid <= 1'b0;
    end else begin
      file_invalid <= file_invalid_next;
      v0_invalid <= file_invalid_next[0];
    end
  end

  // Shadow copy
  always_ff @(posedge clk) begin
    if (commit_vpu.copy) begin
      shadow_data <= merged_data;
    end
  end

  // Bypass. A zero select takes the operand flop, any other picks one result
  // register or write register entry in a single AND-OR level.
  function automatic vpu_operand_t bypass(stage_e read_stage, vpu_select_t select,
                                          logic flop_invalid, vreg_t flop_data, result_bits_t ready,
                                          result_bits_t invalid, result_data_t data,
                                          vpu_write_t [NUM_VSLOTS-1:0] writes);
    vpu_operand_t operand;
    operand = '0;
    if (select.stage == '0) begin
      operand.ready = 1'b1;
      operand.invalid = flop_invalid;
      operand.data = flop_data;
    end else begin
      for (int m = 0; m < NUM_VSLOTS; m++) begin
        if (select.slot[core_slot(m)]) begin
          for (int s = FIRST_RESULT; s <= LAST_RESULT; s++) begin
            if (source_listed(read_stage, s, m) && select.stage[s]) begin
              operand.ready = operand.ready | ready[s][m];
              operand.invalid = operand.invalid | invalid[s][m];
              operand.data = operand.data | data[s][m];
            end
          end
          if (select.stage[SOURCE_WR]) begin
            operand.ready = 1'b1;
            operand.invalid = operand.invalid | writes[m].invalid;
            operand.data = operand.data | writes[m].data;
          end
        end
      end
    end
    return operand;
  endfunction

  always_comb begin
    for (int p = 0; p < NUM_VPORTS; p++) begin
      port_operand[p] = bypass(
        port_read_stage(
          p
        ),
        port_select[p],
        operand_invalid_q[p],
        operand_data_q[p],
        result_ready_q,
        result_invalid_q,
        result_data_q,
        write_q
      );
    end
    for (int v = 0; v < NUM_VPIPES; v++) begin
      pipe_mask_e4[v] = bypass(
        ST_E4,
        pipe_mask_select_e4[v],
        v0_invalid,
        v0_data,
        result_ready_q,
        result_invalid_q,
        result_data_q,
        write_q
      );
    end
    for (int l = 0; l < NUM_LS; l++) begin
      access_mask_e1[l] = bypass(
        ST_E1,
        access_mask_select_e1[l],
        v0_invalid,
        v0_data,
        result_ready_q,
        result_invalid_q,
        result_data_q,
        write_q
      );
    end
  end

endmodule
