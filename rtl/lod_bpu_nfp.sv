// Next-fetch predictor: 16 fully associative flop entries looked up in F1
//
// Each entry names a 32-byte block, the offset of the last byte of its first
// taken control transfer, the target, and whether that target is a guest
// address reached by an EXIT. An entry hits when the fetch offset is at or
// before that byte, which lets F1 choose the next fetch address in the same
// cycle. Entries are trained one cycle after F2 accepts a block, from
// its block prediction, so the table mirrors the BTB for the hottest taken
// branches.
module lod_bpu_nfp
  import lod_pkg::*;
  import lod_bpu_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,

  // Lookup in F1
  input  logic [XLEN-1:0]             lookup_pc_f1,
  input  logic                        lookup_native_f1,
  output nfp_pred_t                   lookup_pred_f1,
  output logic [NFP_ENTRIES-1:0]      lookup_hit_f1,

  // Training in F3, the cycle after F2
  input  logic                        train_valid_f3,
  input  logic [XLEN-1:0]             train_pc_f3,
  input  logic                        train_native_f3,
  /* verilator lint_off UNUSEDSIGNAL */
  // Every hit is taken, so the taken bit adds nothing
  input  nfp_pred_t                   train_nfp_f3,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                        train_taken_f3,
  input  logic                        train_exit_f3,
  input  logic [FETCH_OFFSET_W-1:0]   train_last_f3,
  input  logic [XLEN-1:0]             train_target_f3,

  // Removal of a stale entry, named by its block and last byte
  input  logic                        clear_valid,
  input  logic [XLEN-1:0]             clear_pc,
  input  logic                        clear_native
);

  localparam int unsigned NFP_TAG_W = BLOCK_ADDR_W + 1;

  typedef struct packed {
    logic                       valid;
    logic [NFP_TAG_W-1:0]       tag;
    logic [FETCH_OFFSET_W-1:0]  last;
    logic                       exit;
    logic [TARGET_W-1:0]        target;
  } nfp_entry_t;

  nfp_entry_t [NFP_ENTRIES-1:0]  entry_q;
  logic [NFP_INDEX_W-1:0]        victim_q;

  logic [NFP_TAG_W-1:0]          lookup_tag;
  logic [NFP_TAG_W-1:0]          train_tag;
  logic [NFP_ENTRIES-1:0]        train_match;
  logic [NFP_TAG_W-1:0]          clear_tag;
  logic [NFP_ENTRIES-1:0]        clear_match;
  logic                          train_write;
  logic                          train_clear;
  logic [NFP_INDEX_W-1:0]        write_index;
  logic                          write_found;
  nfp_entry_t                    write_entry;

  /* verilator lint_off UNUSEDSIGNAL */
  // Block address bits above 40 follow bit 40 in every valid fetch address
  function automatic logic [NFP_TAG_W-1:0] nfp_tag(input logic [XLEN-1:0] pc, input logic native);
    return {native, pc[BLOCK_ADDR_W+FETCH_OFFSET_W-1:FETCH_OFFSET_W]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lookup, lowest entry first
  assign lookup_tag = nfp_tag(lookup_pc_f1, lookup_native_f1);

  always_comb begin
    for (int i = 0; i < NFP_ENTRIES; i++) begin
      lookup_hit_f1[i] = entry_q[i].valid && entry_q[i].tag == lookup_tag
                      && lookup_pc_f1[FETCH_OFFSET_W-1:0] <= entry_q[i].last;
    end
  end

  always_comb begin
    lookup_pred_f1 = '0;
    for (int i = NFP_ENTRIES - 1; i >= 0; i--) begin
      if (lookup_hit_f1[i]) begin
        lookup_pred_f1.hit = 1'b1;
        lookup_pred_f1.taken = 1'b1;
        lookup_pred_f1.exit = entry_q[i].exit;
        lookup_pred_f1.finish = {1'b0, entry_q[i].last} + 1'b1;
        lookup_pred_f1.target = target_expand(entry_q[i].target);
      end
    end
  end

  // Training against the current contents, so one block never holds two entries
  assign train_tag = nfp_tag(train_pc_f3, train_native_f3);

  always_comb begin
    for (int i = 0; i < NFP_ENTRIES; i++) begin
      train_match[i] = entry_q[i].valid && entry_q[i].tag == train_tag;
    end
  end

  assign train_write = train_valid_f3 && train_taken_f3
                       && !(train_nfp_f3.hit
                            && train_nfp_f3.finish == {1'b0, train_last_f3} + 1'b1
                            && train_nfp_f3.exit == train_exit_f3
                            && train_nfp_f3.target == train_target_f3);
  assign train_clear = train_valid_f3 && !train_taken_f3 && train_nfp_f3.hit;

  always_comb begin
    write_index = victim_q;
    write_found = 1'b0;
    for (int i = NFP_ENTRIES - 1; i >= 0; i--) begin
      if (!entry_q[i].valid && !write_found) begin
        write_index = NFP_INDEX_W'(i);
      end
    end
    for (int i = NFP_ENTRIES - 1; i >= 0; i--) begin
      if (train_match[i]) begin
        write_index = NFP_INDEX_W'(i);
        write_found = 1'b1;
      end
    end
  end

  // Stale entry removal
  assign clear_tag = nfp_tag(clear_pc, clear_native);

  always_comb begin
    for (int i = 0; i < NFP_ENTRIES; i++) begin
      clear_match[i] = clear_valid && entry_q[i].valid && entry_q[i].tag == clear_tag
                       && entry_q[i].last == clear_pc[FETCH_OFFSET_W-1:0];
    end
  end

  assign write_entry = '{
      valid: 1'b1,
      tag: train_tag,
      last: train_last_f3,
      exit: train_exit_f3,
      target: target_pack(train_target_f3)
    };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
      victim_q <= '0;
    end else begin
      for (int i = 0; i < NFP_ENTRIES; i++) begin
        if ((train_clear && train_match[i]) || clear_match[i]) begin
          entry_q[i].valid <= 1'b0;
        end
      end
      if (train_write) begin
        entry_q[write_index] <= write_entry;
        if (!write_found) begin
          victim_q <= victim_q + 1'b1;
        end
      end
    end
  end

endmodule
