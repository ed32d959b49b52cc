module lod_runahead
  import lod_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  csr_cfg_t csr_cfg,
  input  issue_runahead_t issue_runahead,
  input  lsu_runahead_t lsu_runahead,
  input  commit_runahead_t commit_runahead,
  output runahead_ctrl_t runahead_ctrl,
  output runahead_bpu_t runahead_bpu_ctrl
);

  assign runahead_ctrl = '0;
  assign runahead_bpu_ctrl = '0;

endmodule
