// Bypass of every operand position in its read stage
//
// A zero select takes the operand flop. Otherwise the one-hot select picks a
// result register of E3 to W or a write register entry, and only the stage
// and slot pairs where the position can find a ready result are wired.
module lod_issue_bypass
  import lod_pkg::*;
  import lod_issue_pkg::*;
(
  input  slot_selects_t                                 select,
  input  slot_values_t                                  operand_q,
  /* verilator lint_off UNUSEDSIGNAL */
  // Pending, fault and flag fields are not forwarded
  input  result_array_t                                 stage_result,
  input  reg_write_t    [NUM_SLOTS-1:0]                 register_write_wr,
  /* verilator lint_on UNUSEDSIGNAL */
  output bypass_t       [NUM_SLOTS-1:0][NUM_OPERANDS-1:0] operand
);

  always_comb begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      for (int j = 0; j < NUM_OPERANDS; j++) begin
        bypass_t source;
        source = '0;
        for (int s = int'(ST_E3); s < NUM_SOURCES; s++) begin
          for (int m = 0; m < NUM_SLOTS; m++) begin
            if (source_listed(k, j, s, m) && select[k][j].stage[s] && select[k][j].slot[m]) begin
              if (s == SRC_WR) begin
                source.data = source.data | register_write_wr[m].data;
                source.invalid = source.invalid | register_write_wr[m].data_invalid;
                source.ready = 1'b1;
              end else begin
                source.data = source.data | stage_result[s][m].data;
                source.invalid = source.invalid | stage_result[s][m].invalid;
                source.ready = source.ready | stage_result[s][m].ready;
              end
            end
          end
        end

        if (select[k][j].stage == '0) begin
          operand[k][j].data = operand_q[k][j].data;
          operand[k][j].invalid = operand_q[k][j].invalid;
          operand[k][j].ready = 1'b1;
        end else begin
          operand[k][j] = source;
        end
      end
    end
  end

endmodule
