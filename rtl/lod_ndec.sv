module lod_ndec
  import lod_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  csr_cfg_t csr_cfg,
  input  fetch_block_t [1:0] fetch_dec_window,
  output fetch_consume_t ndec_fetch_consume,
  output redirect_t ndec_fetch_redirect,
  output bundle_t ndec_issue_bundle,
  input  logic issue_dec_stall,
  input  logic issue_dec_flush
);

  assign ndec_fetch_consume = '0;
  assign ndec_fetch_redirect = '0;
  assign ndec_issue_bundle = '0;

endmodule
