// Guest decoder. D1 (lod_gdec_align) takes up to two instructions a cycle from
// the fetch window into a four-entry instruction buffer. D2 decodes the two
// oldest entries, pairs them when the bundle rules allow, and registers the
// bundle. D1 only needs room for two entries after D2 has taken at least one,
// so it never waits on the pairing decision and D2 always has a partner to try.
// Behind a predicted EXIT we run one stage after the native decoder, and a
// redirect or stop there empties us.

// Decode reads only the privilege, mstatus trap and FP fields of csr_cfg
/* verilator lint_off UNUSEDSIGNAL */
module lod_gdec
  import lod_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  csr_cfg_t csr_cfg,
  input  fetch_block_t [1:0] fetch_dec_window,
  output fetch_consume_t gdec_fetch_consume,
  output redirect_t gdec_fetch_redirect,
  output bundle_t gdec_issue_bundle,
  input  logic ndec_gdec_flush,
  input  logic issue_dec_stall,
  input  logic issue_dec_flush
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned BUFFER_DEPTH = 4;
  localparam int unsigned COUNT_W = 3;

  typedef struct packed {
    logic             fault;
    logic             refetch;
    logic [31:0]      raw;
    logic [31:0]      inst;
    logic [XLEN-1:0]  pc;
    logic [XLEN-1:0]  pc_next;
    excp_t            excp;
    logic             marked;
    prediction_t      pred;
  } buffer_entry_t;

  // D1
  logic                           align_enable_d1;
  logic                           align_two_d1;
  logic                           align_drained_d1;
  logic [1:0]                     item_valid_d1;
  logic [1:0]                     item_fault_d1;
  logic [1:0]                     item_refetch_d1;
  logic [1:0][31:0]               item_raw_d1;
  logic [1:0][31:0]               item_inst_d1;
  logic [1:0][XLEN-1:0]           item_pc_d1;
  logic [1:0][XLEN-1:0]           item_pc_next_d1;
  excp_t [1:0]                    item_excp_d1;
  logic [1:0]                     item_marked_d1;
  prediction_t [1:0]              item_pred_d1;
  buffer_entry_t [1:0]            item_d1;
  logic                           head_done_q;
  logic                           head_done_next_d1;
  logic                           align_halt_d1;
  logic                           d1_halt_q;
  fetch_consume_t                 align_consume_d1;

  // Instruction buffer
  buffer_entry_t [BUFFER_DEPTH-1:0] buffer_q;
  buffer_entry_t [BUFFER_DEPTH-1:0] buffer_next;
  logic [COUNT_W-1:0]             count_q;
  logic [COUNT_W-1:0]             count_next;
  logic [COUNT_W-1:0]             count_kept;
  logic [COUNT_W-1:0]             count_written;
  logic [1:0]                     pop_d2;

  // D2
  buffer_entry_t [1:0]            entry_d2;
  logic [1:0]                     have_d2;
  uop_t [1:0]                     uop_d2;
  logic [1:0]                     legal_d2;
  slot_e [1:0]                    slot_d2;
  // Each flag below is read for one entry of the pair only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0]                     pair_slot_d2;
  logic [1:0]                     system_d2;
  logic [1:0]                     ctrl_d2;
  logic [1:0]                     jal_d2;
  ctrl_kind_e [1:0]               kind_d2;
  logic [1:0]                     load_d2;
  logic [1:0]                     store_d2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0]                     normal_d2;
  logic [1:0][XLEN-1:0]           jal_target_d2;
  logic [1:0]                     jal_hit_d2;
  logic                           conflict_d2;
  logic                           pair_d2;
  logic                           last_d2;
  logic                           go_d2;
  logic                           bad0_d2;
  logic                           d2_halt_q;
  logic                           redirect_now_d2;
  logic [XLEN-1:0]                redirect_pc_d2;
  logic                           redirect_correct_d2;
  logic                           jal_fix_d2;
  bundle_t                        bundle_d2;
  bundle_t                        bundle_q;
  logic                           bundle_valid_q;
  redirect_t                      redirect_q;

  // A + B == C without carry propagation: the carry each bit needs must be the
  // carry the bit below produces
  function automatic logic sum_equals(input logic [XLEN-1:0] a, input logic [XLEN-1:0] b,
                                      input logic [XLEN-1:0] c);
    logic [XLEN-1:0] carry_in;
    logic [XLEN-2:0] carry_out;
    carry_in = a ^ b ^ c;
    carry_out = (a[XLEN-2:0] & b[XLEN-2:0]) | ((a[XLEN-2:0] | b[XLEN-2:0]) & carry_in[XLEN-2:0]);
    return !carry_in[0] && (carry_in[XLEN-1:1] == carry_out);
  endfunction

  // Flushes from issue and from the native decoder ahead of us
  logic flush;

  assign flush = issue_dec_flush || ndec_gdec_flush;

  // D1 boundaries and expansion
  assign align_enable_d1 = fetch_dec_window[0].valid && !fetch_dec_window[0].native &&
                           !issue_dec_stall && !flush && !d1_halt_q && !d2_halt_q &&
                           !redirect_q.valid;
  assign align_two_d1 = (count_q != COUNT_W'(BUFFER_DEPTH));
  assign align_drained_d1 = (count_q == '0);

  lod_gdec_align u_align (
    .fetch_dec_window (fetch_dec_window),
    .align_enable     (align_enable_d1),
    .align_two        (align_two_d1),
    .align_drained    (align_drained_d1),
    .head_done        (head_done_q),
    .item_valid       (item_valid_d1),
    .item_fault       (item_fault_d1),
    .item_refetch     (item_refetch_d1),
    .item_raw         (item_raw_d1),
    .item_inst        (item_inst_d1),
    .item_pc          (item_pc_d1),
    .item_pc_next     (item_pc_next_d1),
    .item_excp        (item_excp_d1),
    .item_marked      (item_marked_d1),
    .item_pred        (item_pred_d1),
    .head_done_next   (head_done_next_d1),
    .align_halt       (align_halt_d1),
    .align_consume    (align_consume_d1)
  );

  assign gdec_fetch_consume = align_consume_d1;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      item_d1[i].fault = item_fault_d1[i];
      item_d1[i].refetch = item_refetch_d1[i];
      item_d1[i].raw = item_raw_d1[i];
      item_d1[i].inst = item_inst_d1[i];
      item_d1[i].pc = item_pc_d1[i];
      item_d1[i].pc_next = item_pc_next_d1[i];
      item_d1[i].excp = item_excp_d1[i];
      item_d1[i].marked = item_marked_d1[i];
      item_d1[i].pred = item_pred_d1[i];
    end
  end

  // D2 decode
  assign entry_d2[0] = buffer_q[0];
  assign entry_d2[1] = buffer_q[1];
  assign have_d2[0] = (count_q != '0);
  assign have_d2[1] = (count_q > COUNT_W'(1));

  for (genvar i = 0; i < 2; i++) begin : g_decode
    lod_gdec_decode u_decode (
      .inst         (entry_d2[i].inst),
      .priv         (csr_cfg.priv),
      .fs_off       (csr_cfg.fs_off),
      .trap_vm      (csr_cfg.tvm),
      .timeout_wait (csr_cfg.tw),
      .trap_sret    (csr_cfg.tsr),
      .frm          (csr_cfg.frm),
      .uop          (uop_d2[i]),
      .legal        (legal_d2[i]),
      .slot         (slot_d2[i]),
      .pair_slot    (pair_slot_d2[i]),
      .is_system    (system_d2[i]),
      .is_ctrl      (ctrl_d2[i]),
      .is_jal       (jal_d2[i]),
      .ctrl_kind    (kind_d2[i]),
      .is_load      (load_d2[i]),
      .is_store     (store_d2[i])
    );

    assign normal_d2[i] = have_d2[i] && !entry_d2[i].fault && !entry_d2[i].refetch && legal_d2[i];
    // Jump target straight from the J-format bits, beside the decode
    logic [XLEN-1:0] jump_offset;
    assign jump_offset = {{(XLEN - 20) {entry_d2[i].inst[31]}}, entry_d2[i].inst[19:12],
                          entry_d2[i].inst[20], entry_d2[i].inst[30:21], 1'b0};
    assign jal_target_d2[i] = entry_d2[i].pc + jump_offset;
    assign jal_hit_d2[i] = entry_d2[i].marked &&
                           sum_equals(entry_d2[i].pc, jump_offset, entry_d2[i].pred.target);
  end

  // Pairing
  always_comb begin
    conflict_d2 = 1'b0;
    if (uop_d2[0].rd_type != RT_NONE) begin
      if (((uop_d2[1].rs1_type == uop_d2[0].rd_type) && (uop_d2[1].rs1 == uop_d2[0].rd)) ||
          ((uop_d2[1].rs2_type == uop_d2[0].rd_type) && (uop_d2[1].rs2 == uop_d2[0].rd)) ||
          ((uop_d2[1].rs3_type == uop_d2[0].rd_type) && (uop_d2[1].rs3 == uop_d2[0].rd)) ||
          ((uop_d2[1].rd_type == uop_d2[0].rd_type) && (uop_d2[1].rd == uop_d2[0].rd))) begin
        conflict_d2 = 1'b1;
      end
    end
    if (uop_d2[1].rd_type != RT_NONE) begin
      if (((uop_d2[0].rs1_type == uop_d2[1].rd_type) && (uop_d2[0].rs1 == uop_d2[1].rd)) ||
          ((uop_d2[0].rs2_type == uop_d2[1].rd_type) && (uop_d2[0].rs2 == uop_d2[1].rd)) ||
          ((uop_d2[0].rs3_type == uop_d2[1].rd_type) && (uop_d2[0].rs3 == uop_d2[1].rd))) begin
        conflict_d2 = 1'b1;
      end
    end
  end

  // Both FP pipes share one divide and square-root unit
  logic [1:0] fp_divsqrt_d2;

  for (genvar i = 0; i < 2; i++) begin : g_divsqrt
    assign fp_divsqrt_d2[i] = (uop_d2[i].unit == UNIT_FPU) &&
                              ((fp_op_e'(uop_d2[i].op) == FP_DIV) || (fp_op_e'(uop_d2[i].op) == FP_SQRT));
  end

  assign pair_d2 = normal_d2[0] && normal_d2[1] && !ctrl_d2[0] && !entry_d2[0].marked &&
                   !system_d2[0] && !system_d2[1] && !conflict_d2 &&
                   ((slot_d2[0] != slot_d2[1]) || pair_slot_d2[0]) &&
                   !(store_d2[0] && load_d2[1]) &&
                   !(fp_divsqrt_d2[0] && fp_divsqrt_d2[1]);
  assign last_d2 = pair_d2;
  assign go_d2 = have_d2[0] && !issue_dec_stall && !flush && !d2_halt_q;
  assign bad0_d2 = have_d2[0] && !entry_d2[0].refetch && !normal_d2[0];

  // Decode-time redirects. A taken mark that splits an instruction or sits on
  // one that is not a control transfer is a stale predictor entry: we send that
  // correction without a lookup, which tells fetch to have the entry removed.
  always_comb begin
    redirect_now_d2 = 1'b0;
    redirect_pc_d2 = entry_d2[last_d2].pc_next;
    redirect_correct_d2 = 1'b0;
    jal_fix_d2 = 1'b0;
    if (entry_d2[0].refetch) begin
      redirect_now_d2 = 1'b1;
      redirect_pc_d2 = entry_d2[0].pc;
      redirect_correct_d2 = 1'b1;
    end else if (normal_d2[last_d2] && jal_d2[last_d2] && !jal_hit_d2[last_d2]) begin
      redirect_now_d2 = 1'b1;
      redirect_pc_d2 = jal_target_d2[last_d2];
      jal_fix_d2 = 1'b1;
    end else if (normal_d2[last_d2] && entry_d2[last_d2].marked && !ctrl_d2[last_d2]) begin
      redirect_now_d2 = 1'b1;
      redirect_correct_d2 = 1'b1;
    end
    redirect_now_d2 = redirect_now_d2 && go_d2;
  end

  // Bundle
  always_comb begin
    bundle_d2 = '0;
    bundle_d2.valid = have_d2[0] && !entry_d2[0].refetch;
    bundle_d2.pc = entry_d2[0].pc;
    bundle_d2.pc_second = entry_d2[last_d2].pc;
    bundle_d2.pc_next = entry_d2[last_d2].pc_next;
    bundle_d2.guest_count = pair_d2 ? 2'd2 : 2'd1;
    bundle_d2.inst_first = entry_d2[0].raw;
    bundle_d2.inst_second = pair_d2 ? entry_d2[1].raw : 32'd0;
    if (entry_d2[0].fault) begin
      bundle_d2.fault = entry_d2[0].excp;
    end else if (bad0_d2) begin
      bundle_d2.fault.valid = 1'b1;
      bundle_d2.fault.cause = EXC_ILLEGAL_INST;
      bundle_d2.fault.tval = {{(XLEN - 32) {1'b0}}, entry_d2[0].raw};
    end
    if (normal_d2[0]) begin
      bundle_d2.serialize = system_d2[0];
      bundle_d2.has_ctrl = ctrl_d2[last_d2];
      bundle_d2.pred.taken = ctrl_d2[last_d2] && entry_d2[last_d2].marked;
      bundle_d2.pred.target = entry_d2[last_d2].pred.target;
      // A jump we redirected counts as predicted, so E4 does not redirect
      // again and its update trains the BTB as for any taken JAL
      if (jal_fix_d2) begin
        bundle_d2.pred.taken = 1'b1;
        bundle_d2.pred.target = jal_target_d2[last_d2];
      end
      bundle_d2.pred.meta = entry_d2[last_d2].pred.meta;
      bundle_d2.pred.kind = ctrl_d2[last_d2] ? kind_d2[last_d2] : CT_NONE;
      bundle_d2.slot[slot_d2[0]] = uop_d2[0];
      if (pair_d2) begin
        if (slot_d2[0] == slot_d2[1]) begin
          bundle_d2.slot[slot_d2[1]+1'b1] = uop_d2[1];
          bundle_d2.slot[slot_d2[1]+1'b1].seq = 1'b1;
        end else begin
          bundle_d2.slot[slot_d2[1]] = uop_d2[1];
          bundle_d2.slot[slot_d2[1]].seq = 1'b1;
        end
      end
    end
  end

  // Instruction buffer update
  assign pop_d2 = !go_d2 ? 2'd0 : (pair_d2 ? 2'd2 : 2'd1);
  assign count_kept = count_q - COUNT_W'(pop_d2);
  assign count_written = COUNT_W'(item_valid_d1[0]) + COUNT_W'(item_valid_d1[1]);

  always_comb begin
    buffer_next = buffer_q;
    for (int i = 0; i < BUFFER_DEPTH; i++) begin
      logic [1:0] source;
      source = 2'(i + int'(pop_d2));
      if (COUNT_W'(i) < count_kept) begin
        buffer_next[i] = buffer_q[source];
      end else if (COUNT_W'(i) == count_kept) begin
        buffer_next[i] = item_d1[0];
      end else begin
        buffer_next[i] = item_d1[1];
      end
    end
    count_next = count_kept + count_written;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (flush || redirect_now_d2) begin
      count_q <= '0;
    end else begin
      count_q <= count_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!issue_dec_stall) begin
      buffer_q <= buffer_next;
    end
  end

  // Decoder state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_done_q <= 1'b0;
      d1_halt_q <= 1'b0;
      d2_halt_q <= 1'b0;
    end else if (flush || redirect_now_d2) begin
      head_done_q <= 1'b0;
      d1_halt_q <= 1'b0;
      d2_halt_q <= 1'b0;
    end else begin
      if (align_enable_d1) begin
        head_done_q <= head_done_next_d1;
      end
      if (align_halt_d1) begin
        d1_halt_q <= 1'b1;
      end
      if (go_d2 && bad0_d2) begin
        d2_halt_q <= 1'b1;
      end
    end
  end

  // Bundle and redirect registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bundle_valid_q <= 1'b0;
      redirect_q <= '0;
    end else if (flush) begin
      bundle_valid_q <= 1'b0;
      redirect_q <= '0;
    end else begin
      if (!issue_dec_stall) begin
        bundle_valid_q <= go_d2 && bundle_d2.valid;
      end
      redirect_q.valid <= redirect_now_d2;
      redirect_q.cause <= RD_DECODE;
      redirect_q.native <= 1'b0;
      redirect_q.no_lookup <= redirect_correct_d2;
      redirect_q.pc <= redirect_pc_d2;
    end
  end

  // The payload is reset although valid guards it. Synthesis ties the bits
  // that decode never sets to their constant, and without a reset the port
  // would show the power-up value there until the first bundle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bundle_q <= '0;
    end else if (go_d2) begin
      bundle_q <= bundle_d2;
    end
  end

  always_comb begin
    gdec_issue_bundle = bundle_q;
    gdec_issue_bundle.valid = bundle_valid_q;
  end

  assign gdec_fetch_redirect = redirect_q;

endmodule
