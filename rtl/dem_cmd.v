// Command unit. Software stages a descriptor in registers and rings the
// doorbell, which queues it. The head of the command queue is checked here and
// either answered at once (BADCMD, BADARG) or handed to the update engine,
// one at a time. Every completion goes into the completion queue, which keeps
// an entry in reserve for each REHASH whose answer is still owed.
module dem_cmd (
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
    cmd_op_valid,
    upd_op_ready,
    cmd_op_opcode,
    cmd_op_key,
    cmd_op_action,
    cmd_op_way,
    cmd_op_to,
    cmd_op_degree,
    cmd_op_reflect,
    cmd_op_poly,
    cmd_op_init,
    cmd_op_xorout,
    upd_cpl_valid,
    upd_cpl_rehash,
    upd_cpl_status,
    upd_cpl_seq,
    upd_cpl_way,
    upd_cpl_bucket,
    upd_cpl_slot,
    upd_cpl_stash,
    upd_cpl_stash_index,
    upd_cpl_action,
    upd_cpl_moves,
    upd_cpl_walk_seq,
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
    lrn_evt_level
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  localparam integer WORD_BITS = DEM_AXI_WORD_BITS;
  localparam integer STRB_BITS = DEM_AXI_STRB_BITS;
  localparam integer EVTQ_LEVEL_BITS = $clog2(DEM_EVTQ_DEPTH + 1);

  input wire clk;
  input wire rst_n;
  // AXI4-Lite slave, protection bits unused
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
  // commands to the update engine
  output wire cmd_op_valid;
  input wire upd_op_ready;
  output wire [DEM_OPCODE_BITS-1:0] cmd_op_opcode;
  output wire [DEM_KEY_BITS-1:0] cmd_op_key;
  output wire [DEM_ACTION_BITS-1:0] cmd_op_action;
  output wire [DEM_WAY_BITS-1:0] cmd_op_way;
  output wire [DEM_WAY_BITS-1:0] cmd_op_to;
  output wire [DEM_DEGREE_BITS-1:0] cmd_op_degree;
  output wire cmd_op_reflect;
  output wire [DEM_CRC_BITS-1:0] cmd_op_poly;
  output wire [DEM_CRC_BITS-1:0] cmd_op_init;
  output wire [DEM_CRC_BITS-1:0] cmd_op_xorout;
  // results from the update engine
  input wire upd_cpl_valid;
  input wire upd_cpl_rehash;
  input wire [DEM_STATUS_BITS-1:0] upd_cpl_status;
  input wire [DEM_SEQ_BITS-1:0] upd_cpl_seq;
  input wire [DEM_WAY_BITS-1:0] upd_cpl_way;
  input wire [DEM_BUCKET_BITS-1:0] upd_cpl_bucket;
  input wire [DEM_SLOT_BITS-1:0] upd_cpl_slot;
  input wire upd_cpl_stash;
  input wire [DEM_STASH_BITS-1:0] upd_cpl_stash_index;
  input wire [DEM_ACTION_BITS-1:0] upd_cpl_action;
  input wire [DEM_MOVES_BITS-1:0] upd_cpl_moves;
  input wire [DEM_SEQ_BITS-1:0] upd_cpl_walk_seq;
  // status
  input wire bkt_init_done;
  input wire hash_ready;
  input wire [DEM_WAY_BITS-1:0] upd_spare;
  input wire [DEM_MIG_BITS-1:0] upd_mig_state;
  input wire [DEM_WAY_BITS-1:0] upd_mig_from;
  input wire upd_busy;
  input wire [DEM_SEQ_BITS-1:0] upd_seq;
  input wire [DEM_STASH_COUNT_BITS-1:0] key_stash_count;
  // result port, for the counters
  input wire top_res_valid_o;
  input wire top_res_hit_o;

  // learn unit registers (flow build)
  output wire cmd_lrn_wr_en;
  output wire [WORD_BITS-1:0] cmd_lrn_wr_word;
  output wire [DEM_AXI_DATA_BITS-1:0] cmd_lrn_wr_data;
  output wire [STRB_BITS-1:0] cmd_lrn_wr_strb;
  input wire lrn_wr_error;
  output wire cmd_lrn_ar_take;
  output wire [WORD_BITS-1:0] cmd_lrn_ar_word;
  input wire [DEM_AXI_DATA_BITS-1:0] lrn_rd_data;
  input wire lrn_rd_error;
  input wire [EVTQ_LEVEL_BITS-1:0] lrn_evt_level;

  localparam integer CMDQ_LEVEL_BITS = $clog2(DEM_CMDQ_DEPTH + 1);
  localparam integer CMDQ_FIFO_DEPTH = DEM_CMDQ_DEPTH - 1;
  localparam integer CPLQ_LEVEL_BITS = $clog2(DEM_CPLQ_DEPTH + 1);

  // Command queue entry
  localparam integer CQ_OPCODE_LSB = 0;
  localparam integer CQ_TAG_LSB = CQ_OPCODE_LSB + DEM_OPCODE_BITS;
  localparam integer CQ_WAY_LSB = CQ_TAG_LSB + DEM_TAG_BITS;
  localparam integer CQ_TO_LSB = CQ_WAY_LSB + DEM_WAY_BITS;
  localparam integer CQ_DEGREE_LSB = CQ_TO_LSB + DEM_WAY_BITS;
  localparam integer CQ_REFLECT_BIT = CQ_DEGREE_LSB + DEM_DEGREE_BITS;
  localparam integer CQ_POLY_LSB = CQ_REFLECT_BIT + 1;
  localparam integer CQ_INIT_LSB = CQ_POLY_LSB + DEM_CRC_BITS;
  localparam integer CQ_XOROUT_LSB = CQ_INIT_LSB + DEM_CRC_BITS;
  localparam integer CQ_KEY_LSB = CQ_XOROUT_LSB + DEM_CRC_BITS;
  localparam integer CQ_ACTION_LSB = CQ_KEY_LSB + DEM_KEY_BITS;
  localparam integer CQ_KNOWN_BIT = CQ_ACTION_LSB + DEM_ACTION_BITS;
  localparam integer CQ_BAD_BIT = CQ_KNOWN_BIT + 1;
  localparam integer CQ_BITS = CQ_BAD_BIT + 1;

  // Completion queue entry
  localparam integer CP_TAG_LSB = 0;
  localparam integer CP_OPCODE_LSB = CP_TAG_LSB + DEM_TAG_BITS;
  localparam integer CP_STATUS_LSB = CP_OPCODE_LSB + DEM_OPCODE_BITS;
  localparam integer CP_SEQ_LSB = CP_STATUS_LSB + DEM_STATUS_BITS;
  localparam integer CP_WAY_LSB = CP_SEQ_LSB + DEM_SEQ_BITS;
  localparam integer CP_BUCKET_LSB = CP_WAY_LSB + DEM_WAY_BITS;
  localparam integer CP_SLOT_LSB = CP_BUCKET_LSB + DEM_BUCKET_BITS;
  localparam integer CP_STASH_BIT = CP_SLOT_LSB + DEM_SLOT_BITS;
  localparam integer CP_STASH_INDEX_LSB = CP_STASH_BIT + 1;
  localparam integer CP_ACTION_LSB = CP_STASH_INDEX_LSB + DEM_STASH_BITS;
  localparam integer CP_MOVES_LSB = CP_ACTION_LSB + DEM_ACTION_BITS;
  localparam integer CP_WALK_SEQ_LSB = CP_MOVES_LSB + DEM_MOVES_BITS;
  localparam integer CP_BITS = CP_WALK_SEQ_LSB + DEM_SEQ_BITS;

  localparam [DEM_WAY_BITS-1:0] WAY_LIMIT = DEM_WAYS[DEM_WAY_BITS-1:0];
  localparam [DEM_DEGREE_BITS-1:0] DEGREE_MIN = DEM_MIN_DEGREE[DEM_DEGREE_BITS-1:0];
  localparam [DEM_DEGREE_BITS-1:0] DEGREE_MAX = DEM_CRC_BITS[DEM_DEGREE_BITS-1:0];
  localparam [CPLQ_LEVEL_BITS:0] CPLQ_LIMIT = DEM_CPLQ_DEPTH[CPLQ_LEVEL_BITS:0];
  // entries a cycle can add to the claimed count: a push and two REHASH answers
  localparam integer GAIN_BITS = 2;
  localparam integer GAINS = 4;

  // AXI slave to register file
  wire cmd_wr_en;
  wire [WORD_BITS-1:0] cmd_wr_word;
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
  wire [DEM_OPCODE_BITS-1:0] cmd_desc_opcode;
  wire [DEM_TAG_BITS-1:0] cmd_desc_tag;
  wire [DEM_WAY_BITS-1:0] cmd_desc_way;
  wire [DEM_WAY_BITS-1:0] cmd_desc_to;
  wire [DEM_DEGREE_BITS-1:0] cmd_desc_degree;
  wire cmd_desc_reflect;
  wire [DEM_CRC_BITS-1:0] cmd_desc_poly;
  wire [DEM_CRC_BITS-1:0] cmd_desc_init;
  wire [DEM_CRC_BITS-1:0] cmd_desc_xorout;
  wire [DEM_KEY_BITS-1:0] cmd_desc_key;
  wire [DEM_ACTION_BITS-1:0] cmd_desc_action;

  // Command queue: a FIFO and the head slice
  wire cmd_doorbell;
  wire [CQ_BITS-1:0] cmd_cmdq_push_data;
  wire cmd_fifo_pop;
  wire [CQ_BITS-1:0] cmd_fifo_head;
  wire cmd_fifo_empty;
  wire cmd_fifo_full;
  wire [CMDQ_LEVEL_BITS-1:0] cmd_fifo_level;
  reg cmd_slice_valid;
  reg [CQ_BITS-1:0] cmd_cmdq_head;
  wire cmd_cmdq_pop;
  wire cmd_cmdq_full;
  wire [CMDQ_LEVEL_BITS-1:0] cmd_cmdq_level;

  // Completion queue
  wire cmd_cplq_push;
  reg [CP_BITS-1:0] cmd_cplq_push_data;
  wire cmd_cpl_pop;
  wire [CP_BITS-1:0] cmd_cplq_head;
  wire [CP_BITS-1:0] cmd_cplq_shown;
  wire cmd_cplq_empty;
  // The full flag is watched only by the bound checker, because room is
  // counted from the level.
  /* verilator lint_off UNUSEDSIGNAL */
  wire cmd_cplq_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CPLQ_LEVEL_BITS-1:0] cmd_cplq_level;
  wire cmd_cpl_error;

  // Descriptor checks, made on the staged descriptor
  wire cmd_desc_known;
  wire cmd_desc_badarg;

  // Head of the command queue
  wire [DEM_TAG_BITS-1:0] cmd_next_tag;
  wire cmd_next_rehash;
  wire cmd_next_known;
  wire cmd_next_bad;

  // Issue
  reg cmd_table_ready;
  wire [CPLQ_LEVEL_BITS:0] cmd_cplq_claimed;
  wire [CPLQ_LEVEL_BITS:0] cmd_cplq_kept;
  wire [GAIN_BITS-1:0] cmd_cplq_gain;
  reg [GAINS-1:0] cmd_room_at;
  reg [GAINS-1:0] cmd_room_two_at;
  reg cmd_cpl_room;
  reg cmd_cpl_room_two;
  integer gain;
  wire cmd_issue_base;
  wire cmd_issue_idle;
  wire cmd_issue_plain;
  wire cmd_issue_walk;
  wire cmd_op_transfer;
  wire cmd_local_done;

  // Commands owed a completion
  reg cmd_wait_op;
  reg [DEM_TAG_BITS-1:0] cmd_wait_tag;
  reg [DEM_OPCODE_BITS-1:0] cmd_wait_opcode;
  reg cmd_rehash_open;
  reg cmd_rehash_open_next;
  reg [DEM_TAG_BITS-1:0] cmd_rehash_open_tag;
  reg cmd_rehash_walk;
  reg cmd_rehash_walk_next;
  reg [DEM_TAG_BITS-1:0] cmd_rehash_walk_tag;

  wire cmd_cpl_plain;
  wire cmd_cpl_walk_end;
  wire cmd_cpl_for_wait;
  wire cmd_cpl_for_walk;
  wire cmd_open_answered;
  wire cmd_open_walk_end;
  wire cmd_open_resolved;
  wire cmd_open_started;
  wire cmd_upd_push;
  wire [DEM_STATUS_BITS-1:0] cmd_local_status;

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
  dem_cmd_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_wr_en(cmd_wr_en),
      .cmd_wr_word(cmd_wr_word),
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
      .cmd_desc_way(cmd_desc_way),
      .cmd_desc_to(cmd_desc_to),
      .cmd_desc_degree(cmd_desc_degree),
      .cmd_desc_reflect(cmd_desc_reflect),
      .cmd_desc_poly(cmd_desc_poly),
      .cmd_desc_init(cmd_desc_init),
      .cmd_desc_xorout(cmd_desc_xorout),
      .cmd_desc_key(cmd_desc_key),
      .cmd_desc_action(cmd_desc_action),
      .cmd_doorbell(cmd_doorbell),
      .cmd_cpl_pop(cmd_cpl_pop),
      .cmd_cmdq_full(cmd_cmdq_full),
      .cmd_cmdq_level(cmd_cmdq_level),
      .cmd_cplq_empty(cmd_cplq_empty),
      .cmd_cplq_level(cmd_cplq_level),
      .cmd_cpl_error(cmd_cpl_error),
      .cmd_head_tag(cmd_cplq_shown[CP_TAG_LSB+:DEM_TAG_BITS]),
      .cmd_head_opcode(cmd_cplq_shown[CP_OPCODE_LSB+:DEM_OPCODE_BITS]),
      .cmd_head_status(cmd_cplq_shown[CP_STATUS_LSB+:DEM_STATUS_BITS]),
      .cmd_head_seq(cmd_cplq_shown[CP_SEQ_LSB+:DEM_SEQ_BITS]),
      .cmd_head_way(cmd_cplq_shown[CP_WAY_LSB+:DEM_WAY_BITS]),
      .cmd_head_bucket(cmd_cplq_shown[CP_BUCKET_LSB+:DEM_BUCKET_BITS]),
      .cmd_head_slot(cmd_cplq_shown[CP_SLOT_LSB+:DEM_SLOT_BITS]),
      .cmd_head_stash(cmd_cplq_shown[CP_STASH_BIT]),
      .cmd_head_stash_index(cmd_cplq_shown[CP_STASH_INDEX_LSB+:DEM_STASH_BITS]),
      .cmd_head_action(cmd_cplq_shown[CP_ACTION_LSB+:DEM_ACTION_BITS]),
      .cmd_head_moves(cmd_cplq_shown[CP_MOVES_LSB+:DEM_MOVES_BITS]),
      .cmd_head_walk_seq(cmd_cplq_shown[CP_WALK_SEQ_LSB+:DEM_SEQ_BITS]),
      .bkt_init_done(bkt_init_done),
      .hash_ready(hash_ready),
      .upd_spare(upd_spare),
      .upd_mig_state(upd_mig_state),
      .upd_mig_from(upd_mig_from),
      .upd_busy(upd_busy),
      .upd_seq(upd_seq),
      .key_stash_count(key_stash_count),
      .top_res_valid_o(top_res_valid_o),
      .top_res_hit_o(top_res_hit_o),
      .cmd_lrn_wr_en(cmd_lrn_wr_en),
      .cmd_lrn_wr_word(cmd_lrn_wr_word),
      .cmd_lrn_wr_data(cmd_lrn_wr_data),
      .cmd_lrn_wr_strb(cmd_lrn_wr_strb),
      .lrn_wr_error(lrn_wr_error),
      .cmd_lrn_ar_take(cmd_lrn_ar_take),
      .cmd_lrn_ar_word(cmd_lrn_ar_word),
      .lrn_rd_data(lrn_rd_data),
      .lrn_rd_error(lrn_rd_error),
      .lrn_evt_level(lrn_evt_level),
      .cmd_irq(cmd_irq)
  );

  // Descriptor checks. They depend on the descriptor alone, so they are made
  // on the staging registers and queued with it, which keeps them off the
  // path from the queue head to the update engine.
  assign cmd_desc_known = (cmd_desc_opcode >= DEM_OP_SEARCH) && (cmd_desc_opcode <= DEM_OP_REHASH);
  assign cmd_desc_badarg = ((cmd_desc_opcode == DEM_OP_LOADPOLY) &&
      ((cmd_desc_way >= WAY_LIMIT) || (cmd_desc_degree < DEGREE_MIN) ||
       (cmd_desc_degree > DEGREE_MAX))) ||
      ((cmd_desc_opcode == DEM_OP_REHASH) &&
       ((cmd_desc_way >= WAY_LIMIT) || (cmd_desc_to >= WAY_LIMIT) ||
        (cmd_desc_way == cmd_desc_to)));

  // Command queue
  assign cmd_cmdq_push_data[CQ_OPCODE_LSB+:DEM_OPCODE_BITS] = cmd_desc_opcode;
  assign cmd_cmdq_push_data[CQ_TAG_LSB+:DEM_TAG_BITS] = cmd_desc_tag;
  assign cmd_cmdq_push_data[CQ_WAY_LSB+:DEM_WAY_BITS] = cmd_desc_way;
  assign cmd_cmdq_push_data[CQ_TO_LSB+:DEM_WAY_BITS] = cmd_desc_to;
  assign cmd_cmdq_push_data[CQ_DEGREE_LSB+:DEM_DEGREE_BITS] = cmd_desc_degree;
  assign cmd_cmdq_push_data[CQ_REFLECT_BIT] = cmd_desc_reflect;
  assign cmd_cmdq_push_data[CQ_POLY_LSB+:DEM_CRC_BITS] = cmd_desc_poly;
  assign cmd_cmdq_push_data[CQ_INIT_LSB+:DEM_CRC_BITS] = cmd_desc_init;
  assign cmd_cmdq_push_data[CQ_XOROUT_LSB+:DEM_CRC_BITS] = cmd_desc_xorout;
  assign cmd_cmdq_push_data[CQ_KEY_LSB+:DEM_KEY_BITS] = cmd_desc_key;
  assign cmd_cmdq_push_data[CQ_ACTION_LSB+:DEM_ACTION_BITS] = cmd_desc_action;
  assign cmd_cmdq_push_data[CQ_KNOWN_BIT] = cmd_desc_known;
  assign cmd_cmdq_push_data[CQ_BAD_BIT] = !cmd_desc_known || cmd_desc_badarg;

  // The slice is the eighth entry of the queue, so the FIFO holds one fewer.
  // It keeps the FIFO's read mux off the update engine's capture path.
  dem_fifo #(
      .WIDTH(CQ_BITS),
      .DEPTH(CMDQ_FIFO_DEPTH),
      .LEVEL_BITS(CMDQ_LEVEL_BITS)
  ) u_cmdq (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(cmd_doorbell),
      .fifo_push_data(cmd_cmdq_push_data),
      .fifo_pop(cmd_fifo_pop),
      .fifo_head(cmd_fifo_head),
      .fifo_empty(cmd_fifo_empty),
      .fifo_full(cmd_fifo_full),
      .fifo_level(cmd_fifo_level)
  );

  // Head slice, refilled in the cycle after it empties
  assign cmd_fifo_pop = !cmd_slice_valid && !cmd_fifo_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_slice_valid <= 1'b0;
    end else if (cmd_fifo_pop) begin
      cmd_slice_valid <= 1'b1;
    end else if (cmd_cmdq_pop) begin
      cmd_slice_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cmd_fifo_pop) begin
      cmd_cmdq_head <= cmd_fifo_head;
    end
  end

  assign cmd_cmdq_level = cmd_fifo_level + {{(CMDQ_LEVEL_BITS - 1) {1'b0}}, cmd_slice_valid};
  assign cmd_cmdq_full = cmd_fifo_full && cmd_slice_valid;

  assign cmd_op_opcode = cmd_cmdq_head[CQ_OPCODE_LSB+:DEM_OPCODE_BITS];
  assign cmd_next_tag = cmd_cmdq_head[CQ_TAG_LSB+:DEM_TAG_BITS];
  assign cmd_op_way = cmd_cmdq_head[CQ_WAY_LSB+:DEM_WAY_BITS];
  assign cmd_op_to = cmd_cmdq_head[CQ_TO_LSB+:DEM_WAY_BITS];
  assign cmd_op_degree = cmd_cmdq_head[CQ_DEGREE_LSB+:DEM_DEGREE_BITS];
  assign cmd_op_reflect = cmd_cmdq_head[CQ_REFLECT_BIT];
  assign cmd_op_poly = cmd_cmdq_head[CQ_POLY_LSB+:DEM_CRC_BITS];
  assign cmd_op_init = cmd_cmdq_head[CQ_INIT_LSB+:DEM_CRC_BITS];
  assign cmd_op_xorout = cmd_cmdq_head[CQ_XOROUT_LSB+:DEM_CRC_BITS];
  assign cmd_op_key = cmd_cmdq_head[CQ_KEY_LSB+:DEM_KEY_BITS];
  assign cmd_op_action = cmd_cmdq_head[CQ_ACTION_LSB+:DEM_ACTION_BITS];

  assign cmd_next_rehash = (cmd_op_opcode == DEM_OP_REHASH);
  assign cmd_next_known = cmd_cmdq_head[CQ_KNOWN_BIT];
  assign cmd_next_bad = cmd_cmdq_head[CQ_BAD_BIT];
  assign cmd_local_status = cmd_next_known ? DEM_ST_BADARG : DEM_ST_BADCMD;

  // Issue: a command starts only with a completion entry free beyond those
  // held for REHASH answers still owed
  assign cmd_cplq_claimed = {1'b0, cmd_cplq_level} + {{CPLQ_LEVEL_BITS{1'b0}}, cmd_rehash_open} +
      {{CPLQ_LEVEL_BITS{1'b0}}, cmd_rehash_walk};

  // The room flag is registered from the count of the next cycle, because it
  // gates the command handshake and with it the update engine's capture. The
  // next count is this cycle's, less the pop and the answers owed now, plus
  // the completion pushed and the answers owed in the next cycle. Those last
  // three come late, behind the handshake, so they only pick one of the
  // compares made on the rest of the count.
  assign cmd_cplq_kept = cmd_cplq_claimed - {{CPLQ_LEVEL_BITS{1'b0}}, cmd_cpl_pop} -
      {{CPLQ_LEVEL_BITS{1'b0}}, cmd_rehash_open} - {{CPLQ_LEVEL_BITS{1'b0}}, cmd_rehash_walk};
  assign cmd_cplq_gain = {1'b0, cmd_cplq_push} + {1'b0, cmd_rehash_open_next} +
      {1'b0, cmd_rehash_walk_next};

  always @(*) begin
    for (gain = 0; gain < GAINS; gain = gain + 1) begin
      cmd_room_at[gain] = (cmd_cplq_kept + gain[CPLQ_LEVEL_BITS:0] < CPLQ_LIMIT);
      cmd_room_two_at[gain] = (cmd_cplq_kept + gain[CPLQ_LEVEL_BITS:0] < CPLQ_LIMIT - 1'b1);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_table_ready  <= 1'b0;
      cmd_cpl_room     <= 1'b1;
      cmd_cpl_room_two <= 1'b1;
    end else begin
      cmd_table_ready  <= bkt_init_done && hash_ready;
      cmd_cpl_room     <= cmd_room_at[cmd_cplq_gain];
      cmd_cpl_room_two <= cmd_room_two_at[cmd_cplq_gain];
    end
  end

  // The next command may start in the cycle the completion of the one before
  // it arrives, which keeps back-to-back SEARCH commands at one per 16
  // cycles. The entry that completion takes then counts against the room.
  // Every completion has an owner, and a plain one belongs to the command in
  // flight if there is one, so the handshake is a choice among three terms
  // made from our own flops by the two completion flags alone.
  assign cmd_issue_base = cmd_slice_valid && cmd_table_ready && !cmd_next_bad;
  assign cmd_issue_idle = cmd_issue_base && !cmd_wait_op && cmd_cpl_room;
  assign cmd_issue_plain = cmd_issue_base && cmd_cpl_room_two;
  assign cmd_issue_walk = cmd_issue_base && !cmd_wait_op && cmd_cpl_room_two;

  assign cmd_op_valid = !upd_cpl_valid ? cmd_issue_idle :
      upd_cpl_rehash ? cmd_issue_walk : cmd_issue_plain;
  assign cmd_op_transfer = cmd_op_valid && upd_op_ready;

  // A refused descriptor is answered here, but not in a cycle in which the
  // update engine delivers a completion, because the queue takes one a cycle.
  assign cmd_local_done = cmd_slice_valid && cmd_table_ready && cmd_next_bad && !cmd_wait_op &&
      cmd_cpl_room && !upd_cpl_valid;
  assign cmd_cmdq_pop = cmd_op_transfer || cmd_local_done;

  // Completion owners. An ordinary command is owed one completion
  // (cmd_wait_op). A REHASH is answered at once with BUSY or BADARG, or
  // starts its walk and is answered with upd_cpl_rehash when the walk ends or
  // pauses. The update engine gives the immediate answer no later than the
  // cycle in which it takes the next command, so a REHASH that is still
  // unanswered (cmd_rehash_open) when the next command is taken has started a
  // walk (cmd_rehash_walk). A walk end arriving while no walk is known belongs
  // to the open REHASH, whose walk ended before any further command was taken.
  assign cmd_cpl_plain = upd_cpl_valid && !upd_cpl_rehash;
  assign cmd_cpl_walk_end = upd_cpl_valid && upd_cpl_rehash;
  assign cmd_cpl_for_wait = cmd_cpl_plain && cmd_wait_op;
  assign cmd_cpl_for_walk = cmd_cpl_walk_end && cmd_rehash_walk;
  assign cmd_open_answered = cmd_cpl_plain && !cmd_wait_op && cmd_rehash_open;
  assign cmd_open_walk_end = cmd_cpl_walk_end && !cmd_rehash_walk && cmd_rehash_open;
  assign cmd_open_resolved = cmd_open_answered || cmd_open_walk_end;
  assign cmd_open_started = cmd_rehash_open && !cmd_open_resolved && cmd_op_transfer;

  always @(*) begin
    cmd_rehash_open_next = cmd_rehash_open;
    if (cmd_op_transfer && cmd_next_rehash) begin
      cmd_rehash_open_next = 1'b1;
    end else if (cmd_open_resolved || cmd_open_started) begin
      cmd_rehash_open_next = 1'b0;
    end

    cmd_rehash_walk_next = cmd_rehash_walk;
    if (cmd_open_started) begin
      cmd_rehash_walk_next = 1'b1;
    end else if (cmd_cpl_for_walk) begin
      cmd_rehash_walk_next = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_wait_op         <= 1'b0;
      cmd_wait_tag        <= {DEM_TAG_BITS{1'b0}};
      cmd_wait_opcode     <= {DEM_OPCODE_BITS{1'b0}};
      cmd_rehash_open     <= 1'b0;
      cmd_rehash_open_tag <= {DEM_TAG_BITS{1'b0}};
      cmd_rehash_walk     <= 1'b0;
      cmd_rehash_walk_tag <= {DEM_TAG_BITS{1'b0}};
    end else begin
      if (cmd_op_transfer && !cmd_next_rehash) begin
        cmd_wait_op     <= 1'b1;
        cmd_wait_tag    <= cmd_next_tag;
        cmd_wait_opcode <= cmd_op_opcode;
      end else if (cmd_cpl_for_wait) begin
        cmd_wait_op <= 1'b0;
      end

      cmd_rehash_open <= cmd_rehash_open_next;
      if (cmd_op_transfer && cmd_next_rehash) begin
        cmd_rehash_open_tag <= cmd_next_tag;
      end

      cmd_rehash_walk <= cmd_rehash_walk_next;
      if (cmd_open_started) begin
        cmd_rehash_walk_tag <= cmd_rehash_open_tag;
      end
    end
  end

  // Completion queue
  assign cmd_upd_push  = cmd_cpl_for_wait || cmd_cpl_for_walk || cmd_open_resolved;
  assign cmd_cplq_push = cmd_upd_push || cmd_local_done;

  // The entry is picked by upd_cpl_valid, which agrees with cmd_local_done
  // in every cycle that pushes, since a local answer waits for a cycle without
  // an engine completion. This keeps the wide data select off the command
  // slice's handshake logic.
  always @(*) begin
    cmd_cplq_push_data = {CP_BITS{1'b0}};
    if (!upd_cpl_valid) begin
      cmd_cplq_push_data[CP_TAG_LSB+:DEM_TAG_BITS] = cmd_next_tag;
      cmd_cplq_push_data[CP_OPCODE_LSB+:DEM_OPCODE_BITS] = cmd_op_opcode;
      cmd_cplq_push_data[CP_STATUS_LSB+:DEM_STATUS_BITS] = cmd_local_status;
    end else begin
      if (cmd_cpl_for_wait) begin
        cmd_cplq_push_data[CP_TAG_LSB+:DEM_TAG_BITS] = cmd_wait_tag;
        cmd_cplq_push_data[CP_OPCODE_LSB+:DEM_OPCODE_BITS] = cmd_wait_opcode;
      end else if (cmd_cpl_for_walk) begin
        cmd_cplq_push_data[CP_TAG_LSB+:DEM_TAG_BITS] = cmd_rehash_walk_tag;
        cmd_cplq_push_data[CP_OPCODE_LSB+:DEM_OPCODE_BITS] = DEM_OP_REHASH;
      end else begin
        cmd_cplq_push_data[CP_TAG_LSB+:DEM_TAG_BITS] = cmd_rehash_open_tag;
        cmd_cplq_push_data[CP_OPCODE_LSB+:DEM_OPCODE_BITS] = DEM_OP_REHASH;
      end
      cmd_cplq_push_data[CP_STATUS_LSB+:DEM_STATUS_BITS] = upd_cpl_status;
      cmd_cplq_push_data[CP_SEQ_LSB+:DEM_SEQ_BITS] = upd_cpl_seq;
      cmd_cplq_push_data[CP_WAY_LSB+:DEM_WAY_BITS] = upd_cpl_way;
      cmd_cplq_push_data[CP_BUCKET_LSB+:DEM_BUCKET_BITS] = upd_cpl_bucket;
      cmd_cplq_push_data[CP_SLOT_LSB+:DEM_SLOT_BITS] = upd_cpl_slot;
      cmd_cplq_push_data[CP_STASH_BIT] = upd_cpl_stash;
      cmd_cplq_push_data[CP_STASH_INDEX_LSB+:DEM_STASH_BITS] = upd_cpl_stash_index;
      cmd_cplq_push_data[CP_ACTION_LSB+:DEM_ACTION_BITS] = upd_cpl_action;
      cmd_cplq_push_data[CP_MOVES_LSB+:DEM_MOVES_BITS] = upd_cpl_moves;
      if (!cmd_cpl_for_wait) begin
        cmd_cplq_push_data[CP_WALK_SEQ_LSB+:DEM_SEQ_BITS] = upd_cpl_walk_seq;
      end
    end
  end

  assign cmd_cpl_error = cmd_cplq_push &&
      ((cmd_cplq_push_data[CP_STATUS_LSB+:DEM_STATUS_BITS] == DEM_ST_BADCMD) ||
       (cmd_cplq_push_data[CP_STATUS_LSB+:DEM_STATUS_BITS] == DEM_ST_BADARG));

  dem_fifo #(
      .WIDTH(CP_BITS),
      .DEPTH(DEM_CPLQ_DEPTH),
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

  // Head registers read 0 while the queue is empty
  assign cmd_cplq_shown = cmd_cplq_head & {CP_BITS{!cmd_cplq_empty}};

endmodule
