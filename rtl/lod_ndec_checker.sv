// Assertions on the native decoder's fetch consumption and delivered bundles
// A checker reads only a few fields of each struct it is given
/* verilator lint_off UNUSEDSIGNAL */
module lod_ndec_checker
  import lod_pkg::*;
(
  input  logic               clk,
  input  logic               rst_n,
  input  fetch_block_t [1:0] fetch_dec_window,
  input  fetch_consume_t     ndec_fetch_consume,
  input  redirect_t          ndec_fetch_redirect,
  input  bundle_t            ndec_issue_bundle,
  input  logic               issue_dec_stall,
  input  logic               issue_dec_flush
);

  logic [2:0] ctrl_count;
  logic [2:0] slot_count;
  logic       system_in_bundle;

  always_comb begin
    ctrl_count = '0;
    slot_count = '0;
    system_in_bundle = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      uop_t uop;
      uop = ndec_issue_bundle.slot[s];
      slot_count = slot_count + 3'(uop.valid);
      if (uop.valid && (uop.unit == UNIT_ALU) && (uop.op >= OP_W'(ALU_BEQ)) &&
          (uop.op <= OP_W'(ALU_EXIT))) begin
        ctrl_count = ctrl_count + 3'd1;
      end
      if (uop.valid && (uop.unit == UNIT_SYS)) begin
        system_in_bundle = 1'b1;
      end
    end
  end

  // Consumption stays inside the valid bytes of the window
  assert property (@(posedge clk) disable iff (!rst_n)
    ndec_fetch_consume.valid |-> fetch_dec_window[0].valid && fetch_dec_window[0].native &&
      (ndec_fetch_consume.pop <= 2'd1) && (ndec_fetch_consume.start[1:0] == 2'b00) &&
      ((ndec_fetch_consume.pop != 2'd0) ||
       (({1'b0, ndec_fetch_consume.start} > {1'b0, fetch_dec_window[0].start}) &&
        ({1'b0, ndec_fetch_consume.start} < fetch_dec_window[0].finish))))
  else $error("native decoder consumed outside the valid bytes");

  assert property (@(posedge clk) disable iff (!rst_n)
    ndec_fetch_consume.valid && (ndec_fetch_consume.pop == 2'd1) && fetch_dec_window[1].valid |->
      ({1'b0, ndec_fetch_consume.start} >= {1'b0, fetch_dec_window[1].start}) &&
      ({1'b0, ndec_fetch_consume.start} < fetch_dec_window[1].finish))
  else $error("native decoder left a bad start in the next block");

  assert property (@(posedge clk) disable iff (!rst_n)
    !(issue_dec_stall && ndec_fetch_consume.valid))
  else $error("native decoder consumed during a stall");

  assert property (@(posedge clk) disable iff (!rst_n)
    !(ndec_fetch_redirect.valid && ndec_fetch_consume.valid))
  else $error("native decoder consumed in its redirect cycle");

  // A jump redirected at decode goes to issue as predicted to its native
  // target, and a correction of a stale mark never carries a taken prediction
  assert property (@(posedge clk) disable iff (!rst_n)
    ndec_fetch_redirect.valid && !ndec_fetch_redirect.no_lookup |->
      ndec_issue_bundle.valid && ndec_issue_bundle.pred.taken && !ndec_issue_bundle.pred.exit &&
      (ndec_issue_bundle.pred.target == ndec_fetch_redirect.pc))
  else $error("native jump redirect without a matching prediction");

  assert property (@(posedge clk) disable iff (!rst_n)
    ndec_fetch_redirect.valid && ndec_fetch_redirect.no_lookup |->
      !(ndec_issue_bundle.valid && ndec_issue_bundle.pred.taken))
  else $error("native decode correction with a taken prediction");

  // Delivered bundles
  assert property (@(posedge clk) disable iff (!rst_n)
    ndec_issue_bundle.valid |-> ndec_issue_bundle.native && (ctrl_count <= 3'd1) &&
      (ndec_issue_bundle.has_ctrl == (ctrl_count == 3'd1)))
  else $error("native bundle with more than one control transfer");

  assert property (@(posedge clk) disable iff (!rst_n)
    ndec_issue_bundle.valid && system_in_bundle |->
      (slot_count == 3'd1) && ndec_issue_bundle.slot[SLOT_ALU0].valid && ndec_issue_bundle.serialize)
  else $error("firmware operation not alone in ALU0");

  assert property (@(posedge clk) disable iff (!rst_n)
    ndec_issue_bundle.valid && ndec_issue_bundle.fault.valid |->
      (slot_count == 3'd0) && !ndec_issue_bundle.commit.valid && !ndec_issue_bundle.has_ctrl)
  else $error("faulting native bundle carries micro-ops or a commit");

  assert property (@(posedge clk) disable iff (!rst_n)
    issue_dec_flush |=> !ndec_issue_bundle.valid && !ndec_fetch_redirect.valid)
  else $error("native decoder output survived a flush");

  assert property (@(posedge clk) disable iff (!rst_n)
    issue_dec_stall && ndec_issue_bundle.valid && !issue_dec_flush |=> $stable(
    ndec_issue_bundle
  ))
  else $error("native bundle changed under a stall");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind lod_ndec lod_ndec_checker u_ndec_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .fetch_dec_window    (fetch_dec_window),
  .ndec_fetch_consume  (ndec_fetch_consume),
  .ndec_fetch_redirect (ndec_fetch_redirect),
  .ndec_issue_bundle   (ndec_issue_bundle),
  .issue_dec_stall     (issue_dec_stall),
  .issue_dec_flush     (issue_dec_flush)
);
