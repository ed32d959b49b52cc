// Shadow copy of the guest state at the last commit point: x1 to x31, f0 to
// f31, fcsr, the privilege mode, the guest PC and the native address of the
// bundle after the commit point. The small fields are taken at the commit point
// itself. The registers are copied in the next cycle from the working file,
// which then holds every write of the region including the commit point's own,
// so the copy is flop to flop. A restore in the copy cycle reads the working
// file directly, which holds the same values.
module lod_commit_checkpoint
  import lod_pkg::*;
  import lod_commit_pkg::*;
(
  input  logic                                clk,
  input  logic                                rst_n,

  // Commit point at W
  input  logic                                capture_w,
  input  logic [FCSR_W-1:0]                   fcsr_next,
  input  priv_e                               priv_next,

  // Working lower registers
  input  logic [NUM_ARCH_REGS-1:0][XLEN-1:0]  working_x,
  input  logic [NUM_ARCH_REGS-1:0][FLEN-1:0]  working_f,

  // Guest PC and native address
  input  logic                                pc_load,
  input  logic [XLEN-1:0]                     pc_next,
  input  logic                                native_load,
  input  logic [XLEN-1:0]                     native_next,

  // Shadow state
  output logic [NUM_ARCH_REGS-1:0][XLEN-1:0]  shadow_x,
  output logic [NUM_ARCH_REGS-1:0][FLEN-1:0]  shadow_f,
  output logic [FCSR_W-1:0]                   shadow_fcsr,
  output priv_e                               shadow_priv,
  output logic [XLEN-1:0]                     shadow_pc,
  output logic [XLEN-1:0]                     shadow_native
);

  // Bit 0 of the native address marks a checkpoint without one
  localparam logic [XLEN-1:0] NATIVE_NONE = XLEN'(1);

  logic [NUM_ARCH_REGS-1:1][XLEN-1:0]  x_q;
  logic [NUM_ARCH_REGS-1:0][FLEN-1:0]  f_q;
  logic [FCSR_W-1:0]                   fcsr_q;
  priv_e                               priv_q;
  logic [XLEN-1:0]                     pc_q;
  logic [XLEN-1:0]                     native_q;
  logic                                copy_q;

  // Copy request, one cycle after the commit point
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q <= 1'b0;
    end else begin
      copy_q <= capture_w;
    end
  end

  // Register copies reset to zero
  for (genvar r = 1; r < NUM_ARCH_REGS; r++) begin : g_shadow_x
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        x_q[r] <= '0;
      end else if (copy_q) begin
        x_q[r] <= working_x[r];
      end
    end
  end

  for (genvar r = 0; r < NUM_ARCH_REGS; r++) begin : g_shadow_f
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        f_q[r] <= '0;
      end else if (copy_q) begin
        f_q[r] <= working_f[r];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fcsr_q <= '0;
      priv_q <= PRIV_M;
    end else if (capture_w) begin
      fcsr_q <= fcsr_next;
      priv_q <= priv_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_q <= '0;
    end else if (pc_load) begin
      pc_q <= pc_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      native_q <= NATIVE_NONE;
    end else if (native_load) begin
      native_q <= native_next;
    end
  end

  // Restore view
  always_comb begin
    shadow_x[0] = '0;
    for (int r = 1; r < NUM_ARCH_REGS; r++) begin
      shadow_x[r] = copy_q ? working_x[r] : x_q[r];
    end
    for (int r = 0; r < NUM_ARCH_REGS; r++) begin
      shadow_f[r] = copy_q ? working_f[r] : f_q[r];
    end
  end

  assign shadow_fcsr = fcsr_q;
  assign shadow_priv = priv_q;
  assign shadow_pc = pc_q;
  assign shadow_native = native_q;

endmodule
