// Alias table against a program-order model: random bundles of protected
// loads and checking stores flow from E3 to W, with commit points and
// rollbacks. While a commit point is between E4 and W, a checking store names
// only entries that its own region wrote before it (or in its bundle), the
// case the specification defines; otherwise it may name any entry.
module lod_lsu_alias_tb;
  import lod_pkg::*;
  import lod_lsu_pkg::*;

  localparam int unsigned STAGES = LSU_FLIGHT_STAGES;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned INDICES = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  alias_load_t [NUM_LS-1:0]                e3_load;
  logic [NUM_LS-1:0]                       e3_check;
  logic [NUM_LS-1:0][ALIAS_ENTRIES-1:0]    e3_check_mask;
  logic [NUM_LS-1:0][LSU_DWORD_W-1:0]      e3_dword;
  logic [NUM_LS-1:0][7:0]                  e3_mask;
  logic [NUM_LS-1:0]                       e3_alias_fault;
  alias_load_t [STAGES-1:0][NUM_LS-1:0]    flight;
  logic                                    w_leave;
  logic [REGION_W-1:0]                     w_region;
  logic                                    commit;
  logic [REGION_W-1:0]                     commit_region;
  logic                                    clear;

  lod_lsu_alias u_alias (
    .clk            (clk),
    .rst_n          (rst_n),
    .e3_load        (e3_load),
    .e3_check       (e3_check),
    .e3_check_mask  (e3_check_mask),
    .e3_dword       (e3_dword),
    .e3_mask        (e3_mask),
    .e3_alias_fault (e3_alias_fault),
    .flight         (flight),
    .w_leave        (w_leave),
    .w_region       (w_region),
    .commit         (commit),
    .commit_region  (commit_region),
    .clear          (clear)
  );

  always #5 clk = ~clk;

  // Stages E4 to W of the bench's own pipeline
  logic [STAGES-1:0]               stage_valid;
  logic [STAGES-1:0]               stage_commit;
  logic [STAGES-1:0][REGION_W-1:0] stage_region;

  // Program-order model of the current region's entries
  logic [INDICES-1:0]                  model_valid;
  logic [INDICES-1:0][LSU_DWORD_W-1:0] model_dword;
  logic [INDICES-1:0][7:0]             model_mask;
  logic [REGION_W-1:0]                 region;
  int                                  errors;
  int                                  faults_seen;
  int                                  stores_checked;

  function automatic logic [LSU_DWORD_W-1:0] pick_dword();
    return LSU_DWORD_W'(32'h1000_0000 + $urandom_range(0, 3));
  endfunction

  function automatic logic [7:0] pick_mask();
    case ($urandom_range(0, 3))
      0: return 8'h01 << $urandom_range(0, 7);
      1: return 8'h03 << (2 * $urandom_range(0, 3));
      2: return 8'h0f << (4 * $urandom_range(0, 1));
      default: return 8'hff;
    endcase
  endfunction

  initial begin
    e3_load = '0;
    e3_check = '0;
    e3_check_mask = '0;
    e3_dword = '0;
    e3_mask = '0;
    flight = '0;
    w_leave = 1'b0;
    w_region = '0;
    commit = 1'b0;
    commit_region = '0;
    clear = 1'b0;
    stage_valid = '0;
    stage_commit = '0;
    stage_region = '0;
    model_valid = '0;
    region = '0;
    errors = 0;
    faults_seen = 0;
    stores_checked = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      logic bundle_valid;
      logic bundle_commit;
      logic rollback;
      logic [NUM_LS-1:0] expected;

      // A rollback now and then flushes everything after the last commit
      rollback = $urandom_range(0, 99) == 0;

      // New bundle in E3: each pipe a protected load, a checking store or nothing
      @(negedge clk);
      bundle_valid = !rollback && $urandom_range(0, 3) != 0;
      bundle_commit = bundle_valid && $urandom_range(0, 5) == 0;
      e3_load = '0;
      e3_check = '0;
      e3_check_mask = '0;
      for (int p = 0; p < NUM_LS; p++) begin
        e3_dword[p] = pick_dword();
        e3_mask[p] = pick_mask();
        if (bundle_valid) begin
          case ($urandom_range(0, 2))
            0: begin
              e3_load[p].protect = 1'b1;
              e3_load[p].index = ALIAS_INDEX_W'($urandom_range(0, INDICES - 1));
              e3_load[p].dword = e3_dword[p];
              e3_load[p].mask = e3_mask[p];
            end
            1: e3_check[p] = 1'b1;
            default: begin
            end
          endcase
        end
      end

      // Model: the bundle's loads first (LS1 last), then its stores
      expected = '0;
      if (bundle_valid) begin
        logic [INDICES-1:0]                  valid_now;
        logic [INDICES-1:0][LSU_DWORD_W-1:0] dword_now;
        logic [INDICES-1:0][7:0]             mask_now;
        valid_now = model_valid;
        dword_now = model_dword;
        mask_now = model_mask;
        for (int p = 0; p < NUM_LS; p++) begin
          if (e3_load[p].protect) begin
            valid_now[e3_load[p].index] = 1'b1;
            dword_now[e3_load[p].index] = e3_load[p].dword;
            mask_now[e3_load[p].index] = e3_load[p].mask;
          end
        end
        for (int p = 0; p < NUM_LS; p++) begin
          if (e3_check[p]) begin
            for (int k = 0; k < INDICES; k++) begin
              if ((valid_now[k] || !(|(stage_valid & stage_commit)))
                  && $urandom_range(0, 1) == 1) begin
                e3_check_mask[p][k] = 1'b1;
                if (valid_now[k] && dword_now[k] == e3_dword[p]
                    && |(mask_now[k] & e3_mask[p])) begin
                  expected[p] = 1'b1;
                end
              end
            end
          end
        end
        model_valid = valid_now;
        model_dword = dword_now;
        model_mask = mask_now;
        if (bundle_commit) begin
          model_valid = '0;
        end
      end

      // Leaving W: the table write, and the commit of a commit point
      w_leave = stage_valid[STAGES-1];
      w_region = stage_region[STAGES-1];
      commit = stage_valid[STAGES-1] && stage_commit[STAGES-1] && !rollback;
      commit_region = stage_region[STAGES-1];
      clear = rollback;
      if (rollback) begin
        // Older bundles have left W, so the model keeps what was committed:
        // nothing of the current region
        model_valid = '0;
      end

      #1;
      for (int p = 0; p < NUM_LS; p++) begin
        if (e3_check[p]) begin
          stores_checked++;
          faults_seen += int'(e3_alias_fault[p]);
          if (e3_alias_fault[p] != expected[p]) begin
            errors++;
            if (errors < 10) begin
              $display("ERROR cycle %0d pipe %0d: alias fault %0d, expected %0d (mask %h)",
                       cycle, p, e3_alias_fault[p], expected[p], e3_check_mask[p]);
            end
          end
        end else if (e3_alias_fault[p]) begin
          errors++;
          $display("ERROR cycle %0d pipe %0d: alias fault without a check", cycle, p);
        end
      end

      // Advance the bench pipeline at the clock edge
      @(posedge clk);
      #1;
      if (rollback) begin
        stage_valid = '0;
        flight = '0;
      end else begin
        for (int s = STAGES - 1; s > 0; s--) begin
          stage_valid[s] = stage_valid[s-1];
          stage_commit[s] = stage_commit[s-1];
          stage_region[s] = stage_region[s-1];
          flight[s] = flight[s-1];
        end
        stage_valid[0] = bundle_valid;
        stage_commit[0] = bundle_commit;
        stage_region[0] = region;
        flight[0] = e3_load;
      end
      if (bundle_commit || rollback) begin
        region = region + 1'b1;
      end
    end

    $display("alias bench: %0d checking stores, %0d alias faults, %0d errors",
             stores_checked, faults_seen, errors);
    if (errors == 0 && faults_seen > 0 && faults_seen < stores_checked) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
