// Guest D1: finds up to two instructions in the fetch window, expands them
// and works out what the fetch queue gives up. The valid bytes of the head
// block and then of the next guest block form one parcel stream, so an
// instruction after a predicted-taken transfer or one straddling two blocks
// comes out like any other. A block that we have used up stays at the head
// until the decoder has drained, unless the next block is guest code, so the
// native decoder never gets ahead of guest bundles still in flight.
module lod_gdec_align
  import lod_pkg::*;
(
  input  fetch_block_t [1:0]          fetch_dec_window,
  input  logic                        align_enable,
  input  logic                        align_two,
  input  logic                        align_drained,
  input  logic                        head_done,
  output logic [1:0]                  item_valid,
  output logic [1:0]                  item_fault,
  output logic [1:0]                  item_refetch,
  output logic [1:0][31:0]            item_raw,
  output logic [1:0][31:0]            item_inst,
  output logic [1:0][XLEN-1:0]        item_pc,
  output logic [1:0][XLEN-1:0]        item_pc_next,
  output excp_t [1:0]                 item_excp,
  output logic [1:0]                  item_marked,
  output prediction_t [1:0]           item_pred,
  output logic                        head_done_next,
  output logic                        align_halt,
  output fetch_consume_t              align_consume
);

  localparam int unsigned NUM_PARCELS = 4;
  localparam int unsigned OFFSET_W = FETCH_OFFSET_W + 1;
  localparam int unsigned BLOCK_BASE_W = XLEN - FETCH_OFFSET_W;
  localparam logic [OFFSET_W-1:0] BLOCK_END = OFFSET_W'(FETCH_BYTES);

  // The caller checks the head block's valid and mode bits
  /* verilator lint_off UNUSEDSIGNAL */
  fetch_block_t                        block0;
  /* verilator lint_on UNUSEDSIGNAL */
  fetch_block_t                        block1;
  logic [OFFSET_W-1:0]                 ptr0;
  logic [OFFSET_W-1:0]                 avail0;
  logic [OFFSET_W-1:0]                 avail1;
  logic                                block1_guest;
  logic                                contiguous;
  logic [BLOCK_BASE_W-1:0]             block0_base_next;
  logic [BLOCK_BASE_W-1:0]             block1_base_next;

  logic [NUM_PARCELS-1:0]              parcel_valid;
  logic [NUM_PARCELS-1:0]              parcel_in1;
  logic [NUM_PARCELS-1:0][15:0]        parcel_data;
  logic [NUM_PARCELS-1:0][FETCH_OFFSET_W-1:0] parcel_offset;

  logic [1:0]                          first_valid;
  logic [1:0]                          first_in1;
  logic [1:0][15:0]                    first_data;
  logic [1:0][FETCH_OFFSET_W-1:0]      first_offset;
  logic [1:0]                          second_valid;
  logic [1:0]                          second_in1;
  logic [1:0][15:0]                    second_data;
  logic [1:0][FETCH_OFFSET_W-1:0]      second_offset;
  logic [1:0]                          first_last0;

  logic [1:0]                          is_wide;
  logic [1:0]                          straddle;
  logic [1:0]                          second_ok;
  logic [1:0]                          found_inst;
  logic [1:0]                          found_fault;
  logic [1:0]                          found_refetch;
  logic [1:0][31:0]                    expanded;
  logic [1:0][OFFSET_W-1:0]            end_offset;
  logic [1:0]                          end_in1;

  logic                                write_first;
  logic                                write_second;
  logic [OFFSET_W:0]                   used_bytes;
  logic                                block0_done;
  logic                                block1_done;
  logic                                pop0;
  logic [OFFSET_W:0]                   used_in1;
  logic [FETCH_OFFSET_W-1:0]           start1_next;
  logic [FETCH_OFFSET_W-1:0]           start0_next;

  assign block0 = fetch_dec_window[0];
  assign block1 = fetch_dec_window[1];

  // Valid byte ranges
  assign ptr0 = head_done ? block0.finish : {1'b0, block0.start};
  assign avail0 = (block0.finish > ptr0) ? block0.finish - ptr0 : '0;
  assign avail1 = (block1.finish > {1'b0, block1.start}) ? block1.finish - {1'b0, block1.start} : '0;
  assign block1_guest = block1.valid && !block1.native;
  assign block0_base_next = block0.pc[XLEN-1:FETCH_OFFSET_W] + 1'b1;
  assign block1_base_next = block1.pc[XLEN-1:FETCH_OFFSET_W] + 1'b1;
  assign contiguous = block1_guest && (block0.finish == BLOCK_END) && (block1.start == '0) &&
                      (block1.pc[XLEN-1:FETCH_OFFSET_W] == block0_base_next);

  // Parcel stream
  always_comb begin
    for (int k = 0; k < NUM_PARCELS; k++) begin
      logic [OFFSET_W-1:0] position;
      logic [FETCH_OFFSET_W-1:0] offset0;
      logic [FETCH_OFFSET_W-1:0] offset1;
      position = OFFSET_W'(2 * k);
      offset0 = ptr0[FETCH_OFFSET_W-1:0] + position[FETCH_OFFSET_W-1:0];
      offset1 = block1.start + position[FETCH_OFFSET_W-1:0] - avail0[FETCH_OFFSET_W-1:0];
      parcel_in1[k] = (position >= avail0);
      if (!parcel_in1[k]) begin
        parcel_valid[k] = 1'b1;
        parcel_offset[k] = offset0;
        parcel_data[k] = block0.data[16*offset0[FETCH_OFFSET_W-1:1]+:16];
      end else begin
        parcel_valid[k] = block1_guest && ((position - avail0) < avail1);
        parcel_offset[k] = offset1;
        parcel_data[k] = block1.data[16*offset1[FETCH_OFFSET_W-1:1]+:16];
      end
    end
  end

  // Parcels of the two instructions
  assign is_wide[0] = (parcel_data[0][1:0] == 2'b11);

  always_comb begin
    first_valid[0] = parcel_valid[0];
    first_in1[0] = parcel_in1[0];
    first_data[0] = parcel_data[0];
    first_offset[0] = parcel_offset[0];
    second_valid[0] = parcel_valid[1];
    second_in1[0] = parcel_in1[1];
    second_data[0] = parcel_data[1];
    second_offset[0] = parcel_offset[1];
    first_last0[0] = !parcel_in1[0] && parcel_in1[1];
    if (is_wide[0]) begin
      first_valid[1] = parcel_valid[2];
      first_in1[1] = parcel_in1[2];
      first_data[1] = parcel_data[2];
      first_offset[1] = parcel_offset[2];
      second_valid[1] = parcel_valid[3];
      second_in1[1] = parcel_in1[3];
      second_data[1] = parcel_data[3];
      second_offset[1] = parcel_offset[3];
      first_last0[1] = !parcel_in1[2] && parcel_in1[3];
    end else begin
      first_valid[1] = parcel_valid[1];
      first_in1[1] = parcel_in1[1];
      first_data[1] = parcel_data[1];
      first_offset[1] = parcel_offset[1];
      second_valid[1] = parcel_valid[2];
      second_in1[1] = parcel_in1[2];
      second_data[1] = parcel_data[2];
      second_offset[1] = parcel_offset[2];
      first_last0[1] = !parcel_in1[1] && parcel_in1[2];
    end
  end

  assign is_wide[1] = (first_data[1][1:0] == 2'b11);

  // Boundaries, faults and expansion
  for (genvar i = 0; i < 2; i++) begin : g_inst
    logic first_faulted;
    logic second_faulted;
    logic [BLOCK_BASE_W-1:0] first_base;
    logic [BLOCK_BASE_W-1:0] last_base;
    logic [BLOCK_BASE_W-1:0] last_base_next;
    logic [OFFSET_W-1:0] last_finish;
    logic last_taken;
    logic [FETCH_OFFSET_W-1:0] last_offset;

    assign first_base = first_in1[i] ? block1.pc[XLEN-1:FETCH_OFFSET_W] :
                                       block0.pc[XLEN-1:FETCH_OFFSET_W];
    assign first_faulted = first_in1[i] ? block1.fault.valid : block0.fault.valid;
    assign straddle[i] = is_wide[i] && !first_in1[i] && second_in1[i];
    assign second_ok[i] = second_valid[i] && (!straddle[i] || contiguous);
    assign second_faulted = is_wide[i] && second_in1[i] && block1.fault.valid;

    always_comb begin
      found_inst[i] = 1'b0;
      found_fault[i] = 1'b0;
      found_refetch[i] = 1'b0;
      if (first_valid[i]) begin
        if (first_faulted) begin
          found_fault[i] = 1'b1;
        end else if (is_wide[i] && !second_ok[i]) begin
          found_refetch[i] = first_last0[i] && block1.valid && !contiguous;
        end else if (second_faulted) begin
          found_fault[i] = 1'b1;
        end else begin
          found_inst[i] = 1'b1;
        end
      end
    end

    lod_gdec_expand u_expand (
      .parcel   (first_data[i]),
      .expanded (expanded[i])
    );

    assign end_in1[i] = is_wide[i] ? second_in1[i] : first_in1[i];
    assign last_offset = is_wide[i] ? second_offset[i] : first_offset[i];
    assign end_offset[i] = {1'b0, last_offset} + OFFSET_W'(2);
    assign last_base = end_in1[i] ? block1.pc[XLEN-1:FETCH_OFFSET_W] :
                                    block0.pc[XLEN-1:FETCH_OFFSET_W];
    assign last_base_next = end_in1[i] ? block1_base_next : block0_base_next;
    assign last_finish = end_in1[i] ? block1.finish : block0.finish;
    assign last_taken = end_in1[i] ? block1.pred.taken : block0.pred.taken;

    always_comb begin
      item_raw[i] = is_wide[i] ? {second_data[i], first_data[i]} : {16'd0, first_data[i]};
      if (found_fault[i]) begin
        item_raw[i] = '0;
      end
      item_inst[i] = is_wide[i] ? {second_data[i], first_data[i]} : expanded[i];
      item_pc[i] = {first_base, first_offset[i]};
      if (end_offset[i] == BLOCK_END) begin
        item_pc_next[i] = {last_base_next, {FETCH_OFFSET_W{1'b0}}};
      end else begin
        item_pc_next[i] = {last_base, end_offset[i][FETCH_OFFSET_W-1:0]};
      end
      item_excp[i] = '0;
      if (found_fault[i]) begin
        item_excp[i].valid = 1'b1;
        if (first_faulted) begin
          item_excp[i].cause = first_in1[i] ? block1.fault.cause : block0.fault.cause;
          item_excp[i].tval = item_pc[i];
        end else begin
          item_excp[i].cause = block1.fault.cause;
          item_excp[i].tval = {block1.pc[XLEN-1:FETCH_OFFSET_W], second_offset[i]};
        end
      end
      item_marked[i] = found_inst[i] && last_taken && (end_offset[i] == last_finish);
      item_pred[i] = end_in1[i] ? block1.pred : block0.pred;
    end
  end

  // Items written this cycle
  assign write_first = align_enable && (found_inst[0] || found_fault[0] || found_refetch[0]);
  assign write_second = align_enable && align_two && found_inst[0] &&
                        (found_inst[1] || found_fault[1] || found_refetch[1]);

  assign item_valid = {write_second, write_first};
  assign item_fault = found_fault;
  assign item_refetch = found_refetch;
  assign align_halt = (write_first && !found_inst[0]) || (write_second && !found_inst[1]);

  always_comb begin
    used_bytes = '0;
    if (write_first && found_inst[0]) begin
      used_bytes = is_wide[0] ? (OFFSET_W + 1)'(4) : (OFFSET_W + 1)'(2);
    end
    if (write_second && found_inst[1]) begin
      used_bytes = used_bytes + (is_wide[1] ? (OFFSET_W + 1)'(4) : (OFFSET_W + 1)'(2));
    end
  end

  // Fetch queue consumption
  assign block0_done = (used_bytes >= {1'b0, avail0});
  assign pop0 = align_enable && block0_done &&
                (block1_guest || (align_drained && !write_first));
  assign used_in1 = (used_bytes > {1'b0, avail0}) ? used_bytes - {1'b0, avail0} : '0;
  assign start1_next = block1.start + used_in1[FETCH_OFFSET_W-1:0];
  assign start0_next = ptr0[FETCH_OFFSET_W-1:0] + used_bytes[FETCH_OFFSET_W-1:0];
  assign block1_done = pop0 && block1_guest && (used_in1 >= {1'b0, avail1});

  always_comb begin
    head_done_next = head_done;
    align_consume = '0;
    if (align_enable) begin
      head_done_next = (block0_done && !pop0) || block1_done;
      if (pop0) begin
        align_consume.valid = 1'b1;
        align_consume.pop = 2'd1;
        if (block1.valid && !block1_done) begin
          align_consume.start = start1_next;
        end else if (block1.valid) begin
          align_consume.start = block1.start;
        end
      end else if (!block0_done && (used_bytes != '0)) begin
        align_consume.valid = 1'b1;
        align_consume.start = start0_next;
      end
    end
  end

endmodule
