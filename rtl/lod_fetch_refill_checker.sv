// Lookup refill queue: ring order, duplicates, bursts and the generation rule
/* verilator lint_off UNUSEDSIGNAL */
// A checker watches only part of each struct it is given
module lod_fetch_refill_checker
  import lod_pkg::*;
#(
  parameter  int unsigned SLOTS     = TLC_REFILL_SLOTS,
  localparam int unsigned PLACE_W   = $clog2(SLOTS),
  localparam int unsigned POINTER_W = PLACE_W + 1
) (
  input  logic                              clk,
  input  logic                              rst_n,
  input  csr_cfg_t                          csr_cfg,
  input  logic                              invalidate,
  input  logic                              miss_valid_f2,
  input  logic                              miss_valid_q,
  input  logic [TLC_GUEST_W-1:0]            miss_guest_q,
  input  priv_e                             miss_priv_q,

  // Ring
  input  logic [POINTER_W-1:0]              head_q,
  input  logic [POINTER_W-1:0]              receive_q,
  input  logic [POINTER_W-1:0]              send_q,
  input  logic [POINTER_W-1:0]              tail_q,
  input  logic [SLOTS-1:0]                  slot_valid_q,
  input  logic [SLOTS-1:0]                  slot_stale_q,
  input  logic [SLOTS-1:0][TLC_GUEST_W-1:0] slot_guest_q,
  input  priv_e [SLOTS-1:0]                 slot_priv_q,
  input  logic                              queue_push,
  input  logic                              queue_pop,
  input  logic                              held_load,
  input  logic                              held_valid_q,
  input  tlc_entry_t                        held_entry_q,
  input  logic                              install_request,
  input  logic                              install_done,
  input  logic                              install_steal,

  // Bus
  input  axi_ar_t                           fetch_biu_ar,
  input  logic                              biu_fetch_ar_ready,
  input  axi_r_t                            biu_fetch_r,
  input  logic                              lookup_error
);

  logic [POINTER_W-1:0] count;
  logic [POINTER_W-1:0] received;
  logic [POINTER_W-1:0] sent;

  assign count = tail_q - head_q;
  assign received = receive_q - head_q;
  assign sent = send_q - head_q;

  // Ring order and the valid bits
  ring_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    received <= sent && sent <= count && count <= POINTER_W'(SLOTS));
  ring_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(slot_valid_q) == int'(count));
  ring_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> count < POINTER_W'(SLOTS));
  ring_pop_complete :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> received != '0);
  held_load_pop :
  assert property (@(posedge clk) disable iff (!rst_n) held_load |-> queue_pop);

  // Each target and privilege is held at most once outside the stale slots,
  // and a miss already held is never queued again
  logic [SLOTS-1:0] live;
  logic             live_duplicate;
  logic             held_duplicate;
  logic             miss_held;

  always_comb begin
    live = slot_valid_q & ~slot_stale_q;
    live_duplicate = 1'b0;
    held_duplicate = 1'b0;
    miss_held = held_valid_q && held_entry_q.guest == miss_guest_q
                && held_entry_q.priv == miss_priv_q;
    for (int first = 0; first < SLOTS; first++) begin
      if (live[first] && held_valid_q && slot_guest_q[first] == held_entry_q.guest
          && slot_priv_q[first] == held_entry_q.priv) begin
        held_duplicate = 1'b1;
      end
      if (live[first] && slot_guest_q[first] == miss_guest_q && slot_priv_q[first] == miss_priv_q) begin
        miss_held = 1'b1;
      end
      for (int second = first + 1; second < SLOTS; second++) begin
        if (live[first] && live[second] && slot_guest_q[first] == slot_guest_q[second]
            && slot_priv_q[first] == slot_priv_q[second]) begin
          live_duplicate = 1'b1;
        end
      end
    end
  end

  queue_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !live_duplicate && !held_duplicate);
  queue_drop_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> miss_valid_q && !miss_held);

  // Bursts on read ID 12, counted from the bus: never more in flight than
  // slots, four beats each, and errors reported after the last beat
  logic                 ar_fire;
  logic                 beat;
  logic                 beat_error;
  logic [POINTER_W-1:0] outstanding_q;
  logic [2:0]           beats_q;
  logic                 error_q;

  assign ar_fire = fetch_biu_ar.valid && biu_fetch_ar_ready && fetch_biu_ar.id == AXI_ID_TLC;
  assign beat = biu_fetch_r.valid && biu_fetch_r.id == AXI_ID_TLC;
  assign beat_error = biu_fetch_r.resp == AXI_RESP_SLVERR || biu_fetch_r.resp == AXI_RESP_DECERR;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      beats_q <= '0;
      error_q <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + POINTER_W'(ar_fire) - POINTER_W'(beat && biu_fetch_r.last);
      if (beat) begin
        beats_q <= biu_fetch_r.last ? 3'd0 : beats_q + 3'd1;
        error_q <= !biu_fetch_r.last && (error_q || beat_error);
      end
    end
  end

  burst_limit :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= POINTER_W'(SLOTS));
  burst_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q == send_q - receive_q);
  burst_beat_owned :
  assert property (@(posedge clk) disable iff (!rst_n) beat |-> outstanding_q != '0);
  burst_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat |-> biu_fetch_r.last == (beats_q == 3'd3));
  burst_error_report :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat && biu_fetch_r.last |=> lookup_error == $past(
    error_q || beat_error
  ));

  // Generation rule. An epoch advances with every generation change and every
  // invalidate. A miss takes the epoch of its F2 cycle from before any change
  // there, each slot and the held result keep it, and an install must carry
  // the epoch of its own cycle.
  logic [GENERATION_W-1:0] generation_q;
  logic                    change;
  logic [7:0]              epoch_q;
  logic [7:0]              epoch_now;
  logic [7:0]              miss_epoch_q;
  logic [SLOTS-1:0][7:0]   slot_epoch_q;
  logic [7:0]              held_epoch_q;

  assign change = csr_cfg.generation != generation_q || invalidate;
  assign epoch_now = epoch_q + 8'(change);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generation_q <= '0;
      epoch_q <= '0;
      miss_epoch_q <= '0;
      slot_epoch_q <= '0;
      held_epoch_q <= '0;
    end else begin
      generation_q <= csr_cfg.generation;
      epoch_q <= epoch_now;
      if (miss_valid_f2) begin
        miss_epoch_q <= epoch_q;
      end
      if (queue_push) begin
        slot_epoch_q[tail_q[PLACE_W-1:0]] <= miss_epoch_q;
      end
      if (held_load) begin
        held_epoch_q <= slot_epoch_q[head_q[PLACE_W-1:0]];
      end
    end
  end

  generation_install :
  assert property (@(posedge clk) disable iff (!rst_n)
    install_done |-> held_valid_q && held_epoch_q == epoch_now);
  generation_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    install_request |-> held_epoch_q == epoch_now);

  // A held F1 cycle always writes the held result, unless a flush drops it
  steal_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    install_steal |-> install_done || !install_request);

  // Cover points
  c_install_steal :
  cover property (@(posedge clk) disable iff (!rst_n) install_steal && install_done);
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == POINTER_W'(SLOTS));
  c_all_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding_q == POINTER_W'(SLOTS));
  c_duplicate_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) miss_valid_q && miss_held && !change);
  c_full_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
    miss_valid_q && !miss_held && count == POINTER_W'(SLOTS) && !change);
  c_flush_full :
  cover property (@(posedge clk) disable iff (!rst_n) change && count == POINTER_W'(SLOTS));
  c_flush_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) change && outstanding_q > POINTER_W'(1));

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind lod_fetch_refill lod_fetch_refill_checker #(
  .SLOTS(SLOTS)
) u_refill_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .csr_cfg           (csr_cfg),
  .invalidate        (invalidate),
  .miss_valid_f2     (miss_valid_f2),
  .miss_valid_q      (miss_valid_q),
  .miss_guest_q      (miss_guest_q),
  .miss_priv_q       (miss_priv_q),
  .head_q            (head_q),
  .receive_q         (receive_q),
  .send_q            (send_q),
  .tail_q            (tail_q),
  .slot_valid_q      (slot_valid_q),
  .slot_stale_q      (slot_stale_q),
  .slot_guest_q      (slot_guest_q),
  .slot_priv_q       (slot_priv_q),
  .queue_push        (queue_push),
  .queue_pop         (queue_pop),
  .held_load         (held_load),
  .held_valid_q      (held_valid_q),
  .held_entry_q      (held_entry_q),
  .install_request   (install_request),
  .install_done      (install_done),
  .install_steal     (install_steal),
  .fetch_biu_ar      (fetch_biu_ar),
  .biu_fetch_ar_ready(biu_fetch_ar_ready),
  .biu_fetch_r       (biu_fetch_r),
  .lookup_error      (lookup_error)
);
