// Decode corrections: the address of a stale taken mark, for the predictor
//
// A decoder redirect without a lookup names a stale taken mark, and the
// predictor gets the address of its last byte two cycles later. When the
// redirect goes to the start of the head block, the mark split the instruction
// there, and the marked block is still at the head of the queue or just behind
// it. Otherwise the mark sat on the instruction that ends just before the
// redirect address.
module lod_fetch_correct
  import lod_pkg::*;
(
  input  logic                    clk,
  input  logic                    rst_n,
  input  redirect_t               redirect,
  input  logic                    issue_redirect_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the address, start, finish and mark of the blocks are needed
  input  fetch_block_t [1:0]      window,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                    pending,
  output logic                    bpu_valid,
  output logic                    bpu_native,
  output logic [XLEN-1:0]         bpu_pc
);

  // We register the redirect before the decrement, which would not fit behind
  // the redirect mux
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the address, finish and mark of the block are needed
  fetch_block_t     split_block;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             correct_valid;
  logic             split_head;
  logic             split_found;
  logic             correct_valid_q;
  logic             correct_native_q;
  logic             correct_split_q;
  logic [XLEN-1:0]  correct_redirect_pc_q;
  logic [XLEN-1:0]  correct_split_pc_q;
  logic             dec_correct_valid_q;
  logic             dec_correct_native_q;

  assign correct_valid = redirect.valid && !issue_redirect_valid && redirect.cause == RD_DECODE
                         && redirect.no_lookup;
  assign split_block = window[0].pred.taken ? window[0] : window[1];
  assign split_head = window[0].valid && window[0].native == redirect.native
                      && window[0].pc[XLEN-1:FETCH_OFFSET_W] == redirect.pc[XLEN-1:FETCH_OFFSET_W]
                      && window[0].start == redirect.pc[FETCH_OFFSET_W-1:0];
  assign split_found = split_head && split_block.valid && split_block.pred.taken;

  // The decrement is done in 16-bit chunks, each with its own borrow-free
  // result, and the chunks are picked from flops, so no carry chain runs
  // through all 64 bits in one cycle
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNKS = XLEN / CHUNK_W;

  logic [XLEN-1:0]                correct_source;
  logic                           dec_correct_decrement_q;
  logic [CHUNKS-1:0][CHUNK_W-1:0] dec_correct_less_q;
  logic [CHUNKS-1:0][CHUNK_W-1:0] dec_correct_same_q;
  logic [CHUNKS-1:0]              dec_correct_zero_q;

  assign correct_source = correct_split_q ? correct_split_pc_q : correct_redirect_pc_q;

  always_comb begin
    logic borrow;
    borrow = dec_correct_decrement_q;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      bpu_pc[chunk*CHUNK_W+:CHUNK_W] = borrow ? dec_correct_less_q[chunk]
                                              : dec_correct_same_q[chunk];
      borrow = borrow && dec_correct_zero_q[chunk];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      correct_valid_q <= 1'b0;
      dec_correct_valid_q <= 1'b0;
    end else begin
      correct_valid_q <= correct_valid;
      dec_correct_valid_q <= correct_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (correct_valid) begin
      correct_native_q <= redirect.native;
      correct_split_q <= split_found;
      correct_redirect_pc_q <= redirect.pc;
      correct_split_pc_q <= {split_block.pc[XLEN-1:FETCH_OFFSET_W],
                             split_block.finish[FETCH_OFFSET_W-1:0] - 1'b1};
    end
    if (correct_valid_q) begin
      dec_correct_native_q <= correct_native_q;
      dec_correct_decrement_q <= !correct_split_q;
      for (int chunk = 0; chunk < CHUNKS; chunk++) begin
        dec_correct_less_q[chunk] <= correct_source[chunk*CHUNK_W+:CHUNK_W] - 1'b1;
        dec_correct_same_q[chunk] <= correct_source[chunk*CHUNK_W+:CHUNK_W];
        dec_correct_zero_q[chunk] <= correct_source[chunk*CHUNK_W+:CHUNK_W] == '0;
      end
    end
  end

  assign pending = correct_valid_q;
  assign bpu_valid = dec_correct_valid_q;
  assign bpu_native = dec_correct_native_q;

endmodule
