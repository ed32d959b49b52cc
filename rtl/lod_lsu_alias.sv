// Alias table of protected loads. A protected load is written into its entry
// when its bundle leaves W, so loads of killed bundles never reach the table.
// A checking store in E3 compares against the entries its check mask names,
// taking for each entry the youngest protected load that is older than the
// store or in its bundle: first its own bundle in E3, then the loads in flight
// from E4 to W, and the table only when none of those protects that entry.
module lod_lsu_alias
  import lod_pkg::*;
  import lod_lsu_pkg::*;
(
  input  logic                                               clk,
  input  logic                                               rst_n,

  // Accesses of the bundle in E3
  input  alias_load_t [NUM_LS-1:0]                           e3_load,
  input  logic [NUM_LS-1:0]                                  e3_check,
  input  logic [NUM_LS-1:0][ALIAS_ENTRIES-1:0]               e3_check_mask,
  input  logic [NUM_LS-1:0][LSU_DWORD_W-1:0]                 e3_dword,
  input  logic [NUM_LS-1:0][7:0]                             e3_mask,
  output logic [NUM_LS-1:0]                                  e3_alias_fault,

  // Protected loads from E4 (index 0) to W
  input  alias_load_t [LSU_FLIGHT_STAGES-1:0][NUM_LS-1:0]    flight,

  // Table write when the W bundle leaves, and clears
  input  logic                                               w_leave,
  input  logic [REGION_W-1:0]                                w_region,
  input  logic                                               commit,
  input  logic [REGION_W-1:0]                                commit_region,
  input  logic                                               clear
);

  localparam int unsigned LAST = LSU_FLIGHT_STAGES - 1;

  logic [ALIAS_ENTRIES-1:0]                   valid_q;
  logic [ALIAS_ENTRIES-1:0][REGION_W-1:0]     region_q;
  logic [ALIAS_ENTRIES-1:0][LSU_DWORD_W-1:0]  dword_q;
  logic [ALIAS_ENTRIES-1:0][7:0]              mask_q;

  // Table update: clears first, then the loads of the bundle leaving W, LS1 last
  logic write_allowed;

  assign write_allowed = w_leave && !clear && !(commit && commit_region == w_region);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      for (int i = 0; i < ALIAS_ENTRIES; i++) begin
        if (clear || (commit && region_q[i] == commit_region)) begin
          valid_q[i] <= 1'b0;
        end
      end
      for (int p = 0; p < NUM_LS; p++) begin
        if (write_allowed && flight[LAST][p].protect) begin
          valid_q[flight[LAST][p].index] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_LS; p++) begin
      if (write_allowed && flight[LAST][p].protect) begin
        region_q[flight[LAST][p].index] <= w_region;
        dword_q[flight[LAST][p].index] <= flight[LAST][p].dword;
        mask_q[flight[LAST][p].index] <= flight[LAST][p].mask;
      end
    end
  end

  // Checks of the stores in E3
  function automatic logic overlaps(logic [LSU_DWORD_W-1:0] dword_a, logic [7:0] mask_a,
                                    logic [LSU_DWORD_W-1:0] dword_b, logic [7:0] mask_b);
    return dword_a == dword_b && |(mask_a & mask_b);
  endfunction

  always_comb begin
    for (int q = 0; q < NUM_LS; q++) begin
      logic [ALIAS_ENTRIES-1:0] hit;
      for (int k = 0; k < ALIAS_ENTRIES; k++) begin
        logic found;
        found = 1'b0;
        hit[k] = 1'b0;
        for (int p = NUM_LS - 1; p >= 0; p--) begin
          if (!found && e3_load[p].protect && e3_load[p].index == ALIAS_INDEX_W'(k)) begin
            found = 1'b1;
            hit[k] = overlaps(e3_load[p].dword, e3_load[p].mask, e3_dword[q], e3_mask[q]);
          end
        end
        for (int s = 0; s < LSU_FLIGHT_STAGES; s++) begin
          for (int p = NUM_LS - 1; p >= 0; p--) begin
            if (!found && flight[s][p].protect && flight[s][p].index == ALIAS_INDEX_W'(k)) begin
              found = 1'b1;
              hit[k] = overlaps(flight[s][p].dword, flight[s][p].mask, e3_dword[q], e3_mask[q]);
            end
          end
        end
        if (!found) begin
          hit[k] = valid_q[k] && overlaps(dword_q[k], mask_q[k], e3_dword[q], e3_mask[q]);
        end
      end
      e3_alias_fault[q] = e3_check[q] && |(hit & e3_check_mask[q]);
    end
  end

endmodule
