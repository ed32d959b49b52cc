// Assertions for the vector register file: selects, write register, restore
module lod_vpu_regs_checker
  import lod_pkg::*;
  import lod_vpu_regs_pkg::*;
(
  input logic                                  clk,
  input logic                                  rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  // Regions and the commit fields other than restore are not checked here
  input pipe_ctrl_t                            issue_pipe,
  input commit_ctrl_t                          commit_issue_ctrl,
  /* verilator lint_on UNUSEDSIGNAL */
  input vpu_select_t  [NUM_VPORTS-1:0]         port_select,
  input vpu_select_t  [NUM_VPIPES-1:0]         pipe_mask_select_e4,
  input vpu_select_t  [NUM_LS-1:0]             access_mask_select_e1,
  input vpu_write_t   [NUM_VSLOTS-1:0]         write_wr,
  input logic         [NUM_VREGS-1:0]          file_invalid,
  input logic                                  v0_invalid
);

  localparam logic [NUM_SLOTS-1:0] VECTOR_SLOTS = NUM_SLOTS'((1 << SLOT_LS0) | (1 << SLOT_LS1) |
                                                             (1 << SLOT_FP0) | (1 << SLOT_FP1));

  function automatic bit select_legal(vpu_select_t select);
    return $onehot0(select.stage) && $onehot0(select.slot) &&
      ((select.stage == '0) == (select.slot == '0)) && (select.slot & ~VECTOR_SLOTS) == '0;
  endfunction

  // Selects
  for (genvar p = 0; p < NUM_VPORTS; p++) begin : g_port
    assert property (@(posedge clk) disable iff (!rst_n) select_legal(port_select[p]))
    else $error("port %0d select is not one-hot in stage and vector slot", p);
  end

  for (genvar v = 0; v < NUM_VPIPES; v++) begin : g_pipe_mask
    assert property (@(posedge clk) disable iff (!rst_n) select_legal(pipe_mask_select_e4[v]))
    else $error("mask select of pipe %0d is not one-hot in stage and vector slot", v);
  end

  for (genvar l = 0; l < NUM_LS; l++) begin : g_access_mask
    assert property (@(posedge clk) disable iff (!rst_n) select_legal(access_mask_select_e1[l]))
    else $error("mask select of access %0d is not one-hot in stage and vector slot", l);
  end

  // Write register
  for (genvar m = 0; m < NUM_VSLOTS; m++) begin : g_write
    assert property (@(posedge clk) disable iff (!rst_n) write_wr[m].valid |-> $past(
      issue_pipe.valid[ST_W] && !issue_pipe.hold[ST_W]
    ))
    else $error("write register entry %0d without a bundle that left W", m);

    for (genvar n = m + 1; n < NUM_VSLOTS; n++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n)
        !(write_wr[m].valid && write_wr[n].valid && write_wr[m].vreg == write_wr[n].vreg))
      else $error("write register entries %0d and %0d name one register", m, n);
    end
  end

  // Restore
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_issue_ctrl.restore |=> file_invalid == '0 && !v0_invalid)
  else $error("invalid bit left after a restore");

  assert property (@(posedge clk) disable iff (!rst_n) v0_invalid == file_invalid[0])
  else $error("v0 copy invalid bit differs from the file");

  // Control state known out of reset
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    {
      write_wr[0].valid,
      write_wr[1].valid,
      write_wr[2].valid,
      write_wr[3].valid,
      file_invalid,
      v0_invalid
    }
  ))
  else $error("unknown control state in the vector file");

endmodule

bind lod_vpu_regs lod_vpu_regs_checker u_vpu_regs_checker (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .issue_pipe            (issue_pipe),
  .commit_issue_ctrl     (commit_issue_ctrl),
  .port_select           (port_select),
  .pipe_mask_select_e4   (pipe_mask_select_e4),
  .access_mask_select_e1 (access_mask_select_e1),
  .write_wr              (write_wr),
  .file_invalid          (file_invalid),
  .v0_invalid            (v0_invalid)
);
