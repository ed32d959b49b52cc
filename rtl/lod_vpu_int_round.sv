// Vector integer lane, E6: fixed-point rounding increment
module lod_vpu_int_round
  import lod_pkg::*;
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

    // Increment with a prefix AND of the lower bits, because synthesis
    // otherwise builds it as a ripple chain that misses the clock
    function automatic logic [W-1:0] increment(logic [W-1:0] value, logic carry_in);
      logic [W-1:0] ones;
      ones = value;
      for (int distance = 1; distance < W; distance = distance * 2) begin
        logic [W-1:0] ones_next;
        ones_next = ones;
        for (int i = distance; i < W; i++) begin
          ones_next[i] = ones[i] & ones[i-distance];
        end
        ones = ones_next;
      end
      return value ^ ({ones[W-2:0], 1'b1} & {W{carry_in}});
    endfunction

    always_comb begin
      for (int e = 0; e < COUNT; e++) begin
        width_value[w][e*W+:W] = increment(stage.value[e*W+:W], stage.increment[e]);
      end
    end
  end

  always_comb begin
    rounded = stage;
    rounded.value = width_value[stage.width];
  end

endmodule
