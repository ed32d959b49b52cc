// Lodi-DBT core top level: the twelve units and their connections
module lod_core
  import lod_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic [PADDR_W-1:0]    boot_address,
  input  logic [XLEN-1:0]       hart_id,
  input  logic [XLEN-1:0]       time_value,
  input  logic                  m_external_irq,
  input  logic                  s_external_irq,
  input  logic                  m_software_irq,

  // AXI4 write address
  output logic                  axi_awvalid,
  input  logic                  axi_awready,
  output logic [AXI_ID_W-1:0]   axi_awid,
  output logic [PADDR_W-1:0]    axi_awaddr,
  output logic [AXI_LEN_W-1:0]  axi_awlen,
  output logic [2:0]            axi_awsize,
  output logic [1:0]            axi_awburst,
  output logic                  axi_awlock,
  output logic [3:0]            axi_awcache,
  output logic [2:0]            axi_awprot,

  // AXI4 write data
  output logic                  axi_wvalid,
  input  logic                  axi_wready,
  output logic [AXI_DATA_W-1:0] axi_wdata,
  output logic [AXI_STRB_W-1:0] axi_wstrb,
  output logic                  axi_wlast,

  // AXI4 write response
  input  logic                  axi_bvalid,
  output logic                  axi_bready,
  input  logic [AXI_ID_W-1:0]   axi_bid,
  input  logic [1:0]            axi_bresp,

  // AXI4 read address
  output logic                  axi_arvalid,
  input  logic                  axi_arready,
  output logic [AXI_ID_W-1:0]   axi_arid,
  output logic [PADDR_W-1:0]    axi_araddr,
  output logic [AXI_LEN_W-1:0]  axi_arlen,
  output logic [2:0]            axi_arsize,
  output logic [1:0]            axi_arburst,
  output logic                  axi_arlock,
  output logic [3:0]            axi_arcache,
  output logic [2:0]            axi_arprot,

  // AXI4 read data
  input  logic                  axi_rvalid,
  output logic                  axi_rready,
  input  logic [AXI_ID_W-1:0]   axi_rid,
  input  logic [AXI_DATA_W-1:0] axi_rdata,
  input  logic [1:0]            axi_rresp,
  input  logic                  axi_rlast
);

  // Configuration and mode
  csr_cfg_t                      csr_cfg;
  runahead_ctrl_t                runahead_ctrl;
  runahead_bpu_t                 runahead_bpu_ctrl;

  // Front end
  fetch_bpu_t                    fetch_bpu;
  nfp_pred_t                     bpu_fetch_nfp;
  block_pred_t                   bpu_fetch_pred;
  logic [XLEN-1:0]               bpu_fetch_return;
  bpu_update_t                   int_bpu_update;
  uint_req_t                     bpu_commit_uint;
  logic                          commit_bpu_uint_ack;
  fetch_block_t [1:0]            fetch_dec_window;
  fetch_consume_t                gdec_fetch_consume;
  fetch_consume_t                ndec_fetch_consume;
  redirect_t                     gdec_fetch_redirect;
  redirect_t                     ndec_fetch_redirect;
  bundle_t                       gdec_issue_bundle;
  bundle_t                       ndec_issue_bundle;
  logic                          ndec_gdec_flush;
  logic                          issue_dec_stall;
  logic                          issue_dec_flush;
  redirect_t                     issue_fetch_redirect;

  // Pipeline and execution
  pipe_ctrl_t                    issue_pipe;
  int_req_t [2:0]                issue_int_e4;
  int_result_t [1:0]             int_issue_alu_e4;
  int_result_t                   int_issue_mul_e6;
  int_result_t                   int_issue_div;
  logic                          int_issue_div_busy;
  redirect_t                     int_issue_redirect;
  fp_req_t [1:0]                 issue_fpu_e4;
  fp_result_t [1:0]              fpu_issue_e7;
  fp_result_t                    fpu_issue_divsqrt;
  logic                          fpu_issue_divsqrt_busy;
  ls_req_t [1:0]                 issue_lsu_e1;
  ls_resp_t [1:0]                lsu_issue_e3;
  ls_data_t [1:0]                issue_lsu_e5;
  ls_return_t                    lsu_issue_return;
  lsu_status_t                   lsu_issue_status;
  issue_runahead_t               issue_runahead;

  // Commit
  w_bundle_t                     issue_commit_w;
  commit_ctrl_t                  commit_issue_ctrl;
  redirect_t                     commit_issue_redirect;
  logic [NUM_ARCH_REGS-1:0][XLEN-1:0] commit_issue_shadow_x;
  logic [NUM_ARCH_REGS-1:0][FLEN-1:0] commit_issue_shadow_f;
  logic [NUM_ARCH_REGS-1:0][XLEN-1:0] issue_commit_regs_x;
  logic [NUM_ARCH_REGS-1:0][FLEN-1:0] issue_commit_regs_f;
  logic                          fetch_commit_lookup_error;
  retire_t                       commit_retire;
  commit_lsu_t                   commit_lsu_ctrl;
  lsu_commit_t                   lsu_commit_status;
  logic                          lsu_commit_device_sent_w;
  commit_mmu_t                   commit_mmu_ctrl;
  logic                          mmu_commit_done;
  commit_fetch_t                 commit_fetch_ctrl;
  logic [PADDR_W-1:0]            commit_fetch_boot_pc;
  logic                          fetch_commit_done;
  commit_runahead_t              commit_runahead;
  lsu_runahead_t                 lsu_runahead;

  // Translation
  tlb_req_t                      fetch_mmu_itlb_req;
  logic                          mmu_fetch_itlb_ready;
  tlb_fill_t                     mmu_fetch_itlb_fill;
  tlb_req_t [1:0]                lsu_mmu_dtlb_req;
  logic [1:0]                    lsu_mmu_dtlb_bare;
  logic [1:0]                    mmu_lsu_dtlb_ready;
  tlb_fill_t                     mmu_lsu_dtlb_fill;
  tlb_flush_t                    mmu_tlb_flush;
  ptw_req_t                      mmu_lsu_ptw_req;
  logic                          lsu_mmu_ptw_ready;
  ptw_resp_t                     lsu_mmu_ptw_resp;

  // Bus
  axi_ar_t                       fetch_biu_ar;
  logic                          biu_fetch_ar_ready;
  axi_r_t                        biu_fetch_r;
  axi_ar_t                       lsu_biu_ar;
  logic                          biu_lsu_ar_ready;
  axi_r_t                        biu_lsu_r;
  axi_aw_t                       lsu_biu_aw;
  logic                          biu_lsu_aw_ready;
  axi_w_t                        lsu_biu_w;
  logic                          biu_lsu_w_ready;
  axi_b_t                        biu_lsu_b;
  logic                          biu_commit_bus_error;

  lod_fetch u_fetch (
    .clk                  (clk),
    .rst_n                (rst_n),
    .commit_fetch_boot_pc (commit_fetch_boot_pc),
    .csr_cfg              (csr_cfg),
    .fetch_bpu            (fetch_bpu),
    .bpu_fetch_nfp        (bpu_fetch_nfp),
    .bpu_fetch_pred       (bpu_fetch_pred),
    .bpu_fetch_return     (bpu_fetch_return),
    .fetch_dec_window     (fetch_dec_window),
    .gdec_fetch_consume   (gdec_fetch_consume),
    .ndec_fetch_consume   (ndec_fetch_consume),
    .gdec_fetch_redirect  (gdec_fetch_redirect),
    .ndec_fetch_redirect  (ndec_fetch_redirect),
    .issue_fetch_redirect (issue_fetch_redirect),
    .commit_fetch_ctrl    (commit_fetch_ctrl),
    .fetch_commit_done    (fetch_commit_done),
    .runahead_ctrl        (runahead_ctrl),
    .commit_retire        (commit_retire),
    .fetch_mmu_itlb_req   (fetch_mmu_itlb_req),
    .mmu_fetch_itlb_ready (mmu_fetch_itlb_ready),
    .mmu_fetch_itlb_fill  (mmu_fetch_itlb_fill),
    .mmu_tlb_flush        (mmu_tlb_flush),
    .fetch_biu_ar         (fetch_biu_ar),
    .biu_fetch_ar_ready   (biu_fetch_ar_ready),
    .biu_fetch_r          (biu_fetch_r),
    .fetch_commit_lookup_error (fetch_commit_lookup_error)
  );

  lod_bpu u_bpu (
    .clk                 (clk),
    .rst_n               (rst_n),
    .csr_cfg             (csr_cfg),
    .fetch_bpu           (fetch_bpu),
    .bpu_fetch_nfp       (bpu_fetch_nfp),
    .bpu_fetch_pred      (bpu_fetch_pred),
    .bpu_fetch_return    (bpu_fetch_return),
    .int_bpu_update      (int_bpu_update),
    .runahead_ctrl       (runahead_ctrl),
    .runahead_bpu_ctrl   (runahead_bpu_ctrl),
    .commit_retire       (commit_retire),
    .issue_commit_w      (issue_commit_w),
    .commit_issue_ctrl   (commit_issue_ctrl),
    .gdec_fetch_redirect (gdec_fetch_redirect),
    .gdec_issue_bundle   (gdec_issue_bundle),
    .ndec_fetch_redirect (ndec_fetch_redirect),
    .ndec_issue_bundle   (ndec_issue_bundle),
    .bpu_commit_uint     (bpu_commit_uint),
    .commit_bpu_uint_ack (commit_bpu_uint_ack)
  );

  lod_gdec u_gdec (
    .clk                 (clk),
    .rst_n               (rst_n),
    .csr_cfg             (csr_cfg),
    .fetch_dec_window    (fetch_dec_window),
    .gdec_fetch_consume  (gdec_fetch_consume),
    .gdec_fetch_redirect (gdec_fetch_redirect),
    .gdec_issue_bundle   (gdec_issue_bundle),
    .ndec_gdec_flush     (ndec_gdec_flush),
    .issue_dec_stall     (issue_dec_stall),
    .issue_dec_flush     (issue_dec_flush)
  );

  lod_ndec u_ndec (
    .clk                 (clk),
    .rst_n               (rst_n),
    .csr_cfg             (csr_cfg),
    .fetch_dec_window    (fetch_dec_window),
    .ndec_fetch_consume  (ndec_fetch_consume),
    .ndec_fetch_redirect (ndec_fetch_redirect),
    .ndec_issue_bundle   (ndec_issue_bundle),
    .ndec_gdec_flush     (ndec_gdec_flush),
    .issue_dec_stall     (issue_dec_stall),
    .issue_dec_flush     (issue_dec_flush)
  );

  lod_issue u_issue (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .csr_cfg                (csr_cfg),
    .gdec_issue_bundle      (gdec_issue_bundle),
    .ndec_issue_bundle      (ndec_issue_bundle),
    .issue_dec_stall        (issue_dec_stall),
    .issue_dec_flush        (issue_dec_flush),
    .issue_fetch_redirect   (issue_fetch_redirect),
    .issue_pipe             (issue_pipe),
    .issue_int_e4           (issue_int_e4),
    .int_issue_alu_e4       (int_issue_alu_e4),
    .int_issue_mul_e6       (int_issue_mul_e6),
    .int_issue_div          (int_issue_div),
    .int_issue_div_busy     (int_issue_div_busy),
    .int_issue_redirect     (int_issue_redirect),
    .issue_fpu_e4           (issue_fpu_e4),
    .fpu_issue_e7           (fpu_issue_e7),
    .fpu_issue_divsqrt      (fpu_issue_divsqrt),
    .fpu_issue_divsqrt_busy (fpu_issue_divsqrt_busy),
    .issue_lsu_e1           (issue_lsu_e1),
    .lsu_issue_e3           (lsu_issue_e3),
    .issue_lsu_e5           (issue_lsu_e5),
    .lsu_issue_return       (lsu_issue_return),
    .lsu_issue_status       (lsu_issue_status),
    .issue_commit_w         (issue_commit_w),
    .commit_issue_ctrl      (commit_issue_ctrl),
    .commit_issue_redirect  (commit_issue_redirect),
    .commit_issue_shadow_x  (commit_issue_shadow_x),
    .commit_issue_shadow_f  (commit_issue_shadow_f),
    .issue_commit_regs_x    (issue_commit_regs_x),
    .issue_commit_regs_f    (issue_commit_regs_f),
    .runahead_ctrl          (runahead_ctrl),
    .issue_runahead         (issue_runahead)
  );

  lod_int u_int (
    .clk                (clk),
    .rst_n              (rst_n),
    .csr_cfg            (csr_cfg),
    .issue_pipe         (issue_pipe),
    .issue_int_e4       (issue_int_e4),
    .int_issue_alu_e4   (int_issue_alu_e4),
    .int_issue_mul_e6   (int_issue_mul_e6),
    .int_issue_div      (int_issue_div),
    .int_issue_div_busy (int_issue_div_busy),
    .int_issue_redirect (int_issue_redirect),
    .int_bpu_update     (int_bpu_update),
    .runahead_ctrl      (runahead_ctrl)
  );

  lod_fpu u_fpu (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .csr_cfg                (csr_cfg),
    .issue_pipe             (issue_pipe),
    .issue_fpu_e4           (issue_fpu_e4),
    .fpu_issue_e7           (fpu_issue_e7),
    .fpu_issue_divsqrt      (fpu_issue_divsqrt),
    .fpu_issue_divsqrt_busy (fpu_issue_divsqrt_busy)
  );

  lod_lsu u_lsu (
    .clk                (clk),
    .rst_n              (rst_n),
    .csr_cfg            (csr_cfg),
    .issue_pipe         (issue_pipe),
    .issue_lsu_e1       (issue_lsu_e1),
    .gdec_issue_bundle  (gdec_issue_bundle),
    .ndec_issue_bundle  (ndec_issue_bundle),
    .lsu_issue_e3       (lsu_issue_e3),
    .issue_lsu_e5       (issue_lsu_e5),
    .lsu_issue_return   (lsu_issue_return),
    .lsu_issue_status   (lsu_issue_status),
    .commit_lsu_ctrl    (commit_lsu_ctrl),
    .lsu_commit_status  (lsu_commit_status),
    .lsu_commit_device_sent_w (lsu_commit_device_sent_w),
    .lsu_mmu_dtlb_req   (lsu_mmu_dtlb_req),
    .lsu_mmu_dtlb_bare  (lsu_mmu_dtlb_bare),
    .mmu_lsu_dtlb_ready (mmu_lsu_dtlb_ready),
    .mmu_lsu_dtlb_fill  (mmu_lsu_dtlb_fill),
    .mmu_tlb_flush      (mmu_tlb_flush),
    .mmu_lsu_ptw_req    (mmu_lsu_ptw_req),
    .lsu_mmu_ptw_ready  (lsu_mmu_ptw_ready),
    .lsu_mmu_ptw_resp   (lsu_mmu_ptw_resp),
    .lsu_biu_ar         (lsu_biu_ar),
    .biu_lsu_ar_ready   (biu_lsu_ar_ready),
    .biu_lsu_r          (biu_lsu_r),
    .lsu_biu_aw         (lsu_biu_aw),
    .biu_lsu_aw_ready   (biu_lsu_aw_ready),
    .lsu_biu_w          (lsu_biu_w),
    .biu_lsu_w_ready    (biu_lsu_w_ready),
    .biu_lsu_b          (biu_lsu_b),
    .runahead_ctrl      (runahead_ctrl),
    .lsu_runahead       (lsu_runahead)
  );

  lod_mmu u_mmu (
    .clk                  (clk),
    .rst_n                (rst_n),
    .csr_cfg              (csr_cfg),
    .fetch_mmu_itlb_req   (fetch_mmu_itlb_req),
    .mmu_fetch_itlb_ready (mmu_fetch_itlb_ready),
    .mmu_fetch_itlb_fill  (mmu_fetch_itlb_fill),
    .lsu_mmu_dtlb_req     (lsu_mmu_dtlb_req),
    .lsu_mmu_dtlb_bare    (lsu_mmu_dtlb_bare),
    .mmu_lsu_dtlb_ready   (mmu_lsu_dtlb_ready),
    .mmu_lsu_dtlb_fill    (mmu_lsu_dtlb_fill),
    .mmu_tlb_flush        (mmu_tlb_flush),
    .mmu_lsu_ptw_req      (mmu_lsu_ptw_req),
    .lsu_mmu_ptw_ready    (lsu_mmu_ptw_ready),
    .lsu_mmu_ptw_resp     (lsu_mmu_ptw_resp),
    .commit_mmu_ctrl      (commit_mmu_ctrl),
    .mmu_commit_done      (mmu_commit_done)
  );

  lod_commit u_commit (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .boot_address          (boot_address),
    .hart_id               (hart_id),
    .time_value            (time_value),
    .m_external_irq        (m_external_irq),
    .s_external_irq        (s_external_irq),
    .m_software_irq        (m_software_irq),
    .csr_cfg               (csr_cfg),
    .issue_commit_w        (issue_commit_w),
    .commit_issue_ctrl     (commit_issue_ctrl),
    .commit_issue_redirect (commit_issue_redirect),
    .commit_issue_shadow_x (commit_issue_shadow_x),
    .commit_issue_shadow_f (commit_issue_shadow_f),
    .issue_commit_regs_x   (issue_commit_regs_x),
    .issue_commit_regs_f   (issue_commit_regs_f),
    .commit_retire         (commit_retire),
    .commit_lsu_ctrl       (commit_lsu_ctrl),
    .lsu_commit_status     (lsu_commit_status),
    .lsu_commit_device_sent_w (lsu_commit_device_sent_w),
    .lsu_issue_status      (lsu_issue_status),
    .commit_mmu_ctrl       (commit_mmu_ctrl),
    .mmu_commit_done       (mmu_commit_done),
    .commit_fetch_ctrl     (commit_fetch_ctrl),
    .commit_fetch_boot_pc  (commit_fetch_boot_pc),
    .fetch_commit_done     (fetch_commit_done),
    .fetch_commit_lookup_error (fetch_commit_lookup_error),
    .bpu_commit_uint       (bpu_commit_uint),
    .commit_bpu_uint_ack   (commit_bpu_uint_ack),
    .biu_commit_bus_error  (biu_commit_bus_error),
    .runahead_ctrl         (runahead_ctrl),
    .commit_runahead       (commit_runahead)
  );

  lod_runahead u_runahead (
    .clk               (clk),
    .rst_n             (rst_n),
    .csr_cfg           (csr_cfg),
    .issue_runahead    (issue_runahead),
    .lsu_runahead      (lsu_runahead),
    .commit_runahead   (commit_runahead),
    .runahead_ctrl     (runahead_ctrl),
    .runahead_bpu_ctrl (runahead_bpu_ctrl)
  );

  lod_biu u_biu (
    .clk                  (clk),
    .rst_n                (rst_n),
    .fetch_biu_ar         (fetch_biu_ar),
    .biu_fetch_ar_ready   (biu_fetch_ar_ready),
    .biu_fetch_r          (biu_fetch_r),
    .lsu_biu_ar           (lsu_biu_ar),
    .biu_lsu_ar_ready     (biu_lsu_ar_ready),
    .biu_lsu_r            (biu_lsu_r),
    .lsu_biu_aw           (lsu_biu_aw),
    .biu_lsu_aw_ready     (biu_lsu_aw_ready),
    .lsu_biu_w            (lsu_biu_w),
    .biu_lsu_w_ready      (biu_lsu_w_ready),
    .biu_lsu_b            (biu_lsu_b),
    .biu_commit_bus_error (biu_commit_bus_error),
    .axi_awvalid          (axi_awvalid),
    .axi_awready          (axi_awready),
    .axi_awid             (axi_awid),
    .axi_awaddr           (axi_awaddr),
    .axi_awlen            (axi_awlen),
    .axi_awsize           (axi_awsize),
    .axi_awburst          (axi_awburst),
    .axi_awlock           (axi_awlock),
    .axi_awcache          (axi_awcache),
    .axi_awprot           (axi_awprot),
    .axi_wvalid           (axi_wvalid),
    .axi_wready           (axi_wready),
    .axi_wdata            (axi_wdata),
    .axi_wstrb            (axi_wstrb),
    .axi_wlast            (axi_wlast),
    .axi_bvalid           (axi_bvalid),
    .axi_bready           (axi_bready),
    .axi_bid              (axi_bid),
    .axi_bresp            (axi_bresp),
    .axi_arvalid          (axi_arvalid),
    .axi_arready          (axi_arready),
    .axi_arid             (axi_arid),
    .axi_araddr           (axi_araddr),
    .axi_arlen            (axi_arlen),
    .axi_arsize           (axi_arsize),
    .axi_arburst          (axi_arburst),
    .axi_arlock           (axi_arlock),
    .axi_arcache          (axi_arcache),
    .axi_arprot           (axi_arprot),
    .axi_rvalid           (axi_rvalid),
    .axi_rready           (axi_rready),
    .axi_rid              (axi_rid),
    .axi_rdata            (axi_rdata),
    .axi_rresp            (axi_rresp),
    .axi_rlast            (axi_rlast)
  );

endmodule
