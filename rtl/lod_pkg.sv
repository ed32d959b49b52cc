// Shared widths, encodings and inter-unit structs of the Lodi-DBT core
package lod_pkg;

  // Machine widths
  localparam int unsigned XLEN = 64;
  localparam int unsigned FLEN = 64;
  localparam int unsigned PADDR_W = 40;
  localparam int unsigned VADDR_W = 39;
  localparam int unsigned VPN_W = 27;
  localparam int unsigned PPN_W = 28;
  localparam int unsigned ASID_W = 16;
  localparam int unsigned PAGE_OFFSET_W = 12;

  // Physical memory map: cacheable main memory from MEMORY_BASE up
  localparam logic [PADDR_W-1:0] MEMORY_BASE = 40'h00_8000_0000;

  // Registers
  localparam int unsigned NUM_ARCH_REGS = 32;
  localparam int unsigned NUM_WORK_REGS = 64;
  localparam int unsigned REG_W = 6;

  // Bundles and slots
  localparam int unsigned NUM_SLOTS = 7;
  localparam int unsigned NUM_LS = 2;
  localparam int unsigned NUM_ALU = 2;
  localparam int unsigned NUM_FP = 2;
  localparam int unsigned SLOT_W = 3;

  typedef enum logic [SLOT_W-1:0] {
    SLOT_LS0  = 3'd0,
    SLOT_LS1  = 3'd1,
    SLOT_ALU0 = 3'd2,
    SLOT_ALU1 = 3'd3,
    SLOT_MD   = 3'd4,
    SLOT_FP0  = 3'd5,
    SLOT_FP1  = 3'd6
  } slot_e;

  // Fetch
  localparam int unsigned FETCH_BYTES = 32;
  localparam int unsigned FETCH_BITS = FETCH_BYTES * 8;
  localparam int unsigned FETCH_OFFSET_W = 5;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned MAX_BUNDLE_BYTES = 32;

  // Pipeline stages from issue to write-back
  localparam int unsigned NUM_STAGES = 9;
  typedef enum logic [3:0] {
    ST_IS = 4'd0,
    ST_E1 = 4'd1,
    ST_E2 = 4'd2,
    ST_E3 = 4'd3,
    ST_E4 = 4'd4,
    ST_E5 = 4'd5,
    ST_E6 = 4'd6,
    ST_E7 = 4'd7,
    ST_W  = 4'd8
  } stage_e;

  // Region numbers and memory-side sizes
  localparam int unsigned REGION_W = 4;
  localparam int unsigned SB_ENTRIES = 32;
  localparam int unsigned SB_INDEX_W = 5;
  localparam int unsigned ALIAS_ENTRIES = 16;
  localparam int unsigned ALIAS_INDEX_W = 4;
  localparam int unsigned NUM_MSHRS = 8;
  localparam int unsigned GENERATION_W = 4;

  // Stride prefetcher settings and event counts per cycle
  localparam int unsigned PF_DISTANCE_W = 4;
  localparam int unsigned PF_LIMIT_W = 4;
  localparam int unsigned PF_DROPPED_W = 4;
  localparam int unsigned PF_USED_W = 2;

  // Bus
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_LEN_W = 8;

  // Read IDs per requester
  localparam logic [AXI_ID_W-1:0] AXI_ID_IFETCH0 = 4'd0;
  localparam logic [AXI_ID_W-1:0] AXI_ID_IFETCH1 = 4'd1;
  localparam logic [AXI_ID_W-1:0] AXI_ID_DREFILL0 = 4'd2;
  localparam logic [AXI_ID_W-1:0] AXI_ID_WALK0 = 4'd10;
  localparam logic [AXI_ID_W-1:0] AXI_ID_WALK1 = 4'd11;
  localparam logic [AXI_ID_W-1:0] AXI_ID_TLC = 4'd12;
  localparam logic [AXI_ID_W-1:0] AXI_ID_DEVICE_READ = 4'd13;

  // Write IDs
  localparam logic [AXI_ID_W-1:0] AXI_ID_WRITEBACK = 4'd0;
  localparam logic [AXI_ID_W-1:0] AXI_ID_DEVICE_WRITE = 4'd1;

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // Privilege
  typedef enum logic [1:0] {
    PRIV_U = 2'd0,
    PRIV_S = 2'd1,
    PRIV_M = 2'd3
  } priv_e;

  // Exception causes (mcause codes) and internal rollback causes
  localparam int unsigned CAUSE_W = 6;
  typedef enum logic [CAUSE_W-1:0] {
    EXC_INST_MISALIGNED   = 6'd0,
    EXC_INST_ACCESS       = 6'd1,
    EXC_ILLEGAL_INST      = 6'd2,
    EXC_BREAKPOINT        = 6'd3,
    EXC_LOAD_MISALIGNED   = 6'd4,
    EXC_LOAD_ACCESS       = 6'd5,
    EXC_STORE_MISALIGNED  = 6'd6,
    EXC_STORE_ACCESS      = 6'd7,
    EXC_ECALL_U           = 6'd8,
    EXC_ECALL_S           = 6'd9,
    EXC_ECALL_M           = 6'd11,
    EXC_INST_PAGE_FAULT   = 6'd12,
    EXC_LOAD_PAGE_FAULT   = 6'd13,
    EXC_STORE_PAGE_FAULT  = 6'd15,
    // Internal events, never written to a cause register as such
    EVT_ALIAS_FAULT       = 6'd32,
    EVT_ILLEGAL_BUNDLE    = 6'd33,
    EVT_SB_FULL_GATED     = 6'd34,
    EVT_NO_FORWARD        = 6'd35,
    EVT_DEVICE_NATIVE     = 6'd36,
    EVT_CODE_MODIFIED     = 6'd37,
    EVT_VTYPE_GUARD       = 6'd38,
    EVT_VL_SHORTENED      = 6'd39
  } cause_e;

  // Interrupt codes
  localparam int unsigned IRQ_SSI = 1;
  localparam int unsigned IRQ_MSI = 3;
  localparam int unsigned IRQ_STI = 5;
  localparam int unsigned IRQ_MTI = 7;
  localparam int unsigned IRQ_SEI = 9;
  localparam int unsigned IRQ_MEI = 11;
  localparam int unsigned IRQ_BUS_ERROR = 16;

  typedef struct packed {
    logic             valid;
    cause_e           cause;
    logic [XLEN-1:0]  tval;
  } excp_t;

  // ---------------------------------------------------------------------------
  // Micro-ops
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    RT_NONE = 2'd0,
    RT_INT  = 2'd1,
    RT_FP   = 2'd2,
    RT_VEC  = 2'd3
  } reg_type_e;

  // One-hot execution unit steering
  typedef enum logic [2:0] {
    UNIT_LSU = 3'd0,
    UNIT_ALU = 3'd1,
    UNIT_MD  = 3'd2,
    UNIT_FPU = 3'd3,
    UNIT_SYS = 3'd4,
    UNIT_VPU = 3'd5
  } unit_e;

  localparam int unsigned OP_W = 6;

  // ALU operations (ALU0, ALU1); the W forms set uop.word
  typedef enum logic [OP_W-1:0] {
    ALU_ADD    = 6'd0,
    ALU_SUB    = 6'd1,
    ALU_SLL    = 6'd2,
    ALU_SLT    = 6'd3,
    ALU_SLTU   = 6'd4,
    ALU_XOR    = 6'd5,
    ALU_SRL    = 6'd6,
    ALU_SRA    = 6'd7,
    ALU_OR     = 6'd8,
    ALU_AND    = 6'd9,
    ALU_LUI    = 6'd10,
    ALU_AUIPC  = 6'd11,
    ALU_PASS_A = 6'd12,
    ALU_BEQ    = 6'd16,
    ALU_BNE    = 6'd17,
    ALU_BLT    = 6'd18,
    ALU_BGE    = 6'd19,
    ALU_BLTU   = 6'd20,
    ALU_BGEU   = 6'd21,
    ALU_JAL    = 6'd22,
    ALU_JALR   = 6'd23,
    ALU_EXIT   = 6'd24,
    // Vector set-length and vtype guard; SETVL_REG is the guest vsetvl
    ALU_SETVL     = 6'd25,
    ALU_VGUARD    = 6'd26,
    ALU_SETVL_REG = 6'd27
  } alu_op_e;

  // Multiply and divide (MD)
  typedef enum logic [OP_W-1:0] {
    MD_MUL    = 6'd0,
    MD_MULH   = 6'd1,
    MD_MULHSU = 6'd2,
    MD_MULHU  = 6'd3,
    MD_DIV    = 6'd4,
    MD_DIVU   = 6'd5,
    MD_REM    = 6'd6,
    MD_REMU   = 6'd7
  } md_op_e;

  // Loads, stores and atomics (LS0, LS1)
  typedef enum logic [OP_W-1:0] {
    MEM_LOAD       = 6'd0,
    MEM_STORE      = 6'd1,
    MEM_LR         = 6'd2,
    MEM_SC         = 6'd3,
    MEM_AMOSWAP    = 6'd4,
    MEM_AMOADD     = 6'd5,
    MEM_AMOXOR     = 6'd6,
    MEM_AMOAND     = 6'd7,
    MEM_AMOOR      = 6'd8,
    MEM_AMOMIN     = 6'd9,
    MEM_AMOMAX     = 6'd10,
    MEM_AMOMINU    = 6'd11,
    MEM_AMOMAXU    = 6'd12
  } mem_op_e;

  typedef enum logic [1:0] {
    SIZE_B = 2'd0,
    SIZE_H = 2'd1,
    SIZE_W = 2'd2,
    SIZE_D = 2'd3
  } mem_size_e;

  // FP operations (FP0, FP1)
  typedef enum logic [OP_W-1:0] {
    FP_ADD     = 6'd0,
    FP_SUB     = 6'd1,
    FP_MUL     = 6'd2,
    FP_MADD    = 6'd3,
    FP_MSUB    = 6'd4,
    FP_NMSUB   = 6'd5,
    FP_NMADD   = 6'd6,
    FP_DIV     = 6'd7,
    FP_SQRT    = 6'd8,
    FP_SGNJ    = 6'd9,
    FP_SGNJN   = 6'd10,
    FP_SGNJX   = 6'd11,
    FP_MIN     = 6'd12,
    FP_MAX     = 6'd13,
    FP_CVT_FF  = 6'd14,
    FP_CVT_IF  = 6'd15,  // FP to integer (FCVT.W.S and kin)
    FP_CVT_FI  = 6'd16,  // integer to FP (FCVT.S.W and kin)
    FP_MV_XF   = 6'd17,
    FP_MV_FX   = 6'd18,
    FP_EQ      = 6'd19,
    FP_LT      = 6'd20,
    FP_LE      = 6'd21,
    FP_CLASS   = 6'd22
  } fp_op_e;

  typedef enum logic [1:0] {
    FMT_S = 2'd0,
    FMT_D = 2'd1
  } fp_fmt_e;

  // System and firmware operations, always alone in ALU0 and performed at W
  typedef enum logic [OP_W-1:0] {
    SYS_CSRRW        = 6'd0,
    SYS_CSRRS        = 6'd1,
    SYS_CSRRC        = 6'd2,
    SYS_ECALL        = 6'd3,
    SYS_EBREAK       = 6'd4,
    SYS_MRET         = 6'd5,
    SYS_SRET         = 6'd6,
    SYS_WFI          = 6'd7,
    SYS_FENCE        = 6'd8,
    SYS_FENCE_I      = 6'd9,
    SYS_SFENCE_VMA   = 6'd10,
    SYS_UINT_RETURN  = 6'd16,
    SYS_TLC_INVAL    = 6'd17,
    SYS_TLB_FLUSH    = 6'd18,
    SYS_ICACHE_INVAL = 6'd19,
    SYS_DCACHE_CLEAN = 6'd20
  } sys_op_e;

  localparam int unsigned CSR_ADDR_W = 12;

  // Memory micro-op attributes
  typedef struct packed {
    mem_size_e                 size;
    logic                      is_unsigned;
    logic                      aq;
    logic                      rl;
    logic                      native_class;
    logic                      protect;
    logic [ALIAS_INDEX_W-1:0]  alias_index;
    logic                      check;
    logic [ALIAS_ENTRIES-1:0]  check_mask;
  } mem_attr_t;

  // FP micro-op attributes
  typedef struct packed {
    fp_fmt_e    fmt;
    fp_fmt_e    src_fmt;
    logic [2:0] rm;
    logic       int_unsigned;
    logic       int_long;
  } fp_attr_t;

  // ---------------------------------------------------------------------------
  // Vector extension: widths, vtype and the part fields of a micro-op
  // ---------------------------------------------------------------------------

  localparam int unsigned VLEN = 128;
  localparam int unsigned ELEN = 64;
  localparam int unsigned VLENB = VLEN / 8;
  localparam int unsigned NUM_VREGS = 32;
  localparam int unsigned VREG_W = 5;
  localparam int unsigned VL_W = 8;
  localparam int unsigned VSTART_W = 7;
  localparam int unsigned VPART_W = 3;
  localparam int unsigned NUM_VPIPES = 2;
  localparam int unsigned VPIPE_OPERANDS = 3;

  typedef enum logic [1:0] {
    SEW_8  = 2'd0,
    SEW_16 = 2'd1,
    SEW_32 = 2'd2,
    SEW_64 = 2'd3
  } vsew_e;

  typedef enum logic [2:0] {
    LMUL_1        = 3'd0,
    LMUL_2        = 3'd1,
    LMUL_4        = 3'd2,
    LMUL_8        = 3'd3,
    LMUL_RESERVED = 3'd4,
    LMUL_F8       = 3'd5,
    LMUL_F4       = 3'd6,
    LMUL_F2       = 3'd7
  } vlmul_e;

  // vtype as the CSR holds it: vill is bit 63, the rest bits 7:0
  typedef struct packed {
    logic        vill;
    logic        vma;
    logic        vta;
    logic [2:0]  vsew;
    vlmul_e      vlmul;
  } vtype_t;

  // mop of a vector access
  typedef enum logic [1:0] {
    VMODE_UNIT    = 2'd0,
    VMODE_INDEXED = 2'd1,
    VMODE_STRIDED = 2'd2,
    VMODE_ORDERED = 2'd3
  } vmem_mode_e;

  // Unit-stride kinds, from lumop and sumop
  typedef enum logic [1:0] {
    VUNIT_NORMAL = 2'd0,
    VUNIT_WHOLE  = 2'd1,
    VUNIT_MASK   = 2'd2,
    VUNIT_FIRST  = 2'd3
  } vunit_kind_e;

  // AVL source of a set-length micro-op
  typedef enum logic [1:0] {
    AVL_REGISTER  = 2'd0,
    AVL_IMMEDIATE = 2'd1,
    AVL_VLMAX     = 2'd2,
    AVL_KEEP      = 2'd3
  } vavl_e;

  // Vector fields of a micro-op. The decoders put the registers of the part
  // itself in rd, rs1, rs2 and rs3 (rs3 the old destination or store data).
  typedef struct packed {
    logic [5:0]           funct6;
    logic [2:0]           funct3;
    logic                 vm;
    vmem_mode_e           mode;
    vunit_kind_e          unit_kind;
    logic [2:0]           nf;
    logic [VPART_W-1:0]   part;
    logic [VPART_W-1:0]   source;
    vsew_e                sew;
    vlmul_e               lmul;
    vsew_e                eew;
    logic                 ta;
    logic                 ma;
    logic [VSTART_W-1:0]  vstart;
    vtype_t               vtype;
    vavl_e                avl;
  } vec_attr_t;

  // Vector state carried by a bundle. mid_instruction: every part but the
  // last, so commit holds interrupts after it; defer_commit: a field part of
  // a segment store range, which is not a commit point.
  typedef struct packed {
    vtype_t               vtype_after;
    logic [VSTART_W-1:0]  vstart_next;
    logic                 mid_instruction;
    logic                 range_last;
    logic                 defer_commit;
  } vec_bundle_t;

  // Vector side of an access part's outcome: the element (or segment) of its
  // fault, a segment fault kept for the end of the range, or a
  // fault-only-first shortening of vl to that element
  typedef struct packed {
    logic                 valid;
    logic [VSTART_W-1:0]  element;
    logic                 deferred;
    logic                 shorten;
  } ls_vresp_t;

  // One decoded micro-op, the same for guest and native bundles
  typedef struct packed {
    logic                   valid;
    unit_e                  unit;
    logic [OP_W-1:0]        op;
    logic                   word;
    logic                   use_imm;
    logic                   seq;
    logic [REG_W-1:0]       rs1;
    logic [REG_W-1:0]       rs2;
    logic [REG_W-1:0]       rs3;
    logic [REG_W-1:0]       rd;
    reg_type_e              rs1_type;
    reg_type_e              rs2_type;
    reg_type_e              rs3_type;
    reg_type_e              rd_type;
    logic [31:0]            imm;
    mem_attr_t              mem;
    fp_attr_t               fp;
  } uop_t;

  // Branch prediction carried with a fetch block and its control transfer
  localparam int unsigned BPU_META_W = 64;
  typedef logic [BPU_META_W-1:0] bpu_meta_t;

  typedef enum logic [2:0] {
    CT_NONE   = 3'd0,
    CT_BRANCH = 3'd1,
    CT_JAL    = 3'd2,
    CT_JALR   = 3'd3,
    CT_CALL   = 3'd4,
    CT_RETURN = 3'd5,
    CT_EXIT   = 3'd6,
    // An EXIT through x1 or x5, predicted from the return stack. Only the
    // predictor and its resolution see it, and decoded bundles carry CT_EXIT.
    CT_EXIT_RETURN = 3'd7
  } ctrl_kind_e;

  // exit: the predicted target is a guest address reached by a native EXIT
  typedef struct packed {
    logic             taken;
    logic             exit;
    logic [XLEN-1:0]  target;
    ctrl_kind_e       kind;
    bpu_meta_t        meta;
  } prediction_t;

  // Commit attribute of a native bundle
  typedef struct packed {
    logic              valid;
    logic [REG_W-1:0]  guest_pc_reg;
    logic [7:0]        guest_count;
  } commit_attr_t;

  // A decoded bundle as it enters issue
  typedef struct packed {
    logic                      valid;
    logic                      native;
    logic [XLEN-1:0]           pc;
    logic [XLEN-1:0]           pc_second;
    logic [XLEN-1:0]           pc_next;
    logic [1:0]                guest_count;
    logic                      serialize;
    logic                      has_ctrl;
    prediction_t               pred;
    commit_attr_t              commit;
    excp_t                     fault;
    logic                      fault_seq;
    logic [31:0]               inst_first;
    logic [31:0]               inst_second;
    uop_t [NUM_SLOTS-1:0]      slot;
  } bundle_t;

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    RD_NONE       = 3'd0,
    RD_MISPREDICT = 3'd1,
    RD_TRAP       = 3'd2,
    RD_RETURN     = 3'd3,
    RD_ROLLBACK   = 3'd4,
    RD_SERIAL     = 3'd5,
    RD_DECODE     = 3'd6,
    RD_EXIT       = 3'd7
  } redirect_cause_e;

  typedef struct packed {
    logic             valid;
    redirect_cause_e  cause;
    logic             native;
    logic             no_lookup;
    logic [XLEN-1:0]  pc;
  } redirect_t;

  // One 32-byte fetch block in the fetch queue
  typedef struct packed {
    logic                         valid;
    logic                         native;
    logic [XLEN-1:0]              pc;
    logic [FETCH_OFFSET_W-1:0]    start;
    logic [FETCH_OFFSET_W:0]      finish;
    logic [FETCH_BITS-1:0]        data;
    prediction_t                  pred;
    excp_t                        fault;
  } fetch_block_t;

  // Decoder consumption of the fetch queue head
  typedef struct packed {
    logic                         valid;
    logic [1:0]                   pop;
    logic [FETCH_OFFSET_W-1:0]    start;
  } fetch_consume_t;

  // F1 request, F2 status and decode corrections from fetch to the predictor.
  // dec_correct_pc is the address of the last byte of a stale taken mark.
  typedef struct packed {
    logic             f1_valid;
    logic [XLEN-1:0]  f1_pc;
    logic             f1_native;
    logic             f1_stall;
    logic             f2_accept;
    logic             f2_kill;
    logic             dec_correct_valid;
    logic             dec_correct_native;
    logic [XLEN-1:0]  dec_correct_pc;
  } fetch_bpu_t;

  typedef struct packed {
    logic                       hit;
    logic                       taken;
    logic                       exit;
    logic [FETCH_OFFSET_W:0]    finish;
    logic [XLEN-1:0]            target;
  } nfp_pred_t;

  // probe_match: the taken transfer is an EXIT through x1 or x5 whose target
  // is the return address that fetch looked up in F1 beside the native block
  typedef struct packed {
    logic                       valid;
    logic                       taken;
    logic                       probe_match;
    logic [FETCH_OFFSET_W:0]    finish;
    prediction_t                pred;
  } block_pred_t;

  // Branch resolution from E4 to the predictor
  typedef struct packed {
    logic             valid;
    logic             native;
    logic [XLEN-1:0]  pc;
    logic [XLEN-1:0]  pc_next;
    ctrl_kind_e       kind;
    logic             taken;
    logic [XLEN-1:0]  target;
    logic             mispredict;
    bpu_meta_t        meta;
  } bpu_update_t;

  // ---------------------------------------------------------------------------
  // Translation
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic               valid;
    logic [VPN_W-1:0]   vpn;
    logic [PPN_W-1:0]   ppn;
    logic [ASID_W-1:0]  asid;
    logic               global_page;
    logic               user;
    logic               readable;
    logic               writable;
    logic               executable;
    logic               accessed;
    logic               dirty;
    logic               translated;
    logic               bare;
  } tlb_entry_t;

  typedef struct packed {
    logic               valid;
    logic [VPN_W-1:0]   vpn;
    logic [ASID_W-1:0]  asid;
    logic [GENERATION_W-1:0] generation;
  } tlb_req_t;

  typedef struct packed {
    logic               valid;
    logic [VPN_W-1:0]   vpn;
    tlb_entry_t         entry;
    logic               page_fault;
    logic               access_fault;
  } tlb_fill_t;

  typedef struct packed {
    logic               valid;
    logic               all_addresses;
    logic               all_asids;
    logic [VPN_W-1:0]   vpn;
    logic [ASID_W-1:0]  asid;
  } tlb_flush_t;

  // Page-table and bitmap reads from the walker through the D-cache
  typedef struct packed {
    logic                 valid;
    logic                 walk_id;
    logic                 bitmap;
    logic [PADDR_W-1:0]   paddr;
  } ptw_req_t;

  typedef struct packed {
    logic                 valid;
    logic                 walk_id;
    logic [XLEN-1:0]      data;
    logic                 access_fault;
  } ptw_resp_t;

  // ---------------------------------------------------------------------------
  // Pipeline control from issue
  // ---------------------------------------------------------------------------

  // valid: a bundle occupies the stage; hold: the stage keeps its bundle;
  // kill: the stage's bundle is discarded at the end of the cycle
  typedef struct packed {
    logic [NUM_STAGES-1:0] valid;
    logic [NUM_STAGES-1:0] hold;
    logic [NUM_STAGES-1:0] kill;
    logic [NUM_STAGES-1:0][REGION_W-1:0] region;
  } pipe_ctrl_t;

  // ---------------------------------------------------------------------------
  // Execution units
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic              valid;
    uop_t              uop;
    logic [XLEN-1:0]   base;
    logic              base_invalid;
    logic              native_mode;
  } ls_req_t;

  typedef enum logic [1:0] {
    LS_DONE    = 2'd0,
    LS_PENDING = 2'd1,
    LS_INVALID = 2'd2
  } ls_status_e;

  typedef struct packed {
    logic              valid;
    ls_status_e        status;
    logic [XLEN-1:0]   data;
    excp_t             fault;
  } ls_resp_t;

  typedef struct packed {
    logic              valid;
    logic [XLEN-1:0]   data;
    logic              data_invalid;
  } ls_data_t;

  typedef struct packed {
    logic              valid;
    logic              pipe;
    logic [XLEN-1:0]   data;
    logic              data_invalid;
    excp_t             fault;
  } ls_return_t;

  typedef struct packed {
    logic              e2_stall;
    logic              e3_stall;
    logic              sb_empty;
    logic              sb_committed_empty;
  } lsu_status_t;

  typedef struct packed {
    logic              valid;
    uop_t              uop;
    logic [XLEN-1:0]   a;
    logic [XLEN-1:0]   b;
    logic              a_invalid;
    logic              b_invalid;
    logic [XLEN-1:0]   pc;
    logic [XLEN-1:0]   pc_next;
    logic              native;
    prediction_t       pred;
  } int_req_t;

  typedef struct packed {
    logic              valid;
    logic [XLEN-1:0]   data;
  } int_result_t;

  typedef struct packed {
    logic              valid;
    uop_t              uop;
    logic [FLEN-1:0]   a;
    logic [FLEN-1:0]   b;
    logic [FLEN-1:0]   c;
    logic [2:0]        rm;
  } fp_req_t;

  typedef struct packed {
    logic              valid;
    logic [FLEN-1:0]   data;
    logic [4:0]        flags;
  } fp_result_t;

  // ---------------------------------------------------------------------------
  // Write-back and commit
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic              valid;
    logic              seq;
    reg_type_e         rd_type;
    logic [REG_W-1:0]  rd;
    logic [XLEN-1:0]   data;
    logic              data_invalid;
  } reg_write_t;

  // Vector side of the bundle in W: the bundle's vector state, a SETVL's new vl
  // and vtype, a vtype check (VGUARD, or SETVL keeping vl), the saturation of
  // its fixed-point parts, whether it writes vector state, and the outcome of
  // each access part
  typedef struct packed {
    vec_bundle_t              bundle;
    logic                     vl_write;
    logic [VL_W-1:0]          vl;
    logic                     vtype_write;
    vtype_t                   vtype;
    logic                     vtype_check;
    vtype_t                   vtype_expected;
    logic                     vxsat;
    logic                     vs_dirty;
    ls_vresp_t [NUM_LS-1:0]   access;
  } w_vec_t;

  // The bundle in W as commit sees it
  typedef struct packed {
    logic                           valid;
    logic                           complete;
    logic                           native;
    logic [REGION_W-1:0]            region;
    logic [XLEN-1:0]                pc;
    logic [XLEN-1:0]                pc_second;
    logic [XLEN-1:0]                pc_next;
    logic [1:0]                     guest_count;
    commit_attr_t                   commit;
    logic [XLEN-1:0]                commit_guest_pc;
    excp_t                          fault;
    logic                           fault_seq;
    logic [31:0]                    fault_inst;
    logic                           has_store;
    logic                           has_ctrl;
    logic [XLEN-1:0]                ctrl_target;
    logic                           ctrl_taken;
    logic                           sys_valid;
    sys_op_e                        sys_op;
    logic [CSR_ADDR_W-1:0]          csr_addr;
    logic                           csr_write;
    logic                           csr_read;
    logic [XLEN-1:0]                sys_a;
    logic [XLEN-1:0]                sys_b;
    logic [4:0]                     fflags;
    logic                           fp_dirty;
    reg_write_t [NUM_SLOTS-1:0]     writes;
    logic                           ctrl_exit;
    logic                           sys_rs1_zero;
  } w_bundle_t;

  typedef struct packed {
    logic                           w_hold;
    logic [NUM_SLOTS-1:0]           write_mask;
    logic                           csr_rd_valid;
    logic [XLEN-1:0]                csr_rdata;
    logic                           flush;
    logic                           restore;
    logic                           region_reset;
  } commit_ctrl_t;

  // What retired at W, for the predictor, runahead and the testbench monitor
  typedef struct packed {
    logic                           valid;
    logic                           native;
    logic [XLEN-1:0]                pc;
    logic [1:0]                     guest_count;
    logic [7:0]                     native_count;
    logic                           commit_point;
    logic [NUM_SLOTS-1:0]           write_mask;
    logic                           trap;
    logic                           is_interrupt;
    logic [CAUSE_W-1:0]             cause;
    logic [XLEN-1:0]                tval;
    logic                           rollback;
    priv_e                          priv;
    logic                           uint_entry;
    logic                           firmware;
  } retire_t;

  // Commit requests to the memory side
  typedef struct packed {
    logic                  commit;
    logic [REGION_W-1:0]   commit_region;
    logic                  discard_gated;
    logic                  drain;
    logic                  clean_all;
    logic                  clean_line;
    logic                  clear_runahead;
    logic                  clear_alias;
    logic                  prefetch_clear;
    logic [XLEN-1:0]       address;
  } commit_lsu_t;

  // store_bus_error: a committed store was lost to an error on its
  // write-allocate refill; reported like a writeback error. The prefetch
  // fields count the prefetcher's events of the previous cycle.
  typedef struct packed {
    logic                  drain_done;
    logic                  clean_done;
    logic                  store_bus_error;
    logic                  prefetch_issued;
    logic [PF_DROPPED_W-1:0] prefetch_dropped;
    logic [PF_USED_W-1:0]  prefetch_used;
  } lsu_commit_t;

  typedef struct packed {
    logic                  sfence;
    logic                  flush_all;
    tlb_flush_t            flush;
  } commit_mmu_t;

  // Translation lookup cache entry; guest address bits 39:1, native bits 39:4
  localparam int unsigned TLC_SETS = 256;
  localparam int unsigned TLC_WAYS = 4;
  localparam int unsigned TLC_SET_W = 8;
  localparam int unsigned TLC_GUEST_W = 39;
  localparam int unsigned TLC_NATIVE_W = 36;
  localparam int unsigned TLC_REFILL_SLOTS = 8;

  typedef struct packed {
    logic [TLC_GUEST_W-1:0]   guest;
    priv_e                    priv;
    logic                     negative;
    logic [TLC_NATIVE_W-1:0]  native;
    logic [PPN_W-1:0]         guest_ppn;
  } tlc_entry_t;

  // Hash fold of a guest address, shared by the TLC index and the bucket address
  // (guest is address bits 39:1)
  function automatic logic [15:0] tlc_fold(input logic [TLC_GUEST_W-1:0] guest);
    return guest[15:0] ^ guest[31:16] ^ {9'b0, guest[38:32]};
  endfunction

  // Translation cache range [base, base | ~mask] against the bytes first to
  // last of an access; a zero mask disables the range
  function automatic logic tc_overlaps(
    input logic [PADDR_W-1:0] first, input logic [PADDR_W-1:0] last, input logic [PADDR_W-1:0] base,
    input logic [PADDR_W-1:0] mask);
    return |mask && last >= base && first <= (base | ~mask);
  endfunction

  typedef struct packed {
    logic                  icache_invalidate_all;
    logic                  icache_invalidate_line;
    logic                  tlc_invalidate_all;
    logic                  tlc_invalidate_line;
    logic [XLEN-1:0]       address;
  } commit_fetch_t;

  // Micro-interrupt requests from the profiling hardware
  typedef enum logic [1:0] {
    UINT_NONE      = 2'd0,
    UINT_HOT       = 2'd1,
    UINT_FLIP      = 2'd2,
    UINT_CODE_MOD  = 2'd3
  } uint_cause_e;

  // Cause code of a software micro-interrupt (dbtswuint) in fwuintcause
  localparam int unsigned UINT_CAUSE_SOFTWARE = 4;

  typedef struct packed {
    logic             valid;
    uint_cause_e      cause;
    logic [XLEN-1:0]  address;
  } uint_req_t;

  // ---------------------------------------------------------------------------
  // Runahead
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic              w_miss_wait;
    logic              oldest_miss_wait;
    stage_e            oldest_stage;
    logic              trigger_returned;
  } lsu_runahead_t;

  typedef struct packed {
    logic              active;
    logic              enter;
    logic              exit;
  } runahead_ctrl_t;

  typedef struct packed {
    logic              save;
    logic              restore;
  } runahead_bpu_t;

  typedef struct packed {
    logic              held_waiting_load;
    logic              held_native;
    stage_e            held_stage;
  } issue_runahead_t;

  typedef struct packed {
    logic              interrupt_pending;
    logic              commit_point;
    logic              firmware;
    logic              native_checkpoint;
  } commit_runahead_t;

  // ---------------------------------------------------------------------------
  // CSR configuration broadcast from commit
  // ---------------------------------------------------------------------------

  typedef struct packed {
    priv_e                  priv;
    priv_e                  data_priv;
    logic                   sum;
    logic                   mxr;
    logic                   translate_fetch;
    logic                   translate_data;
    logic [ASID_W-1:0]      asid;
    logic [PPN_W+15:0]      root_ppn;
    logic [2:0]             frm;
    logic                   fs_off;
    logic                   native_mode;
    logic                   firmware;
    logic                   guest_enable;
    logic                   native_enable;
    logic                   runahead_enable;
    logic                   profile_enable;
    logic                   lookup_enable;
    logic [15:0]            hot_threshold;
    logic [15:0]            flip_interval;
    logic [15:0]            miss_timer;
    logic [PADDR_W-1:0]     tc_base;
    logic [PADDR_W-1:0]     tc_mask;
    logic [PADDR_W-1:0]     hash_base;
    logic [4:0]             hash_size_log2;
    logic [PADDR_W-1:0]     bitmap_base;
    logic                   prefetch_enable;
    logic [PF_DISTANCE_W-1:0] prefetch_distance;
    logic [PF_LIMIT_W-1:0]  prefetch_limit;
    logic [GENERATION_W-1:0] generation;
    logic                   tvm;
    logic                   tw;
    logic                   tsr;
  } csr_cfg_t;

  // ---------------------------------------------------------------------------
  // Vector unit ports
  // ---------------------------------------------------------------------------

  typedef logic [VLEN-1:0] vreg_t;
  typedef vreg_t [NUM_VREGS-1:0] vreg_file_t;

  // Producer of a vector operand, one-hot in stage (IS to W, then the write
  // register) and in slot; zero for a read of the file
  typedef struct packed {
    logic [NUM_STAGES:0]   stage;
    logic [NUM_SLOTS-1:0]  slot;
  } vpu_select_t;

  typedef struct packed {
    logic               valid;
    logic [VREG_W-1:0]  vreg;
  } vpu_port_t;

  // E3 ports: vs1, vs2 and old vd of each pipe, old vd of each load part
  typedef struct packed {
    vpu_port_t [NUM_VPIPES-1:0][VPIPE_OPERANDS-1:0] pipe;
    vpu_port_t [NUM_LS-1:0]                         load_old;
  } vpu_read_e3_t;

  // IS ports (index registers) and E4 ports (store data) of LS0 and LS1
  typedef struct packed {vpu_port_t [NUM_LS-1:0] ls;} vpu_read_ls_t;

  // An arithmetic part in E4 of V0 or V1
  typedef struct packed {
    logic                                     valid;
    uop_t                                     uop;
    logic [XLEN-1:0]                          scalar;
    logic                                     scalar_invalid;
    logic [VL_W-1:0]                          vl;
    vpu_select_t [VPIPE_OPERANDS-1:0]         select;
    vpu_select_t                              mask_select;
    vpu_select_t                              carry_select;
  } vpu_req_t;

  // A load part whose row is merged with its old destination in E4
  typedef struct packed {
    logic          valid;
    uop_t          uop;
    vpu_select_t   old_select;
  } vpu_ls_req_t;

  // Index register and mask of an access part in E1
  typedef struct packed {
    logic          valid;
    vreg_t         index;
    logic          index_invalid;
    vreg_t         mask;
  } vpu_lsu_e1_t;

  // Store data of an access part in E5
  typedef struct packed {
    logic          valid;
    vreg_t         data;
    logic          data_invalid;
  } vpu_lsu_e5_t;

  // Bytes of a pass, already in register byte order, and the bytes it writes
  typedef struct packed {
    logic                 valid;
    logic                 pipe;
    vreg_t                data;
    logic [VLENB-1:0]     byte_write;
    logic                 data_invalid;
  } lsu_vpu_data_t;

  // Scalar result and flags of an arithmetic part in E7
  typedef struct packed {
    logic              valid;
    logic [XLEN-1:0]   scalar;
    logic [4:0]        flags;
    logic              vxsat;
  } vpu_result_t;

  // Divide, square root and FP reduction steps on V0
  typedef struct packed {
    logic              busy;
    logic              done;
    logic [4:0]        flags;
  } vpu_iterate_t;

  // copy: take the shadow copy (one cycle after a commit point's W)
  typedef struct packed {logic copy;} commit_vpu_t;

  // A store bundle that traps, or a segment store range that faulted, commits
  // only its entries below the limit (an element, or a segment number)
  typedef struct packed {
    logic                 limit_valid;
    logic [VSTART_W-1:0]  limit;
  } commit_lsu_vec_t;

  // Vector CSR state broadcast from commit
  typedef struct packed {
    logic                 vs_off;
    vtype_t               vtype;
    logic [VL_W-1:0]      vl;
    logic [VSTART_W-1:0]  vstart;
    logic [1:0]           vxrm;
  } csr_vec_cfg_t;

  // ---------------------------------------------------------------------------
  // AXI4 channels between the units and the bus interface
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                    valid;
    logic [AXI_ID_W-1:0]     id;
    logic [PADDR_W-1:0]      addr;
    logic [AXI_LEN_W-1:0]    len;
    logic [2:0]              size;
  } axi_ar_t;

  typedef axi_ar_t axi_aw_t;

  typedef struct packed {
    logic                    valid;
    logic [AXI_DATA_W-1:0]   data;
    logic [AXI_STRB_W-1:0]   strb;
    logic                    last;
  } axi_w_t;

  typedef struct packed {
    logic                    valid;
    logic [AXI_ID_W-1:0]     id;
    logic [AXI_DATA_W-1:0]   data;
    logic [1:0]              resp;
    logic                    last;
  } axi_r_t;

  typedef struct packed {
    logic                    valid;
    logic [AXI_ID_W-1:0]     id;
    logic [1:0]              resp;
  } axi_b_t;

  // ---------------------------------------------------------------------------
  // DBT CSRs (custom machine read/write space)
  // ---------------------------------------------------------------------------

  localparam logic [CSR_ADDR_W-1:0] CSR_DBT_CTRL = 12'h7C0;
  localparam logic [CSR_ADDR_W-1:0] CSR_DBT_HOT = 12'h7C1;
  localparam logic [CSR_ADDR_W-1:0] CSR_DBT_FLIP = 12'h7C2;
  localparam logic [CSR_ADDR_W-1:0] CSR_DBT_MISS_TIMER = 12'h7C3;
  localparam logic [CSR_ADDR_W-1:0] CSR_DBT_TC_BASE = 12'h7C4;
  localparam logic [CSR_ADDR_W-1:0] CSR_DBT_TC_MASK = 12'h7C5;
  localparam logic [CSR_ADDR_W-1:0] CSR_DBT_HASH_BASE = 12'h7C6;
  localparam logic [CSR_ADDR_W-1:0] CSR_DBT_HASH_SIZE = 12'h7C7;
  localparam logic [CSR_ADDR_W-1:0] CSR_DBT_BITMAP = 12'h7C8;
  localparam logic [CSR_ADDR_W-1:0] CSR_DBT_UINT_VEC = 12'h7C9;
  localparam logic [CSR_ADDR_W-1:0] CSR_DBT_FW_VEC = 12'h7CA;
  localparam logic [CSR_ADDR_W-1:0] CSR_DBT_STATUS = 12'h7CB;
  localparam logic [CSR_ADDR_W-1:0] CSR_DBT_SWUINT = 12'h7CC;
  localparam logic [CSR_ADDR_W-1:0] CSR_DBT_PREFETCH = 12'h7CD;
  localparam logic [CSR_ADDR_W-1:0] CSR_DBT_PF_ISSUED = 12'h7CE;
  localparam logic [CSR_ADDR_W-1:0] CSR_DBT_PF_DROPPED = 12'h7CF;
  localparam logic [CSR_ADDR_W-1:0] CSR_MTIMECMP = 12'h7D0;
  localparam logic [CSR_ADDR_W-1:0] CSR_DBT_PF_USED = 12'h7D1;
  localparam logic [CSR_ADDR_W-1:0] CSR_FW_RESUME_PC = 12'h7E0;
  localparam logic [CSR_ADDR_W-1:0] CSR_FW_RESUME_MODE = 12'h7E1;
  localparam logic [CSR_ADDR_W-1:0] CSR_FW_UINT_CAUSE = 12'h7E2;
  localparam logic [CSR_ADDR_W-1:0] CSR_FW_UINT_ADDR = 12'h7E3;
  localparam logic [CSR_ADDR_W-1:0] CSR_FW_EXC_CAUSE = 12'h7E4;
  localparam logic [CSR_ADDR_W-1:0] CSR_FW_EXC_PC = 12'h7E5;
  localparam logic [CSR_ADDR_W-1:0] CSR_FW_EXC_TVAL = 12'h7E6;
  localparam logic [CSR_ADDR_W-1:0] CSR_FW_EXC_PRIV = 12'h7E7;
  localparam logic [CSR_ADDR_W-1:0] CSR_FW_CKPT_PC = 12'h7E8;
  localparam logic [CSR_ADDR_W-1:0] CSR_FW_CKPT_NATIVE = 12'h7E9;

  // Vector CSRs
  localparam logic [CSR_ADDR_W-1:0] CSR_VSTART = 12'h008;
  localparam logic [CSR_ADDR_W-1:0] CSR_VXSAT = 12'h009;
  localparam logic [CSR_ADDR_W-1:0] CSR_VXRM = 12'h00A;
  localparam logic [CSR_ADDR_W-1:0] CSR_VCSR = 12'h00F;
  localparam logic [CSR_ADDR_W-1:0] CSR_VL = 12'hC20;
  localparam logic [CSR_ADDR_W-1:0] CSR_VTYPE = 12'hC21;
  localparam logic [CSR_ADDR_W-1:0] CSR_VLENB = 12'hC22;

  // Fields of the DBT control register
  localparam int unsigned DBT_CTRL_GUEST = 0;
  localparam int unsigned DBT_CTRL_NATIVE = 1;
  localparam int unsigned DBT_CTRL_RUNAHEAD = 2;
  localparam int unsigned DBT_CTRL_PROFILE = 3;
  localparam int unsigned DBT_CTRL_LOOKUP = 4;
  localparam int unsigned DBT_CTRL_LOCK = 63;

  // Fields of the prefetcher control register
  localparam int unsigned DBT_PREFETCH_ENABLE = 0;
  localparam int unsigned DBT_PREFETCH_DISTANCE = 4;
  localparam int unsigned DBT_PREFETCH_LIMIT = 8;
  localparam int unsigned DBT_PF_COUNT_W = 32;

endpackage
