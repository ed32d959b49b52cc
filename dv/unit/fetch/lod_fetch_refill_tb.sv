// Unit testbench of the lookup refill engine: random misses, flushes, resets
// and bus timing against a bucket memory that changes at every flush
/* verilator lint_off BLKSEQ */ // testbench processes update their own bookkeeping at once
module lod_fetch_refill_tb;
  import lod_pkg::*;

  localparam int unsigned SLOTS = TLC_REFILL_SLOTS;
  localparam int unsigned TARGETS = 12;
  localparam int unsigned CYCLES = 60000;
  localparam int unsigned HELD_LIMIT = 10;
  localparam logic [PADDR_W-1:0] HASH_BASE = 40'h80_3000_0000 >> 8;

  logic                   clk;
  logic                   rst_n;
  csr_cfg_t               csr_cfg;
  logic                   miss_valid_f2;
  logic [TLC_GUEST_W-1:0] miss_guest_f2;
  priv_e                  miss_priv_f2;
  logic                   install_request;
  logic [TLC_GUEST_W-1:0] install_guest;
  tlc_entry_t             install_entry;
  logic                   install_done;
  logic                   install_steal;
  logic                   invalidate;
  axi_ar_t                line_ar;
  logic                   line_ar_ready;
  axi_ar_t                fetch_biu_ar;
  logic                   biu_fetch_ar_ready;
  axi_r_t                 biu_fetch_r;
  logic                   lookup_error;
  logic                   read_valid_f1;

  lod_fetch_refill #(
    .SLOTS(SLOTS)
  ) u_dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .csr_cfg           (csr_cfg),
    .miss_valid_f2     (miss_valid_f2),
    .miss_guest_f2     (miss_guest_f2),
    .miss_priv_f2      (miss_priv_f2),
    .install_request   (install_request),
    .install_guest     (install_guest),
    .install_entry     (install_entry),
    .install_done      (install_done),
    .install_steal     (install_steal),
    .invalidate        (invalidate),
    .line_ar           (line_ar),
    .line_ar_ready     (line_ar_ready),
    .fetch_biu_ar      (fetch_biu_ar),
    .biu_fetch_ar_ready(biu_fetch_ar_ready),
    .biu_fetch_r       (biu_fetch_r),
    .lookup_error      (lookup_error)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Targets with buckets of their own; the bucket of target t is found by its
  // address. In epoch e, target t has an entry unless (t + e) % 3 is 0.
  logic [TLC_GUEST_W-1:0] target_guest [TARGETS];
  int unsigned            epoch;
  int                     errors;

  function automatic int target_of(logic [PADDR_W-1:0] address);
    for (int t = 0; t < TARGETS; t++) begin
      logic [15:0] index = tlc_fold(target_guest[t]) & 16'h03ff;
      if (address == {HASH_BASE[PADDR_W-1:6], 6'b0} + PADDR_W'({index, 6'b0})) begin
        return t;
      end
    end
    return -1;
  endfunction

  function automatic logic present(int t, int unsigned e);
    return (t + int'(e)) % 3 != 0;
  endfunction

  function automatic logic [TLC_NATIVE_W-1:0] native_of(int t, int unsigned e);
    return TLC_NATIVE_W'({e[15:0], 8'(t), 4'h5});
  endfunction

  // TLC side: F1 reads most cycles, never while the engine holds it
  assign install_done = install_request && !read_valid_f1 && !invalidate;

  // Bus model: bursts in order per ID, data of the AR handshake's epoch
  typedef struct {
    int          target;
    int unsigned epoch;
    longint      due;
    logic        error;
  } burst_t;

  burst_t      lookup_queue [$];
  longint      line_queue [$];
  longint      cycle;
  int          r_source;
  int          r_beat;
  int unsigned lookup_errors;
  int unsigned errors_seen;
  int unsigned installs;
  int unsigned misses;
  int unsigned flushes;
  int unsigned resets;
  int unsigned held_cycles;
  int unsigned steals;
  int unsigned missed_epoch [TARGETS];
  bit          missed [TARGETS];
  bit          quiet;
  int unsigned errors_sent;
  logic [GENERATION_W-1:0] generation_seen;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      lookup_queue.delete();
      line_queue.delete();
      r_source = -1;
      r_beat = 0;
      biu_fetch_r <= '0;
      if (fetch_biu_ar.valid && fetch_biu_ar.id == AXI_ID_TLC) begin
        $error("bucket read shown in reset");
        errors++;
      end
    end else begin
      // AR
      if (fetch_biu_ar.valid && biu_fetch_ar_ready) begin
        if (fetch_biu_ar.id == AXI_ID_TLC) begin
          burst_t burst;
          burst.target = target_of(fetch_biu_ar.addr);
          burst.epoch = epoch;
          burst.due = cycle + longint'($urandom_range(120, 5));
          burst.error = $urandom_range(99) < 4;
          if (burst.target < 0 || fetch_biu_ar.len != 8'd3 || fetch_biu_ar.size != 3'd4) begin
            $error("bucket read of %h len %0d size %0d", fetch_biu_ar.addr, fetch_biu_ar.len,
                   fetch_biu_ar.size);
            errors++;
          end
          lookup_queue.push_back(burst);
        end else begin
          line_queue.push_back(cycle + longint'($urandom_range(60, 3)));
        end
      end

      // R beat handshake
      if (biu_fetch_r.valid) begin
        r_beat++;
        if (biu_fetch_r.last) begin
          if (r_source == 1) begin
            errors_sent += lookup_queue[0].error ? 1 : 0;
            void'(lookup_queue.pop_front());
          end else begin
            void'(line_queue.pop_front());
          end
          r_source = -1;
          r_beat = 0;
        end
      end
      errors_seen += lookup_error ? 1 : 0;

      // Installs against the bucket memory of the epoch now
      if (install_done) begin
        int t;
        t = -1;
        for (int i = 0; i < TARGETS; i++) begin
          if (target_guest[i] == install_guest) begin
            t = i;
          end
        end
        installs++;
        if (t < 0 || !missed[t] || missed_epoch[t] != epoch) begin
          $error("install of %h, not missed in this epoch", install_guest);
          errors++;
        end else if (install_entry.negative == present(t, epoch)
                     || (present(t, epoch) && (install_entry.native != native_of(t, epoch)
                                              || install_entry.guest_ppn != PPN_W'(t)))) begin
          $error("install of target %0d in epoch %0d: negative %b native %h", t, epoch,
                 install_entry.negative, install_entry.native);
          errors++;
        end
      end

      // A held result never waits longer than the engine's limit
      held_cycles = install_request && !install_done ? held_cycles + 1 : 0;
      steals += install_steal ? 1 : 0;
      if (held_cycles > HELD_LIMIT) begin
        $error("held result waits %0d cycles", held_cycles);
        errors++;
      end

      // Misses belong to the epoch of their cycle unless a flush meets them
      if (miss_valid_f2 && !invalidate && csr_cfg.generation == generation_seen) begin
        for (int t = 0; t < TARGETS; t++) begin
          if (target_guest[t] == miss_guest_f2) begin
            missed[t] = 1;
            missed_epoch[t] = epoch;
          end
        end
      end
      if (invalidate || csr_cfg.generation != generation_seen) begin
        epoch++;
      end

      // Next R beat
      biu_fetch_r <= '0;
      if (r_source < 0) begin
        if (lookup_queue.size() != 0 && lookup_queue[0].due <= cycle && $urandom_range(1)) begin
          r_source = 1;
        end else if (line_queue.size() != 0 && line_queue[0] <= cycle) begin
          r_source = 0;
        end
      end
      if (r_source >= 0 && $urandom_range(99) < 80) begin
        axi_r_t beat;
        beat = '0;
        beat.valid = 1'b1;
        beat.last = r_beat == 3;
        if (r_source == 1) begin
          burst_t burst;
          burst = lookup_queue[0];
          beat.id = AXI_ID_TLC;
          if (burst.error && r_beat == 1) begin
            beat.resp = AXI_RESP_SLVERR;
            beat.data = {4{32'hdead_beef}};
          end else if (r_beat == 0) begin
            // Another guest address in the same bucket
            beat.data[XLEN-1:0] = 64'({target_guest[burst.target] ^ 39'h100, 2'(PRIV_S), 1'b1});
            beat.data[2*XLEN-1:XLEN] = 64'h1234;
          end else if (r_beat == 2 && present(burst.target, burst.epoch)) begin
            beat.data[XLEN-1:0] = 64'({target_guest[burst.target], 2'(PRIV_S), 1'b1});
            beat.data[2*XLEN-1:XLEN] = {PPN_W'(burst.target), native_of(burst.target, burst.epoch)};
          end
        end else begin
          beat.id = 4'd0;
        end
        biu_fetch_r <= beat;
      end
    end
    generation_seen = csr_cfg.generation;
  end

  // Stimulus
  initial begin
    errors = 0;
    errors_sent = 0;
    generation_seen = '0;
    epoch = 0;
    cycle = 0;
    quiet = 0;
    r_source = -1;
    r_beat = 0;
    csr_cfg = '0;
    csr_cfg.priv = PRIV_S;
    csr_cfg.hash_base = HASH_BASE;
    csr_cfg.hash_size_log2 = 5'd10;
    for (int t = 0; t < TARGETS; t++) begin
      target_guest[t] = TLC_GUEST_W'(40'h80_0000_1000 + 40'(t) * 40'h46) >> 1;
      missed[t] = 0;
    end
    miss_valid_f2 = 1'b0;
    miss_guest_f2 = '0;
    miss_priv_f2 = PRIV_S;
    invalidate = 1'b0;
    line_ar = '0;
    biu_fetch_ar_ready = 1'b0;
    read_valid_f1 = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int i = 0; i < CYCLES; i++) begin
      @(negedge clk);
      quiet = i > CYCLES - 3000;

      // A reset in mid-traffic, with a miss shown in the first cycle after it
      if (!quiet && $urandom_range(9999) == 0) begin
        #2 rst_n = 1'b0;
        resets++;
        epoch++;
        line_ar = '0;
        miss_valid_f2 = 1'b1;
        miss_guest_f2 = target_guest[$urandom_range(TARGETS - 1)];
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        continue;
      end

      miss_valid_f2 = !quiet && $urandom_range(99) < 30;
      miss_guest_f2 = target_guest[$urandom_range(TARGETS - 1)];
      invalidate = !quiet && $urandom_range(999) < 3;
      if (!quiet && $urandom_range(999) < 3) begin
        csr_cfg.generation = csr_cfg.generation + 1'b1;
      end
      flushes += invalidate ? 1 : 0;
      misses += miss_valid_f2 ? 1 : 0;
      read_valid_f1 = $urandom_range(99) < 92 && !install_steal;
      biu_fetch_ar_ready = $urandom_range(99) < 60;
      if (!line_ar.valid || line_ar_ready) begin
        line_ar = '0;
        if (!quiet && $urandom_range(99) < 5) begin
          line_ar.valid = 1'b1;
          line_ar.id = 4'd0;
          line_ar.addr = 40'h80_0010_0000;
          line_ar.len = 8'd3;
          line_ar.size = 3'd4;
        end
      end
    end

    // Everything sent must have come back and been installed or dropped
    if (lookup_queue.size() != 0 || install_request || u_dut.head_q != u_dut.tail_q) begin
      $error("not drained: %0d reads out, install request %b", lookup_queue.size(),
             install_request);
      errors++;
    end
    $display("refill: %0d misses, %0d installs, %0d flushes by invalidate, %0d resets, %0d held F1 cycles, %0d lookup errors",
             misses, installs, flushes, resets, steals, errors_seen);
    if (errors_seen != errors_sent) begin
      $error("%0d lookup errors reported for %0d bursts with an error", errors_seen, errors_sent);
      errors++;
    end
    if (installs < 500 || steals == 0 || resets == 0 || errors_seen == 0) begin
      $error("too little traffic");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
