// MSHR entries that wait for the fill engine: the lowest-numbered entry whose
// refill data is complete, the lowest-numbered entry that needs a synonym
// probe, and the fields of each, read by index because the table has no
// power-of-two size.
module lod_lsu_fill_select
  import lod_pkg::*;
  import lod_lsu_pkg::*;
(
  input  logic [LSU_MSHR_ENTRIES-1:0]                   entry_probe,
  input  logic [LSU_MSHR_ENTRIES-1:0]                   entry_filled,
  input  logic [LSU_MSHR_ENTRIES-1:0]                   entry_error,
  input  logic [LSU_MSHR_ENTRIES-1:0][LSU_LINE_W-1:0]   entry_line,
  input  logic [LSU_MSHR_ENTRIES-1:0][LSU_SET_W-1:0]    entry_set,
  input  logic [LSU_MSHR_ENTRIES-1:0][LINE_BYTES*8-1:0] entry_data,

  output logic                                          refill_waiting,
  output logic [LSU_MSHR_INDEX_W-1:0]                   refill_pick,
  output logic                                          refill_error,
  output logic [LSU_LINE_W-1:0]                         refill_line,
  output logic [LSU_SET_W-1:0]                          refill_set,
  output logic                                          probe_waiting,
  output logic [LSU_MSHR_INDEX_W-1:0]                   probe_pick,
  output logic [LSU_LINE_W-1:0]                         probe_line,
  output logic [LSU_SET_W-1:0]                          probe_set,

  input  logic [LSU_MSHR_INDEX_W-1:0]                   data_index,
  output logic [LINE_BYTES*8-1:0]                       data
);

  localparam int unsigned ENTRIES = LSU_MSHR_ENTRIES;
  localparam int unsigned INDEX_W = LSU_MSHR_INDEX_W;

  // Lowest waiting entries
  always_comb begin
    refill_waiting = 1'b0;
    refill_pick = '0;
    probe_waiting = 1'b0;
    probe_pick = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (entry_filled[e]) begin
        refill_waiting = 1'b1;
        refill_pick = INDEX_W'(e);
      end
      if (entry_probe[e]) begin
        probe_waiting = 1'b1;
        probe_pick = INDEX_W'(e);
      end
    end
  end

  // Fields by index
  always_comb begin
    refill_error = 1'b0;
    refill_line = '0;
    refill_set = '0;
    probe_line = '0;
    probe_set = '0;
    data = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (refill_pick == INDEX_W'(e)) begin
        refill_error = entry_error[e];
        refill_line = entry_line[e];
        refill_set = entry_set[e];
      end
      if (probe_pick == INDEX_W'(e)) begin
        probe_line = entry_line[e];
        probe_set = entry_set[e];
      end
      if (data_index == INDEX_W'(e)) begin
        data = entry_data[e];
      end
    end
  end

endmodule
