// Behavioural model of a 256-word SRAM macro for netlist and RTL simulation.
// A cycle with ce_in high reads the old word and, with we_in high, writes the
// new one. The output holds while ce_in is low. An unknown write enable or
// address on an enabled cycle makes the whole array and the output unknown, so
// that a netlist started from X shows the fault instead of hiding it.
module lod_sram_model #(
  parameter int unsigned WIDTH = 64
) (
  input  logic             clk,
  input  logic             ce_in,
  input  logic             we_in,
  input  logic [      7:0] addr_in,
  input  logic [WIDTH-1:0] wd_in,
  output logic [WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] storage[256];

  always_ff @(posedge clk) begin
    if (ce_in === 1'b1) begin
      if ($isunknown(we_in) || $isunknown(addr_in)) begin
        for (int word = 0; word < 256; word++) begin
          storage[word] <= 'x;
        end
        rd_out <= 'x;
      end else begin
        rd_out <= storage[addr_in];
        if (we_in) begin
          storage[addr_in] <= wd_in;
        end
      end
    end else if (ce_in !== 1'b0) begin
      rd_out <= 'x;
    end
  end

endmodule
