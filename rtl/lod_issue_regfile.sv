// Working integer and FP register files with runahead invalid bits
//
// The files are written only from the write register, one cycle after W, and
// by a restore. Every read port is write-through from the write register, so a
// read sees each bundle that has left W. A port is built only on the files its
// operand position can name; the caller gives each position the register
// numbers of the stage in front of its read stage.
module lod_issue_regfile
  import lod_pkg::*;
  import lod_issue_pkg::*;
(
  input  logic                                                   clk,
  input  logic                                                   rst_n,

  // Operand ports, one per slot operand position
  input  logic      [NUM_SLOTS-1:0][NUM_OPERANDS-1:0][REG_W-1:0] read_register,
  input  reg_type_e [NUM_SLOTS-1:0][NUM_OPERANDS-1:0]            read_type,
  output slot_values_t                                           read_value,

  // W port for the commit guest PC
  input  logic [REG_W-1:0]                                       guest_pc_register_w,
  output logic [XLEN-1:0]                                        guest_pc_data_w,

  // Write register
  input  reg_write_t [NUM_SLOTS-1:0]                             write_wr,

  // Checkpoint restore
  input  logic                                                   restore,
  input  logic [NUM_ARCH_REGS-1:0][XLEN-1:0]                     shadow_x,
  input  logic [NUM_ARCH_REGS-1:0][FLEN-1:0]                     shadow_f,

  // Lower registers merged with the write register, for the checkpoint
  output logic [NUM_ARCH_REGS-1:0][XLEN-1:0]                     lower_x,
  output logic [NUM_ARCH_REGS-1:0][FLEN-1:0]                     lower_f
);

  logic [NUM_WORK_REGS-1:0][XLEN-1:0] x_data;
  logic [NUM_WORK_REGS-1:0][FLEN-1:0] f_data;
  logic [NUM_WORK_REGS-1:0]           x_invalid;
  logic [NUM_WORK_REGS-1:0]           f_invalid;

  // Operand ports
  always_comb begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      for (int j = 0; j < NUM_OPERANDS; j++) begin
        logic [REG_W-1:0]     register;
        logic [NUM_SLOTS-1:0] match;
        value_t               x_port;
        value_t               f_port;

        register = read_register[k][j];
        x_port = '0;
        f_port = '0;
        if (reads_int_file(k, j) && register != '0) begin
          x_port.data = x_data[register];
          x_port.invalid = x_invalid[register];
        end
        if (reads_fp_file(k, j)) begin
          f_port.data = f_data[register];
          f_port.invalid = f_invalid[register];
        end

        match = write_match(write_wr, register, read_type[k][j]);
        if (match != '0) begin
          read_value[k][j] = write_value(write_wr, match);
        end else if (read_type[k][j] == RT_FP) begin
          read_value[k][j] = f_port;
        end else if (read_type[k][j] == RT_INT) begin
          read_value[k][j] = x_port;
        end else begin
          read_value[k][j] = '0;
        end
      end
    end
  end

  // Guest PC port
  logic [NUM_SLOTS-1:0] guest_pc_match;
  /* verilator lint_off UNUSEDSIGNAL */
  // A guest PC is never invalid at a commit point
  value_t               guest_pc_written;
  /* verilator lint_on UNUSEDSIGNAL */

  assign guest_pc_match = write_match(write_wr, guest_pc_register_w, RT_INT);
  assign guest_pc_written = write_value(write_wr, guest_pc_match);
  assign guest_pc_data_w = (guest_pc_match != '0) ? guest_pc_written.data :
                           (guest_pc_register_w == '0) ? '0 : x_data[guest_pc_register_w];

  // Writes from the write register, which names each register at most once
  /* verilator lint_off UNUSEDSIGNAL */
  // Entry 0 of the integer file is the constant x0
  logic [NUM_WORK_REGS-1:0][XLEN-1:0] x_written;
  logic [NUM_WORK_REGS-1:0]           x_write;
  logic [NUM_WORK_REGS-1:0]           x_written_invalid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_WORK_REGS-1:0][FLEN-1:0] f_written;
  logic [NUM_WORK_REGS-1:0]           f_write;
  logic [NUM_WORK_REGS-1:0]           f_written_invalid;

  always_comb begin
    for (int r = 0; r < NUM_WORK_REGS; r++) begin
      value_t x_value;
      value_t f_value;
      x_write[r] = write_match(write_wr, REG_W'(r), RT_INT) != '0;
      f_write[r] = write_match(write_wr, REG_W'(r), RT_FP) != '0;
      x_value = write_value(write_wr, write_match(write_wr, REG_W'(r), RT_INT));
      f_value = write_value(write_wr, write_match(write_wr, REG_W'(r), RT_FP));
      x_written[r] = x_value.data;
      x_written_invalid[r] = x_value.invalid;
      f_written[r] = f_value.data;
      f_written_invalid[r] = f_value.invalid;
    end
  end

  // Restore wins over the write register in the lower half and clears every
  // invalid bit
  /* verilator lint_off UNUSEDSIGNAL */
  // Entry 0 of the integer file is the constant x0
  logic [NUM_WORK_REGS-1:0][XLEN-1:0] x_next;
  logic [NUM_WORK_REGS-1:0]           x_load;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_WORK_REGS-1:0][FLEN-1:0] f_next;
  logic [NUM_WORK_REGS-1:0]           f_load;
  logic [NUM_WORK_REGS-1:0]           x_invalid_next;
  logic [NUM_WORK_REGS-1:0]           f_invalid_next;

  always_comb begin
    for (int r = 0; r < NUM_WORK_REGS; r++) begin
      x_next[r] = x_written[r];
      f_next[r] = f_written[r];
      x_load[r] = x_write[r];
      f_load[r] = f_write[r];
      x_invalid_next[r] = x_write[r] ? x_written_invalid[r] : x_invalid[r];
      f_invalid_next[r] = f_write[r] ? f_written_invalid[r] : f_invalid[r];
      if (restore && r < NUM_ARCH_REGS) begin
        x_next[r] = shadow_x[r%NUM_ARCH_REGS];
        f_next[r] = shadow_f[r%NUM_ARCH_REGS];
        x_load[r] = 1'b1;
        f_load[r] = 1'b1;
      end
      if (restore) begin
        x_invalid_next[r] = 1'b0;
        f_invalid_next[r] = 1'b0;
      end
    end
    x_invalid_next[0] = 1'b0;
  end

  // Register data needs no reset; x0 is a constant
  assign x_data[0] = '0;

  for (genvar r = 0; r < NUM_WORK_REGS; r++) begin : g_registers
    if (r > 0) begin : g_x
      always_ff @(posedge clk) begin
        if (x_load[r]) begin
          x_data[r] <= x_next[r];
        end
      end
    end
    always_ff @(posedge clk) begin
      if (f_load[r]) begin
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

  // Checkpoint view
  always_comb begin
    lower_x[0] = '0;
    for (int r = 1; r < NUM_ARCH_REGS; r++) begin
      lower_x[r] = x_write[r] ? x_written[r] : x_data[r];
    end
    for (int r = 0; r < NUM_ARCH_REGS; r++) begin
      lower_f[r] = f_write[r] ? f_written[r] : f_data[r];
    end
  end

endmodule
