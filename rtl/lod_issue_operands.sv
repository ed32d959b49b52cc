// Operand selects and read-stage operand flops
//
// Each operand's select moves down the pipe with its consumer and, every
// cycle, with its producer. The value read in the stage before the read stage
// is loaded into the operand's flop in the read stage; while that stage holds,
// the flop follows every write register entry that writes its register, so
// it always equals the file once the select has gone to zero.
module lod_issue_operands
  import lod_pkg::*;
  import lod_issue_pkg::*;
(
  input  logic                                    clk,
  input  logic                                    rst_n,
  input  logic          [NUM_STAGES-1:0]          stage_hold,
  /* verilator lint_off UNUSEDSIGNAL */
  // Register numbers and the CSR immediate are read here
  input  bundle_t       [NUM_STAGES-1:0]          stage_bundle,
  /* verilator lint_on UNUSEDSIGNAL */
  input  slot_selects_t                           select_is,
  input  slot_values_t                            port_value,
  input  reg_write_t    [NUM_SLOTS-1:0]           register_write_wr,
  output slot_selects_t [NUM_STAGES-1:0]          stage_select,
  output slot_values_t                            operand_q
);

  slot_selects_t [NUM_STAGES-1:1] select_q;
  slot_selects_t [NUM_STAGES-1:0] select_moved;
  logic          [NUM_SOURCES-1:0] source_hold;

  // The write register never holds
  assign source_hold = {1'b0, stage_hold};

  always_comb begin
    stage_select[ST_IS] = select_is;
    for (int s = 1; s < NUM_STAGES; s++) begin
      stage_select[s] = select_q[s];
    end
  end

  // A select bit moves on when its producer's stage is not held
  always_comb begin
    for (int s = 0; s < NUM_STAGES; s++) begin
      for (int k = 0; k < NUM_SLOTS; k++) begin
        for (int j = 0; j < NUM_OPERANDS; j++) begin
          select_t select;
          select = stage_select[s][k][j];
          select_moved[s][k][j].slot = select.slot;
          select_moved[s][k][j].stage = (select.stage & source_hold) |
                                        ((select.stage & ~source_hold) << 1);
          if (select_moved[s][k][j].stage == '0) begin
            select_moved[s][k][j].slot = '0;
          end
        end
      end
    end
  end

  // Selects are kept up to the read stage only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= '0;
    end else begin
      for (int s = 1; s < NUM_STAGES; s++) begin
        for (int k = 0; k < NUM_SLOTS; k++) begin
          for (int j = 0; j < NUM_OPERANDS; j++) begin
            if (s > int'(read_stage(k, j))) begin
              select_q[s][k][j] <= '0;
            end else if (!stage_hold[s]) begin
              select_q[s][k][j] <= select_moved[s-1][k][j];
            end else begin
              select_q[s][k][j] <= select_moved[s][k][j];
            end
          end
        end
      end
    end
  end

  // Value loaded into the read stage, from the stage in front of it
  slot_values_t operand_load;
  slot_values_t operand_held;
  logic [NUM_SLOTS-1:0][NUM_OPERANDS-1:0] operand_written;

  always_comb begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      for (int j = 0; j < NUM_OPERANDS; j++) begin
        int unsigned          port_stage;
        int unsigned          stage;
        uop_t                 port_uop;
        uop_t                 uop;
        logic [NUM_SLOTS-1:0] match;

        stage = int'(read_stage(k, j));
        port_stage = stage - 1;
        port_uop = stage_bundle[port_stage].slot[k];
        uop = stage_bundle[stage].slot[k];

        operand_load[k][j] = port_value[k][j];
        if (system_immediate(port_uop, k, j)) begin
          operand_load[k][j].data = XLEN'(port_uop.rs1);
          operand_load[k][j].invalid = 1'b0;
        end

        match = write_match(register_write_wr, operand_register(uop, j), operand_type(uop, j));
        operand_written[k][j] = operand_used(uop, k, j) && match != '0;
        operand_held[k][j] = write_value(register_write_wr, match);
      end
    end
  end

  // Operand flops of the read stages
  for (genvar k = 0; k < NUM_SLOTS; k++) begin : g_slot
    for (genvar j = 0; j < NUM_OPERANDS; j++) begin : g_operand
      localparam int unsigned STAGE = int'(read_stage(k, j));
      if (j != OPND_C || fp_slot(k)) begin : g_flop
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            operand_q[k][j] <= '0;
          end else if (!stage_hold[STAGE]) begin
            operand_q[k][j] <= operand_load[k][j];
          end else if (operand_written[k][j]) begin
            operand_q[k][j] <= operand_held[k][j];
          end
        end
      end else begin : g_none
        assign operand_q[k][j] = '0;
      end
    end
  end

endmodule
