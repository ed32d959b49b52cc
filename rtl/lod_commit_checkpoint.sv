// Shadow copy of the guest state: x1 to x31, f0 to f31, fcsr, the guest PC
// and the privilege mode, all in flops. At a commit point it takes the W
// bundle's masked writes to the lower registers, with the CSR read value in
// place of the ALU0 result, and the state that follows the bundle.
module lod_commit_checkpoint
  import lod_pkg::*;
  import lod_commit_pkg::*;
(
  input  logic                                clk,
  input  logic                                rst_n,

  // Commit point at W
  input  logic                                capture_w,
  input  reg_write_t [NUM_SLOTS-1:0]          writes_w,
  input  logic [NUM_SLOTS-1:0]                write_mask_w,
  input  logic                                csr_rd_valid_w,
  input  logic [XLEN-1:0]                     csr_rdata_w,
  input  logic [FCSR_W-1:0]                   fcsr_next,
  input  priv_e                               priv_next,

  // Guest PC
  input  logic                                pc_load,
  input  logic [XLEN-1:0]                     pc_next,

  // Shadow state
  output logic [NUM_ARCH_REGS-1:0][XLEN-1:0]  shadow_x,
  output logic [NUM_ARCH_REGS-1:0][FLEN-1:0]  shadow_f,
  output logic [FCSR_W-1:0]                   shadow_fcsr,
  output priv_e                               shadow_priv,
  output logic [XLEN-1:0]                     shadow_pc
);

  logic [NUM_ARCH_REGS-1:1][XLEN-1:0]  x_q;
  logic [NUM_ARCH_REGS-1:0][FLEN-1:0]  f_q;
  logic [FCSR_W-1:0]                   fcsr_q;
  priv_e                               priv_q;
  logic [XLEN-1:0]                     pc_q;

  // Slot data, with the CSR read value replacing the ALU0 write
  logic [NUM_SLOTS-1:0][XLEN-1:0]      slot_data;
  logic [NUM_SLOTS-1:0]                slot_int;
  logic [NUM_SLOTS-1:0]                slot_fp;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_data[s] = writes_w[s].data;
      slot_int[s] = capture_w & write_mask_w[s] & writes_w[s].valid
                  & (writes_w[s].rd_type == RT_INT) & ~writes_w[s].rd[REG_W-1];
      slot_fp[s] = capture_w & write_mask_w[s] & writes_w[s].valid
                 & (writes_w[s].rd_type == RT_FP) & ~writes_w[s].rd[REG_W-1];
    end
    if (csr_rd_valid_w) begin
      slot_data[SLOT_ALU0] = csr_rdata_w;
    end
  end

  // Write ports; a bundle never writes one register from two slots
  logic [NUM_ARCH_REGS-1:1]            x_en;
  logic [NUM_ARCH_REGS-1:1][XLEN-1:0]  x_d;
  logic [NUM_ARCH_REGS-1:0]            f_en;
  logic [NUM_ARCH_REGS-1:0][FLEN-1:0]  f_d;

  always_comb begin
    for (int r = 1; r < NUM_ARCH_REGS; r++) begin
      x_en[r] = 1'b0;
      x_d[r] = '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slot_int[s] && (writes_w[s].rd[REG_W-2:0] == (REG_W-1)'(r))) begin
          x_en[r] = 1'b1;
          x_d[r] = x_d[r] | slot_data[s];
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_ARCH_REGS; r++) begin
      f_en[r] = 1'b0;
      f_d[r] = '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slot_fp[s] && (writes_w[s].rd[REG_W-2:0] == (REG_W-1)'(r))) begin
          f_en[r] = 1'b1;
          f_d[r] = f_d[r] | slot_data[s];
        end
      end
    end
  end

  // Register copies reset to zero, like the working files
  for (genvar r = 1; r < NUM_ARCH_REGS; r++) begin : g_shadow_x
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        x_q[r] <= '0;
      end else if (x_en[r]) begin
        x_q[r] <= x_d[r];
      end
    end
  end

  for (genvar r = 0; r < NUM_ARCH_REGS; r++) begin : g_shadow_f
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        f_q[r] <= '0;
      end else if (f_en[r]) begin
        f_q[r] <= f_d[r];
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

  always_comb begin
    shadow_x[0] = '0;
    for (int r = 1; r < NUM_ARCH_REGS; r++) begin
      shadow_x[r] = x_q[r];
    end
  end

  assign shadow_f = f_q;
  assign shadow_fcsr = fcsr_q;
  assign shadow_priv = priv_q;
  assign shadow_pc = pc_q;

endmodule
