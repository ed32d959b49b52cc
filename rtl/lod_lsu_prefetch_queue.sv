// Request queue of the prefetcher. T3 drops requests in the translation cache
// range, duplicates and requests that find no free place. A waiting request
// borrows an idle pipe's tag port for its tag check and compares the row in
// the next cycle; a request found uncached is offered to the MSHRs on their
// lowest-priority port until it is issued or matched. A refill of its line
// that completes meanwhile sends it back to the tag check.
module lod_lsu_prefetch_queue
  import lod_pkg::*;
  import lod_lsu_pkg::*;
#(
  parameter int unsigned PLACES = PF_PLACES,
  localparam int unsigned PLACE_W = (PLACES > 1) ? $clog2(PLACES) : 1
) (
  input  logic                                          clk,
  input  logic                                          rst_n,
  input  logic                                          flush,
  input  pf_request_t [NUM_LS-1:0]                      request_t3,
  input  logic [PADDR_W-1:0]                            tc_base,
  input  logic [PADDR_W-1:0]                            tc_mask,

  // Tag check through an idle pipe port
  output logic                                          read_valid,
  output logic [LSU_SET_W-1:0]                          read_set,
  input  logic [NUM_LS-1:0]                             read_taken,
  input  logic [NUM_LS-1:0][LSU_WAYS-1:0][LSU_TAG_W-1:0] tag_read_data,
  output logic [LSU_SET_W-1:0]                          check_set,
  input  logic [LSU_WAYS-1:0]                           check_valid,
  input  logic                                          engine_busy_write,
  input  logic [LSU_SET_W-1:0]                          engine_busy_write_set,
  input  logic                                          write_busy,
  input  logic [LSU_SET_W-1:0]                          write_set,
  input  logic                                          fill_done,
  input  logic [LSU_LINE_W-1:0]                         fill_line,

  // MSHR allocation
  output logic                                          alloc_valid,
  output logic [LSU_LINE_W-1:0]                         alloc_line,
  output logic [LSU_SET_W-1:0]                          alloc_set,
  input  logic                                          alloc_granted,
  input  logic                                          alloc_match,

  output logic                                          issued,
  output logic [2:0]                                    dropped
);

  localparam int unsigned LINE_W = LSU_LINE_W;
  localparam int unsigned SET_W = LSU_SET_W;
  localparam int unsigned TAG_W = LSU_TAG_W;

  logic [PLACES-1:0]             valid_q;
  logic [PLACES-1:0]             checked_q;
  logic [PLACES-1:0][LINE_W-1:0] line_q;
  logic [PLACES-1:0][SET_W-1:0]  set_q;
  logic                          compare_q;
  logic [PLACE_W-1:0]            compare_place_q;
  logic                          compare_pipe_q;
  logic [SET_W-1:0]              compare_set_q;

  function automatic logic in_range(logic [LINE_W-1:0] line, logic [PADDR_W-1:0] base,
                                    logic [PADDR_W-1:0] mask);
    return tc_overlaps({line, {LINE_OFFSET_W{1'b0}}}, {line, {LINE_OFFSET_W{1'b1}}}, base, mask);
  endfunction

  // Refills that complete now
  logic [PLACES-1:0] fill_match;

  always_comb begin
    for (int i = 0; i < PLACES; i++) begin
      fill_match[i] = fill_done && fill_line == line_q[i];
    end
  end

  // Compare of the row read in the previous cycle
  logic [TAG_W-1:0]                compare_tag;
  logic [LSU_WAYS-1:0][TAG_W-1:0]  compare_tags;
  logic                            compare_hit;
  logic                            compare_busy;
  logic                            compare_miss;

  always_comb begin
    compare_tag = line_q[compare_place_q][LINE_W-1-:TAG_W];
    compare_tags = tag_read_data[compare_pipe_q];
    compare_hit = 1'b0;
    for (int w = 0; w < LSU_WAYS; w++) begin
      if (check_valid[w] && compare_tags[w] == compare_tag) begin
        compare_hit = 1'b1;
      end
    end
    compare_hit = compare_q && compare_hit;
    compare_busy = (engine_busy_write && engine_busy_write_set == compare_set_q)
                   || (write_busy && write_set == compare_set_q);
    compare_miss = compare_q && !compare_hit && !compare_busy && !fill_match[compare_place_q];
  end

  assign check_set = compare_set_q;

  // Tag check: the lowest place that is neither checked nor in its compare
  logic [PLACE_W-1:0] check_place;

  always_comb begin
    read_valid = 1'b0;
    check_place = '0;
    for (int i = PLACES - 1; i >= 0; i--) begin
      if (valid_q[i] && !checked_q[i] && !(compare_q && compare_place_q == PLACE_W'(i))) begin
        read_valid = 1'b1;
        check_place = PLACE_W'(i);
      end
    end
    read_set = set_q[check_place];
  end

  // Allocation: the lowest checked place, unless the range now covers it
  logic               alloc_pick;
  logic [PLACE_W-1:0] alloc_place;
  logic               alloc_range;
  logic               alloc_leaves;

  always_comb begin
    alloc_pick = 1'b0;
    alloc_place = '0;
    for (int i = PLACES - 1; i >= 0; i--) begin
      if (valid_q[i] && checked_q[i]) begin
        alloc_pick = 1'b1;
        alloc_place = PLACE_W'(i);
      end
    end
    alloc_line = line_q[alloc_place];
    alloc_set = set_q[alloc_place];
    alloc_range = alloc_pick && in_range(alloc_line, tc_base, tc_mask);
    alloc_valid = alloc_pick && !alloc_range && !flush;
    alloc_leaves = alloc_range || (alloc_valid && (alloc_granted || alloc_match));
  end

  assign issued = alloc_valid && alloc_granted;

  // T3: range, duplicates and free places
  logic [NUM_LS-1:0]              enter;
  logic [NUM_LS-1:0][PLACE_W-1:0] enter_place;
  logic [NUM_LS-1:0]              drop_range;
  logic [NUM_LS-1:0]              drop_duplicate;
  logic [NUM_LS-1:0]              drop_full;

  always_comb begin
    logic [PLACES-1:0] free;
    free = ~valid_q;
    for (int p = 0; p < NUM_LS; p++) begin
      logic duplicate;
      logic found;
      duplicate = 1'b0;
      for (int i = 0; i < PLACES; i++) begin
        if (valid_q[i] && line_q[i] == request_t3[p].line) begin
          duplicate = 1'b1;
        end
      end
      if (p == 1 && request_t3[0].valid && request_t3[0].line == request_t3[1].line) begin
        duplicate = 1'b1;
      end
      found = 1'b0;
      enter_place[p] = '0;
      for (int i = PLACES - 1; i >= 0; i--) begin
        if (free[i]) begin
          found = 1'b1;
          enter_place[p] = PLACE_W'(i);
        end
      end
      drop_range[p] = request_t3[p].valid && !flush && in_range(request_t3[p].line, tc_base, tc_mask);
      drop_duplicate[p] = request_t3[p].valid && !flush && !drop_range[p] && duplicate;
      drop_full[p] = request_t3[p].valid && !flush && !drop_range[p] && !duplicate && !found;
      enter[p] = request_t3[p].valid && !flush && !drop_range[p] && !duplicate && found;
      if (enter[p]) begin
        free[enter_place[p]] = 1'b0;
      end
    end
  end

  // Places
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      checked_q <= '0;
      compare_q <= 1'b0;
      compare_place_q <= '0;
      compare_pipe_q <= 1'b0;
      compare_set_q <= '0;
    end else if (flush) begin
      valid_q <= '0;
      checked_q <= '0;
      compare_q <= 1'b0;
    end else begin
      compare_q <= read_valid && |read_taken;
      if (read_valid && |read_taken) begin
        compare_place_q <= check_place;
        compare_pipe_q <= read_taken[1];
        compare_set_q <= read_set;
      end
      for (int i = 0; i < PLACES; i++) begin
        if (fill_match[i]) begin
          checked_q[i] <= 1'b0;
        end
      end
      if (compare_hit) begin
        valid_q[compare_place_q] <= 1'b0;
      end
      if (compare_miss) begin
        checked_q[compare_place_q] <= 1'b1;
      end
      if (alloc_leaves) begin
        valid_q[alloc_place] <= 1'b0;
        checked_q[alloc_place] <= 1'b0;
      end
      for (int p = 0; p < NUM_LS; p++) begin
        if (enter[p]) begin
          valid_q[enter_place[p]] <= 1'b1;
          checked_q[enter_place[p]] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_LS; p++) begin
      if (enter[p] && !flush) begin
        line_q[enter_place[p]] <= request_t3[p].line;
        set_q[enter_place[p]] <= request_t3[p].set;
      end
    end
  end

  // Requests that leave without an MSHR, or everything waiting at a flush
  always_comb begin
    dropped = '0;
    if (flush) begin
      for (int i = 0; i < PLACES; i++) begin
        dropped = dropped + 3'(valid_q[i]);
      end
      for (int p = 0; p < NUM_LS; p++) begin
        dropped = dropped + 3'(request_t3[p].valid);
      end
    end else begin
      for (int p = 0; p < NUM_LS; p++) begin
        dropped = dropped + 3'(drop_range[p]) + 3'(drop_duplicate[p]) + 3'(drop_full[p]);
      end
      dropped = dropped + 3'(compare_hit) + 3'(alloc_range || (alloc_valid && alloc_match));
    end
  end

endmodule
