// Shared widths, codes and pipeline stages, included after dem_build.vh

// Table geometry
localparam integer DEM_SLOTS = 4;
localparam integer DEM_SLOT_BITS = 2;
localparam integer DEM_DIGEST_BITS = 16;
localparam integer DEM_OCC_BITS = 3;
localparam integer DEM_WAY_BITS = 3;
localparam integer DEM_BUCKETS = 1 << DEM_BUCKET_BITS;
localparam integer DEM_KB_ADDR_BITS = DEM_BUCKET_BITS + DEM_SLOT_BITS;
localparam integer DEM_STASH_BITS = (DEM_STASH_ENTRIES > 1) ? $clog2(DEM_STASH_ENTRIES) : 1;
localparam integer DEM_STASH_COUNT_BITS = $clog2(DEM_STASH_ENTRIES + 1);
localparam integer DEM_TAG_BITS = 16;
localparam integer DEM_SEQ_BITS = 16;

// Bucket word: valid bits, one digest per slot, occupancy
localparam integer DEM_BW_VALID_LSB = 0;
localparam integer DEM_BW_DIGEST_LSB = DEM_SLOTS;
localparam integer DEM_BW_OCC_LSB = DEM_SLOTS + DEM_SLOTS * DEM_DIGEST_BITS;
localparam integer DEM_BW_BITS = DEM_BW_OCC_LSB + DEM_OCC_BITS;

// Hash
localparam integer DEM_CHUNK_BITS = 64;
localparam integer DEM_CHUNKS = (DEM_KEY_BITS + DEM_CHUNK_BITS - 1) / DEM_CHUNK_BITS;
localparam integer DEM_CRC_BITS = 32;
localparam integer DEM_DEGREE_BITS = 6;
localparam integer DEM_MATRIX_COLS = DEM_CRC_BITS + DEM_CHUNK_BITS;
localparam integer DEM_MIN_DEGREE = DEM_BUCKET_BITS + DEM_DIGEST_BITS;

// Pipeline stages, counted in clock edges after the accept edge
localparam integer DEM_STAGE_A = 0;
localparam integer DEM_STAGE_H0 = 1;
localparam integer DEM_STAGE_F = DEM_CHUNKS + 1;
localparam integer DEM_STAGE_M = DEM_CHUNKS + 2;
localparam integer DEM_STAGE_D = DEM_CHUNKS + 3;
localparam integer DEM_STAGE_K = DEM_CHUNKS + 4;
localparam integer DEM_STAGE_R = DEM_CHUNKS + 5;
localparam integer DEM_STAGE_C = DEM_CHUNKS + 6;
localparam integer DEM_STAGE_S = DEM_CHUNKS + 7;
localparam integer DEM_STAGE_O = DEM_CHUNKS + 8;
localparam integer DEM_LATENCY = DEM_STAGE_O;

// Slot kinds
localparam integer DEM_KIND_BITS = 3;
localparam [DEM_KIND_BITS-1:0] DEM_KIND_NONE = 3'd0;
localparam [DEM_KIND_BITS-1:0] DEM_KIND_LOOKUP = 3'd1;
localparam [DEM_KIND_BITS-1:0] DEM_KIND_PROBE = 3'd2;
localparam [DEM_KIND_BITS-1:0] DEM_KIND_SCAN = 3'd3;
localparam [DEM_KIND_BITS-1:0] DEM_KIND_WRITE = 3'd4;

// Command opcodes
localparam integer DEM_OPCODE_BITS = 4;
localparam [DEM_OPCODE_BITS-1:0] DEM_OP_SEARCH = 4'd1;
localparam [DEM_OPCODE_BITS-1:0] DEM_OP_INSERT = 4'd2;
localparam [DEM_OPCODE_BITS-1:0] DEM_OP_DELETE = 4'd3;
localparam [DEM_OPCODE_BITS-1:0] DEM_OP_MODIFY = 4'd4;
localparam [DEM_OPCODE_BITS-1:0] DEM_OP_LOADPOLY = 4'd5;
localparam [DEM_OPCODE_BITS-1:0] DEM_OP_REHASH = 4'd6;

