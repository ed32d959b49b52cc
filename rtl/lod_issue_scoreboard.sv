// Producer search for the bundle in IS
//
// For every source operand we look for its producer, first inside the bundle
// (only where the same-bundle rules let a result through), then in the
// youngest older bundle that writes the register. A producer found gives a
// one-hot stage and slot select that travels with the consumer; without one
// the select is zero and the operand reads the register file late.
module lod_issue_scoreboard
  import lod_pkg::*;
  import lod_issue_pkg::*;
(
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the micro-ops are read in IS
  input  bundle_t                        is_bundle,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic    [NUM_STAGES-1:0]       stage_valid,
  input  bundle_t [NUM_STAGES-1:0]       stage_bundle,
  output slot_selects_t                  select_is
);

  /* verilator lint_off UNUSEDSIGNAL */
  // Same-bundle forwarding: loads feed compute and store data, ALUs feed store data
  function automatic logic same_bundle_path(input int unsigned consumer, input int unsigned opnd,
                                            input int unsigned producer, input uop_t producer_uop);
    logic consumer_ls;
    consumer_ls = consumer <= int'(SLOT_LS1);
    if (producer <= int'(SLOT_LS1)) begin
      return producer != consumer && producer_uop.unit == UNIT_LSU &&
             (!consumer_ls || opnd == OPND_B);
    end
    if (producer == int'(SLOT_ALU0) || producer == int'(SLOT_ALU1)) begin
      return consumer_ls && opnd == OPND_B;
    end
    return 1'b0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic produces(input uop_t uop, input logic [REG_W-1:0] register,
                                    input reg_type_e register_type);
    return writes_register(uop) && uop.rd == register && uop.rd_type == register_type;
  endfunction

  always_comb begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      for (int j = 0; j < NUM_OPERANDS; j++) begin
        logic [REG_W-1:0] register;
        reg_type_e        register_type;
        logic             found;
        select_t          select;

        register = operand_register(is_bundle.slot[k], j);
        register_type = operand_type(is_bundle.slot[k], j);
        found = 1'b0;
        select = '0;

        // Inside the bundle
        for (int m = 0; m < NUM_SLOTS; m++) begin
          if (same_bundle_path(
              k, j, m, is_bundle.slot[m]
            ) && produces(
              is_bundle.slot[m], register, register_type
            )) begin
            found = 1'b1;
            select.stage = NUM_SOURCES'(1);
            select.slot[m] = 1'b1;
          end
        end

        // Youngest older bundle in flight
        for (int s = 1; s < NUM_STAGES; s++) begin
          logic [NUM_SLOTS-1:0] hit;
          for (int m = 0; m < NUM_SLOTS; m++) begin
            hit[m] = stage_valid[s] && produces(stage_bundle[s].slot[m], register, register_type);
          end
          if (!found && hit != '0) begin
            found = 1'b1;
            select.stage = NUM_SOURCES'(1) << s;
            select.slot = hit;
          end
        end

        select_is[k][j] = operand_used(is_bundle.slot[k], k, j) ? select : '0;
      end
    end
  end

endmodule
