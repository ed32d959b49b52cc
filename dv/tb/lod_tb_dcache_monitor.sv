// D-cache monitor, bound into lod_lsu_arrays: keeps the tags of every set and
// hands every data row write, with its physical address, to the store scoreboard
/* verilator lint_off BLKSEQ */ // testbench processes update their own bookkeeping at once
/* verilator lint_off UNUSEDSIGNAL */ // the monitor reads only the write ports
module lod_tb_dcache_monitor
  import lod_pkg::*;
  import lod_tb_store_pkg::*;
#(
  parameter int unsigned SETS = 256,
  parameter int unsigned WAYS = 4,
  parameter int unsigned ROW_INDEX_W = 2,
  localparam int unsigned SET_W = $clog2(SETS),
  localparam int unsigned TAG_W = PPN_W
) (
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic [NUM_LS-1:0]                 port_enable,
  input  logic [NUM_LS-1:0]                 port_tag_write,
  input  logic [NUM_LS-1:0][WAYS-1:0]       port_data_write,
  input  logic [NUM_LS-1:0][SET_W-1:0]      port_set,
  input  logic [NUM_LS-1:0][ROW_INDEX_W-1:0] port_row,
  input  logic [WAYS-1:0][TAG_W-1:0]        tag_write_data,
  input  logic [127:0]                      data_write_data
);

  logic [WAYS-1:0][TAG_W-1:0] tags [NUM_LS][SETS];
  longint cycle = 0;

  // The set index above the page offset comes from the virtual address, so the
  // physical line address is the tag and the set bits inside the page.
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      for (int p = 0; p < NUM_LS; p++) begin
        if (port_enable[p] && port_tag_write[p]) begin
          tags[p][port_set[p]] = tag_write_data;
        end
      end
      for (int p = 0; p < NUM_LS; p++) begin
        if (port_enable[p] && port_data_write[p] != '0) begin
          for (int w = 0; w < WAYS; w++) begin
            if (port_data_write[p][w]) begin
              row_write_t write;
              write.cycle = cycle;
              write.copy = p;
              write.data = data_write_data;
              write.address = {tags[p][port_set[p]][w], port_set[p][5:0], port_row[p], 4'h0};
              row_queue.push_back(write);
              row_writes++;
              lod_tb_line_pkg::row_written(write.address[39:6]);
            end
          end
        end
      end
    end
  end

endmodule

bind lod_lsu_arrays lod_tb_dcache_monitor #(
  .SETS        (SETS),
  .WAYS        (WAYS),
  .ROW_INDEX_W (ROW_INDEX_W)
) u_dcache_monitor (
  .clk             (clk),
  .rst_n           (rst_n),
  .port_enable     (port_enable),
  .port_tag_write  (port_tag_write),
  .port_data_write (port_data_write),
  .port_set        (port_set),
  .port_row        (port_row),
  .tag_write_data  (tag_write_data),
  .data_write_data (data_write_data)
);
