// Vector integer lane, E7: clip, narrow, pack mask bits and merge with the
// old destination
//
// Inactive elements take their old value. A narrowing part fills the half of
// the destination that its section names, and a mask-producing part places
// one bit per element at its element indices, keeping every other bit.
module lod_vpu_int_write
  import lod_pkg::*;
  import lod_vpu_pkg::*;
(
  /* verilator lint_off UNUSEDSIGNAL */
  // The stage register is shared with E6, whose increment is spent here
  input  vpu_int_e6_t                stage,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                       product_select,
  input  logic [VLEN-1:0]            product_value,
  input  logic [MAX_ELEMENTS-1:0]    product_saturate,
  output logic [VLEN-1:0]            data,
  output logic                       vxsat
);

  localparam int unsigned WIDTHS = NUM_SEW;
  localparam int unsigned HALF_W = VLEN / 2;

  logic [VLEN-1:0]                     value;
  logic [MAX_ELEMENTS-1:0]             saturate;
  logic [WIDTHS-1:0][VLEN-1:0]         merged;
  logic [WIDTHS-1:0][HALF_W-1:0]       narrowed;
  logic [WIDTHS-1:0][MAX_ELEMENTS-1:0] clip_saturate;
  logic [WIDTHS-1:0][VLEN-1:0]         mask_merged;

  assign value = product_select ? product_value : stage.value;
  assign saturate = product_select ? product_saturate : stage.saturate;

  for (genvar w = 0; w < WIDTHS; w++) begin : g_width
    localparam int unsigned W = 8 << w;
    localparam int unsigned COUNT = VLEN / W;

    // Same-width merge
    always_comb begin
      for (int e = 0; e < COUNT; e++) begin
        merged[w][e*W+:W] = stage.active[e] ? value[e*W+:W] : stage.old[e*W+:W];
      end
    end

    // Mask bits of the part at its element indices
    always_comb begin
      logic [VLEN-1:0] placed;
      placed = stage.old;
      for (int e = 0; e < COUNT; e++) begin
        if (stage.active[e]) begin
          placed[int'(stage.part)*COUNT+e] = stage.flag[e];
        end
      end
      mask_merged[w] = placed;
    end

    // Narrowing: 2 x SEW elements clipped or truncated to SEW
    if (w == 0) begin : g_no_narrow
      assign narrowed[w] = '0;
      assign clip_saturate[w] = '0;
    end else begin : g_narrow
      localparam int unsigned NARROW_W = W / 2;
      always_comb begin
        narrowed[w] = '0;
        clip_saturate[w] = '0;
        for (int e = 0; e < COUNT; e++) begin
          logic [W-1:0]        wide;
          logic [NARROW_W-1:0] element;
          logic [NARROW_W-1:0] old_element;
          logic                over;
          wide = value[e*W+:W];
          element = wide[NARROW_W-1:0];
          over = 1'b0;
          if (stage.ctrl.op == VI_CLIPU && wide[W-1:NARROW_W] != '0) begin
            over = 1'b1;
            element = '1;
          end else if (stage.ctrl.op == VI_CLIP && wide[W-1:NARROW_W-1] != '0 &&
                       wide[W-1:NARROW_W-1] != '1) begin
            over = 1'b1;
            element = {wide[W-1], {(NARROW_W - 1) {!wide[W-1]}}};
          end
          old_element = stage.old[int'(stage.half)*HALF_W+e*NARROW_W+:NARROW_W];
          narrowed[w][e*NARROW_W+:NARROW_W] = stage.active[e] ? element : old_element;
          clip_saturate[w][e] = over;
        end
      end
    end
  end

  always_comb begin
    logic [MAX_ELEMENTS-1:0] saturated;
    data = merged[stage.width];
    saturated = saturate;
    if (stage.ctrl.mask_result) begin
      data = mask_merged[stage.width];
      saturated = '0;
    end else if (stage.ctrl.narrow) begin
      data = stage.old;
      data[int'(stage.half)*HALF_W+:HALF_W] = narrowed[stage.width];
      saturated = clip_saturate[stage.width];
    end
    vxsat = (saturated & stage.active) != '0;
  end

endmodule
