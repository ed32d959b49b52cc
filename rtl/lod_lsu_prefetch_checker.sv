// Assertions and cover points of the stride prefetcher, bound into every lod_lsu instance
module lod_lsu_prefetch_checker
  import lod_pkg::*;
  import lod_lsu_pkg::*;
#(
  localparam int unsigned LINE_W = LSU_LINE_W,
  localparam int unsigned MSHR_ENTRIES = LSU_MSHR_ENTRIES,
  localparam int unsigned MSHR_INDEX_W = LSU_MSHR_INDEX_W,
  localparam int unsigned COUNT_W = $clog2(NUM_MSHRS + 1)
) (
  input  logic                                  clk,
  input  logic                                  rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  input  csr_cfg_t                              csr_cfg,
  input  pipe_ctrl_t                            issue_pipe,
  /* verilator lint_on UNUSEDSIGNAL */

  // Table and queue
  input  logic                                  flush,
  input  pf_t2_t [NUM_LS-1:0]                   t2,
  input  pf_t2_t [NUM_LS-1:0]                   t2_next,
  input  pf_request_t [NUM_LS-1:0]              t3_next,
  input  pf_request_t [NUM_LS-1:0]              t3,
  input  logic [NUM_LS-1:0]                     page_drop_t1,
  input  logic [NUM_LS-1:0]                     page_drop_t2,
  input  logic [NUM_LS-1:0]                     device_drop_t2,
  input  logic [PF_PLACES-1:0]                  place_valid,
  input  logic [PF_PLACES-1:0][LINE_W-1:0]      place_line,
  input  logic [NUM_LS-1:0]                     drop_range,
  input  logic [NUM_LS-1:0]                     drop_duplicate,
  input  logic [NUM_LS-1:0]                     drop_full,
  input  logic                                  compare_hit,
  input  logic                                  alloc_range,
  input  logic                                  alloc_valid,
  input  logic [LINE_W-1:0]                     alloc_line,
  input  logic                                  alloc_match,
  input  logic                                  issued,
  input  logic [2:0]                            table_dropped,
  input  logic [2:0]                            queue_dropped,

  // MSHRs and fills
  input  logic                                  prefetch_granted,
  input  logic [MSHR_INDEX_W-1:0]               prefetch_index,
  input  logic [COUNT_W-1:0]                    free_count,
  input  logic [COUNT_W-1:0]                    prefetch_count,
  input  logic [MSHR_ENTRIES-1:0]               entry_prefetch,
  input  logic [MSHR_ENTRIES-1:0][2:0]          mshr_state,
  input  logic [2:0]                            alloc_new,
  input  logic [2:0][MSHR_INDEX_W-1:0]          alloc_index,
  input  logic [PF_USED_W-1:0]                  used_merge,
  input  logic                                  fill_done,
  input  logic [MSHR_INDEX_W-1:0]               fill_index,
  input  logic                                  fill_error
);

  localparam logic [LINE_W-1:0] MEMORY_LINE = LINE_W'(MEMORY_BASE >> LINE_OFFSET_W);

  function automatic logic line_in_range(logic [LINE_W-1:0] line, logic [PADDR_W-1:0] base,
                                         logic [PADDR_W-1:0] mask);
    return tc_overlaps({line, {LINE_OFFSET_W{1'b0}}}, {line, {LINE_OFFSET_W{1'b1}}}, base, mask);
  endfunction

  // The line of a T2 request, computed at full width
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PADDR_W+PAGE_OFFSET_W-1:0] wide_target(pf_t2_t request);
    logic signed [PADDR_W+PAGE_OFFSET_W-1:0] start;
    logic signed [PADDR_W+PAGE_OFFSET_W-1:0] step;
    start = $signed({{PAGE_OFFSET_W{1'b0}}, request.page, request.base});
    step = (PADDR_W+PAGE_OFFSET_W)'($signed(request.stride))
           * $signed({{(PADDR_W + PAGE_OFFSET_W - PF_DISTANCE_W) {1'b0}}, request.multiplier});
    return start + step;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A request never leaves the page of the load that made it, keeps that
  // load's virtual index bits and never names device memory
  for (genvar p = 0; p < NUM_LS; p++) begin : g_pipe
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PADDR_W+PAGE_OFFSET_W-1:0] target;
    /* verilator lint_on UNUSEDSIGNAL */
    assign target = wide_target(t2[p]);

    a_t3_in_page :
    assert property (@(posedge clk) disable iff (!rst_n)
      t3_next[p].valid |-> (target[PADDR_W+PAGE_OFFSET_W-1:PAGE_OFFSET_W] == {{PAGE_OFFSET_W{1'b0}}, t2[p].page}
                            && t3_next[p].line == target[PADDR_W-1:LINE_OFFSET_W]
                            && t3_next[p].set == {t2[p].high, target[PAGE_OFFSET_W-1:LINE_OFFSET_W]}))
    else $error("prefetch request of pipe %0d leaves its page or its offset", p);

    a_t3_page_drop :
    assert property (@(posedge clk) disable iff (!rst_n)
      (t2[p].valid && !flush && target[PADDR_W+PAGE_OFFSET_W-1:PAGE_OFFSET_W] != {{PAGE_OFFSET_W{1'b0}}, t2[p].page})
      |-> page_drop_t2[p])
    else $error("prefetch request of pipe %0d outside its page was not dropped", p);

    a_t3_memory :
    assert property (@(posedge clk) disable iff (!rst_n) t3[p].valid |-> t3[p].line >= MEMORY_LINE)
    else $error("prefetch request of pipe %0d names device memory", p);
  end

  // The simulation twin of the formal property
  a_alloc_safe :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid |-> (alloc_line >= MEMORY_LINE && !line_in_range(
    alloc_line, csr_cfg.tc_base, csr_cfg.tc_mask
  )))
  else
    $error(
      "prefetch allocation of line %h in device memory or the translation cache range", alloc_line
    );

  // The queue holds each line once, all of them in main memory
  for (genvar i = 0; i < PF_PLACES; i++) begin : g_place
    a_place_memory :
    assert property (@(posedge clk) disable iff (!rst_n)
      place_valid[i] |-> place_line[i] >= MEMORY_LINE)
    else $error("prefetch place %0d holds a device line", i);
    for (genvar j = i + 1; j < PF_PLACES; j++) begin : g_other
      a_place_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
        !(place_valid[i] && place_valid[j] && place_line[i] == place_line[j]))
      else $error("prefetch places %0d and %0d hold one line", i, j);
    end
  end

  // A prefetch never takes one of the last two free MSHRs, nor one past the limit
  a_grant_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    prefetch_granted |-> (free_count >= COUNT_W'(3)
                          && (PF_LIMIT_W+1)'(prefetch_count) < (PF_LIMIT_W+1)'(csr_cfg.prefetch_limit)))
  else
    $error(
      "prefetch granted with %0d free MSHRs and %0d prefetches held", free_count, prefetch_count
    );

  // Two data MSHRs stay free for the next bundle's misses
  logic [COUNT_W-1:0] idle_count;

  always_comb begin
    idle_count = '0;
    for (int e = 0; e < NUM_MSHRS; e++) begin
      idle_count = idle_count + COUNT_W'(mshr_state[e] == 3'd0);
    end
  end

  a_two_left :
  assert property (@(posedge clk) disable iff (!rst_n)
    prefetch_granted |=> idle_count >= COUNT_W'(2))
  else $error("a prefetch left %0d data MSHRs free", idle_count);

  a_grant_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
    prefetch_granted |-> (alloc_valid && !alloc_match && issued))
  else $error("prefetch MSHR granted without a matching request");

  // Every request made is counted once, as issued or dropped
  logic [2:0] made;
  logic [3:0] waiting;
  logic [3:0] waiting_expected_q;
  logic       waiting_known_q;

  always_comb begin
    made = '0;
    waiting = '0;
    for (int p = 0; p < NUM_LS; p++) begin
      made = made + 3'(t2_next[p].valid) + 3'(page_drop_t1[p]);
      waiting = waiting + 4'(t2[p].valid) + 4'(t3[p].valid);
    end
    for (int i = 0; i < PF_PLACES; i++) begin
      waiting = waiting + 4'(place_valid[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_expected_q <= '0;
      waiting_known_q <= 1'b0;
    end else begin
      waiting_expected_q <= waiting + 4'(made) - 4'(issued) - 4'(table_dropped) - 4'(queue_dropped);
      waiting_known_q <= 1'b1;
    end
  end

  a_counted_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    waiting_known_q |-> waiting == waiting_expected_q)
  else
    $error(
      "prefetch requests waiting: %0d, expected %0d from the counts", waiting, waiting_expected_q
    );

  // Loads are named from a valid IS bundle
  a_name_from_is :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!issue_pipe.hold[ST_E1] && !issue_pipe.valid[ST_IS]) |=> !issue_pipe.valid[ST_E1])
  else $error("E1 took a bundle while IS held none");

  // MSHRs that a prefetch allocated, for the error covers
  logic [MSHR_ENTRIES-1:0] born_prefetch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      born_prefetch_q <= '0;
    end else begin
      for (int e = 0; e < MSHR_ENTRIES; e++) begin
        for (int a = 0; a < 3; a++) begin
          if (alloc_new[a] && alloc_index[a] == MSHR_INDEX_W'(e)) begin
            born_prefetch_q[e] <= 1'b0;
          end
        end
        if (prefetch_granted && prefetch_index == MSHR_INDEX_W'(e)) begin
          born_prefetch_q[e] <= 1'b1;
        end
      end
    end
  end

  logic fill_prefetch;
  logic fill_born_prefetch;

  always_comb begin
    fill_prefetch = 1'b0;
    fill_born_prefetch = 1'b0;
    for (int e = 0; e < MSHR_ENTRIES; e++) begin
      if (fill_index == MSHR_INDEX_W'(e)) begin
        fill_prefetch = entry_prefetch[e];
        fill_born_prefetch = born_prefetch_q[e];
      end
    end
  end

  // Drop reasons, merges and errors
  c_drop_page_runahead :
  cover property (@(posedge clk) disable iff (!rst_n) |page_drop_t1);
  c_drop_page :
  cover property (@(posedge clk) disable iff (!rst_n) |page_drop_t2);
  c_drop_device :
  cover property (@(posedge clk) disable iff (!rst_n) |device_drop_t2);
  c_drop_range :
  cover property (@(posedge clk) disable iff (!rst_n) |drop_range);
  c_drop_range_alloc :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_range && !flush);
  c_drop_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n) |drop_duplicate);
  c_drop_full :
  cover property (@(posedge clk) disable iff (!rst_n) |drop_full);
  c_drop_cached :
  cover property (@(posedge clk) disable iff (!rst_n) compare_hit && !flush);
  c_drop_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_valid && alloc_match);
  c_drop_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) flush && |place_valid);
  c_issued :
  cover property (@(posedge clk) disable iff (!rst_n) issued);
  c_demand_merge :
  cover property (@(posedge clk) disable iff (!rst_n) used_merge != '0);
  c_error_alone :
  cover property (@(posedge clk) disable iff (!rst_n) fill_done && fill_error && fill_prefetch);
  c_error_joined :
  cover property (@(posedge clk) disable iff (!rst_n)
    fill_done && fill_error && fill_born_prefetch && !fill_prefetch);

endmodule

bind lod_lsu lod_lsu_prefetch_checker u_prefetch_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .csr_cfg          (csr_cfg),
  .issue_pipe       (issue_pipe),
  .flush            (u_prefetch.flush),
  .t2               (u_prefetch.u_table.t2_q),
  .t2_next          (u_prefetch.u_table.t2_next),
  .t3_next          (u_prefetch.u_table.t3_next),
  .t3               (u_prefetch.request_t3),
  .page_drop_t1     (u_prefetch.u_table.page_drop_t1),
  .page_drop_t2     (u_prefetch.u_table.page_drop_t2),
  .device_drop_t2   (u_prefetch.u_table.device_drop_t2),
  .place_valid      (u_prefetch.u_queue.valid_q),
  .place_line       (u_prefetch.u_queue.line_q),
  .drop_range       (u_prefetch.u_queue.drop_range),
  .drop_duplicate   (u_prefetch.u_queue.drop_duplicate),
  .drop_full        (u_prefetch.u_queue.drop_full),
  .compare_hit      (u_prefetch.u_queue.compare_hit),
  .alloc_range      (u_prefetch.u_queue.alloc_range),
  .alloc_valid      (pf_alloc_valid),
  .alloc_line       (pf_alloc_line),
  .alloc_match      (pf_alloc_match),
  .issued           (u_prefetch.queue_issued),
  .table_dropped    (u_prefetch.table_dropped),
  .queue_dropped    (u_prefetch.queue_dropped),
  .prefetch_granted (pf_alloc_granted),
  .prefetch_index   (u_miss.prefetch_index),
  .free_count       (u_miss.free_count),
  .prefetch_count   (u_miss.prefetch_count),
  .entry_prefetch   (mshr_entry_prefetch),
  .mshr_state       (u_miss.state_q),
  .alloc_new        (mshr_alloc_valid & mshr_alloc_granted & ~u_miss.merge_hit),
  .alloc_index      (mshr_alloc_index),
  .used_merge       (pf_used_merge),
  .fill_done        (mshr_fill_done),
  .fill_index       (mshr_fill_index),
  .fill_error       (mshr_fill_error)
);
