// Stateful stage: sizes, formats, codes and pipeline stages

// Sizes. The narrow timestamp size is the layout size with a 16-bit
// timestamp, for tests of refresh and wrap.
`ifdef DEM_SIZE_FORMAL
localparam integer SFU_CTR_INDEX_BITS = 2;
localparam integer SFU_MTR_INDEX_BITS = 2;
localparam integer SFU_PKT_BITS = 6;
localparam integer SFU_BYTE_BITS = 8;
localparam integer SFU_LEN_BITS = 3;
localparam integer SFU_TS_BITS = 8;
localparam integer SFU_FRAC_BITS = 2;
localparam integer SFU_RATE_INT_BITS = 2;
localparam integer SFU_BURST_BITS = 5;
`elsif DEM_SFU_TS_NARROW
localparam integer SFU_CTR_INDEX_BITS = 10;
localparam integer SFU_MTR_INDEX_BITS = 10;
localparam integer SFU_PKT_BITS = 64;
localparam integer SFU_BYTE_BITS = 64;
localparam integer SFU_LEN_BITS = 14;
localparam integer SFU_TS_BITS = 16;
localparam integer SFU_FRAC_BITS = 22;
localparam integer SFU_RATE_INT_BITS = 7;
localparam integer SFU_BURST_BITS = 25;
`elsif DEM_SIZE_LAYOUT
localparam integer SFU_CTR_INDEX_BITS = 10;
localparam integer SFU_MTR_INDEX_BITS = 10;
localparam integer SFU_PKT_BITS = 64;
localparam integer SFU_BYTE_BITS = 64;
localparam integer SFU_LEN_BITS = 14;
localparam integer SFU_TS_BITS = 32;
localparam integer SFU_FRAC_BITS = 22;
localparam integer SFU_RATE_INT_BITS = 7;
localparam integer SFU_BURST_BITS = 25;
`else
localparam integer SFU_CTR_INDEX_BITS = 15;
localparam integer SFU_MTR_INDEX_BITS = 15;
localparam integer SFU_PKT_BITS = 64;
localparam integer SFU_BYTE_BITS = 64;
localparam integer SFU_LEN_BITS = 14;
localparam integer SFU_TS_BITS = 32;
localparam integer SFU_FRAC_BITS = 22;
localparam integer SFU_RATE_INT_BITS = 7;
localparam integer SFU_BURST_BITS = 25;
`endif

localparam integer SFU_CTR_ENTRIES = 1 << SFU_CTR_INDEX_BITS;
localparam integer SFU_MTR_ENTRIES = 1 << SFU_MTR_INDEX_BITS;
localparam integer SFU_INIT_CYCLES =
    (SFU_CTR_ENTRIES > SFU_MTR_ENTRIES) ? SFU_CTR_ENTRIES : SFU_MTR_ENTRIES;
localparam integer SFU_INIT_BITS = $clog2(SFU_INIT_CYCLES + 1);
localparam integer SFU_TAG_BITS = 16;
localparam integer SFU_STAMP_BITS = 32;

// Counter word: packets in the low bits, bytes above
localparam integer SFU_CTR_WORD_BITS = SFU_PKT_BITS + SFU_BYTE_BITS;

// Meter formats. Rates are bytes per cycle and tokens are bytes, both with
// SFU_FRAC_BITS fraction bits. Bursts are whole bytes up to SFU_BURST_MAX.
localparam integer SFU_RATE_BITS = SFU_RATE_INT_BITS + SFU_FRAC_BITS;
localparam integer SFU_TOKEN_BITS = SFU_BURST_BITS + SFU_FRAC_BITS;
localparam integer SFU_BURST_MAX = 1 << (SFU_BURST_BITS - 1);
localparam integer SFU_PRODUCT_BITS = SFU_RATE_BITS + SFU_TS_BITS;

// Meter configuration word, from bit 0 up
localparam integer SFU_CFG_CIR_LSB = 0;
localparam integer SFU_CFG_PIR_LSB = SFU_CFG_CIR_LSB + SFU_RATE_BITS;
localparam integer SFU_CFG_CBS_LSB = SFU_CFG_PIR_LSB + SFU_RATE_BITS;
localparam integer SFU_CFG_PBS_LSB = SFU_CFG_CBS_LSB + SFU_BURST_BITS;
localparam integer SFU_CFG_ENABLE_BIT = SFU_CFG_PBS_LSB + SFU_BURST_BITS;
localparam integer SFU_CFG_AWARE_BIT = SFU_CFG_ENABLE_BIT + 1;
localparam integer SFU_CFG_BITS = SFU_CFG_AWARE_BIT + 1;

// Meter state word, from bit 0 up: timestamp, committed tokens, peak tokens,
// and the enable last written by MTR_SET
localparam integer SFU_ST_TS_LSB = 0;
localparam integer SFU_ST_TC_LSB = SFU_ST_TS_LSB + SFU_TS_BITS;
localparam integer SFU_ST_TP_LSB = SFU_ST_TC_LSB + SFU_TOKEN_BITS;
localparam integer SFU_ST_ENABLED_BIT = SFU_ST_TP_LSB + SFU_TOKEN_BITS;
localparam integer SFU_ST_BITS = SFU_ST_ENABLED_BIT + 1;

// Refresh: one meter every 2^SFU_REFRESH_BITS cycles, so the whole sweep
// takes an eighth of the timestamp's wrap
localparam integer SFU_REFRESH_BITS = SFU_TS_BITS - 3 - SFU_MTR_INDEX_BITS;
localparam integer SFU_REFRESH_PERIOD = 1 << SFU_REFRESH_BITS;

// Pipeline stages, counted in clock edges after the accept edge
localparam integer SFU_MUL_STAGES = 3;
localparam integer SFU_STAGE_A = 0;
localparam integer SFU_STAGE_R = 1;
localparam integer SFU_STAGE_Q = 2;
localparam integer SFU_STAGE_M1 = 3;
localparam integer SFU_STAGE_M3 = SFU_STAGE_M1 + SFU_MUL_STAGES - 1;
localparam integer SFU_STAGE_L = SFU_STAGE_M3 + 1;
localparam integer SFU_STAGE_W = SFU_STAGE_L + 1;
localparam integer SFU_STAGE_O = SFU_STAGE_W + 1;
localparam integer SFU_LATENCY = SFU_STAGE_O;

// Forwarding: a slot at the read stage takes the state of an older slot on
// the same index at distance 1 to SFU_FWD_DEPTH from the loop history
localparam integer SFU_FWD_DEPTH = SFU_STAGE_W - SFU_STAGE_R;
localparam integer SFU_FWD_BITS = $clog2(SFU_FWD_DEPTH + 1);

// Slot kinds on the spine. Software ops use their opcode.
localparam integer SFU_KIND_BITS = 3;
localparam [SFU_KIND_BITS-1:0] SFU_KIND_NONE = 3'd0;
localparam [SFU_KIND_BITS-1:0] SFU_KIND_CTR_READ = 3'd1;
localparam [SFU_KIND_BITS-1:0] SFU_KIND_CTR_WRITE = 3'd2;
localparam [SFU_KIND_BITS-1:0] SFU_KIND_MTR_SET = 3'd3;
localparam [SFU_KIND_BITS-1:0] SFU_KIND_MTR_READ = 3'd4;
localparam [SFU_KIND_BITS-1:0] SFU_KIND_PACKET = 3'd5;
localparam [SFU_KIND_BITS-1:0] SFU_KIND_REFRESH = 3'd6;

// Counter pipeline operations
localparam integer SFU_CTR_OP_BITS = 3;
localparam [SFU_CTR_OP_BITS-1:0] SFU_CTR_OP_NONE = 3'd0;
localparam [SFU_CTR_OP_BITS-1:0] SFU_CTR_OP_ADD = 3'd1;
localparam [SFU_CTR_OP_BITS-1:0] SFU_CTR_OP_READ = 3'd2;
localparam [SFU_CTR_OP_BITS-1:0] SFU_CTR_OP_CLEAR = 3'd3;
localparam [SFU_CTR_OP_BITS-1:0] SFU_CTR_OP_WRITE = 3'd4;

// Meter pipeline operations
localparam integer SFU_MTR_OP_BITS = 3;
localparam [SFU_MTR_OP_BITS-1:0] SFU_MTR_OP_NONE = 3'd0;
localparam [SFU_MTR_OP_BITS-1:0] SFU_MTR_OP_PACKET = 3'd1;
localparam [SFU_MTR_OP_BITS-1:0] SFU_MTR_OP_REFRESH = 3'd2;
localparam [SFU_MTR_OP_BITS-1:0] SFU_MTR_OP_SET = 3'd3;
localparam [SFU_MTR_OP_BITS-1:0] SFU_MTR_OP_READ = 3'd4;

// Colors. A pre-color of 3 is read as red by a color-aware meter.
localparam integer SFU_COLOR_BITS = 2;
localparam [SFU_COLOR_BITS-1:0] SFU_GREEN = 2'd0;
localparam [SFU_COLOR_BITS-1:0] SFU_YELLOW = 2'd1;
localparam [SFU_COLOR_BITS-1:0] SFU_RED = 2'd2;

// Software opcodes
localparam integer SFU_OPCODE_BITS = 4;
localparam [SFU_OPCODE_BITS-1:0] SFU_OP_CTR_READ = 4'd1;
localparam [SFU_OPCODE_BITS-1:0] SFU_OP_CTR_WRITE = 4'd2;
localparam [SFU_OPCODE_BITS-1:0] SFU_OP_MTR_SET = 4'd3;
localparam [SFU_OPCODE_BITS-1:0] SFU_OP_MTR_READ = 4'd4;

// Completion status codes, numbered as in the exact-match unit
localparam integer SFU_STATUS_BITS = 4;
localparam [SFU_STATUS_BITS-1:0] SFU_ST_OK = 4'd0;
localparam [SFU_STATUS_BITS-1:0] SFU_ST_BADCMD = 4'd9;
localparam [SFU_STATUS_BITS-1:0] SFU_ST_BADARG = 4'd10;

// Queues and slot requests
localparam integer SFU_CMDQ_DEPTH = 8;
localparam integer SFU_CPLQ_DEPTH = 8;
localparam integer SFU_SLOT_GAP = 16;

// Descriptor index field
localparam integer SFU_DESC_INDEX_BITS = 16;

// Register interface
localparam [23:0] SFU_ID_BLOCK = 24'h44_5346;
localparam [3:0] SFU_ID_MAJOR = 4'd1;
localparam [3:0] SFU_ID_MINOR = 4'd1;
localparam [31:0] SFU_ID_VALUE = {SFU_ID_BLOCK, SFU_ID_MAJOR, SFU_ID_MINOR};
localparam integer SFU_GLOBAL_CNT_BITS = 64;
