// Two-entry skid buffer whose input ready comes straight from a flop
module lod_biu_skid #(
  parameter int unsigned WIDTH = 8
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              enable,
  input  logic              in_valid,
  output logic              in_ready,
  input  logic [WIDTH-1:0]  in_data,
  output logic              out_valid,
  input  logic              out_ready,
  output logic [WIDTH-1:0]  out_data
);

  logic              main_valid_q;
  logic [WIDTH-1:0]  main_data_q;
  logic              skid_valid_q;
  logic [WIDTH-1:0]  skid_data_q;
  logic              push;
  logic              pop;
  logic              main_load;

  assign in_ready = enable && !skid_valid_q;
  assign push = in_valid && in_ready;
  assign pop = main_valid_q && out_ready;
  assign main_load = !main_valid_q || pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (main_load) begin
        main_valid_q <= skid_valid_q || push;
        skid_valid_q <= 1'b0;
      end else if (push) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  // The payload is reset too. Its ID, length, size, strobe and last fields
  // drive the core's AXI outputs before the first request and must be known.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_data_q <= '0;
      skid_data_q <= '0;
    end else begin
      if (main_load && skid_valid_q) begin
        main_data_q <= skid_data_q;
      end else if (main_load && push) begin
        main_data_q <= in_data;
      end

      if (!main_load && push) begin
        skid_data_q <= in_data;
      end
    end
  end

  assign out_valid = main_valid_q;
  assign out_data = main_data_q;

endmodule
