// Predictor arrays: BTB, bimodal, tagged TAGE tables and indirect targets
//
// Every array is a single-port RAM read in F1 with the block's hash. Writes
// take the port only in cycles when F1 reads nothing. After reset a sweep
// clears every entry, and until it ends the arrays are not read.
module lod_bpu_arrays
  import lod_pkg::*;
  import lod_bpu_pkg::*;
(
  input  logic                                            clk,
  input  logic                                            rst_n,

  // F1 read
  input  logic                                            read_valid_f1,
  /* verilator lint_off UNUSEDSIGNAL */
  // Tags are compared in F2, outside the arrays
  input  bpu_hash_t                                       read_hash_f1,
  /* verilator lint_on UNUSEDSIGNAL */

  // F2 read data
  output btb_entry_t [BTB_WAYS-1:0]                       btb_f2,
  output logic [BTB_WAYS-1:0][BIMODAL_CTR_W-1:0]          bimodal_f2,
  output tage_entry_t [TAGE_TABLES-1:0][BTB_WAYS-1:0]     tage_f2,
  output ind_entry_t                                      ind_f2,

  // BTB set read for a decode correction, in a cycle without an F1 read
  input  logic                                            probe_valid,
  input  logic [BTB_INDEX_W-1:0]                          probe_index,

  // Queued writes
  input  logic                                            write_valid,
  input  bpu_write_t                                      write_request,
  output logic                                            write_done,

  output logic                                            sweep_done
);

  localparam int unsigned SWEEP_W = BTB_INDEX_W;
  localparam logic [BIMODAL_CTR_W-1:0] BIMODAL_RESET = 2'b01;

  logic                 sweep_active_q;
  logic [SWEEP_W-1:0]   sweep_index_q;
  logic                 write_fire;

  assign sweep_done = !sweep_active_q;
  assign write_fire = write_valid && !read_valid_f1 && !probe_valid && !sweep_active_q;
  assign write_done = write_fire;

  // Reset sweep
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_index_q <= '0;
    end else if (sweep_active_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == '1) begin
        sweep_active_q <= 1'b0;
      end
    end
  end

  // BTB ways
  for (genvar way = 0; way < BTB_WAYS; way++) begin : g_btb
    logic                     enable;
    logic                     write;
    logic [BTB_INDEX_W-1:0]   address;
    btb_entry_t               write_data;
    logic                     write_this;

    assign write_this = write_fire && write_request.btb_valid
                        && write_request.btb_way == WAY_W'(way);

    always_comb begin
      enable = 1'b0;
      write = 1'b0;
      address = read_hash_f1.btb_index;
      write_data = write_request.btb_entry;
      if (sweep_active_q) begin
        enable = 1'b1;
        write = 1'b1;
        address = sweep_index_q;
        write_data = '0;
      end else if (read_valid_f1) begin
        enable = 1'b1;
      end else if (probe_valid) begin
        enable = 1'b1;
        address = probe_index;
      end else if (write_this) begin
        enable = 1'b1;
        write = 1'b1;
        address = write_request.btb_index;
      end
    end

    lod_ram_sp #(
      .DEPTH (BTB_SETS),
      .WIDTH ($bits(btb_entry_t))
    ) u_ram (
      .clk        (clk),
      .enable     (enable),
      .write      (write),
      .address    (address),
      .write_data (write_data),
      .read_data  (btb_f2[way])
    );
  end

  // Bimodal banks
  for (genvar bank = 0; bank < BTB_WAYS; bank++) begin : g_bimodal
    logic                         enable;
    logic                         write;
    logic [BIMODAL_INDEX_W-1:0]   address;
    logic [BIMODAL_CTR_W-1:0]     write_data;
    logic                         write_this;

    assign write_this = write_fire && write_request.bimodal_valid
                        && write_request.bimodal_bank == WAY_W'(bank);

    always_comb begin
      enable = 1'b0;
      write = 1'b0;
      address = read_hash_f1.bimodal_index;
      write_data = write_request.bimodal_ctr;
      if (sweep_active_q) begin
        enable = 1'b1;
        write = 1'b1;
        address = BIMODAL_INDEX_W'(sweep_index_q);
        write_data = BIMODAL_RESET;
      end else if (read_valid_f1) begin
        enable = 1'b1;
      end else if (write_this) begin
        enable = 1'b1;
        write = 1'b1;
        address = write_request.bimodal_index;
      end
    end

    lod_ram_sp #(
      .DEPTH (BIMODAL_SETS),
      .WIDTH (BIMODAL_CTR_W)
    ) u_ram (
      .clk        (clk),
      .enable     (enable),
      .write      (write),
      .address    (address),
      .write_data (write_data),
      .read_data  (bimodal_f2[bank])
    );
  end

  // Tagged tables, one RAM per table and bank
  for (genvar table_index = 0; table_index < TAGE_TABLES; table_index++) begin : g_tage
    for (genvar bank = 0; bank < BTB_WAYS; bank++) begin : g_bank
      logic                       enable;
      logic                       write;
      logic [TAGE_INDEX_W-1:0]    address;
      tage_entry_t                write_data;
      logic [1:0]                 write_port;

      for (genvar port = 0; port < 2; port++) begin : g_port
        assign write_port[port] = write_fire && write_request.tage_valid[port]
                                  && write_request.tage_table[port] == 2'(table_index)
                                  && write_request.tage_bank[port] == WAY_W'(bank);
      end

      always_comb begin
        enable = 1'b0;
        write = 1'b0;
        address = read_hash_f1.tage_index[table_index];
        write_data = write_request.tage_entry[0];
        if (sweep_active_q) begin
          enable = 1'b1;
          write = 1'b1;
          address = TAGE_INDEX_W'(sweep_index_q);
          write_data = '0;
        end else if (read_valid_f1) begin
          enable = 1'b1;
        end else if (write_port[0]) begin
          enable = 1'b1;
          write = 1'b1;
          address = write_request.tage_index[0];
        end else if (write_port[1]) begin
          enable = 1'b1;
          write = 1'b1;
          address = write_request.tage_index[1];
          write_data = write_request.tage_entry[1];
        end
      end

      lod_ram_sp #(
        .DEPTH (TAGE_SETS),
        .WIDTH ($bits(tage_entry_t))
      ) u_ram (
        .clk        (clk),
        .enable     (enable),
        .write      (write),
        .address    (address),
        .write_data (write_data),
        .read_data  (tage_f2[table_index][bank])
      );
    end
  end

  // Indirect targets
  logic                     ind_enable;
  logic                     ind_write;
  logic [IND_INDEX_W-1:0]   ind_address;
  ind_entry_t               ind_write_data;

  always_comb begin
    ind_enable = 1'b0;
    ind_write = 1'b0;
    ind_address = read_hash_f1.ind_index;
    ind_write_data = write_request.ind_entry;
    if (sweep_active_q) begin
      ind_enable = 1'b1;
      ind_write = 1'b1;
      ind_address = IND_INDEX_W'(sweep_index_q);
      ind_write_data = '0;
    end else if (read_valid_f1) begin
      ind_enable = 1'b1;
    end else if (write_fire && write_request.ind_valid) begin
      ind_enable = 1'b1;
      ind_write = 1'b1;
      ind_address = write_request.ind_index;
    end
  end

  lod_ram_sp #(
    .DEPTH (IND_SETS),
    .WIDTH ($bits(ind_entry_t))
  ) u_ind_ram (
    .clk        (clk),
    .enable     (ind_enable),
    .write      (ind_write),
    .address    (ind_address),
    .write_data (ind_write_data),
    .read_data  (ind_f2)
  );

endmodule
