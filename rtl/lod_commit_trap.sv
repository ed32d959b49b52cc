// Interrupt selection and trap delegation. The interrupt to take, its
// target mode and its vector are chosen from registered CSR state and
// registered again, so W only reads flops when it decides to take one.
// Exceptions pick their target mode and vector combinationally from the cause.
module lod_commit_trap
  import lod_pkg::*;
  import lod_commit_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,
  input  priv_e                 csr_priv,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the global interrupt enables are read here
  input  mstatus_t              csr_mstatus,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                  firmware,
  input  logic [IRQ_W-1:0]      csr_mip,
  input  logic [IRQ_W-1:0]      csr_mie,
  input  logic [IRQ_W-1:0]      csr_mideleg,
  input  logic [XLEN-1:0]       csr_medeleg,
  input  logic [XLEN-1:0]       csr_mtvec,
  input  logic [XLEN-1:0]       csr_stvec,

  // Interrupt to take at the next W decision
  output logic                  irq_take,
  output logic [CAUSE_W-1:0]    irq_cause,
  output logic                  irq_to_supervisor,
  output logic [XLEN-1:0]       irq_vector,

  // WFI resumes on any interrupt enabled in mie, whatever the global enables
  output logic                  wfi_wake,

  // Exception routing
  input  logic [CAUSE_W-1:0]    exc_cause,
  output logic                  exc_to_supervisor,
  output logic [XLEN-1:0]       exc_vector
);

  logic [IRQ_W-1:0]    pending;
  logic                machine_enabled;
  logic                supervisor_enabled;
  logic [IRQ_W-1:0]    machine_irqs;
  logic [IRQ_W-1:0]    supervisor_irqs;
  logic [IRQ_W-1:0]    selected_irqs;
  logic                select_supervisor;
  logic                irq_any;
  logic [CAUSE_W-1:0]  irq_code;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bit 1 of a trap vector is always clear
  logic [XLEN-1:0]     irq_tvec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [XLEN-1:0]     irq_target;

  assign pending = csr_mip & csr_mie;
  assign machine_enabled = (csr_priv != PRIV_M) | csr_mstatus.mie;
  assign supervisor_enabled = (csr_priv == PRIV_U) | ((csr_priv == PRIV_S) & csr_mstatus.sie);
  assign machine_irqs = pending & ~csr_mideleg & {IRQ_W{machine_enabled}};
  assign supervisor_irqs = pending & csr_mideleg & {IRQ_W{supervisor_enabled}};

  // Interrupts for M-mode go first
  assign select_supervisor = (machine_irqs == '0);
  assign selected_irqs = select_supervisor ? supervisor_irqs : machine_irqs;
  assign irq_any = (selected_irqs != '0) & ~firmware;

  // Standard priority, then the bus-error interrupt
  always_comb begin
    if (selected_irqs[IRQ_MEI]) begin
      irq_code = CAUSE_W'(IRQ_MEI);
    end else if (selected_irqs[IRQ_MSI]) begin
      irq_code = CAUSE_W'(IRQ_MSI);
    end else if (selected_irqs[IRQ_MTI]) begin
      irq_code = CAUSE_W'(IRQ_MTI);
    end else if (selected_irqs[IRQ_SEI]) begin
      irq_code = CAUSE_W'(IRQ_SEI);
    end else if (selected_irqs[IRQ_SSI]) begin
      irq_code = CAUSE_W'(IRQ_SSI);
    end else if (selected_irqs[IRQ_STI]) begin
      irq_code = CAUSE_W'(IRQ_STI);
    end else begin
      irq_code = CAUSE_W'(IRQ_BUS_ERROR);
    end
  end

  // Vectored mode adds four times the cause to the base
  assign irq_tvec = select_supervisor ? csr_stvec : csr_mtvec;
  assign irq_target = {irq_tvec[XLEN-1:2], 2'b00}
                    + (irq_tvec[0] ? {{(XLEN-CAUSE_W-2){1'b0}}, irq_code, 2'b00} : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_take <= 1'b0;
      irq_cause <= '0;
      irq_to_supervisor <= 1'b0;
      irq_vector <= '0;
    end else begin
      irq_take <= irq_any;
      irq_cause <= irq_code;
      irq_to_supervisor <= select_supervisor;
      irq_vector <= irq_target;
    end
  end

  assign wfi_wake = (pending != '0);

  // Exceptions go to S-mode when delegated and not raised in M-mode
  assign exc_to_supervisor = (csr_priv != PRIV_M) & csr_medeleg[exc_cause];
  assign exc_vector = exc_to_supervisor ? {csr_stvec[XLEN-1:2], 2'b00} : {csr_mtvec[XLEN-1:2], 2'b00};

endmodule