// Completion status codes
localparam integer DEM_STATUS_BITS = 4;
localparam [DEM_STATUS_BITS-1:0] DEM_ST_OK = 4'd0;
localparam [DEM_STATUS_BITS-1:0] DEM_ST_EXISTS = 4'd1;
localparam [DEM_STATUS_BITS-1:0] DEM_ST_STASHED = 4'd2;
localparam [DEM_STATUS_BITS-1:0] DEM_ST_FULL = 4'd3;
localparam [DEM_STATUS_BITS-1:0] DEM_ST_NOTFOUND = 4'd4;
localparam [DEM_STATUS_BITS-1:0] DEM_ST_HIT = 4'd5;
localparam [DEM_STATUS_BITS-1:0] DEM_ST_MISS = 4'd6;
localparam [DEM_STATUS_BITS-1:0] DEM_ST_BUSY = 4'd7;
localparam [DEM_STATUS_BITS-1:0] DEM_ST_STASHFULL = 4'd8;
localparam [DEM_STATUS_BITS-1:0] DEM_ST_BADCMD = 4'd9;
localparam [DEM_STATUS_BITS-1:0] DEM_ST_BADARG = 4'd10;

// Migration states
localparam integer DEM_MIG_BITS = 2;
localparam [DEM_MIG_BITS-1:0] DEM_MIG_IDLE = 2'd0;
localparam [DEM_MIG_BITS-1:0] DEM_MIG_RUNNING = 2'd1;
localparam [DEM_MIG_BITS-1:0] DEM_MIG_PAUSED = 2'd2;

// Move step results from the update engine to the migration engine
localparam integer DEM_MOVE_BITS = 2;
localparam [DEM_MOVE_BITS-1:0] DEM_MOVE_EMPTY = 2'd0;
localparam [DEM_MOVE_BITS-1:0] DEM_MOVE_DONE = 2'd1;
localparam [DEM_MOVE_BITS-1:0] DEM_MOVE_NOROOM = 2'd2;

// Move count of a walk, as CPL_MOVES shows it
localparam integer DEM_MOVES_BITS = 32;

// Slot scheduler: a taken slot is followed by at least this many lookup cycles
localparam integer DEM_SLOT_GAP = 15;

// Progress bounds, shared by the update engine's checker and its proofs. An
// operation holds the engine for at most one slot per step (SCAN, PROBE, a
// victim PROBE per other candidate way, WRITE), each at most one slot gap
// after the last, and ends when its last slot is at the select stage. A
// running walk waits for at most two other operations before each step, and
// takes one step per bucket when it moves nothing. Cycles in which a LOADPOLY
// waits for the matrix builder are not counted.
localparam integer DEM_OP_SLOTS_MAX = DEM_WAYS + 2;
localparam integer DEM_OP_CYCLES_MAX = DEM_OP_SLOTS_MAX * (DEM_SLOT_GAP + 1) + DEM_STAGE_S;
localparam integer DEM_WALK_CYCLES_MAX = DEM_BUCKETS * 3 * (DEM_OP_CYCLES_MAX + 2);

// Queues
localparam integer DEM_CMDQ_DEPTH = 8;
localparam integer DEM_CPLQ_DEPTH = 8;
localparam integer DEM_EVTQ_DEPTH = 16;
localparam integer DEM_LEARN_CAM_ENTRIES = 16;
localparam integer DEM_PROFILES = 16;

// Register interface
`include "dem_axil.vh"
localparam integer DEM_KEY_WORDS = (DEM_KEY_BITS + 31) / 32;
localparam integer DEM_ACTION_WORDS = (DEM_ACTION_BITS + 31) / 32;
localparam [23:0] DEM_ID_BLOCK = 24'h44_454d;
localparam [3:0] DEM_ID_MAJOR = 4'd1;
localparam [3:0] DEM_ID_MINOR = 4'd0;
localparam [31:0] DEM_ID_VALUE = {DEM_ID_BLOCK, DEM_ID_MAJOR, DEM_ID_MINOR};
