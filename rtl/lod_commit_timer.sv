// Cycle and retire counters, the hardware performance counter stubs and the
// two timer compare registers. The compare results are registered, so a
// timer interrupt is seen one cycle after time_value passes the compare value.
module lod_commit_timer
  import lod_pkg::*;
  import lod_commit_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic [XLEN-1:0]          time_value,

  // Access rules
  input  priv_e                    csr_priv,
  input  logic [NUM_COUNTERS-1:0]  csr_mcounteren,
  input  logic [NUM_COUNTERS-1:0]  csr_scounteren,
  input  logic                     csr_stce,

  // Access from the W bundle
  input  logic [CSR_ADDR_W-1:0]    csr_addr_w,
  output logic                     csr_hit_w,
  output logic                     csr_illegal_w,
  output logic [XLEN-1:0]          csr_rdata_w,
  input  csr_write_t               csr_write_w,

  // Retired instructions this cycle
  input  logic [7:0]               retire_count_w,

  // Compare results
  output logic                     timer_m_pending,
  output logic                     timer_s_pending
);

  logic [XLEN-1:0]   mcycle_q;
  logic [XLEN-1:0]   minstret_q;
  logic              inhibit_cycle_q;
  logic              inhibit_instret_q;
  logic [XLEN-1:0]   mtimecmp_q;
  logic [XLEN-1:0]   stimecmp_q;
  logic              mtip_q;
  logic              stip_q;

  logic                        write_en;
  logic [CSR_ADDR_W-1:0]       write_addr;
  logic [XLEN-1:0]             write_data;
  logic [COUNTER_INDEX_W-1:0]  counter_index;
  logic                        counter_enabled;

  assign write_en = csr_write_w.valid;
  assign write_addr = csr_write_w.addr;
  assign write_data = csr_write_w.data;
  assign counter_index = csr_addr_w[COUNTER_INDEX_W-1:0];

  // User counters need the enable bit of every level above the current one
  always_comb begin
    unique case (csr_priv)
      PRIV_M:  counter_enabled = 1'b1;
      PRIV_S:  counter_enabled = csr_mcounteren[counter_index];
      default: counter_enabled = csr_mcounteren[counter_index] & csr_scounteren[counter_index];
    endcase
  end

  // Read and legality at W
  always_comb begin
    csr_hit_w = 1'b1;
    csr_illegal_w = 1'b0;
    csr_rdata_w = '0;
    if (csr_addr_w[CSR_ADDR_W-1:COUNTER_INDEX_W] == CSR_GROUP_USER_COUNTER) begin
      csr_illegal_w = ~counter_enabled;
      unique case (csr_addr_w)
        CSR_CYCLE:   csr_rdata_w = mcycle_q;
        CSR_TIME:    csr_rdata_w = time_value;
        CSR_INSTRET: csr_rdata_w = minstret_q;
        default:     csr_rdata_w = '0;
      endcase
    end else if (csr_addr_w[CSR_ADDR_W-1:COUNTER_INDEX_W] == CSR_GROUP_MACH_COUNTER) begin
      // mcycle, minstret and mhpmcounter3 to 31; there is no counter at index 1
      csr_hit_w = (csr_addr_w != (CSR_MCYCLE | 12'd1));
      unique case (csr_addr_w)
        CSR_MCYCLE:   csr_rdata_w = mcycle_q;
        CSR_MINSTRET: csr_rdata_w = minstret_q;
        default:      csr_rdata_w = '0;
      endcase
    end else if (csr_addr_w == CSR_MCOUNTINHIBIT) begin
      csr_rdata_w[COUNTER_CY] = inhibit_cycle_q;
      csr_rdata_w[COUNTER_IR] = inhibit_instret_q;
    end else if (csr_addr_w[CSR_ADDR_W-1:COUNTER_INDEX_W] == CSR_GROUP_MACH_EVENT) begin
      // mhpmevent3 to 31 read zero
      csr_hit_w = (csr_addr_w[COUNTER_INDEX_W-1:0] > 5'd2);
    end else if (csr_addr_w == CSR_STIMECMP) begin
      csr_rdata_w = stimecmp_q;
      csr_illegal_w = (csr_priv != PRIV_M) & ~(csr_stce & csr_mcounteren[COUNTER_TM]);
    end else if (csr_addr_w == CSR_MTIMECMP) begin
      csr_rdata_w = mtimecmp_q;
    end else begin
      csr_hit_w = 1'b0;
    end
  end

  // Counters; a CSR write takes precedence over the count of its own cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mcycle_q <= '0;
    end else if (write_en && (write_addr == CSR_MCYCLE)) begin
      mcycle_q <= write_data;
    end else if (!inhibit_cycle_q) begin
      mcycle_q <= mcycle_q + 64'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      minstret_q <= '0;
    end else if (write_en && (write_addr == CSR_MINSTRET)) begin
      minstret_q <= write_data;
    end else if (!inhibit_instret_q && (retire_count_w != 8'd0)) begin
      minstret_q <= minstret_q + {56'd0, retire_count_w};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inhibit_cycle_q <= 1'b0;
      inhibit_instret_q <= 1'b0;
    end else if (write_en && (write_addr == CSR_MCOUNTINHIBIT)) begin
      inhibit_cycle_q <= write_data[COUNTER_CY];
      inhibit_instret_q <= write_data[COUNTER_IR];
    end
  end

  // Compare registers reset to all ones, so no timer interrupt is pending
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mtimecmp_q <= '1;
    end else if (write_en && (write_addr == CSR_MTIMECMP)) begin
      mtimecmp_q <= write_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stimecmp_q <= '1;
    end else if (write_en && (write_addr == CSR_STIMECMP)) begin
      stimecmp_q <= write_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mtip_q <= 1'b0;
      stip_q <= 1'b0;
    end else begin
      mtip_q <= (time_value >= mtimecmp_q);
      stip_q <= (time_value >= stimecmp_q);
    end
  end

  assign timer_m_pending = mtip_q;
  assign timer_s_pending = stip_q;

endmodule
