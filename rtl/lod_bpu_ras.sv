// Return stack: speculative ring over resolved, retired and checkpoint stacks
//
// Fetch pushes calls into a ring of fresh entries, each linked to the one
// below, and reads the resolved stack once its links run out, so a wrong path
// never overwrites a live entry. Calls and returns move the resolved stack in
// E5, the retired stack at W and the checkpoint stack at each commit point. A
// mispredict drops the ring and fetch continues from the resolved stack, a
// commit flush from the retired one and a rollback from the checkpoint.
module lod_bpu_ras
  import lod_pkg::*;
  import lod_bpu_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,

  // Speculative push and pop in F2
  input  logic                        push_f2,
  input  logic                        pop_f2,
  input  logic [TARGET_W-1:0]         push_address_f2,

  // Resolution in E5
  input  logic                        resolve_valid,
  input  logic                        resolve_push,
  input  logic                        resolve_pop,
  input  logic [TARGET_W-1:0]         resolve_address,
  input  logic                        resolve_redirect,
  input  logic                        resolve_ring_valid,
  input  logic [RAS_RING_PTR_W-1:0]   resolve_ring_alloc,
  input  logic                        runahead_active,

  // Redirect from decode: back to the block's checkpoint, then its call
  input  logic                        decode_valid,
  input  ras_checkpoint_t             decode_checkpoint,
  input  logic                        decode_push,
  input  logic [TARGET_W-1:0]         decode_address,

  // Retirement at W
  input  logic                        retire_ctrl,
  input  logic                        retire_commit_point,
  input  logic                        retire_firmware,
  input  logic                        commit_flush,
  input  logic                        commit_rollback,
  input  logic                        firmware_active,

  output ras_checkpoint_t             ras_checkpoint,
  output logic [TARGET_W-1:0]         ras_top,

  // Watched by the bound checker
  output logic [RAS_RING_PTR_W-1:0]   ring_used,
  output logic [RAS_PENDING_PTR_W:0]  pending_count,
  output logic                        pending_lost,
  output logic                        restart_busy
);

  typedef logic [RAS_DEPTH-1:0][TARGET_W-1:0] stack_t;

  typedef struct packed {
    logic                         link_valid;
    logic [RAS_RING_PTR_W-1:0]    link;
    logic [TARGET_W-1:0]          address;
  } ring_entry_t;

  typedef struct packed {
    logic                         push;
    logic                         pop;
    logic [TARGET_W-1:0]          address;
  } pending_t;

  // Resolved, retired and checkpoint stacks
  stack_t                 resolved_q;
  logic [RAS_PTR_W-1:0]   resolved_depth_q;
  stack_t                 retired_q;
  logic [RAS_PTR_W-1:0]   retired_depth_q;
  stack_t                 checkpoint_q;
  logic [RAS_PTR_W-1:0]   checkpoint_depth_q;

  logic [RAS_PTR_W-1:0]   resolved_depth_d;
  stack_t                 retired_d;
  logic [RAS_PTR_W-1:0]   retired_depth_d;
  logic                   restart_q;
  logic                   restart_rollback_q;
  logic                   restart_firmware_q;
  logic                   restart_checkpoint;
  stack_t                 restart;
  logic [RAS_PTR_W-1:0]   restart_depth;

  // Resolutions between E5 and W, oldest at the head
  pending_t [RAS_PENDING_ENTRIES-1:0]  pending_q;
  logic [RAS_PENDING_PTR_W-1:0]        pending_head_q;
  logic [RAS_PENDING_PTR_W-1:0]        pending_tail_q;
  logic [RAS_PENDING_PTR_W:0]          pending_count_q;
  logic                                pending_push;
  logic                                pending_room;
  logic                                pending_wanted;
  logic                                pending_pop;
  pending_t                            pending_head;

  // Speculative ring. Entries from oldest_q up to alloc_q are unresolved.
  ring_entry_t [RAS_RING_ENTRIES-1:0]  ring_q;
  logic [RAS_RING_PTR_W-1:0]           alloc_q;
  logic [RAS_RING_PTR_W-1:0]           oldest_q;
  logic                                top_valid_q;
  logic [RAS_RING_PTR_W-1:0]           top_q;
  logic [RAS_PTR_W-1:0]                depth_q;

  logic [RAS_RING_PTR_W-1:0]           alloc_d;
  logic [RAS_RING_PTR_W-1:0]           oldest_d;
  logic [RAS_RING_PTR_W-1:0]           oldest_resolved;
  logic                                free_valid_q;
  logic [RAS_RING_PTR_W-1:0]           free_alloc_q;
  logic                                free_moves;
  logic                                top_valid_d;
  logic [RAS_RING_PTR_W-1:0]           top_d;
  logic [RAS_PTR_W-1:0]                depth_d;
  logic                                ring_write;
  logic [RAS_RING_INDEX_W-1:0]         ring_write_slot;
  ring_entry_t                         ring_write_entry;
  ring_entry_t                         top_entry;
  logic                                top_in_ring;
  logic                                decode_top_in_ring;
  logic                                decode_alloc_live;

  // An entry counts only while it is unresolved. Once it resolves, the same
  // address sits in the resolved stack at the same depth.
  assign ring_used = alloc_q - oldest_q;
  assign top_entry = ring_q[top_q[RAS_RING_INDEX_W-1:0]];
  assign top_in_ring = top_valid_q && RAS_RING_PTR_W'(top_q - oldest_q) < ring_used;

  assign ras_checkpoint = '{top_valid: top_valid_q, top: top_q, alloc: alloc_q, depth: depth_q};

  // The checkpoint's top is live if it lies in the ring below the block's own
  // allocation index, which in turn must still lie in the ring
  assign decode_alloc_live = RAS_RING_PTR_W'(decode_checkpoint.alloc - oldest_q) <= ring_used;
  assign decode_top_in_ring = decode_checkpoint.top_valid && decode_alloc_live
                              && RAS_RING_PTR_W'(decode_checkpoint.top - oldest_q)
                                 < RAS_RING_PTR_W'(decode_checkpoint.alloc - oldest_q);
  assign ras_top = top_in_ring ? top_entry.address : resolved_q[depth_q];

  // Resolved depth
  always_comb begin
    resolved_depth_d = resolved_depth_q;
    if (resolve_valid && resolve_push) begin
      resolved_depth_d = resolved_depth_q + 1'b1;
    end else if (resolve_valid && resolve_pop) begin
      resolved_depth_d = resolved_depth_q - 1'b1;
    end
  end

  // Pending resolutions. Nothing retires in runahead, and the exit clears them.
  assign pending_head = pending_q[pending_head_q];
  assign pending_count = pending_count_q;
  assign pending_pop = retire_ctrl && pending_count_q != '0;
  assign pending_room = pending_pop
                        || pending_count_q != (RAS_PENDING_PTR_W + 1)'(RAS_PENDING_ENTRIES);
  assign pending_wanted = resolve_valid && !runahead_active && !restart_q;
  assign pending_push = pending_wanted && pending_room;
  assign pending_lost = pending_wanted && !pending_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_head_q <= '0;
      pending_tail_q <= '0;
      pending_count_q <= '0;
    end else if (restart_q) begin
      pending_head_q <= '0;
      pending_tail_q <= '0;
      pending_count_q <= '0;
    end else begin
      if (pending_push) begin
        pending_tail_q <= pending_tail_q + 1'b1;
      end
      if (pending_pop) begin
        pending_head_q <= pending_head_q + 1'b1;
      end
      pending_count_q <= pending_count_q + (RAS_PENDING_PTR_W + 1)'(pending_push)
                         - (RAS_PENDING_PTR_W + 1)'(pending_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pending_push) begin
      pending_q[pending_tail_q] <= '{
        push: resolve_push,
        pop: resolve_pop,
        address: resolve_address
      };
    end
  end

  // Retired stack
  always_comb begin
    retired_d = retired_q;
    retired_depth_d = retired_depth_q;
    if (pending_pop && pending_head.push) begin
      retired_depth_d = retired_depth_q + 1'b1;
      retired_d[retired_depth_d] = pending_head.address;
    end else if (pending_pop && pending_head.pop) begin
      retired_depth_d = retired_depth_q - 1'b1;
    end
  end

  // A commit flush restarts the return stack one cycle later, to keep the
  // wide copy off the flush path. That cycle has nothing in F2, E5 or W.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q <= 1'b0;
      restart_rollback_q <= 1'b0;
      restart_firmware_q <= 1'b0;
    end else begin
      restart_q <= commit_flush;
      restart_rollback_q <= commit_rollback;
      restart_firmware_q <= commit_flush && retire_firmware;
    end
  end

  assign restart_busy = restart_q;
  // The checkpoint stack keeps the state of a micro-interrupt's entry while
  // firmware context lasts, so the calls that firmware leaves open, through
  // its exception handler for one, are forgotten when it returns
  assign restart_checkpoint = restart_rollback_q || (restart_firmware_q && !firmware_active);
  assign restart = restart_checkpoint ? checkpoint_q : retired_q;
  assign restart_depth = restart_checkpoint ? checkpoint_depth_q : retired_depth_q;

  // A resolution frees the ring entries older than its block, one cycle late
  // to keep the record read off this path. Late is safe, because a freed
  // entry still holds the right address. The range check keeps oldest_q from
  // moving back over an entry that a repair or a full ring gave up.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
    end else begin
      free_valid_q <= resolve_valid && resolve_ring_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (resolve_valid && resolve_ring_valid) begin
      free_alloc_q <= resolve_ring_alloc;
    end
  end

  assign free_moves = free_valid_q && free_alloc_q != oldest_q
                      && RAS_RING_PTR_W'(free_alloc_q - oldest_q) <= ring_used;
  assign oldest_resolved = free_moves ? free_alloc_q : oldest_q;

  // Speculative state
  always_comb begin
    alloc_d = alloc_q;
    oldest_d = oldest_resolved;
    top_valid_d = top_valid_q;
    top_d = top_q;
    depth_d = depth_q;
    ring_write = 1'b0;
    ring_write_slot = alloc_q[RAS_RING_INDEX_W-1:0];
    ring_write_entry = '{link_valid: top_in_ring, link: top_q, address: push_address_f2};

    if (restart_q) begin
      oldest_d = alloc_q;
      top_valid_d = 1'b0;
      depth_d = restart_depth;
    end else if (resolve_valid && resolve_redirect) begin
      oldest_d = alloc_q;
      top_valid_d = 1'b0;
      depth_d = resolved_depth_d;
    end else if (decode_valid) begin
      alloc_d = decode_checkpoint.alloc;
      top_valid_d = decode_checkpoint.top_valid;
      top_d = decode_checkpoint.top;
      depth_d = decode_checkpoint.depth;
      if (RAS_RING_PTR_W'(decode_checkpoint.alloc - oldest_resolved)
          > RAS_RING_PTR_W'(alloc_q - oldest_resolved)) begin
        oldest_d = decode_checkpoint.alloc;
      end
      if (decode_push) begin
        ring_write = 1'b1;
        ring_write_slot = decode_checkpoint.alloc[RAS_RING_INDEX_W-1:0];
        ring_write_entry = '{
            link_valid: decode_top_in_ring,
            link: decode_checkpoint.top,
            address: decode_address
        };
        alloc_d = decode_checkpoint.alloc + 1'b1;
        top_valid_d = 1'b1;
        top_d = decode_checkpoint.alloc;
        depth_d = decode_checkpoint.depth + 1'b1;
      end
    end else if (push_f2) begin
      ring_write = 1'b1;
      alloc_d = alloc_q + 1'b1;
      top_valid_d = 1'b1;
      top_d = alloc_q;
      depth_d = depth_q + 1'b1;
      if (ring_used == RAS_RING_PTR_W'(RAS_RING_ENTRIES) && !free_moves) begin
        oldest_d = oldest_q + 1'b1;
      end
    end else if (pop_f2) begin
      top_valid_d = top_in_ring && top_entry.link_valid;
      top_d = top_entry.link;
      depth_d = depth_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= '0;
      oldest_q <= '0;
      top_valid_q <= 1'b0;
      top_q <= '0;
      depth_q <= '0;
    end else begin
      alloc_q <= alloc_d;
      oldest_q <= oldest_d;
      top_valid_q <= top_valid_d;
      top_q <= top_d;
      depth_q <= depth_d;
    end
  end

  // Ring entries are read only between oldest_q and alloc_q, so they need no reset
  always_ff @(posedge clk) begin
    if (ring_write) begin
      ring_q[ring_write_slot] <= ring_write_entry;
    end
  end

  // Stack contents are reset, so a return never predicts an unknown target
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolved_q <= '0;
      resolved_depth_q <= '0;
    end else if (restart_q) begin
      resolved_q <= restart;
      resolved_depth_q <= restart_depth;
    end else begin
      if (resolve_valid && resolve_push) begin
        resolved_q[resolved_depth_d] <= resolve_address;
      end
      resolved_depth_q <= resolved_depth_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_q <= '0;
      retired_depth_q <= '0;
    end else if (restart_q && restart_checkpoint) begin
      retired_q <= checkpoint_q;
      retired_depth_q <= checkpoint_depth_q;
    end else begin
      if (pending_pop && pending_head.push) begin
        retired_q[retired_depth_d] <= pending_head.address;
      end
      retired_depth_q <= retired_depth_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checkpoint_q <= '0;
      checkpoint_depth_q <= '0;
    end else if (retire_commit_point && !retire_firmware) begin
      checkpoint_q <= retired_d;
      checkpoint_depth_q <= retired_depth_d;
    end
  end

endmodule
