// Formal harness of the bus interface: the AXI master rules on the bus side
package lod_biu_formal_pkg;
  typedef struct packed {
    logic [3:0]  id;
    logic        memory;
    logic [3:0]  offset;
    logic [7:0]  len;
    logic [2:0]  size;
  } request_narrow_t;
endpackage

module lod_biu_formal
  import lod_pkg::*;
  import lod_biu_formal_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  fetch_ar_valid,
  input  request_narrow_t       fetch_ar_request,
  input  logic                  lsu_ar_valid,
  input  request_narrow_t       lsu_ar_request,
  input  logic                  lsu_aw_valid,
  input  request_narrow_t       lsu_aw_request,
  input  logic                  lsu_w_valid,
  input  logic [3:0]            lsu_w_data,
  input  logic [1:0]            lsu_w_strb,
  input  logic                  lsu_w_last,
  input  logic                  axi_awready,
  input  logic                  axi_wready,
  input  logic                  axi_bvalid,
  input  logic [AXI_ID_W-1:0]   axi_bid,
  input  logic [1:0]            axi_bresp,
  input  logic                  axi_arready,
  input  logic                  axi_rvalid,
  input  logic [AXI_ID_W-1:0]   axi_rid,
  input  logic [3:0]            axi_rdata_low,
  input  logic [1:0]            axi_rresp,
  input  logic                  axi_rlast
);

  localparam int unsigned DEPTH_W = 2;
  localparam int unsigned COUNT_W = DEPTH_W + 1;
  localparam int unsigned DEPTH = 1 << DEPTH_W;

  logic                  biu_fetch_ar_ready;
  axi_r_t                biu_fetch_r;
  logic                  biu_lsu_ar_ready;
  axi_r_t                biu_lsu_r;
  logic                  biu_lsu_aw_ready;
  logic                  biu_lsu_w_ready;
  axi_b_t                biu_lsu_b;
  logic                  biu_commit_bus_error;
  logic                  axi_awvalid;
  logic [AXI_ID_W-1:0]   axi_awid;
  logic [PADDR_W-1:0]    axi_awaddr;
  logic [AXI_LEN_W-1:0]  axi_awlen;
  logic [2:0]            axi_awsize;
  logic [1:0]            axi_awburst;
  logic                  axi_awlock;
  logic [3:0]            axi_awcache;
  logic [2:0]            axi_awprot;
  logic                  axi_wvalid;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic                  axi_wlast;
  logic                  axi_bready;
  logic                  axi_arvalid;
  logic [AXI_ID_W-1:0]   axi_arid;
  logic [PADDR_W-1:0]    axi_araddr;
  logic [AXI_LEN_W-1:0]  axi_arlen;
  logic [2:0]            axi_arsize;
  logic [1:0]            axi_arburst;
  logic                  axi_arlock;
  logic [3:0]            axi_arcache;
  logic [2:0]            axi_arprot;
  logic                  axi_rready;

  // Payloads are carried through untouched, so only a few bits of each are
  // left free; the address keeps bit 31 for the cacheable decode.
  axi_ar_t               fetch_biu_ar;
  axi_ar_t               lsu_biu_ar;
  axi_aw_t               lsu_biu_aw;
  axi_w_t                lsu_biu_w;
  logic [AXI_DATA_W-1:0] axi_rdata;

  function automatic axi_ar_t widen(input logic valid, input request_narrow_t request);
    return '{valid: valid, id: request.id,
             addr: {8'b0, request.memory, 27'b0, request.offset},
             len: request.len, size: request.size};
  endfunction

  assign fetch_biu_ar = widen(fetch_ar_valid, fetch_ar_request);
  assign lsu_biu_ar = widen(lsu_ar_valid, lsu_ar_request);
  assign lsu_biu_aw = widen(lsu_aw_valid, lsu_aw_request);
  assign lsu_biu_w = '{valid: lsu_w_valid, data: AXI_DATA_W'(lsu_w_data),
                       strb: AXI_STRB_W'(lsu_w_strb), last: lsu_w_last};
  assign axi_rdata = AXI_DATA_W'(axi_rdata_low);

  lod_biu dut (.*);

  // Start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  function automatic logic fetch_read_id(input logic [AXI_ID_W-1:0] id);
    return id == AXI_ID_IFETCH0 || id == AXI_ID_IFETCH1 || id == AXI_ID_TLC;
  endfunction

  // Bus channel words, compared whole from cycle to cycle
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [PADDR_W-1:0]    addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [2:0]            size;
  } request_t;

  logic [$bits(request_t)+12-1:0] ar_word;
  logic [$bits(request_t)+12-1:0] aw_word;
  logic [AXI_DATA_W+AXI_STRB_W:0] w_word;
  request_t                       ar_request;
  request_t                       aw_request;

  assign ar_request = '{id: axi_arid, addr: axi_araddr, len: axi_arlen, size: axi_arsize};
  assign aw_request = '{id: axi_awid, addr: axi_awaddr, len: axi_awlen, size: axi_awsize};
  assign ar_word = {ar_request, axi_arburst, axi_arlock, axi_arcache, axi_arprot};
  assign aw_word = {aw_request, axi_awburst, axi_awlock, axi_awcache, axi_awprot};
  assign w_word = {axi_wdata, axi_wstrb, axi_wlast};

  // Requester side: IDs and burst shapes as the units send them, at most
  // DEPTH writes whose data has not finished on the bus, and W data only for
  // a burst whose address was taken or is on offer (held until taken), ending
  // on its last beat; one write is offered at a time
  logic [COUNT_W-1:0]                aw_in_count_q;
  logic [COUNT_W-1:0]                aw_out_count_q;
  logic [COUNT_W-1:0]                w_in_bursts_q;
  logic [COUNT_W-1:0]                w_out_bursts_q;
  logic [AXI_LEN_W-1:0]              w_in_beat_q;
  logic [AXI_LEN_W-1:0]              w_out_beat_q;
  request_t [DEPTH-1:0]              aw_record_q;
  logic                              aw_take;
  logic                              w_take;
  logic                              aw_send;
  logic                              w_send;

  assign aw_take = lsu_biu_aw.valid && biu_lsu_aw_ready;
  assign w_take = lsu_biu_w.valid && biu_lsu_w_ready;
  assign aw_send = axi_awvalid && axi_awready;
  assign w_send = axi_wvalid && axi_wready;

  // An AW on offer stays until taken; W before its AW takes the length on offer
  logic                   aw_offered_q;
  logic [$bits(request_t)-1:0] lsu_aw_word;
  logic [$bits(request_t)-1:0] last_lsu_aw_word_q;

  assign lsu_aw_word = {lsu_biu_aw.id, lsu_biu_aw.addr, lsu_biu_aw.len, lsu_biu_aw.size};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_offered_q <= 1'b0;
    end else begin
      aw_offered_q <= lsu_biu_aw.valid && !biu_lsu_aw_ready;
    end
  end

  always_ff @(posedge clk) begin
    last_lsu_aw_word_q <= lsu_aw_word;
  end

  function automatic logic [AXI_LEN_W-1:0] burst_len(input logic [COUNT_W-1:0] burst);
    return burst != aw_in_count_q ? aw_record_q[burst[DEPTH_W-1:0]].len : lsu_biu_aw.len;
  endfunction

  always_comb begin
    if (rst_n) begin
      if (fetch_biu_ar.valid) assume (fetch_read_id(fetch_biu_ar.id));
      if (lsu_biu_ar.valid) assume (!fetch_read_id(lsu_biu_ar.id));
      if (lsu_biu_aw.valid) begin
        assume ((lsu_biu_aw.id == AXI_ID_WRITEBACK && lsu_biu_aw.len == 8'd3 && lsu_biu_aw.size == 3'd4)
                || (lsu_biu_aw.id == AXI_ID_DEVICE_WRITE && lsu_biu_aw.len == 8'd0 && lsu_biu_aw.size <= 3'd3));
      end
      if (aw_in_count_q - w_out_bursts_q == COUNT_W'(DEPTH)) assume (!aw_take);
      if (lsu_biu_w.valid) begin
        assume (w_in_bursts_q != aw_in_count_q + 1'b1 && (w_in_bursts_q != aw_in_count_q || lsu_biu_aw.valid));
        assume (lsu_biu_w.last == (w_in_beat_q == burst_len(w_in_bursts_q)));
      end
      if (lsu_biu_aw.valid) assume (w_in_bursts_q == aw_in_count_q || w_in_bursts_q == aw_in_count_q + 1'b1);
      if (aw_offered_q) assume (lsu_biu_aw.valid && lsu_aw_word == last_lsu_aw_word_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_in_count_q <= '0;
      aw_out_count_q <= '0;
      w_in_bursts_q <= '0;
      w_out_bursts_q <= '0;
      w_in_beat_q <= '0;
      w_out_beat_q <= '0;
    end else begin
      aw_in_count_q <= aw_in_count_q + COUNT_W'(aw_take);
      aw_out_count_q <= aw_out_count_q + COUNT_W'(aw_send);
      if (w_take) begin
        w_in_beat_q <= lsu_biu_w.last ? '0 : w_in_beat_q + 1'b1;
        w_in_bursts_q <= w_in_bursts_q + COUNT_W'(lsu_biu_w.last);
      end
      if (w_send) begin
        w_out_beat_q <= axi_wlast ? '0 : w_out_beat_q + 1'b1;
        w_out_bursts_q <= w_out_bursts_q + COUNT_W'(axi_wlast);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_record_q[aw_in_count_q[DEPTH_W-1:0]] <= '{id: lsu_biu_aw.id, addr: lsu_biu_aw.addr,
                                                   len: lsu_biu_aw.len, size: lsu_biu_aw.size};
    end
  end


  // Read requests kept per requester, in the order taken
  logic [COUNT_W-1:0]    fetch_in_q;
  logic [COUNT_W-1:0]    fetch_out_q;
  logic [COUNT_W-1:0]    lsu_in_q;
  logic [COUNT_W-1:0]    lsu_out_q;
  request_t [DEPTH-1:0]  fetch_record_q;
  request_t [DEPTH-1:0]  lsu_record_q;
  logic                  ar_send;
  logic                  ar_send_fetch;

  assign ar_send = axi_arvalid && axi_arready;
  assign ar_send_fetch = fetch_read_id(axi_arid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_in_q <= '0;
      fetch_out_q <= '0;
      lsu_in_q <= '0;
      lsu_out_q <= '0;
    end else begin
      fetch_in_q <= fetch_in_q + COUNT_W'(fetch_biu_ar.valid && biu_fetch_ar_ready);
      lsu_in_q <= lsu_in_q + COUNT_W'(lsu_biu_ar.valid && biu_lsu_ar_ready);
      fetch_out_q <= fetch_out_q + COUNT_W'(ar_send && ar_send_fetch);
      lsu_out_q <= lsu_out_q + COUNT_W'(ar_send && !ar_send_fetch);
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_biu_ar.valid && biu_fetch_ar_ready) begin
      fetch_record_q[fetch_in_q[DEPTH_W-1:0]] <= '{id: fetch_biu_ar.id, addr: fetch_biu_ar.addr,
                                                   len: fetch_biu_ar.len, size: fetch_biu_ar.size};
    end
    if (lsu_biu_ar.valid && biu_lsu_ar_ready) begin
      lsu_record_q[lsu_in_q[DEPTH_W-1:0]] <= '{id: lsu_biu_ar.id, addr: lsu_biu_ar.addr,
                                               len: lsu_biu_ar.len, size: lsu_biu_ar.size};
    end
  end

  // Previous cycle
  logic                            was_running_q = 1'b0;
  logic                            ar_stalled_q;
  logic                            aw_stalled_q;
  logic                            w_stalled_q;
  logic [$bits(ar_word)-1:0]       last_ar_word_q;
  logic [$bits(aw_word)-1:0]       last_aw_word_q;
  logic [$bits(w_word)-1:0]        last_w_word_q;
  logic                            r_taken_q;
  logic                            b_taken_q;
  logic [AXI_ID_W-1:0]             last_rid_q;
  logic [AXI_DATA_W-1:0]           last_rdata_q;
  logic [1:0]                      last_rresp_q;
  logic                            last_rlast_q;
  logic [AXI_ID_W-1:0]             last_bid_q;
  logic [1:0]                      last_bresp_q;

  always_ff @(posedge clk) begin
    was_running_q <= rst_n;
    ar_stalled_q <= axi_arvalid && !axi_arready;
    aw_stalled_q <= axi_awvalid && !axi_awready;
    w_stalled_q <= axi_wvalid && !axi_wready;
    last_ar_word_q <= ar_word;
    last_aw_word_q <= aw_word;
    last_w_word_q <= w_word;
    r_taken_q <= axi_rvalid && axi_rready;
    b_taken_q <= axi_bvalid && axi_bready;
    last_rid_q <= axi_rid;
    last_rdata_q <= axi_rdata;
    last_rresp_q <= axi_rresp;
    last_rlast_q <= axi_rlast;
    last_bid_q <= axi_bid;
    last_bresp_q <= axi_bresp;
  end

  // Valid held until ready, with the payload stable
  always_ff @(posedge clk) begin
    if (rst_n && was_running_q) begin
      if (ar_stalled_q) begin
        biu_ar_held: assert (axi_arvalid && ar_word == last_ar_word_q);
      end
      if (aw_stalled_q) begin
        biu_aw_held: assert (axi_awvalid && aw_word == last_aw_word_q);
      end
      if (w_stalled_q) begin
        biu_w_held: assert (axi_wvalid && w_word == last_w_word_q);
      end
    end
  end

  // No request in reset, and no response taken in it
  always_ff @(posedge clk) begin
    if (!rst_n && !was_running_q && !first_q) begin
      biu_reset_quiet: assert (!axi_arvalid && !axi_awvalid && !axi_wvalid && !axi_rready && !axi_bready
                               && !biu_fetch_ar_ready && !biu_lsu_ar_ready && !biu_lsu_aw_ready
                               && !biu_lsu_w_ready && !biu_fetch_r.valid && !biu_lsu_r.valid
                               && !biu_lsu_b.valid && !biu_commit_bus_error);
    end
  end

  // Fixed attributes, and every response taken once out of reset
  always_comb begin
    if (rst_n) begin
      biu_fixed_fields: assert (axi_arburst == AXI_BURST_INCR && axi_awburst == AXI_BURST_INCR
                                && !axi_arlock && !axi_awlock);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && was_running_q) begin
      biu_response_ready: assert (axi_rready && axi_bready);
    end
  end

`ifdef BIU_ORDER
  // Write addresses in the order taken, W bursts in AW order, WLAST on the
  // burst's last beat (the fourth for a line write back)
  always_ff @(posedge clk) begin
    if (rst_n && aw_send) begin
      biu_aw_order: assert (aw_out_count_q != aw_in_count_q
                            && aw_request == aw_record_q[aw_out_count_q[DEPTH_W-1:0]]);
    end
    if (rst_n && w_send) begin
      biu_w_follows_aw: assert (w_out_bursts_q != aw_in_count_q || lsu_biu_aw.valid);
      biu_wlast: assert (axi_wlast == (w_out_beat_q == burst_len(w_out_bursts_q)));
    end
  end

  // Read requests in each requester's order, nothing lost or made up
  always_ff @(posedge clk) begin
    if (rst_n && ar_send) begin
      if (ar_send_fetch) begin
        biu_ar_fetch_order: assert (fetch_out_q != fetch_in_q
                                    && ar_request == fetch_record_q[fetch_out_q[DEPTH_W-1:0]]
                                    && axi_arcache == (axi_araddr >= MEMORY_BASE ? 4'b0011 : 4'b0000));
      end else begin
        biu_ar_lsu_order: assert (lsu_out_q != lsu_in_q
                                  && ar_request == lsu_record_q[lsu_out_q[DEPTH_W-1:0]]
                                  && axi_arprot == 3'b000);
      end
    end
  end

`endif

  // Responses go to the requester that owns the ID, one cycle later and unchanged
  always_ff @(posedge clk) begin
    if (rst_n && was_running_q) begin
      biu_r_route: assert (biu_fetch_r.valid == (r_taken_q && fetch_read_id(last_rid_q))
                           && biu_lsu_r.valid == (r_taken_q && !fetch_read_id(last_rid_q)));
      if (r_taken_q) begin
        biu_r_payload: assert (biu_fetch_r.id == last_rid_q && biu_fetch_r.data == last_rdata_q
                               && biu_fetch_r.resp == last_rresp_q && biu_fetch_r.last == last_rlast_q
                               && biu_lsu_r.id == last_rid_q && biu_lsu_r.data == last_rdata_q);
      end
      biu_b_route: assert (biu_lsu_b.valid == b_taken_q
                           && biu_commit_bus_error == (b_taken_q && last_bresp_q[1]));
      if (b_taken_q) begin
        biu_b_payload: assert (biu_lsu_b.id == last_bid_q && biu_lsu_b.resp == last_bresp_q);
      end
    end
  end

endmodule
