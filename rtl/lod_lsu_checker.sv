// Assertions of the load/store unit, bound into every lod_lsu instance
module lod_lsu_checker
  import lod_pkg::*;
#(
  parameter int unsigned MSHR_ENTRIES = NUM_MSHRS + 2,
  localparam int unsigned LINE_W = PADDR_W - LINE_OFFSET_W
) (
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic                               runahead_active,
  input  axi_ar_t                            lsu_biu_ar,
  input  logic                               biu_lsu_ar_ready,
  input  axi_aw_t                            lsu_biu_aw,
  input  logic                               biu_lsu_aw_ready,
  input  axi_w_t                             lsu_biu_w,
  input  logic                               biu_lsu_w_ready,
  input  logic [NUM_LS-1:0]                  sb_alloc_valid_e3,
  input  logic                               sb_head_pop,
  input  logic                               sb_head_ready,
  input  logic [SB_INDEX_W:0]                sb_free_count,
  input  logic [SB_ENTRIES-1:0]              sb_valid,
  input  logic [SB_ENTRIES-1:0]              sb_committed,
  input  logic [SB_INDEX_W-1:0]              sb_head,
  input  logic [SB_INDEX_W:0]                sb_count,
  input  logic [MSHR_ENTRIES-1:0][2:0]       mshr_state,
  input  logic [MSHR_ENTRIES-1:0][LINE_W-1:0] mshr_line,
  input  logic                               wb_busy,
  input  logic [LINE_W-1:0]                  wb_line,
  input  logic [NUM_LS-1:0]                  engine_port_read,
  input  logic [NUM_LS-1:0]                  array_write
);

  // Bus handshakes: a valid stays with its payload until taken
  property p_held(logic valid, logic ready, logic [AXI_DATA_W+PADDR_W+31:0] payload);
    @(posedge clk) disable iff (!rst_n)
      valid && !ready |=> valid && $stable(payload);
  endproperty

  a_ar_held: assert property (p_held(lsu_biu_ar.valid, biu_lsu_ar_ready,
                                     (AXI_DATA_W+PADDR_W+32)'({lsu_biu_ar.id, lsu_biu_ar.addr,
                                                               lsu_biu_ar.len, lsu_biu_ar.size})))
    else $error("AR changed before it was taken");
  a_aw_held: assert property (p_held(lsu_biu_aw.valid, biu_lsu_aw_ready,
                                     (AXI_DATA_W+PADDR_W+32)'({lsu_biu_aw.id, lsu_biu_aw.addr,
                                                               lsu_biu_aw.len, lsu_biu_aw.size})))
    else $error("AW changed before it was taken");
  a_w_held: assert property (p_held(lsu_biu_w.valid, biu_lsu_w_ready,
                                    (AXI_DATA_W+PADDR_W+32)'({lsu_biu_w.data, lsu_biu_w.strb,
                                                              lsu_biu_w.last})))
    else $error("W changed before it was taken");

  // No bus request comes out of reset
  a_reset_quiet: assert property (@(posedge clk)
      !rst_n |-> !lsu_biu_ar.valid && !lsu_biu_aw.valid && !lsu_biu_w.valid)
    else $error("bus valid during reset");

  // Store buffer occupancy and order
  logic [SB_INDEX_W:0] valid_count;
  logic                order_ok;

  always_comb begin
    logic seen_gated;
    valid_count = '0;
    seen_gated = 1'b0;
    order_ok = 1'b1;
    for (int i = 0; i < SB_ENTRIES; i++) begin
      valid_count = valid_count + (SB_INDEX_W+1)'(sb_valid[i]);
    end
    for (int k = 0; k < SB_ENTRIES; k++) begin
      logic [SB_INDEX_W-1:0] slot;
      slot = sb_head + SB_INDEX_W'(k);
      if (sb_valid[slot] && !sb_committed[slot]) begin
        seen_gated = 1'b1;
      end else if (sb_valid[slot] && sb_committed[slot] && seen_gated) begin
        order_ok = 1'b0;
      end
    end
  end

  a_sb_count: assert property (@(posedge clk) disable iff (!rst_n)
      valid_count == sb_count && sb_free_count == (SB_INDEX_W+1)'(SB_ENTRIES) - sb_count)
    else $error("store buffer count differs from its valid entries");

  a_sb_order: assert property (@(posedge clk) disable iff (!rst_n) order_ok)
    else $error("a committed store buffer entry is younger than a gated one");

  a_sb_drain_committed: assert property (@(posedge clk) disable iff (!rst_n)
      sb_head_pop |-> sb_head_ready)
    else $error("store buffer drained an entry that is gated or has no data");

  a_sb_no_runahead: assert property (@(posedge clk) disable iff (!rst_n)
      runahead_active |-> !(|sb_alloc_valid_e3))
    else $error("a runahead store entered the store buffer");

  // One MSHR per line, and no refill read while its line is being written back
  logic mshr_unique;
  always_comb begin
    mshr_unique = 1'b1;
    for (int a = 0; a < MSHR_ENTRIES; a++) begin
      for (int b = a + 1; b < MSHR_ENTRIES; b++) begin
        if (mshr_state[a] != '0 && mshr_state[b] != '0 && mshr_line[a] == mshr_line[b]) begin
          mshr_unique = 1'b0;
        end
      end
    end
  end

  a_mshr_unique: assert property (@(posedge clk) disable iff (!rst_n) mshr_unique)
    else $error("two MSHRs hold one line");

  a_refill_after_writeback: assert property (@(posedge clk) disable iff (!rst_n)
      lsu_biu_ar.valid && lsu_biu_ar.len != '0 && wb_busy
      |-> lsu_biu_ar.addr[PADDR_W-1:LINE_OFFSET_W] != wb_line)
    else $error("refill read of a line whose writeback has no response");

  // A registered array write owns the port in its cycle
  a_write_port_free: assert property (@(posedge clk) disable iff (!rst_n)
      |array_write |-> !(|engine_port_read))
    else $error("fill engine read in the cycle of a registered array write");

endmodule

bind lod_lsu lod_lsu_checker u_lsu_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .runahead_active   (runahead_ctrl.active),
  .lsu_biu_ar        (lsu_biu_ar),
  .biu_lsu_ar_ready  (biu_lsu_ar_ready),
  .lsu_biu_aw        (lsu_biu_aw),
  .biu_lsu_aw_ready  (biu_lsu_aw_ready),
  .lsu_biu_w         (lsu_biu_w),
  .biu_lsu_w_ready   (biu_lsu_w_ready),
  .sb_alloc_valid_e3 (sb_alloc_valid_e3),
  .sb_head_pop       (sb_head_pop),
  .sb_head_ready     (sb_head_ready),
  .sb_free_count     (sb_free_count),
  .sb_valid          (u_sb.valid_q),
  .sb_committed      (u_sb.committed_q),
  .sb_head           (u_sb.head_q),
  .sb_count          (u_sb.count_q),
  .mshr_state        (u_miss.state_q),
  .mshr_line         (u_miss.line_q),
  .wb_busy           (u_miss.wb_busy),
  .wb_line           (u_miss.wb_line_q),
  .engine_port_read  (u_write.engine_port_read),
  .array_write       (u_write.write_port_q)
);
