// Translation and address checks of the block in F2
module lod_fetch_check
  import lod_pkg::*;
#(
  parameter int unsigned ITLB_WAYS = 4
) (
  /* verilator lint_off UNUSEDSIGNAL */
  // Translation, privilege and the translation cache range
  input  csr_cfg_t                        csr_cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [XLEN-1:0]                 pc_f2,
  input  logic                            native_f2,
  input  logic                            tlb_hit_f2,
  input  logic [PPN_W-1:0]                tlb_ppn_f2,
  input  logic                            tlb_user_f2,
  input  logic                            tlb_executable_f2,
  input  logic                            tlb_accessed_f2,
  input  logic                            tlb_fault_f2,
  input  logic                            tlb_access_fault_f2,
  input  logic [ITLB_WAYS-1:0]            tlb_way_select_f2,
  input  logic [ITLB_WAYS-1:0][PPN_W-1:0] tlb_way_ppn_f2,
  output logic                            translate_f2,
  output logic [PADDR_W-1:0]              paddr_f2,
  output logic                            need_tlb_f2,
  output logic                            fault_f2,
  output cause_e                          fault_cause_f2
);

  logic canonical_f2;
  logic permission_fault_f2;
  logic device_f2;
  logic code_range_f2;

  assign translate_f2 = csr_cfg.translate_fetch && !native_f2;
  assign canonical_f2 = &pc_f2[XLEN-1:VADDR_W-1] || !(|pc_f2[XLEN-1:VADDR_W-1]);
  assign permission_fault_f2 = !tlb_executable_f2 || !tlb_accessed_f2
                               || ((csr_cfg.priv == PRIV_U) ? !tlb_user_f2 : tlb_user_f2);
  assign paddr_f2 = translate_f2 ? {tlb_ppn_f2, pc_f2[PAGE_OFFSET_W-1:0]} : pc_f2[PADDR_W-1:0];

  // Device and range checks are made for the page of every ITLB way and
  // picked by the way select, so the page mux stays off the fault path. The
  // range rule is the same as in the load/store unit and the walker.
  logic [ITLB_WAYS-1:0] way_device_f2;
  logic [ITLB_WAYS-1:0] way_code_range_f2;

  always_comb begin
    for (int way = 0; way < ITLB_WAYS; way++) begin
      logic [PADDR_W-1:0] way_paddr;
      way_paddr = {tlb_way_ppn_f2[way], pc_f2[PAGE_OFFSET_W-1:0]};
      way_device_f2[way] = way_paddr < MEMORY_BASE;
      way_code_range_f2[way] = tc_overlaps(way_paddr, way_paddr, csr_cfg.tc_base,
                                           csr_cfg.tc_mask);
    end
  end

  assign device_f2 = translate_f2 ? |(tlb_way_select_f2 & way_device_f2)
                                  : pc_f2[PADDR_W-1:0] < MEMORY_BASE;
  assign code_range_f2 = translate_f2 ? |(tlb_way_select_f2 & way_code_range_f2)
                                      : tc_overlaps(pc_f2[PADDR_W-1:0], pc_f2[PADDR_W-1:0],
                                                    csr_cfg.tc_base, csr_cfg.tc_mask);

  // Fault or missing TLB entry
  always_comb begin
    need_tlb_f2 = 1'b0;
    fault_f2 = 1'b0;
    fault_cause_f2 = EXC_INST_ACCESS;
    if (translate_f2) begin
      if (!canonical_f2) begin
        fault_f2 = 1'b1;
        fault_cause_f2 = EXC_INST_PAGE_FAULT;
      end else if (tlb_fault_f2) begin
        fault_f2 = 1'b1;
        fault_cause_f2 = tlb_access_fault_f2 ? EXC_INST_ACCESS : EXC_INST_PAGE_FAULT;
      end else if (!tlb_hit_f2) begin
        need_tlb_f2 = 1'b1;
      end else if (permission_fault_f2) begin
        fault_f2 = 1'b1;
        fault_cause_f2 = EXC_INST_PAGE_FAULT;
      end else if (device_f2 || code_range_f2) begin
        fault_f2 = 1'b1;
      end
    end else if (pc_f2[XLEN-1:PADDR_W] != '0 || device_f2
                 || (native_f2 ? !code_range_f2 : code_range_f2)) begin
      fault_f2 = 1'b1;
    end
  end

endmodule
