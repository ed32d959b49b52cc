// Testbench device: exit, console, interrupt lines, counting and time registers
/* verilator lint_off BLKSEQ */ // testbench processes update their own bookkeeping at once
/* verilator lint_off PROCASSINIT */ // testbench variables start from their declared values
/* verilator lint_off UNUSEDSIGNAL */ // models read only the fields they check
module lod_tb_device
  import lod_tb_pkg::*;
(
  input  logic        clk,
  input  logic        rst_n,
  input  logic [63:0] time_value,
  input  logic        runahead_enter,
  input  logic        runahead_active,
  input  int unsigned data_refills_open,

  input  logic        dev_read_valid,
  input  logic [11:0] dev_read_offset,
  output logic [63:0] dev_read_data,
  input  logic        dev_write_valid,
  input  logic [11:0] dev_write_offset,
  input  logic [63:0] dev_write_data,
  input  logic [7:0]  dev_write_strb,

  output logic        m_software_irq,
  output logic        m_external_irq,
  output logic        s_external_irq,
  output logic        exit_valid,
  output logic [63:0] exit_code
);

  logic [63:0] counter;
  logic [63:0] delay_cycles;
  logic [2:0]  delay_mask;
  logic [2:0]  random_mask;
  logic [2:0]  lines;
  logic [63:0] cycle;
  logic [63:0] scratch [32];
  logic [63:0] read_count;
  logic [59:0] read_log;
  logic [63:0] access_log;
  int unsigned random_period = 400;
  string       console_line = "";

  // Raise in runahead
  logic [63:0] runahead_delay;
  logic [2:0]  runahead_mask;
  logic        runahead_counting;
  logic [63:0] runahead_count;
  logic [63:0] runahead_episode;
  logic [63:0] runahead_length;
  logic        runahead_raised;
  logic        runahead_tracking;
  logic [31:0] runahead_remain;
  logic [1:0]  runahead_flags;
  logic [63:0] runahead_entries;

  // Cycles from the last delay mask write to the next runahead entry
  logic [63:0] mask_write_cycle;
  logic        entry_pending;
  logic [63:0] entry_delay;

  initial begin
    void'($value$plusargs("irq_period=%d", random_period));
    if (random_period == 0) begin
      random_period = 1;
    end
  end

  function automatic logic [63:0] merge(logic [63:0] old, logic [63:0] data, logic [7:0] strb);
    logic [63:0] result = old;
    for (int i = 0; i < 8; i++) begin
      if (strb[i]) begin
        result[i*8+:8] = data[i*8+:8];
      end
    end
    return result;
  endfunction

  // Register reads
  always_comb begin
    dev_read_data = '0;
    case (dev_read_offset & 12'hff8)
      DEV_MSIP: dev_read_data = {63'd0, lines[LINE_MSI]};
      DEV_MEIP: dev_read_data = {63'd0, lines[LINE_MEI]};
      DEV_SEIP: dev_read_data = {63'd0, lines[LINE_SEI]};
      DEV_COUNTER: dev_read_data = counter;
      DEV_DELAY: dev_read_data = delay_cycles;
      DEV_DELAY_MASK: dev_read_data = {61'd0, delay_mask};
      DEV_TIME: dev_read_data = time_value;
      DEV_RANDOM_MASK: dev_read_data = {61'd0, random_mask};
      DEV_CYCLE: dev_read_data = cycle;
      DEV_RUNAHEAD_DELAY: dev_read_data = runahead_delay;
      DEV_RUNAHEAD_MASK: dev_read_data = {61'd0, runahead_mask};
      DEV_RUNAHEAD_LENGTH: dev_read_data = runahead_length;
      DEV_RUNAHEAD_STATUS: dev_read_data = {runahead_remain, 30'd0, runahead_flags};
      DEV_RUNAHEAD_COUNT: dev_read_data = runahead_entries;
      DEV_ENTRY_DELAY: dev_read_data = entry_delay;
      DEV_READ_COUNT: dev_read_data = read_count;
      DEV_READ_LOG: dev_read_data = {4'd0, read_log};
      DEV_ACCESS_LOG: dev_read_data = access_log;
      DEV_OPEN_REFILLS: dev_read_data = 64'(data_refills_open);
      default: begin
        if (dev_read_offset >= DEV_SCRATCH) begin
          dev_read_data = scratch[dev_read_offset[7:3]];
        end
      end
    endcase
  end

  assign m_software_irq = lines[LINE_MSI];
  assign m_external_irq = lines[LINE_MEI];
  assign s_external_irq = lines[LINE_SEI];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter <= '0;
      delay_cycles <= '0;
      delay_mask <= '0;
      random_mask <= '0;
      lines <= '0;
      cycle <= '0;
      exit_valid <= 1'b0;
      exit_code <= '0;
      runahead_delay <= '0;
      runahead_mask <= '0;
      runahead_counting <= 1'b0;
      runahead_count <= '0;
      runahead_episode <= '0;
      runahead_length <= '0;
      runahead_raised <= 1'b0;
      runahead_tracking <= 1'b0;
      runahead_remain <= '0;
      runahead_flags <= '0;
      runahead_entries <= '0;
      mask_write_cycle <= '0;
      entry_pending <= 1'b0;
      entry_delay <= '0;
      read_count <= '0;
      read_log <= '0;
      access_log <= '0;
      for (int i = 0; i < 32; i++) begin
        scratch[i] <= '0;
      end
    end else begin
      cycle <= cycle + 1;

      // Every read of the counter returns one more
      if (dev_read_valid && (dev_read_offset & 12'hff8) == DEV_COUNTER) begin
        counter <= counter + 1;
      end

      // Reads of every other register, counted and logged by offset
      if (dev_read_valid && (dev_read_offset & 12'hff8) != DEV_READ_COUNT
          && (dev_read_offset & 12'hff8) != DEV_READ_LOG) begin
        read_count <= read_count + 1;
        read_log <= {read_log[47:0], dev_read_offset};
      end

      // Reads and writes in one log. The write strobe comes a cycle after its
      // W beat, so a write goes in ahead of a read of the same cycle.
      begin
        automatic logic [63:0] log = access_log;
        if (dev_write_valid) begin
          log = {log[47:0], 4'h8, dev_write_offset};
        end
        if (dev_read_valid && (dev_read_offset & 12'hff8) != DEV_READ_COUNT
            && (dev_read_offset & 12'hff8) != DEV_READ_LOG) begin
          log = {log[47:0], 4'h0, dev_read_offset};
        end
        access_log <= log;
      end

      // Armed delay raises its lines once
      if (delay_mask != '0) begin
        if (delay_cycles == 0) begin
          lines <= lines | delay_mask;
          delay_mask <= '0;
        end else begin
          delay_cycles <= delay_cycles - 1;
        end
      end

      // Episodes and their length in active cycles
      if (runahead_enter) begin
        runahead_entries <= runahead_entries + 1;
      end
      if (runahead_enter && entry_pending) begin
        entry_delay <= cycle - mask_write_cycle;
        entry_pending <= 1'b0;
      end
      if (runahead_active) begin
        runahead_episode <= runahead_episode + 1;
      end else if (runahead_episode != 0) begin
        runahead_length <= runahead_episode;
        runahead_episode <= '0;
      end

      // Raise in runahead. The lines rise at the end of the cycle that is
      // the delay after the enter pulse, so a delay of 0 makes them high in
      // the first cycle after entry.
      if (runahead_mask != '0) begin
        if (!runahead_counting && runahead_enter) begin
          if (runahead_delay == 0) begin
            lines <= lines | runahead_mask;
            runahead_mask <= '0;
            runahead_raised <= 1'b1;
          end else begin
            runahead_counting <= 1'b1;
            runahead_count <= 64'd1;
          end
        end else if (runahead_counting) begin
          if (runahead_count >= runahead_delay) begin
            lines <= lines | runahead_mask;
            runahead_mask <= '0;
            runahead_counting <= 1'b0;
            runahead_raised <= 1'b1;
          end else begin
            runahead_count <= runahead_count + 1;
          end
        end
      end

      // Status of the raise: bit 0 raised, bit 1 runahead active in the first
      // cycle the lines were high, bits 63:32 active cycles from then on
      if (runahead_raised) begin
        runahead_raised <= 1'b0;
        runahead_flags <= {runahead_active, 1'b1};
        runahead_tracking <= runahead_active;
        runahead_remain <= runahead_active ? 32'd1 : 32'd0;
      end else if (runahead_tracking) begin
        if (runahead_active) begin
          runahead_remain <= runahead_remain + 1;
        end else begin
          runahead_tracking <= 1'b0;
        end
      end

      // Random raising of the enabled lines
      if (random_mask != '0 && $urandom_range(random_period - 1) == 0) begin
        automatic int line = $urandom_range(2);
        if (random_mask[line]) begin
          lines[line] <= 1'b1;
        end
      end

      if (dev_write_valid) begin
        case (dev_write_offset)
          DEV_EXIT: begin
            exit_valid <= 1'b1;
            exit_code <= dev_write_data;
          end
          DEV_CONSOLE: begin
            for (int i = 0; i < 8; i++) begin
              if (dev_write_strb[i]) begin
                automatic byte character = byte'(dev_write_data[i*8+:8]);
                if (character == 8'h0a) begin
                  $display("console: %s", console_line);
                  console_line = "";
                end else begin
                  console_line = {console_line, string'(character)};
                end
              end
            end
          end
          DEV_MSIP: lines[LINE_MSI] <= dev_write_data[0];
          DEV_MEIP: lines[LINE_MEI] <= dev_write_data[0];
          DEV_SEIP: lines[LINE_SEI] <= dev_write_data[0];
          DEV_DELAY: delay_cycles <= dev_write_data;
          DEV_DELAY_MASK: begin
            delay_mask <= dev_write_data[2:0];
            mask_write_cycle <= cycle;
            entry_pending <= 1'b1;
          end
          DEV_RANDOM_MASK: random_mask <= dev_write_data[2:0];
          DEV_RUNAHEAD_DELAY: runahead_delay <= dev_write_data;
          DEV_RUNAHEAD_MASK: begin
            runahead_mask <= dev_write_data[2:0];
            runahead_counting <= 1'b0;
            runahead_flags <= '0;
            runahead_remain <= '0;
          end
          default: begin
            if (dev_write_offset >= DEV_SCRATCH) begin
              scratch[dev_write_offset[7:3]] <= merge(scratch[dev_write_offset[7:3]],
                                                      dev_write_data, dev_write_strb);
            end
          end
        endcase
      end
    end
  end

endmodule
