// Drain monitor, bound into lod_lsu_sb: every store leaving the store buffer
// goes to the store scoreboard
/* verilator lint_off UNUSEDSIGNAL */ // the monitor reads only the drain port
module lod_tb_drain_monitor
  import lod_pkg::*;
  import lod_tb_store_pkg::*;
#(
  parameter int unsigned DWORD_W = PADDR_W - 3
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic               head_ready,
  input  logic [DWORD_W-1:0] head_dword,
  input  logic [7:0]         head_mask,
  input  logic [XLEN-1:0]    head_data,
  input  logic               head_device,
  input  logic               head_pop
);

  always @(posedge clk) begin
    if (rst_n && head_pop) begin
      drain({head_dword, 3'b000}, head_mask, head_data, head_device);
    end
  end

endmodule

bind lod_lsu_sb lod_tb_drain_monitor #(
  .DWORD_W (DWORD_W)
) u_drain_monitor (
  .clk         (clk),
  .rst_n       (rst_n),
  .head_ready  (head_ready),
  .head_dword  (head_dword),
  .head_mask   (head_mask),
  .head_data   (head_data),
  .head_device (head_device),
  .head_pop    (head_pop)
);
