// Netlist run: unknown values on the core's AXI control outputs
/* verilator lint_off BLKSEQ */ // testbench processes update their own bookkeeping at once
module lod_gate_monitor
  import lod_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic                  axi_awvalid,
  input logic [AXI_ID_W-1:0]   axi_awid,
  input logic [PADDR_W-1:0]    axi_awaddr,
  input logic [AXI_LEN_W-1:0]  axi_awlen,
  input logic [2:0]            axi_awsize,
  input logic [1:0]            axi_awburst,
  input logic                  axi_awlock,
  input logic [3:0]            axi_awcache,
  input logic [2:0]            axi_awprot,
  input logic                  axi_wvalid,
  input logic [AXI_STRB_W-1:0] axi_wstrb,
  input logic                  axi_wlast,
  input logic                  axi_bready,
  input logic                  axi_arvalid,
  input logic [AXI_ID_W-1:0]   axi_arid,
  input logic [PADDR_W-1:0]    axi_araddr,
  input logic [AXI_LEN_W-1:0]  axi_arlen,
  input logic [2:0]            axi_arsize,
  input logic [1:0]            axi_arburst,
  input logic                  axi_arlock,
  input logic [3:0]            axi_arcache,
  input logic [2:0]            axi_arprot,
  input logic                  axi_rready
);

  localparam int unsigned NUM_SIGNALS = 23;

  longint      cycles = 0;
  longint      bad_cycles = 0;
  longint      first_bad [NUM_SIGNALS];
  longint      bad_count [NUM_SIGNALS];
  string       names [NUM_SIGNALS] = '{
    "axi_awvalid", "axi_awid", "axi_awaddr", "axi_awlen", "axi_awsize", "axi_awburst",
    "axi_awlock", "axi_awcache", "axi_awprot", "axi_wvalid", "axi_wstrb", "axi_wlast",
    "axi_bready", "axi_arvalid", "axi_arid", "axi_araddr", "axi_arlen", "axi_arsize",
    "axi_arburst", "axi_arlock", "axi_arcache", "axi_arprot", "axi_rready"
  };

  // The drain and D-cache monitors have nothing to bind to in the netlist
  initial begin
    lod_tb_store_pkg::drain_checked = 0;
    foreach (first_bad[i]) begin
      first_bad[i] = -1;
      bad_count[i] = 0;
    end
  end

  // Sampled mid-cycle, when the outputs of the zero-delay netlist have settled.
  // An address is checked only while its valid is high, every other output in
  // every cycle.
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      logic [NUM_SIGNALS-1:0] unknown;
      logic awaddr_unknown, araddr_unknown;
      awaddr_unknown = $isunknown(axi_awaddr) && axi_awvalid !== 1'b0;
      araddr_unknown = $isunknown(axi_araddr) && axi_arvalid !== 1'b0;
      unknown = {
        $isunknown(axi_awvalid), $isunknown(axi_awid), awaddr_unknown,
        $isunknown(axi_awlen), $isunknown(axi_awsize), $isunknown(axi_awburst),
        $isunknown(axi_awlock), $isunknown(axi_awcache), $isunknown(axi_awprot),
        $isunknown(axi_wvalid), $isunknown(axi_wstrb), $isunknown(axi_wlast),
        $isunknown(axi_bready), $isunknown(axi_arvalid), $isunknown(axi_arid),
        araddr_unknown, $isunknown(axi_arlen), $isunknown(axi_arsize),
        $isunknown(axi_arburst), $isunknown(axi_arlock), $isunknown(axi_arcache),
        $isunknown(axi_arprot), $isunknown(axi_rready)
      };
      cycles++;
      if (unknown != '0) begin
        bad_cycles++;
      end
      for (int i = 0; i < NUM_SIGNALS; i++) begin
        if (unknown[NUM_SIGNALS-1-i]) begin
          if (first_bad[i] < 0) begin
            first_bad[i] = cycles;
            $error("xcheck: %s unknown %0d cycles after reset", names[i], cycles);
          end
          bad_count[i]++;
        end
      end
    end
  end

  final begin
    $display("xcheck: %0d cycles checked after reset, %0d with an unknown control output",
             cycles, bad_cycles);
    for (int i = 0; i < NUM_SIGNALS; i++) begin
      if (bad_count[i] != 0) begin
        $display("xcheck: %s unknown in %0d cycles, first %0d cycles after reset", names[i],
                 bad_count[i], first_bad[i]);
      end
    end
  end

endmodule

bind lod_tb_top lod_gate_monitor u_gate_monitor (
  .clk         (clk),
  .rst_n       (rst_n),
  .axi_awvalid (axi_awvalid),
  .axi_awid    (axi_awid),
  .axi_awaddr  (axi_awaddr),
  .axi_awlen   (axi_awlen),
  .axi_awsize  (axi_awsize),
  .axi_awburst (axi_awburst),
  .axi_awlock  (axi_awlock),
  .axi_awcache (axi_awcache),
  .axi_awprot  (axi_awprot),
  .axi_wvalid  (axi_wvalid),
  .axi_wstrb   (axi_wstrb),
  .axi_wlast   (axi_wlast),
  .axi_bready  (axi_bready),
  .axi_arvalid (axi_arvalid),
  .axi_arid    (axi_arid),
  .axi_araddr  (axi_araddr),
  .axi_arlen   (axi_arlen),
  .axi_arsize  (axi_arsize),
  .axi_arburst (axi_arburst),
  .axi_arlock  (axi_arlock),
  .axi_arcache (axi_arcache),
  .axi_arprot  (axi_arprot),
  .axi_rready  (axi_rready)
);
