// Command unit of the stateful stage. A doorbell queues the staged descriptor
// together with the result of its checks. Once init is done and a completion
// entry is reserved, the queue head moves to the issue register, or is answered
// at once if it failed. The refresh walk's REFRESH is offered ahead of the
// issued operation, and we raise a slot request while either one waits.
module dem_sfu_cmd (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    cmd_irq,
    cmd_init_done,
    cmd_stamp,
    cmd_in_idle,
    cmd_slot_req,
    cmd_op_valid,
    cmd_op_kind,
    cmd_op_tag,
    cmd_op_index,
    cmd_op_clear,
    cmd_op_fill,
    cmd_op_packets,
    cmd_op_bytes,
    cmd_op_cfg,
    cmd_op_take,
    cmd_cpl_valid,
    cmd_cpl_kind,
    cmd_cpl_tag,
    cmd_cpl_stamp,
    cmd_cpl_packets,
    cmd_cpl_bytes,
    cmd_cpl_cfg,
    cmd_cpl_tc,
    cmd_cpl_tp,
    cmd_out_valid,
    cmd_out_color,
    cmd_out_metered,
    cmd_out_init
);
  `include "dem_axil.vh"
  `include "dem_sfu_defs.vh"

  localparam integer WORD_BITS = DEM_AXI_WORD_BITS;
  localparam integer STRB_BITS = DEM_AXI_STRB_BITS;
  localparam integer CMDQ_LEVEL_BITS = $clog2(SFU_CMDQ_DEPTH + 1);
  localparam integer CPLQ_LEVEL_BITS = $clog2(SFU_CPLQ_DEPTH + 1);
  localparam integer INDEX_BITS =
      (SFU_CTR_INDEX_BITS > SFU_MTR_INDEX_BITS) ? SFU_CTR_INDEX_BITS : SFU_MTR_INDEX_BITS;

  // Operation data, shared by CTR_WRITE and MTR_SET
  localparam integer OP_DATA_BITS =
      (SFU_CTR_WORD_BITS > SFU_CFG_BITS) ? SFU_CTR_WORD_BITS : SFU_CFG_BITS;
  localparam integer OD_PACKETS_LSB = 0;
  localparam integer OD_BYTES_LSB = OD_PACKETS_LSB + SFU_PKT_BITS;
  localparam integer OD_CFG_LSB = 0;

  // Completion data, shared by CTR_READ and MTR_READ
  localparam integer CPL_METER_BITS = SFU_CFG_BITS + 2 * SFU_TOKEN_BITS;
  localparam integer CPL_DATA_BITS =
      (SFU_CTR_WORD_BITS > CPL_METER_BITS) ? SFU_CTR_WORD_BITS : CPL_METER_BITS;
  localparam integer CD_PACKETS_LSB = 0;
  localparam integer CD_BYTES_LSB = CD_PACKETS_LSB + SFU_PKT_BITS;
  localparam integer CD_CFG_LSB = 0;
  localparam integer CD_TC_LSB = CD_CFG_LSB + SFU_CFG_BITS;
  localparam integer CD_TP_LSB = CD_TC_LSB + SFU_TOKEN_BITS;

  // Command queue entry
  localparam integer CQ_OPCODE_LSB = 0;
  localparam integer CQ_TAG_LSB = CQ_OPCODE_LSB + SFU_OPCODE_BITS;
  localparam integer CQ_INDEX_LSB = CQ_TAG_LSB + SFU_TAG_BITS;
  localparam integer CQ_CLEAR_BIT = CQ_INDEX_LSB + INDEX_BITS;
  localparam integer CQ_FILL_BIT = CQ_CLEAR_BIT + 1;
  localparam integer CQ_DATA_LSB = CQ_FILL_BIT + 1;
  localparam integer CQ_BAD_BIT = CQ_DATA_LSB + OP_DATA_BITS;
  localparam integer CQ_BADARG_BIT = CQ_BAD_BIT + 1;
  localparam integer CQ_BITS = CQ_BADARG_BIT + 1;

  // Answer queue entry
  localparam integer AQ_TAG_LSB = 0;
  localparam integer AQ_OPCODE_LSB = AQ_TAG_LSB + SFU_TAG_BITS;
  localparam integer AQ_STATUS_LSB = AQ_OPCODE_LSB + SFU_OPCODE_BITS;
  localparam integer AQ_BITS = AQ_STATUS_LSB + SFU_STATUS_BITS;

  // Completion queue entry
  localparam integer CP_TAG_LSB = 0;
  localparam integer CP_OPCODE_LSB = CP_TAG_LSB + SFU_TAG_BITS;
  localparam integer CP_STATUS_LSB = CP_OPCODE_LSB + SFU_OPCODE_BITS;
  localparam integer CP_STAMP_LSB = CP_STATUS_LSB + SFU_STATUS_BITS;
  localparam integer CP_DATA_LSB = CP_STAMP_LSB + SFU_STAMP_BITS;
  localparam integer CP_BITS = CP_DATA_LSB + CPL_DATA_BITS;

  // Argument limits
  localparam [SFU_DESC_INDEX_BITS:0] CTR_LIMIT = SFU_CTR_ENTRIES[SFU_DESC_INDEX_BITS:0];
  localparam [SFU_DESC_INDEX_BITS:0] MTR_LIMIT = SFU_MTR_ENTRIES[SFU_DESC_INDEX_BITS:0];
  localparam [DEM_AXI_DATA_BITS-1:0] BURST_LIMIT = SFU_BURST_MAX[DEM_AXI_DATA_BITS-1:0];

  // Completion reservations
  localparam integer OWED_BITS = CPLQ_LEVEL_BITS;
  localparam [OWED_BITS-1:0] OWED_ONE = {{(OWED_BITS - 1) {1'b0}}, 1'b1};
  localparam [CPLQ_LEVEL_BITS:0] CPLQ_LIMIT = SFU_CPLQ_DEPTH[CPLQ_LEVEL_BITS:0];

  // Slot request gap. The counter covers all but the last of the quiet
  // cycles, and the last is checked as the request flop is set.
  localparam integer GAP_BITS = $clog2(SFU_SLOT_GAP);
  localparam integer GAP_QUIET = SFU_SLOT_GAP - 2;
  localparam [GAP_BITS-1:0] GAP_FULL = GAP_QUIET[GAP_BITS-1:0];
  localparam [GAP_BITS-1:0] GAP_ONE = {{(GAP_BITS - 1) {1'b0}}, 1'b1};

  localparam [SFU_MTR_INDEX_BITS-1:0] METER_ONE = {{(SFU_MTR_INDEX_BITS - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;
  // AXI4-Lite slave
  input wire [DEM_AXI_ADDR_BITS-1:0] s_axil_awaddr;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DEM_AXI_PROT_BITS-1:0] s_axil_awprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [DEM_AXI_DATA_BITS-1:0] s_axil_wdata;
  input wire [DEM_AXI_STRB_BITS-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [DEM_AXI_RESP_BITS-1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [DEM_AXI_ADDR_BITS-1:0] s_axil_araddr;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DEM_AXI_PROT_BITS-1:0] s_axil_arprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [DEM_AXI_DATA_BITS-1:0] s_axil_rdata;
  output wire [DEM_AXI_RESP_BITS-1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire cmd_irq;
  // Accept edge ending this cycle
  input wire cmd_init_done;
  // Only the stamp's low bits place the refresh ticks.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SFU_STAMP_BITS-1:0] cmd_stamp;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire cmd_in_idle;
  output reg cmd_slot_req;
  // Offered operation
  output wire cmd_op_valid;
  output wire [SFU_KIND_BITS-1:0] cmd_op_kind;
  output wire [SFU_TAG_BITS-1:0] cmd_op_tag;
  output reg [SFU_DESC_INDEX_BITS-1:0] cmd_op_index;
  output wire cmd_op_clear;
  output wire cmd_op_fill;
  output wire [SFU_PKT_BITS-1:0] cmd_op_packets;
  output wire [SFU_BYTE_BITS-1:0] cmd_op_bytes;
  output wire [SFU_CFG_BITS-1:0] cmd_op_cfg;
  input wire cmd_op_take;
  // Completion from the write stage
  input wire cmd_cpl_valid;
  input wire [SFU_KIND_BITS-1:0] cmd_cpl_kind;
  input wire [SFU_TAG_BITS-1:0] cmd_cpl_tag;
  input wire [SFU_STAMP_BITS-1:0] cmd_cpl_stamp;
  input wire [SFU_PKT_BITS-1:0] cmd_cpl_packets;
  input wire [SFU_BYTE_BITS-1:0] cmd_cpl_bytes;
  input wire [SFU_CFG_BITS-1:0] cmd_cpl_cfg;
  input wire [SFU_TOKEN_BITS-1:0] cmd_cpl_tc;
  input wire [SFU_TOKEN_BITS-1:0] cmd_cpl_tp;
  // Result port for global counts
  input wire cmd_out_valid;
  input wire [SFU_COLOR_BITS-1:0] cmd_out_color;
  input wire cmd_out_metered;
  input wire cmd_out_init;

  // AXI slave to register file
  wire cmd_wr_en;
  // Only the bound checker reads the write word, because the register file
  // decodes the address as it is accepted.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_BITS-1:0] cmd_wr_word;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DEM_AXI_DATA_BITS-1:0] cmd_wr_data;
  wire [STRB_BITS-1:0] cmd_wr_strb;
  wire cmd_wr_error;
  wire [DEM_AXI_DATA_BITS-1:0] cmd_rd_reply_data;
  wire cmd_rd_reply_error;
  wire cmd_ar_take;
  wire [WORD_BITS-1:0] cmd_ar_word;
  wire cmd_aw_take;
  wire [WORD_BITS-1:0] cmd_aw_word;

  // Staged descriptor
  wire [SFU_OPCODE_BITS-1:0] cmd_desc_opcode;
  wire [SFU_TAG_BITS-1:0] cmd_desc_tag;
  wire [SFU_DESC_INDEX_BITS-1:0] cmd_desc_index;
  wire cmd_desc_clear;
  wire cmd_desc_fill;
  wire cmd_desc_enable;
  wire cmd_desc_aware;
  wire [SFU_PKT_BITS-1:0] cmd_desc_packets;
  wire [SFU_BYTE_BITS-1:0] cmd_desc_bytes;
  wire [DEM_AXI_DATA_BITS-1:0] cmd_desc_cir;
  wire [DEM_AXI_DATA_BITS-1:0] cmd_desc_pir;
  wire [DEM_AXI_DATA_BITS-1:0] cmd_desc_cbs;
  wire [DEM_AXI_DATA_BITS-1:0] cmd_desc_pbs;

  // Descriptor checks
  wire cmd_desc_known;
  wire cmd_desc_counter;
  wire cmd_desc_meter;
  wire cmd_desc_set;
  wire cmd_desc_index_bad;
  wire cmd_desc_set_bad;
  wire cmd_desc_badarg;
  reg [SFU_CFG_BITS-1:0] cmd_desc_cfg;
  reg [OP_DATA_BITS-1:0] cmd_desc_data;
  reg [CQ_BITS-1:0] cmd_cmdq_push_data;

  // Command queue
  wire cmd_doorbell;
  wire cmd_cmdq_pop;
  wire [CQ_BITS-1:0] cmd_cmdq_head;
  wire cmd_cmdq_empty;
  wire cmd_cmdq_full;
  wire [CMDQ_LEVEL_BITS-1:0] cmd_cmdq_level;
  wire [SFU_OPCODE_BITS-1:0] cmd_next_opcode;
  wire [SFU_TAG_BITS-1:0] cmd_next_tag;
  wire cmd_next_bad;
  wire [SFU_STATUS_BITS-1:0] cmd_next_status;

  // Issue register
  reg cmd_issue_valid;
  reg [SFU_KIND_BITS-1:0] cmd_issue_kind;
  reg [SFU_TAG_BITS-1:0] cmd_issue_tag;
  reg [INDEX_BITS-1:0] cmd_issue_index;
  reg cmd_issue_clear;
  reg cmd_issue_fill;
  reg [OP_DATA_BITS-1:0] cmd_issue_data;
  wire cmd_issue_take;
  wire cmd_issue_free;
  wire cmd_cpl_room;
  wire cmd_move;
  wire cmd_answer;

  // Completions owed
  reg [OWED_BITS-1:0] cmd_owed;

  // Refresh walk
  wire cmd_refresh_tick;
  reg cmd_refresh_wait;
  wire cmd_refresh_due;
  wire cmd_refresh_run;
  wire cmd_refresh_drop;
  reg [SFU_MTR_INDEX_BITS-1:0] cmd_refresh_meter;

  // Slot requests
  wire cmd_slot_quiet;
  reg [GAP_BITS-1:0] cmd_slot_gap;

  // Answer queue
  wire cmd_ansq_push;
  wire [AQ_BITS-1:0] cmd_ansq_push_data;
  wire cmd_ansq_pop;
  wire [AQ_BITS-1:0] cmd_ansq_head;
  wire cmd_ansq_empty;
  // The answer queue cannot fill, because every entry holds a reservation.
  // Only the bound checker reads its full flag and level.
  /* verilator lint_off UNUSEDSIGNAL */
  wire cmd_ansq_full;
  wire [CPLQ_LEVEL_BITS-1:0] cmd_ansq_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Completion queue
  wire cmd_cplq_push;
  reg [CP_BITS-1:0] cmd_cplq_push_data;
  wire cmd_cpl_pop;
  wire [CP_BITS-1:0] cmd_cplq_head;
  wire [CP_BITS-1:0] cmd_cplq_shown;
  wire cmd_cplq_empty;
  // Only the bound checker reads the full flag, because room is counted from
  // the level.
  /* verilator lint_off UNUSEDSIGNAL */
  wire cmd_cplq_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CPLQ_LEVEL_BITS-1:0] cmd_cplq_level;
  wire cmd_cpl_counts;
  wire cmd_cpl_meter;

  // Completion head for the registers
  wire [SFU_OPCODE_BITS-1:0] cmd_head_opcode;
  wire cmd_head_counts;
  wire cmd_head_meter;
  wire [SFU_PKT_BITS-1:0] cmd_head_packets;
  wire [SFU_BYTE_BITS-1:0] cmd_head_bytes;
  wire [SFU_CFG_BITS-1:0] cmd_head_cfg;
  wire [SFU_TOKEN_BITS-1:0] cmd_head_tc;
  wire [SFU_TOKEN_BITS-1:0] cmd_head_tp;

  // AXI slave
  dem_cmd_axil u_axil (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .cmd_wr_en(cmd_wr_en),
      .cmd_wr_word(cmd_wr_word),
      .cmd_wr_data(cmd_wr_data),
      .cmd_wr_strb(cmd_wr_strb),
      .cmd_wr_error(cmd_wr_error),
      .cmd_rd_data(cmd_rd_reply_data),
      .cmd_rd_error(cmd_rd_reply_error),
      .cmd_ar_take(cmd_ar_take),
      .cmd_ar_word(cmd_ar_word),
      .cmd_aw_take(cmd_aw_take),
      .cmd_aw_word(cmd_aw_word)
  );

  // Register file
  dem_sfu_cmd_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_wr_en(cmd_wr_en),
      .cmd_wr_data(cmd_wr_data),
      .cmd_wr_strb(cmd_wr_strb),
      .cmd_wr_error(cmd_wr_error),
      .cmd_rd_reply_data(cmd_rd_reply_data),
      .cmd_rd_reply_error(cmd_rd_reply_error),
      .cmd_ar_take(cmd_ar_take),
      .cmd_ar_word(cmd_ar_word),
      .cmd_aw_take(cmd_aw_take),
      .cmd_aw_word(cmd_aw_word),
      .cmd_desc_opcode(cmd_desc_opcode),
      .cmd_desc_tag(cmd_desc_tag),
      .cmd_desc_index(cmd_desc_index),
      .cmd_desc_clear(cmd_desc_clear),
      .cmd_desc_fill(cmd_desc_fill),
      .cmd_desc_enable(cmd_desc_enable),
      .cmd_desc_aware(cmd_desc_aware),
      .cmd_desc_packets(cmd_desc_packets),
      .cmd_desc_bytes(cmd_desc_bytes),
      .cmd_desc_cir(cmd_desc_cir),
      .cmd_desc_pir(cmd_desc_pir),
      .cmd_desc_cbs(cmd_desc_cbs),
      .cmd_desc_pbs(cmd_desc_pbs),
      .cmd_doorbell(cmd_doorbell),
      .cmd_cpl_pop(cmd_cpl_pop),
      .cmd_cmdq_full(cmd_cmdq_full),
      .cmd_cmdq_level(cmd_cmdq_level),
      .cmd_cplq_empty(cmd_cplq_empty),
      .cmd_cplq_level(cmd_cplq_level),
      .cmd_answer_error(cmd_answer),
      .cmd_refresh_drop(cmd_refresh_drop),
      .cmd_init_done(cmd_init_done),
      .cmd_refresh_due(cmd_refresh_due),
      .cmd_refresh_meter(cmd_refresh_meter),
      .cmd_head_tag(cmd_cplq_shown[CP_TAG_LSB+:SFU_TAG_BITS]),
      .cmd_head_opcode(cmd_head_opcode),
      .cmd_head_status(cmd_cplq_shown[CP_STATUS_LSB+:SFU_STATUS_BITS]),
      .cmd_head_stamp(cmd_cplq_shown[CP_STAMP_LSB+:SFU_STAMP_BITS]),
      .cmd_head_packets(cmd_head_packets),
      .cmd_head_bytes(cmd_head_bytes),
      .cmd_head_cfg(cmd_head_cfg),
      .cmd_head_tc(cmd_head_tc),
      .cmd_head_tp(cmd_head_tp),
      .cmd_out_valid(cmd_out_valid),
      .cmd_out_color(cmd_out_color),
      .cmd_out_metered(cmd_out_metered),
      .cmd_out_init(cmd_out_init),
      .cmd_irq(cmd_irq)
  );

  // Descriptor checks
  // The checks need only the descriptor, so we make them on the staging
  // registers and queue the result with it.
  assign cmd_desc_counter = (cmd_desc_opcode == SFU_OP_CTR_READ) ||
      (cmd_desc_opcode == SFU_OP_CTR_WRITE);
  assign cmd_desc_meter = (cmd_desc_opcode == SFU_OP_MTR_SET) ||
      (cmd_desc_opcode == SFU_OP_MTR_READ);
  assign cmd_desc_set = (cmd_desc_opcode == SFU_OP_MTR_SET);
  assign cmd_desc_known = cmd_desc_counter || cmd_desc_meter;

  assign cmd_desc_index_bad = (cmd_desc_counter && ({1'b0, cmd_desc_index} >= CTR_LIMIT)) ||
      (cmd_desc_meter && ({1'b0, cmd_desc_index} >= MTR_LIMIT));
  assign cmd_desc_set_bad = cmd_desc_set &&
      (((cmd_desc_cir >> SFU_RATE_BITS) != {DEM_AXI_DATA_BITS{1'b0}}) ||
       ((cmd_desc_pir >> SFU_RATE_BITS) != {DEM_AXI_DATA_BITS{1'b0}}) ||
       (cmd_desc_cbs > BURST_LIMIT) || (cmd_desc_pbs > BURST_LIMIT) ||
       (cmd_desc_pir < cmd_desc_cir));
  assign cmd_desc_badarg = cmd_desc_index_bad || cmd_desc_set_bad;

  always @(*) begin
    cmd_desc_cfg = {SFU_CFG_BITS{1'b0}};
    cmd_desc_cfg[SFU_CFG_CIR_LSB+:SFU_RATE_BITS] = cmd_desc_cir[SFU_RATE_BITS-1:0];
    cmd_desc_cfg[SFU_CFG_PIR_LSB+:SFU_RATE_BITS] = cmd_desc_pir[SFU_RATE_BITS-1:0];
    cmd_desc_cfg[SFU_CFG_CBS_LSB+:SFU_BURST_BITS] = cmd_desc_cbs[SFU_BURST_BITS-1:0];
    cmd_desc_cfg[SFU_CFG_PBS_LSB+:SFU_BURST_BITS] = cmd_desc_pbs[SFU_BURST_BITS-1:0];
    cmd_desc_cfg[SFU_CFG_ENABLE_BIT] = cmd_desc_enable;
    cmd_desc_cfg[SFU_CFG_AWARE_BIT] = cmd_desc_aware;

    cmd_desc_data = {OP_DATA_BITS{1'b0}};
    if (cmd_desc_opcode == SFU_OP_CTR_WRITE) begin
      cmd_desc_data[OD_PACKETS_LSB+:SFU_PKT_BITS] = cmd_desc_packets;
      cmd_desc_data[OD_BYTES_LSB+:SFU_BYTE_BITS]  = cmd_desc_bytes;
    end else begin
      cmd_desc_data[OD_CFG_LSB+:SFU_CFG_BITS] = cmd_desc_cfg;
    end

    cmd_cmdq_push_data = {CQ_BITS{1'b0}};
    cmd_cmdq_push_data[CQ_OPCODE_LSB+:SFU_OPCODE_BITS] = cmd_desc_opcode;
    cmd_cmdq_push_data[CQ_TAG_LSB+:SFU_TAG_BITS] = cmd_desc_tag;
    cmd_cmdq_push_data[CQ_INDEX_LSB+:INDEX_BITS] = cmd_desc_index[INDEX_BITS-1:0];
    cmd_cmdq_push_data[CQ_CLEAR_BIT] = cmd_desc_clear;
    cmd_cmdq_push_data[CQ_FILL_BIT] = cmd_desc_fill;
    cmd_cmdq_push_data[CQ_DATA_LSB+:OP_DATA_BITS] = cmd_desc_data;
    cmd_cmdq_push_data[CQ_BAD_BIT] = !cmd_desc_known || cmd_desc_badarg;
    cmd_cmdq_push_data[CQ_BADARG_BIT] = cmd_desc_known && cmd_desc_badarg;
  end

  // Command queue
  dem_fifo #(
      .WIDTH(CQ_BITS),
      .DEPTH(SFU_CMDQ_DEPTH),
      .LEVEL_BITS(CMDQ_LEVEL_BITS)
  ) u_cmdq (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(cmd_doorbell),
      .fifo_push_data(cmd_cmdq_push_data),
      .fifo_pop(cmd_cmdq_pop),
      .fifo_head(cmd_cmdq_head),
      .fifo_empty(cmd_cmdq_empty),
      .fifo_full(cmd_cmdq_full),
      .fifo_level(cmd_cmdq_level)
  );

  assign cmd_next_opcode = cmd_cmdq_head[CQ_OPCODE_LSB+:SFU_OPCODE_BITS];
  assign cmd_next_tag = cmd_cmdq_head[CQ_TAG_LSB+:SFU_TAG_BITS];
  assign cmd_next_bad = cmd_cmdq_head[CQ_BAD_BIT];
  assign cmd_next_status = cmd_cmdq_head[CQ_BADARG_BIT] ? SFU_ST_BADARG : SFU_ST_BADCMD;

  // Refresh due and offer mux
  assign cmd_refresh_tick = cmd_init_done &&
      (cmd_stamp[SFU_REFRESH_BITS-1:0] == {SFU_REFRESH_BITS{1'b0}});
  assign cmd_refresh_due = cmd_refresh_wait || cmd_refresh_tick;

  assign cmd_op_valid = cmd_refresh_due || cmd_issue_valid;
  assign cmd_op_kind = cmd_refresh_due ? SFU_KIND_REFRESH : cmd_issue_kind;
  assign cmd_op_tag = cmd_issue_tag & {SFU_TAG_BITS{!cmd_refresh_due}};
  assign cmd_op_clear = cmd_issue_clear && !cmd_refresh_due;
  assign cmd_op_fill = cmd_issue_fill && !cmd_refresh_due;
  assign cmd_op_packets = cmd_issue_data[OD_PACKETS_LSB+:SFU_PKT_BITS];
  assign cmd_op_bytes = cmd_issue_data[OD_BYTES_LSB+:SFU_BYTE_BITS];
  assign cmd_op_cfg = cmd_issue_data[OD_CFG_LSB+:SFU_CFG_BITS];

  always @(*) begin
    cmd_op_index = {SFU_DESC_INDEX_BITS{1'b0}};
    if (cmd_refresh_due) begin
      cmd_op_index[SFU_MTR_INDEX_BITS-1:0] = cmd_refresh_meter;
    end else begin
      cmd_op_index[INDEX_BITS-1:0] = cmd_issue_index;
    end
  end

  assign cmd_refresh_run  = cmd_refresh_due && cmd_op_take;
  assign cmd_issue_take   = cmd_issue_valid && !cmd_refresh_due && cmd_op_take;

  // Refresh walk
  // A tick that finds a REFRESH waiting is dropped, even when the waiting one
  // takes this cycle's slot.
  assign cmd_refresh_drop = cmd_refresh_tick && cmd_refresh_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_refresh_wait  <= 1'b0;
      cmd_refresh_meter <= {SFU_MTR_INDEX_BITS{1'b0}};
    end else begin
      cmd_refresh_wait <= cmd_refresh_due && !cmd_op_take;
      if (cmd_refresh_run) begin
        cmd_refresh_meter <= cmd_refresh_meter + METER_ONE;
      end
    end
  end

  // Issue register
  assign cmd_cpl_room = ({1'b0, cmd_cplq_level} + {1'b0, cmd_owed}) < CPLQ_LIMIT;
  assign cmd_issue_free = !cmd_issue_valid || cmd_issue_take;
  assign cmd_move = !cmd_cmdq_empty && cmd_init_done && cmd_cpl_room && cmd_issue_free;
  assign cmd_answer = cmd_move && cmd_next_bad;
  assign cmd_cmdq_pop = cmd_move;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_issue_valid <= 1'b0;
      cmd_issue_kind  <= SFU_KIND_NONE;
      cmd_issue_clear <= 1'b0;
      cmd_issue_fill  <= 1'b0;
    end else begin
      if (cmd_move) begin
        cmd_issue_valid <= !cmd_next_bad;
        cmd_issue_kind  <= cmd_next_opcode[SFU_KIND_BITS-1:0];
        cmd_issue_clear <= cmd_cmdq_head[CQ_CLEAR_BIT];
        cmd_issue_fill  <= cmd_cmdq_head[CQ_FILL_BIT];
      end else if (cmd_issue_take) begin
        cmd_issue_valid <= 1'b0;
      end
    end
  end

  // Wide fields, loaded on every move and not reset
  always @(posedge clk) begin
    if (cmd_move) begin
      cmd_issue_tag   <= cmd_next_tag;
      cmd_issue_index <= cmd_cmdq_head[CQ_INDEX_LSB+:INDEX_BITS];
      cmd_issue_data  <= cmd_cmdq_head[CQ_DATA_LSB+:OP_DATA_BITS];
    end
  end

  // Completion reservations
  // A move reserves an entry and a push returns one, so the count covers the
  // issue register, the slots in flight and the waiting answers.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_owed <= {OWED_BITS{1'b0}};
    end else if (cmd_move && !cmd_cplq_push) begin
      cmd_owed <= cmd_owed + OWED_ONE;
    end else if (!cmd_move && cmd_cplq_push) begin
      cmd_owed <= cmd_owed - OWED_ONE;
    end
  end

  // Slot requests
  assign cmd_slot_quiet = !cmd_slot_req && !cmd_in_idle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_slot_gap <= {GAP_BITS{1'b0}};
      cmd_slot_req <= 1'b0;
    end else begin
      if (!cmd_slot_quiet) begin
        cmd_slot_gap <= {GAP_BITS{1'b0}};
      end else if (cmd_slot_gap != GAP_FULL) begin
        cmd_slot_gap <= cmd_slot_gap + GAP_ONE;
      end
      cmd_slot_req <= cmd_op_valid && cmd_slot_quiet && (cmd_slot_gap == GAP_FULL);
    end
  end

  // Answer queue
  // A completion in its write cycle must enter the completion queue at once,
  // so an answer that meets one waits here, and so do the answers behind it.
  assign cmd_ansq_push = cmd_answer && (cmd_cpl_valid || !cmd_ansq_empty);
  assign cmd_ansq_pop = !cmd_cpl_valid && !cmd_ansq_empty;
  assign cmd_ansq_push_data[AQ_TAG_LSB+:SFU_TAG_BITS] = cmd_next_tag;
  assign cmd_ansq_push_data[AQ_OPCODE_LSB+:SFU_OPCODE_BITS] = cmd_next_opcode;
  assign cmd_ansq_push_data[AQ_STATUS_LSB+:SFU_STATUS_BITS] = cmd_next_status;

  dem_fifo #(
      .WIDTH(AQ_BITS),
      .DEPTH(SFU_CPLQ_DEPTH),
      .LEVEL_BITS(CPLQ_LEVEL_BITS)
  ) u_ansq (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(cmd_ansq_push),
      .fifo_push_data(cmd_ansq_push_data),
      .fifo_pop(cmd_ansq_pop),
      .fifo_head(cmd_ansq_head),
      .fifo_empty(cmd_ansq_empty),
      .fifo_full(cmd_ansq_full),
      .fifo_level(cmd_ansq_level)
  );

  // Completion queue
  assign cmd_cplq_push  = cmd_cpl_valid || !cmd_ansq_empty || cmd_answer;
  assign cmd_cpl_counts = (cmd_cpl_kind == SFU_KIND_CTR_READ);
  assign cmd_cpl_meter  = (cmd_cpl_kind == SFU_KIND_MTR_READ);

  always @(*) begin
    cmd_cplq_push_data = {CP_BITS{1'b0}};
    if (cmd_cpl_valid) begin
      cmd_cplq_push_data[CP_TAG_LSB+:SFU_TAG_BITS] = cmd_cpl_tag;
      cmd_cplq_push_data[CP_OPCODE_LSB+:SFU_KIND_BITS] = cmd_cpl_kind;
      cmd_cplq_push_data[CP_STATUS_LSB+:SFU_STATUS_BITS] = SFU_ST_OK;
      cmd_cplq_push_data[CP_STAMP_LSB+:SFU_STAMP_BITS] = cmd_cpl_stamp;
      if (cmd_cpl_counts) begin
        cmd_cplq_push_data[CP_DATA_LSB+CD_PACKETS_LSB+:SFU_PKT_BITS] = cmd_cpl_packets;
        cmd_cplq_push_data[CP_DATA_LSB+CD_BYTES_LSB+:SFU_BYTE_BITS]  = cmd_cpl_bytes;
      end
      if (cmd_cpl_meter) begin
        cmd_cplq_push_data[CP_DATA_LSB+CD_CFG_LSB+:SFU_CFG_BITS]  = cmd_cpl_cfg;
        cmd_cplq_push_data[CP_DATA_LSB+CD_TC_LSB+:SFU_TOKEN_BITS] = cmd_cpl_tc;
        cmd_cplq_push_data[CP_DATA_LSB+CD_TP_LSB+:SFU_TOKEN_BITS] = cmd_cpl_tp;
      end
    end else if (!cmd_ansq_empty) begin
      cmd_cplq_push_data[CP_TAG_LSB+:SFU_TAG_BITS] = cmd_ansq_head[AQ_TAG_LSB+:SFU_TAG_BITS];
      cmd_cplq_push_data[CP_OPCODE_LSB+:SFU_OPCODE_BITS] =
          cmd_ansq_head[AQ_OPCODE_LSB+:SFU_OPCODE_BITS];
      cmd_cplq_push_data[CP_STATUS_LSB+:SFU_STATUS_BITS] =
          cmd_ansq_head[AQ_STATUS_LSB+:SFU_STATUS_BITS];
    end else begin
      cmd_cplq_push_data[CP_TAG_LSB+:SFU_TAG_BITS] = cmd_next_tag;
      cmd_cplq_push_data[CP_OPCODE_LSB+:SFU_OPCODE_BITS] = cmd_next_opcode;
      cmd_cplq_push_data[CP_STATUS_LSB+:SFU_STATUS_BITS] = cmd_next_status;
    end
  end

  dem_fifo #(
      .WIDTH(CP_BITS),
      .DEPTH(SFU_CPLQ_DEPTH),
      .LEVEL_BITS(CPLQ_LEVEL_BITS)
  ) u_cplq (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(cmd_cplq_push),
      .fifo_push_data(cmd_cplq_push_data),
      .fifo_pop(cmd_cpl_pop),
      .fifo_head(cmd_cplq_head),
      .fifo_empty(cmd_cplq_empty),
      .fifo_full(cmd_cplq_full),
      .fifo_level(cmd_cplq_level)
  );

  // Head fields, zero where they do not apply
  assign cmd_cplq_shown = cmd_cplq_head & {CP_BITS{!cmd_cplq_empty}};
  assign cmd_head_opcode = cmd_cplq_shown[CP_OPCODE_LSB+:SFU_OPCODE_BITS];
  assign cmd_head_counts = (cmd_head_opcode == SFU_OP_CTR_READ);
  assign cmd_head_meter = (cmd_head_opcode == SFU_OP_MTR_READ);
  assign cmd_head_packets = cmd_cplq_shown[CP_DATA_LSB+CD_PACKETS_LSB+:SFU_PKT_BITS] &
      {SFU_PKT_BITS{cmd_head_counts}};
  assign cmd_head_bytes = cmd_cplq_shown[CP_DATA_LSB+CD_BYTES_LSB+:SFU_BYTE_BITS] &
      {SFU_BYTE_BITS{cmd_head_counts}};
  assign cmd_head_cfg = cmd_cplq_shown[CP_DATA_LSB+CD_CFG_LSB+:SFU_CFG_BITS] &
      {SFU_CFG_BITS{cmd_head_meter}};
  assign cmd_head_tc = cmd_cplq_shown[CP_DATA_LSB+CD_TC_LSB+:SFU_TOKEN_BITS] &
      {SFU_TOKEN_BITS{cmd_head_meter}};
  assign cmd_head_tp = cmd_cplq_shown[CP_DATA_LSB+CD_TP_LSB+:SFU_TOKEN_BITS] &
      {SFU_TOKEN_BITS{cmd_head_meter}};

endmodule
