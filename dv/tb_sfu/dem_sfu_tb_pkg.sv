// Stateful stage testbench types, reference model and scoreboard
package dem_sfu_tb_pkg;

  // Sizes, from the interface specification's Sizes table. The narrow
  // timestamp size shares the layout size's tables, so DEM_SFU_TS_NARROW
  // picks it whether or not DEM_SIZE_LAYOUT is also defined.
`ifdef DEM_SIZE_FORMAL
  localparam int SFU_CTR_INDEX_BITS = 2;
  localparam int SFU_MTR_INDEX_BITS = 2;
  localparam int SFU_PKT_BITS = 6;
  localparam int SFU_BYTE_BITS = 8;
  localparam int SFU_LENGTH_BITS = 3;
  localparam int SFU_TS_BITS = 8;
  localparam int SFU_FRAC_BITS = 2;
  localparam int SFU_RATE_BITS = 4;
  localparam int SFU_BURST_BITS = 4;
  localparam int SFU_TOKEN_BITS = 7;
  localparam int SFU_REFRESH_EXP = 3;
`elsif DEM_SFU_TS_NARROW
  localparam int SFU_CTR_INDEX_BITS = 10;
  localparam int SFU_MTR_INDEX_BITS = 10;
  localparam int SFU_PKT_BITS = 64;
  localparam int SFU_BYTE_BITS = 64;
  localparam int SFU_LENGTH_BITS = 14;
  localparam int SFU_TS_BITS = 16;
  localparam int SFU_FRAC_BITS = 22;
  localparam int SFU_RATE_BITS = 29;
  localparam int SFU_BURST_BITS = 24;
  localparam int SFU_TOKEN_BITS = 47;
  localparam int SFU_REFRESH_EXP = 3;
`elsif DEM_SIZE_LAYOUT
  localparam int SFU_CTR_INDEX_BITS = 10;
  localparam int SFU_MTR_INDEX_BITS = 10;
  localparam int SFU_PKT_BITS = 64;
  localparam int SFU_BYTE_BITS = 64;
  localparam int SFU_LENGTH_BITS = 14;
  localparam int SFU_TS_BITS = 32;
  localparam int SFU_FRAC_BITS = 22;
  localparam int SFU_RATE_BITS = 29;
  localparam int SFU_BURST_BITS = 24;
  localparam int SFU_TOKEN_BITS = 47;
  localparam int SFU_REFRESH_EXP = 19;
`else
  localparam int SFU_CTR_INDEX_BITS = 15;
  localparam int SFU_MTR_INDEX_BITS = 15;
  localparam int SFU_PKT_BITS = 64;
  localparam int SFU_BYTE_BITS = 64;
  localparam int SFU_LENGTH_BITS = 14;
  localparam int SFU_TS_BITS = 32;
  localparam int SFU_FRAC_BITS = 22;
  localparam int SFU_RATE_BITS = 29;
  localparam int SFU_BURST_BITS = 24;
  localparam int SFU_TOKEN_BITS = 47;
  localparam int SFU_REFRESH_EXP = 14;
