// Transactions of the stateful stage

typedef bit [SFU_CTR_INDEX_BITS-1:0] sfu_ctr_index_t;
typedef bit [SFU_MTR_INDEX_BITS-1:0] sfu_mtr_index_t;
typedef bit [SFU_LENGTH_BITS-1:0] sfu_length_t;
typedef bit [SFU_PKT_BITS-1:0] sfu_pkt_count_t;
typedef bit [SFU_BYTE_BITS-1:0] sfu_byte_count_t;
typedef bit [SFU_TS_BITS-1:0] sfu_ts_t;

// Tokens in units of 2^-F bytes. Sums and products are held in 64 bits, which
// is exact: a refill adds at most (2^29 - 1) * (2^32 - 1) to a bucket below
// 2^47.
typedef bit [63:0] sfu_tokens_t;

// Packet at the input port
typedef struct {
  bit [31:0] stamp;  // cycle stamp of its accept edge
  bit ctr_en;  // count the packet
  sfu_ctr_index_t ctr_index;  // counter to add it to
  bit mtr_en;  // meter the packet
  sfu_mtr_index_t mtr_index;  // meter to run it through
  sfu_length_t length;  // bytes
  bit [1:0] color;  // pre-color
  bit [15:0] tag;  // returned with the result
} sfu_pkt_t;

// Result at the output port
typedef struct {
  bit [1:0] color;  // color decided, or the pre-color
  bit [15:0] tag;  // tag of the packet
  bit counted;  // added to its counter
  bit metered;  // color decided by an enabled meter
} sfu_result_t;

// Descriptor as written to the DESC registers
typedef struct {
  bit [3:0] opcode;  // DESC_OP [3:0]
  bit [15:0] tag;  // DESC_OP [31:16], software tag
  bit [15:0] index;  // DESC_INDEX [15:0], counter or meter
  bit clear;  // DESC_INDEX [16], CTR_READ clears
  bit fill;  // DESC_INDEX [17], MTR_SET fills both buckets
  bit enable;  // DESC_INDEX [18], MTR_SET enable
  bit aware;  // DESC_INDEX [19], MTR_SET color-aware
  bit [63:0] packets;  // DESC_PKTS, CTR_WRITE packet count
  bit [63:0] bytes;  // DESC_BYTES, CTR_WRITE byte count
  bit [31:0] cir;  // DESC_CIR, rate units
  bit [31:0] pir;  // DESC_PIR, rate units
  bit [31:0] cbs;  // DESC_CBS, bytes
  bit [31:0] pbs;  // DESC_PBS, bytes
} sfu_desc_t;

// Completion as read from the CPL registers, fields that do not apply to the
// operation 0
typedef struct {
  bit [15:0] tag;  // CPL_INFO [15:0], software tag
  bit [3:0] opcode;  // CPL_INFO [19:16]
  bit [3:0] status;  // CPL_INFO [27:24]
  bit [31:0] stamp;  // CPL_STAMP, stamp of the slot, 0 for BADCMD and BADARG
  bit [63:0] packets;  // CPL_PKTS, CTR_READ
  bit [63:0] bytes;  // CPL_BYTES, CTR_READ
  bit [31:0] cir;  // CPL_CIR, MTR_READ
  bit [31:0] pir;  // CPL_PIR, MTR_READ
  bit [31:0] cbs;  // CPL_CBS, MTR_READ
  bit [31:0] pbs;  // CPL_PBS, MTR_READ
  bit enable;  // CPL_MTR_FLAGS [0], MTR_READ
  bit aware;  // CPL_MTR_FLAGS [1], MTR_READ
  bit [46:0] tc;  // CPL_TC, MTR_READ committed bucket refilled to the slot
  bit [46:0] tp;  // CPL_TP, MTR_READ peak bucket refilled to the slot
} sfu_cpl_t;

// Global counts as the CNT registers hold them
typedef struct {
  longint unsigned green;  // metered packets colored green
  longint unsigned yellow;  // metered packets colored yellow
  longint unsigned red;  // metered packets colored red
  longint unsigned init;  // init-time packets
} sfu_counts_t;

// One meter
typedef struct {
  bit [31:0] cir;  // configuration
  bit [31:0] pir;
  bit [31:0] cbs;
  bit [31:0] pbs;
  bit enable;
  bit aware;
  sfu_tokens_t tc;  // state
  sfu_tokens_t tp;
  sfu_ts_t ts;
  bit enabled;
} sfu_meter_t;
