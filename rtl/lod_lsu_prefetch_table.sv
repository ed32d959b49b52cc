// Stride table of the prefetcher and its first two request stages. T1 reads
// the entries named by the loads that left E3 in the previous cycle, updates
// stride and count and writes them back in the same cycle; a confident entry
// sends its page, stride and multiplier to T2. T2 forms the page offset of the
// request, drops it when it leaves the page or the page is device memory, and
// registers the line for the queue. A load that comes back to an address the
// entry has already passed, as every load does that a runahead exit replays,
// keeps the entry's stride and count.
module lod_lsu_prefetch_table
  import lod_pkg::*;
  import lod_lsu_pkg::*;
#(
  parameter int unsigned ENTRIES = PF_ENTRIES,
  localparam int unsigned INDEX_W = $clog2(ENTRIES),
  localparam int unsigned OFFSET_W = PAGE_OFFSET_W,
  localparam int unsigned PRODUCT_W = PF_STRIDE_W + PF_DISTANCE_W + 1
) (
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  logic                                 flush,
  input  logic                                 runahead,
  input  logic [PF_DISTANCE_W-1:0]             distance,
  input  pf_event_t [NUM_LS-1:0]               event_e3,
  output pf_request_t [NUM_LS-1:0]             request_t3,
  output logic [2:0]                           dropped
);

  // Entries
  logic [ENTRIES-1:0]                  valid_q;
  logic [ENTRIES-1:0][PF_TAG_W-1:0]    tag_q;
  logic [ENTRIES-1:0][PF_LAST_W-1:0]   last_q;
  logic [ENTRIES-1:0][PPN_W-1:0]       page_q;
  logic [ENTRIES-1:0][PF_STRIDE_W-1:0] stride_q;
  logic [ENTRIES-1:0][PF_COUNT_W-1:0]  count_q;
  logic [ENTRIES-1:0]                  ahead_q;

  // T1 events
  pf_event_t [NUM_LS-1:0] event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q <= event_e3;
    end
  end

  pf_t2_t [NUM_LS-1:0] t2_q;
  pf_t2_t [NUM_LS-1:0] t2_next;

  // T1: read, update and write back
  logic [NUM_LS-1:0]                  write;
  logic [NUM_LS-1:0][INDEX_W-1:0]     write_index;
  logic [NUM_LS-1:0][PF_TAG_W-1:0]    write_tag;
  logic [NUM_LS-1:0][PF_LAST_W-1:0]   write_last;
  logic [NUM_LS-1:0][PPN_W-1:0]       write_page;
  logic [NUM_LS-1:0][PF_STRIDE_W-1:0] write_stride;
  logic [NUM_LS-1:0][PF_COUNT_W-1:0]  write_count;
  logic [NUM_LS-1:0]                  page_drop_t1;
  logic [NUM_LS-1:0]                  trained;

  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      logic [INDEX_W-1:0]     index;
      logic                   active;
      logic                   hit;
      logic [PF_LAST_W-1:0]   last;
      logic [PF_STRIDE_W-1:0] stride;
      logic [PF_COUNT_W-1:0]  count;
      logic [PF_LAST_W-1:0]   difference;
      logic                   in_range;
      logic                   repeats;
      logic                   replay;
      logic                   confident;
      logic [1:0]             predicted_page;
      logic [PF_STRIDE_W-1:0] new_stride;
      logic [PF_COUNT_W-1:0]  new_count;

      index = event_q[p].name.index[INDEX_W-1:0];
      active = (event_q[p].train || event_q[p].predict) && !flush;
      // One write per entry and cycle: LS0 wins an index that both pipes name
      if (p == 1 && (event_q[0].train || event_q[0].predict)
          && event_q[0].name.index[INDEX_W-1:0] == index) begin
        active = 1'b0;
      end
      hit = valid_q[index] && tag_q[index] == event_q[p].name.tag;
      last = last_q[index];
      stride = stride_q[index];
      count = count_q[index];
      confident = hit && count >= PF_COUNT_W'(2) && stride != '0;

      difference = event_q[p].vaddr - last;
      in_range = difference[PF_LAST_W-1:PF_STRIDE_W-1] == {(PF_LAST_W-PF_STRIDE_W+1){difference[PF_STRIDE_W-1]}};
      repeats = in_range && difference[PF_STRIDE_W-1:0] == stride;
      new_stride = repeats ? stride : (in_range ? difference[PF_STRIDE_W-1:0] : '0);
      new_count = repeats ? ((count == '1) ? count : count + PF_COUNT_W'(1)) : '0;

      // Same address, or the first step against the stride after an episode
      replay = difference == '0
               || (ahead_q[index] && stride != '0
                   && difference[PF_LAST_W-1] != stride[PF_STRIDE_W-1]);

      // a prediction stays inside the page of the entry
      predicted_page = 2'(({2'b00, last[OFFSET_W-1:0]} + (OFFSET_W+2)'($signed(stride))) >> OFFSET_W);

      write[p] = 1'b0;
      write_index[p] = index;
      write_tag[p] = event_q[p].name.tag;
      write_last[p] = event_q[p].vaddr;
      write_page[p] = event_q[p].page;
      write_stride[p] = '0;
      write_count[p] = '0;
      page_drop_t1[p] = 1'b0;
      trained[p] = 1'b0;
      t2_next[p] = '0;

      if (active && event_q[p].train) begin
        write[p] = 1'b1;
        trained[p] = 1'b1;
        if (hit && replay) begin
          write_stride[p] = stride;
          write_count[p] = count;
        end else if (hit) begin
          write_stride[p] = new_stride;
          write_count[p] = new_count;
          if (new_count >= PF_COUNT_W'(2) && new_stride != '0) begin
            t2_next[p].valid = 1'b1;
            t2_next[p].page = event_q[p].page;
            t2_next[p].high = event_q[p].vaddr[13:12];
            t2_next[p].base = event_q[p].vaddr[OFFSET_W-1:0];
            t2_next[p].stride = new_stride;
            t2_next[p].multiplier = distance;
          end
        end
      end else if (active && confident) begin
        if (predicted_page == 2'b00) begin
          write[p] = 1'b1;
          write_tag[p] = tag_q[index];
          write_last[p] = last + PF_LAST_W'($signed(stride));
          write_page[p] = page_q[index];
          write_stride[p] = stride;
          write_count[p] = count;
          t2_next[p].valid = 1'b1;
          t2_next[p].page = page_q[index];
          t2_next[p].high = last[13:12];
          t2_next[p].base = last[OFFSET_W-1:0];
          t2_next[p].stride = stride;
          t2_next[p].multiplier = PF_DISTANCE_W'(1);
        end else begin
          page_drop_t1[p] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (flush) begin
      valid_q <= '0;
    end else begin
      for (int p = 0; p < NUM_LS; p++) begin
        if (write[p]) begin
          valid_q[write_index[p]] <= 1'b1;
        end
      end
    end
  end

  // Every entry is marked while runahead runs and for one cycle after it, which
  // covers the last runahead event in T1. The next training of the entry
  // clears the mark.
  logic runahead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      runahead_q <= 1'b0;
      ahead_q <= '0;
    end else begin
      runahead_q <= runahead;
      if (runahead || runahead_q) begin
        ahead_q <= '1;
      end else begin
        for (int p = 0; p < NUM_LS; p++) begin
          if (trained[p]) begin
            ahead_q[write_index[p]] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_LS; p++) begin
      if (write[p]) begin
        tag_q[write_index[p]] <= write_tag[p];
        last_q[write_index[p]] <= write_last[p];
        page_q[write_index[p]] <= write_page[p];
        stride_q[write_index[p]] <= write_stride[p];
        count_q[write_index[p]] <= write_count[p];
      end
    end
  end

  // T2: offset, page and device checks
  localparam logic [PPN_W-1:0] DEVICE_PAGES = MEMORY_BASE[PADDR_W-1:PAGE_OFFSET_W];

  pf_request_t [NUM_LS-1:0] t3_next;
  logic [NUM_LS-1:0]        page_drop_t2;
  logic [NUM_LS-1:0]        device_drop_t2;

  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      logic signed [PRODUCT_W-1:0] product;
      /* verilator lint_off UNUSEDSIGNAL */
      // the byte offset within the line is not needed
      logic signed [PRODUCT_W:0]   offset;
      /* verilator lint_on UNUSEDSIGNAL */
      logic                        in_page;
      product = $signed(t2_q[p].stride) * $signed({1'b0, t2_q[p].multiplier});
      offset = $signed({{(PRODUCT_W + 1 - OFFSET_W) {1'b0}}, t2_q[p].base}) + (PRODUCT_W+1)'(product);
      in_page = offset[PRODUCT_W:OFFSET_W] == '0;
      page_drop_t2[p] = t2_q[p].valid && !in_page;
      device_drop_t2[p] = t2_q[p].valid && in_page && t2_q[p].page < DEVICE_PAGES;
      t3_next[p].valid = t2_q[p].valid && in_page && !device_drop_t2[p] && !flush;
      t3_next[p].line = {t2_q[p].page, offset[OFFSET_W-1:LINE_OFFSET_W]};
      t3_next[p].set = {t2_q[p].high, offset[OFFSET_W-1:LINE_OFFSET_W]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t2_q <= '0;
      request_t3 <= '0;
    end else begin
      t2_q <= t2_next;
      request_t3 <= t3_next;
    end
  end

  // Drops: the page and device checks, or every request of T2 at a flush
  always_comb begin
    dropped = '0;
    for (int p = 0; p < NUM_LS; p++) begin
      if (flush) begin
        dropped = dropped + 3'(t2_q[p].valid);
      end else begin
        dropped = dropped + 3'(page_drop_t1[p]) + 3'(page_drop_t2[p]) + 3'(device_drop_t2[p]);
      end
    end
  end

endmodule
