module lod_biu
  import lod_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  axi_ar_t fetch_biu_ar,
  output logic biu_fetch_ar_ready,
  output axi_r_t biu_fetch_r,
  input  axi_ar_t lsu_biu_ar,
  output logic biu_lsu_ar_ready,
  output axi_r_t biu_lsu_r,
  input  axi_aw_t lsu_biu_aw,
  output logic biu_lsu_aw_ready,
  input  axi_w_t lsu_biu_w,
  output logic biu_lsu_w_ready,
  output axi_b_t biu_lsu_b,
  output logic biu_commit_bus_error,
  output logic axi_awvalid,
  input  logic axi_awready,
  output logic [AXI_ID_W-1:0] axi_awid,
  output logic [PADDR_W-1:0] axi_awaddr,
  output logic [AXI_LEN_W-1:0] axi_awlen,
  output logic [2:0] axi_awsize,
  output logic [1:0] axi_awburst,
  output logic axi_awlock,
  output logic [3:0] axi_awcache,
  output logic [2:0] axi_awprot,
  output logic axi_wvalid,
  input  logic axi_wready,
  output logic [AXI_DATA_W-1:0] axi_wdata,
  output logic [AXI_STRB_W-1:0] axi_wstrb,
  output logic axi_wlast,
  input  logic axi_bvalid,
  output logic axi_bready,
  input  logic [AXI_ID_W-1:0] axi_bid,
  input  logic [1:0] axi_bresp,
  output logic axi_arvalid,
  input  logic axi_arready,
  output logic [AXI_ID_W-1:0] axi_arid,
  output logic [PADDR_W-1:0] axi_araddr,
  output logic [AXI_LEN_W-1:0] axi_arlen,
  output logic [2:0] axi_arsize,
  output logic [1:0] axi_arburst,
  output logic axi_arlock,
  output logic [3:0] axi_arcache,
  output logic [2:0] axi_arprot,
  input  logic axi_rvalid,
  output logic axi_rready,
  input  logic [AXI_ID_W-1:0] axi_rid,
  input  logic [AXI_DATA_W-1:0] axi_rdata,
  input  logic [1:0] axi_rresp,
  input  logic axi_rlast
);

  assign biu_fetch_ar_ready = '0;
  assign biu_fetch_r = '0;
  assign biu_lsu_ar_ready = '0;
  assign biu_lsu_r = '0;
  assign biu_lsu_aw_ready = '0;
  assign biu_lsu_w_ready = '0;
  assign biu_lsu_b = '0;
  assign biu_commit_bus_error = '0;
  assign axi_awvalid = '0;
  assign axi_awid = '0;
  assign axi_awaddr = '0;
  assign axi_awlen = '0;
  assign axi_awsize = '0;
  assign axi_awburst = '0;
  assign axi_awlock = '0;
  assign axi_awcache = '0;
  assign axi_awprot = '0;
  assign axi_wvalid = '0;
  assign axi_wdata = '0;
  assign axi_wstrb = '0;
  assign axi_wlast = '0;
  assign axi_bready = '0;
  assign axi_arvalid = '0;
  assign axi_arid = '0;
  assign axi_araddr = '0;
  assign axi_arlen = '0;
  assign axi_arsize = '0;
  assign axi_arburst = '0;
  assign axi_arlock = '0;
  assign axi_arcache = '0;
  assign axi_arprot = '0;
  assign axi_rready = '0;

endmodule
