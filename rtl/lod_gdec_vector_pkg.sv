// Types of the guest decoder's vector front
package lod_gdec_vector_pkg;
  import lod_pkg::*;

  localparam int unsigned VEC_SLOTS = 2;

  // One part as it leaves the vector front. Register numbers are the part's
  // own registers, rs3 being the old destination or the store data.
  typedef struct packed {
    logic                 valid;
    vec_attr_t            attr;
    logic [4:0]           rd;
    reg_type_e            rd_type;
    logic [4:0]           rs1;
    reg_type_e            rs1_type;
    logic [4:0]           rs2;
    reg_type_e            rs2_type;
    logic [4:0]           rs3;
    reg_type_e            rs3_type;
  } vec_part_t;

  // Set-length micro-op of vsetvli, vsetivli (vtype from the instruction) and
  // vsetvl (vtype from rs2)
  typedef struct packed {
    logic                 valid;
    logic                 from_register;
    vtype_t               vtype;
    vavl_e                avl;
  } vec_setvl_t;

  // One bundle of the vector front. memory selects LS0/LS1 for the slots, and
  // V0/V1 otherwise. last marks the bundle that takes the instruction out of
  // the buffer (guest_count = 1).
  typedef struct packed {
    logic                       illegal;
    logic                       memory;
    logic                       last;
    vec_setvl_t                 setvl;
    vec_part_t [VEC_SLOTS-1:0]  slot;
    vec_bundle_t                vec;
  } vec_front_bundle_t;

  // Source registers of a pairwise part for destination d: from 0 or d, to d
  // or the last, one below or above d (vslide1up, vslide1down), every source
  // (vrgather), those an immediate offset reaches, or the one register that
  // holds the immediate's element (vrgather.vi)
  typedef enum logic [2:0] {
    PAIR_NONE,
    PAIR_UP,
    PAIR_DOWN,
    PAIR_UP_ONE,
    PAIR_DOWN_ONE,
    PAIR_ALL,
    PAIR_UP_IMMEDIATE,
    PAIR_DOWN_IMMEDIATE
  } vpair_e;

  // Operand of the crack state: the part's register is base + (part >> shift),
  // plus the field's offset for the data of a segment access
  typedef struct packed {
    logic [4:0]  base;
    logic [1:0]  shift;
    reg_type_e   kind;
  } vec_operand_t;

  // Crack state of one instruction, registered at capture
  typedef struct packed {
    logic                 illegal;
    logic                 memory;
    logic                 store;
    logic                 paired;
    logic                 segment;
    vec_setvl_t           setvl;
    vec_attr_t            attr;
    logic [VPART_W-1:0]   last_part;
    logic [VPART_W-1:0]   start_part;
    logic [2:0]           element_shift;
    logic [2:0]           last_field;
    logic [1:0]           field_shift;
    vpair_e               pairs;
    logic                 pairs_single;
    logic [VPART_W-1:0]   last_source;
    logic [2:0]           first_source;
    logic [3:0]           offset_registers;
    logic                 offset_partial;
    vec_operand_t         rd;
    vec_operand_t         rs1;
    vec_operand_t         rs2;
    vec_operand_t         rs3;
  } vec_crack_t;

endpackage
