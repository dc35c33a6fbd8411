// Formal stand-in for the command unit, with the real one's ports. It hands
// the update engine any sequence of commands, one at a time with the payload
// held until the engine takes it, which covers every order the command queue
// can produce. The AXI4-Lite port is left idle, and the real unit's own checks
// (BADCMD, BADARG, a free completion entry) are not modelled, so the engine
// also sees commands that the real unit would have answered itself.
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

  localparam integer WORD_BITS = DEM_AXI_ADDR_BITS - 2;
  localparam integer STRB_BITS = DEM_AXI_DATA_BITS / 8;
  localparam integer EVTQ_LEVEL_BITS = $clog2(DEM_EVTQ_DEPTH + 1);

  input wire clk;
  input wire rst_n;
  input wire [DEM_AXI_ADDR_BITS-1:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [DEM_AXI_DATA_BITS-1:0] s_axil_wdata;
  input wire [DEM_AXI_DATA_BITS/8-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [DEM_AXI_ADDR_BITS-1:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [DEM_AXI_DATA_BITS-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire cmd_irq;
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
  input wire [31:0] upd_cpl_moves;
  input wire [DEM_SEQ_BITS-1:0] upd_cpl_walk_seq;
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

  // Command payload, free in every cycle (left undriven for the proof)
  wire free_valid;
  wire [DEM_OPCODE_BITS-1:0] free_opcode;
  wire [DEM_KEY_BITS-1:0] free_key;
  wire [DEM_ACTION_BITS-1:0] free_action;
  wire [DEM_WAY_BITS-1:0] free_way;
  wire [DEM_WAY_BITS-1:0] free_to;

  reg past_rst_n = 1'b0;
  reg past_wait;
  reg [DEM_OPCODE_BITS-1:0] past_opcode;
  reg [DEM_KEY_BITS-1:0] past_key;
  reg [DEM_ACTION_BITS-1:0] past_action;
  reg [DEM_WAY_BITS-1:0] past_way;
  reg [DEM_WAY_BITS-1:0] past_to;

  always @(posedge clk) begin
    past_rst_n <= rst_n;
    past_wait <= cmd_op_valid && !upd_op_ready;
    past_opcode <= free_opcode;
    past_key <= free_key;
    past_action <= free_action;
    past_way <= free_way;
    past_to <= free_to;
  end

  // The command queue holds its head until the engine takes it, and offers
  // nothing in reset
  always @(*) begin
    if (!rst_n) begin
      assume (!free_valid);
    end else if (past_rst_n && past_wait) begin
      assume (free_valid);
      assume (free_opcode == past_opcode);
      assume (free_key == past_key);
      assume (free_action == past_action);
      assume (free_way == past_way);
      assume (free_to == past_to);
    end
  end

  assign cmd_op_valid = free_valid;
  assign cmd_op_opcode = free_opcode;
  assign cmd_op_key = free_key;
  assign cmd_op_action = free_action;
  assign cmd_op_way = free_way;
  assign cmd_op_to = free_to;
  assign cmd_op_degree = DEM_MIN_DEGREE[DEM_DEGREE_BITS-1:0];
  assign cmd_op_reflect = 1'b0;
  assign cmd_op_poly = {DEM_CRC_BITS{1'b0}};
  assign cmd_op_init = {DEM_CRC_BITS{1'b0}};
  assign cmd_op_xorout = {DEM_CRC_BITS{1'b0}};

  // Idle register port
  assign s_axil_awready = 1'b0;
  assign s_axil_wready = 1'b0;
  assign s_axil_bresp = 2'b00;
  assign s_axil_bvalid = 1'b0;
  assign s_axil_arready = 1'b0;
  assign s_axil_rdata = {DEM_AXI_DATA_BITS{1'b0}};
  assign s_axil_rresp = 2'b00;
  assign s_axil_rvalid = 1'b0;
  assign cmd_irq = 1'b0;
  assign cmd_lrn_wr_en = 1'b0;
  assign cmd_lrn_wr_word = {WORD_BITS{1'b0}};
  assign cmd_lrn_wr_data = {DEM_AXI_DATA_BITS{1'b0}};
  assign cmd_lrn_wr_strb = {STRB_BITS{1'b0}};
  assign cmd_lrn_ar_take = 1'b0;
  assign cmd_lrn_ar_word = {WORD_BITS{1'b0}};

endmodule
