// Testbench memory map and helpers shared by the top-level benches
package lod_tb_pkg;

  localparam logic [39:0] TB_DEVICE_BASE = 40'h00_4000_0000;
  localparam int unsigned TB_DEVICE_BYTES = 4096;
  localparam logic [39:0] TB_MEMORY_BASE = 40'h00_8000_0000;

  // Device register offsets
  localparam logic [11:0] DEV_EXIT = 12'h000;
  localparam logic [11:0] DEV_CONSOLE = 12'h008;
  localparam logic [11:0] DEV_MSIP = 12'h010;
  localparam logic [11:0] DEV_MEIP = 12'h018;
  localparam logic [11:0] DEV_SEIP = 12'h020;
  localparam logic [11:0] DEV_COUNTER = 12'h028;
  localparam logic [11:0] DEV_DELAY = 12'h030;
  localparam logic [11:0] DEV_DELAY_MASK = 12'h038;
  localparam logic [11:0] DEV_TIME = 12'h040;
  localparam logic [11:0] DEV_RANDOM_MASK = 12'h048;
  localparam logic [11:0] DEV_CYCLE = 12'h050;
  localparam logic [11:0] DEV_RUNAHEAD_DELAY = 12'h058;
  localparam logic [11:0] DEV_RUNAHEAD_MASK = 12'h060;
  localparam logic [11:0] DEV_RUNAHEAD_LENGTH = 12'h068;
  localparam logic [11:0] DEV_RUNAHEAD_STATUS = 12'h070;
  localparam logic [11:0] DEV_RUNAHEAD_COUNT = 12'h078;
  localparam logic [11:0] DEV_ENTRY_DELAY = 12'h080;
  localparam logic [11:0] DEV_READ_COUNT = 12'h088;
  localparam logic [11:0] DEV_READ_LOG = 12'h090;
  localparam logic [11:0] DEV_ACCESS_LOG = 12'h0c0;
  localparam logic [11:0] DEV_OPEN_REFILLS = 12'h0c8;
  localparam logic [11:0] DEV_SCRATCH = 12'h100;

  // Interrupt line bits in the delay and random masks
  localparam int unsigned LINE_MSI = 0;
  localparam int unsigned LINE_MEI = 1;
  localparam int unsigned LINE_SEI = 2;

  // Set while the commit monitor's measurement window is open
  bit measuring = 0;

  function automatic bit is_device(logic [39:0] address);
    return address >= TB_DEVICE_BASE && address < TB_DEVICE_BASE + 40'(TB_DEVICE_BYTES);
  endfunction

  function automatic bit is_memory(logic [39:0] address);
    return address >= TB_MEMORY_BASE;
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

endpackage
