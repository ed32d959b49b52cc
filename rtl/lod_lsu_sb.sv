// Gated store buffer: a circular queue in program order. Stores write address
// and mask in E3 (LS0 before LS1) and data in E5; commit marks the gated
// entries of one region, discard and kills cut the tail back, and the drain
// takes committed entries from the head. Loads pick the youngest entry by
// virtual address in E2 and compare physical addresses with every entry in E3.
module lod_lsu_sb
  import lod_pkg::*;
#(
  localparam int unsigned DWORD_W = PADDR_W - 3,
  localparam int unsigned VINDEX_W = 11
) (
  input  logic                              clk,
  input  logic                              rst_n,

  // E3 allocation in slot order
  input  logic [NUM_LS-1:0]                 alloc_valid_e3,
  input  logic [NUM_LS-1:0][DWORD_W-1:0]    alloc_dword_e3,
  input  logic [NUM_LS-1:0][VINDEX_W-1:0]   alloc_vindex_e3,
  input  logic [NUM_LS-1:0][7:0]            alloc_mask_e3,
  input  logic [NUM_LS-1:0]                 alloc_device_e3,
  input  logic [NUM_LS-1:0][1:0]            alloc_size_e3,
  input  logic [REGION_W-1:0]               alloc_region_e3,
  output logic [NUM_LS-1:0][SB_INDEX_W-1:0] alloc_index_e3,
  output logic [SB_INDEX_W:0]               free_count,

  // E5 data
  input  logic [NUM_LS-1:0]                 data_valid_e5,
  input  logic [NUM_LS-1:0][SB_INDEX_W-1:0] data_index_e5,
  input  logic [NUM_LS-1:0][XLEN-1:0]       data_e5,
  input  logic [NUM_LS-1:0]                 data_invalid_e5,

  // Commit, discard and kills
  input  logic                              commit,
  input  logic [REGION_W-1:0]               commit_region,
  input  logic                              discard_gated,
  input  logic                              cut_tail,
  input  logic [SB_INDEX_W-1:0]             cut_index,

  // E2 pick by virtual address
  input  logic [NUM_LS-1:0][VINDEX_W-1:0]   pick_vindex_e2,
  input  logic [NUM_LS-1:0][7:0]            pick_mask_e2,
  output logic [NUM_LS-1:0]                 pick_valid_e2,
  output logic [NUM_LS-1:0][SB_INDEX_W-1:0] pick_index_e2,

  // E3 physical check
  input  logic [NUM_LS-1:0][DWORD_W-1:0]    check_dword_e3,
  input  logic [NUM_LS-1:0][7:0]            check_mask_e3,
  input  logic [NUM_LS-1:0][VINDEX_W-1:0]   check_vindex_e3,
  output logic [NUM_LS-1:0][SB_ENTRIES-1:0] check_overlap_e3,
  output logic [NUM_LS-1:0][SB_ENTRIES-1:0] check_synonym_e3,

  // Entry state for forwarding and pending loads
  output logic [SB_ENTRIES-1:0]             entry_data_valid,
  output logic [SB_ENTRIES-1:0]             entry_data_invalid,
  output logic [SB_ENTRIES-1:0][XLEN-1:0]   entry_data,
  output logic [SB_ENTRIES-1:0][7:0]        entry_mask,
  output logic [SB_ENTRIES-1:0]             entry_freed,
  output logic [SB_ENTRIES-1:0]             entry_gated,

  // Drain
  output logic                              head_ready,
  output logic [DWORD_W-1:0]                head_dword,
  output logic [VINDEX_W-1:0]               head_vindex,
  output logic [7:0]                        head_mask,
  output logic [XLEN-1:0]                   head_data,
  output logic                              head_device,
  output logic [1:0]                        head_size,
  input  logic                              head_pop,

  output logic                              empty,
  output logic                              committed_empty,
  output logic [SB_ENTRIES-1:0]             committed_lines_valid,
  output logic [SB_ENTRIES-1:0][DWORD_W-1:0] committed_dword
);

  typedef struct packed {
    logic [DWORD_W-1:0]   dword;
    logic [VINDEX_W-1:0]  vindex;
    logic [7:0]           mask;
    logic                 device;
    logic [1:0]           size;
    logic [REGION_W-1:0]  region;
  } sb_addr_t;

  logic [SB_ENTRIES-1:0]              valid_q;
  logic [SB_ENTRIES-1:0]              committed_q;
  logic [SB_ENTRIES-1:0]              data_valid_q;
  logic [SB_ENTRIES-1:0]              data_invalid_q;
  sb_addr_t [SB_ENTRIES-1:0]          addr_q;
  logic [SB_ENTRIES-1:0][XLEN-1:0]    data_q;
  logic [SB_INDEX_W-1:0]              head_q;
  logic [SB_INDEX_W-1:0]              tail_q;
  logic [SB_INDEX_W:0]                count_q;

  // Allocation indices
  assign alloc_index_e3[0] = tail_q;
  assign alloc_index_e3[1] = tail_q + SB_INDEX_W'(alloc_valid_e3[0]);
  assign free_count = (SB_INDEX_W+1)'(SB_ENTRIES) - count_q;

  // Commit applies before discard; gated entries always form the tail
  logic [SB_ENTRIES-1:0] commit_now;
  logic [SB_ENTRIES-1:0] committed_next;
  logic [SB_ENTRIES-1:0] keep;
  logic [SB_INDEX_W-1:0] discard_tail;
  logic                  discard_any;

  always_comb begin
    for (int i = 0; i < SB_ENTRIES; i++) begin
      commit_now[i] = commit && valid_q[i] && !committed_q[i] && addr_q[i].region == commit_region;
    end
    committed_next = committed_q | commit_now;
  end

  // Oldest gated entry after this cycle's commit. The gated entries are the
  // last ones before the tail, so we count them instead of searching from the
  // head, which was a 32-deep priority chain behind the commit.
  logic [SB_ENTRIES-1:0] gated_next;
  logic [SB_INDEX_W:0]   gated_count;

  always_comb begin
    gated_next = valid_q & ~committed_next;
    gated_count = '0;
    for (int i = 0; i < SB_ENTRIES; i++) begin
      gated_count = gated_count + (SB_INDEX_W + 1)'(gated_next[i]);
    end
    discard_any = |gated_next;
    discard_tail = tail_q - gated_count[SB_INDEX_W-1:0];
  end

  // New tail and the entries that stay
  logic [SB_INDEX_W-1:0] tail_next;
  logic                  pop;

  assign pop = head_pop && valid_q[head_q];

  logic cut;

  always_comb begin
    tail_next = tail_q;
    cut = 1'b0;
    if (discard_gated && discard_any) begin
      tail_next = discard_tail;
      cut = 1'b1;
    end else if (cut_tail) begin
      tail_next = cut_index;
      cut = 1'b1;
    end
    for (int i = 0; i < SB_ENTRIES; i++) begin
      logic [SB_INDEX_W-1:0] offset;
      logic [SB_INDEX_W-1:0] limit;
      offset = SB_INDEX_W'(i) - head_q;
      limit = tail_next - head_q;
      keep[i] = valid_q[i] && (!cut || offset < limit);
    end
  end

  // The entries form one run from the head, so a cut keeps exactly the entries
  // up to its new tail. A subtraction is much shorter than counting keep.
  logic [SB_INDEX_W:0] kept_count;
  assign kept_count = cut ? {1'b0, tail_next - head_q} : count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      committed_q <= '0;
      data_valid_q <= '0;
      data_invalid_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
    end else begin
      logic [SB_ENTRIES-1:0] valid_next;
      logic [SB_INDEX_W-1:0] tail_alloc;
      logic [SB_INDEX_W:0]   count_next;
      valid_next = keep;
      count_next = kept_count;
      if (pop) begin
        valid_next[head_q] = 1'b0;
        count_next = count_next - (SB_INDEX_W+1)'(keep[head_q]);
      end
      tail_alloc = tail_next;
      for (int p = 0; p < NUM_LS; p++) begin
        if (alloc_valid_e3[p]) begin
          valid_next[tail_alloc] = 1'b1;
          tail_alloc = tail_alloc + SB_INDEX_W'(1);
          count_next = count_next + (SB_INDEX_W+1)'(1);
        end
      end
      valid_q <= valid_next;
      committed_q <= committed_next & valid_next;
      for (int p = 0; p < NUM_LS; p++) begin
        if (alloc_valid_e3[p]) begin
          committed_q[alloc_index_e3[p]] <= 1'b0;
          data_valid_q[alloc_index_e3[p]] <= 1'b0;
          data_invalid_q[alloc_index_e3[p]] <= 1'b0;
        end
        if (data_valid_e5[p]) begin
          data_valid_q[data_index_e5[p]] <= 1'b1;
          data_invalid_q[data_index_e5[p]] <= data_invalid_e5[p];
        end
      end
      tail_q <= tail_alloc;
      count_q <= count_next;
      if (pop) begin
        head_q <= head_q + SB_INDEX_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_LS; p++) begin
      if (alloc_valid_e3[p]) begin
        addr_q[alloc_index_e3[p]] <= '{
          dword: alloc_dword_e3[p],
          vindex: alloc_vindex_e3[p],
          mask: alloc_mask_e3[p],
          device: alloc_device_e3[p],
          size: alloc_size_e3[p],
          region: alloc_region_e3
        };
      end
      if (data_valid_e5[p]) begin
        data_q[data_index_e5[p]] <= data_e5[p];
      end
    end
  end

  // E2 pick: this cycle's E3 writes are the youngest, then the queue from the tail
  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      pick_valid_e2[p] = 1'b0;
      pick_index_e2[p] = '0;
      for (int k = 0; k < SB_ENTRIES; k++) begin
        logic [SB_INDEX_W-1:0] slot;
        slot = head_q + SB_INDEX_W'(k);
        if (valid_q[slot] && addr_q[slot].vindex == pick_vindex_e2[p]
            && |(addr_q[slot].mask & pick_mask_e2[p])) begin
          pick_valid_e2[p] = 1'b1;
          pick_index_e2[p] = slot;
        end
      end
      for (int q = 0; q < NUM_LS; q++) begin
        if (alloc_valid_e3[q] && alloc_vindex_e3[q] == pick_vindex_e2[p]
            && |(alloc_mask_e3[q] & pick_mask_e2[p])) begin
          pick_valid_e2[p] = 1'b1;
          pick_index_e2[p] = alloc_index_e3[q];
        end
      end
    end
  end

  // E3 physical check against every entry. An overlapping entry under
  // another virtual index is a synonym the E2 pick could not see, and it may
  // be younger than the pick.
  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      for (int i = 0; i < SB_ENTRIES; i++) begin
        check_overlap_e3[p][i] = valid_q[i] && addr_q[i].dword == check_dword_e3[p]
                                 && |(addr_q[i].mask & check_mask_e3[p]);
        check_synonym_e3[p][i] = check_overlap_e3[p][i]
                                 && addr_q[i].vindex != check_vindex_e3[p];
      end
    end
  end

  // Entry views
  always_comb begin
    for (int i = 0; i < SB_ENTRIES; i++) begin
      entry_data_valid[i] = data_valid_q[i];
      entry_data_invalid[i] = data_invalid_q[i];
      entry_data[i] = data_q[i];
      entry_mask[i] = addr_q[i].mask;
      entry_freed[i] = valid_q[i] && !(keep[i] && !(pop && head_q == SB_INDEX_W'(i)));
      entry_gated[i] = valid_q[i] && !committed_q[i];
      committed_lines_valid[i] = valid_q[i] && committed_q[i];
      committed_dword[i] = addr_q[i].dword;
    end
  end

  assign head_ready = valid_q[head_q] && committed_q[head_q] && data_valid_q[head_q];
  assign head_dword = addr_q[head_q].dword;
  assign head_vindex = addr_q[head_q].vindex;
  assign head_mask = addr_q[head_q].mask;
  assign head_data = data_q[head_q];
  assign head_device = addr_q[head_q].device;
  assign head_size = addr_q[head_q].size;
  assign empty = (count_q == '0);
  assign committed_empty = !(|(valid_q & committed_q));

endmodule
