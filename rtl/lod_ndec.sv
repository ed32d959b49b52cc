// Native decoder. D1 reads the header at the head of the fetch window, checks
// that the whole bundle is there (it may straddle into the next block) and
// sorts its words into micro-ops and extension words. D2 steers the n-th
// micro-op to the n-th slot named in the header, decodes all seven slots in
// parallel, checks the bundle rules and registers the bundle. One bundle a
// cycle, with a decode-time redirect for direct branches and stale predictions.
// A head block is given up as soon as its last bundle enters D1, so the guest
// decoder starts on the target of a predicted EXIT one stage behind the exit.

// Decode reads only the firmware flag and frm of csr_cfg
/* verilator lint_off UNUSEDSIGNAL */
module lod_ndec
  import lod_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  csr_cfg_t csr_cfg,
  input  fetch_block_t [1:0] fetch_dec_window,
  output fetch_consume_t ndec_fetch_consume,
  output redirect_t ndec_fetch_redirect,
  output bundle_t ndec_issue_bundle,
  output logic ndec_gdec_flush,
  input  logic issue_dec_stall,
  input  logic issue_dec_flush
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned MAX_WORDS = MAX_BUNDLE_BYTES / 4;
  localparam int unsigned WORD_INDEX_W = 3;
  localparam int unsigned OFFSET_W = FETCH_OFFSET_W + 1;
  localparam int unsigned BLOCK_BASE_W = XLEN - FETCH_OFFSET_W;
  localparam logic [OFFSET_W-1:0] BLOCK_END = OFFSET_W'(FETCH_BYTES);
  localparam int unsigned LEN_W = 4;

  // Header fields
  localparam int unsigned HDR_LEN_LSB = 0;
  localparam int unsigned HDR_SLOTS_LSB = 4;
  localparam int unsigned HDR_COMMIT = 11;
  localparam int unsigned HDR_GPC_LSB = 12;
  localparam int unsigned HDR_GCOUNT_LSB = 18;
  localparam int unsigned HDR_RSV_LSB = 26;

  typedef struct packed {
    logic                                  fault;
    logic                                  refetch;
    logic                                  malformed;
    logic [XLEN-1:0]                       pc;
    logic [XLEN-1:0]                       pc_next;
    logic [MAX_WORDS-1:0][31:0]            words;
    logic [MAX_WORDS-1:1]                  is_uop;
    logic [MAX_WORDS-1:1][WORD_INDEX_W-1:0] rank;
    logic                                  count_bad;
    excp_t                                 excp;
    logic                                  marked;
    prediction_t                           pred;
  } d1_bundle_t;

  // D1
  fetch_block_t                          block0;
  fetch_block_t                          block1;
  logic [OFFSET_W-1:0]                   ptr0;
  logic [OFFSET_W-1:0]                   avail0;
  logic [OFFSET_W-1:0]                   avail1;
  logic                                  block1_native;
  logic                                  contiguous;
  logic [BLOCK_BASE_W-1:0]               block0_base_next;
  logic [BLOCK_BASE_W-1:0]               block1_base_next;
  logic [MAX_WORDS-1:0]                  word_valid;
  logic [MAX_WORDS-1:0]                  word_in1;
  logic [MAX_WORDS-1:0][31:0]            word_data;
  logic [FETCH_OFFSET_W-1:0]             header_offset;
  logic [LEN_W-1:0]                      length;
  logic                                  length_bad;
  logic                                  misaligned;
  logic [MAX_WORDS-1:0]                  needed;
  logic                                  all_there;
  logic                                  needs_block1;
  logic                                  block1_faulted;
  logic [OFFSET_W:0]                     bundle_bytes;
  logic [OFFSET_W:0]                     end_position;
  logic                                  end_in1;
  logic [OFFSET_W-1:0]                   end_offset;
  logic [MAX_WORDS-1:1]                  uop_here_d1;
  logic [MAX_WORDS-1:1][WORD_INDEX_W-1:0] rank_d1;
  logic [2:0]                            uop_total;
  logic [2:0]                            slot_total;
  logic                                  found_bundle;
  logic                                  found_fault;
  logic                                  found_refetch;
  logic                                  found_malformed;
  logic                                  enable_d1;
  logic                                  load_d1;
  logic [OFFSET_W:0]                     used_bytes;
  logic                                  block0_done;
  logic                                  block1_done;
  logic                                  pop0;
  logic [OFFSET_W:0]                     used_in1;
  logic                                  head_done_q;
  logic                                  d1_halt_q;
  d1_bundle_t                            item_d1;
  d1_bundle_t                            bundle_d1_q;
  logic                                  valid_d1_q;

  // D2
  logic [31:0]                           header_d2;
  logic [NUM_SLOTS-1:0]                  slots_d2;
  logic [NUM_SLOTS-1:0][31:0]            slot_word_d2;
  logic [NUM_SLOTS-1:0][31:0]            slot_ext_d2;
  uop_t [NUM_SLOTS-1:0]                  uop_d2;
  logic [NUM_SLOTS-1:0]                  legal_d2;
  // Only the ALU slots carry control transfers and firmware operations
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_SLOTS-1:0]                  ctrl_d2;
  logic [NUM_SLOTS-1:0]                  jal_d2;
  logic [NUM_SLOTS-1:0]                  exit_d2;
  logic [NUM_SLOTS-1:0]                  system_d2;
  ctrl_kind_e [NUM_SLOTS-1:0]            kind_d2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  double_write_d2;
  logic                                  ctrl_many_d2;
  logic                                  system_bad_d2;
  logic                                  exit_bad_d2;
  logic                                  illegal_d2;
  logic                                  has_ctrl_d2;
  logic                                  ctrl_in_alu1_d2;
  logic [NUM_SLOTS-1:0][MAX_WORDS-1:1]   steer_d2;
  logic [MAX_WORDS-1:2][XLEN-1:0]        word_target_d2;
  logic [MAX_WORDS-1:2]                  word_hit_d2;
  logic [NUM_ALU-1:0][XLEN-1:0]          alu_target_d2;
  logic [NUM_ALU-1:0]                    alu_hit_d2;
  logic [XLEN-1:0]                       jal_target_d2;
  logic                                  jal_hit_d2;
  logic                                  go_d2;
  logic                                  bad_d2;
  logic                                  d2_halt_q;
  logic                                  redirect_now_d2;
  logic [XLEN-1:0]                       redirect_pc_d2;
  logic                                  redirect_correct_d2;
  logic                                  jal_fix_d2;
  bundle_t                               bundle_d2;
  bundle_t                               bundle_q;
  logic                                  bundle_valid_q;
  redirect_t                             redirect_q;

  function automatic logic sum_equals(input logic [XLEN-1:0] a, input logic [XLEN-1:0] b,
                                      input logic [XLEN-1:0] c);
    logic [XLEN-1:0] carry_in;
    logic [XLEN-2:0] carry_out;
    carry_in = a ^ b ^ c;
    carry_out = (a[XLEN-2:0] & b[XLEN-2:0]) | ((a[XLEN-2:0] | b[XLEN-2:0]) & carry_in[XLEN-2:0]);
    return !carry_in[0] && (carry_in[XLEN-1:1] == carry_out);
  endfunction

  // Low half of pc + offset as a Sklansky prefix adder, with its carry out.
  // A plain add was built as a ripple chain through all 64 bits, the worst
  // path of D2.
  localparam int unsigned HALF_W = XLEN / 2;

  function automatic logic [HALF_W:0] add_half(input logic [HALF_W-1:0] a,
                                               input logic [HALF_W-1:0] b);
    logic [HALF_W-1:0] generate_bits;
    logic [HALF_W-1:0] propagate_bits;
    logic [HALF_W-1:0] group_generate;
    logic [HALF_W-1:0] group_propagate;
    generate_bits = a & b;
    propagate_bits = a ^ b;
    group_generate = generate_bits;
    group_propagate = propagate_bits;
    for (int span = 1; span < HALF_W; span = span * 2) begin
      for (int i = 0; i < HALF_W; i++) begin
        if ((i / span) % 2 == 1) begin
          group_generate[i] = group_generate[i]
                              | (group_propagate[i] & group_generate[(i / span) * span - 1]);
          group_propagate[i] = group_propagate[i] & group_propagate[(i / span) * span - 1];
        end
      end
    end
    return {group_generate[HALF_W-1], propagate_bits ^ {group_generate[HALF_W-2:0], 1'b0}};
  endfunction

  // Whether one block base follows the other, checked carry-free like
  // sum_equals so the increment stays off the contiguity check
  function automatic logic base_follows(input logic [BLOCK_BASE_W-1:0] base,
                                        input logic [BLOCK_BASE_W-1:0] next);
    logic [BLOCK_BASE_W-1:0] one;
    logic [BLOCK_BASE_W-1:0] carry_in;
    logic [BLOCK_BASE_W-2:0] carry_out;
    one = BLOCK_BASE_W'(1);
    carry_in = base ^ one ^ next;
    carry_out = (base[BLOCK_BASE_W-2:0] & one[BLOCK_BASE_W-2:0])
                | ((base[BLOCK_BASE_W-2:0] | one[BLOCK_BASE_W-2:0])
                   & carry_in[BLOCK_BASE_W-2:0]);
    return !carry_in[0] && (carry_in[BLOCK_BASE_W-1:1] == carry_out);
  endfunction

  assign block0 = fetch_dec_window[0];
  assign block1 = fetch_dec_window[1];

  // Valid byte ranges
  assign ptr0 = head_done_q ? block0.finish : {1'b0, block0.start};
  assign avail0 = (block0.finish > ptr0) ? block0.finish - ptr0 : '0;
  assign avail1 = (block1.finish > {1'b0, block1.start}) ? block1.finish - {1'b0, block1.start} : '0;
  assign block1_native = block1.valid && block1.native;
  assign block0_base_next = block0.pc[XLEN-1:FETCH_OFFSET_W] + 1'b1;
  assign block1_base_next = block1.pc[XLEN-1:FETCH_OFFSET_W] + 1'b1;
  assign contiguous = block1_native && (block0.finish == BLOCK_END) && (block1.start == '0) &&
                      base_follows(block0.pc[XLEN-1:FETCH_OFFSET_W],
                                   block1.pc[XLEN-1:FETCH_OFFSET_W]);

  // Word stream: the rest of the head block, then the next native block
  always_comb begin
    for (int k = 0; k < MAX_WORDS; k++) begin
      logic [OFFSET_W-1:0] position;
      logic [WORD_INDEX_W-1:0] index0;
      logic [WORD_INDEX_W-1:0] index1;
      position = OFFSET_W'(4 * k);
      index0 = ptr0[FETCH_OFFSET_W-1:2] + WORD_INDEX_W'(k);
      index1 = block1.start[FETCH_OFFSET_W-1:2] + WORD_INDEX_W'(k) - avail0[FETCH_OFFSET_W-1:2];
      word_in1[k] = (position >= avail0);
      if (!word_in1[k]) begin
        word_valid[k] = 1'b1;
        word_data[k] = block0.data[32*index0+:32];
      end else begin
        word_valid[k] = block1_native && ((position - avail0) < avail1) &&
                        ((avail0 == '0) || contiguous);
        word_data[k] = block1.data[32*index1+:32];
      end
    end
  end

  // Bundle extent
  assign header_offset = word_in1[0] ? block1.start : ptr0[FETCH_OFFSET_W-1:0];
  assign length = word_data[0][HDR_LEN_LSB+:LEN_W];
  assign length_bad = (length == '0) || (length > LEN_W'(MAX_WORDS));
  assign misaligned = (header_offset[1:0] != 2'b00) ||
                      (word_in1[0] ? (avail1[1:0] != 2'b00) : (avail0[1:0] != 2'b00));
  assign bundle_bytes = {1'b0, length, 2'b00};
  assign end_position = bundle_bytes;
  assign end_in1 = (end_position > {1'b0, avail0});

  always_comb begin
    for (int k = 0; k < MAX_WORDS; k++) begin
      needed[k] = (LEN_W'(k) < length);
    end
  end

  assign all_there = &(word_valid | ~needed);
  assign needs_block1 = !word_in1[0] && |(needed & word_in1);
  assign block1_faulted = needs_block1 && block1.fault.valid;

  always_comb begin
    found_bundle = 1'b0;
    found_fault = 1'b0;
    found_refetch = 1'b0;
    found_malformed = 1'b0;
    if (word_valid[0]) begin
      if (word_in1[0] ? block1.fault.valid : block0.fault.valid) begin
        found_fault = 1'b1;
      end else if (misaligned || length_bad) begin
        found_malformed = 1'b1;
      end else if (needs_block1 && block1.valid && (!contiguous || !all_there)) begin
        // A taken mark inside the bundle: its next block is the predicted target
        found_refetch = 1'b1;
      end else if (all_there) begin
        if (block1_faulted) begin
          found_fault = 1'b1;
        end else begin
          found_bundle = 1'b1;
        end
      end
    end
  end

  // Micro-op and extension words
  always_comb begin
    logic [WORD_INDEX_W-1:0] rank;
    uop_here_d1 = '0;
    rank = '0;
    for (int k = 1; k < MAX_WORDS; k++) begin
      if (k == 1) begin
        uop_here_d1[k] = needed[k];
      end else begin
        uop_here_d1[k] = needed[k] && !(uop_here_d1[k-1] && word_data[k-1][0]);
      end
      rank_d1[k] = rank;
      rank = rank + WORD_INDEX_W'(uop_here_d1[k]);
    end
    uop_total = rank;
  end

  always_comb begin
    slot_total = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_total = slot_total + 3'(word_data[0][HDR_SLOTS_LSB+s]);
    end
  end

  // D1 item
  always_comb begin
    logic last_uop_extends;
    last_uop_extends = 1'b0;
    for (int k = 1; k < MAX_WORDS; k++) begin
      if (LEN_W'(k + 1) == length) begin
        last_uop_extends = uop_here_d1[k] && word_data[k][0];
      end
    end
    item_d1.is_uop = uop_here_d1;
    item_d1.rank = rank_d1;
    item_d1.fault = found_fault;
    item_d1.refetch = found_refetch;
    item_d1.malformed = found_malformed;
    item_d1.words = word_data;
    item_d1.count_bad = (uop_total != slot_total) || last_uop_extends;
    item_d1.pc = {word_in1[0] ? block1.pc[XLEN-1:FETCH_OFFSET_W] : block0.pc[XLEN-1:FETCH_OFFSET_W],
                  header_offset};
    if (end_in1) begin
      end_offset = {1'b0, block1.start} + end_position[OFFSET_W-1:0] - avail0;
    end else begin
      end_offset = ptr0 + end_position[OFFSET_W-1:0];
    end
    if (end_offset == BLOCK_END) begin
      item_d1.pc_next = {end_in1 ? block1_base_next : block0_base_next, {FETCH_OFFSET_W{1'b0}}};
    end else begin
      item_d1.pc_next = {
        end_in1 ? block1.pc[XLEN-1:FETCH_OFFSET_W] : block0.pc[XLEN-1:FETCH_OFFSET_W],
        end_offset[FETCH_OFFSET_W-1:0]
      };
    end
    item_d1.excp = '0;
    if (found_fault) begin
      item_d1.excp.valid = 1'b1;
      if (word_in1[0] ? block1.fault.valid : block0.fault.valid) begin
        item_d1.excp.cause = word_in1[0] ? block1.fault.cause : block0.fault.cause;
        item_d1.excp.tval = item_d1.pc;
      end else begin
        item_d1.excp.cause = block1.fault.cause;
        item_d1.excp.tval = {block1.pc[XLEN-1:FETCH_OFFSET_W], block1.start};
      end
    end
    item_d1.marked = found_bundle &&
                     (end_in1 ? (block1.pred.taken && (end_offset == block1.finish)) :
                                (block0.pred.taken && (end_offset == block0.finish)));
    item_d1.pred = end_in1 ? block1.pred : block0.pred;
  end

  // Fetch queue consumption
  assign enable_d1 = block0.valid && block0.native && !issue_dec_stall && !issue_dec_flush &&
                     !d1_halt_q && !d2_halt_q && !redirect_q.valid;
  assign load_d1 = enable_d1 && (found_bundle || found_fault || found_refetch || found_malformed);
  assign used_bytes = (enable_d1 && found_bundle) ? bundle_bytes : '0;
  assign block0_done = (used_bytes >= {1'b0, avail0});
  assign pop0 = enable_d1 && block0_done;
  assign used_in1 = (used_bytes > {1'b0, avail0}) ? used_bytes - {1'b0, avail0} : '0;
  assign block1_done = pop0 && block1_native && (used_in1 >= {1'b0, avail1});

  always_comb begin
    ndec_fetch_consume = '0;
    if (enable_d1) begin
      if (pop0) begin
        ndec_fetch_consume.valid = 1'b1;
        ndec_fetch_consume.pop = 2'd1;
        if (block1.valid && !block1_done) begin
          ndec_fetch_consume.start = block1.start + used_in1[FETCH_OFFSET_W-1:0];
        end else if (block1.valid) begin
          ndec_fetch_consume.start = block1.start;
        end
      end else if (!block0_done && (used_bytes != '0)) begin
        ndec_fetch_consume.valid = 1'b1;
        ndec_fetch_consume.start = ptr0[FETCH_OFFSET_W-1:0] + used_bytes[FETCH_OFFSET_W-1:0];
      end
    end
  end

  // D1 register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d1_q <= 1'b0;
      head_done_q <= 1'b0;
      d1_halt_q <= 1'b0;
    end else if (issue_dec_flush || redirect_now_d2) begin
      valid_d1_q <= 1'b0;
      head_done_q <= 1'b0;
      d1_halt_q <= 1'b0;
    end else begin
      if (!issue_dec_stall) begin
        valid_d1_q <= load_d1;
      end
      if (enable_d1) begin
        head_done_q <= block1_done;
      end
      if (load_d1 && !found_bundle) begin
        d1_halt_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_d1) begin
      bundle_d1_q <= item_d1;
    end
  end

  // D2 slot steering: the n-th micro-op goes to the n-th slot in the mask
  assign header_d2 = bundle_d1_q.words[0];
  assign slots_d2 = header_d2[HDR_SLOTS_LSB+:NUM_SLOTS];

  always_comb begin
    logic [WORD_INDEX_W-1:0] slot_rank;
    slot_rank = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_word_d2[s] = '0;
      slot_ext_d2[s] = '0;
      for (int k = 1; k < MAX_WORDS; k++) begin
        steer_d2[s][k] = bundle_d1_q.is_uop[k] && (bundle_d1_q.rank[k] == slot_rank);
        if (steer_d2[s][k]) begin
          slot_word_d2[s] = slot_word_d2[s] | bundle_d1_q.words[k];
          if (k + 1 < MAX_WORDS) begin
            slot_ext_d2[s] = slot_ext_d2[s] | bundle_d1_q.words[(k+1)%MAX_WORDS];
          end
        end
      end
      slot_rank = slot_rank + WORD_INDEX_W'(slots_d2[s]);
    end
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    lod_ndec_uop #(
      .SLOT(slot_e'(s))
    ) u_uop (
      .word      (slot_word_d2[s]),
      .extension (slot_ext_d2[s]),
      .frm       (csr_cfg.frm),
      .firmware  (csr_cfg.firmware),
      .uop       (uop_d2[s]),
      .legal     (legal_d2[s]),
      .is_ctrl   (ctrl_d2[s]),
      .is_jal    (jal_d2[s]),
      .is_exit   (exit_d2[s]),
      .is_system (system_d2[s]),
      .ctrl_kind (kind_d2[s])
    );
  end

  // Bundle rules
  always_comb begin
    double_write_d2 = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      for (int t = s + 1; t < NUM_SLOTS; t++) begin
        if (slots_d2[s] && slots_d2[t] && (uop_d2[s].rd_type != RT_NONE) &&
            (uop_d2[s].rd_type == uop_d2[t].rd_type) && (uop_d2[s].rd == uop_d2[t].rd)) begin
          double_write_d2 = 1'b1;
        end
      end
    end
  end

  assign ctrl_many_d2 = slots_d2[SLOT_ALU0] && ctrl_d2[SLOT_ALU0] &&
                        slots_d2[SLOT_ALU1] && ctrl_d2[SLOT_ALU1];
  assign system_bad_d2 = slots_d2[SLOT_ALU0] && system_d2[SLOT_ALU0] &&
                         (slots_d2 != NUM_SLOTS'(1 << SLOT_ALU0));
  assign exit_bad_d2 = ((slots_d2[SLOT_ALU0] && exit_d2[SLOT_ALU0]) ||
                        (slots_d2[SLOT_ALU1] && exit_d2[SLOT_ALU1])) && !header_d2[HDR_COMMIT];
  // Both FP pipes share one divide and square-root unit
  logic [NUM_FP-1:0] fp_divsqrt_d2;

  for (genvar i = 0; i < NUM_FP; i++) begin : g_divsqrt
    assign fp_divsqrt_d2[i] = slots_d2[int'(SLOT_FP0) + i] &&
                              ((fp_op_e'(uop_d2[int'(SLOT_FP0) + i].op) == FP_DIV) ||
                               (fp_op_e'(uop_d2[int'(SLOT_FP0) + i].op) == FP_SQRT));
  end

  assign illegal_d2 = bundle_d1_q.malformed || bundle_d1_q.count_bad ||
                      (header_d2[31:HDR_RSV_LSB] != '0) || |(slots_d2 & ~legal_d2) ||
                      double_write_d2 || ctrl_many_d2 || system_bad_d2 || exit_bad_d2 ||
                      (&fp_divsqrt_d2);
  assign bad_d2 = !bundle_d1_q.refetch && (bundle_d1_q.fault || illegal_d2);
  assign go_d2 = valid_d1_q && !issue_dec_stall && !issue_dec_flush && !d2_halt_q;

  // Control transfer and decode-time redirects
  assign ctrl_in_alu1_d2 = slots_d2[SLOT_ALU1] && ctrl_d2[SLOT_ALU1];
  assign has_ctrl_d2 = (slots_d2[SLOT_ALU0] && ctrl_d2[SLOT_ALU0]) || ctrl_in_alu1_d2;
  // The high half of a target is the pc's, one more or one less
  logic [HALF_W-1:0] pc_high_plus_d2;
  logic [HALF_W-1:0] pc_high_minus_d2;

  assign pc_high_plus_d2 = bundle_d1_q.pc[XLEN-1:HALF_W] + 1'b1;
  assign pc_high_minus_d2 = bundle_d1_q.pc[XLEN-1:HALF_W] - 1'b1;

  // A direct branch always takes its offset from the extension word. We add
  // the pc to every word that can be an extension, beside the slot steering,
  // and steer the sums like the words, because adding after the steering
  // missed the clock.
  for (genvar k = 2; k < MAX_WORDS; k++) begin : g_word_target
    logic [XLEN-1:0] offset;
    logic [HALF_W:0] low_sum;

    assign offset = {{(XLEN - 32) {bundle_d1_q.words[k][31]}}, bundle_d1_q.words[k]};
    assign low_sum = add_half(bundle_d1_q.pc[HALF_W-1:0], bundle_d1_q.words[k]);
    assign word_target_d2[k][HALF_W-1:0] = low_sum[HALF_W-1:0];
    always_comb begin
      case ({
        bundle_d1_q.words[k][31], low_sum[HALF_W]
      })
        2'b01: word_target_d2[k][XLEN-1:HALF_W] = pc_high_plus_d2;
        2'b10: word_target_d2[k][XLEN-1:HALF_W] = pc_high_minus_d2;
        default: word_target_d2[k][XLEN-1:HALF_W] = bundle_d1_q.pc[XLEN-1:HALF_W];
      endcase
    end
    assign word_hit_d2[k] = sum_equals(bundle_d1_q.pc, offset, bundle_d1_q.pred.target);
  end

  // An ALU slot without an extension word has a zero offset
  always_comb begin
    for (int a = 0; a < NUM_ALU; a++) begin
      logic extended;
      extended = 1'b0;
      alu_target_d2[a] = '0;
      alu_hit_d2[a] = 1'b0;
      for (int k = 1; k + 1 < MAX_WORDS; k++) begin
        if (steer_d2[int'(SLOT_ALU0)+a][k]) begin
          extended = 1'b1;
          alu_target_d2[a] = alu_target_d2[a] | word_target_d2[k+1];
          alu_hit_d2[a] = alu_hit_d2[a] | word_hit_d2[k+1];
        end
      end
      if (!extended) begin
        alu_target_d2[a] = bundle_d1_q.pc;
        alu_hit_d2[a] = bundle_d1_q.pc == bundle_d1_q.pred.target;
      end
    end
  end

  assign jal_target_d2 = ctrl_in_alu1_d2 ? alu_target_d2[1] : alu_target_d2[0];
  // A JAL under an exit mark missed even when the guest target has its value,
  // because fetch went on in guest mode
  assign jal_hit_d2 = bundle_d1_q.marked && !bundle_d1_q.pred.exit
                      && (ctrl_in_alu1_d2 ? alu_hit_d2[1] : alu_hit_d2[0]);

  // A stale taken mark is corrected without a lookup, so fetch has the
  // predictor entry removed
  always_comb begin
    logic is_jal;
    is_jal = (slots_d2[SLOT_ALU0] && jal_d2[SLOT_ALU0]) || (slots_d2[SLOT_ALU1] && jal_d2[SLOT_ALU1]);
    redirect_now_d2 = 1'b0;
    redirect_pc_d2 = bundle_d1_q.pc_next;
    redirect_correct_d2 = 1'b0;
    jal_fix_d2 = 1'b0;
    if (bundle_d1_q.refetch) begin
      redirect_now_d2 = 1'b1;
      redirect_pc_d2 = bundle_d1_q.pc;
      redirect_correct_d2 = 1'b1;
    end else if (!bad_d2 && is_jal && !jal_hit_d2) begin
      redirect_now_d2 = 1'b1;
      redirect_pc_d2 = jal_target_d2;
      jal_fix_d2 = 1'b1;
    end else if (!bad_d2 && bundle_d1_q.marked && !has_ctrl_d2) begin
      redirect_now_d2 = 1'b1;
      redirect_correct_d2 = 1'b1;
    end
    redirect_now_d2 = redirect_now_d2 && go_d2;
  end

  // Bundle
  always_comb begin
    bundle_d2 = '0;
    bundle_d2.valid = !bundle_d1_q.refetch;
    bundle_d2.native = 1'b1;
    bundle_d2.pc = bundle_d1_q.pc;
    bundle_d2.pc_second = bundle_d1_q.pc;
    bundle_d2.pc_next = bundle_d1_q.pc_next;
    bundle_d2.inst_first = header_d2;
    bundle_d2.inst_second = bundle_d1_q.is_uop[1] ? bundle_d1_q.words[1] : 32'd0;
    bundle_d2.pred.meta = bundle_d1_q.pred.meta;
    bundle_d2.pred.target = bundle_d1_q.pred.target;
    if (bundle_d1_q.fault) begin
      bundle_d2.fault = bundle_d1_q.excp;
    end else if (illegal_d2) begin
      bundle_d2.fault.valid = 1'b1;
      bundle_d2.fault.cause = EVT_ILLEGAL_BUNDLE;
      bundle_d2.fault.tval = bundle_d1_q.pc;
    end else begin
      bundle_d2.commit.valid = header_d2[HDR_COMMIT];
      bundle_d2.commit.guest_pc_reg = header_d2[HDR_GPC_LSB+:REG_W];
      bundle_d2.commit.guest_count = header_d2[HDR_GCOUNT_LSB+:8];
      bundle_d2.serialize = slots_d2[SLOT_ALU0] && system_d2[SLOT_ALU0];
      bundle_d2.has_ctrl = has_ctrl_d2;
      bundle_d2.pred.taken = has_ctrl_d2 && bundle_d1_q.marked;
      bundle_d2.pred.exit = has_ctrl_d2 && bundle_d1_q.marked && bundle_d1_q.pred.exit;
      // A jump we redirected counts as predicted, so E4 does not redirect again
      if (jal_fix_d2) begin
        bundle_d2.pred.taken = 1'b1;
        bundle_d2.pred.exit = 1'b0;
        bundle_d2.pred.target = jal_target_d2;
      end
      bundle_d2.pred.kind = !has_ctrl_d2 ? CT_NONE :
                            (ctrl_in_alu1_d2 ? kind_d2[SLOT_ALU1] : kind_d2[SLOT_ALU0]);
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slots_d2[s]) begin
          bundle_d2.slot[s] = uop_d2[s];
        end
      end
    end
  end

  // Decoder state, bundle and redirect registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d2_halt_q <= 1'b0;
      bundle_valid_q <= 1'b0;
      redirect_q <= '0;
    end else if (issue_dec_flush) begin
      d2_halt_q <= 1'b0;
      bundle_valid_q <= 1'b0;
      redirect_q <= '0;
    end else begin
      if (go_d2 && bad_d2) begin
        d2_halt_q <= 1'b1;
      end
      if (!issue_dec_stall) begin
        bundle_valid_q <= go_d2 && bundle_d2.valid;
      end
      redirect_q.valid <= redirect_now_d2;
      redirect_q.cause <= RD_DECODE;
      redirect_q.native <= 1'b1;
      redirect_q.no_lookup <= redirect_correct_d2;
      redirect_q.pc <= redirect_pc_d2;
    end
  end

  always_ff @(posedge clk) begin
    if (go_d2) begin
      bundle_q <= bundle_d2;
    end
  end

  always_comb begin
    ndec_issue_bundle = bundle_q;
    ndec_issue_bundle.valid = bundle_valid_q;
  end

  assign ndec_fetch_redirect = redirect_q;

  // The guest decoder may already be decoding the target of a predicted EXIT.
  // It is emptied while we redirect or stand stopped on a bad bundle, since
  // everything it holds then lies on a wrong path.
  assign ndec_gdec_flush = redirect_q.valid || d2_halt_q;

endmodule
