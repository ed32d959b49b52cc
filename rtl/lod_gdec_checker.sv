// Assertions on the guest decoder's fetch consumption and delivered bundles
// A checker reads only a few fields of each struct it is given
/* verilator lint_off UNUSEDSIGNAL */
module lod_gdec_checker
  import lod_pkg::*;
(
  input  logic               clk,
  input  logic               rst_n,
  input  fetch_block_t [1:0] fetch_dec_window,
  input  fetch_consume_t     gdec_fetch_consume,
  input  redirect_t          gdec_fetch_redirect,
  input  bundle_t            gdec_issue_bundle,
  input  logic               ndec_gdec_flush,
  input  logic               issue_dec_stall,
  input  logic               issue_dec_flush
);

  logic [2:0] ctrl_count;
  logic       pair_conflict;
  logic       pair_forbidden;
  logic       any_slot;

  function automatic logic is_ctrl(input uop_t uop);
    return uop.valid && (uop.unit == UNIT_ALU) && (uop.op >= OP_W'(ALU_BEQ)) &&
           (uop.op <= OP_W'(ALU_EXIT));
  endfunction

  function automatic logic reads(input uop_t uop, input reg_type_e kind,
                                 input logic [REG_W-1:0] register);
    return ((uop.rs1_type == kind) && (uop.rs1 == register)) ||
           ((uop.rs2_type == kind) && (uop.rs2 == register)) ||
           ((uop.rs3_type == kind) && (uop.rs3 == register));
  endfunction

  // Bundle contents
  always_comb begin
    ctrl_count = '0;
    pair_conflict = 1'b0;
    pair_forbidden = 1'b0;
    any_slot = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      uop_t first;
      first = gdec_issue_bundle.slot[s];
      any_slot = any_slot || first.valid;
      ctrl_count = ctrl_count + 3'(is_ctrl(first));
      if (first.valid && ((first.unit == UNIT_SYS) ||
          ((first.unit == UNIT_LSU) && (first.op > OP_W'(MEM_STORE))))) begin
        pair_forbidden = 1'b1;
      end
      if (first.valid && !first.seq && is_ctrl(first)) begin
        pair_forbidden = 1'b1;
      end
      for (int t = 0; t < NUM_SLOTS; t++) begin
        uop_t second;
        second = gdec_issue_bundle.slot[t];
        if (first.valid && second.valid && !first.seq && second.seq) begin
          if ((first.rd_type != RT_NONE) && (reads(
              second, first.rd_type, first.rd
            ) || ((second.rd_type == first.rd_type) && (second.rd == first.rd)))) begin
            pair_conflict = 1'b1;
          end
          if ((second.rd_type != RT_NONE) && reads(first, second.rd_type, second.rd)) begin
            pair_conflict = 1'b1;
          end
          if ((first.unit == UNIT_LSU) && (first.op == OP_W'(MEM_STORE)) &&
              (second.unit == UNIT_LSU) && (second.op == OP_W'(MEM_LOAD))) begin
            pair_conflict = 1'b1;
          end
        end
      end
    end
  end

  // Consumption stays inside the valid bytes of the window
  assert property (@(posedge clk) disable iff (!rst_n)
    gdec_fetch_consume.valid |-> fetch_dec_window[0].valid && !fetch_dec_window[0].native &&
      (gdec_fetch_consume.pop <= 2'd1) &&
      ((gdec_fetch_consume.pop != 2'd0) ||
       (({1'b0, gdec_fetch_consume.start} > {1'b0, fetch_dec_window[0].start}) &&
        ({1'b0, gdec_fetch_consume.start} < fetch_dec_window[0].finish))))
  else $error("guest decoder consumed outside the valid bytes");

  assert property (@(posedge clk) disable iff (!rst_n)
    gdec_fetch_consume.valid && (gdec_fetch_consume.pop == 2'd1) && fetch_dec_window[1].valid |->
      ({1'b0, gdec_fetch_consume.start} >= {1'b0, fetch_dec_window[1].start}) &&
      ({1'b0, gdec_fetch_consume.start} < fetch_dec_window[1].finish))
  else $error("guest decoder left a bad start in the next block");

  assert property (@(posedge clk) disable iff (!rst_n)
    !(issue_dec_stall && gdec_fetch_consume.valid))
  else $error("guest decoder consumed during a stall");

  assert property (@(posedge clk) disable iff (!rst_n)
    !(gdec_fetch_redirect.valid && gdec_fetch_consume.valid))
  else $error("guest decoder consumed in its redirect cycle");

  // A jump redirected at decode goes to issue as predicted to its target, and
  // a correction of a stale mark never carries a taken prediction
  assert property (@(posedge clk) disable iff (!rst_n)
    gdec_fetch_redirect.valid && !gdec_fetch_redirect.no_lookup |->
      gdec_issue_bundle.valid && gdec_issue_bundle.pred.taken &&
      (gdec_issue_bundle.pred.target == gdec_fetch_redirect.pc))
  else $error("guest jump redirect without a matching prediction");

  assert property (@(posedge clk) disable iff (!rst_n)
    gdec_fetch_redirect.valid && gdec_fetch_redirect.no_lookup |->
      !(gdec_issue_bundle.valid && gdec_issue_bundle.pred.taken))
  else $error("guest decode correction with a taken prediction");

  // Delivered bundles
  assert property (@(posedge clk) disable iff (!rst_n)
    gdec_issue_bundle.valid |-> (ctrl_count <= 3'd1) && (gdec_issue_bundle.has_ctrl == (ctrl_count == 3'd1)))
  else $error("guest bundle with more than one control transfer");

  assert property (@(posedge clk) disable iff (!rst_n)
    gdec_issue_bundle.valid && (gdec_issue_bundle.guest_count == 2'd2) |->
      !pair_conflict && !pair_forbidden && !gdec_issue_bundle.fault.valid && !gdec_issue_bundle.serialize)
  else $error("guest pair breaks a pairing rule");

  assert property (@(posedge clk) disable iff (!rst_n)
    gdec_issue_bundle.valid && gdec_issue_bundle.fault.valid |->
      !any_slot && (gdec_issue_bundle.guest_count == 2'd1))
  else $error("faulting guest bundle carries micro-ops");

  assert property (@(posedge clk) disable iff (!rst_n)
    gdec_issue_bundle.valid |-> !gdec_issue_bundle.native && (gdec_issue_bundle.guest_count != 2'd0))
  else $error("guest bundle with a bad count or mode");

  assert property (@(posedge clk) disable iff (!rst_n)
    issue_dec_flush || ndec_gdec_flush |=> !gdec_issue_bundle.valid && !gdec_fetch_redirect.valid)
  else $error("guest decoder output survived a flush");

  // The native decoder only flushes guest work younger than its own bundles,
  // so nothing has reached our bundle register yet
  assert property (@(posedge clk) disable iff (!rst_n)
    ndec_gdec_flush |-> !gdec_issue_bundle.valid && !gdec_fetch_consume.valid)
  else $error("native decoder flush met a delivered guest bundle or a consume");

  assert property (@(posedge clk) disable iff (!rst_n)
    issue_dec_stall && gdec_issue_bundle.valid && !issue_dec_flush |=> $stable(
    gdec_issue_bundle
  ))
  else $error("guest bundle changed under a stall");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind lod_gdec lod_gdec_checker u_gdec_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .fetch_dec_window    (fetch_dec_window),
  .gdec_fetch_consume  (gdec_fetch_consume),
  .gdec_fetch_redirect (gdec_fetch_redirect),
  .gdec_issue_bundle   (gdec_issue_bundle),
  .ndec_gdec_flush     (ndec_gdec_flush),
  .issue_dec_stall     (issue_dec_stall),
  .issue_dec_flush     (issue_dec_flush)
);
