// Leading-zero count
module lod_fpu_lzc #(
  parameter int unsigned WIDTH = 167,
  parameter int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
  input  logic [WIDTH-1:0]   value,
  output logic [COUNT_W-1:0] count,
  output logic               zero
);

  // Priority encoder from the top; synthesis builds it as a tree
  always_comb begin
    count = COUNT_W'(WIDTH);
    for (int i = 0; i < WIDTH; i++) begin
      if (value[i]) begin
        count = COUNT_W'(WIDTH - 1 - i);
      end
    end
  end

  assign zero = ~|value;

endmodule
