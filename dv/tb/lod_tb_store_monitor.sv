// Store monitor, bound into lod_lsu: follows every memory micro-op from E1 to
// commit and hands committed stores to the store scoreboard in program order
//
// Records move with the stage control (issue_pipe), as the units' own stage
// registers do. A store is committed when commit_lsu_ctrl.commit names its
// region while it is in W or after it has left W. Stores that pass W during
// runahead, and stores discarded or killed before their commit, never count.
/* verilator lint_off BLKSEQ */ // testbench processes update their own bookkeeping at once
/* verilator lint_off PROCASSINIT */ // testbench variables start from their declared values
/* verilator lint_off UNUSEDSIGNAL */ // models read only the fields they check
module lod_tb_store_monitor
  import lod_pkg::*;
  import lod_tb_store_pkg::*;
(
  input  logic                clk,
  input  logic                rst_n,
  input  csr_cfg_t            csr_cfg,
  input  pipe_ctrl_t          issue_pipe,
  input  ls_req_t [1:0]       issue_lsu_e1,
  input  ls_resp_t [1:0]      lsu_issue_e3,
  input  ls_data_t [1:0]      issue_lsu_e5,
  input  ls_return_t          lsu_issue_return,
  input  commit_lsu_t         commit_lsu_ctrl,
  input  tlb_fill_t           mmu_lsu_dtlb_fill,
  input  runahead_ctrl_t      runahead_ctrl
);

  typedef struct {
    bit                   valid;
    bit                   writes;
    bit                   native_class;
    mem_op_e              op;
    logic [63:0]          va;
    int unsigned          size;
    logic [63:0]          data;
    bit                   data_valid;
    bit                   decided;
    bit                   faulted;
    bit                   pending;
    bit                   returned;
    logic [63:0]          old;
    logic [39:0]          pa;
    bit                   pa_known;
    logic [REGION_W-1:0]  region;
    longint               e3_cycle;
    bit                   base_invalid;
  } record_t;

  record_t     stage [NUM_STAGES][NUM_LS];
  record_t     gated [$];
  logic [PPN_W-1:0] tlb_asid [bit [ASID_W+VPN_W-1:0]];
  logic [PPN_W-1:0] tlb_global [bit [VPN_W-1:0]];
  longint      cycle = 0;

  initial begin
    string name;
    enabled = 1;
    if ($value$plusargs("store_log=%s", name)) begin
      store_log = $fopen(name, "w");
    end
    if ($test$plusargs("store_trace")) begin
      trace = 1;
    end
    for (int s = 0; s < NUM_STAGES; s++) begin
      for (int p = 0; p < NUM_LS; p++) begin
        stage[s][p].valid = 0;
      end
    end
  end

  function automatic record_t empty_record();
    record_t record;
    record.valid = 0;
    record.writes = 0;
    record.native_class = 0;
    record.op = MEM_LOAD;
    record.va = '0;
    record.size = 0;
    record.data = '0;
    record.data_valid = 0;
    record.decided = 0;
    record.faulted = 0;
    record.pending = 0;
    record.returned = 0;
    record.old = '0;
    record.pa = '0;
    record.pa_known = 0;
    record.region = '0;
    record.e3_cycle = 0;
    record.base_invalid = 0;
    return record;
  endfunction

  function automatic logic [63:0] sign_extend(logic [63:0] value, int unsigned size);
    return size == 4 ? {{32{value[31]}}, value[31:0]} : value;
  endfunction

  // Result an atomic writes, from the old value and the register operand
  function automatic logic [63:0] atomic_value(mem_op_e op, int unsigned size, logic [63:0] old,
                                               logic [63:0] operand);
    logic [63:0] a = sign_extend(old, size);
    logic [63:0] b = sign_extend(operand, size);
    logic [63:0] ua = size == 4 ? {32'd0, old[31:0]} : old;
    logic [63:0] ub = size == 4 ? {32'd0, operand[31:0]} : operand;
    case (op)
      MEM_AMOSWAP: return operand;
      MEM_AMOADD:  return old + operand;
      MEM_AMOXOR:  return old ^ operand;
      MEM_AMOAND:  return old & operand;
      MEM_AMOOR:   return old | operand;
      MEM_AMOMIN:  return $signed(a) < $signed(b) ? old : operand;
      MEM_AMOMAX:  return $signed(a) > $signed(b) ? old : operand;
      MEM_AMOMINU: return ua < ub ? old : operand;
      MEM_AMOMAXU: return ua > ub ? old : operand;
      default:     return operand;
    endcase
  endfunction

  function automatic void commit_record(record_t record);
    store_t store;
    store.number = 0;
    store.va = record.va;
    store.pa = record.pa;
    store.pa_known = record.pa_known;
    store.size = record.size;
    store.data = record.data;
    store.atomic = record.op != MEM_STORE;
    if (record.op == MEM_SC) begin
      // A failed SC writes nothing
      if (!record.returned || record.old != '0) begin
        return;
      end
    end else if (record.op != MEM_STORE) begin
      if (!record.returned) begin
        fail($sformatf("cycle %0d: atomic at %h commits without its old value", cycle, record.va));
        return;
      end
      store.data = atomic_value(record.op, record.size, record.old, record.data);
    end
    if (!record.data_valid) begin
      fail($sformatf("cycle %0d: store at %h commits without its data", cycle, record.va));
    end
    commit_store(store);
    if (store.atomic) begin
      atomic_result(store.pa, store.size, store.data);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_STAGES; s++) begin
        for (int p = 0; p < NUM_LS; p++) begin
          stage[s][p] = empty_record();
        end
      end
      gated.delete();
      lod_tb_store_pkg::reset();
    end else begin
      cycle++;

      // Translations the DTLBs receive
      if (mmu_lsu_dtlb_fill.valid && !mmu_lsu_dtlb_fill.page_fault
          && !mmu_lsu_dtlb_fill.access_fault) begin
        if (mmu_lsu_dtlb_fill.entry.global_page) begin
          tlb_global[mmu_lsu_dtlb_fill.vpn] = mmu_lsu_dtlb_fill.entry.ppn;
        end else begin
          tlb_asid[{mmu_lsu_dtlb_fill.entry.asid, mmu_lsu_dtlb_fill.vpn}] = mmu_lsu_dtlb_fill.entry.ppn;
        end
      end

      // Events of this cycle on the records in place
      for (int p = 0; p < NUM_LS; p++) begin
        if (issue_lsu_e1[p].valid) begin
          automatic record_t record = empty_record();
          record.valid = 1;
          record.op = mem_op_e'(issue_lsu_e1[p].uop.op);
          record.writes = record.op != MEM_LOAD && record.op != MEM_LR;
          record.native_class = issue_lsu_e1[p].uop.mem.native_class;
          record.va = issue_lsu_e1[p].base + {{32{issue_lsu_e1[p].uop.imm[31]}}, issue_lsu_e1[p].uop.imm};
          record.size = 1 << int'(issue_lsu_e1[p].uop.mem.size);
          record.base_invalid = issue_lsu_e1[p].base_invalid;
          stage[ST_E1][p] = record;
        end
        if (lsu_issue_e3[p].valid && stage[ST_E3][p].valid && !stage[ST_E3][p].decided) begin
          stage[ST_E3][p].decided = 1;
          stage[ST_E3][p].faulted = lsu_issue_e3[p].fault.valid;
          stage[ST_E3][p].pending = lsu_issue_e3[p].status == LS_PENDING;
          stage[ST_E3][p].e3_cycle = lod_tb_line_pkg::now;

          // Physical address from the DTLB fills; native-class accesses carry
          // physical addresses already
          stage[ST_E3][p].pa = stage[ST_E3][p].va[39:0];
          stage[ST_E3][p].pa_known = 1;
          if (csr_cfg.translate_data && !stage[ST_E3][p].native_class) begin
            automatic logic [VPN_W-1:0] vpn = stage[ST_E3][p].va[VPN_W+11:12];
            if (tlb_asid.exists({csr_cfg.asid, vpn})) begin
              stage[ST_E3][p].pa[39:12] = tlb_asid[{csr_cfg.asid, vpn}];
            end else if (tlb_global.exists(vpn)) begin
              stage[ST_E3][p].pa[39:12] = tlb_global[vpn];
            end else begin
              stage[ST_E3][p].pa_known = 0;
            end
          end
          if (runahead_ctrl.active && stage[ST_E3][p].pa_known && stage[ST_E3][p].op == MEM_LOAD
              && !stage[ST_E3][p].base_invalid
              && lsu_issue_e3[p].status != LS_DONE && !lsu_issue_e3[p].fault.valid) begin
            lod_tb_line_pkg::runahead_load(stage[ST_E3][p].pa);
          end
        end
        if (issue_lsu_e5[p].valid && stage[ST_E5][p].valid) begin
          stage[ST_E5][p].data = issue_lsu_e5[p].data;
          stage[ST_E5][p].data_valid = 1;
        end
      end
      // A fault in LS0 stops the LS1 access of the same bundle
      if (stage[ST_E3][0].faulted) begin
        stage[ST_E3][1].faulted = stage[ST_E3][1].valid;
      end

      // Returns go to the oldest pending access of their pipe
      if (lsu_issue_return.valid) begin
        automatic int p = int'(lsu_issue_return.pipe);
        automatic bit found = 0;
        for (int s = NUM_STAGES - 1; s >= int'(ST_E3) && !found; s--) begin
          if (stage[s][p].valid && stage[s][p].pending && !stage[s][p].returned) begin
            stage[s][p].returned = 1;
            stage[s][p].old = lsu_issue_return.data;
            stage[s][p].faulted |= lsu_issue_return.fault.valid;
            found = 1;
          end
        end
      end

      // Commit: stores that left W first, then the W bundle's own
      if (commit_lsu_ctrl.commit) begin
        automatic record_t remaining [$];
        foreach (gated[i]) begin
          if (gated[i].region == commit_lsu_ctrl.commit_region) begin
            commit_record(gated[i]);
          end else begin
            remaining.push_back(gated[i]);
          end
        end
        gated = remaining;
        for (int p = 0; p < NUM_LS; p++) begin
          if (stage[ST_W][p].valid && stage[ST_W][p].writes && !stage[ST_W][p].faulted
              && issue_pipe.region[ST_W] == commit_lsu_ctrl.commit_region) begin
            commit_record(stage[ST_W][p]);
            stage[ST_W][p].writes = 0;
          end
        end
      end
      if (commit_lsu_ctrl.discard_gated) begin
        if (trace && gated.size() != 0) begin
          $display("stores: cycle %0d discard %0d gated stores", cycle, gated.size());
        end
        gated.delete();
      end

      // Records leave W: gated until their region commits, dropped in runahead
      for (int p = 0; p < NUM_LS; p++) begin
        if (stage[ST_W][p].valid && stage[ST_W][p].op == MEM_LOAD && stage[ST_W][p].pa_known
            && issue_pipe.valid[ST_W] && !issue_pipe.hold[ST_W]
            && (!issue_pipe.kill[ST_W] || stage[ST_W][p].faulted) && !runahead_ctrl.active) begin
          lod_tb_line_pkg::demand_load(stage[ST_W][p].pa, stage[ST_W][p].e3_cycle,
                                       stage[ST_W][p].pending, stage[ST_W][p].faulted);
        end
        if (stage[ST_W][p].valid && !stage[ST_W][p].faulted && stage[ST_W][p].pa_known
            && issue_pipe.valid[ST_W] && !issue_pipe.hold[ST_W] && !issue_pipe.kill[ST_W]
            && !runahead_ctrl.active) begin
          needed_line[stage[ST_W][p].pa[39:6]] = 1;
        end
        if (stage[ST_W][p].valid && stage[ST_W][p].writes && !stage[ST_W][p].faulted
            && issue_pipe.valid[ST_W] && !issue_pipe.hold[ST_W] && !issue_pipe.kill[ST_W]
            && !runahead_ctrl.active && !commit_lsu_ctrl.discard_gated) begin
          stage[ST_W][p].region = issue_pipe.region[ST_W];
          gated.push_back(stage[ST_W][p]);
        end
      end

      // Stage moves, oldest first
      for (int s = NUM_STAGES - 1; s >= int'(ST_E1); s--) begin
        for (int p = 0; p < NUM_LS; p++) begin
          if (!issue_pipe.hold[s]) begin
            if (s > int'(ST_E1) && issue_pipe.valid[s-1] && !issue_pipe.hold[s-1]
                && !issue_pipe.kill[s-1]) begin
              stage[s][p] = stage[s-1][p];
            end else begin
              stage[s][p] = empty_record();
            end
          end else if (issue_pipe.kill[s]) begin
            stage[s][p] = empty_record();
          end
        end
      end
    end
  end

  // Called by the bench at the end of the test
  function automatic void report();
    if (gated.size() != 0) begin
      $display("stores: %0d stores left W and were never committed nor discarded", gated.size());
    end
  endfunction

endmodule

bind lod_lsu lod_tb_store_monitor u_store_monitor (
  .clk               (clk),
  .rst_n             (rst_n),
  .csr_cfg           (csr_cfg),
  .issue_pipe        (issue_pipe),
  .issue_lsu_e1      (issue_lsu_e1),
  .lsu_issue_e3      (lsu_issue_e3),
  .issue_lsu_e5      (issue_lsu_e5),
  .lsu_issue_return  (lsu_issue_return),
  .commit_lsu_ctrl   (commit_lsu_ctrl),
  .mmu_lsu_dtlb_fill (mmu_lsu_dtlb_fill),
  .runahead_ctrl     (runahead_ctrl)
);
