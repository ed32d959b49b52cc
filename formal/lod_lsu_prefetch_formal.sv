// Formal harness of the stride prefetcher at four entries and two places. Every
// load of a run touches one page, chosen freely, through one value of virtual
// address bits 13:12, so a request that left its page or its index shows at
// the allocation port.
module lod_lsu_prefetch_formal
  import lod_pkg::*;
  import lod_lsu_pkg::*;
#(
  localparam int unsigned LINE_W = LSU_LINE_W,
  localparam int unsigned SET_W = LSU_SET_W
) (
  input  logic                                          clk,
  input  logic                                          rst_n,
  input  logic                                          enable,
  input  logic                                          clear,
  input  logic                                          runahead,
  input  logic [PF_DISTANCE_W-1:0]                      distance,
  input  logic [PADDR_W-1:0]                            tc_base,
  input  logic [PADDR_W-1:0]                            tc_mask,
  input  pf_event_t [NUM_LS-1:0]                        event_e3,
  input  logic [PPN_W-1:0]                              page,
  input  logic [1:0]                                    high,
  input  logic [NUM_LS-1:0]                             read_taken,
  input  logic [NUM_LS-1:0][LSU_WAYS-1:0][LSU_TAG_W-1:0] tag_read_data,
  input  logic [LSU_WAYS-1:0]                           check_valid,
  input  logic                                          engine_busy_write,
  input  logic [SET_W-1:0]                              engine_busy_write_set,
  input  logic                                          write_busy,
  input  logic [SET_W-1:0]                              write_set,
  input  logic                                          fill_done,
  input  logic [LINE_W-1:0]                             fill_line,
  input  logic                                          alloc_granted,
  input  logic                                          alloc_match
);

  localparam logic [LINE_W-1:0] MEMORY_LINE = LINE_W'(MEMORY_BASE >> LINE_OFFSET_W);

  logic                  read_valid;
  logic [SET_W-1:0]      read_set;
  logic [SET_W-1:0]      check_set;
  logic                  alloc_valid;
  logic [LINE_W-1:0]     alloc_line;
  logic [SET_W-1:0]      alloc_set;
  logic                  prefetch_issued;
  logic [PF_DROPPED_W-1:0] prefetch_dropped;
  logic [PF_USED_W-1:0]  prefetch_used;

  lod_lsu_prefetch #(
    .ENTRIES (4),
    .PLACES  (2)
  ) dut (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .enable                (enable),
    .clear                 (clear),
    .runahead              (runahead),
    .distance              (distance),
    .tc_base               (tc_base),
    .tc_mask               (tc_mask),
    .event_e3              (event_e3),
    .read_valid            (read_valid),
    .read_set              (read_set),
    .read_taken            (read_taken),
    .tag_read_data         (tag_read_data),
    .check_set             (check_set),
    .check_valid           (check_valid),
    .engine_busy_write     (engine_busy_write),
    .engine_busy_write_set (engine_busy_write_set),
    .write_busy            (write_busy),
    .write_set             (write_set),
    .fill_done             (fill_done),
    .fill_line             (fill_line),
    .alloc_valid           (alloc_valid),
    .alloc_line            (alloc_line),
    .alloc_set             (alloc_set),
    .alloc_granted         (alloc_granted),
    .alloc_match           (alloc_match),
    .used_hit              ('0),
    .used_merge            ('0),
    .prefetch_issued       (prefetch_issued),
    .prefetch_dropped      (prefetch_dropped),
    .prefetch_used         (prefetch_used)
  );

  // Start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  // One page and one index for the whole run
  logic [PPN_W-1:0] page_q;
  logic [1:0]       high_q;

  always_ff @(posedge clk) begin
    page_q <= page;
    high_q <= high;
  end

  always_comb begin
    if (!first_q) begin
      assume (page == page_q && high == high_q);
    end
    for (int p = 0; p < NUM_LS; p++) begin
      assume (event_e3[p].page == page && event_e3[p].vaddr[13:12] == high);
    end
    // A pipe port is taken only for a check, one at a time; the MSHRs answer
    // only a request, and never both ways
    assume (read_taken != 2'b11 && (read_taken == '0 || read_valid));
    assume (!(alloc_granted && alloc_match));
    assume (!(alloc_granted || alloc_match) || alloc_valid);
  end

  // No request leaves its page or its index, reaches device memory or the range
  always_comb begin
    if (rst_n) begin
      prefetch_safe: assert (!alloc_valid
                             || (alloc_line[LINE_W-1:PAGE_OFFSET_W-LINE_OFFSET_W] == page
                                 && alloc_set == {high, alloc_line[PAGE_OFFSET_W-LINE_OFFSET_W-1:0]}
                                 && alloc_line >= MEMORY_LINE
                                 && !tc_overlaps({alloc_line, {LINE_OFFSET_W{1'b0}}},
                                                 {alloc_line, {LINE_OFFSET_W{1'b1}}}, tc_base, tc_mask)));
    end
  end

  // Lemmas for the induction: every stage and place holds only lines of that
  // page and index, in main memory
  always_comb begin
    if (rst_n && !first_q) begin
      for (int p = 0; p < NUM_LS; p++) begin
        assert (!(dut.u_table.event_q[p].train || dut.u_table.event_q[p].predict)
                || (dut.u_table.event_q[p].page == page && dut.u_table.event_q[p].vaddr[13:12] == high));
        assert (!dut.u_table.t2_q[p].valid
                          || (dut.u_table.t2_q[p].page == page && dut.u_table.t2_q[p].high == high));
        assert (!dut.request_t3[p].valid
                          || (dut.request_t3[p].line[LINE_W-1:PAGE_OFFSET_W-LINE_OFFSET_W] == page
                              && dut.request_t3[p].set
                                 == {high, dut.request_t3[p].line[PAGE_OFFSET_W-LINE_OFFSET_W-1:0]}
                              && dut.request_t3[p].line >= MEMORY_LINE));
      end
      for (int e = 0; e < 4; e++) begin
        assert (!dut.u_table.valid_q[e]
                             || (dut.u_table.page_q[e] == page && dut.u_table.last_q[e][13:12] == high));
      end
      for (int i = 0; i < 2; i++) begin
        assert (!dut.u_queue.valid_q[i]
                             || (dut.u_queue.line_q[i][LINE_W-1:PAGE_OFFSET_W-LINE_OFFSET_W] == page
                                 && dut.u_queue.set_q[i] == {high, dut.u_queue.line_q[i][PAGE_OFFSET_W-LINE_OFFSET_W-1:0]}
                                 && dut.u_queue.line_q[i] >= MEMORY_LINE));
      end
    end
  end

  // Outputs the property does not need
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_outputs;
  assign unused_outputs = ^{read_set, check_set, prefetch_issued, prefetch_dropped, prefetch_used};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
