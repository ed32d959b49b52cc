// AXI4 master-side protocol checks on the core's bus port
/* verilator lint_off UNUSEDSIGNAL */
// A checker watches only part of each bus it is given
module lod_axi_checker
  import lod_pkg::*;
#(
  // One read burst in flight per ID, as the core's requesters keep it, except
  // the lookup refill, whose bucket reads share read ID 12 in order
  parameter bit ONE_READ_PER_ID = 1'b1
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  axi_awvalid,
  input  logic                  axi_awready,
  input  logic [AXI_ID_W-1:0]   axi_awid,
  input  logic [PADDR_W-1:0]    axi_awaddr,
  input  logic [AXI_LEN_W-1:0]  axi_awlen,
  input  logic [2:0]            axi_awsize,
  input  logic [1:0]            axi_awburst,
  input  logic                  axi_awlock,
  input  logic [3:0]            axi_awcache,
  input  logic [2:0]            axi_awprot,
  input  logic                  axi_wvalid,
  input  logic                  axi_wready,
  input  logic [AXI_DATA_W-1:0] axi_wdata,
  input  logic [AXI_STRB_W-1:0] axi_wstrb,
  input  logic                  axi_wlast,
  input  logic                  axi_bvalid,
  input  logic                  axi_bready,
  input  logic [AXI_ID_W-1:0]   axi_bid,
  input  logic [1:0]            axi_bresp,
  input  logic                  axi_arvalid,
  input  logic                  axi_arready,
  input  logic [AXI_ID_W-1:0]   axi_arid,
  input  logic [PADDR_W-1:0]    axi_araddr,
  input  logic [AXI_LEN_W-1:0]  axi_arlen,
  input  logic [2:0]            axi_arsize,
  input  logic [1:0]            axi_arburst,
  input  logic                  axi_arlock,
  input  logic [3:0]            axi_arcache,
  input  logic [2:0]            axi_arprot,
  input  logic                  axi_rvalid,
  input  logic                  axi_rready,
  input  logic [AXI_ID_W-1:0]   axi_rid,
  input  logic [AXI_DATA_W-1:0] axi_rdata,
  input  logic [1:0]            axi_rresp,
  input  logic                  axi_rlast
);

  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned MAX_SIZE = 4;

  typedef struct packed {
    logic [PADDR_W-1:0]    addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [2:0]            size;
  } aw_record_t;

  typedef struct packed {
    int unsigned           beats;
    logic [AXI_STRB_W-1:0] first_strb;
  } w_record_t;

  function automatic bit crosses_page(input logic [PADDR_W-1:0] address,
                                      input logic [AXI_LEN_W-1:0] length, input logic [2:0] size);
    int unsigned bytes;
    bytes = (int'(length) + 1) << size;
    return (int'(address[11:0]) + bytes) > PAGE_BYTES;
  endfunction

  function automatic bit misaligned(input logic [PADDR_W-1:0] address, input logic [2:0] size);
    return (address[3:0] & ((4'd1 << size) - 4'd1)) != 4'd0;
  endfunction

  // Reset
  reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !axi_arvalid && !axi_awvalid && !axi_wvalid && !axi_rready && !axi_bready);

  known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    {axi_arvalid, axi_awvalid, axi_wvalid, axi_rready, axi_bready}
  ));

  // Response readies stay high once out of reset
  rready_held :
  assert property (@(posedge clk) disable iff (!rst_n) axi_rready |=> axi_rready);
  bready_held :
  assert property (@(posedge clk) disable iff (!rst_n) axi_bready |=> axi_bready);

  // Read address channel
  ar_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid && !axi_arready |=> axi_arvalid);
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid && !axi_arready |=> $stable(
    {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arlock, axi_arcache, axi_arprot}
  ));
  ar_known :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid |-> !$isunknown(
    {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arlock, axi_arcache, axi_arprot}
  ));
  ar_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> axi_arburst == AXI_BURST_INCR && !axi_arlock && axi_arsize <= 3'(MAX_SIZE)
                    && (axi_arprot == 3'b000 || axi_arprot == 3'b100)
                    && axi_arcache == ((axi_araddr >= MEMORY_BASE) ? 4'b0011 : 4'b0000));
  ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid |-> !misaligned(
    axi_araddr, axi_arsize
  ) && !crosses_page(
    axi_araddr, axi_arlen, axi_arsize
  ));

  // Write address channel
  aw_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid && !axi_awready |=> axi_awvalid);
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid && !axi_awready |=> $stable(
    {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awlock, axi_awcache, axi_awprot}
  ));
  aw_known :
  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid |-> !$isunknown(
    {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awlock, axi_awcache, axi_awprot}
  ));
  aw_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid |-> axi_awburst == AXI_BURST_INCR && !axi_awlock && axi_awsize <= 3'(MAX_SIZE)
                    && axi_awprot == 3'b000
                    && axi_awcache == ((axi_awaddr >= MEMORY_BASE) ? 4'b0011 : 4'b0000));
  aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid |-> !misaligned(
    axi_awaddr, axi_awsize
  ) && !crosses_page(
    axi_awaddr, axi_awlen, axi_awsize
  ));

  // Write data channel
  w_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid && !axi_wready |=> axi_wvalid);
  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid && !axi_wready |=> $stable(
    {axi_wdata, axi_wstrb, axi_wlast}
  ));
  w_known :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid |-> !$isunknown(
    {axi_wstrb, axi_wlast}
  ));

  // Read bursts in flight per ID
  logic [NUM_IDS-1:0] read_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q <= '0;
    end else begin
      if (axi_rvalid && axi_rready && axi_rlast) begin
        read_open_q[axi_rid] <= 1'b0;
      end
      if (axi_arvalid && axi_arready) begin
        read_open_q[axi_arid] <= 1'b1;
      end
    end
  end

  read_one_per_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    ONE_READ_PER_ID && axi_arvalid && axi_arready && axi_arid != AXI_ID_TLC
    |-> !read_open_q[axi_arid]
      || (axi_rvalid && axi_rready && axi_rlast && axi_rid == axi_arid));

  // Beats of each W burst against its AW, in order; W may run ahead of AW
  aw_record_t aw_queue[$];
  w_record_t  w_queue[$];
  int unsigned w_beats;
  logic [AXI_STRB_W-1:0] w_first_strb;

  // Queue bookkeeping of the testbench side, written as procedural code
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      w_beats = 0;
      w_first_strb = '0;
    end else begin
      if (axi_awvalid && axi_awready) begin
        aw_queue.push_back('{addr: axi_awaddr, len: axi_awlen, size: axi_awsize});
      end
      if (axi_wvalid && axi_wready) begin
        if (w_beats == 0) begin
          w_first_strb = axi_wstrb;
        end
        w_beats = w_beats + 1;
        if (axi_wlast) begin
          w_queue.push_back('{beats: w_beats, first_strb: w_first_strb});
          w_beats = 0;
        end
      end
      while (aw_queue.size() > 0 && w_queue.size() > 0) begin
        aw_record_t aw;
        w_record_t w;
        logic [31:0] lanes;
        aw = aw_queue.pop_front();
        w = w_queue.pop_front();
        burst_length :
        assert (w.beats == int'(aw.len) + 1)
        else $error("W burst of %0d beats for AW of len %0d at %h", w.beats, aw.len, aw.addr);
        lanes = ((32'd1 << (32'd1 << aw.size)) - 32'd1) << aw.addr[3:0];
        single_beat_strobes :
        assert (aw.len != 0 || (w.first_strb & ~lanes[AXI_STRB_W-1:0]) == '0)
        else
          $error(
            "W strobes %h outside the lanes of AW at %h size %0d", w.first_strb, aw.addr, aw.size
          );
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

bind lod_core lod_axi_checker u_axi_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .axi_awvalid (axi_awvalid),
  .axi_awready (axi_awready),
  .axi_awid    (axi_awid),
  .axi_awaddr  (axi_awaddr),
  .axi_awlen   (axi_awlen),
  .axi_awsize  (axi_awsize),
  .axi_awburst (axi_awburst),
  .axi_awlock  (axi_awlock),
  .axi_awcache (axi_awcache),
  .axi_awprot  (axi_awprot),
  .axi_wvalid  (axi_wvalid),
  .axi_wready  (axi_wready),
  .axi_wdata   (axi_wdata),
  .axi_wstrb   (axi_wstrb),
  .axi_wlast   (axi_wlast),
  .axi_bvalid  (axi_bvalid),
  .axi_bready  (axi_bready),
  .axi_bid     (axi_bid),
  .axi_bresp   (axi_bresp),
  .axi_arvalid (axi_arvalid),
  .axi_arready (axi_arready),
  .axi_arid    (axi_arid),
  .axi_araddr  (axi_araddr),
  .axi_arlen   (axi_arlen),
  .axi_arsize  (axi_arsize),
  .axi_arburst (axi_arburst),
  .axi_arlock  (axi_arlock),
  .axi_arcache (axi_arcache),
  .axi_arprot  (axi_arprot),
  .axi_rvalid  (axi_rvalid),
  .axi_rready  (axi_rready),
  .axi_rid     (axi_rid),
  .axi_rdata   (axi_rdata),
  .axi_rresp   (axi_rresp),
  .axi_rlast   (axi_rlast)
);
