// Testbench types, reference model and scoreboard
package dem_tb_pkg;

  `include "dem_build.vh"
  `include "dem_defs.vh"

  // ID register of release 1.0, taken from the interface specification
  // rather than the RTL's include file
  localparam bit [31:0] TB_ID_VALUE = 32'h4445_4d10;

  typedef bit [DEM_KEY_BITS-1:0] dem_key_t;
  typedef bit [DEM_ACTION_BITS-1:0] dem_action_t;

  // Command descriptor as staged in the DESC registers
  typedef struct {
    bit [DEM_OPCODE_BITS-1:0] opcode;
    bit [15:0] tag;
    bit [DEM_KEY_BITS-1:0] key;
    bit [DEM_ACTION_BITS-1:0] action;
    bit [2:0] way;
    bit [2:0] to;
    bit [5:0] degree;
    bit reflect;
    bit [31:0] poly;
    bit [31:0] init;
    bit [31:0] xorout;
  } dem_cmd_t;

  // Completion as read from the CPL registers
  typedef struct {
    bit [15:0] tag;
    bit [DEM_OPCODE_BITS-1:0] opcode;
    bit [DEM_STATUS_BITS-1:0] status;
    bit [15:0] seq;
    bit [2:0] way;
    bit [11:0] bucket;
    bit [1:0] slot;
    bit stash;
    bit [4:0] stash_index;
    bit [DEM_ACTION_BITS-1:0] action;
    bit [31:0] moves;
    bit [15:0] walk_seq;
  } dem_cpl_t;

  // Learn event as read from the EVT registers
  typedef struct {
    dem_key_t key;
    bit [DEM_STATUS_BITS-1:0] status;
    bit [3:0] profile;
    bit [15:0] seq;
    bit [2:0] way;
    bit [11:0] bucket;
    bit [1:0] slot;
    bit stash;
    bit [4:0] stash_index;
  } dem_evt_t;

  // Result port
  typedef struct {
    bit hit;
    bit [DEM_ACTION_BITS-1:0] action;
    bit [2:0] way;
    bit [11:0] bucket;
    bit [1:0] slot;
    bit stash;
    bit [4:0] stash_index;
    bit [15:0] tag;
  } dem_res_t;

  // Where a key is held
  typedef struct {
    bit stash;
    int way;
    int bucket;
    int slot;
    int index;
  } dem_loc_t;

  // One state of a key, valid from the operation numbered count on
  typedef struct {
    longint unsigned count;
    dem_res_t state;
  } dem_hist_t;

  // Outcome of the placement rule, worked out before anything is written
  typedef enum int {
    DEM_PLACE_NONE,
    DEM_PLACE_WAY,
    DEM_PLACE_STASH
  } dem_place_kind_e;

  typedef struct {
    dem_place_kind_e kind;
    int way;
    int bucket;
    int slot;
    int index;
    bit relocate;
    int victim_way;
    int victim_bucket;
    int victim_slot;
  } dem_plan_t;

  // Cached CRCs of one key, each tagged with the configuration it was taken under
  typedef struct {
    bit [DEM_WAYS-1:0][31:0] crc;
    bit [DEM_WAYS-1:0][31:0] generation;
    bit [DEM_WAYS-1:0] known;
  } dem_crc_cache_t;

  // A lookup between acceptance and the check of its result
  typedef struct {
    dem_key_t key;
    bit [15:0] tag;
    longint accepted;
    longint unsigned first;
    dem_res_t got;
    longint result_cycle;
  } dem_lookup_t;

  // Lookup latency L as the interface specification gives it, the number of
  // 64-bit key chunks plus 8, kept apart from the RTL's own stage numbers
  localparam int SPEC_LATENCY = (DEM_KEY_BITS + 63) / 64 + 8;

  // Cycles between the edge that accepts a lookup and the first edge that
  // samples its result. The result register loads at edge e + L, so a monitor
  // sampling at rising edges sees it at e + L + 1.
  localparam int DEM_RESULT_DELAY = SPEC_LATENCY + 1;

  `include "dem_model.sv"
  `include "dem_scoreboard.sv"

endpackage
