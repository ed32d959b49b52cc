// Working integer and FP register files with runahead invalid bits
module lod_issue_regfile
  import lod_pkg::*;
  import lod_issue_pkg::*;
(
  input  logic                                          clk,
  input  logic                                          rst_n,

  // IS read ports, one per slot operand
  input  logic      [NUM_SLOTS-1:0][NUM_OPERANDS-1:0][REG_W-1:0] read_register_is,
  input  reg_type_e [NUM_SLOTS-1:0][NUM_OPERANDS-1:0]            read_type_is,
  output logic      [NUM_SLOTS-1:0][NUM_OPERANDS-1:0][XLEN-1:0]  read_data_is,
  output logic      [NUM_SLOTS-1:0][NUM_OPERANDS-1:0]            read_invalid_is,

  // W read port for the commit guest PC
  input  logic [REG_W-1:0]                              guest_pc_register_w,
  output logic [XLEN-1:0]                               guest_pc_data_w,

  // W write ports
  input  reg_write_t [NUM_SLOTS-1:0]                    write_w,

  // Checkpoint restore
  input  logic                                          restore,
  input  logic [NUM_ARCH_REGS-1:0][XLEN-1:0]            shadow_x,
  input  logic [NUM_ARCH_REGS-1:0][FLEN-1:0]            shadow_f,

  // Lower registers for the checkpoint copy
  output logic [NUM_ARCH_REGS-1:0][XLEN-1:0]            lower_x,
  output logic [NUM_ARCH_REGS-1:0][FLEN-1:0]            lower_f
);

  logic [NUM_WORK_REGS-1:0][XLEN-1:0] x_data;
  logic [NUM_WORK_REGS-1:0][FLEN-1:0] f_data;
  logic [NUM_WORK_REGS-1:0]           x_invalid;
  logic [NUM_WORK_REGS-1:0]           f_invalid;

  // Reads
  always_comb begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      for (int j = 0; j < NUM_OPERANDS; j++) begin
        if (read_type_is[k][j] == RT_FP) begin
          read_data_is[k][j] = f_data[read_register_is[k][j]];
          read_invalid_is[k][j] = f_invalid[read_register_is[k][j]];
        end else if (read_type_is[k][j] == RT_INT && read_register_is[k][j] != '0) begin
          read_data_is[k][j] = x_data[read_register_is[k][j]];
          read_invalid_is[k][j] = x_invalid[read_register_is[k][j]];
        end else begin
          read_data_is[k][j] = '0;
          read_invalid_is[k][j] = 1'b0;
        end
      end
    end
  end

  assign guest_pc_data_w = (guest_pc_register_w == '0) ? '0 : x_data[guest_pc_register_w];

  // Writes, later slots win on a repeated destination (an illegal bundle anyway)
  /* verilator lint_off UNUSEDSIGNAL */
  // Entry 0 of the integer file is the constant x0
  logic [NUM_WORK_REGS-1:0][XLEN-1:0] x_next;
  logic [NUM_WORK_REGS-1:0]           x_write;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_WORK_REGS-1:0][FLEN-1:0] f_next;
  logic [NUM_WORK_REGS-1:0]           f_write;
  logic [NUM_WORK_REGS-1:0]           x_invalid_next;
  logic [NUM_WORK_REGS-1:0]           f_invalid_next;

  always_comb begin
    x_next = x_data;
    f_next = f_data;
    x_write = '0;
    f_write = '0;
    x_invalid_next = x_invalid;
    f_invalid_next = f_invalid;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (write_w[k].valid && write_w[k].rd_type == RT_INT && write_w[k].rd != '0) begin
        x_next[write_w[k].rd] = write_w[k].data;
        x_write[write_w[k].rd] = 1'b1;
        x_invalid_next[write_w[k].rd] = write_w[k].data_invalid;
      end
      if (write_w[k].valid && write_w[k].rd_type == RT_FP) begin
        f_next[write_w[k].rd] = write_w[k].data;
        f_write[write_w[k].rd] = 1'b1;
        f_invalid_next[write_w[k].rd] = write_w[k].data_invalid;
      end
    end

    // Restore overrides the lower half and clears every invalid bit
    if (restore) begin
      for (int r = 1; r < NUM_ARCH_REGS; r++) begin
        x_next[r] = shadow_x[r];
        x_write[r] = 1'b1;
      end
      for (int r = 0; r < NUM_ARCH_REGS; r++) begin
        f_next[r] = shadow_f[r];
        f_write[r] = 1'b1;
      end
      x_invalid_next = '0;
      f_invalid_next = '0;
    end
    x_invalid_next[0] = 1'b0;
  end

  // Register data needs no reset; x0 is a constant
  assign x_data[0] = '0;

  for (genvar r = 0; r < NUM_WORK_REGS; r++) begin : g_registers
    if (r > 0) begin : g_x
      always_ff @(posedge clk) begin
        if (x_write[r]) begin
          x_data[r] <= x_next[r];
        end
      end
    end
    always_ff @(posedge clk) begin
      if (f_write[r]) begin
        f_data[r] <= f_next[r];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_invalid <= '0;
      f_invalid <= '0;
    end else begin
      x_invalid <= x_invalid_next;
      f_invalid <= f_invalid_next;
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_ARCH_REGS; r++) begin
      lower_x[r] = x_data[r];
      lower_f[r] = f_data[r];
    end
  end

endmodule
