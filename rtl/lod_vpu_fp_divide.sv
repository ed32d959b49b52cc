// Vector divide and square root of pipe V0. A part is taken when its bundle
// leaves E4; its active elements then go one after another through a scalar
// divide/square-root unit, and each result is written into the old
// destination. We follow the owning bundle through the stages: a kill aborts
// the part, and the finished part stays valid until the bundle leaves W.
module lod_vpu_fp_divide
  import lod_pkg::*;
  import lod_vpu_fp_pkg::*;
(
  input  logic        clk,
  input  logic        rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  // Region numbers are not needed here
  input  pipe_ctrl_t  issue_pipe,
  // Only divide parts and their operand fields are read
  input  vfp_req_t    request_e4,
  /* verilator lint_on UNUSEDSIGNAL */
  output vfp_result_t divide_result,
  output logic        divide_busy
);

  localparam logic [31:0] ONES = 32'hffff_ffff;

  typedef enum logic [1:0] {
    DIVIDE_IDLE = 2'd0,
    DIVIDE_RUN  = 2'd1,
    DIVIDE_DONE = 2'd2
  } divide_state_e;

  divide_state_e         state;
  logic [NUM_STAGES-1:0] owner_stage;
  logic                  owner_killed;
  logic                  owner_leaves;
  logic                  abort;

  assign owner_killed = |(issue_pipe.kill & owner_stage);
  assign owner_leaves = owner_stage[ST_W] & ~issue_pipe.hold[ST_W];
  assign abort = (state != DIVIDE_IDLE) & (owner_killed | (owner_leaves & (state != DIVIDE_DONE)));

  // Start when a divide part leaves E4
  logic             start;
  logic [LANES-1:0] active_e4;

  assign start = (state == DIVIDE_IDLE) & request_e4.valid & request_e4.uop.divide
                 & issue_pipe.valid[ST_E4] & ~issue_pipe.hold[ST_E4] & ~issue_pipe.kill[ST_E4];

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      active_e4[j] = request_e4.body[j] & (~request_e4.uop.masked | request_e4.mask[j])
                     & ((request_e4.sew == VFP_SEW32) | (j < 2));
    end
  end

  // Part operands; a scalar is spread over every element position
  logic            sqrt;
  logic            reverse;
  logic            sew64;
  logic [2:0]      rm;
  logic            write;
  logic [VLEN-1:0] dividend;
  logic [VLEN-1:0] divisor;
  logic [VLEN-1:0] data;
  logic [4:0]      flags;

  always_ff @(posedge clk) begin
    if (start) begin
      sqrt <= request_e4.uop.op == VFP_SQRT;
      reverse <= request_e4.uop.op == VFP_RDIV;
      sew64 <= request_e4.sew == VFP_SEW64;
      rm <= request_e4.frm;
      write <= |(request_e4.body & ((request_e4.sew == VFP_SEW32) ? 4'b1111 : 4'b0011));
      dividend <= request_e4.vs2;
      if (!request_e4.uop.scalar) begin
        divisor <= request_e4.vs1;
      end else if (request_e4.sew == VFP_SEW64) begin
        divisor <= {2{request_e4.scalar}};
      end else begin
        divisor <= {LANES{unbox_single(request_e4.scalar)}};
      end
    end
  end

  // Element sequence
  logic [LANES-1:0]      pending;
  logic                  running;
  logic [1:0]            current;
  logic [1:0]            next_element;
  logic                  start_element;
  logic                  last_element;
  fp_req_t               element_request;
  fp_result_t            element_result;
  logic                  element_busy;
  pipe_ctrl_t            element_pipe;

  always_comb begin
    next_element = '0;
    for (int j = LANES - 1; j >= 0; j--) begin
      if (pending[j]) next_element = 2'(j);
    end
  end

  assign start_element = (state == DIVIDE_RUN) & ~running & (|pending) & ~element_busy & ~abort;
  assign last_element = (pending & ~(LANES'(1) << current)) == '0;

  always_comb begin
    logic [63:0] x2;
    logic [63:0] x1;
    if (sew64) begin
      x2 = dividend[64*next_element[0]+:64];
      x1 = divisor[64*next_element[0]+:64];
    end else begin
      x2 = {ONES, dividend[32*next_element+:32]};
      x1 = {ONES, divisor[32*next_element+:32]};
    end
    element_request = '0;
    element_request.valid = start_element;
    element_request.uop.valid = 1'b1;
    element_request.uop.unit = UNIT_FPU;
    element_request.uop.op = sqrt ? OP_W'(FP_SQRT) : OP_W'(FP_DIV);
    element_request.uop.fp.fmt = sew64 ? FMT_D : FMT_S;
    element_request.uop.fp.src_fmt = element_request.uop.fp.fmt;
    element_request.rm = rm;
    element_request.a = reverse ? x1 : x2;
    element_request.b = reverse ? x2 : x1;
  end

  // The scalar unit follows no bundle of its own here; we abort it by a kill
  always_comb begin
    element_pipe = '0;
    element_pipe.valid = '1;
    element_pipe.kill = {NUM_STAGES{abort}};
  end

  lod_fpu_divsqrt u_divsqrt (
    .clk                  (clk),
    .rst_n                (rst_n),
    .issue_pipe           (element_pipe),
    .start_divsqrt_e4     (start_element),
    .start_divsqrt_req_e4 (element_request),
    .divsqrt_issue_result (element_result),
    .divsqrt_issue_busy   (element_busy)
  );

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= DIVIDE_IDLE;
      owner_stage <= '0;
      pending <= '0;
      running <= 1'b0;
      current <= '0;
    end else begin
      if (state == DIVIDE_IDLE) begin
        if (start) begin
          state <= (|active_e4) ? DIVIDE_RUN : DIVIDE_DONE;
          owner_stage <= NUM_STAGES'(1) << ST_E5;
          pending <= active_e4;
          running <= 1'b0;
        end
      end else if (abort || owner_leaves) begin
        state <= DIVIDE_IDLE;
        owner_stage <= '0;
        pending <= '0;
        running <= 1'b0;
      end else begin
        if (!owner_stage[ST_W] && !(|(issue_pipe.hold & owner_stage))) begin
          owner_stage <= owner_stage << 1;
        end
        if (start_element) begin
          running <= 1'b1;
          current <= next_element;
        end
        if (running && element_result.valid) begin
          running <= 1'b0;
          pending[current] <= 1'b0;
          if (last_element) begin
            state <= DIVIDE_DONE;
          end
        end
      end
    end
  end

  // Result: the old destination with each finished element in place
  always_ff @(posedge clk) begin
    if (start) begin
      data <= request_e4.old;
      flags <= '0;
    end else if (running && element_result.valid) begin
      flags <= flags | element_result.flags;
      if (sew64) begin
        data[64*current[0]+:64] <= element_result.data;
      end else begin
        data[32*current+:32] <= element_result.data[31:0];
      end
    end
  end

  assign divide_busy = state != DIVIDE_IDLE;
  assign divide_result.valid = (state == DIVIDE_DONE) & ~owner_killed;
  assign divide_result.write = write;
  assign divide_result.data = data;
  assign divide_result.flags = flags;

endmodule
