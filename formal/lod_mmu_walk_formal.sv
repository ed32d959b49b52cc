// Formal harness of one page walk; the L2 TLB, the D-cache and the fill port answer freely
module lod_mmu_walk_formal
  import lod_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   start,
  input  logic [VPN_W-1:0]       start_vpn,
  input  logic                   start_itlb,
  input  logic                   start_dtlb,
  input  logic                   merge_itlb,
  input  logic                   merge_dtlb,
  input  logic                   start_bare,
  input  logic                   handover,
  input  logic [ASID_W-1:0]      cfg_asid,
  input  logic [PPN_W+15:0]      cfg_root_ppn,
  input  logic                   tc_enable,
  input  logic [PADDR_W-1:0]     tc_base,
  input  logic [PADDR_W-1:0]     tc_limit,
  input  logic                   bitmap_enable,
  input  logic [PADDR_W-1:0]     bitmap_base,
  input  logic                   flush_event,
  input  logic                   lookup_grant,
  input  logic                   lookup_hit,
  input  tlb_entry_t             lookup_entry,
  input  logic                   write_grant,
  input  logic                   pte_grant,
  input  logic                   pte_response,
  input  logic [XLEN-1:0]        pte_data,
  input  logic                   pte_access_fault,
  input  logic                   fill_grant
);

  localparam int unsigned AGE_W = 5;
  // Start, lookup, compare, three PTE reads of three cycles, write, a bitmap
  // read of three cycles and fill
  localparam int unsigned WALK_BOUND = 16;

  logic                   busy;
  logic [VPN_W-1:0]       walk_vpn;
  logic [ASID_W-1:0]      walk_asid;
  logic                   walk_bare;
  logic                   restarting;
  logic                   requester_itlb;
  logic                   requester_dtlb;
  logic                   pte_bitmap;
  logic                   fill_bitmap_error;
  logic                   lookup_request;
  logic                   write_request;
  tlb_entry_t             write_entry;
  logic                   pte_request;
  logic [PADDR_W-1:0]     pte_address;
  logic                   fill_request;
  tlb_fill_t              fill;
  logic                   fill_itlb;
  logic                   fill_dtlb;

  lod_mmu_walk dut (.*);

  // Start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  // Environment: a walk starts only when the walker is idle, and a PTE read
  // answers only what was sent
  logic pte_outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pte_outstanding_q <= 1'b0;
    end else if (pte_request && pte_grant) begin
      pte_outstanding_q <= 1'b1;
    end else if (pte_response) begin
      pte_outstanding_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (start) assume (!busy);
      if (pte_response) assume (pte_outstanding_q && !(pte_request && pte_grant));
    end
  end

`ifdef WALK_PROGRESS
  // Progress run: every port answers at once and no flush arrives
  always_comb begin
    if (rst_n) begin
      assume (!flush_event);
      assume (!handover);
      assume (lookup_grant == lookup_request);
      assume (pte_grant == pte_request);
      assume (write_grant == write_request);
      assume (fill_grant == fill_request);
      assume (pte_response == pte_outstanding_q);
    end
  end
`endif

  // Walks started against fills delivered
  logic [1:0]        open_walks_q;
  logic [AGE_W-1:0]  age_q;
  logic              stale_q;
  logic              fill_done;
  logic              walk_end;
  logic [VPN_W-1:0]  start_vpn_q;
  logic              bitmap_open_q;
  logic              bitmap_sent_fresh_q;
  logic              bitmap_fresh_q;

  assign fill_done = fill_request && fill_grant;
  assign walk_end = fill_done || (restarting && handover);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_walks_q <= '0;
      age_q <= '0;
      stale_q <= 1'b0;
      bitmap_open_q <= 1'b0;
      bitmap_sent_fresh_q <= 1'b0;
      bitmap_fresh_q <= 1'b0;
    end else begin
      open_walks_q <= open_walks_q + 2'(start) - 2'(walk_end);
      if (start) begin
        age_q <= '0;
      end else if (busy && age_q != '1) begin
        age_q <= age_q + 1'b1;
      end

      // A flush makes every lookup so far stale until a lookup is granted after it
      if (flush_event) begin
        stale_q <= 1'b1;
      end else if (lookup_request && lookup_grant) begin
        stale_q <= 1'b0;
      end

      // A bitmap bit counts only when its read was sent after the last lookup
      // and flush and came back before the next ones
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
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      start_vpn_q <= start_vpn;
    end
  end

  always_comb begin
    if (rst_n) begin
      // Every accepted request gets exactly one fill, or is handed over
      walk_one_fill: assert (open_walks_q <= 2'd1 && busy == (open_walks_q == 2'd1)
                             && !(walk_end && open_walks_q == 2'd0));
      if (busy) begin
        walk_vpn_kept: assert (walk_vpn == start_vpn_q && fill.vpn == start_vpn_q);
      end

      // No fill from a lookup older than the last flush
      if (fill_request) begin
        walk_no_stale_fill: assert (!stale_q && !flush_event);
      end
      if (write_request) begin
        walk_no_stale_write: assert (!stale_q && !flush_event);
      end

      // A good DTLB fill carries a bitmap bit read after the last lookup and flush
      if (fill_request && fill_dtlb && bitmap_enable && !fill.page_fault && !fill.access_fault) begin
        walk_bitmap_fresh: assert (bitmap_fresh_q);
      end
      if (fill_request && fill.entry.translated) begin
        walk_translated_read: assert (bitmap_fresh_q && !fill_bitmap_error);
      end

      // No PTE read inside the translation cache range
      if (pte_request && !pte_bitmap) begin
        walk_no_tc_read: assert (!(tc_enable && pte_address >= tc_base && pte_address <= tc_limit));
      end

      // One request at a time on each port
      walk_one_port: assert (2'(lookup_request) + 2'(write_request) + 2'(pte_request) + 2'(fill_request) <= 2'd1
                             && !(pte_request && pte_outstanding_q));
    end
  end

`ifdef WALK_PROGRESS
  always_comb begin
    if (rst_n && busy) begin
      walk_progress: assert (age_q < AGE_W'(WALK_BOUND));
    end
  end
`endif

endmodule
