// Assertions on the guest decoder's vector front
module lod_gdec_vector_checker (
  input  logic        clk,
  input  logic        rst_n,
  input  logic        flush,
  input  logic        instr_ready,
  input  logic        vtype_write,
  input  logic        decode_stop,
  input  logic        bundle_valid,
  input  logic        bundle_ready,
  input  logic        bundle_last,
  input  logic        bundle_alone,
  input  logic [1:0]  slot_valid,
  input  logic [2:0]  slot0_part,
  input  logic [2:0]  slot1_part,
  input  logic [2:0]  slot0_source,
  input  logic [2:0]  slot1_source,
  input  logic        range_last,
  input  logic        defer_commit,
  input  logic [6:0]  vstart_next,
  input  logic        mid_instruction
);

  logic [1:0] slot_valid_last;
  logic [2:0] slot0_part_last;
  logic       bundle_wait;

  // Handshake: a waiting bundle keeps its parts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bundle_wait <= 1'b0;
      slot_valid_last <= '0;
      slot0_part_last <= '0;
    end else begin
      bundle_wait <= bundle_valid && !bundle_ready && !flush;
      slot_valid_last <= slot_valid;
      slot0_part_last <= slot0_part;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    bundle_wait |-> bundle_valid && (slot_valid == slot_valid_last) &&
                    (slot0_part == slot0_part_last));

  // No new instruction while a bundle other than the last waits
  assert property (@(posedge clk) disable iff (!rst_n)
    bundle_valid && !bundle_last |-> !instr_ready);

  // An illegal or set-length bundle is alone and has no parts
  assert property (@(posedge clk) disable iff (!rst_n)
    bundle_valid && bundle_alone |-> bundle_last && (slot_valid == 2'b00));

  // A second part only beside a first: the next part, or the next field of
  // the same segment range
  assert property (@(posedge clk) disable iff (!rst_n)
    bundle_valid && slot_valid[1] |->
      slot_valid[0] && (((slot1_part == slot0_part + 3'd1) && (slot1_source == 3'd0)) ||
                        ((slot1_part == slot0_part) && (slot1_source == slot0_source + 3'd1))));

  // Only a segment range's earlier field parts defer their commit
  assert property (@(posedge clk) disable iff (!rst_n)
    bundle_valid && defer_commit |-> !range_last && !bundle_last);

  // The last bundle clears vstart, and every bundle before it is inside the instruction
  assert property (@(posedge clk) disable iff (!rst_n)
    bundle_valid && bundle_last |-> vstart_next == '0);

  assert property (@(posedge clk) disable iff (!rst_n)
    bundle_valid |-> mid_instruction == !bundle_last);

  assert property (@(posedge clk) disable iff (!rst_n) !(vtype_write && decode_stop));

endmodule

bind lod_gdec_vector lod_gdec_vector_checker u_gdec_vector_checker (
  .clk(clk),
  .rst_n(rst_n),
  .flush(flush),
  .instr_ready(instr_ready),
  .vtype_write(vtype_write),
  .decode_stop(decode_stop),
  .bundle_valid(bundle_valid),
  .bundle_ready(bundle_ready),
  .bundle_last(bundle.last),
  .bundle_alone(bundle.illegal || bundle.setvl.valid),
  .slot_valid({bundle.slot[1].valid, bundle.slot[0].valid}),
  .slot0_part(bundle.slot[0].attr.part),
  .slot1_part(bundle.slot[1].attr.part),
  .slot0_source(bundle.slot[0].attr.source),
  .slot1_source(bundle.slot[1].attr.source),
  .range_last(bundle.vec.range_last),
  .defer_commit(bundle.vec.defer_commit),
  .vstart_next(bundle.vec.vstart_next),
  .mid_instruction(bundle.vec.mid_instruction)
);
