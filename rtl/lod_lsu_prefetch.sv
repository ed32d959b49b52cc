// Stride prefetcher of the D-cache. The table learns from every load that
// leaves E3 and the queue turns confident entries into line refills that use
// an idle tag port and the MSHRs' lowest-priority allocation port. Turning it
// off, SFENCE.VMA and a satp write flush both; the events of each cycle are
// counted here and registered for the commit unit's counters.
module lod_lsu_prefetch
  import lod_pkg::*;
  import lod_lsu_pkg::*;
#(
  parameter int unsigned ENTRIES = PF_ENTRIES,
  parameter int unsigned PLACES = PF_PLACES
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

  // Tag check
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

  // Lines used by loads, from the pipes and the MSHRs
  input  logic [PF_USED_W-1:0]                          used_hit,
  input  logic [PF_USED_W-1:0]                          used_merge,

  output logic                                          prefetch_issued,
  output logic [PF_DROPPED_W-1:0]                       prefetch_dropped,
  output logic [PF_USED_W-1:0]                          prefetch_used
);

  logic                      flush;
  pf_event_t [NUM_LS-1:0]    event_enabled;
  pf_request_t [NUM_LS-1:0]  request_t3;
  logic [2:0]                table_dropped;
  logic [2:0]                queue_dropped;
  logic                      queue_issued;

  assign flush = clear || !enable;

  always_comb begin
    event_enabled = event_e3;
    for (int p = 0; p < NUM_LS; p++) begin
      event_enabled[p].train = event_e3[p].train && enable;
      event_enabled[p].predict = event_e3[p].predict && enable;
    end
  end

  lod_lsu_prefetch_table #(
    .ENTRIES(ENTRIES)
  ) u_table (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .runahead   (runahead),
    .distance   (distance),
    .event_e3   (event_enabled),
    .request_t3 (request_t3),
    .dropped    (table_dropped)
  );

  lod_lsu_prefetch_queue #(
    .PLACES(PLACES)
  ) u_queue (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .flush                 (flush),
    .request_t3            (request_t3),
    .tc_base               (tc_base),
    .tc_mask               (tc_mask),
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
    .issued                (queue_issued),
    .dropped               (queue_dropped)
  );

  // Events for the counters, one cycle later
  // A pipe either hits or merges, so the sum never exceeds two
  logic [PF_USED_W-1:0] used_sum;

  assign used_sum = used_hit + used_merge;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_issued <= 1'b0;
      prefetch_dropped <= '0;
      prefetch_used <= '0;
    end else begin
      prefetch_issued <= queue_issued;
      prefetch_dropped <= PF_DROPPED_W'(table_dropped) + PF_DROPPED_W'(queue_dropped);
      prefetch_used <= used_sum;
    end
  end

endmodule
