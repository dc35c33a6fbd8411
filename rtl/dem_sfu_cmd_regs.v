// Register file of the stateful stage's command unit, with the global counts
// and the interrupt flop. We decode each address into one-hot selects as the
// AXI slave accepts it, so a read is a flat AND-OR of registered selects and a
// write looks only at its own select bit. The read word is registered in the
// perform cycle and handed to the slave in the next.
module dem_sfu_cmd_regs (
    clk,
    rst_n,
    cmd_wr_en,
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
    cmd_desc_index,
    cmd_desc_clear,
    cmd_desc_fill,
    cmd_desc_enable,
    cmd_desc_aware,
    cmd_desc_packets,
    cmd_desc_bytes,
    cmd_desc_cir,
    cmd_desc_pir,
    cmd_desc_cbs,
    cmd_desc_pbs,
    cmd_doorbell,
    cmd_cpl_pop,
    cmd_cmdq_full,
    cmd_cmdq_level,
    cmd_cplq_empty,
    cmd_cplq_level,
    cmd_answer_error,
    cmd_refresh_drop,
    cmd_init_done,
    cmd_refresh_due,
    cmd_refresh_meter,
    cmd_head_tag,
    cmd_head_opcode,
    cmd_head_status,
    cmd_head_stamp,
    cmd_head_packets,
    cmd_head_bytes,
    cmd_head_cfg,
    cmd_head_tc,
    cmd_head_tp,
    cmd_out_valid,
    cmd_out_color,
    cmd_out_metered,
    cmd_out_init,
    cmd_irq
);
  `include "dem_axil.vh"
  `include "dem_sfu_defs.vh"

  localparam integer WORD_BITS = DEM_AXI_WORD_BITS;
  localparam integer DATA_BITS = DEM_AXI_DATA_BITS;
  localparam integer STRB_BITS = DEM_AXI_STRB_BITS;
  localparam integer LANE_BITS = DEM_AXI_LANE_BITS;
  localparam integer WIDE_BITS = 2 * DATA_BITS;
  localparam integer CMDQ_LEVEL_BITS = $clog2(SFU_CMDQ_DEPTH + 1);
  localparam integer CPLQ_LEVEL_BITS = $clog2(SFU_CPLQ_DEPTH + 1);
  localparam integer COUNT_BITS = 32;
  localparam integer HALF_BITS = SFU_GLOBAL_CNT_BITS / 2;
  localparam [COUNT_BITS-1:0] COUNT_ONE = {{(COUNT_BITS - 1) {1'b0}}, 1'b1};

  // Register offsets
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_ID = 12'h000;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_BUILD = 12'h004;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_GEOMETRY = 12'h008;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_STATUS = 12'h010;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_LEVELS = 12'h014;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_IRQ_STATUS = 12'h018;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_IRQ_ENABLE = 12'h01C;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_CNT_REFUSED = 12'h020;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_CNT_REFRESH_DROP = 12'h024;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_CNT_FIRST = 12'h040;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_DESC_FIRST = 12'h100;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_DOORBELL = 12'h180;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_CPL_FIRST = 12'h200;
  localparam [WORD_BITS-1:0] WORD_CNT_FIRST =
      OFS_CNT_FIRST[DEM_AXI_ADDR_BITS-1:DEM_AXI_OFFSET_BITS];
  localparam [WORD_BITS-1:0] WORD_DESC_FIRST =
      OFS_DESC_FIRST[DEM_AXI_ADDR_BITS-1:DEM_AXI_OFFSET_BITS];
  localparam [WORD_BITS-1:0] WORD_CPL_FIRST =
      OFS_CPL_FIRST[DEM_AXI_ADDR_BITS-1:DEM_AXI_OFFSET_BITS];

  // Select bits, one per register word
  localparam integer COUNTS = 4;
  localparam integer CNT_WORDS = 2 * COUNTS;
  localparam integer DESC_WORDS = 10;
  localparam integer CPL_WORDS = 16;
  localparam integer SEL_ID = 0;
  localparam integer SEL_BUILD = 1;
  localparam integer SEL_GEOMETRY = 2;
  localparam integer SEL_STATUS = 3;
  localparam integer SEL_LEVELS = 4;
  localparam integer SEL_IRQ_STATUS = 5;
  localparam integer SEL_IRQ_ENABLE = 6;
  localparam integer SEL_CNT_REFUSED = 7;
  localparam integer SEL_CNT_REFRESH_DROP = 8;
  localparam integer SEL_DOORBELL = 9;
  localparam integer SEL_CNT_FIRST = 10;
  localparam integer SEL_DESC_FIRST = SEL_CNT_FIRST + CNT_WORDS;
  localparam integer SEL_CPL_FIRST = SEL_DESC_FIRST + DESC_WORDS;
  localparam integer SELECTS = SEL_CPL_FIRST + CPL_WORDS;

  localparam integer SEL_DESC_OP = SEL_DESC_FIRST + 0;
  localparam integer SEL_DESC_INDEX = SEL_DESC_FIRST + 1;
  localparam integer SEL_DESC_PKTS_LO = SEL_DESC_FIRST + 2;
  localparam integer SEL_DESC_PKTS_HI = SEL_DESC_FIRST + 3;
  localparam integer SEL_DESC_BYTES_LO = SEL_DESC_FIRST + 4;
  localparam integer SEL_DESC_BYTES_HI = SEL_DESC_FIRST + 5;
  localparam integer SEL_DESC_CIR = SEL_DESC_FIRST + 6;
  localparam integer SEL_DESC_PIR = SEL_DESC_FIRST + 7;
  localparam integer SEL_DESC_CBS = SEL_DESC_FIRST + 8;
  localparam integer SEL_DESC_PBS = SEL_DESC_FIRST + 9;
  localparam integer SEL_CPL_INFO = SEL_CPL_FIRST + 0;
  localparam integer SEL_CPL_STAMP = SEL_CPL_FIRST + 1;
  localparam integer SEL_CPL_PKTS_LO = SEL_CPL_FIRST + 2;
  localparam integer SEL_CPL_BYTES_LO = SEL_CPL_FIRST + 4;
  localparam integer SEL_CPL_CIR = SEL_CPL_FIRST + 6;
  localparam integer SEL_CPL_PIR = SEL_CPL_FIRST + 7;
  localparam integer SEL_CPL_CBS = SEL_CPL_FIRST + 8;
  localparam integer SEL_CPL_PBS = SEL_CPL_FIRST + 9;
  localparam integer SEL_CPL_MTR_FLAGS = SEL_CPL_FIRST + 10;
  localparam integer SEL_CPL_TC_LO = SEL_CPL_FIRST + 11;
  localparam integer SEL_CPL_TP_LO = SEL_CPL_FIRST + 13;
  localparam integer SEL_CPL_POP = SEL_CPL_FIRST + 15;

  // Global counts in register order
  localparam integer COUNT_GREEN = 0;
  localparam integer COUNT_YELLOW = 1;
  localparam integer COUNT_RED = 2;
  localparam integer COUNT_INIT = 3;

  // Field positions
  localparam integer BUILD_CTR_LSB = 0;
  localparam integer BUILD_MTR_LSB = 8;
  localparam integer BUILD_TS_LSB = 16;
  localparam integer BUILD_REFRESH_LSB = 24;
  localparam integer BUILD_INDEX_BITS = 5;
  localparam integer BUILD_TS_BITS = 6;
  localparam integer GEOMETRY_LATENCY_LSB = 0;
  localparam integer GEOMETRY_LATENCY_BITS = 5;
  localparam integer GEOMETRY_CMDQ_LSB = 8;
  localparam integer GEOMETRY_CMDQ_BITS = 4;
  localparam integer GEOMETRY_CPLQ_LSB = 12;
  localparam integer GEOMETRY_CPLQ_BITS = 8;
  localparam integer STATUS_INIT_BIT = 0;
  localparam integer STATUS_REFRESH_BIT = 1;
  localparam integer STATUS_METER_LSB = 16;
  localparam integer LEVELS_CMDQ_LSB = 0;
  localparam integer LEVELS_CPLQ_LSB = 8;
  localparam integer IRQ_CPL_BIT = 0;
  localparam integer IRQ_ERROR_BIT = 1;
  localparam integer IRQ_ERROR_LANE = 0;
  localparam integer IRQ_BITS = 2;
  localparam integer OP_OPCODE_LSB = 0;
  localparam integer OP_TAG_LSB = 16;
  localparam integer INDEX_CLEAR_BIT = 16;
  localparam integer INDEX_FILL_BIT = 17;
  localparam integer INDEX_ENABLE_BIT = 18;
  localparam integer INDEX_AWARE_BIT = 19;
  localparam integer INFO_TAG_LSB = 0;
  localparam integer INFO_OPCODE_LSB = 16;
  localparam integer INFO_STATUS_LSB = 24;
  localparam integer INFO_VALID_BIT = 31;
  localparam integer FLAGS_ENABLE_BIT = 0;
  localparam integer FLAGS_AWARE_BIT = 1;

  // Descriptor words, from the descriptor's first select
  localparam integer DESC_OP_LSB = (SEL_DESC_OP - SEL_DESC_FIRST) * DATA_BITS;
  localparam integer DESC_INDEX_LSB = (SEL_DESC_INDEX - SEL_DESC_FIRST) * DATA_BITS;
  localparam integer DESC_PKTS_LSB = (SEL_DESC_PKTS_LO - SEL_DESC_FIRST) * DATA_BITS;
  localparam integer DESC_BYTES_LSB = (SEL_DESC_BYTES_LO - SEL_DESC_FIRST) * DATA_BITS;
  localparam integer DESC_CIR_LSB = (SEL_DESC_CIR - SEL_DESC_FIRST) * DATA_BITS;
  localparam integer DESC_PIR_LSB = (SEL_DESC_PIR - SEL_DESC_FIRST) * DATA_BITS;
  localparam integer DESC_CBS_LSB = (SEL_DESC_CBS - SEL_DESC_FIRST) * DATA_BITS;
  localparam integer DESC_PBS_LSB = (SEL_DESC_PBS - SEL_DESC_FIRST) * DATA_BITS;

  localparam [BUILD_INDEX_BITS-1:0] BUILD_CTR = SFU_CTR_INDEX_BITS[BUILD_INDEX_BITS-1:0];
  localparam [BUILD_INDEX_BITS-1:0] BUILD_MTR = SFU_MTR_INDEX_BITS[BUILD_INDEX_BITS-1:0];
  localparam [BUILD_TS_BITS-1:0] BUILD_TS = SFU_TS_BITS[BUILD_TS_BITS-1:0];
  localparam [BUILD_INDEX_BITS-1:0] BUILD_REFRESH = SFU_REFRESH_BITS[BUILD_INDEX_BITS-1:0];
  localparam [GEOMETRY_LATENCY_BITS-1:0] GEOMETRY_LATENCY = SFU_LATENCY[GEOMETRY_LATENCY_BITS-1:0];
  localparam [GEOMETRY_CMDQ_BITS-1:0] GEOMETRY_CMDQ = SFU_CMDQ_DEPTH[GEOMETRY_CMDQ_BITS-1:0];
  localparam [GEOMETRY_CPLQ_BITS-1:0] GEOMETRY_CPLQ = SFU_CPLQ_DEPTH[GEOMETRY_CPLQ_BITS-1:0];

  input wire clk;
  input wire rst_n;
  // Register access
  input wire cmd_wr_en;
  input wire [DATA_BITS-1:0] cmd_wr_data;
  input wire [STRB_BITS-1:0] cmd_wr_strb;
  output wire cmd_wr_error;
  output wire [DATA_BITS-1:0] cmd_rd_reply_data;
  output wire cmd_rd_reply_error;
  input wire cmd_ar_take;
  input wire [WORD_BITS-1:0] cmd_ar_word;
  input wire cmd_aw_take;
  input wire [WORD_BITS-1:0] cmd_aw_word;
  // Staged descriptor
  output reg [SFU_OPCODE_BITS-1:0] cmd_desc_opcode;
  output reg [SFU_TAG_BITS-1:0] cmd_desc_tag;
  output reg [SFU_DESC_INDEX_BITS-1:0] cmd_desc_index;
  output reg cmd_desc_clear;
  output reg cmd_desc_fill;
  output reg cmd_desc_enable;
  output reg cmd_desc_aware;
  output wire [SFU_PKT_BITS-1:0] cmd_desc_packets;
  output wire [SFU_BYTE_BITS-1:0] cmd_desc_bytes;
  output reg [DATA_BITS-1:0] cmd_desc_cir;
  output reg [DATA_BITS-1:0] cmd_desc_pir;
  output reg [DATA_BITS-1:0] cmd_desc_cbs;
  output reg [DATA_BITS-1:0] cmd_desc_pbs;
  // Queue control
  output wire cmd_doorbell;
  output wire cmd_cpl_pop;
  input wire cmd_cmdq_full;
  input wire [CMDQ_LEVEL_BITS-1:0] cmd_cmdq_level;
  input wire cmd_cplq_empty;
  input wire [CPLQ_LEVEL_BITS-1:0] cmd_cplq_level;
  // Answer and drop events
  input wire cmd_answer_error;
  input wire cmd_refresh_drop;
  // Status
  input wire cmd_init_done;
  input wire cmd_refresh_due;
  input wire [SFU_MTR_INDEX_BITS-1:0] cmd_refresh_meter;
  // Completion head, zero where not applicable
  input wire [SFU_TAG_BITS-1:0] cmd_head_tag;
  input wire [SFU_OPCODE_BITS-1:0] cmd_head_opcode;
  input wire [SFU_STATUS_BITS-1:0] cmd_head_status;
  input wire [SFU_STAMP_BITS-1:0] cmd_head_stamp;
  input wire [SFU_PKT_BITS-1:0] cmd_head_packets;
  input wire [SFU_BYTE_BITS-1:0] cmd_head_bytes;
  input wire [SFU_CFG_BITS-1:0] cmd_head_cfg;
  input wire [SFU_TOKEN_BITS-1:0] cmd_head_tc;
  input wire [SFU_TOKEN_BITS-1:0] cmd_head_tp;
  // Result port for global counts
  input wire cmd_out_valid;
  input wire [SFU_COLOR_BITS-1:0] cmd_out_color;
  input wire cmd_out_metered;
  input wire cmd_out_init;
  // Interrupt
  output reg cmd_irq;

  // Full-width count staging
  reg [WIDE_BITS-1:0] cmd_desc_pkts_wide;
  reg [WIDE_BITS-1:0] cmd_desc_bytes_wide;

  reg [COUNT_BITS-1:0] cmd_cnt_refused;
  reg [COUNT_BITS-1:0] cmd_cnt_refresh_drop;
  reg cmd_irq_error;
  reg [IRQ_BITS-1:0] cmd_irq_enable;
  wire [IRQ_BITS-1:0] cmd_irq_status;

  // Global counts
  wire [COUNTS-1:0] cmd_count_inc;
  wire [COUNTS-1:0] cmd_count_latch;
  wire [COUNTS*HALF_BITS-1:0] cmd_count_low;
  wire [COUNTS*HALF_BITS-1:0] cmd_count_held;

  // Register words
  reg [DATA_BITS-1:0] cmd_irq_enable_word;
  reg [DESC_WORDS*DATA_BITS-1:0] cmd_desc_words;
  reg [WIDE_BITS-1:0] cmd_head_packets_wide;
  reg [WIDE_BITS-1:0] cmd_head_bytes_wide;
  reg [WIDE_BITS-1:0] cmd_head_tc_wide;
  reg [WIDE_BITS-1:0] cmd_head_tp_wide;
  reg [SELECTS*DATA_BITS-1:0] cmd_rd_words;

  // Decode and access
  reg [SELECTS-1:0] cmd_rd_select;
  reg cmd_rd_unmapped;
  reg cmd_rd_perform;
  reg [DATA_BITS-1:0] cmd_rd_data;
  reg [DATA_BITS-1:0] cmd_rd_own;
  reg [SELECTS-1:0] cmd_wr_select;
  reg cmd_wr_unmapped;
  wire [SELECTS-1:0] cmd_wr_hit;
  reg [DATA_BITS-1:0] cmd_wr_old;
  reg [DATA_BITS-1:0] cmd_wr_merged;
  wire cmd_refused;
  wire cmd_error_clear;

  integer read_word;
  integer old_word;
  integer lane;

  genvar count;

  // One-hot select, zero if unmapped
  function automatic [SELECTS-1:0] reg_select;
    input [WORD_BITS-1:0] word_index;
    reg [DEM_AXI_ADDR_BITS-1:0] offset;
    integer index;
    begin
      offset = {word_index, {DEM_AXI_OFFSET_BITS{1'b0}}};
      reg_select = {SELECTS{1'b0}};
      reg_select[SEL_ID] = (offset == OFS_ID);
      reg_select[SEL_BUILD] = (offset == OFS_BUILD);
      reg_select[SEL_GEOMETRY] = (offset == OFS_GEOMETRY);
      reg_select[SEL_STATUS] = (offset == OFS_STATUS);
      reg_select[SEL_LEVELS] = (offset == OFS_LEVELS);
      reg_select[SEL_IRQ_STATUS] = (offset == OFS_IRQ_STATUS);
      reg_select[SEL_IRQ_ENABLE] = (offset == OFS_IRQ_ENABLE);
      reg_select[SEL_CNT_REFUSED] = (offset == OFS_CNT_REFUSED);
      reg_select[SEL_CNT_REFRESH_DROP] = (offset == OFS_CNT_REFRESH_DROP);
      reg_select[SEL_DOORBELL] = (offset == OFS_DOORBELL);
      for (index = 0; index < CNT_WORDS; index = index + 1) begin
        reg_select[SEL_CNT_FIRST+index] = (word_index == WORD_CNT_FIRST + index[WORD_BITS-1:0]);
      end
      for (index = 0; index < DESC_WORDS; index = index + 1) begin
        reg_select[SEL_DESC_FIRST+index] = (word_index == WORD_DESC_FIRST + index[WORD_BITS-1:0]);
      end
      for (index = 0; index < CPL_WORDS; index = index + 1) begin
        reg_select[SEL_CPL_FIRST+index] = (word_index == WORD_CPL_FIRST + index[WORD_BITS-1:0]);
      end
    end
  endfunction

  // Read decode at address accept
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_rd_select   <= {SELECTS{1'b0}};
      cmd_rd_unmapped <= 1'b0;
      cmd_rd_perform  <= 1'b0;
    end else begin
      cmd_rd_perform <= cmd_ar_take;
      if (cmd_ar_take) begin
        cmd_rd_select   <= reg_select(cmd_ar_word);
        cmd_rd_unmapped <= (reg_select(cmd_ar_word) == {SELECTS{1'b0}});
      end
    end
  end

  // Write decode at address accept
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_wr_select   <= {SELECTS{1'b0}};
      cmd_wr_unmapped <= 1'b0;
    end else if (cmd_aw_take) begin
      cmd_wr_select   <= reg_select(cmd_aw_word);
      cmd_wr_unmapped <= (reg_select(cmd_aw_word) == {SELECTS{1'b0}});
    end
  end

  assign cmd_wr_hit = cmd_wr_select & {SELECTS{cmd_wr_en}};

  // Register words
  always @(*) begin
    cmd_irq_enable_word = {DATA_BITS{1'b0}};
    cmd_irq_enable_word[IRQ_BITS-1:0] = cmd_irq_enable;

    cmd_desc_words = {(DESC_WORDS * DATA_BITS) {1'b0}};
    cmd_desc_words[DESC_OP_LSB+OP_OPCODE_LSB+:SFU_OPCODE_BITS] = cmd_desc_opcode;
    cmd_desc_words[DESC_OP_LSB+OP_TAG_LSB+:SFU_TAG_BITS] = cmd_desc_tag;
    cmd_desc_words[DESC_INDEX_LSB+:SFU_DESC_INDEX_BITS] = cmd_desc_index;
    cmd_desc_words[DESC_INDEX_LSB+INDEX_CLEAR_BIT] = cmd_desc_clear;
    cmd_desc_words[DESC_INDEX_LSB+INDEX_FILL_BIT] = cmd_desc_fill;
    cmd_desc_words[DESC_INDEX_LSB+INDEX_ENABLE_BIT] = cmd_desc_enable;
    cmd_desc_words[DESC_INDEX_LSB+INDEX_AWARE_BIT] = cmd_desc_aware;
    cmd_desc_words[DESC_PKTS_LSB+:WIDE_BITS] = cmd_desc_pkts_wide;
    cmd_desc_words[DESC_BYTES_LSB+:WIDE_BITS] = cmd_desc_bytes_wide;
    cmd_desc_words[DESC_CIR_LSB+:DATA_BITS] = cmd_desc_cir;
    cmd_desc_words[DESC_PIR_LSB+:DATA_BITS] = cmd_desc_pir;
    cmd_desc_words[DESC_CBS_LSB+:DATA_BITS] = cmd_desc_cbs;
    cmd_desc_words[DESC_PBS_LSB+:DATA_BITS] = cmd_desc_pbs;

    cmd_head_packets_wide = {WIDE_BITS{1'b0}};
    cmd_head_packets_wide[SFU_PKT_BITS-1:0] = cmd_head_packets;
    cmd_head_bytes_wide = {WIDE_BITS{1'b0}};
    cmd_head_bytes_wide[SFU_BYTE_BITS-1:0] = cmd_head_bytes;
    cmd_head_tc_wide = {WIDE_BITS{1'b0}};
    cmd_head_tc_wide[SFU_TOKEN_BITS-1:0] = cmd_head_tc;
    cmd_head_tp_wide = {WIDE_BITS{1'b0}};
    cmd_head_tp_wide[SFU_TOKEN_BITS-1:0] = cmd_head_tp;
  end

  always @(*) begin
    cmd_rd_words = {(SELECTS * DATA_BITS) {1'b0}};
    cmd_rd_words[SEL_ID*DATA_BITS+:DATA_BITS] = SFU_ID_VALUE;

    cmd_rd_words[SEL_BUILD*DATA_BITS+BUILD_CTR_LSB+:BUILD_INDEX_BITS] = BUILD_CTR;
    cmd_rd_words[SEL_BUILD*DATA_BITS+BUILD_MTR_LSB+:BUILD_INDEX_BITS] = BUILD_MTR;
    cmd_rd_words[SEL_BUILD*DATA_BITS+BUILD_TS_LSB+:BUILD_TS_BITS] = BUILD_TS;
    cmd_rd_words[SEL_BUILD*DATA_BITS+BUILD_REFRESH_LSB+:BUILD_INDEX_BITS] = BUILD_REFRESH;

    cmd_rd_words[SEL_GEOMETRY*DATA_BITS+GEOMETRY_LATENCY_LSB+:GEOMETRY_LATENCY_BITS] =
        GEOMETRY_LATENCY;
    cmd_rd_words[SEL_GEOMETRY*DATA_BITS+GEOMETRY_CMDQ_LSB+:GEOMETRY_CMDQ_BITS] = GEOMETRY_CMDQ;
    cmd_rd_words[SEL_GEOMETRY*DATA_BITS+GEOMETRY_CPLQ_LSB+:GEOMETRY_CPLQ_BITS] = GEOMETRY_CPLQ;

    cmd_rd_words[SEL_STATUS*DATA_BITS+STATUS_INIT_BIT] = cmd_init_done;
    cmd_rd_words[SEL_STATUS*DATA_BITS+STATUS_REFRESH_BIT] = cmd_refresh_due;
    cmd_rd_words[SEL_STATUS*DATA_BITS+STATUS_METER_LSB+:SFU_MTR_INDEX_BITS] = cmd_refresh_meter;

    cmd_rd_words[SEL_LEVELS*DATA_BITS+LEVELS_CMDQ_LSB+:CMDQ_LEVEL_BITS] = cmd_cmdq_level;
    cmd_rd_words[SEL_LEVELS*DATA_BITS+LEVELS_CPLQ_LSB+:CPLQ_LEVEL_BITS] = cmd_cplq_level;

    cmd_rd_words[SEL_IRQ_STATUS*DATA_BITS+:IRQ_BITS] = cmd_irq_status;
    cmd_rd_words[SEL_IRQ_ENABLE*DATA_BITS+:DATA_BITS] = cmd_irq_enable_word;
    cmd_rd_words[SEL_CNT_REFUSED*DATA_BITS+:DATA_BITS] = cmd_cnt_refused;
    cmd_rd_words[SEL_CNT_REFRESH_DROP*DATA_BITS+:DATA_BITS] = cmd_cnt_refresh_drop;

    for (read_word = 0; read_word < COUNTS; read_word = read_word + 1) begin
      cmd_rd_words[(SEL_CNT_FIRST+2*read_word)*DATA_BITS+:DATA_BITS] =
          cmd_count_low[read_word*HALF_BITS+:HALF_BITS];
      cmd_rd_words[(SEL_CNT_FIRST+2*read_word+1)*DATA_BITS+:DATA_BITS] =
          cmd_count_held[read_word*HALF_BITS+:HALF_BITS];
    end

    cmd_rd_words[SEL_DESC_FIRST*DATA_BITS+:DESC_WORDS*DATA_BITS] = cmd_desc_words;

    cmd_rd_words[SEL_CPL_INFO*DATA_BITS+INFO_TAG_LSB+:SFU_TAG_BITS] = cmd_head_tag;
    cmd_rd_words[SEL_CPL_INFO*DATA_BITS+INFO_OPCODE_LSB+:SFU_OPCODE_BITS] = cmd_head_opcode;
    cmd_rd_words[SEL_CPL_INFO*DATA_BITS+INFO_STATUS_LSB+:SFU_STATUS_BITS] = cmd_head_status;
    cmd_rd_words[SEL_CPL_INFO*DATA_BITS+INFO_VALID_BIT] = !cmd_cplq_empty;
    cmd_rd_words[SEL_CPL_STAMP*DATA_BITS+:SFU_STAMP_BITS] = cmd_head_stamp;
    cmd_rd_words[SEL_CPL_PKTS_LO*DATA_BITS+:WIDE_BITS] = cmd_head_packets_wide;
    cmd_rd_words[SEL_CPL_BYTES_LO*DATA_BITS+:WIDE_BITS] = cmd_head_bytes_wide;
    cmd_rd_words[SEL_CPL_CIR*DATA_BITS+:SFU_RATE_BITS] =
        cmd_head_cfg[SFU_CFG_CIR_LSB+:SFU_RATE_BITS];
    cmd_rd_words[SEL_CPL_PIR*DATA_BITS+:SFU_RATE_BITS] =
        cmd_head_cfg[SFU_CFG_PIR_LSB+:SFU_RATE_BITS];
    cmd_rd_words[SEL_CPL_CBS*DATA_BITS+:SFU_BURST_BITS] =
        cmd_head_cfg[SFU_CFG_CBS_LSB+:SFU_BURST_BITS];
    cmd_rd_words[SEL_CPL_PBS*DATA_BITS+:SFU_BURST_BITS] =
        cmd_head_cfg[SFU_CFG_PBS_LSB+:SFU_BURST_BITS];
    cmd_rd_words[SEL_CPL_MTR_FLAGS*DATA_BITS+FLAGS_ENABLE_BIT] = cmd_head_cfg[SFU_CFG_ENABLE_BIT];
    cmd_rd_words[SEL_CPL_MTR_FLAGS*DATA_BITS+FLAGS_AWARE_BIT] = cmd_head_cfg[SFU_CFG_AWARE_BIT];
    cmd_rd_words[SEL_CPL_TC_LO*DATA_BITS+:WIDE_BITS] = cmd_head_tc_wide;
    cmd_rd_words[SEL_CPL_TP_LO*DATA_BITS+:WIDE_BITS] = cmd_head_tp_wide;
  end

  // Read mux
  always @(*) begin
    cmd_rd_data = {DATA_BITS{1'b0}};
    for (read_word = 0; read_word < SELECTS; read_word = read_word + 1) begin
      cmd_rd_data = cmd_rd_data |
          (cmd_rd_words[read_word*DATA_BITS+:DATA_BITS] & {DATA_BITS{cmd_rd_select[read_word]}});
    end
  end

  // Read reply register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_rd_own <= {DATA_BITS{1'b0}};
    end else begin
      cmd_rd_own <= cmd_rd_data;
    end
  end

  assign cmd_rd_reply_data = cmd_rd_own;
  assign cmd_rd_reply_error = cmd_rd_unmapped;

  // Doorbell, pop and write errors
  // A doorbell is refused on a queue that is full at the start of the cycle,
  // even if an operation leaves it in that cycle.
  assign cmd_refused = cmd_wr_hit[SEL_DOORBELL] && cmd_cmdq_full;
  assign cmd_doorbell = cmd_wr_hit[SEL_DOORBELL] && !cmd_cmdq_full;
  assign cmd_cpl_pop = cmd_wr_hit[SEL_CPL_POP] && !cmd_cplq_empty;
  assign cmd_wr_error = cmd_wr_unmapped || cmd_refused;

  // Byte strobe merge
  always @(*) begin
    cmd_wr_old = cmd_irq_enable_word & {DATA_BITS{cmd_wr_select[SEL_IRQ_ENABLE]}};
    for (old_word = 0; old_word < DESC_WORDS; old_word = old_word + 1) begin
      cmd_wr_old = cmd_wr_old | (cmd_desc_words[old_word*DATA_BITS+:DATA_BITS] &
          {DATA_BITS{cmd_wr_select[SEL_DESC_FIRST+old_word]}});
    end
    for (lane = 0; lane < STRB_BITS; lane = lane + 1) begin
      cmd_wr_merged[lane*LANE_BITS+:LANE_BITS] = cmd_wr_strb[lane] ?
          cmd_wr_data[lane*LANE_BITS+:LANE_BITS] : cmd_wr_old[lane*LANE_BITS+:LANE_BITS];
    end
  end

  // Descriptor staging
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_desc_opcode     <= {SFU_OPCODE_BITS{1'b0}};
      cmd_desc_tag        <= {SFU_TAG_BITS{1'b0}};
      cmd_desc_index      <= {SFU_DESC_INDEX_BITS{1'b0}};
      cmd_desc_clear      <= 1'b0;
      cmd_desc_fill       <= 1'b0;
      cmd_desc_enable     <= 1'b0;
      cmd_desc_aware      <= 1'b0;
      cmd_desc_pkts_wide  <= {WIDE_BITS{1'b0}};
      cmd_desc_bytes_wide <= {WIDE_BITS{1'b0}};
      cmd_desc_cir        <= {DATA_BITS{1'b0}};
      cmd_desc_pir        <= {DATA_BITS{1'b0}};
      cmd_desc_cbs        <= {DATA_BITS{1'b0}};
      cmd_desc_pbs        <= {DATA_BITS{1'b0}};
    end else begin
      if (cmd_wr_hit[SEL_DESC_OP]) begin
        cmd_desc_opcode <= cmd_wr_merged[OP_OPCODE_LSB+:SFU_OPCODE_BITS];
        cmd_desc_tag    <= cmd_wr_merged[OP_TAG_LSB+:SFU_TAG_BITS];
      end
      if (cmd_wr_hit[SEL_DESC_INDEX]) begin
        cmd_desc_index  <= cmd_wr_merged[SFU_DESC_INDEX_BITS-1:0];
        cmd_desc_clear  <= cmd_wr_merged[INDEX_CLEAR_BIT];
        cmd_desc_fill   <= cmd_wr_merged[INDEX_FILL_BIT];
        cmd_desc_enable <= cmd_wr_merged[INDEX_ENABLE_BIT];
        cmd_desc_aware  <= cmd_wr_merged[INDEX_AWARE_BIT];
      end
      if (cmd_wr_hit[SEL_DESC_PKTS_LO]) begin
        cmd_desc_pkts_wide[0+:DATA_BITS] <= cmd_wr_merged;
      end
      if (cmd_wr_hit[SEL_DESC_PKTS_HI]) begin
        cmd_desc_pkts_wide[DATA_BITS+:DATA_BITS] <= cmd_wr_merged;
      end
      if (cmd_wr_hit[SEL_DESC_BYTES_LO]) begin
        cmd_desc_bytes_wide[0+:DATA_BITS] <= cmd_wr_merged;
      end
      if (cmd_wr_hit[SEL_DESC_BYTES_HI]) begin
        cmd_desc_bytes_wide[DATA_BITS+:DATA_BITS] <= cmd_wr_merged;
      end
      if (cmd_wr_hit[SEL_DESC_CIR]) begin
        cmd_desc_cir <= cmd_wr_merged;
      end
      if (cmd_wr_hit[SEL_DESC_PIR]) begin
        cmd_desc_pir <= cmd_wr_merged;
      end
      if (cmd_wr_hit[SEL_DESC_CBS]) begin
        cmd_desc_cbs <= cmd_wr_merged;
      end
      if (cmd_wr_hit[SEL_DESC_PBS]) begin
        cmd_desc_pbs <= cmd_wr_merged;
      end
    end
  end

  // Counts cut to the counter widths
  assign cmd_desc_packets = cmd_desc_pkts_wide[SFU_PKT_BITS-1:0];
  assign cmd_desc_bytes   = cmd_desc_bytes_wide[SFU_BYTE_BITS-1:0];

  // Event counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_cnt_refused      <= {COUNT_BITS{1'b0}};
      cmd_cnt_refresh_drop <= {COUNT_BITS{1'b0}};
    end else begin
      if (cmd_refused) begin
        cmd_cnt_refused <= cmd_cnt_refused + COUNT_ONE;
      end
      if (cmd_refresh_drop) begin
        cmd_cnt_refresh_drop <= cmd_cnt_refresh_drop + COUNT_ONE;
      end
    end
  end

  // Global counts
  // A LO read latches HI in its perform cycle, so both halves are those from
  // before any change at the edge that ends it.
  assign cmd_count_inc[COUNT_GREEN] = cmd_out_valid && cmd_out_metered &&
      (cmd_out_color == SFU_GREEN);
  assign cmd_count_inc[COUNT_YELLOW] = cmd_out_valid && cmd_out_metered &&
      (cmd_out_color == SFU_YELLOW);
  assign cmd_count_inc[COUNT_RED] = cmd_out_valid && cmd_out_metered && (cmd_out_color == SFU_RED);
  assign cmd_count_inc[COUNT_INIT] = cmd_out_valid && cmd_out_init;

  generate
    for (count = 0; count < COUNTS; count = count + 1) begin : g_count
      assign cmd_count_latch[count] = cmd_rd_perform && cmd_rd_select[SEL_CNT_FIRST+2*count];

      dem_sfu_cmd_count u_count (
          .clk(clk),
          .rst_n(rst_n),
          .count_inc(cmd_count_inc[count]),
          .count_latch(cmd_count_latch[count]),
          .count_low(cmd_count_low[count*HALF_BITS+:HALF_BITS]),
          .count_held(cmd_count_held[count*HALF_BITS+:HALF_BITS])
      );
    end
  endgenerate

  // Interrupt
  // A new error wins over a clear of the error bit in the same cycle.
  assign cmd_error_clear = cmd_wr_hit[SEL_IRQ_STATUS] && cmd_wr_strb[IRQ_ERROR_LANE] &&
      cmd_wr_data[IRQ_ERROR_BIT];

  assign cmd_irq_status[IRQ_CPL_BIT] = !cmd_cplq_empty;
  assign cmd_irq_status[IRQ_ERROR_BIT] = cmd_irq_error;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_irq_error  <= 1'b0;
      cmd_irq_enable <= {IRQ_BITS{1'b0}};
      cmd_irq        <= 1'b0;
    end else begin
      if (cmd_refused || cmd_answer_error) begin
        cmd_irq_error <= 1'b1;
      end else if (cmd_error_clear) begin
        cmd_irq_error <= 1'b0;
      end
      if (cmd_wr_hit[SEL_IRQ_ENABLE]) begin
        cmd_irq_enable <= cmd_wr_merged[IRQ_BITS-1:0];
      end
      cmd_irq <= |(cmd_irq_status & cmd_irq_enable);
    end
  end

endmodule
