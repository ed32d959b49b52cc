// Decode monitor, bound into lod_core: counts hand-overs between the native
// and guest decoders over the whole run
/* verilator lint_off UNUSEDSIGNAL */ // the monitor reads only a few bundle fields
module lod_tb_decode_monitor
  import lod_pkg::*;
(
  input  logic      clk,
  input  logic      rst_n,
  input  bundle_t   gdec_issue_bundle,
  input  bundle_t   ndec_issue_bundle,
  input  redirect_t gdec_fetch_redirect,
  input  logic      ndec_gdec_flush,
  input  logic      issue_dec_stall,
  input  logic      issue_dec_flush,
  input  logic      gdec_buffered,
  input  logic      ndec_d1_valid
);

  longint exit_issued = 0;
  longint guest_behind_exit = 0;
  longint guest_flushed = 0;
  longint first_guest_redirect = 0;
  longint flush_both_busy = 0;
  bit     exit_last = 0;
  bit     first_guest = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      exit_last <= 0;
      first_guest <= 0;
    end else begin
      // A guest bundle in IS in the cycle after an EXIT left it
      if (exit_last && gdec_issue_bundle.valid) begin
        guest_behind_exit++;
      end
      if (ndec_gdec_flush && gdec_buffered) begin
        guest_flushed++;
      end
      if (gdec_fetch_redirect.valid && gdec_issue_bundle.valid && first_guest) begin
        first_guest_redirect++;
      end
      if (issue_dec_flush && (ndec_d1_valid || ndec_issue_bundle.valid)
          && (gdec_buffered || gdec_issue_bundle.valid)) begin
        flush_both_busy++;
      end

      if (!issue_dec_stall && !issue_dec_flush) begin
        exit_last <= ndec_issue_bundle.valid && ndec_issue_bundle.pred.exit;
        if (ndec_issue_bundle.valid && ndec_issue_bundle.pred.exit) begin
          exit_issued++;
        end
        if (ndec_issue_bundle.valid) begin
          first_guest <= 1;
        end else if (gdec_issue_bundle.valid) begin
          first_guest <= 0;
        end
      end else if (issue_dec_flush) begin
        exit_last <= 0;
      end
    end
  end

  final begin
    $display("decoders: %0d predicted exits issued, %0d guest bundles right behind one, %0d guest flushes by the native decoder, %0d guest redirects on the first guest bundle, %0d flushes with both decoders busy",
             exit_issued, guest_behind_exit, guest_flushed, first_guest_redirect, flush_both_busy);
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind lod_core lod_tb_decode_monitor u_decode_monitor (
  .clk                 (clk),
  .rst_n               (rst_n),
  .gdec_issue_bundle   (gdec_issue_bundle),
  .ndec_issue_bundle   (ndec_issue_bundle),
  .gdec_fetch_redirect (gdec_fetch_redirect),
  .ndec_gdec_flush     (ndec_gdec_flush),
  .issue_dec_stall     (issue_dec_stall),
  .issue_dec_flush     (issue_dec_flush),
  .gdec_buffered       (u_gdec.count_q != '0),
  .ndec_d1_valid       (u_ndec.valid_d1_q)
);
