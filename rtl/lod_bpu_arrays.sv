// Predictor arrays: BTB, bimodal, tagged TAGE tables and indirect targets
//
// Every array is a single-port RAM read in F1 with the block's hash. A tagged
// table keeps the four banks of a set in one row, and the bimodal table four
// sets of four banks, so both fit the macros. Writes take the port only in
// cycles when F1 reads nothing. Without a write mask, a bimodal or tagged
// write first reads its row in one such cycle and writes the merged row in a
// later one, and a row that would not change is not written. After reset a
// sweep clears every entry, and until it ends the arrays are not read.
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

  // Port use, for the bound checker: a merged write's row read, every RAM
  // read at the F1 address, and any write or row read
  output logic                                            merge_read,
  output logic                                            check_read_all,
  output logic                                            check_update_any,

  output logic                                            sweep_done
);

  localparam int unsigned SWEEP_W = BTB_INDEX_W;
  localparam logic [BIMODAL_CTR_W-1:0] BIMODAL_RESET = 2'b01;

  logic                 sweep_active_q;
  logic [SWEEP_W-1:0]   sweep_index_q;
  logic                 array_free;
  logic                 merge_needed;
  logic                 merge_read_q;
  logic                 merge_ready_q;
  logic                 write_fire;

  // A cycle that neither F1, a decode-correction probe nor the sweep uses
  assign array_free = !read_valid_f1 && !probe_valid && !sweep_active_q;
  assign merge_needed = write_request.bimodal_valid || (|write_request.tage_valid);
  assign merge_read = write_valid && merge_needed && array_free && !merge_read_q
                      && !merge_ready_q;
  assign write_fire = write_valid && array_free
                      && (!merge_needed || merge_read_q || merge_ready_q);
  assign write_done = write_fire;
  assign sweep_done = !sweep_active_q;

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

  // Merge steps. The row comes out of the RAM in the cycle after its read and
  // is held from then on, so the merged write can follow at once. A
  // decode-correction write (BTB only) may pass between the row read and the
  // merged write; nothing else writes these rows meanwhile, so the rows held
  // for the queue head stay current.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_read_q <= 1'b0;
      merge_ready_q <= 1'b0;
    end else begin
      merge_read_q <= merge_read;
      if (write_fire && merge_needed) begin
        merge_ready_q <= 1'b0;
      end else if (merge_read_q) begin
        merge_ready_q <= 1'b1;
      end
    end
  end

  // BTB ways
  logic [BTB_WAYS-1:0]      btb_read_f1;
  logic [BTB_WAYS-1:0]      btb_update;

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

    assign btb_read_f1[way] = enable && !write && address == read_hash_f1.btb_index;
    assign btb_update[way] = write;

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

  // Bimodal rows; F2 picks the set of the row with the low index bits
  logic                               bimodal_enable;
  logic                               bimodal_write;
  logic [BIMODAL_ROW_INDEX_W-1:0]     bimodal_address;
  bimodal_row_t                       bimodal_write_data;
  bimodal_row_t                       bimodal_row_f2;
  bimodal_row_t                       bimodal_held_q;
  bimodal_row_t                       bimodal_current;
  bimodal_row_t                       bimodal_merged;
  logic [BIMODAL_ROW_SELECT_W-1:0]    bimodal_select_f2_q;
  logic [BIMODAL_ROW_SELECT_W-1:0]    bimodal_write_select;
  logic [BIMODAL_ROW_INDEX_W-1:0]     bimodal_write_row;

  assign bimodal_write_select = write_request.bimodal_index[BIMODAL_ROW_SELECT_W-1:0];
  assign bimodal_write_row = write_request.bimodal_index[BIMODAL_INDEX_W-1:BIMODAL_ROW_SELECT_W];

  assign bimodal_current = merge_read_q ? bimodal_row_f2 : bimodal_held_q;

  always_comb begin
    bimodal_merged = bimodal_current;
    bimodal_merged[bimodal_write_select][write_request.bimodal_bank] = write_request.bimodal_ctr;
  end

  always_comb begin
    bimodal_enable = 1'b0;
    bimodal_write = 1'b0;
    bimodal_address = read_hash_f1.bimodal_index[BIMODAL_INDEX_W-1:BIMODAL_ROW_SELECT_W];
    bimodal_write_data = bimodal_merged;
    if (sweep_active_q) begin
      bimodal_enable = 1'b1;
      bimodal_write = 1'b1;
      bimodal_address = BIMODAL_ROW_INDEX_W'(sweep_index_q);
      bimodal_write_data = {(BIMODAL_ROW_SETS * BTB_WAYS){BIMODAL_RESET}};
    end else if (read_valid_f1) begin
      bimodal_enable = 1'b1;
    end else if (merge_read && write_request.bimodal_valid) begin
      bimodal_enable = 1'b1;
      bimodal_address = bimodal_write_row;
    end else if (write_fire && write_request.bimodal_valid && bimodal_merged != bimodal_current) begin
      bimodal_enable = 1'b1;
      bimodal_write = 1'b1;
      bimodal_address = bimodal_write_row;
    end
  end

  lod_ram_sp #(
    .DEPTH (BIMODAL_ROWS),
    .WIDTH ($bits(bimodal_row_t))
  ) u_bimodal_ram (
    .clk        (clk),
    .enable     (bimodal_enable),
    .write      (bimodal_write),
    .address    (bimodal_address),
    .write_data (bimodal_write_data),
    .read_data  (bimodal_row_f2)
  );

  always_ff @(posedge clk) begin
    if (read_valid_f1) begin
      bimodal_select_f2_q <= read_hash_f1.bimodal_index[BIMODAL_ROW_SELECT_W-1:0];
    end
    if (merge_read_q) begin
      bimodal_held_q <= bimodal_row_f2;
    end
  end

  assign bimodal_f2 = bimodal_row_f2[bimodal_select_f2_q];

  // Tagged tables, one RAM per table with the four banks side by side. The
  // two tagged writes of one request always go to different tables.
  tage_row_t [TAGE_TABLES-1:0]   tage_row_f2;
  logic [TAGE_TABLES-1:0]        tage_read_f1;
  logic [TAGE_TABLES-1:0]        tage_update;

  assign tage_f2 = tage_row_f2;

  for (genvar table_index = 0; table_index < TAGE_TABLES; table_index++) begin : g_tage
    logic                       enable;
    logic                       write;
    logic [TAGE_INDEX_W-1:0]    address;
    tage_row_t                  write_data;
    tage_row_t                  held_q;
    tage_row_t                  current;
    tage_row_t                  merged;
    logic [1:0]                 port_hit;
    logic                       port;
    logic                       touched;

    for (genvar port_index = 0; port_index < 2; port_index++) begin : g_port
      assign port_hit[port_index] = write_request.tage_valid[port_index]
                                    && write_request.tage_table[port_index] == 2'(table_index);
    end

    assign port = !port_hit[0];
    assign touched = |port_hit;

    assign current = merge_read_q ? tage_row_f2[table_index] : held_q;

    always_comb begin
      merged = current;
      merged[write_request.tage_bank[port]] = write_request.tage_entry[port];
    end

    always_comb begin
      enable = 1'b0;
      write = 1'b0;
      address = read_hash_f1.tage_index[table_index];
      write_data = merged;
      if (sweep_active_q) begin
        enable = 1'b1;
        write = 1'b1;
        address = TAGE_INDEX_W'(sweep_index_q);
        write_data = '0;
      end else if (read_valid_f1) begin
        enable = 1'b1;
      end else if (merge_read && touched) begin
        enable = 1'b1;
        address = write_request.tage_index[port];
      end else if (write_fire && touched && merged != current) begin
        enable = 1'b1;
        write = 1'b1;
        address = write_request.tage_index[port];
      end
    end

    assign tage_read_f1[table_index] = enable && !write
                                       && address == read_hash_f1.tage_index[table_index];
    assign tage_update[table_index] = write || (merge_read && touched);

    lod_ram_sp #(
      .DEPTH (TAGE_SETS),
      .WIDTH ($bits(tage_row_t))
    ) u_ram (
      .clk        (clk),
      .enable     (enable),
      .write      (write),
      .address    (address),
      .write_data (write_data),
      .read_data  (tage_row_f2[table_index])
    );

    always_ff @(posedge clk) begin
      if (merge_read_q) begin
        held_q <= tage_row_f2[table_index];
      end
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

  assign check_read_all = (&btb_read_f1) && (&tage_read_f1)
                          && bimodal_enable && !bimodal_write
                          && bimodal_address == read_hash_f1.bimodal_index[BIMODAL_INDEX_W-1:BIMODAL_ROW_SELECT_W]
                          && ind_enable && !ind_write && ind_address == read_hash_f1.ind_index;
  assign check_update_any = (|btb_update) || (|tage_update) || bimodal_write
                            || (merge_read && write_request.bimodal_valid) || ind_write;

endmodule
