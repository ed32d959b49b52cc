// Decoder hand-over and the boot PC
// A checker reads only a few fields of each struct it is given
/* verilator lint_off UNUSEDSIGNAL */
module lod_core_checker
  import lod_pkg::*;
(
  input  logic               clk,
  input  logic               rst_n,
  input  bundle_t            gdec_issue_bundle,
  input  bundle_t            ndec_issue_bundle,
  input  redirect_t          gdec_fetch_redirect,
  input  redirect_t          ndec_fetch_redirect,
  input  logic [PADDR_W-1:0] boot_address,
  input  logic [PADDR_W-1:0] commit_fetch_boot_pc,
  input  logic               fetch_fire_f1,
  input  logic [XLEN-1:0]    fetch_pc_f1,
  input  logic [XLEN-1:0]    commit_shadow_pc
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

  // Boot PC, sampled here on its own at the first clock edge after reset
  logic               boot_sampled_q;
  logic               first_fetch_q;
  logic [PADDR_W-1:0] boot_expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boot_sampled_q <= 1'b0;
      first_fetch_q <= 1'b1;
      boot_expected_q <= '0;
    end else begin
      if (!boot_sampled_q) begin
        boot_sampled_q <= 1'b1;
        boot_expected_q <= boot_address;
      end
      if (fetch_fire_f1) begin
        first_fetch_q <= 1'b0;
      end
    end
  end

  a_boot_pc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    boot_sampled_q |-> (commit_fetch_boot_pc == boot_expected_q))
  else $error("boot PC is not boot_address at the end of reset");

  a_boot_first_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
    (first_fetch_q && fetch_fire_f1) |-> (boot_sampled_q
                                          && (fetch_pc_f1 == XLEN'(boot_expected_q))
                                          && (commit_shadow_pc == XLEN'(boot_expected_q))))
  else $error("first fetch or shadow PC is not boot_address at the end of reset");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind lod_core lod_core_checker u_core_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .gdec_issue_bundle    (gdec_issue_bundle),
  .ndec_issue_bundle    (ndec_issue_bundle),
  .gdec_fetch_redirect  (gdec_fetch_redirect),
  .ndec_fetch_redirect  (ndec_fetch_redirect),
  .boot_address         (boot_address),
  .commit_fetch_boot_pc (commit_fetch_boot_pc),
  .fetch_fire_f1        (u_fetch.fire_f1),
  .fetch_pc_f1          (u_fetch.pc_f1_q),
  .commit_shadow_pc     (u_commit.shadow_pc)
);
