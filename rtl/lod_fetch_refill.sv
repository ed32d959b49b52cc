// Lookup refill engine. Each TLC miss is registered and queued in a ring of
// flop slots unless its target is already there; the slots send their bucket
// reads in order on read ID 12, and since one ID returns in order each burst
// fills the oldest slot still waiting for data. The head slot's result moves
// to a held register, which the TLC installs and compares like a fifth way,
// and a flush drops the slots not yet sent and marks the rest stale.
module lod_fetch_refill
  import lod_pkg::*;
#(
  parameter  int unsigned SLOTS     = TLC_REFILL_SLOTS,
  localparam int unsigned PLACE_W   = $clog2(SLOTS),
  localparam int unsigned POINTER_W = PLACE_W + 1
) (
  input  logic                     clk,
  input  logic                     rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  // Hash table base, size and generation only
  input  csr_cfg_t                 csr_cfg,
  /* verilator lint_on UNUSEDSIGNAL */

  // Miss from F2
  input  logic                     miss_valid_f2,
  input  logic [TLC_GUEST_W-1:0]   miss_guest_f2,
  input  priv_e                    miss_priv_f2,

  // Result for the TLC
  output logic                     install_request,
  output logic [TLC_GUEST_W-1:0]   install_guest,
  output tlc_entry_t               install_entry,
  input  logic                     install_done,
  output logic                     install_steal,
  input  logic                     invalidate,

  // Bus: the fetch read port, shared with the I-cache line fills
  input  axi_ar_t                  line_ar,
  output logic                     line_ar_ready,
  output axi_ar_t                  fetch_biu_ar,
  input  logic                     biu_fetch_ar_ready,
  input  axi_r_t                   biu_fetch_r,
  output logic                     lookup_error
);

  localparam int unsigned BUCKET_OFFSET_W = 6;
  localparam int unsigned MAX_HASH_BITS = 16;

  // Ring pointers: head <= receive <= send <= tail. Slots from head to
  // receive have their data, receive to send are in flight and send to tail
  // wait for their address.
  logic [POINTER_W-1:0]         head_q;
  logic [POINTER_W-1:0]         receive_q;
  logic [POINTER_W-1:0]         send_q;
  logic [POINTER_W-1:0]         tail_q;
  logic [PLACE_W-1:0]           head_place;
  logic [PLACE_W-1:0]           receive_place;
  logic [PLACE_W-1:0]           send_place;
  logic [PLACE_W-1:0]           tail_place;

  logic [POINTER_W-1:0]         queue_count;

  assign head_place = head_q[PLACE_W-1:0];
  assign receive_place = receive_q[PLACE_W-1:0];
  assign send_place = send_q[PLACE_W-1:0];
  assign tail_place = tail_q[PLACE_W-1:0];
  assign queue_count = tail_q - head_q;

  // Slots
  logic [SLOTS-1:0]                         slot_valid_q;
  logic [SLOTS-1:0]                         slot_stale_q;
  logic [SLOTS-1:0]                         slot_error_q;
  logic [SLOTS-1:0][TLC_GUEST_W-1:0]        slot_guest_q;
  priv_e [SLOTS-1:0]                        slot_priv_q;
  logic [SLOTS-1:0][MAX_HASH_BITS-1:0]      slot_fold_q;
  logic [SLOTS-1:0]                         slot_negative_q;
  logic [SLOTS-1:0][TLC_NATIVE_W-1:0]       slot_native_q;
  logic [SLOTS-1:0][PPN_W-1:0]              slot_ppn_q;

  // Held result
  logic                         held_valid_q;
  tlc_entry_t                   held_entry_q;

  // A generation change or an invalidate empties the engine
  logic [GENERATION_W-1:0]      generation_q;
  logic                         flush;

  assign flush = csr_cfg.generation != generation_q || invalidate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generation_q <= '0;
    end else begin
      generation_q <= csr_cfg.generation;
    end
  end

  // Miss register and duplicate check. The compare runs on flops in the cycle
  // after F2 so that it stays off the TLC hit path.
  logic                         miss_valid_q;
  logic [TLC_GUEST_W-1:0]       miss_guest_q;
  priv_e                        miss_priv_q;
  logic [SLOTS-1:0]             slot_same;
  logic                         held_same;
  logic                         duplicate;
  logic                         full;
  logic                         queue_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_valid_q <= 1'b0;
    end else begin
      miss_valid_q <= miss_valid_f2 && !flush;
    end
  end

  // Loaded every cycle, because the miss itself arrives late from the hit compare
  always_ff @(posedge clk) begin
    miss_guest_q <= miss_guest_f2;
    miss_priv_q <= miss_priv_f2;
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_same[slot] = slot_valid_q[slot] && !slot_stale_q[slot]
                        && slot_guest_q[slot] == miss_guest_q && slot_priv_q[slot] == miss_priv_q;
    end
  end

  assign held_same = held_valid_q && held_entry_q.guest == miss_guest_q
                     && held_entry_q.priv == miss_priv_q;
  assign duplicate = |slot_same || held_same;
  assign full = queue_count == POINTER_W'(SLOTS);
  assign queue_push = miss_valid_q && !duplicate && !full && !flush;

  // Bucket address of the oldest waiting slot, added into a register and
  // shown on AR from the next cycle
  logic [MAX_HASH_BITS-1:0]     hash_mask;
  logic [MAX_HASH_BITS-1:0]     bucket_index;
  logic [PADDR_W-1:0]           bucket_address;
  logic                         address_valid_q;
  logic [PADDR_W-1:0]           bucket_q;
  logic                         send_waiting;
  logic                         refill_ar_ready;
  logic                         sent;

  always_comb begin
    hash_mask = '0;
    for (int bit_index = 0; bit_index < MAX_HASH_BITS; bit_index++) begin
      hash_mask[bit_index] = 5'(bit_index) < csr_cfg.hash_size_log2;
    end
  end

  assign bucket_index = slot_fold_q[send_place] & hash_mask;
  assign bucket_address = {csr_cfg.hash_base[PADDR_W-1:BUCKET_OFFSET_W], BUCKET_OFFSET_W'(0)}
                          + PADDR_W'({bucket_index, BUCKET_OFFSET_W'(0)});
  assign send_waiting = send_q != tail_q && !address_valid_q && !flush;
  assign sent = address_valid_q && refill_ar_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_valid_q <= 1'b0;
    end else if (sent) begin
      address_valid_q <= 1'b0;
    end else if (send_waiting) begin
      address_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (send_waiting) begin
      bucket_q <= bucket_address;
    end
  end

  // Beats of the burst in front, compared one bucket entry at a time
  logic                         beat;
  logic                         beat_last;
  logic                         beat_error;
  logic                         beat_match;
  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved bits of the first entry word
  logic [XLEN-1:0]              beat_word0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [XLEN-1:0]              beat_word1;
  logic                         receive_found_q;
  logic                         receive_error_q;

  assign beat = biu_fetch_r.valid && biu_fetch_r.id == AXI_ID_TLC;
  assign beat_last = beat && biu_fetch_r.last;
  assign beat_error = biu_fetch_r.resp == AXI_RESP_SLVERR || biu_fetch_r.resp == AXI_RESP_DECERR;
  assign beat_word0 = biu_fetch_r.data[XLEN-1:0];
  assign beat_word1 = biu_fetch_r.data[2*XLEN-1:XLEN];
  assign beat_match = beat_word0[0] && beat_word0[2:1] == slot_priv_q[receive_place]
                      && beat_word0[TLC_GUEST_W+2:3] == slot_guest_q[receive_place];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      receive_found_q <= 1'b0;
      receive_error_q <= 1'b0;
      lookup_error <= 1'b0;
    end else begin
      lookup_error <= beat_last && (receive_error_q || beat_error);
      if (beat_last) begin
        receive_found_q <= 1'b0;
        receive_error_q <= 1'b0;
      end else if (beat) begin
        receive_found_q <= receive_found_q || beat_match;
        receive_error_q <= receive_error_q || beat_error;
      end
    end
  end

  // Head: a complete slot moves to the held register when that is free, or is
  // dropped when it is stale or saw an error
  logic                         head_complete;
  logic                         head_usable;
  logic                         held_free;
  logic                         held_load;
  logic                         queue_pop;

  assign head_complete = head_q != receive_q;
  assign head_usable = !slot_stale_q[head_place] && !slot_error_q[head_place] && !flush;
  assign held_free = !held_valid_q || install_done;
  assign held_load = head_complete && head_usable && held_free;
  assign queue_pop = head_complete && (!head_usable || held_free);

  // Pointers; a flush keeps a slot whose address is shown, because AR may not
  // be withdrawn, and drops the slots behind it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      receive_q <= '0;
      send_q <= '0;
      tail_q <= '0;
    end else begin
      if (queue_pop) begin
        head_q <= head_q + 1'b1;
      end
      if (beat_last) begin
        receive_q <= receive_q + 1'b1;
      end
      if (sent) begin
        send_q <= send_q + 1'b1;
      end
      if (flush) begin
        tail_q <= send_q + POINTER_W'(address_valid_q);
      end else if (queue_push) begin
        tail_q <= tail_q + 1'b1;
      end
    end
  end

  // Slots not yet shown on AR, which a flush drops
  logic [SLOTS-1:0] slot_waiting;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_waiting[slot] = POINTER_W'(PLACE_W'(slot - int'(send_place))) < tail_q - send_q
                           && !(address_valid_q && PLACE_W'(slot) == send_place);
    end
  end

  // Slot control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_stale_q <= '0;
      slot_error_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (queue_pop && PLACE_W'(slot) == head_place) begin
          slot_valid_q[slot] <= 1'b0;
        end
        if (flush && slot_valid_q[slot]) begin
          slot_stale_q[slot] <= 1'b1;
          if (slot_waiting[slot]) begin
            slot_valid_q[slot] <= 1'b0;
          end
        end
        if (beat_last && PLACE_W'(slot) == receive_place) begin
          slot_error_q[slot] <= receive_error_q || beat_error;
        end
        if (queue_push && PLACE_W'(slot) == tail_place) begin
          slot_valid_q[slot] <= 1'b1;
          slot_stale_q[slot] <= 1'b0;
          slot_error_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Slot data
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (queue_push && PLACE_W'(slot) == tail_place) begin
        slot_guest_q[slot] <= miss_guest_q;
        slot_priv_q[slot] <= miss_priv_q;
        slot_fold_q[slot] <= tlc_fold(miss_guest_q);
        slot_negative_q[slot] <= 1'b1;
        slot_native_q[slot] <= '0;
        slot_ppn_q[slot] <= '0;
      end else if (beat && beat_match && !receive_found_q && PLACE_W'(slot) == receive_place) begin
        slot_negative_q[slot] <= 1'b0;
        slot_native_q[slot] <= beat_word1[TLC_NATIVE_W-1:0];
        slot_ppn_q[slot] <= beat_word1[XLEN-1:TLC_NATIVE_W];
      end
    end
  end

  // Held result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
    end else if (flush) begin
      held_valid_q <= 1'b0;
    end else if (held_load) begin
      held_valid_q <= 1'b1;
    end else if (install_done) begin
      held_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (held_load) begin
      held_entry_q.guest <= slot_guest_q[head_place];
      held_entry_q.priv <= slot_priv_q[head_place];
      held_entry_q.negative <= slot_negative_q[head_place];
      held_entry_q.native <= slot_native_q[head_place];
      held_entry_q.guest_ppn <= slot_ppn_q[head_place];
    end
  end

  // A loop that reads the TLC every cycle would keep the held result, and the
  // queue behind it, waiting for ever. After HELD_WAIT cycles we hold F1 for
  // one cycle so that the write gets the port.
  localparam int unsigned HELD_WAIT = 8;

  logic [$clog2(HELD_WAIT)-1:0] held_wait_q;
  logic                         steal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_wait_q <= '0;
      steal_q <= 1'b0;
    end else begin
      steal_q <= install_request && !install_done && &held_wait_q;
      if (!install_request || install_done) begin
        held_wait_q <= '0;
      end else if (!(&held_wait_q)) begin
        held_wait_q <= held_wait_q + 1'b1;
      end
    end
  end

  assign install_steal = steal_q;
  assign install_request = held_valid_q && !flush;
  assign install_guest = held_entry_q.guest;
  assign install_entry = held_entry_q;

  // Bucket read request
  axi_ar_t refill_ar;

  always_comb begin
    refill_ar = '0;
    refill_ar.valid = address_valid_q;
    refill_ar.id = AXI_ID_TLC;
    refill_ar.addr = bucket_q;
    refill_ar.len = AXI_LEN_W'(3);
    refill_ar.size = 3'd4;
  end

  // Read port arbitration. A request shown to the bus interface and not taken
  // stays shown, so the port keeps its AXI hold rule; otherwise the bucket read
  // and the line fills alternate when both wait.
  logic                         shown_waiting_q;
  logic                         shown_refill_q;
  logic                         refill_turn_q;
  logic                         pick_refill;

  always_comb begin
    if (shown_waiting_q) begin
      pick_refill = shown_refill_q;
    end else begin
      pick_refill = refill_ar.valid && (!line_ar.valid || refill_turn_q);
    end
  end

  assign fetch_biu_ar = pick_refill ? refill_ar : line_ar;
  assign refill_ar_ready = pick_refill && biu_fetch_ar_ready;
  assign line_ar_ready = !pick_refill && biu_fetch_ar_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_waiting_q <= 1'b0;
      shown_refill_q <= 1'b0;
      refill_turn_q <= 1'b0;
    end else begin
      shown_waiting_q <= fetch_biu_ar.valid && !biu_fetch_ar_ready;
      shown_refill_q <= pick_refill;
      if (fetch_biu_ar.valid && biu_fetch_ar_ready) begin
        refill_turn_q <= !pick_refill;
      end
    end
  end

endmodule
