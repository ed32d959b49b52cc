// Stand-in for the core package with an 8-entry store buffer, read only by the small store buffer proof
package lod_pkg;
  localparam int unsigned XLEN = 64;
  localparam int unsigned PADDR_W = 40;
  localparam int unsigned NUM_LS = 2;
  localparam int unsigned NUM_STAGES = 9;
  localparam int unsigned REGION_W = 4;
  localparam int unsigned SB_ENTRIES = 8;
  localparam int unsigned SB_INDEX_W = 3;
endpackage
