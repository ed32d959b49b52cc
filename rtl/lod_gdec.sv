module lod_gdec
  import lod_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  csr_cfg_t csr_cfg,
  input  fetch_block_t [1:0] fetch_dec_window,
  output fetch_consume_t gdec_fetch_consume,
  output redirect_t gdec_fetch_redirect,
  output bundle_t gdec_issue_bundle,
  input  logic issue_dec_stall,
  input  logic issue_dec_flush
);

  assign gdec_fetch_consume = '0;
  assign gdec_fetch_redirect = '0;
  assign gdec_issue_bundle = '0;

endmodule