`endif

  // Derived sizes
  localparam int SFU_COUNTERS = 1 << SFU_CTR_INDEX_BITS;
  localparam int SFU_METERS = 1 << SFU_MTR_INDEX_BITS;
  localparam int SFU_INIT_LENGTH = SFU_COUNTERS > SFU_METERS ? SFU_COUNTERS : SFU_METERS;
  localparam int SFU_REFRESH_PERIOD = 1 << SFU_REFRESH_EXP;
  localparam bit [31:0] SFU_BURST_MAX = 32'd1 << SFU_BURST_BITS;
  localparam bit [31:0] SFU_RATE_LIMIT = 32'd1 << SFU_RATE_BITS;

  // Fixed at every size
  localparam int SFU_LATENCY = 8;
  localparam int SFU_CMD_DEPTH = 8;
  localparam int SFU_CPL_DEPTH = 8;

  // Opcodes
  localparam bit [3:0] SFU_OP_CTR_READ = 4'd1;
  localparam bit [3:0] SFU_OP_CTR_WRITE = 4'd2;
  localparam bit [3:0] SFU_OP_MTR_SET = 4'd3;
  localparam bit [3:0] SFU_OP_MTR_READ = 4'd4;

  // Status codes
  localparam bit [3:0] SFU_STATUS_OK = 4'd0;
  localparam bit [3:0] SFU_STATUS_BADCMD = 4'd9;
  localparam bit [3:0] SFU_STATUS_BADARG = 4'd10;

  // Colors
  localparam bit [1:0] SFU_GREEN = 2'd0;
  localparam bit [1:0] SFU_YELLOW = 2'd1;
  localparam bit [1:0] SFU_RED = 2'd2;

  // Register offsets
  localparam bit [11:0] SFU_REG_ID = 12'h000;
  localparam bit [11:0] SFU_REG_BUILD = 12'h004;
  localparam bit [11:0] SFU_REG_GEOMETRY = 12'h008;
  localparam bit [11:0] SFU_REG_STATUS = 12'h010;
  localparam bit [11:0] SFU_REG_LEVELS = 12'h014;
  localparam bit [11:0] SFU_REG_IRQ_STATUS = 12'h018;
  localparam bit [11:0] SFU_REG_IRQ_ENABLE = 12'h01C;
  localparam bit [11:0] SFU_REG_CNT_REFUSED = 12'h020;
  localparam bit [11:0] SFU_REG_CNT_REFRESH_DROP = 12'h024;
  localparam bit [11:0] SFU_REG_CNT_GREEN_LO = 12'h040;
  localparam bit [11:0] SFU_REG_CNT_GREEN_HI = 12'h044;
  localparam bit [11:0] SFU_REG_CNT_YELLOW_LO = 12'h048;
  localparam bit [11:0] SFU_REG_CNT_YELLOW_HI = 12'h04C;
  localparam bit [11:0] SFU_REG_CNT_RED_LO = 12'h050;
  localparam bit [11:0] SFU_REG_CNT_RED_HI = 12'h054;
  localparam bit [11:0] SFU_REG_CNT_INIT_LO = 12'h058;
  localparam bit [11:0] SFU_REG_CNT_INIT_HI = 12'h05C;
  localparam bit [11:0] SFU_REG_DESC_OP = 12'h100;
  localparam bit [11:0] SFU_REG_DESC_INDEX = 12'h104;
  localparam bit [11:0] SFU_REG_DESC_PKTS_LO = 12'h108;
  localparam bit [11:0] SFU_REG_DESC_PKTS_HI = 12'h10C;
  localparam bit [11:0] SFU_REG_DESC_BYTES_LO = 12'h110;
  localparam bit [11:0] SFU_REG_DESC_BYTES_HI = 12'h114;
  localparam bit [11:0] SFU_REG_DESC_CIR = 12'h118;
  localparam bit [11:0] SFU_REG_DESC_PIR = 12'h11C;
  localparam bit [11:0] SFU_REG_DESC_CBS = 12'h120;
  localparam bit [11:0] SFU_REG_DESC_PBS = 12'h124;
  localparam bit [11:0] SFU_REG_DOORBELL = 12'h180;
  localparam bit [11:0] SFU_REG_CPL_INFO = 12'h200;
  localparam bit [11:0] SFU_REG_CPL_STAMP = 12'h204;
  localparam bit [11:0] SFU_REG_CPL_PKTS_LO = 12'h208;
  localparam bit [11:0] SFU_REG_CPL_PKTS_HI = 12'h20C;
  localparam bit [11:0] SFU_REG_CPL_BYTES_LO = 12'h210;
  localparam bit [11:0] SFU_REG_CPL_BYTES_HI = 12'h214;
  localparam bit [11:0] SFU_REG_CPL_CIR = 12'h218;
  localparam bit [11:0] SFU_REG_CPL_PIR = 12'h21C;
  localparam bit [11:0] SFU_REG_CPL_CBS = 12'h220;
  localparam bit [11:0] SFU_REG_CPL_PBS = 12'h224;
  localparam bit [11:0] SFU_REG_CPL_MTR_FLAGS = 12'h228;
  localparam bit [11:0] SFU_REG_CPL_TC_LO = 12'h22C;
  localparam bit [11:0] SFU_REG_CPL_TC_HI = 12'h230;
  localparam bit [11:0] SFU_REG_CPL_TP_LO = 12'h234;
  localparam bit [11:0] SFU_REG_CPL_TP_HI = 12'h238;
  localparam bit [11:0] SFU_REG_CPL_POP = 12'h23C;

  // Read-only values that depend on the size
  localparam bit [31:0] SFU_ID_VALUE = 32'h4453_4611;
  localparam bit [31:0] SFU_BUILD_VALUE = (SFU_REFRESH_EXP << 24) | (SFU_TS_BITS << 16) |
      (SFU_MTR_INDEX_BITS << 8) | SFU_CTR_INDEX_BITS;
  localparam bit [31:0] SFU_GEOMETRY_VALUE = (SFU_CPL_DEPTH << 12) | (SFU_CMD_DEPTH << 8) |
      SFU_LATENCY;

  `include "dem_sfu_types.svh"
  `include "dem_sfu_model.svh"
  `include "dem_sfu_scoreboard.svh"

endpackage
