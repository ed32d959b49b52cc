// One Sv39 table walk of the page walker
//
// A walk first looks its VPN up in the L2 TLB. On a miss it reads one PTE per
// level through the D-cache until it reaches a leaf or a fault, and writes a
// good leaf into the L2 TLB as its 4 KB granule. Before a good leaf fills a
// DTLB it reads the page's translated bit from the bitmap, then it asks for
// the fill port. A flush or a generation change marks the walk stale: it lets
// a read that it has already sent come back, drops whatever it found and
// starts over with the lookup, so no fill from before the flush ever reaches
// an L1 TLB. A restarting walk that would repeat the other walk's VPN and ASID
// hands its requesters over and ends.
module lod_mmu_walk
  import lod_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,

  // Start and merge
  input  logic                   start,
  input  logic [VPN_W-1:0]       start_vpn,
  input  logic                   start_itlb,
  input  logic                   start_dtlb,
  input  logic                   start_bare,
  input  logic                   merge_itlb,
  input  logic                   merge_dtlb,
  output logic                   busy,
  output logic [VPN_W-1:0]       walk_vpn,
  output logic [ASID_W-1:0]      walk_asid,
  output logic                   walk_bare,
  output logic                   restarting,
  input  logic                   handover,
  output logic                   requester_itlb,
  output logic                   requester_dtlb,

  // Configuration
  input  logic [ASID_W-1:0]      cfg_asid,
  input  logic [PPN_W+15:0]      cfg_root_ppn,
  input  logic                   tc_enable,
  input  logic [PADDR_W-1:0]     tc_base,
  input  logic [PADDR_W-1:0]     tc_limit,
  input  logic                   bitmap_enable,
  input  logic [PADDR_W-1:0]     bitmap_base,
  input  logic                   flush_event,

  // L2 TLB
  output logic                   lookup_request,
  input  logic                   lookup_grant,
  input  logic                   lookup_hit,
  input  tlb_entry_t             lookup_entry,
  output logic                   write_request,
  input  logic                   write_grant,
  output tlb_entry_t             write_entry,

  // PTE reads
  output logic                   pte_request,
  input  logic                   pte_grant,
  output logic [PADDR_W-1:0]     pte_address,
  output logic                   pte_bitmap,
  input  logic                   pte_response,
  input  logic [XLEN-1:0]        pte_data,
  input  logic                   pte_access_fault,

  // Fill
  output logic                   fill_request,
  input  logic                   fill_grant,
  output tlb_fill_t              fill,
  output logic                   fill_itlb,
  output logic                   fill_dtlb,
  output logic                   fill_bitmap_error
);

  localparam int unsigned LEVEL_W = 2;
  localparam int unsigned VPN_PART_W = 9;
  localparam int unsigned PTE_PPN_W = 44;
  localparam int unsigned PTE_PPN_LSB = 10;
  localparam int unsigned PTE_RESERVED_LSB = 54;
  localparam int unsigned BYTE_SELECT_W = 3;
  localparam int unsigned BITMAP_BIT_W = 6;
  localparam int unsigned WORD_ADDRESS_W = PADDR_W - BYTE_SELECT_W;

  typedef enum logic [3:0] {
    WALK_IDLE           = 4'd0,
    WALK_LOOKUP         = 4'd1,
    WALK_COMPARE        = 4'd2,
    WALK_PTE_REQUEST    = 4'd3,
    WALK_PTE_WAIT       = 4'd4,
    WALK_PTE_CHECK      = 4'd5,
    WALK_WRITE          = 4'd6,
    WALK_FILL           = 4'd7,
    WALK_BITMAP_REQUEST = 4'd8,
    WALK_BITMAP_WAIT    = 4'd9
  } walk_state_e;

  typedef struct packed {
    logic                   reserved_zero;
    logic                   dirty;
    logic                   accessed;
    logic                   global_page;
    logic                   user;
    logic                   executable;
    logic                   writable;
    logic                   readable;
    logic                   valid;
  } pte_flags_t;

  walk_state_e             state_q;
  walk_state_e             state_d;
  logic [VPN_W-1:0]        vpn_q;
  logic [ASID_W-1:0]       asid_q;
  logic [PPN_W-1:0]        root_q;
  logic                    root_high_q;
  logic [LEVEL_W-1:0]      level_q;
  logic [LEVEL_W-1:0]      level_d;
  logic                    global_q;
  logic                    global_d;
  logic                    itlb_q;
  logic                    dtlb_q;
  logic                    bare_q;
  logic                    stale_q;
  logic [WORD_ADDRESS_W-1:0] word_q;
  logic [WORD_ADDRESS_W-1:0] word_d;
  /* verilator lint_off UNUSEDSIGNAL */
  // The RSW bits of a PTE are software's
  logic [XLEN-1:0]         pte_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    pte_fault_q;
  tlb_entry_t              entry_q;
  tlb_entry_t              entry_d;
  logic                    page_fault_q;
  logic                    page_fault_d;
  logic                    access_fault_q;
  logic                    access_fault_d;
  logic                    bitmap_done_q;
  logic                    bitmap_error_q;
  logic [BITMAP_BIT_W-1:0] bitmap_bit_q;
  logic [BITMAP_BIT_W-1:0] bitmap_bit_d;

  logic                    restart;
  logic                    leave;
  logic                    bitmap_needed;

  // PTE fields
  pte_flags_t              pte_flags;
  logic [PTE_PPN_W-1:0]    pte_ppn;
  logic                    pte_invalid;
  logic                    pte_leaf;
  logic                    pte_misaligned;
  logic                    pte_ppn_high;
  logic [PPN_W-1:0]        leaf_ppn;
  logic [VPN_PART_W-1:0]   next_index;
  logic [WORD_ADDRESS_W-1:0] next_word;
  logic [WORD_ADDRESS_W-1:0] root_word;
  logic [PADDR_W-1:0]      read_address;
  logic                    address_in_tc;
  logic [PADDR_W-1:0]      bitmap_byte;
  logic [WORD_ADDRESS_W-1:0] bitmap_word;
  tlb_entry_t              leaf_entry;
  tlb_entry_t              fault_entry;
  tlb_entry_t              bare_entry;

  assign pte_flags = '{
    reserved_zero: ~|pte_q[XLEN-1:PTE_RESERVED_LSB],
    dirty:         pte_q[7],
    accessed:      pte_q[6],
    global_page:   pte_q[5],
    user:          pte_q[4],
    executable:    pte_q[3],
    writable:      pte_q[2],
    readable:      pte_q[1],
    valid:         pte_q[0]
  };
  assign pte_ppn = pte_q[PTE_PPN_LSB+:PTE_PPN_W];

  assign pte_invalid = !pte_flags.valid
                     || (!pte_flags.readable && pte_flags.writable)
                     || !pte_flags.reserved_zero;
  assign pte_leaf = pte_flags.readable || pte_flags.executable;
  assign pte_ppn_high = |pte_ppn[PTE_PPN_W-1:PPN_W];

  // Superpage alignment and split into the 4 KB granule of this VPN
  always_comb begin
    pte_misaligned = 1'b0;
    leaf_ppn = pte_ppn[PPN_W-1:0];
    unique case (level_q)
      2'd2: begin
        pte_misaligned = |pte_ppn[2*VPN_PART_W-1:0];
        leaf_ppn = {pte_ppn[PPN_W-1:2*VPN_PART_W], vpn_q[2*VPN_PART_W-1:0]};
      end
      2'd1: begin
        pte_misaligned = |pte_ppn[VPN_PART_W-1:0];
        leaf_ppn = {pte_ppn[PPN_W-1:VPN_PART_W], vpn_q[VPN_PART_W-1:0]};
      end
      default: begin
        pte_misaligned = 1'b0;
        leaf_ppn = pte_ppn[PPN_W-1:0];
      end
    endcase
  end

  // Next PTE doubleword
  //
  // Only the doubleword address is held. Its byte offset is always 0, and
  // held bits without a reset would be tied off by synthesis.
  assign next_index = (level_q == 2'd2) ? vpn_q[VPN_PART_W+:VPN_PART_W]
                                        : vpn_q[VPN_PART_W-1:0];
  assign next_word = {pte_ppn[PPN_W-1:0], next_index};
  assign root_word = {root_q, vpn_q[2*VPN_PART_W+:VPN_PART_W]};
  assign read_address = {word_q, {BYTE_SELECT_W{1'b0}}};

  // Translation cache range, checked as each PTE read goes out
  assign address_in_tc = tc_enable && (read_address >= tc_base) && (read_address <= tc_limit);

  // Bitmap doubleword and bit of the leaf's page
  assign bitmap_byte = bitmap_base + PADDR_W'(entry_q.ppn[PPN_W-1:BYTE_SELECT_W]);
  assign bitmap_word = bitmap_byte[PADDR_W-1:BYTE_SELECT_W];
  assign bitmap_bit_d = {bitmap_byte[BYTE_SELECT_W-1:0], entry_q.ppn[BYTE_SELECT_W-1:0]};

  always_comb begin
    leaf_entry = '0;
    leaf_entry.valid = 1'b1;
    leaf_entry.vpn = vpn_q;
    leaf_entry.ppn = leaf_ppn;
    leaf_entry.asid = asid_q;
    leaf_entry.global_page = global_q || pte_flags.global_page;
    leaf_entry.user = pte_flags.user;
    leaf_entry.readable = pte_flags.readable;
    leaf_entry.writable = pte_flags.writable;
    leaf_entry.executable = pte_flags.executable;
    leaf_entry.accessed = pte_flags.accessed;
    leaf_entry.dirty = pte_flags.dirty;
    leaf_entry.translated = 1'b0;
  end

  // Identity entry of a bare-mode request, kept only for its bitmap bit
  always_comb begin
    bare_entry = '0;
    bare_entry.valid = 1'b1;
    bare_entry.vpn = vpn_q;
    bare_entry.ppn = PPN_W'(vpn_q);
    bare_entry.asid = asid_q;
    bare_entry.global_page = 1'b1;
    bare_entry.user = 1'b1;
    bare_entry.readable = 1'b1;
    bare_entry.writable = 1'b1;
    bare_entry.executable = 1'b1;
    bare_entry.accessed = 1'b1;
    bare_entry.dirty = 1'b1;
    bare_entry.bare = 1'b1;
  end

  always_comb begin
    fault_entry = '0;
    fault_entry.vpn = vpn_q;
    fault_entry.asid = asid_q;
  end

  // A stale walk restarts at the first point where nothing of it is in flight.
  // The flush itself only holds back the L2 write and the fill; the restart
  // follows a cycle later from the stale flag, which keeps the flush off the
  // request and join paths.
  assign restart = stale_q || flush_event;
  assign restarting = stale_q && (state_q == WALK_COMPARE || state_q == WALK_PTE_CHECK
                                  || state_q == WALK_WRITE || state_q == WALK_FILL);
  assign leave = restarting && handover;

  // A good leaf for a DTLB waits for its bitmap bit, also for a DTLB request
  // that joins in the fill cycle
  assign bitmap_needed = bitmap_enable && !bitmap_done_q && !page_fault_q && !access_fault_q
                      && (dtlb_q || merge_dtlb);

  // Next state
  always_comb begin
    state_d = state_q;
    level_d = level_q;
    global_d = global_q;
    word_d = word_q;
    entry_d = entry_q;
    page_fault_d = page_fault_q;
    access_fault_d = access_fault_q;

    unique case (state_q)
      WALK_IDLE: begin
        if (start) begin
          state_d = WALK_LOOKUP;
        end
      end

      WALK_LOOKUP: begin
        if (lookup_grant) begin
          state_d = WALK_COMPARE;
        end
      end

      WALK_COMPARE: begin
        level_d = 2'd2;
        global_d = 1'b0;
        word_d = root_word;
        page_fault_d = 1'b0;
        access_fault_d = 1'b0;
        if (leave) begin
          state_d = WALK_IDLE;
        end else if (stale_q) begin
          state_d = WALK_LOOKUP;
        end else if (bare_q) begin
          state_d = WALK_FILL;
          entry_d = bare_entry;
        end else if (lookup_hit) begin
          state_d = WALK_FILL;
          entry_d = lookup_entry;
          entry_d.vpn = vpn_q;
        end else if (root_high_q) begin
          state_d = WALK_FILL;
          entry_d = fault_entry;
          access_fault_d = 1'b1;
        end else begin
          state_d = WALK_PTE_REQUEST;
        end
      end

      WALK_PTE_REQUEST: begin
        if (address_in_tc) begin
          state_d = WALK_FILL;
          entry_d = fault_entry;
          access_fault_d = 1'b1;
        end else if (pte_grant) begin
          state_d = WALK_PTE_WAIT;
        end
      end

      WALK_PTE_WAIT: begin
        if (pte_response) begin
          state_d = WALK_PTE_CHECK;
        end
      end

      WALK_PTE_CHECK: begin
        if (leave) begin
          state_d = WALK_IDLE;
        end else if (stale_q) begin
          state_d = WALK_LOOKUP;
        end else if (pte_fault_q) begin
          state_d = WALK_FILL;
          entry_d = fault_entry;
          access_fault_d = 1'b1;
        end else if (pte_invalid) begin
          state_d = WALK_FILL;
          entry_d = fault_entry;
          page_fault_d = 1'b1;
        end else if (pte_leaf) begin
          if (pte_misaligned) begin
            state_d = WALK_FILL;
            entry_d = fault_entry;
            page_fault_d = 1'b1;
          end else if (pte_ppn_high) begin
            state_d = WALK_FILL;
            entry_d = fault_entry;
            access_fault_d = 1'b1;
          end else begin
            state_d = WALK_WRITE;
            entry_d = leaf_entry;
          end
        end else if (level_q == 2'd0) begin
          state_d = WALK_FILL;
          entry_d = fault_entry;
          page_fault_d = 1'b1;
        end else if (pte_ppn_high) begin
          state_d = WALK_FILL;
          entry_d = fault_entry;
          access_fault_d = 1'b1;
        end else begin
          state_d = WALK_PTE_REQUEST;
          level_d = level_q - 2'd1;
          global_d = global_q || pte_flags.global_page;
          word_d = next_word;
        end
      end

      WALK_WRITE: begin
        if (leave) begin
          state_d = WALK_IDLE;
        end else if (stale_q) begin
          state_d = WALK_LOOKUP;
        end else if (write_request && write_grant) begin
          state_d = WALK_FILL;
        end
      end

      WALK_FILL: begin
        if (leave) begin
          state_d = WALK_IDLE;
        end else if (stale_q) begin
          state_d = WALK_LOOKUP;
        end else if (bitmap_needed && !flush_event) begin
          state_d = WALK_BITMAP_REQUEST;
          word_d = bitmap_word;
        end else if (fill_request && fill_grant) begin
          state_d = WALK_IDLE;
        end
      end

      WALK_BITMAP_REQUEST: begin
        if (pte_grant) begin
          state_d = WALK_BITMAP_WAIT;
        end
      end

      WALK_BITMAP_WAIT: begin
        if (pte_response) begin
          state_d = WALK_FILL;
        end
      end

      default: begin
        state_d = WALK_IDLE;
      end
    endcase
  end

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= WALK_IDLE;
      stale_q <= 1'b0;
      itlb_q <= 1'b0;
      dtlb_q <= 1'b0;
      level_q <= '0;
      global_q <= 1'b0;
      page_fault_q <= 1'b0;
      access_fault_q <= 1'b0;
      bitmap_done_q <= 1'b0;
      bitmap_error_q <= 1'b0;
    end else begin
      state_q <= state_d;
      level_q <= level_d;
      global_q <= global_d;
      page_fault_q <= page_fault_d;
      access_fault_q <= access_fault_d;

      // A lookup granted in the cycle of a flush still saw old contents
      if (leave) begin
        stale_q <= 1'b0;
      end else if (start || state_q != WALK_IDLE) begin
        stale_q <= flush_event || (stale_q && !(state_q == WALK_LOOKUP && lookup_grant));
      end

      // Each lookup is followed by a bitmap read of its own
      if (state_q == WALK_LOOKUP) begin
        bitmap_done_q <= 1'b0;
      end else if (state_q == WALK_BITMAP_WAIT && pte_response) begin
        bitmap_done_q <= 1'b1;
        bitmap_error_q <= pte_access_fault;
      end

      if (start) begin
        itlb_q <= start_itlb;
        dtlb_q <= start_dtlb;
      end else if (leave || (fill_request && fill_grant)) begin
        itlb_q <= 1'b0;
        dtlb_q <= 1'b0;
      end else begin
        itlb_q <= itlb_q || merge_itlb;
        dtlb_q <= dtlb_q || merge_dtlb;
      end
    end
  end

  // Walk result
  //
  // Reset although every read is qualified by the state. Its translated bit is
  // never set, so synthesis ties it to 0, and it reaches the L2 TLB write port.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else if (state_q == WALK_COMPARE || state_q == WALK_PTE_CHECK
                 || state_q == WALK_PTE_REQUEST) begin
      entry_q <= entry_d;
    end
  end

  // Walk data
  always_ff @(posedge clk) begin
    if (start) begin
      vpn_q <= start_vpn;
      bare_q <= start_bare;
    end

    // ASID and root are taken together at the start and again on every
    // restart, so a restarted walk uses the current satp for both
    if (start || restarting) begin
      asid_q <= cfg_asid;
      root_q <= cfg_root_ppn[PPN_W-1:0];
      root_high_q <= |cfg_root_ppn[PTE_PPN_W-1:PPN_W];
    end

    if (state_q == WALK_COMPARE || state_q == WALK_PTE_CHECK || state_q == WALK_FILL) begin
      word_q <= word_d;
    end
    if (state_q == WALK_FILL) begin
      bitmap_bit_q <= bitmap_bit_d;
    end

    if ((state_q == WALK_PTE_WAIT || state_q == WALK_BITMAP_WAIT) && pte_response) begin
      pte_q <= pte_data;
      pte_fault_q <= pte_access_fault;
    end
  end

  // Outputs
  assign busy = (state_q != WALK_IDLE);
  assign walk_vpn = vpn_q;
  assign walk_asid = asid_q;
  assign walk_bare = bare_q;

  assign lookup_request = (state_q == WALK_LOOKUP);
  assign write_request = (state_q == WALK_WRITE) && !restart;
  assign write_entry = entry_q;

  assign pte_request = (state_q == WALK_PTE_REQUEST && !address_in_tc)
                    || state_q == WALK_BITMAP_REQUEST;
  assign pte_address = read_address;
  assign pte_bitmap = (state_q == WALK_BITMAP_REQUEST);

  assign requester_itlb = itlb_q;
  assign requester_dtlb = dtlb_q;

  assign fill_request = (state_q == WALK_FILL) && !restart && !bitmap_needed;
  assign fill_itlb = itlb_q || merge_itlb;
  assign fill_dtlb = dtlb_q || merge_dtlb;
  assign fill_bitmap_error = bitmap_done_q && bitmap_error_q;

  always_comb begin
    fill = '0;
    fill.valid = 1'b1;
    fill.vpn = vpn_q;
    fill.entry = entry_q;
    fill.entry.translated = bitmap_done_q && !bitmap_error_q && pte_q[bitmap_bit_q];
    fill.page_fault = page_fault_q;
    fill.access_fault = access_fault_q;
  end

endmodule
