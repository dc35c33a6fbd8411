// Register file of the command unit, with the lookup counters and the
// interrupt flop. A write performed by the AXI slave updates the staging
// registers, the interrupt enables or the error bit, or turns into a doorbell
// or a completion pop. A read word is selected and registered in the cycle the
// read is performed and given to the slave in the next. In the flow build,
// writes to the learn window are passed to the learn unit, which answers in
// the same cycle, and reads of it take the word that the learn unit registered.
module dem_cmd_regs (
    clk,
    rst_n,
    cmd_wr_en,
    cmd_wr_word,
    cmd_wr_data,
    cmd_wr_strb,
    cmd_wr_error,
    cmd_rd_reply_data,
    cmd_rd_reply_error,
    cmd_ar_take,
    cmd_ar_word,
    cmd_aw_take,
    cmd_aw_word,
    cmd_desc_opcode,
    cmd_desc_tag,
    cmd_desc_way,
    cmd_desc_to,
    cmd_desc_degree,
    cmd_desc_reflect,
    cmd_desc_poly,
    cmd_desc_init,
    cmd_desc_xorout,
    cmd_desc_key,
    cmd_desc_action,
    cmd_doorbell,
    cmd_cpl_pop,
    cmd_cmdq_full,
    cmd_cmdq_level,
    cmd_cplq_empty,
    cmd_cplq_level,
    cmd_cpl_error,
    cmd_head_tag,
    cmd_head_opcode,
    cmd_head_status,
    cmd_head_seq,
    cmd_head_way,
    cmd_head_bucket,
    cmd_head_slot,
    cmd_head_stash,
    cmd_head_stash_index,
    cmd_head_action,
    cmd_head_moves,
    cmd_head_walk_seq,
    bkt_init_done,
    hash_ready,
    upd_spare,
    upd_mig_state,
    upd_mig_from,
    upd_busy,
    upd_seq,
    key_stash_count,
    top_res_valid_o,
    top_res_hit_o,
    cmd_lrn_wr_en,
    cmd_lrn_wr_word,
    cmd_lrn_wr_data,
    cmd_lrn_wr_strb,
    lrn_wr_error,
    cmd_lrn_ar_take,
    cmd_lrn_ar_word,
    lrn_rd_data,
    lrn_rd_error,
    lrn_evt_level,
    cmd_irq
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  localparam integer WORD_BITS = DEM_AXI_WORD_BITS;
  localparam integer DATA_BITS = DEM_AXI_DATA_BITS;
  localparam integer STRB_BITS = DEM_AXI_STRB_BITS;
  localparam integer LANE_BITS = DEM_AXI_LANE_BITS;
  localparam integer QUEUE_LEVEL_BITS = $clog2(DEM_CMDQ_DEPTH + 1);
  localparam integer CPL_LEVEL_BITS = $clog2(DEM_CPLQ_DEPTH + 1);
  localparam integer EVT_LEVEL_BITS = $clog2(DEM_EVTQ_DEPTH + 1);
  localparam integer KEY_SPAN = DEM_KEY_WORDS * DATA_BITS;
  localparam integer ACTION_SPAN = DEM_ACTION_WORDS * DATA_BITS;
  localparam integer COUNT_BITS = 32;

  // Register offsets
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_ID = 12'h000;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_BUILD = 12'h004;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_GEOMETRY = 12'h008;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_STATUS = 12'h010;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_LEVELS = 12'h014;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_IRQ_STATUS = 12'h018;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_IRQ_ENABLE = 12'h01C;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_CNT_LOOKUP = 12'h020;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_CNT_HIT = 12'h024;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_CNT_MISS = 12'h028;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_CNT_REFUSED = 12'h02C;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_SEQ = 12'h030;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_DESC_OP = 12'h100;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_DESC_ARG = 12'h104;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_DESC_POLY = 12'h108;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_DESC_INIT = 12'h10C;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_DESC_XOROUT = 12'h110;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_DESC_ACTION = 12'h120;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_DESC_KEY = 12'h140;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_DOORBELL = 12'h180;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_CPL_INFO = 12'h200;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_CPL_SEQ = 12'h204;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_CPL_LOC = 12'h208;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_CPL_MOVES = 12'h20C;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_CPL_ACTION = 12'h210;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_CPL_WALK_SEQ = 12'h218;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_CPL_POP = 12'h21C;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_LEARN_FIRST = 12'h300;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_LEARN_LAST = 12'h4FF;
  localparam [WORD_BITS-1:0] WORD_DESC_ACTION =
      OFS_DESC_ACTION[DEM_AXI_ADDR_BITS-1:DEM_AXI_OFFSET_BITS];
  localparam [WORD_BITS-1:0] WORD_DESC_KEY = OFS_DESC_KEY[DEM_AXI_ADDR_BITS-1:DEM_AXI_OFFSET_BITS];
  localparam [WORD_BITS-1:0] WORD_CPL_ACTION =
      OFS_CPL_ACTION[DEM_AXI_ADDR_BITS-1:DEM_AXI_OFFSET_BITS];

  // Field positions
  localparam integer BUILD_KEY_LSB = 0;
  localparam integer BUILD_KEY_BITS = 10;
  localparam integer BUILD_ACTION_LSB = 10;
  localparam integer BUILD_ACTION_BITS = 8;
  localparam integer BUILD_BUCKET_LSB = 18;
  localparam integer BUILD_BUCKET_BITS = 4;
  localparam integer BUILD_WAYS_LSB = 22;
  localparam integer BUILD_WAYS_BITS = 3;
  localparam integer BUILD_LEARN_BIT = 25;
  localparam integer BUILD_STASH_LSB = 26;
  localparam integer BUILD_STASH_BITS = 6;
  localparam integer GEOMETRY_LATENCY_LSB = 0;
  localparam integer GEOMETRY_LATENCY_BITS = 5;
  localparam integer GEOMETRY_CMDQ_LSB = 8;
  localparam integer GEOMETRY_CMDQ_BITS = 4;
  localparam integer GEOMETRY_CPLQ_LSB = 12;
  localparam integer GEOMETRY_CPLQ_BITS = 8;
  localparam integer GEOMETRY_EVTQ_LSB = 20;
  localparam integer GEOMETRY_EVTQ_BITS = 8;
  localparam integer STATUS_READY_BIT = 0;
  localparam integer STATUS_BUSY_BIT = 1;
  localparam integer STATUS_SPARE_LSB = 4;
  localparam integer STATUS_MIG_LSB = 8;
  localparam integer STATUS_FROM_LSB = 12;
  localparam integer STATUS_STASH_LSB = 16;
  localparam integer LEVELS_CMDQ_LSB = 0;
  localparam integer LEVELS_CPLQ_LSB = 8;
  localparam integer LEVELS_EVTQ_LSB = 16;
  localparam integer IRQ_CPL_BIT = 0;
  localparam integer IRQ_EVT_BIT = 1;
  localparam integer IRQ_ERROR_BIT = 2;
  localparam integer IRQ_ERROR_LANE = 0;
  localparam integer IRQ_BITS = 3;
  localparam integer OP_OPCODE_LSB = 0;
  localparam integer OP_TAG_LSB = 16;
  localparam integer ARG_WAY_LSB = 0;
  localparam integer ARG_TO_LSB = 4;
  localparam integer ARG_DEGREE_LSB = 8;
  localparam integer ARG_REFLECT_BIT = 16;
  localparam integer INFO_TAG_LSB = 0;
  localparam integer INFO_OPCODE_LSB = 16;
  localparam integer INFO_STATUS_LSB = 24;
  localparam integer INFO_VALID_BIT = 31;
  localparam integer LOC_BUCKET_LSB = 0;
  localparam integer LOC_WAY_LSB = 16;
  localparam integer LOC_SLOT_LSB = 20;
  localparam integer LOC_STASH_INDEX_LSB = 24;
  localparam integer LOC_STASH_BIT = 31;

  // Read selects, one per register word
  localparam integer RD_ID = 0;
  localparam integer RD_BUILD = 1;
  localparam integer RD_GEOMETRY = 2;
  localparam integer RD_STATUS = 3;
  localparam integer RD_LEVELS = 4;
  localparam integer RD_IRQ_STATUS = 5;
  localparam integer RD_IRQ_ENABLE = 6;
  localparam integer RD_CNT_LOOKUP = 7;
  localparam integer RD_CNT_HIT = 8;
  localparam integer RD_CNT_MISS = 9;
  localparam integer RD_CNT_REFUSED = 10;
  localparam integer RD_SEQ = 11;
  localparam integer RD_DESC_OP = 12;
  localparam integer RD_DESC_ARG = 13;
  localparam integer RD_DESC_POLY = 14;
  localparam integer RD_DESC_INIT = 15;
  localparam integer RD_DESC_XOROUT = 16;
  localparam integer RD_CPL_INFO = 17;
  localparam integer RD_CPL_SEQ = 18;
  localparam integer RD_CPL_LOC = 19;
  localparam integer RD_CPL_MOVES = 20;
  localparam integer RD_CPL_WALK_SEQ = 21;
  localparam integer RD_DESC_KEY = 22;
  localparam integer RD_DESC_ACTION = RD_DESC_KEY + DEM_KEY_WORDS;
  localparam integer RD_CPL_ACTION = RD_DESC_ACTION + DEM_ACTION_WORDS;
  localparam integer RD_SELECTS = RD_CPL_ACTION + DEM_ACTION_WORDS;

  // The learn unit and its event queue exist in the flow build only
  localparam integer LEARN_BUILT = (DEM_LEARN != 0) ? 1 : 0;
  localparam integer EVTQ_BUILT_DEPTH = (DEM_LEARN != 0) ? DEM_EVTQ_DEPTH : 0;

  localparam [BUILD_KEY_BITS-1:0] BUILD_KEY = DEM_KEY_BITS[BUILD_KEY_BITS-1:0];
  localparam [BUILD_ACTION_BITS-1:0] BUILD_ACTION = DEM_ACTION_BITS[BUILD_ACTION_BITS-1:0];
  localparam [BUILD_BUCKET_BITS-1:0] BUILD_BUCKET = DEM_BUCKET_BITS[BUILD_BUCKET_BITS-1:0];
  localparam [BUILD_WAYS_BITS-1:0] BUILD_WAYS = DEM_WAYS[BUILD_WAYS_BITS-1:0];
  localparam [0:0] BUILD_LEARN = LEARN_BUILT[0:0];
  localparam [BUILD_STASH_BITS-1:0] BUILD_STASH = DEM_STASH_ENTRIES[BUILD_STASH_BITS-1:0];
  localparam [GEOMETRY_LATENCY_BITS-1:0] GEOMETRY_LATENCY = DEM_LATENCY[GEOMETRY_LATENCY_BITS-1:0];
  localparam [GEOMETRY_CMDQ_BITS-1:0] GEOMETRY_CMDQ = DEM_CMDQ_DEPTH[GEOMETRY_CMDQ_BITS-1:0];
  localparam [GEOMETRY_CPLQ_BITS-1:0] GEOMETRY_CPLQ = DEM_CPLQ_DEPTH[GEOMETRY_CPLQ_BITS-1:0];
  localparam [GEOMETRY_EVTQ_BITS-1:0] GEOMETRY_EVTQ = EVTQ_BUILT_DEPTH[GEOMETRY_EVTQ_BITS-1:0];
  localparam [COUNT_BITS-1:0] COUNT_ONE = {{(COUNT_BITS - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;
  // register access from the AXI slave
  input wire cmd_wr_en;
  input wire [WORD_BITS-1:0] cmd_wr_word;
  input wire [DATA_BITS-1:0] cmd_wr_data;
  input wire [STRB_BITS-1:0] cmd_wr_strb;
  output wire cmd_wr_error;
  output wire [DATA_BITS-1:0] cmd_rd_reply_data;
  output wire cmd_rd_reply_error;
  input wire cmd_ar_take;
  input wire [WORD_BITS-1:0] cmd_ar_word;
  input wire cmd_aw_take;
  input wire [WORD_BITS-1:0] cmd_aw_word;
  // staged descriptor
  output reg [DEM_OPCODE_BITS-1:0] cmd_desc_opcode;
  output reg [DEM_TAG_BITS-1:0] cmd_desc_tag;
  output reg [DEM_WAY_BITS-1:0] cmd_desc_way;
  output reg [DEM_WAY_BITS-1:0] cmd_desc_to;
  output reg [DEM_DEGREE_BITS-1:0] cmd_desc_degree;
  output reg cmd_desc_reflect;
  output reg [DEM_CRC_BITS-1:0] cmd_desc_poly;
  output reg [DEM_CRC_BITS-1:0] cmd_desc_init;
  output reg [DEM_CRC_BITS-1:0] cmd_desc_xorout;
  output reg [DEM_KEY_BITS-1:0] cmd_desc_key;
  output reg [DEM_ACTION_BITS-1:0] cmd_desc_action;
  // queue control
  output wire cmd_doorbell;
  output wire cmd_cpl_pop;
  input wire cmd_cmdq_full;
  input wire [QUEUE_LEVEL_BITS-1:0] cmd_cmdq_level;
  input wire cmd_cplq_empty;
  input wire [CPL_LEVEL_BITS-1:0] cmd_cplq_level;
  input wire cmd_cpl_error;
  // completion queue head, zero while the queue is empty
  input wire [DEM_TAG_BITS-1:0] cmd_head_tag;
  input wire [DEM_OPCODE_BITS-1:0] cmd_head_opcode;
  input wire [DEM_STATUS_BITS-1:0] cmd_head_status;
  input wire [DEM_SEQ_BITS-1:0] cmd_head_seq;
  input wire [DEM_WAY_BITS-1:0] cmd_head_way;
  input wire [DEM_BUCKET_BITS-1:0] cmd_head_bucket;
  input wire [DEM_SLOT_BITS-1:0] cmd_head_slot;
  input wire cmd_head_stash;
  input wire [DEM_STASH_BITS-1:0] cmd_head_stash_index;
  input wire [DEM_ACTION_BITS-1:0] cmd_head_action;
  input wire [DEM_MOVES_BITS-1:0] cmd_head_moves;
  input wire [DEM_SEQ_BITS-1:0] cmd_head_walk_seq;
  // status
  input wire bkt_init_done;
  input wire hash_ready;
  input wire [DEM_WAY_BITS-1:0] upd_spare;
  input wire [DEM_MIG_BITS-1:0] upd_mig_state;
  input wire [DEM_WAY_BITS-1:0] upd_mig_from;
  input wire upd_busy;
  input wire [DEM_SEQ_BITS-1:0] upd_seq;
  input wire [DEM_STASH_COUNT_BITS-1:0] key_stash_count;
  input wire top_res_valid_o;
  input wire top_res_hit_o;
  // learn unit registers and event queue level, unused in the host build
  output wire cmd_lrn_wr_en;
  output wire [WORD_BITS-1:0] cmd_lrn_wr_word;
  output wire [DATA_BITS-1:0] cmd_lrn_wr_data;
  output wire [STRB_BITS-1:0] cmd_lrn_wr_strb;
  input wire lrn_wr_error;
  output wire cmd_lrn_ar_take;
  output wire [WORD_BITS-1:0] cmd_lrn_ar_word;
  input wire [DATA_BITS-1:0] lrn_rd_data;
  input wire lrn_rd_error;
  input wire [EVT_LEVEL_BITS-1:0] lrn_evt_level;
  // interrupt
  output reg cmd_irq;

  reg [COUNT_BITS-1:0] cmd_cnt_lookup;
  reg [COUNT_BITS-1:0] cmd_cnt_hit;
  reg [COUNT_BITS-1:0] cmd_cnt_miss;
  reg [COUNT_BITS-1:0] cmd_cnt_refused;
  reg cmd_irq_error;
  reg [IRQ_BITS-1:0] cmd_irq_enable;

  reg [DATA_BITS-1:0] cmd_build_word;
  reg [DATA_BITS-1:0] cmd_geometry_word;
  reg [DATA_BITS-1:0] cmd_status_word;
  reg [DATA_BITS-1:0] cmd_levels_word;
  reg [DATA_BITS-1:0] cmd_irq_status_word;
  reg [DATA_BITS-1:0] cmd_irq_enable_word;
  reg [DATA_BITS-1:0] cmd_op_word;
  reg [DATA_BITS-1:0] cmd_arg_word;
  reg [DATA_BITS-1:0] cmd_info_word;
  reg [DATA_BITS-1:0] cmd_loc_word;
  reg [DATA_BITS-1:0] cmd_seq_word;
  reg [DATA_BITS-1:0] cmd_cpl_seq_word;
  reg [DATA_BITS-1:0] cmd_walk_seq_word;
  reg [KEY_SPAN-1:0] cmd_key_span;
  reg [ACTION_SPAN-1:0] cmd_action_span;
  reg [ACTION_SPAN-1:0] cmd_cpl_action_span;
  reg [DATA_BITS-1:0] cmd_wr_merged;
  reg [DATA_BITS-1:0] cmd_wr_old;
  // Bits above the key and action are only padding, unused where the widths
  // are not whole words (the formal size).
  /* verilator lint_off UNUSEDSIGNAL */
  reg [KEY_SPAN-1:0] cmd_key_next;
  reg [ACTION_SPAN-1:0] cmd_action_next;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [DEM_KEY_WORDS-1:0] cmd_key_write;
  reg [DEM_ACTION_WORDS-1:0] cmd_action_write;

  wire [DEM_AXI_ADDR_BITS-1:0] cmd_wr_offset;
  wire [DEM_AXI_ADDR_BITS-1:0] cmd_aw_offset;
  wire [DEM_AXI_ADDR_BITS-1:0] cmd_ar_offset;
  wire cmd_aw_learn;
  reg cmd_wr_learn;
  reg cmd_wr_unmapped;
  reg cmd_wr_at_doorbell;
  reg cmd_wr_at_cpl_pop;
  wire cmd_ar_learn;
  reg cmd_rd_learn;
  reg cmd_rd_unmapped;
  reg [RD_SELECTS-1:0] cmd_rd_select;
  reg [DATA_BITS-1:0] cmd_rd_data;
  reg [DATA_BITS-1:0] cmd_rd_own;
  wire cmd_evt_pending;
  wire cmd_wr_doorbell;
  wire cmd_refused;
  wire cmd_error_clear;
  wire [IRQ_BITS-1:0] cmd_irq_status;

  integer read_word;
  integer old_word;
  integer write_word;
  integer lane;

  // Offsets in the map, for reads and writes alike
  function automatic reg_mapped;
    input [WORD_BITS-1:0] word_index;
    reg [DEM_AXI_ADDR_BITS-1:0] offset;
    integer index;
    begin
      offset = dem_axi_offset(word_index);
      case (offset)
        OFS_ID, OFS_BUILD, OFS_GEOMETRY, OFS_STATUS, OFS_LEVELS, OFS_IRQ_STATUS, OFS_IRQ_ENABLE,
        OFS_CNT_LOOKUP, OFS_CNT_HIT, OFS_CNT_MISS, OFS_CNT_REFUSED, OFS_SEQ, OFS_DESC_OP,
        OFS_DESC_ARG, OFS_DESC_POLY, OFS_DESC_INIT, OFS_DESC_XOROUT, OFS_DOORBELL, OFS_CPL_INFO,
        OFS_CPL_SEQ, OFS_CPL_LOC, OFS_CPL_MOVES, OFS_CPL_WALK_SEQ, OFS_CPL_POP:
        reg_mapped = 1'b1;
        default: reg_mapped = 1'b0;
      endcase
      for (index = 0; index < DEM_KEY_WORDS; index = index + 1) begin
        if (word_index == WORD_DESC_KEY + index[WORD_BITS-1:0]) begin
          reg_mapped = 1'b1;
        end
      end
      for (index = 0; index < DEM_ACTION_WORDS; index = index + 1) begin
        if (word_index == WORD_DESC_ACTION + index[WORD_BITS-1:0] ||
            word_index == WORD_CPL_ACTION + index[WORD_BITS-1:0]) begin
          reg_mapped = 1'b1;
        end
      end
    end
  endfunction

  // One-hot read select of a word offset, none where the offset is unmapped
  function automatic [RD_SELECTS-1:0] read_select;
    input [WORD_BITS-1:0] word_index;
    reg [DEM_AXI_ADDR_BITS-1:0] offset;
    integer index;
    begin
      offset = dem_axi_offset(word_index);
      read_select = {RD_SELECTS{1'b0}};
      read_select[RD_ID] = (offset == OFS_ID);
      read_select[RD_BUILD] = (offset == OFS_BUILD);
      read_select[RD_GEOMETRY] = (offset == OFS_GEOMETRY);
      read_select[RD_STATUS] = (offset == OFS_STATUS);
      read_select[RD_LEVELS] = (offset == OFS_LEVELS);
      read_select[RD_IRQ_STATUS] = (offset == OFS_IRQ_STATUS);
      read_select[RD_IRQ_ENABLE] = (offset == OFS_IRQ_ENABLE);
      read_select[RD_CNT_LOOKUP] = (offset == OFS_CNT_LOOKUP);
      read_select[RD_CNT_HIT] = (offset == OFS_CNT_HIT);
      read_select[RD_CNT_MISS] = (offset == OFS_CNT_MISS);
      read_select[RD_CNT_REFUSED] = (offset == OFS_CNT_REFUSED);
      read_select[RD_SEQ] = (offset == OFS_SEQ);
      read_select[RD_DESC_OP] = (offset == OFS_DESC_OP);
      read_select[RD_DESC_ARG] = (offset == OFS_DESC_ARG);
      read_select[RD_DESC_POLY] = (offset == OFS_DESC_POLY);
      read_select[RD_DESC_INIT] = (offset == OFS_DESC_INIT);
      read_select[RD_DESC_XOROUT] = (offset == OFS_DESC_XOROUT);
      read_select[RD_CPL_INFO] = (offset == OFS_CPL_INFO);
      read_select[RD_CPL_SEQ] = (offset == OFS_CPL_SEQ);
      read_select[RD_CPL_LOC] = (offset == OFS_CPL_LOC);
      read_select[RD_CPL_MOVES] = (offset == OFS_CPL_MOVES);
      read_select[RD_CPL_WALK_SEQ] = (offset == OFS_CPL_WALK_SEQ);
      for (index = 0; index < DEM_KEY_WORDS; index = index + 1) begin
        read_select[RD_DESC_KEY+index] = (word_index == WORD_DESC_KEY + index[WORD_BITS-1:0]);
      end
      for (index = 0; index < DEM_ACTION_WORDS; index = index + 1) begin
        read_select[RD_DESC_ACTION+index] = (word_index == WORD_DESC_ACTION + index[WORD_BITS-1:0]);
        read_select[RD_CPL_ACTION+index] = (word_index == WORD_CPL_ACTION + index[WORD_BITS-1:0]);
      end
    end
  endfunction

  // Byte offsets of the decoded words
  assign cmd_wr_offset = dem_axi_offset(cmd_wr_word);
  assign cmd_aw_offset = dem_axi_offset(cmd_aw_word);
  assign cmd_ar_offset = dem_axi_offset(cmd_ar_word);

  // Learn window
  assign cmd_aw_learn = (LEARN_BUILT != 0) && (cmd_aw_offset >= OFS_LEARN_FIRST) &&
      (cmd_aw_offset <= OFS_LEARN_LAST);
  assign cmd_ar_learn = (LEARN_BUILT != 0) && (cmd_ar_offset >= OFS_LEARN_FIRST) &&
      (cmd_ar_offset <= OFS_LEARN_LAST);

  assign cmd_lrn_wr_en = cmd_wr_en && cmd_wr_learn;
  assign cmd_lrn_wr_word = cmd_wr_word;
  assign cmd_lrn_wr_data = cmd_wr_data;
  assign cmd_lrn_wr_strb = cmd_wr_strb;
  assign cmd_lrn_ar_take = cmd_ar_take;
  assign cmd_lrn_ar_word = cmd_ar_word;
  assign cmd_evt_pending = (LEARN_BUILT != 0) && (lrn_evt_level != {EVT_LEVEL_BITS{1'b0}});

  // Staged words, right-aligned and zero-padded to whole registers
  always @(*) begin
    cmd_key_span = {KEY_SPAN{1'b0}};
    cmd_key_span[DEM_KEY_BITS-1:0] = cmd_desc_key;
    cmd_action_span = {ACTION_SPAN{1'b0}};
    cmd_action_span[DEM_ACTION_BITS-1:0] = cmd_desc_action;
    cmd_cpl_action_span = {ACTION_SPAN{1'b0}};
    cmd_cpl_action_span[DEM_ACTION_BITS-1:0] = cmd_head_action;
  end

  // Composite register words
  always @(*) begin
    cmd_build_word = {DATA_BITS{1'b0}};
    cmd_build_word[BUILD_KEY_LSB+:BUILD_KEY_BITS] = BUILD_KEY;
    cmd_build_word[BUILD_ACTION_LSB+:BUILD_ACTION_BITS] = BUILD_ACTION;
    cmd_build_word[BUILD_BUCKET_LSB+:BUILD_BUCKET_BITS] = BUILD_BUCKET;
    cmd_build_word[BUILD_WAYS_LSB+:BUILD_WAYS_BITS] = BUILD_WAYS;
    cmd_build_word[BUILD_LEARN_BIT] = BUILD_LEARN;
    cmd_build_word[BUILD_STASH_LSB+:BUILD_STASH_BITS] = BUILD_STASH;

    cmd_geometry_word = {DATA_BITS{1'b0}};
    cmd_geometry_word[GEOMETRY_LATENCY_LSB+:GEOMETRY_LATENCY_BITS] = GEOMETRY_LATENCY;
    cmd_geometry_word[GEOMETRY_CMDQ_LSB+:GEOMETRY_CMDQ_BITS] = GEOMETRY_CMDQ;
    cmd_geometry_word[GEOMETRY_CPLQ_LSB+:GEOMETRY_CPLQ_BITS] = GEOMETRY_CPLQ;
    cmd_geometry_word[GEOMETRY_EVTQ_LSB+:GEOMETRY_EVTQ_BITS] = GEOMETRY_EVTQ;

    cmd_status_word = {DATA_BITS{1'b0}};
    cmd_status_word[STATUS_READY_BIT] = bkt_init_done && hash_ready;
    cmd_status_word[STATUS_BUSY_BIT] = upd_busy;
    cmd_status_word[STATUS_SPARE_LSB+:DEM_WAY_BITS] = upd_spare;
    cmd_status_word[STATUS_MIG_LSB+:DEM_MIG_BITS] = upd_mig_state;
    cmd_status_word[STATUS_FROM_LSB+:DEM_WAY_BITS] = upd_mig_from;
    cmd_status_word[STATUS_STASH_LSB+:DEM_STASH_COUNT_BITS] = key_stash_count;

    cmd_levels_word = {DATA_BITS{1'b0}};
    cmd_levels_word[LEVELS_CMDQ_LSB+:QUEUE_LEVEL_BITS] = cmd_cmdq_level;
    cmd_levels_word[LEVELS_CPLQ_LSB+:CPL_LEVEL_BITS] = cmd_cplq_level;
    if (LEARN_BUILT != 0) begin
      cmd_levels_word[LEVELS_EVTQ_LSB+:EVT_LEVEL_BITS] = lrn_evt_level;
    end

    cmd_irq_status_word = {DATA_BITS{1'b0}};
    cmd_irq_status_word[IRQ_BITS-1:0] = cmd_irq_status;
    cmd_irq_enable_word = {DATA_BITS{1'b0}};
    cmd_irq_enable_word[IRQ_BITS-1:0] = cmd_irq_enable;

    cmd_seq_word = {DATA_BITS{1'b0}};
    cmd_seq_word[DEM_SEQ_BITS-1:0] = upd_seq;

    cmd_op_word = {DATA_BITS{1'b0}};
    cmd_op_word[OP_OPCODE_LSB+:DEM_OPCODE_BITS] = cmd_desc_opcode;
    cmd_op_word[OP_TAG_LSB+:DEM_TAG_BITS] = cmd_desc_tag;

    cmd_arg_word = {DATA_BITS{1'b0}};
    cmd_arg_word[ARG_WAY_LSB+:DEM_WAY_BITS] = cmd_desc_way;
    cmd_arg_word[ARG_TO_LSB+:DEM_WAY_BITS] = cmd_desc_to;
    cmd_arg_word[ARG_DEGREE_LSB+:DEM_DEGREE_BITS] = cmd_desc_degree;
    cmd_arg_word[ARG_REFLECT_BIT] = cmd_desc_reflect;

    cmd_info_word = {DATA_BITS{1'b0}};
    cmd_info_word[INFO_TAG_LSB+:DEM_TAG_BITS] = cmd_head_tag;
    cmd_info_word[INFO_OPCODE_LSB+:DEM_OPCODE_BITS] = cmd_head_opcode;
    cmd_info_word[INFO_STATUS_LSB+:DEM_STATUS_BITS] = cmd_head_status;
    cmd_info_word[INFO_VALID_BIT] = !cmd_cplq_empty;

    cmd_cpl_seq_word = {DATA_BITS{1'b0}};
    cmd_cpl_seq_word[DEM_SEQ_BITS-1:0] = cmd_head_seq;

    cmd_walk_seq_word = {DATA_BITS{1'b0}};
    cmd_walk_seq_word[DEM_SEQ_BITS-1:0] = cmd_head_walk_seq;

    cmd_loc_word = {DATA_BITS{1'b0}};
    cmd_loc_word[LOC_BUCKET_LSB+:DEM_BUCKET_BITS] = cmd_head_bucket;
    cmd_loc_word[LOC_WAY_LSB+:DEM_WAY_BITS] = cmd_head_way;
    cmd_loc_word[LOC_SLOT_LSB+:DEM_SLOT_BITS] = cmd_head_slot;
    cmd_loc_word[LOC_STASH_INDEX_LSB+:DEM_STASH_BITS] = cmd_head_stash_index;
    cmd_loc_word[LOC_STASH_BIT] = cmd_head_stash;
  end

  // Read decode. The address is decoded as it is accepted, a cycle ahead of
  // the read, so that the read mux is a flat AND-OR of registered selects.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_rd_select   <= {RD_SELECTS{1'b0}};
      cmd_rd_learn    <= 1'b0;
      cmd_rd_unmapped <= 1'b0;
    end else if (cmd_ar_take) begin
      cmd_rd_select   <= cmd_ar_learn ? {RD_SELECTS{1'b0}} : read_select(cmd_ar_word);
      cmd_rd_learn    <= cmd_ar_learn;
      cmd_rd_unmapped <= !cmd_ar_learn && !reg_mapped(cmd_ar_word);
    end
  end

  // Read mux
  always @(*) begin
    cmd_rd_data = {DATA_BITS{1'b0}};
    cmd_rd_data = cmd_rd_data | (DEM_ID_VALUE & {DATA_BITS{cmd_rd_select[RD_ID]}});
    cmd_rd_data = cmd_rd_data | (cmd_build_word & {DATA_BITS{cmd_rd_select[RD_BUILD]}});
    cmd_rd_data = cmd_rd_data | (cmd_geometry_word & {DATA_BITS{cmd_rd_select[RD_GEOMETRY]}});
    cmd_rd_data = cmd_rd_data | (cmd_status_word & {DATA_BITS{cmd_rd_select[RD_STATUS]}});
    cmd_rd_data = cmd_rd_data | (cmd_levels_word & {DATA_BITS{cmd_rd_select[RD_LEVELS]}});
    cmd_rd_data = cmd_rd_data | (cmd_irq_status_word & {DATA_BITS{cmd_rd_select[RD_IRQ_STATUS]}});
    cmd_rd_data = cmd_rd_data | (cmd_irq_enable_word & {DATA_BITS{cmd_rd_select[RD_IRQ_ENABLE]}});
    cmd_rd_data = cmd_rd_data | (cmd_cnt_lookup & {DATA_BITS{cmd_rd_select[RD_CNT_LOOKUP]}});
    cmd_rd_data = cmd_rd_data | (cmd_cnt_hit & {DATA_BITS{cmd_rd_select[RD_CNT_HIT]}});
    cmd_rd_data = cmd_rd_data | (cmd_cnt_miss & {DATA_BITS{cmd_rd_select[RD_CNT_MISS]}});
    cmd_rd_data = cmd_rd_data | (cmd_cnt_refused & {DATA_BITS{cmd_rd_select[RD_CNT_REFUSED]}});
    cmd_rd_data = cmd_rd_data | (cmd_seq_word & {DATA_BITS{cmd_rd_select[RD_SEQ]}});
    cmd_rd_data = cmd_rd_data | (cmd_op_word & {DATA_BITS{cmd_rd_select[RD_DESC_OP]}});
    cmd_rd_data = cmd_rd_data | (cmd_arg_word & {DATA_BITS{cmd_rd_select[RD_DESC_ARG]}});
    cmd_rd_data = cmd_rd_data | (cmd_desc_poly & {DATA_BITS{cmd_rd_select[RD_DESC_POLY]}});
    cmd_rd_data = cmd_rd_data | (cmd_desc_init & {DATA_BITS{cmd_rd_select[RD_DESC_INIT]}});
    cmd_rd_data = cmd_rd_data | (cmd_desc_xorout & {DATA_BITS{cmd_rd_select[RD_DESC_XOROUT]}});
    cmd_rd_data = cmd_rd_data | (cmd_info_word & {DATA_BITS{cmd_rd_select[RD_CPL_INFO]}});
    cmd_rd_data = cmd_rd_data | (cmd_cpl_seq_word & {DATA_BITS{cmd_rd_select[RD_CPL_SEQ]}});
    cmd_rd_data = cmd_rd_data | (cmd_loc_word & {DATA_BITS{cmd_rd_select[RD_CPL_LOC]}});
    cmd_rd_data = cmd_rd_data | (cmd_head_moves & {DATA_BITS{cmd_rd_select[RD_CPL_MOVES]}});
    cmd_rd_data = cmd_rd_data | (cmd_walk_seq_word & {DATA_BITS{cmd_rd_select[RD_CPL_WALK_SEQ]}});
    for (read_word = 0; read_word < DEM_KEY_WORDS; read_word = read_word + 1) begin
      cmd_rd_data = cmd_rd_data | (cmd_key_span[read_word*DATA_BITS+:DATA_BITS] &
          {DATA_BITS{cmd_rd_select[RD_DESC_KEY+read_word]}});
    end
    for (read_word = 0; read_word < DEM_ACTION_WORDS; read_word = read_word + 1) begin
      cmd_rd_data = cmd_rd_data | (cmd_action_span[read_word*DATA_BITS+:DATA_BITS] &
          {DATA_BITS{cmd_rd_select[RD_DESC_ACTION+read_word]}});
      cmd_rd_data = cmd_rd_data | (cmd_cpl_action_span[read_word*DATA_BITS+:DATA_BITS] &
          {DATA_BITS{cmd_rd_select[RD_CPL_ACTION+read_word]}});
    end
  end

  // Read reply. The own word is registered every cycle, and the slave takes
  // it in the cycle after the perform cycle. The selects and the learn flag
  // hold until the response is taken, since no read address is accepted
  // before then.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_rd_own <= {DATA_BITS{1'b0}};
    end else begin
      cmd_rd_own <= cmd_rd_data;
    end
  end

  assign cmd_rd_reply_data  = cmd_rd_own | (lrn_rd_data & {DATA_BITS{cmd_rd_learn}});
  assign cmd_rd_reply_error = cmd_rd_learn ? lrn_rd_error : cmd_rd_unmapped;

  // Write decode. The doorbell and pop offsets, the learn window and unmapped
  // offsets are decoded as the address is accepted, which keeps the decode
  // out of the refused count's carry chain.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_wr_learn       <= 1'b0;
      cmd_wr_unmapped    <= 1'b0;
      cmd_wr_at_doorbell <= 1'b0;
      cmd_wr_at_cpl_pop  <= 1'b0;
    end else if (cmd_aw_take) begin
      cmd_wr_learn       <= cmd_aw_learn;
      cmd_wr_unmapped    <= !cmd_aw_learn && !reg_mapped(cmd_aw_word);
      cmd_wr_at_doorbell <= (cmd_aw_offset == OFS_DOORBELL);
      cmd_wr_at_cpl_pop  <= (cmd_aw_offset == OFS_CPL_POP);
    end
  end

  assign cmd_wr_doorbell = cmd_wr_en && cmd_wr_at_doorbell;
  assign cmd_refused = cmd_wr_doorbell && cmd_cmdq_full;
  assign cmd_doorbell = cmd_wr_doorbell && !cmd_cmdq_full;
  assign cmd_cpl_pop = cmd_wr_en && cmd_wr_at_cpl_pop && !cmd_cplq_empty;
  assign cmd_wr_error = cmd_wr_learn ? lrn_wr_error : (cmd_wr_unmapped || cmd_refused);

  always @(*) begin
    case (cmd_wr_offset)
      OFS_IRQ_ENABLE: cmd_wr_old = cmd_irq_enable_word;
      OFS_DESC_OP: cmd_wr_old = cmd_op_word;
      OFS_DESC_ARG: cmd_wr_old = cmd_arg_word;
      OFS_DESC_POLY: cmd_wr_old = cmd_desc_poly;
      OFS_DESC_INIT: cmd_wr_old = cmd_desc_init;
      OFS_DESC_XOROUT: cmd_wr_old = cmd_desc_xorout;
      default: cmd_wr_old = {DATA_BITS{1'b0}};
    endcase
    for (old_word = 0; old_word < DEM_KEY_WORDS; old_word = old_word + 1) begin
      if (cmd_wr_word == WORD_DESC_KEY + old_word[WORD_BITS-1:0]) begin
        cmd_wr_old = cmd_key_span[old_word*DATA_BITS+:DATA_BITS];
      end
    end
    for (old_word = 0; old_word < DEM_ACTION_WORDS; old_word = old_word + 1) begin
      if (cmd_wr_word == WORD_DESC_ACTION + old_word[WORD_BITS-1:0]) begin
        cmd_wr_old = cmd_action_span[old_word*DATA_BITS+:DATA_BITS];
      end
    end
    for (lane = 0; lane < STRB_BITS; lane = lane + 1) begin
      cmd_wr_merged[lane*LANE_BITS+:LANE_BITS] = cmd_wr_strb[lane] ?
          cmd_wr_data[lane*LANE_BITS+:LANE_BITS] : cmd_wr_old[lane*LANE_BITS+:LANE_BITS];
    end
  end

  always @(*) begin
    cmd_key_next = cmd_key_span;
    for (write_word = 0; write_word < DEM_KEY_WORDS; write_word = write_word + 1) begin
      cmd_key_write[write_word] = cmd_wr_en &&
          (cmd_wr_word == WORD_DESC_KEY + write_word[WORD_BITS-1:0]);
      if (cmd_key_write[write_word]) begin
        cmd_key_next[write_word*DATA_BITS+:DATA_BITS] = cmd_wr_merged;
      end
    end
    cmd_action_next = cmd_action_span;
    for (write_word = 0; write_word < DEM_ACTION_WORDS; write_word = write_word + 1) begin
      cmd_action_write[write_word] = cmd_wr_en &&
          (cmd_wr_word == WORD_DESC_ACTION + write_word[WORD_BITS-1:0]);
      if (cmd_action_write[write_word]) begin
        cmd_action_next[write_word*DATA_BITS+:DATA_BITS] = cmd_wr_merged;
      end
    end
  end

  // Descriptor staging
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_desc_opcode  <= {DEM_OPCODE_BITS{1'b0}};
      cmd_desc_tag     <= {DEM_TAG_BITS{1'b0}};
      cmd_desc_way     <= {DEM_WAY_BITS{1'b0}};
      cmd_desc_to      <= {DEM_WAY_BITS{1'b0}};
      cmd_desc_degree  <= {DEM_DEGREE_BITS{1'b0}};
      cmd_desc_reflect <= 1'b0;
      cmd_desc_poly    <= {DEM_CRC_BITS{1'b0}};
      cmd_desc_init    <= {DEM_CRC_BITS{1'b0}};
      cmd_desc_xorout  <= {DEM_CRC_BITS{1'b0}};
    end else if (cmd_wr_en) begin
      case (cmd_wr_offset)
        OFS_DESC_OP: begin
          cmd_desc_opcode <= cmd_wr_merged[OP_OPCODE_LSB+:DEM_OPCODE_BITS];
          cmd_desc_tag    <= cmd_wr_merged[OP_TAG_LSB+:DEM_TAG_BITS];
        end
        OFS_DESC_ARG: begin
          cmd_desc_way     <= cmd_wr_merged[ARG_WAY_LSB+:DEM_WAY_BITS];
          cmd_desc_to      <= cmd_wr_merged[ARG_TO_LSB+:DEM_WAY_BITS];
          cmd_desc_degree  <= cmd_wr_merged[ARG_DEGREE_LSB+:DEM_DEGREE_BITS];
          cmd_desc_reflect <= cmd_wr_merged[ARG_REFLECT_BIT];
        end
        OFS_DESC_POLY: cmd_desc_poly <= cmd_wr_merged;
        OFS_DESC_INIT: cmd_desc_init <= cmd_wr_merged;
        OFS_DESC_XOROUT: cmd_desc_xorout <= cmd_wr_merged;
        default: ;
      endcase
    end
  end

  // Key and action words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_desc_key <= {DEM_KEY_BITS{1'b0}};
    end else if (|cmd_key_write) begin
      cmd_desc_key <= cmd_key_next[DEM_KEY_BITS-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_desc_action <= {DEM_ACTION_BITS{1'b0}};
    end else if (|cmd_action_write) begin
      cmd_desc_action <= cmd_action_next[DEM_ACTION_BITS-1:0];
    end
  end

  // Counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_cnt_lookup  <= {COUNT_BITS{1'b0}};
      cmd_cnt_hit     <= {COUNT_BITS{1'b0}};
      cmd_cnt_miss    <= {COUNT_BITS{1'b0}};
      cmd_cnt_refused <= {COUNT_BITS{1'b0}};
    end else begin
      if (top_res_valid_o) begin
        cmd_cnt_lookup <= cmd_cnt_lookup + COUNT_ONE;
      end
      if (top_res_valid_o && top_res_hit_o) begin
        cmd_cnt_hit <= cmd_cnt_hit + COUNT_ONE;
      end
      if (top_res_valid_o && !top_res_hit_o) begin
        cmd_cnt_miss <= cmd_cnt_miss + COUNT_ONE;
      end
      if (cmd_refused) begin
        cmd_cnt_refused <= cmd_cnt_refused + COUNT_ONE;
      end
    end
  end

  // Interrupt status, enable and output
  assign cmd_error_clear = cmd_wr_en && (cmd_wr_offset == OFS_IRQ_STATUS) &&
      cmd_wr_strb[IRQ_ERROR_LANE] && cmd_wr_data[IRQ_ERROR_BIT];

  assign cmd_irq_status[IRQ_CPL_BIT] = !cmd_cplq_empty;
  assign cmd_irq_status[IRQ_EVT_BIT] = cmd_evt_pending;
  assign cmd_irq_status[IRQ_ERROR_BIT] = cmd_irq_error;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_irq_error  <= 1'b0;
      cmd_irq_enable <= {IRQ_BITS{1'b0}};
      cmd_irq        <= 1'b0;
    end else begin
      if (cmd_refused || cmd_cpl_error) begin
        cmd_irq_error <= 1'b1;
      end else if (cmd_error_clear) begin
        cmd_irq_error <= 1'b0;
      end
      if (cmd_wr_en && (cmd_wr_offset == OFS_IRQ_ENABLE)) begin
        cmd_irq_enable <= cmd_wr_merged[IRQ_BITS-1:0];
      end
      cmd_irq <= |(cmd_irq_status & cmd_irq_enable);
    end
  end

endmodule
