// Unit-side handshake and routing checks of the bus interface
/* verilator lint_off UNUSEDSIGNAL */
// A checker watches only part of each bus it is given
module lod_biu_checker
  import lod_pkg::*;
(
  input  logic     clk,
  input  logic     rst_n,
  input  axi_ar_t  fetch_biu_ar,
  input  logic     biu_fetch_ar_ready,
  input  axi_r_t   biu_fetch_r,
  input  axi_ar_t  lsu_biu_ar,
  input  logic     biu_lsu_ar_ready,
  input  axi_r_t   biu_lsu_r,
  input  axi_aw_t  lsu_biu_aw,
  input  logic     biu_lsu_aw_ready,
  input  axi_w_t   lsu_biu_w,
  input  logic     biu_lsu_w_ready,
  input  axi_b_t   biu_lsu_b,
  input  logic     biu_commit_bus_error,
  input  logic     axi_arvalid,
  input  logic     axi_arready,
  input  logic     axi_awvalid,
  input  logic     axi_awready,
  input  logic     axi_wvalid,
  input  logic     axi_wready,
  input  logic     axi_bvalid,
  input  logic     axi_bready,
  input  logic [1:0] axi_bresp
);

  // Requests in the skid buffers and the AR register
  localparam int unsigned MAX_READS_HELD = 5;
  localparam int unsigned MAX_WRITES_HELD = 2;

  function automatic bit fetch_read_id(input logic [AXI_ID_W-1:0] id);
    return id == AXI_ID_IFETCH0 || id == AXI_ID_IFETCH1 || id == AXI_ID_TLC;
  endfunction

  // Units hold a request until we take it
  fetch_ar_held: assert property (@(posedge clk) disable iff (!rst_n)
    fetch_biu_ar.valid && !biu_fetch_ar_ready |=> fetch_biu_ar.valid && $stable(fetch_biu_ar));
  lsu_ar_held: assert property (@(posedge clk) disable iff (!rst_n)
    lsu_biu_ar.valid && !biu_lsu_ar_ready |=> lsu_biu_ar.valid && $stable(lsu_biu_ar));
  lsu_aw_held: assert property (@(posedge clk) disable iff (!rst_n)
    lsu_biu_aw.valid && !biu_lsu_aw_ready |=> lsu_biu_aw.valid && $stable(lsu_biu_aw));
  lsu_w_held: assert property (@(posedge clk) disable iff (!rst_n)
    lsu_biu_w.valid && !biu_lsu_w_ready |=> lsu_biu_w.valid && $stable(lsu_biu_w));

  // IDs and burst shapes per requester
  fetch_ar_ids: assert property (@(posedge clk) disable iff (!rst_n)
    fetch_biu_ar.valid |-> fetch_read_id(fetch_biu_ar.id));
  lsu_ar_ids: assert property (@(posedge clk) disable iff (!rst_n)
    lsu_biu_ar.valid |-> !fetch_read_id(lsu_biu_ar.id) && lsu_biu_ar.id != 4'd14 && lsu_biu_ar.id != 4'd15);
  lsu_aw_shape: assert property (@(posedge clk) disable iff (!rst_n)
    lsu_biu_aw.valid |-> (lsu_biu_aw.id == AXI_ID_WRITEBACK && lsu_biu_aw.len == 8'd3 && lsu_biu_aw.size == 3'd4)
                      || (lsu_biu_aw.id == AXI_ID_DEVICE_WRITE && lsu_biu_aw.len == 8'd0 && lsu_biu_aw.size <= 3'd3));

  // Nothing accepted or returned in reset
  reset_quiet: assert property (@(posedge clk)
    !rst_n |-> !biu_fetch_ar_ready && !biu_lsu_ar_ready && !biu_lsu_aw_ready && !biu_lsu_w_ready
               && !biu_fetch_r.valid && !biu_lsu_r.valid && !biu_lsu_b.valid && !biu_commit_bus_error);

  // Routing
  fetch_r_ids: assert property (@(posedge clk) disable iff (!rst_n)
    biu_fetch_r.valid |-> fetch_read_id(biu_fetch_r.id) && !biu_lsu_r.valid);
  lsu_r_ids: assert property (@(posedge clk) disable iff (!rst_n)
    biu_lsu_r.valid |-> !fetch_read_id(biu_lsu_r.id));
  bus_error_cause: assert property (@(posedge clk) disable iff (!rst_n)
    biu_commit_bus_error |-> $past(axi_bvalid && axi_bready && axi_bresp[1]) && biu_lsu_b.valid);

  // Requests are neither lost nor duplicated
  int unsigned reads_held_q;
  int unsigned aw_held_q;
  int unsigned w_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_held_q <= 0;
      aw_held_q <= 0;
      w_held_q <= 0;
    end else begin
      reads_held_q <= reads_held_q
                    + 32'(fetch_biu_ar.valid && biu_fetch_ar_ready)
                    + 32'(lsu_biu_ar.valid && biu_lsu_ar_ready)
                    - 32'(axi_arvalid && axi_arready);
      aw_held_q <= aw_held_q + 32'(lsu_biu_aw.valid && biu_lsu_aw_ready) - 32'(axi_awvalid && axi_awready);
      w_held_q <= w_held_q + 32'(lsu_biu_w.valid && biu_lsu_w_ready) - 32'(axi_wvalid && axi_wready);
    end
  end

  reads_held_bound: assert property (@(posedge clk) disable iff (!rst_n)
    reads_held_q <= MAX_READS_HELD && (reads_held_q != 0 || !axi_arvalid));
  aw_held_bound: assert property (@(posedge clk) disable iff (!rst_n)
    aw_held_q <= MAX_WRITES_HELD && (aw_held_q != 0 || !axi_awvalid));
  w_held_bound: assert property (@(posedge clk) disable iff (!rst_n)
    w_held_q <= MAX_WRITES_HELD && (w_held_q != 0 || !axi_wvalid));

endmodule

bind lod_biu lod_biu_checker u_biu_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .fetch_biu_ar         (fetch_biu_ar),
  .biu_fetch_ar_ready   (biu_fetch_ar_ready),
  .biu_fetch_r          (biu_fetch_r),
  .lsu_biu_ar           (lsu_biu_ar),
  .biu_lsu_ar_ready     (biu_lsu_ar_ready),
  .biu_lsu_r            (biu_lsu_r),
  .lsu_biu_aw           (lsu_biu_aw),
  .biu_lsu_aw_ready     (biu_lsu_aw_ready),
  .lsu_biu_w            (lsu_biu_w),
  .biu_lsu_w_ready      (biu_lsu_w_ready),
  .biu_lsu_b            (biu_lsu_b),
  .biu_commit_bus_error (biu_commit_bus_error),
  .axi_arvalid          (axi_arvalid),
  .axi_arready          (axi_arready),
  .axi_awvalid          (axi_awvalid),
  .axi_awready          (axi_awready),
  .axi_wvalid           (axi_wvalid),
  .axi_wready           (axi_wready),
  .axi_bvalid           (axi_bvalid),
  .axi_bready           (axi_bready),
  .axi_bresp            (axi_bresp)
);
