// Formal harness of the store buffer; the LSU's side of the contract is assumed
module lod_lsu_sb_formal
  import lod_pkg::*;
#(
  localparam int unsigned DWORD_W = PADDR_W - 3,
  localparam int unsigned VINDEX_W = 11,
  localparam int unsigned SEQ_W = 8
) (
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic [NUM_LS-1:0]                 alloc_valid_e3,
  input  logic [NUM_LS-1:0][1:0]            alloc_dword_low_e3,
  input  logic [NUM_LS-1:0][7:0]            alloc_mask_e3,
  input  logic [NUM_LS-1:0]                 alloc_device_e3,
  input  logic [REGION_W-1:0]               alloc_region_e3,
  input  logic [NUM_LS-1:0]                 data_valid_e5,
  input  logic [NUM_LS-1:0][SB_INDEX_W-1:0] data_index_e5,
  input  logic                              commit,
  input  logic [REGION_W-1:0]               commit_region,
  input  logic                              discard_gated,
  input  logic                              cut_tail,
  input  logic [SB_INDEX_W-1:0]             cut_index,
  input  logic                              head_pop
);

  logic [NUM_LS-1:0][DWORD_W-1:0]    alloc_dword_e3;
  logic [NUM_LS-1:0][SB_INDEX_W-1:0] alloc_index_e3;
  logic [SB_INDEX_W:0]               free_count;
  logic                              head_ready;
  logic                              empty;
  logic                              committed_empty;
  logic [SB_ENTRIES-1:0]             committed_lines_valid;

  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      alloc_dword_e3[p] = DWORD_W'(alloc_dword_low_e3[p]);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  lod_lsu_sb dut (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .alloc_valid_e3        (alloc_valid_e3),
    .alloc_dword_e3        (alloc_dword_e3),
    .alloc_vindex_e3       ('0),
    .alloc_mask_e3         (alloc_mask_e3),
    .alloc_device_e3       (alloc_device_e3),
    .alloc_size_e3         ('0),
    .alloc_region_e3       (alloc_region_e3),
    .alloc_index_e3        (alloc_index_e3),
    .free_count            (free_count),
    .data_valid_e5         (data_valid_e5),
    .data_index_e5         (data_index_e5),
    .data_e5               ('0),
    .data_invalid_e5       ('0),
    .commit                (commit),
    .commit_region         (commit_region),
    .discard_gated         (discard_gated),
    .cut_tail              (cut_tail),
    .cut_index             (cut_index),
    .pick_vindex_e2        ('0),
    .pick_mask_e2          ('0),
    .pick_valid_e2         (),
    .pick_index_e2         (),
    .check_dword_e3        ('0),
    .check_mask_e3         ('0),
    .check_vindex_e3       ('0),
    .check_overlap_e3      (),
    .check_synonym_e3      (),
    .entry_gated           (),
    .entry_data_valid      (),
    .entry_data_invalid    (),
    .entry_data            (),
    .entry_mask            (),
    .entry_freed           (),
    .head_ready            (head_ready),
    .head_dword            (),
    .head_vindex           (),
    .head_mask             (),
    .head_data             (),
    .head_device           (),
    .head_size             (),
    .head_pop              (head_pop),
    .empty                 (empty),
    .committed_empty       (committed_empty),
    .committed_lines_valid (committed_lines_valid),
    .committed_dword       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic [SB_ENTRIES-1:0]  valid;
  logic [SB_ENTRIES-1:0]  committed;
  logic [SB_INDEX_W-1:0]  head;
  logic [SB_INDEX_W-1:0]  tail;
  logic [SB_INDEX_W:0]    count;
  logic [SB_ENTRIES-1:0]  committed_next;

  assign valid = dut.valid_q;
  assign committed = dut.committed_q;
  assign head = dut.head_q;
  assign tail = dut.tail_q;
  assign count = dut.count_q;
  assign committed_next = dut.committed_next;

  // Entries seen from the head, oldest first
  logic [SB_ENTRIES-1:0]              valid_age;
  logic [SB_ENTRIES-1:0]              committed_age;
  logic [SB_ENTRIES-1:0][SEQ_W-1:0]   seq_age;
  logic [SB_ENTRIES-1:0][SEQ_W-1:0]   seq_q;

  assign valid_age = SB_ENTRIES'({valid, valid} >> head);
  assign committed_age = SB_ENTRIES'({committed, committed} >> head);
  assign seq_age = (SB_ENTRIES*SEQ_W)'({seq_q, seq_q} >> (SEQ_W * head));

  // Start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  // LSU contract: allocate into free entries, drain only a ready head, and cut
  // only gated entries from a point inside the queue
  logic [SB_INDEX_W:0] cut_offset;
  logic [SB_ENTRIES-1:0] committed_next_age;
  assign cut_offset = (SB_INDEX_W+1)'(SB_INDEX_W'(cut_index - head));
  assign committed_next_age = SB_ENTRIES'({committed_next, committed_next} >> head);

  // Regions enter in program order, no more of them are gated than the pipeline
  // holds, and commit takes the oldest gated region or one with no gated entry
  logic [REGION_W-1:0] youngest_region;
  logic [REGION_W-1:0] oldest_gated_region;
  logic                any_gated;
  logic [(1<<REGION_W)-1:0] region_gated;
  logic [SB_ENTRIES-1:0][REGION_W-1:0] region;
  logic [SB_ENTRIES-1:0][REGION_W-1:0] region_age;

  always_comb begin
    for (int i = 0; i < SB_ENTRIES; i++) begin
      region[i] = dut.addr_q[i].region;
    end
  end
  assign region_age = (SB_ENTRIES*REGION_W)'({region, region} >> (REGION_W * head));

  always_comb begin
    region_gated = '0;
    for (int i = 0; i < SB_ENTRIES; i++) begin
      if (valid[i] && !committed[i]) begin
        region_gated[dut.addr_q[i].region] = 1'b1;
      end
    end
    youngest_region = dut.addr_q[SB_INDEX_W'(tail - SB_INDEX_W'(1))].region;
    oldest_gated_region = '0;
    any_gated = 1'b0;
    for (int k = SB_ENTRIES - 1; k >= 0; k--) begin
      if (valid_age[k] && !committed_age[k]) begin
        oldest_gated_region = region_age[k];
        any_gated = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (|alloc_valid_e3 && any_gated) begin
        assume (REGION_W'(alloc_region_e3 - oldest_gated_region) < REGION_W'(NUM_STAGES));
        assume (REGION_W'(alloc_region_e3 - oldest_gated_region)
                >= REGION_W'(youngest_region - oldest_gated_region));
      end
      if (commit && any_gated) begin
        assume (commit_region == oldest_gated_region || !region_gated[commit_region]);
      end
      assume ((SB_INDEX_W+1)'(alloc_valid_e3[0]) + (SB_INDEX_W+1)'(alloc_valid_e3[1]) <= free_count);
      assume (!head_pop || head_ready);
      if (cut_tail) begin
        assume (cut_offset <= count);
        assume (((committed_next_age & valid_age) >> cut_offset) == '0);
      end
    end
  end

  // Allocation order numbers kept beside each entry
  logic [SEQ_W-1:0]                   next_seq_q;
  logic [SEQ_W-1:0]                   last_pop_seq_q;
  logic                               popped_any_q;
  logic                               pop;

  assign pop = head_pop && valid[head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq_q <= '0;
      popped_any_q <= 1'b0;
    end else begin
      next_seq_q <= next_seq_q + SEQ_W'(alloc_valid_e3[0]) + SEQ_W'(alloc_valid_e3[1]);
      if (pop) begin
        popped_any_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid_e3[0]) begin
      seq_q[alloc_index_e3[0]] <= next_seq_q;
    end
    if (alloc_valid_e3[1]) begin
      seq_q[alloc_index_e3[1]] <= next_seq_q + SEQ_W'(alloc_valid_e3[0]);
    end
    if (pop) begin
      last_pop_seq_q <= seq_q[head];
    end
  end

  // Queue shape: the valid entries run from the head for count entries
  logic [SB_INDEX_W:0] valid_count;
  logic                shape_ok;
  logic                order_ok;
  logic                age_ok;
  logic                region_ok;

  always_comb begin
    region_ok = 1'b1;
    for (int k = 1; k < SB_ENTRIES; k++) begin
      if (valid_age[k] && !committed_age[k] && !committed_age[k-1]
          && REGION_W'(region_age[k] - oldest_gated_region) < REGION_W'(region_age[k-1] - oldest_gated_region)) begin
        region_ok = 1'b0;
      end
      if (valid_age[k] && !committed_age[k] && REGION_W'(region_age[k] - oldest_gated_region) >= REGION_W'(NUM_STAGES)) begin
        region_ok = 1'b0;
      end
    end
  end

  always_comb begin
    valid_count = '0;
    shape_ok = 1'b1;
    order_ok = 1'b1;
    age_ok = 1'b1;
    for (int i = 0; i < SB_ENTRIES; i++) begin
      valid_count = valid_count + (SB_INDEX_W+1)'(valid[i]);
    end
    for (int k = 0; k < SB_ENTRIES; k++) begin
      if (valid_age[k] != ((SB_INDEX_W+1)'(k) < count)) begin
        shape_ok = 1'b0;
      end
      if (k > 0 && valid_age[k]) begin
        if (committed_age[k] && !committed_age[k-1]) begin
          order_ok = 1'b0;
        end
        if (seq_age[k] == seq_age[k-1] || seq_age[k] - seq_age[k-1] > SEQ_W'(SB_ENTRIES * 2)) begin
          age_ok = 1'b0;
        end
      end
    end
  end

  // Previous cycle
  logic                                was_running_q = 1'b0;
  logic [SB_ENTRIES-1:0]               last_valid_q;
  logic [SB_ENTRIES-1:0]               last_committed_q;
  logic [SB_ENTRIES-1:0][SEQ_W-1:0]    last_seq_q;
  logic [SB_ENTRIES-1:0]               last_popped_q;
  logic [SB_ENTRIES-1:0]               last_region_hit_q;
  logic [SB_ENTRIES-1:0]               last_allocated_q;
  logic                                last_discard_q;
  logic                                last_alloc_any_q;

  always_ff @(posedge clk) begin
    was_running_q <= rst_n;
    last_discard_q <= discard_gated;
    last_alloc_any_q <= |alloc_valid_e3;
    last_valid_q <= valid;
    last_committed_q <= committed;
    last_seq_q <= seq_q;
    for (int i = 0; i < SB_ENTRIES; i++) begin
      last_popped_q[i] <= pop && head == SB_INDEX_W'(i);
      last_region_hit_q[i] <= commit && dut.addr_q[i].region == commit_region;
      last_allocated_q[i] <= (alloc_valid_e3[0] && alloc_index_e3[0] == SB_INDEX_W'(i))
                          || (alloc_valid_e3[1] && alloc_index_e3[1] == SB_INDEX_W'(i));
    end
  end

  always_comb begin
    if (rst_n) begin
      sb_count: assert (count == valid_count && count <= (SB_INDEX_W+1)'(SB_ENTRIES)
                        && free_count == (SB_INDEX_W+1)'(SB_ENTRIES) - count
                        && empty == (count == '0));
      sb_shape: assert (shape_ok && tail == head + SB_INDEX_W'(count));
      sb_commit_order: assert (order_ok);
      sb_region_order: assert (region_ok);
      sb_ready_committed: assert (!head_ready || (valid[head] && committed[head]));
      sb_committed_view: assert (committed_lines_valid == (valid & committed) && committed_empty == !(|(valid & committed)));
    end
  end

  // Allocation numbers grow from the head and along every pop. The numbers
  // wrap after 256 allocations, so these two hold only to a bounded depth.
`ifdef SB_ORDER
  always_comb begin
    if (rst_n) begin
      sb_age_order: assert (age_ok);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && pop && popped_any_q) begin
      sb_drain_order: assert (seq_q[head] != last_pop_seq_q && seq_q[head] - last_pop_seq_q <= SEQ_W'(SB_ENTRIES * 2));
    end
  end

`endif

  for (genvar i = 0; i < SB_ENTRIES; i++) begin : g_entry
    always_ff @(posedge clk) begin
      if (rst_n && was_running_q && !last_allocated_q[i]) begin
        // A committed entry leaves only by the drain and keeps its place
        if (last_valid_q[i] && last_committed_q[i] && !last_popped_q[i]) begin
          sb_committed_kept: assert (valid[i] && committed[i] && seq_q[i] == last_seq_q[i]);
        end

        // Commit marks its own region and no other
        if (last_valid_q[i] && valid[i] && !last_committed_q[i]) begin
          sb_commit_region: assert (committed[i] == last_region_hit_q[i]);
        end

        // A discard leaves no gated entry. A store that allocates in the same
        // cycle is killed in the pipeline, so only discards without one count.
        if (last_discard_q && !last_alloc_any_q) begin
          sb_discard_clears: assert (!valid[i] || committed[i]);
        end
      end
    end
  end

endmodule
