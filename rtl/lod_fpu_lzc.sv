// Leading-zero count
module lod_fpu_lzc #(
  parameter int unsigned WIDTH = 167,
  parameter int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
  input  logic [WIDTH-1:0]   value,
  output logic [COUNT_W-1:0] count,
  output logic               zero
);

  localparam int unsigned LEVELS = $clog2(WIDTH + 1);
  localparam int unsigned PADDED = 1 << LEVELS;

  // A one just below the value makes a zero value count to WIDTH
  logic [PADDED-1:0] padded;
  assign padded = PADDED'({value, 1'b1}) << (PADDED - WIDTH - 1);

  // Binary tree of blocks, each with a found bit and the count inside it.
  // We write the tree out because synthesis turned the priority loop into a
  // chain of one cell per bit.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned NODES = PADDED >> level;
    logic [NODES-1:0]             found;
    logic [NODES-1:0][LEVELS-1:0] zeros;

    if (level == 0) begin : g_leaf
      assign found = padded;
      assign zeros = '0;
    end else begin : g_node
      for (genvar node = 0; node < NODES; node++) begin : g_merge
        logic upper_found;
        assign upper_found = g_level[level-1].found[2*node+1];
        assign found[node] = upper_found | g_level[level-1].found[2*node];
        always_comb begin
          zeros[node] = upper_found ? g_level[level-1].zeros[2*node+1]
                                    : g_level[level-1].zeros[2*node];
          zeros[node][level-1] = ~upper_found;
        end
      end
    end
  end

  assign count = g_level[LEVELS].found[0] ? COUNT_W'(g_level[LEVELS].zeros[0]) : COUNT_W'(WIDTH);
  assign zero = ~|value;

endmodule
