// Types shared by the load/store unit's own blocks
package lod_lsu_pkg;
  import lod_pkg::*;

  localparam int unsigned LSU_WAYS = 4;
  localparam int unsigned LSU_SET_W = 8;
  localparam int unsigned LSU_TAG_W = PPN_W;
  localparam int unsigned LSU_ROW_W = 128;
  localparam int unsigned LSU_DWORD_W = PADDR_W - 3;
  localparam int unsigned LSU_LINE_W = PADDR_W - LINE_OFFSET_W;
  localparam int unsigned LSU_MSHR_ENTRIES = NUM_MSHRS + 2;
  localparam int unsigned LSU_MSHR_INDEX_W = $clog2(LSU_MSHR_ENTRIES);
  localparam int unsigned LSU_VINDEX_W = 11;

  // What a load that did not finish in E3 waits for
  typedef enum logic [2:0] {
    PEND_NONE,
    PEND_DATA,       // its forward source has no data yet
    PEND_DRAIN,      // overlapping older stores must drain first
    PEND_LOOKUP,     // lookup again through the fill engine
    PEND_REFILL,     // an MSHR brings the line
    PEND_DEVICE,     // device read, oldest bundle from E4
    PEND_ATOMIC,     // atomic or LR/SC at W
    PEND_READY
  } pend_kind_e;

  typedef struct packed {
    pend_kind_e                    kind;
    logic                          atomic;
    mem_op_e                       op;
    logic [SB_INDEX_W-1:0]         sb_index;
    logic [SB_ENTRIES-1:0]         wait_mask;
    logic [LSU_MSHR_INDEX_W-1:0]   mshr;
    logic [PADDR_W-1:0]            paddr;
    logic [XLEN-1:0]               vaddr;
    logic [LSU_SET_W-1:0]          set;
    mem_size_e                     size;
    logic                          is_unsigned;
    logic                          nan_box;
    logic                          device;
    logic                          native;
    logic [XLEN-1:0]               data;
    logic                          data_invalid;
    excp_t                         fault;
  } pend_t;

  // A protected load on its way to the alias table
  typedef struct packed {
    logic                          protect;
    logic [ALIAS_INDEX_W-1:0]      index;
    logic [LSU_DWORD_W-1:0]        dword;
    logic [7:0]                    mask;
  } alias_load_t;

  // Access of one pipe in one of the stages E3 to W
  typedef struct packed {
    logic                          valid;
    pend_t                         pend;
    logic                          sb_valid;
    logic [SB_INDEX_W-1:0]         sb_index;
    logic [2:0]                    offset;
    logic [LSU_DWORD_W-1:0]        dword;
    logic [7:0]                    mask;
    logic                          runahead_store;
    alias_load_t                   alias_load;
  } pend_record_t;

  // Stages between E3 and the alias table write at W
  localparam int unsigned LSU_FLIGHT_STAGES = int'(ST_W) - int'(ST_E3);

  // Stride prefetcher: table entry fields, queue places, per-cycle events
  localparam int unsigned PF_ENTRIES = 32;
  localparam int unsigned PF_INDEX_W = 5;
  localparam int unsigned PF_TAG_W = 13;
  localparam int unsigned PF_LAST_W = 16;
  localparam int unsigned PF_STRIDE_W = 13;
  localparam int unsigned PF_COUNT_W = 2;
  localparam int unsigned PF_PLACES = 4;

  // Name of a load: entry index and tag
  typedef struct packed {
    logic [PF_INDEX_W-1:0]         index;
    logic [PF_TAG_W-1:0]           tag;
  } pf_name_t;

  // What a pipe tells the prefetcher in its first E3 decision cycle
  typedef struct packed {
    logic                          train;
    logic                          predict;
    pf_name_t                      name;
    logic [PF_LAST_W-1:0]          vaddr;
    logic [PPN_W-1:0]              page;
  } pf_event_t;

  // A request for one line and the set it is placed in
  typedef struct packed {
    logic                          valid;
    logic [LSU_LINE_W-1:0]         line;
    logic [LSU_SET_W-1:0]          set;
  } pf_request_t;

  // A request in T2, before its page offset is formed
  typedef struct packed {
    logic                          valid;
    logic [PPN_W-1:0]              page;
    logic [1:0]                    high;
    logic [PAGE_OFFSET_W-1:0]      base;
    logic [PF_STRIDE_W-1:0]        stride;
    logic [PF_DISTANCE_W-1:0]      multiplier;
  } pf_t2_t;

  // Guest loads are named by their own PC, native loads by bundle address and pipe
  function automatic pf_name_t pf_name(logic [16:1] pc, logic native, logic pipe);
    pf_name_t name;
    name.index = pc[5:1] ^ pc[10:6] ^ {4'b0, pipe};
    name.tag = {native, pipe, pc[16:6]};
    return name;
  endfunction

  // Byte mask of an aligned access within its doubleword
  function automatic logic [7:0] access_mask(mem_size_e size, logic [2:0] offset);
    logic [7:0] base;
    case (size)
      SIZE_B: base = 8'h01;
      SIZE_H: base = 8'h03;
      SIZE_W: base = 8'h0f;
      default: base = 8'hff;
    endcase
    return base << offset;
  endfunction

  function automatic logic [2:0] first_byte(logic [7:0] mask);
    first_byte = '0;
    for (int b = 7; b >= 0; b--) begin
      if (mask[b]) begin
        first_byte = 3'(b);
      end
    end
  endfunction

endpackage
