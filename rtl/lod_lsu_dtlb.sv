// Data TLB: fully associative 4 KB entries in flops with one lookup port per
// pipe. Fills replace round robin and are ignored when the page is already
// present, so two pipes that missed on one page install it once. Bare entries
// (identity pages that carry only the translated-page bit while data
// translation is off) match bare lookups only, and translated entries
// translated lookups only.
module lod_lsu_dtlb
  import lod_pkg::*;
#(
  parameter int unsigned ENTRIES = 64,
  localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic [ASID_W-1:0]             asid,
  input  logic [NUM_LS-1:0][VPN_W-1:0]  lookup_vpn_e2,
  input  logic [NUM_LS-1:0]             lookup_bare_e2,
  output logic [NUM_LS-1:0]             lookup_hit_e2,
  output tlb_entry_t [NUM_LS-1:0]       lookup_entry_e2,
  input  tlb_fill_t                     fill,
  input  tlb_flush_t                    flush
);

  tlb_entry_t [ENTRIES-1:0] entry_q;
  logic [ENTRIES-1:0]       valid_q;
  logic [INDEX_W-1:0]       victim_q;

  // Lookup
  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      lookup_hit_e2[p] = 1'b0;
      lookup_entry_e2[p] = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (valid_q[i] && entry_q[i].vpn == lookup_vpn_e2[p]
            && entry_q[i].bare == lookup_bare_e2[p]
            && (entry_q[i].global_page || entry_q[i].asid == asid)) begin
          lookup_hit_e2[p] = 1'b1;
          lookup_entry_e2[p] = lookup_entry_e2[p] | entry_q[i];
        end
      end
    end
  end

  // Fill and flush
  logic fill_present;
  logic fill_install;
  logic [ENTRIES-1:0] flush_match;

  always_comb begin
    fill_present = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (valid_q[i] && entry_q[i].vpn == fill.vpn && entry_q[i].bare == fill.entry.bare
          && (entry_q[i].global_page || entry_q[i].asid == fill.entry.asid)) begin
        fill_present = 1'b1;
      end
    end
  end

  assign fill_install = fill.valid && !fill.page_fault && !fill.access_fault
                        && !fill_present && !flush.valid;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      flush_match[i] = flush.valid
                       && (flush.all_addresses || entry_q[i].vpn == flush.vpn)
                       && (flush.all_asids
                           || (!entry_q[i].global_page && entry_q[i].asid == flush.asid));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      victim_q <= '0;
    end else begin
      if (flush.valid) begin
        valid_q <= valid_q & ~flush_match;
      end else if (fill_install) begin
        valid_q[victim_q] <= 1'b1;
        victim_q <= victim_q + INDEX_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_install) begin
      entry_q[victim_q] <= fill.entry;
      entry_q[victim_q].vpn <= fill.vpn;
      entry_q[victim_q].valid <= 1'b1;
    end
  end

endmodule
