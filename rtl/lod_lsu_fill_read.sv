// Read side of the fill engine: the tag compare of the set read on copy 0,
// the hit way and its row, and the rows that a drained store and an atomic
// write back after merging their bytes.
module lod_lsu_fill_read
  import lod_pkg::*;
  import lod_lsu_pkg::*;
(
  // Array read
  input  logic [LSU_WAYS-1:0]                 state_valid,
  input  logic [LSU_WAYS-1:0][LSU_TAG_W-1:0]  tag_read_data,
  input  logic [LSU_WAYS-1:0][LSU_ROW_W-1:0]  data_read_data,
  input  logic [LSU_TAG_W-1:0]                tag_q,
  output logic [LSU_WAYS-1:0]                 way_match,
  output logic                                read_hit,
  output logic [1:0]                          hit_way,
  output logic [LSU_ROW_W-1:0]                hit_row,

  // Drained store
  input  logic                                drain_upper,
  input  logic [7:0]                          drain_mask,
  input  logic [XLEN-1:0]                     drain_data,
  output logic [LSU_ROW_W-1:0]                drain_row,

  // Atomic write
  input  logic [LSU_ROW_W-1:0]                atomic_row_q,
  input  logic                                atomic_upper,
  input  logic [7:0]                          atomic_mask,
  input  logic [XLEN-1:0]                     atomic_data,
  output logic [LSU_ROW_W-1:0]                atomic_row
);

  localparam int unsigned WAYS = LSU_WAYS;

  // Tag compare and hit row
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      way_match[w] = state_valid[w] && tag_read_data[w] == tag_q;
    end
    read_hit = |way_match;
    hit_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (way_match[w]) begin
        hit_way = 2'(w);
      end
    end
    hit_row = data_read_data[hit_way];
  end

  // Merge of a drained store into its row
  always_comb begin
    drain_row = hit_row;
    for (int b = 0; b < 8; b++) begin
      if (drain_mask[b]) begin
        drain_row[int'(drain_upper)*64+b*8+:8] = drain_data[b*8+:8];
      end
    end
  end

  // Merge of an atomic result into its row
  always_comb begin
    atomic_row = atomic_row_q;
    for (int b = 0; b < 8; b++) begin
      if (atomic_mask[b]) begin
        atomic_row[int'(atomic_upper)*64+b*8+:8] = atomic_data[b*8+:8];
      end
    end
  end

endmodule
