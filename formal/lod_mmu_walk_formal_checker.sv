// Simulation twins of the page walk proof
module lod_mmu_walk_formal_checker
  import lod_pkg::*;
(
  input  logic               clk,
  input  logic               rst_n,
  input  logic               start,
  input  logic [VPN_W-1:0]   start_vpn,
  input  logic               flush_event,
  input  logic               busy,
  input  logic [VPN_W-1:0]   walk_vpn,
  input  logic               restarting,
  input  logic               handover,
  input  logic               tc_enable,
  input  logic [PADDR_W-1:0] tc_base,
  input  logic [PADDR_W-1:0] tc_limit,
  input  logic               bitmap_enable,
  input  logic               lookup_request,
  input  logic               lookup_grant,
  input  logic               write_request,
  input  logic               write_grant,
  input  logic               pte_request,
  input  logic               pte_grant,
  input  logic [PADDR_W-1:0] pte_address,
  input  logic               pte_bitmap,
  input  logic               pte_response,
  input  logic               fill_request,
  input  logic               fill_grant,
  input  logic               fill_dtlb,
  input  logic               fill_bitmap_error,
  /* verilator lint_off UNUSEDSIGNAL */
  input  tlb_fill_t          fill
  /* verilator lint_on UNUSEDSIGNAL */
);

  // Start, lookup, compare, three PTE reads of three cycles, write, a bitmap
  // read of three cycles and fill
  localparam int unsigned WALK_BOUND = 16;

  logic              pte_outstanding_q;
  logic [1:0]        open_walks_q;
  logic              stale_q;
  logic              flushed_q;
  logic [4:0]        own_cycles_q;
  logic [VPN_W-1:0]  start_vpn_q;
  logic              fill_done;
  logic              walk_end;
  logic              waiting;
  logic              bitmap_open_q;
  logic              bitmap_sent_fresh_q;
  logic              bitmap_fresh_q;

  assign fill_done = fill_request && fill_grant;
  assign walk_end = fill_done || (restarting && handover);

  // Cycles in which a port keeps the walk waiting do not count
  assign waiting = (lookup_request && !lookup_grant) || (pte_request && !pte_grant)
                || (pte_outstanding_q && !pte_response) || (write_request && !write_grant)
                || (fill_request && !fill_grant);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pte_outstanding_q <= 1'b0;
      open_walks_q <= '0;
      stale_q <= 1'b0;
      flushed_q <= 1'b0;
      own_cycles_q <= '0;
      bitmap_open_q <= 1'b0;
      bitmap_sent_fresh_q <= 1'b0;
      bitmap_fresh_q <= 1'b0;
    end else begin
      if (pte_request && pte_grant) begin
        bitmap_open_q <= pte_bitmap;
        bitmap_sent_fresh_q <= !stale_q && !flush_event;
      end else if (flush_event) begin
        bitmap_sent_fresh_q <= 1'b0;
      end
      if (flush_event || (lookup_request && lookup_grant)) begin
        bitmap_fresh_q <= 1'b0;
      end else if (pte_response && bitmap_open_q) begin
        bitmap_fresh_q <= bitmap_sent_fresh_q;
      end

      if (pte_request && pte_grant) begin
        pte_outstanding_q <= 1'b1;
      end else if (pte_response) begin
        pte_outstanding_q <= 1'b0;
      end
      open_walks_q <= open_walks_q + 2'(start) - 2'(walk_end);
      if (flush_event) begin
        stale_q <= 1'b1;
      end else if (lookup_request && lookup_grant) begin
        stale_q <= 1'b0;
      end
      if (start) begin
        flushed_q <= flush_event;
        own_cycles_q <= '0;
      end else begin
        flushed_q <= flushed_q || flush_event;
        if (busy && !waiting && own_cycles_q != '1) begin
          own_cycles_q <= own_cycles_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      start_vpn_q <= start_vpn;
    end
  end

  // Requester and port side
  walk_start_idle: assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
  walk_pte_answered: assert property (@(posedge clk) disable iff (!rst_n)
    pte_response |-> pte_outstanding_q && !(pte_request && pte_grant));

  // Walker
  walk_one_fill: assert property (@(posedge clk) disable iff (!rst_n)
    open_walks_q <= 2'd1 && busy == (open_walks_q == 2'd1) && !(walk_end && open_walks_q == 2'd0));
  walk_vpn_kept: assert property (@(posedge clk) disable iff (!rst_n)
    busy |-> walk_vpn == start_vpn_q && fill.vpn == start_vpn_q);
  walk_no_stale_fill: assert property (@(posedge clk) disable iff (!rst_n)
    fill_request |-> !stale_q && !flush_event);
  walk_no_stale_write: assert property (@(posedge clk) disable iff (!rst_n)
    write_request |-> !stale_q && !flush_event);
  walk_bitmap_fresh: assert property (@(posedge clk) disable iff (!rst_n)
    fill_request && fill_dtlb && bitmap_enable && !fill.page_fault && !fill.access_fault |-> bitmap_fresh_q);
  walk_translated_read: assert property (@(posedge clk) disable iff (!rst_n)
    fill_request && fill.entry.translated |-> bitmap_fresh_q && !fill_bitmap_error);
  walk_no_tc_read: assert property (@(posedge clk) disable iff (!rst_n)
    pte_request && !pte_bitmap |-> !(tc_enable && pte_address >= tc_base && pte_address <= tc_limit));
  walk_one_port: assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0({lookup_request, write_request, pte_request, fill_request}) && !(pte_request && pte_outstanding_q));
  walk_progress: assert property (@(posedge clk) disable iff (!rst_n)
    busy && !flushed_q && !flush_event |-> own_cycles_q < 5'(WALK_BOUND));

endmodule

bind lod_mmu_walk lod_mmu_walk_formal_checker u_walk_formal_checker (.*);
