// AXI4 master of the core
//
// Fetch and the load/store unit hand us AXI requests with their own IDs. Every
// request channel goes through a skid buffer, so the ready we give a unit is a
// flop and never depends on the bus in the same cycle. The two read requesters
// take turns on AR when both wait. Read data and write responses are registered
// and sent to their unit by ID; we always accept them once out of reset.
module lod_biu
  import lod_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,
  input  axi_ar_t               fetch_biu_ar,
  output logic                  biu_fetch_ar_ready,
  output axi_r_t                biu_fetch_r,
  input  axi_ar_t               lsu_biu_ar,
  output logic                  biu_lsu_ar_ready,
  output axi_r_t                biu_lsu_r,
  input  axi_aw_t               lsu_biu_aw,
  output logic                  biu_lsu_aw_ready,
  input  axi_w_t                lsu_biu_w,
  output logic                  biu_lsu_w_ready,
  output axi_b_t                biu_lsu_b,
  output logic                  biu_commit_bus_error,
  output logic                  axi_awvalid,
  input  logic                  axi_awready,
  output logic [AXI_ID_W-1:0]   axi_awid,
  output logic [PADDR_W-1:0]    axi_awaddr,
  output logic [AXI_LEN_W-1:0]  axi_awlen,
  output logic [2:0]            axi_awsize,
  output logic [1:0]            axi_awburst,
  output logic                  axi_awlock,
  output logic [3:0]            axi_awcache,
  output logic [2:0]            axi_awprot,
  output logic                  axi_wvalid,
  input  logic                  axi_wready,
  output logic [AXI_DATA_W-1:0] axi_wdata,
  output logic [AXI_STRB_W-1:0] axi_wstrb,
  output logic                  axi_wlast,
  input  logic                  axi_bvalid,
  output logic                  axi_bready,
  input  logic [AXI_ID_W-1:0]   axi_bid,
  input  logic [1:0]            axi_bresp,
  output logic                  axi_arvalid,
  input  logic                  axi_arready,
  output logic [AXI_ID_W-1:0]   axi_arid,
  output logic [PADDR_W-1:0]    axi_araddr,
  output logic [AXI_LEN_W-1:0]  axi_arlen,
  output logic [2:0]            axi_arsize,
  output logic [1:0]            axi_arburst,
  output logic                  axi_arlock,
  output logic [3:0]            axi_arcache,
  output logic [2:0]            axi_arprot,
  input  logic                  axi_rvalid,
  output logic                  axi_rready,
  input  logic [AXI_ID_W-1:0]   axi_rid,
  input  logic [AXI_DATA_W-1:0] axi_rdata,
  input  logic [1:0]            axi_rresp,
  input  logic                  axi_rlast
);

  localparam logic [3:0] CACHE_MEMORY = 4'b0011;
  localparam logic [3:0] CACHE_DEVICE = 4'b0000;
  localparam logic [2:0] PROT_DATA = 3'b000;
  localparam logic [2:0] PROT_INSTRUCTION = 3'b100;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [PADDR_W-1:0]    addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [2:0]            size;
  } address_payload_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } write_payload_t;

  typedef struct packed {
    address_payload_t      request;
    logic                  cacheable;
    logic                  instruction;
  } ar_register_t;

  localparam int unsigned ADDRESS_PAYLOAD_W = $bits(address_payload_t);
  localparam int unsigned WRITE_PAYLOAD_W = $bits(write_payload_t);

  logic                  running_q;

  // Read requests
  address_payload_t      fetch_ar_in;
  address_payload_t      fetch_ar_out;
  logic                  fetch_ar_valid;
  logic                  fetch_ar_pop;
  address_payload_t      lsu_ar_in;
  address_payload_t      lsu_ar_out;
  logic                  lsu_ar_valid;
  logic                  lsu_ar_pop;
  logic                  ar_valid_q;
  ar_register_t          ar_q;
  logic                  ar_load;
  logic                  ar_pick_lsu;
  logic                  ar_lsu_first_q;

  // Write requests
  address_payload_t      aw_in;
  address_payload_t      aw_out;
  write_payload_t        w_in;
  write_payload_t        w_out;

  // Responses
  logic                  r_fetch_valid_q;
  logic                  r_lsu_valid_q;
  logic [AXI_ID_W-1:0]   r_id_q;
  logic [AXI_DATA_W-1:0] r_data_q;
  logic [1:0]            r_resp_q;
  logic                  r_last_q;
  logic                  r_to_fetch;
  logic                  b_valid_q;
  logic [AXI_ID_W-1:0]   b_id_q;
  logic [1:0]            b_resp_q;

  function automatic logic is_cacheable(input logic [PADDR_W-1:0] address);
    return address >= MEMORY_BASE;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // Read request buffers
  assign fetch_ar_in = '{
    id:   fetch_biu_ar.id,
    addr: fetch_biu_ar.addr,
    len:  fetch_biu_ar.len,
    size: fetch_biu_ar.size
  };
  assign lsu_ar_in = '{
    id:   lsu_biu_ar.id,
    addr: lsu_biu_ar.addr,
    len:  lsu_biu_ar.len,
    size: lsu_biu_ar.size
  };

  lod_biu_skid #(
    .WIDTH(ADDRESS_PAYLOAD_W)
  ) u_fetch_ar (
    .clk       (clk),
    .rst_n     (rst_n),
    .enable    (running_q),
    .in_valid  (fetch_biu_ar.valid),
    .in_ready  (biu_fetch_ar_ready),
    .in_data   (fetch_ar_in),
    .out_valid (fetch_ar_valid),
    .out_ready (fetch_ar_pop),
    .out_data  (fetch_ar_out)
  );

  lod_biu_skid #(
    .WIDTH(ADDRESS_PAYLOAD_W)
  ) u_lsu_ar (
    .clk       (clk),
    .rst_n     (rst_n),
    .enable    (running_q),
    .in_valid  (lsu_biu_ar.valid),
    .in_ready  (biu_lsu_ar_ready),
    .in_data   (lsu_ar_in),
    .out_valid (lsu_ar_valid),
    .out_ready (lsu_ar_pop),
    .out_data  (lsu_ar_out)
  );

  // AR arbitration, round robin between the two requesters
  assign ar_load = !ar_valid_q || axi_arready;
  assign ar_pick_lsu = lsu_ar_valid && (!fetch_ar_valid || ar_lsu_first_q);
  assign fetch_ar_pop = ar_load && fetch_ar_valid && !ar_pick_lsu;
  assign lsu_ar_pop = ar_load && ar_pick_lsu;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_lsu_first_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= fetch_ar_valid || lsu_ar_valid;
      if (fetch_ar_valid || lsu_ar_valid) begin
        ar_lsu_first_q <= !ar_pick_lsu;
      end
    end
  end

  // Reset for the same reason as the skid payload: AR's ID, length, size,
  // cache and protection outputs come from this register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_q <= '0;
    end else if (ar_load && (fetch_ar_valid || lsu_ar_valid)) begin
      ar_q.request <= ar_pick_lsu ? lsu_ar_out : fetch_ar_out;
      ar_q.cacheable <= is_cacheable(ar_pick_lsu ? lsu_ar_out.addr : fetch_ar_out.addr);
      ar_q.instruction <= !ar_pick_lsu
                       && (fetch_ar_out.id == AXI_ID_IFETCH0 || fetch_ar_out.id == AXI_ID_IFETCH1);
    end
  end

  assign axi_arvalid = ar_valid_q;
  assign axi_arid = ar_q.request.id;
  assign axi_araddr = ar_q.request.addr;
  assign axi_arlen = ar_q.request.len;
  assign axi_arsize = ar_q.request.size;
  assign axi_arburst = AXI_BURST_INCR;
  assign axi_arlock = 1'b0;
  assign axi_arcache = ar_q.cacheable ? CACHE_MEMORY : CACHE_DEVICE;
  assign axi_arprot = ar_q.instruction ? PROT_INSTRUCTION : PROT_DATA;

  // Write address and data; the unit sends both in order, so W stays in AW order
  assign aw_in = '{
    id:   lsu_biu_aw.id,
    addr: lsu_biu_aw.addr,
    len:  lsu_biu_aw.len,
    size: lsu_biu_aw.size
  };
  assign w_in = '{
    data: lsu_biu_w.data,
    strb: lsu_biu_w.strb,
    last: lsu_biu_w.last
  };

  lod_biu_skid #(
    .WIDTH(ADDRESS_PAYLOAD_W)
  ) u_aw (
    .clk       (clk),
    .rst_n     (rst_n),
    .enable    (running_q),
    .in_valid  (lsu_biu_aw.valid),
    .in_ready  (biu_lsu_aw_ready),
    .in_data   (aw_in),
    .out_valid (axi_awvalid),
    .out_ready (axi_awready),
    .out_data  (aw_out)
  );

  lod_biu_skid #(
    .WIDTH(WRITE_PAYLOAD_W)
  ) u_w (
    .clk       (clk),
    .rst_n     (rst_n),
    .enable    (running_q),
    .in_valid  (lsu_biu_w.valid),
    .in_ready  (biu_lsu_w_ready),
    .in_data   (w_in),
    .out_valid (axi_wvalid),
    .out_ready (axi_wready),
    .out_data  (w_out)
  );

  assign axi_awid = aw_out.id;
  assign axi_awaddr = aw_out.addr;
  assign axi_awlen = aw_out.len;
  assign axi_awsize = aw_out.size;
  assign axi_awburst = AXI_BURST_INCR;
  assign axi_awlock = 1'b0;
  assign axi_awcache = is_cacheable(aw_out.addr) ? CACHE_MEMORY : CACHE_DEVICE;
  assign axi_awprot = PROT_DATA;
  assign axi_wdata = w_out.data;
  assign axi_wstrb = w_out.strb;
  assign axi_wlast = w_out.last;

  // Responses
  assign axi_rready = running_q;
  assign axi_bready = running_q;
  assign r_to_fetch = axi_rid == AXI_ID_IFETCH0
                   || axi_rid == AXI_ID_IFETCH1
                   || axi_rid == AXI_ID_TLC;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_fetch_valid_q <= 1'b0;
      r_lsu_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      biu_commit_bus_error <= 1'b0;
    end else begin
      r_fetch_valid_q <= axi_rvalid && axi_rready && r_to_fetch;
      r_lsu_valid_q <= axi_rvalid && axi_rready && !r_to_fetch;
      b_valid_q <= axi_bvalid && axi_bready;
      biu_commit_bus_error <= axi_bvalid && axi_bready
                           && (axi_bresp == AXI_RESP_SLVERR || axi_bresp == AXI_RESP_DECERR);
    end
  end

  always_ff @(posedge clk) begin
    if (axi_rvalid && axi_rready) begin
      r_id_q <= axi_rid;
      r_data_q <= axi_rdata;
      r_resp_q <= axi_rresp;
      r_last_q <= axi_rlast;
    end
    if (axi_bvalid && axi_bready) begin
      b_id_q <= axi_bid;
      b_resp_q <= axi_bresp;
    end
  end

  assign biu_fetch_r = '{
    valid: r_fetch_valid_q,
    id:    r_id_q,
    data:  r_data_q,
    resp:  r_resp_q,
    last:  r_last_q
  };
  assign biu_lsu_r = '{
    valid: r_lsu_valid_q,
    id:    r_id_q,
    data:  r_data_q,
    resp:  r_resp_q,
    last:  r_last_q
  };
  assign biu_lsu_b = '{
    valid: b_valid_q,
    id:    b_id_q,
    resp:  b_resp_q
  };

endmodule
