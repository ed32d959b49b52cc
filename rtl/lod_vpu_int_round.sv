// Vector integer lane, E6: fixed-point rounding increment
module lod_vpu_int_round
  import lod_vpu_pkg::*;
(
  input  vpu_int_e6_t  stage,
  output vpu_int_e6_t  rounded
);

  localparam int unsigned WIDTHS = NUM_SEW;

  logic [WIDTHS-1:0][VLEN-1:0] width_value;

  for (genvar w = 0; w < WIDTHS; w++) begin : g_width
    localparam int unsigned W = 8 << w;
    localparam int unsigned COUNT = VLEN / W;
    always_comb begin
      for (int e = 0; e < COUNT; e++) begin
        width_value[w][e*W+:W] = stage.value[e*W+:W] + W'(stage.increment[e]);
      end
    end
  end

  always_comb begin
    rounded = stage;
    rounded.value = width_value[stage.width];
  end

endmodule
