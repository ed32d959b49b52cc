// Types of the vector register file, its ports and its result registers
package lod_vpu_regs_pkg;
  import lod_pkg::*;

  // Vector slots in write register order: LS0, LS1, FP0, FP1
  localparam int unsigned NUM_VSLOTS = 4;
  localparam int unsigned SOURCE_WR = NUM_STAGES;

  // Read ports: six pipe operands, two old destinations, two indices, two
  // store data
  localparam int unsigned NUM_VPORTS = 12;
  localparam int unsigned PORT_PIPE = 0;
  localparam int unsigned PORT_LOAD_OLD = 6;
  localparam int unsigned PORT_INDEX = 8;
  localparam int unsigned PORT_STORE = 10;

  // A value with its runahead invalid bit
  typedef struct packed {
    logic   valid;
    logic   invalid;
    vreg_t  data;
  } vpu_value_t;

  // An operand in its read stage; ready is clear while the select names a
  // result that has not arrived
  typedef struct packed {
    logic   ready;
    logic   invalid;
    vreg_t  data;
  } vpu_operand_t;

  // A result that arrives late (missed load, iterative part), for the bundle
  // in the given stage
  typedef struct packed {
    logic                   valid;
    logic [NUM_STAGES-1:0]  stage;
    logic [NUM_VSLOTS-1:0]  vslot;
    logic                   invalid;
    vreg_t                  data;
  } vpu_late_t;

  // A write register entry
  typedef struct packed {
    logic               valid;
    logic [VREG_W-1:0]  vreg;
    logic               invalid;
    vreg_t              data;
  } vpu_write_t;

  function automatic int unsigned core_slot(int unsigned vslot);
    case (vslot)
      0: return int'(SLOT_LS0);
      1: return int'(SLOT_LS1);
      2: return int'(SLOT_FP0);
      default: return int'(SLOT_FP1);
    endcase
  endfunction

  function automatic bit load_slot(int unsigned vslot);
    return vslot < NUM_LS;
  endfunction

  // Read stage of each port
  function automatic stage_e port_read_stage(int unsigned port);
    if (port >= PORT_STORE) begin
      return ST_E5;
    end else if (port >= PORT_INDEX) begin
      return ST_E1;
    end else begin
      return ST_E4;
    end
  endfunction

  // Stage and slot pairs where a result can be ready for a reader in E1 or E4
  // (E4 load parts, then E5 to W and the write register), or in E5 (E5 on)
  function automatic bit source_listed(stage_e read_stage, int unsigned stage, int unsigned vslot);
    if (stage == SOURCE_WR) begin
      return 1'b1;
    end else if (stage >= int'(ST_E5)) begin
      return 1'b1;
    end else begin
      return stage == int'(ST_E4) && read_stage != ST_E5 && load_slot(vslot);
    end
  endfunction

endpackage
