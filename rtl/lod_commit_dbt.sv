// DBT control, profiling, prefetcher and translation cache registers, the
// firmware registers and the bus-error status. Guest M-mode owns them until it sets
// the lock bit; after that only firmware context may touch them. The bus-error
// status stays open to M-mode, because its interrupt goes to the guest. The
// firmware registers are also written by micro-interrupt entry and by a
// firmware exception, and the checkpoint registers are views of the shadow.
module lod_commit_dbt
  import lod_pkg::*;
  import lod_commit_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  input  priv_e                    csr_priv,
  input  logic                     firmware,

  // Access from the W bundle
  input  logic [CSR_ADDR_W-1:0]    csr_addr_w,
  output logic                     csr_hit_w,
  output logic                     csr_illegal_w,
  output logic [XLEN-1:0]          csr_rdata_w,
  input  csr_write_t               csr_write_w,

  // Write-back or device store error from the bus interface, lookup bucket error
  input  logic                     bus_error,
  output logic                     bus_error_pending,
  input  logic                     lookup_error,

  // Prefetcher events of the load/store unit
  input  logic                     prefetch_issued,
  input  logic [PF_DROPPED_W-1:0]  prefetch_dropped,
  input  logic [PF_USED_W-1:0]     prefetch_used,

  // Micro-interrupt entry and firmware exception
  input  logic                     uint_entry,
  input  logic [UINT_CAUSE_W-1:0]  uint_entry_cause,
  input  logic [XLEN-1:0]          uint_entry_address,
  input  logic [XLEN-1:0]          uint_entry_resume_pc,
  input  logic [RESUME_MODE_W-1:0] uint_entry_resume_mode,
  input  logic                     fw_exception,
  input  logic [CAUSE_W-1:0]       fw_exception_cause,
  input  logic [XLEN-1:0]          fw_exception_pc,
  input  logic [XLEN-1:0]          fw_exception_tval,
  input  priv_e                    fw_exception_priv,

  // Software micro-interrupt request
  output logic                     sw_uint_pending,
  output logic [XLEN-1:0]          sw_uint_address,
  input  logic                     sw_uint_taken,

  // Resume state and checkpoint views
  output logic [XLEN-1:0]          resume_pc,
  output logic [RESUME_MODE_W-1:0] resume_mode,
  input  logic [XLEN-1:0]          checkpoint_pc,
  input  logic [XLEN-1:0]          checkpoint_native,

  // Configuration
  output logic [XLEN-1:0]          dbt_ctrl,
  output logic [15:0]              dbt_hot_threshold,
  output logic [15:0]              dbt_flip_interval,
  output logic [15:0]              dbt_miss_timer,
  output logic [PADDR_W-1:0]       dbt_tc_base,
  output logic [PADDR_W-1:0]       dbt_tc_mask,
  output logic [PADDR_W-1:0]       dbt_hash_base,
  output logic [4:0]               dbt_hash_size_log2,
  output logic [PADDR_W-1:0]       dbt_bitmap_base,
  output logic [XLEN-1:0]          dbt_uint_vector,
  output logic [XLEN-1:0]          dbt_firmware_vector,
  output logic                     dbt_prefetch_enable,
  output logic [PF_DISTANCE_W-1:0] dbt_prefetch_distance,
  output logic [PF_LIMIT_W-1:0]    dbt_prefetch_limit
);

  localparam logic [XLEN-1:0] CTRL_WRITE_MASK = 64'h8000_0000_0000_001F;
  localparam logic [XLEN-1:0] CTRL_RESET = 64'h0000_0000_0000_0001;
  localparam logic [XLEN-1:0] CTRL_LOCK_MASK = 64'h8000_0000_0000_0000;
  localparam int unsigned TC_ALIGN_W = 12;
  localparam int unsigned BUCKET_ALIGN_W = 6;
  localparam int unsigned STATUS_BUS_ERROR = 0;
  localparam int unsigned STATUS_LOOKUP_ERROR = 1;
  localparam int unsigned PRIV_W = 2;
  localparam logic [PF_DISTANCE_W-1:0] PF_DISTANCE_RESET = 4'd4;
  localparam logic [PF_LIMIT_W-1:0] PF_LIMIT_RESET = 4'd4;

  logic [XLEN-1:0]           ctrl_q;
  logic [15:0]               hot_q;
  logic [15:0]               flip_q;
  logic [15:0]               miss_timer_q;
  logic [PADDR_W-1:0]        tc_base_q;
  logic [PADDR_W-1:0]        tc_mask_q;
  logic [PADDR_W-1:0]        hash_base_q;
  logic [4:0]                hash_size_q;
  logic [PADDR_W-1:0]        bitmap_q;
  logic [XLEN-1:0]           uint_vector_q;
  logic [XLEN-1:0]           fw_vector_q;
  logic                      bus_error_q;
  logic                      lookup_error_q;
  logic                      sw_pending_q;
  logic [XLEN-1:0]           sw_address_q;
  logic [XLEN-1:0]           resume_pc_q;
  logic [RESUME_MODE_W-1:0]  resume_mode_q;
  logic [UINT_CAUSE_W-1:0]   uint_cause_q;
  logic [XLEN-1:0]           uint_address_q;
  logic [CAUSE_W-1:0]        exc_cause_q;
  logic [XLEN-1:0]           exc_pc_q;
  logic [XLEN-1:0]           exc_tval_q;
  logic [PRIV_W-1:0]         exc_priv_q;
  logic                      pf_enable_q;
  logic [PF_DISTANCE_W-1:0]  pf_distance_q;
  logic [PF_LIMIT_W-1:0]     pf_limit_q;
  logic [DBT_PF_COUNT_W-1:0] pf_issued_q;
  logic [DBT_PF_COUNT_W-1:0] pf_dropped_q;
  logic [DBT_PF_COUNT_W-1:0] pf_used_q;

  logic                      write_en;
  logic [CSR_ADDR_W-1:0]     write_addr;
  logic [XLEN-1:0]           write_data;
  logic                      open_access;
  logic [RESUME_MODE_W-1:0]  write_resume_mode;

  assign write_en = csr_write_w.valid;
  assign write_addr = csr_write_w.addr;
  assign write_data = csr_write_w.data;
  assign open_access = firmware | ((csr_priv == PRIV_M) & ~ctrl_q[DBT_CTRL_LOCK]);

  // A return never enters the reserved privilege
  assign write_resume_mode = {legal_priv(write_data[RESUME_MODE_W-1:1]), write_data[0]};

  // Read and legality at W
  always_comb begin
    csr_hit_w = 1'b1;
    csr_illegal_w = ~open_access;
    csr_rdata_w = '0;
    unique case (csr_addr_w)
      CSR_DBT_CTRL:       csr_rdata_w = ctrl_q;
      CSR_DBT_HOT:        csr_rdata_w[15:0] = hot_q;
      CSR_DBT_FLIP:       csr_rdata_w[15:0] = flip_q;
      CSR_DBT_MISS_TIMER: csr_rdata_w[15:0] = miss_timer_q;
      CSR_DBT_TC_BASE:    csr_rdata_w[PADDR_W-1:0] = tc_base_q;
      CSR_DBT_TC_MASK:    csr_rdata_w[PADDR_W-1:0] = tc_mask_q;
      CSR_DBT_HASH_BASE:  csr_rdata_w[PADDR_W-1:0] = hash_base_q;
      CSR_DBT_HASH_SIZE:  csr_rdata_w[4:0] = hash_size_q;
      CSR_DBT_BITMAP:     csr_rdata_w[PADDR_W-1:0] = bitmap_q;
      CSR_DBT_UINT_VEC:   csr_rdata_w = uint_vector_q;
      CSR_DBT_FW_VEC:     csr_rdata_w = fw_vector_q;
      CSR_DBT_STATUS: begin
        csr_rdata_w[STATUS_BUS_ERROR] = bus_error_q;
        csr_rdata_w[STATUS_LOOKUP_ERROR] = lookup_error_q;
        csr_illegal_w = ~firmware & (csr_priv != PRIV_M);
      end
      CSR_DBT_SWUINT:     csr_rdata_w[0] = sw_pending_q;
      CSR_DBT_PREFETCH: begin
        csr_rdata_w[DBT_PREFETCH_ENABLE] = pf_enable_q;
        csr_rdata_w[DBT_PREFETCH_DISTANCE+:PF_DISTANCE_W] = pf_distance_q;
        csr_rdata_w[DBT_PREFETCH_LIMIT+:PF_LIMIT_W] = pf_limit_q;
      end
      CSR_DBT_PF_ISSUED:  csr_rdata_w[DBT_PF_COUNT_W-1:0] = pf_issued_q;
      CSR_DBT_PF_DROPPED: csr_rdata_w[DBT_PF_COUNT_W-1:0] = pf_dropped_q;
      CSR_DBT_PF_USED:    csr_rdata_w[DBT_PF_COUNT_W-1:0] = pf_used_q;
      CSR_FW_RESUME_PC:   csr_rdata_w = resume_pc_q;
      CSR_FW_RESUME_MODE: csr_rdata_w[RESUME_MODE_W-1:0] = resume_mode_q;
      CSR_FW_UINT_CAUSE:  csr_rdata_w[UINT_CAUSE_W-1:0] = uint_cause_q;
      CSR_FW_UINT_ADDR:   csr_rdata_w = uint_address_q;
      CSR_FW_EXC_CAUSE:   csr_rdata_w[CAUSE_W-1:0] = exc_cause_q;
      CSR_FW_EXC_PC:      csr_rdata_w = exc_pc_q;
      CSR_FW_EXC_TVAL:    csr_rdata_w = exc_tval_q;
      CSR_FW_EXC_PRIV:    csr_rdata_w[PRIV_W-1:0] = exc_priv_q;
      CSR_FW_CKPT_PC:     csr_rdata_w = checkpoint_pc;
      CSR_FW_CKPT_NATIVE: csr_rdata_w = checkpoint_native;
      default: begin
        csr_hit_w = 1'b0;
        csr_illegal_w = 1'b0;
      end
    endcase
  end

  // Control: guest decode on, every DBT feature off. Only reset clears the lock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= CTRL_RESET;
    end else if (write_en && (write_addr == CSR_DBT_CTRL)) begin
      ctrl_q <= (write_data & CTRL_WRITE_MASK) | (ctrl_q & CTRL_LOCK_MASK);
    end
  end

  // Profiling and runahead settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hot_q <= '0;
      flip_q <= '0;
      miss_timer_q <= '0;
    end else if (write_en) begin
      if (write_addr == CSR_DBT_HOT) begin
        hot_q <= write_data[15:0];
      end
      if (write_addr == CSR_DBT_FLIP) begin
        flip_q <= write_data[15:0];
      end
      if (write_addr == CSR_DBT_MISS_TIMER) begin
        miss_timer_q <= write_data[15:0];
      end
    end
  end

  // Translation cache range, hash table and bitmap; the bases keep their alignment
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_base_q <= '0;
      tc_mask_q <= '0;
      hash_base_q <= '0;
      hash_size_q <= '0;
      bitmap_q <= '0;
    end else if (write_en) begin
      if (write_addr == CSR_DBT_TC_BASE) begin
        tc_base_q <= {write_data[PADDR_W-1:TC_ALIGN_W], {TC_ALIGN_W{1'b0}}};
      end
      if (write_addr == CSR_DBT_TC_MASK) begin
        tc_mask_q <= write_data[PADDR_W-1:0];
      end
      if (write_addr == CSR_DBT_HASH_BASE) begin
        hash_base_q <= {write_data[PADDR_W-1:BUCKET_ALIGN_W], {BUCKET_ALIGN_W{1'b0}}};
      end
      if (write_addr == CSR_DBT_HASH_SIZE) begin
        hash_size_q <= write_data[4:0];
      end
      if (write_addr == CSR_DBT_BITMAP) begin
        bitmap_q <= write_data[PADDR_W-1:0];
      end
    end
  end

  // Native entry vectors are 4-byte aligned
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uint_vector_q <= '0;
      fw_vector_q <= '0;
    end else if (write_en) begin
      if (write_addr == CSR_DBT_UINT_VEC) begin
        uint_vector_q <= {write_data[XLEN-1:2], 2'b00};
      end
      if (write_addr == CSR_DBT_FW_VEC) begin
        fw_vector_q <= {write_data[XLEN-1:2], 2'b00};
      end
    end
  end

  // Prefetcher control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_enable_q <= 1'b0;
      pf_distance_q <= PF_DISTANCE_RESET;
      pf_limit_q <= PF_LIMIT_RESET;
    end else if (write_en && (write_addr == CSR_DBT_PREFETCH)) begin
      pf_enable_q <= write_data[DBT_PREFETCH_ENABLE];
      pf_distance_q <= write_data[DBT_PREFETCH_DISTANCE+:PF_DISTANCE_W];
      pf_limit_q <= write_data[DBT_PREFETCH_LIMIT+:PF_LIMIT_W];
    end
  end

  // Prefetcher counters; a write wins over the events of its cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_issued_q <= '0;
      pf_dropped_q <= '0;
      pf_used_q <= '0;
    end else begin
      if (write_en && (write_addr == CSR_DBT_PF_ISSUED)) begin
        pf_issued_q <= write_data[DBT_PF_COUNT_W-1:0];
      end else if (prefetch_issued) begin
        pf_issued_q <= pf_issued_q + DBT_PF_COUNT_W'(1);
      end
      if (write_en && (write_addr == CSR_DBT_PF_DROPPED)) begin
        pf_dropped_q <= write_data[DBT_PF_COUNT_W-1:0];
      end else if (prefetch_dropped != '0) begin
        pf_dropped_q <= pf_dropped_q + DBT_PF_COUNT_W'(prefetch_dropped);
      end
      if (write_en && (write_addr == CSR_DBT_PF_USED)) begin
        pf_used_q <= write_data[DBT_PF_COUNT_W-1:0];
      end else if (prefetch_used != '0) begin
        pf_used_q <= pf_used_q + DBT_PF_COUNT_W'(prefetch_used);
      end
    end
  end

  // A bus error sets the status even in the cycle software clears it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_error_q <= 1'b0;
    end else if (bus_error) begin
      bus_error_q <= 1'b1;
    end else if (write_en && (write_addr == CSR_DBT_STATUS)) begin
      bus_error_q <= write_data[STATUS_BUS_ERROR];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_error_q <= 1'b0;
    end else if (lookup_error) begin
      lookup_error_q <= 1'b1;
    end else if (write_en && (write_addr == CSR_DBT_STATUS)) begin
      lookup_error_q <= write_data[STATUS_LOOKUP_ERROR];
    end
  end

  // Software micro-interrupt; a write while one is pending replaces its address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_pending_q <= 1'b0;
      sw_address_q <= '0;
    end else if (write_en && (write_addr == CSR_DBT_SWUINT)) begin
      sw_pending_q <= 1'b1;
      sw_address_q <= write_data;
    end else if (sw_uint_taken) begin
      sw_pending_q <= 1'b0;
    end
  end

  // Firmware registers; entry and firmware exceptions never meet a CSR write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resume_pc_q <= '0;
      resume_mode_q <= '0;
      uint_cause_q <= '0;
      uint_address_q <= '0;
    end else if (uint_entry) begin
      resume_pc_q <= uint_entry_resume_pc;
      resume_mode_q <= uint_entry_resume_mode;
      uint_cause_q <= uint_entry_cause;
      uint_address_q <= uint_entry_address;
    end else if (write_en) begin
      if (write_addr == CSR_FW_RESUME_PC) begin
        resume_pc_q <= write_data;
      end
      if (write_addr == CSR_FW_RESUME_MODE) begin
        resume_mode_q <= write_resume_mode;
      end
      if (write_addr == CSR_FW_UINT_CAUSE) begin
        uint_cause_q <= write_data[UINT_CAUSE_W-1:0];
      end
      if (write_addr == CSR_FW_UINT_ADDR) begin
        uint_address_q <= write_data;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exc_cause_q <= '0;
      exc_pc_q <= '0;
      exc_tval_q <= '0;
      exc_priv_q <= '0;
    end else if (fw_exception) begin
      exc_cause_q <= fw_exception_cause;
      exc_pc_q <= fw_exception_pc;
      exc_tval_q <= fw_exception_tval;
      exc_priv_q <= fw_exception_priv;
    end else if (write_en) begin
      if (write_addr == CSR_FW_EXC_CAUSE) begin
        exc_cause_q <= write_data[CAUSE_W-1:0];
      end
      if (write_addr == CSR_FW_EXC_PC) begin
        exc_pc_q <= write_data;
      end
      if (write_addr == CSR_FW_EXC_TVAL) begin
        exc_tval_q <= write_data;
      end
      if (write_addr == CSR_FW_EXC_PRIV) begin
        exc_priv_q <= write_data[PRIV_W-1:0];
      end
    end
  end

  assign bus_error_pending = bus_error_q;
  assign dbt_ctrl = ctrl_q;
  assign dbt_hot_threshold = hot_q;
  assign dbt_flip_interval = flip_q;
  assign dbt_miss_timer = miss_timer_q;
  assign dbt_tc_base = tc_base_q;
  assign dbt_tc_mask = tc_mask_q;
  assign dbt_hash_base = hash_base_q;
  assign dbt_hash_size_log2 = hash_size_q;
  assign dbt_bitmap_base = bitmap_q;
  assign dbt_uint_vector = uint_vector_q;
  assign dbt_firmware_vector = fw_vector_q;
  assign dbt_prefetch_enable = pf_enable_q;
  assign dbt_prefetch_distance = pf_distance_q;
  assign dbt_prefetch_limit = pf_limit_q;
  assign sw_uint_pending = sw_pending_q;
  assign sw_uint_address = sw_address_q;
  assign resume_pc = resume_pc_q;
  assign resume_mode = resume_mode_q;

endmodule
