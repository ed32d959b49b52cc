// Tiles a single-port RAM of any shape onto the platform's SRAM macros
module lod_ram_macro #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              enable,
  input  logic              write,
  input  logic [ADDR_W-1:0] address,
  input  logic [WIDTH-1:0]  write_data,
  output logic [WIDTH-1:0]  read_data
);

  // Macro shape: wide arrays take the 256-bit macro, narrower ones the
  // narrowest macro that is at least a quarter of the width
  localparam int unsigned MACRO_WIDTH = (WIDTH >= 256) ? 256 : (WIDTH >= 128) ? 128 : (WIDTH >= 64) ? 64 : 32;
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_ADDR_W = 8;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

  logic [PADDED_WIDTH-1:0]             write_padded;
  logic [ROWS-1:0][PADDED_WIDTH-1:0]   read_rows;
  logic [ROW_W-1:0]                    row_select;
  logic [ROW_W-1:0]                    row_select_q;
  logic [MACRO_ADDR_W-1:0]             macro_address;

  assign write_padded = PADDED_WIDTH'(write_data);

  if (ROWS > 1) begin : g_rows
    assign row_select = address[ADDR_W-1 -: ROW_W];
    assign macro_address = MACRO_ADDR_W'(address);
  end else begin : g_one_row
    assign row_select = '0;
    assign macro_address = MACRO_ADDR_W'(address);
  end

  // Read row of the previous cycle
  always_ff @(posedge clk) begin
    if (enable) begin
      row_select_q <= row_select;
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic row_enable;

    assign row_enable = enable && (row_select == ROW_W'(row));

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      if (MACRO_WIDTH == 256) begin : g_256
        fakeram7_256x256 u_macro (
          .clk     (clk),
          .ce_in   (row_enable),
          .we_in   (write),
          .addr_in (macro_address),
          .wd_in   (write_padded[column*MACRO_WIDTH +: MACRO_WIDTH]),
          .rd_out  (read_rows[row][column*MACRO_WIDTH +: MACRO_WIDTH])
        );
      end else if (MACRO_WIDTH == 128) begin : g_128
        fakeram_256x128 u_macro (
          .clk     (clk),
          .ce_in   (row_enable),
          .we_in   (write),
          .addr_in (macro_address),
          .wd_in   (write_padded[column*MACRO_WIDTH +: MACRO_WIDTH]),
          .rd_out  (read_rows[row][column*MACRO_WIDTH +: MACRO_WIDTH])
        );
      end else if (MACRO_WIDTH == 64) begin : g_64
        fakeram_256x64 u_macro (
          .clk     (clk),
          .ce_in   (row_enable),
          .we_in   (write),
          .addr_in (macro_address),
          .wd_in   (write_padded[column*MACRO_WIDTH +: MACRO_WIDTH]),
          .rd_out  (read_rows[row][column*MACRO_WIDTH +: MACRO_WIDTH])
        );
      end else begin : g_32
        fakeram7_256x32 u_macro (
          .clk     (clk),
          .ce_in   (row_enable),
          .we_in   (write),
          .addr_in (macro_address),
          .wd_in   (write_padded[column*MACRO_WIDTH +: MACRO_WIDTH]),
          .rd_out  (read_rows[row][column*MACRO_WIDTH +: MACRO_WIDTH])
        );
      end
    end
  end

  assign read_data = WIDTH'(read_rows[row_select_q]);

endmodule
