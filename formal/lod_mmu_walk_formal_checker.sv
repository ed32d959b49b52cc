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
  input  logic               lookup_request,
  input  logic               lookup_grant,
  input  logic               write_request,
  input  logic               write_grant,
  input  logic               pte_request,
  input  logic               pte_grant,
  input  logic               pte_response,
  input  logic               fill_request,
  input  logic               fill_grant,
  /* verilator lint_off UNUSEDSIGNAL */
  input  tlb_fill_t          fill
  /* verilator lint_on UNUSEDSIGNAL */
);

  // Start, lookup, compare, three PTE reads of three cycles, write and fill
  localparam int unsigned WALK_BOUND = 13;

  logic              pte_outstanding_q;
  logic [1:0]        open_walks_q;
  logic              stale_q;
  logic              flushed_q;
  logic [4:0]        own_cycles_q;
  logic [VPN_W-1:0]  start_vpn_q;
  logic              fill_done;
  logic              waiting;

  assign fill_done = fill_request && fill_grant;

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
    end else begin
      if (pte_request && pte_grant) begin
        pte_outstanding_q <= 1'b1;
      end else if (pte_response) begin
        pte_outstanding_q <= 1'b0;
      end
      open_walks_q <= open_walks_q + 2'(start) - 2'(fill_done);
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
    open_walks_q <= 2'd1 && busy == (open_walks_q == 2'd1) && !(fill_done && open_walks_q == 2'd0));
  walk_vpn_kept: assert property (@(posedge clk) disable iff (!rst_n)
    busy |-> walk_vpn == start_vpn_q && fill.vpn == start_vpn_q);
  walk_no_stale_fill: assert property (@(posedge clk) disable iff (!rst_n)
    fill_request |-> !stale_q && !flush_event);
  walk_no_stale_write: assert property (@(posedge clk) disable iff (!rst_n)
    write_request |-> !stale_q && !flush_event);
  walk_one_port: assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0({lookup_request, write_request, pte_request, fill_request}) && !(pte_request && pte_outstanding_q));
  walk_progress: assert property (@(posedge clk) disable iff (!rst_n)
    busy && !flushed_q && !flush_event |-> own_cycles_q < 5'(WALK_BOUND));

endmodule

bind lod_mmu_walk lod_mmu_walk_formal_checker u_walk_formal_checker (.*);
