// D-cache arrays: one copy of tags and data per pipe, each a set of
// single-port RAMs, plus valid, dirty and prefetch mark bits in flops shared by
// both copies. Data rows are 128 bits, four per line; the tag row holds the
// four ways.
module lod_lsu_arrays
  import lod_pkg::*;
#(
  parameter int unsigned SETS = 256,
  parameter int unsigned WAYS = 4,
  localparam int unsigned SET_W = $clog2(SETS),
  localparam int unsigned TAG_W = PPN_W,
  localparam int unsigned ROW_W = 128,
  localparam int unsigned ROWS = LINE_BYTES * 8 / ROW_W,
  localparam int unsigned ROW_INDEX_W = $clog2(ROWS)
) (
  input  logic                                   clk,
  input  logic                                   rst_n,

  // One port per copy
  input  logic [NUM_LS-1:0]                      port_enable,
  input  logic [NUM_LS-1:0]                      port_tag_write,
  input  logic [NUM_LS-1:0][WAYS-1:0]            port_data_write,
  input  logic [NUM_LS-1:0][SET_W-1:0]           port_set,
  input  logic [NUM_LS-1:0][ROW_INDEX_W-1:0]     port_row,
  input  logic [WAYS-1:0][TAG_W-1:0]             tag_write_data,
  input  logic [ROW_W-1:0]                       data_write_data,
  output logic [NUM_LS-1:0][WAYS-1:0][TAG_W-1:0] tag_read_data,
  output logic [NUM_LS-1:0][WAYS-1:0][ROW_W-1:0] data_read_data,

  // State bits
  input  logic [NUM_LS-1:0][SET_W-1:0]           state_read_set,
  output logic [NUM_LS-1:0][WAYS-1:0]            state_read_valid,
  output logic [NUM_LS-1:0][WAYS-1:0]            state_read_mark,
  input  logic [SET_W-1:0]                       check_set,
  output logic [WAYS-1:0]                        check_valid,
  input  logic [SET_W-1:0]                       engine_set,
  output logic [WAYS-1:0]                        engine_valid,
  output logic [WAYS-1:0]                        engine_dirty,
  input  logic                                   state_write,
  input  logic [SET_W-1:0]                       state_write_set,
  input  logic [WAYS-1:0]                        state_write_way,
  input  logic                                   state_write_valid,
  input  logic                                   state_write_dirty,
  // Marks: written when a line is installed, cleared by the loads that use them
  input  logic                                   mark_write,
  input  logic                                   mark_write_value,
  input  logic [NUM_LS-1:0]                      mark_clear,
  input  logic [NUM_LS-1:0][SET_W-1:0]           mark_clear_set,
  input  logic [NUM_LS-1:0][WAYS-1:0]            mark_clear_way
);

  // Tag and data RAMs per copy
  for (genvar c = 0; c < NUM_LS; c++) begin : g_copy
    logic [WAYS*TAG_W-1:0] tag_row;

    lod_ram_sp #(
      .DEPTH (SETS),
      .WIDTH (WAYS * TAG_W)
    ) u_tag (
      .clk        (clk),
      .enable     (port_enable[c]),
      .write      (port_tag_write[c]),
      .address    (port_set[c]),
      .write_data (tag_write_data),
      .read_data  (tag_row)
    );

    assign tag_read_data[c] = tag_row;

    for (genvar w = 0; w < WAYS; w++) begin : g_way
      lod_ram_sp #(
        .DEPTH (SETS * ROWS),
        .WIDTH (ROW_W)
      ) u_data (
        .clk        (clk),
        .enable     (port_enable[c]),
        .write      (port_data_write[c][w]),
        .address    ({port_set[c], port_row[c]}),
        .write_data (data_write_data),
        .read_data  (data_read_data[c][w])
      );
    end
  end

  // Valid and dirty bits
  logic [SETS-1:0][WAYS-1:0] valid_q;
  logic [SETS-1:0][WAYS-1:0] dirty_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      dirty_q <= '0;
    end else if (state_write) begin
      for (int w = 0; w < WAYS; w++) begin
        if (state_write_way[w]) begin
          valid_q[state_write_set][w] <= state_write_valid;
          dirty_q[state_write_set][w] <= state_write_dirty;
        end
      end
    end
  end

  // An install writes over a clear of the same way
  logic [SETS-1:0][WAYS-1:0] mark_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q <= '0;
    end else begin
      for (int p = 0; p < NUM_LS; p++) begin
        for (int w = 0; w < WAYS; w++) begin
          if (mark_clear[p] && mark_clear_way[p][w]) begin
            mark_q[mark_clear_set[p]][w] <= 1'b0;
          end
        end
      end
      if (mark_write) begin
        for (int w = 0; w < WAYS; w++) begin
          if (state_write_way[w]) begin
            mark_q[state_write_set][w] <= mark_write_value;
          end
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      state_read_valid[p] = valid_q[state_read_set[p]];
      state_read_mark[p] = mark_q[state_read_set[p]];
    end
  end

  assign check_valid = valid_q[check_set];

  assign engine_valid = valid_q[engine_set];
  assign engine_dirty = dirty_q[engine_set];

endmodule
