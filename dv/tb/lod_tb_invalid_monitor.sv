// Invalid store data monitor, bound into lod_lsu_pending: counts store data
// taken into the store buffer as invalid in runahead and the loads that waited for it
/* verilator lint_off UNUSEDSIGNAL */ // the monitor reads a few record fields
module lod_tb_invalid_monitor
  import lod_pkg::*;
  import lod_lsu_pkg::*;
  import lod_tb_store_pkg::*;
(
  input  logic                                  clk,
  input  logic                                  rst_n,
  input  logic                                  runahead_active,
  input  pend_record_t [ST_W:ST_E3][NUM_LS-1:0] record,
  input  logic [NUM_LS-1:0]                     data_valid_e5,
  input  logic [NUM_LS-1:0]                     data_invalid_e5,
  input  logic [SB_ENTRIES-1:0]                 entry_data_valid,
  input  logic [SB_ENTRIES-1:0]                 entry_data_invalid
);

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_LS; p++) begin
        if (data_valid_e5[p] && data_invalid_e5[p]) begin
          invalid_data++;
          if (!record[ST_E5][p].runahead_store) begin
            invalid_data_younger++;
          end
        end
        for (int s = int'(ST_E3); s <= int'(ST_W); s++) begin
          if (runahead_active && record[s][p].valid && record[s][p].pend.kind == PEND_DATA
              && entry_data_valid[record[s][p].pend.sb_index]
              && entry_data_invalid[record[s][p].pend.sb_index]) begin
            invalid_data_loads++;
          end
        end
      end
    end
  end

endmodule

bind lod_lsu_pending lod_tb_invalid_monitor u_invalid_monitor (
  .clk                (clk),
  .rst_n              (rst_n),
  .runahead_active    (runahead_ctrl.active),
  .record             (record_q),
  .data_valid_e5      (sb_data_valid_e5),
  .data_invalid_e5    (sb_data_invalid_e5),
  .entry_data_valid   (sb_entry_data_valid),
  .entry_data_invalid (sb_entry_data_invalid)
);
