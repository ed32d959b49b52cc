// Decoder hand-over between the guest and native decoders
// A checker reads only a few fields of each struct it is given
/* verilator lint_off UNUSEDSIGNAL */
module lod_core_checker
  import lod_pkg::*;
(
  input  logic      clk,
  input  logic      rst_n,
  input  bundle_t   gdec_issue_bundle,
  input  bundle_t   ndec_issue_bundle,
  input  redirect_t gdec_fetch_redirect,
  input  redirect_t ndec_fetch_redirect
);

  // The guest decoder runs one stage behind the native decoder after an EXIT
  // and shares its stall, so IS never has two bundles to choose from
  a_one_decoder_bundle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(gdec_issue_bundle.valid && ndec_issue_bundle.valid))
  else $error("both decoders hold a bundle for IS");

  a_one_decoder_redirect :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(gdec_fetch_redirect.valid && ndec_fetch_redirect.valid))
  else $error("both decoders redirect in one cycle");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind lod_core lod_core_checker u_core_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .gdec_issue_bundle   (gdec_issue_bundle),
  .ndec_issue_bundle   (ndec_issue_bundle),
  .gdec_fetch_redirect (gdec_fetch_redirect),
  .ndec_fetch_redirect (ndec_fetch_redirect)
);
