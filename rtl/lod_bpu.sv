module lod_bpu
  import lod_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  csr_cfg_t csr_cfg,
  input  fetch_bpu_t fetch_bpu,
  output nfp_pred_t bpu_fetch_nfp,
  output block_pred_t bpu_fetch_pred,
  input  bpu_update_t int_bpu_update,
  input  runahead_ctrl_t runahead_ctrl,
  input  runahead_bpu_t runahead_bpu_ctrl,
  input  retire_t commit_retire,
  output uint_req_t bpu_commit_uint,
  input  logic commit_bpu_uint_ack
);

  assign bpu_fetch_nfp = '0;
  assign bpu_fetch_pred = '0;
  assign bpu_commit_uint = '0;

endmodule
