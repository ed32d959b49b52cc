// Return stack with checkpoint repair and a runahead copy
//
// Calls push and returns pop when fetch accepts a block predicted to end in
// one. A mispredict puts back the pointer and top entry that the block saw and
// then applies the real call or return. Runahead keeps a whole copy of the
// stack, because deep wrong paths overwrite more than the top.
module lod_bpu_ras
  import lod_pkg::*;
  import lod_bpu_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,

  // Speculative push and pop in F2
  input  logic                  push_f2,
  input  logic                  pop_f2,
  input  logic [TARGET_W-1:0]   push_address_f2,

  // Repair after a mispredict
  input  logic                  repair_valid,
  input  logic [RAS_PTR_W-1:0]  repair_ptr,
  input  logic [TARGET_W-1:0]   repair_top,
  input  logic                  repair_push,
  input  logic                  repair_pop,
  input  logic [TARGET_W-1:0]   repair_address,

  // Runahead checkpoint
  input  logic                  save,
  input  logic                  restore,

  output logic [RAS_PTR_W-1:0]  ras_ptr,
  output logic [TARGET_W-1:0]   ras_top
);

  logic [RAS_DEPTH-1:0][TARGET_W-1:0]  stack_q;
  logic [RAS_PTR_W-1:0]                ptr_q;
  logic [RAS_DEPTH-1:0][TARGET_W-1:0]  saved_stack_q;
  logic [RAS_PTR_W-1:0]                saved_ptr_q;

  logic [RAS_DEPTH-1:0][TARGET_W-1:0]  stack_d;
  logic [RAS_PTR_W-1:0]                ptr_d;
  logic [RAS_PTR_W-1:0]                base_ptr;

  assign ras_ptr = ptr_q;
  assign ras_top = stack_q[ptr_q];

  // Next stack state
  always_comb begin
    stack_d = stack_q;
    ptr_d = ptr_q;
    base_ptr = ptr_q;
    if (restore) begin
      stack_d = saved_stack_q;
      ptr_d = saved_ptr_q;
    end else if (repair_valid) begin
      base_ptr = repair_ptr;
      stack_d[repair_ptr] = repair_top;
      ptr_d = repair_ptr;
      if (repair_push) begin
        ptr_d = base_ptr + 1'b1;
        stack_d[ptr_d] = repair_address;
      end else if (repair_pop) begin
        ptr_d = base_ptr - 1'b1;
      end
    end else if (push_f2) begin
      ptr_d = ptr_q + 1'b1;
      stack_d[ptr_d] = push_address_f2;
    end else if (pop_f2) begin
      ptr_d = ptr_q - 1'b1;
    end
  end

  // Stack contents are reset too, so a return never predicts an unknown target
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stack_q <= '0;
      ptr_q <= '0;
      saved_stack_q <= '0;
      saved_ptr_q <= '0;
    end else begin
      stack_q <= stack_d;
      ptr_q <= ptr_d;
      if (save) begin
        saved_stack_q <= stack_q;
        saved_ptr_q <= ptr_q;
      end
    end
  end

endmodule
