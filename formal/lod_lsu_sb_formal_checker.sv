// Simulation twins of the store buffer proof
module lod_lsu_sb_formal_checker
  import lod_pkg::*;
#(
  // Address fields of an entry, with the region in the low bits
  localparam int unsigned ENTRY_ADDR_W = (PADDR_W - 3) + 11 + 8 + 1 + 2 + REGION_W
) (
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic [NUM_LS-1:0]                  alloc_valid_e3,
  input  logic [NUM_LS-1:0][SB_INDEX_W-1:0]  alloc_index_e3,
  input  logic [REGION_W-1:0]                alloc_region_e3,
  input  logic [SB_INDEX_W:0]                free_count,
  input  logic                               commit,
  input  logic [REGION_W-1:0]                commit_region,
  input  logic                               cut_tail,
  input  logic [SB_INDEX_W-1:0]              cut_index,
  input  logic                               head_ready,
  input  logic                               head_pop,
  input  logic [SB_ENTRIES-1:0]              valid,
  input  logic [SB_ENTRIES-1:0]              committed,
  input  logic [SB_ENTRIES-1:0]              committed_next,
  input  logic [SB_INDEX_W-1:0]              head,
  input  logic [SB_INDEX_W-1:0]              tail,
  input  logic [SB_INDEX_W:0]                count,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [SB_ENTRIES-1:0][ENTRY_ADDR_W-1:0] addr
  /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned SEQ_W = 32;

  logic [SB_ENTRIES-1:0][REGION_W-1:0] region;
  always_comb begin
    for (int i = 0; i < SB_ENTRIES; i++) begin
      region[i] = addr[i][REGION_W-1:0];
    end
  end

  logic [SB_ENTRIES-1:0]               valid_age;
  logic [SB_ENTRIES-1:0]               committed_age;
  logic [SB_ENTRIES-1:0]               committed_next_age;
  logic [SB_ENTRIES-1:0][REGION_W-1:0] region_age;
  logic [SB_INDEX_W:0]                 cut_offset;
  logic                                shape_ok;
  logic                                region_ok;
  logic                                any_gated;
  logic [REGION_W-1:0]                 oldest_gated_region;
  logic [(1<<REGION_W)-1:0]            region_gated;

  assign valid_age = SB_ENTRIES'({valid, valid} >> head);
  assign committed_age = SB_ENTRIES'({committed, committed} >> head);
  assign committed_next_age = SB_ENTRIES'({committed_next, committed_next} >> head);
  assign region_age = (SB_ENTRIES*REGION_W)'({region, region} >> (REGION_W * head));
  assign cut_offset = (SB_INDEX_W+1)'(SB_INDEX_W'(cut_index - head));

  always_comb begin
    shape_ok = 1'b1;
    region_ok = 1'b1;
    any_gated = 1'b0;
    oldest_gated_region = '0;
    region_gated = '0;
    for (int k = SB_ENTRIES - 1; k >= 0; k--) begin
      if (valid_age[k] && !committed_age[k]) begin
        oldest_gated_region = region_age[k];
        any_gated = 1'b1;
        region_gated[region_age[k]] = 1'b1;
      end
      if (valid_age[k] != ((SB_INDEX_W+1)'(k) < count)) begin
        shape_ok = 1'b0;
      end
    end
    for (int k = 1; k < SB_ENTRIES; k++) begin
      if (valid_age[k] && !committed_age[k] && !committed_age[k-1]
          && REGION_W'(region_age[k] - oldest_gated_region) < REGION_W'(region_age[k-1] - oldest_gated_region)) begin
        region_ok = 1'b0;
      end
      if (valid_age[k] && !committed_age[k]
          && REGION_W'(region_age[k] - oldest_gated_region) >= REGION_W'(NUM_STAGES)) begin
        region_ok = 1'b0;
      end
    end
  end

  // LSU and commit side
  sb_alloc_fits: assert property (@(posedge clk) disable iff (!rst_n)
    (SB_INDEX_W+1)'(alloc_valid_e3[0]) + (SB_INDEX_W+1)'(alloc_valid_e3[1]) <= free_count);
  sb_gated_span: assert property (@(posedge clk) disable iff (!rst_n)
    |alloc_valid_e3 && any_gated |-> REGION_W'(alloc_region_e3 - oldest_gated_region) < REGION_W'(NUM_STAGES)
      && REGION_W'(alloc_region_e3 - oldest_gated_region)
         >= REGION_W'(region[SB_INDEX_W'(tail - 1'b1)] - oldest_gated_region));
  sb_commit_oldest: assert property (@(posedge clk) disable iff (!rst_n)
    commit && any_gated |-> commit_region == oldest_gated_region || !region_gated[commit_region]);
  sb_cut_gated_only: assert property (@(posedge clk) disable iff (!rst_n)
    cut_tail |-> cut_offset <= count && ((committed_next_age & valid_age) >> cut_offset) == '0);

  // Queue state
  sb_shape: assert property (@(posedge clk) disable iff (!rst_n)
    shape_ok && tail == head + SB_INDEX_W'(count));
  sb_region_order: assert property (@(posedge clk) disable iff (!rst_n) region_ok);
  sb_ready_committed: assert property (@(posedge clk) disable iff (!rst_n)
    head_ready |-> valid[head] && committed[head]);

  // Allocation numbers give the drain order
  logic [SEQ_W-1:0]                  next_seq_q;
  logic [SB_ENTRIES-1:0][SEQ_W-1:0]  seq_q;
  logic [SEQ_W-1:0]                  last_pop_seq_q;
  logic                              popped_any_q;
  logic                              pop;

  assign pop = head_pop && valid[head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq_q <= '0;
      popped_any_q <= 1'b0;
    end else begin
      next_seq_q <= next_seq_q + SEQ_W'(alloc_valid_e3[0]) + SEQ_W'(alloc_valid_e3[1]);
      popped_any_q <= popped_any_q || pop;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid_e3[0]) seq_q[alloc_index_e3[0]] <= next_seq_q;
    if (alloc_valid_e3[1]) seq_q[alloc_index_e3[1]] <= next_seq_q + SEQ_W'(alloc_valid_e3[0]);
    if (pop) last_pop_seq_q <= seq_q[head];
  end

  sb_drain_order: assert property (@(posedge clk) disable iff (!rst_n)
    pop && popped_any_q |-> seq_q[head] > last_pop_seq_q);

  for (genvar i = 0; i < SB_ENTRIES; i++) begin : g_entry
    logic allocated;
    assign allocated = (alloc_valid_e3[0] && alloc_index_e3[0] == SB_INDEX_W'(i))
                    || (alloc_valid_e3[1] && alloc_index_e3[1] == SB_INDEX_W'(i));

    sb_committed_kept: assert property (@(posedge clk) disable iff (!rst_n)
      valid[i] && committed[i] && !(pop && head == SB_INDEX_W'(i)) && !allocated
      |=> valid[i] && committed[i] && $stable(seq_q[i]));
    sb_commit_region: assert property (@(posedge clk) disable iff (!rst_n)
      valid[i] && !committed[i] && !allocated ##1 valid[i]
      |-> committed[i] == $past(commit && region[i] == commit_region));
  end

endmodule

bind lod_lsu_sb lod_lsu_sb_formal_checker u_sb_formal_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .alloc_valid_e3  (alloc_valid_e3),
  .alloc_index_e3  (alloc_index_e3),
  .alloc_region_e3 (alloc_region_e3),
  .free_count      (free_count),
  .commit          (commit),
  .commit_region   (commit_region),
  .cut_tail        (cut_tail),
  .cut_index       (cut_index),
  .head_ready      (head_ready),
  .head_pop        (head_pop),
  .valid           (valid_q),
  .committed       (committed_q),
  .committed_next  (committed_next),
  .head            (head_q),
  .tail            (tail_q),
  .count           (count_q),
  .addr            (addr_q)
);
