// Dharan-EM top level. It synchronizes the reset, wires the units together
// and owns the lookup pipeline spine, which carries each slot's kind, probe
// mask, key and tag from accept to select. A slot is a lookup from the port or
// an operation offered by the update engine in a cycle where ready is low, and
// the result port is registered from the select stage.
module dem_top (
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
    lkp_valid,
    lkp_ready,
    lkp_key,
    lkp_tag,
    res_valid,
    res_hit,
    res_action,
    res_way,
    res_bucket,
    res_slot,
    res_stash,
    res_stash_index,
    res_tag,
    irq
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  input wire clk;
  input wire rst_n;
  // AXI4-Lite slave
  input wire [DEM_AXI_ADDR_BITS-1:0] s_axil_awaddr;
  input wire [DEM_AXI_PROT_BITS-1:0] s_axil_awprot;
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
  input wire [DEM_AXI_PROT_BITS-1:0] s_axil_arprot;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [DEM_AXI_DATA_BITS-1:0] s_axil_rdata;
  output wire [DEM_AXI_RESP_BITS-1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  // lookup port
  input wire lkp_valid;
  output wire lkp_ready;
  input wire [DEM_KEY_BITS-1:0] lkp_key;
  input wire [DEM_TAG_BITS-1:0] lkp_tag;
  // result port
  output wire res_valid;
  output wire res_hit;
  output wire [DEM_ACTION_BITS-1:0] res_action;
  output wire [DEM_WAY_BITS-1:0] res_way;
  output wire [DEM_BUCKET_BITS-1:0] res_bucket;
  output wire [DEM_SLOT_BITS-1:0] res_slot;
  output wire res_stash;
  output wire [DEM_STASH_BITS-1:0] res_stash_index;
  output wire [DEM_TAG_BITS-1:0] res_tag;
  // interrupt
  output wire irq;

  // Learn unit register window
  localparam integer TOP_REG_WORD_BITS = DEM_AXI_WORD_BITS;
  localparam integer TOP_STRB_BITS = DEM_AXI_STRB_BITS;
  localparam integer TOP_EVTQ_LEVEL_BITS = $clog2(DEM_EVTQ_DEPTH + 1);

  integer stage;

  // Internal reset
  wire top_rst_n;

  // Hash generator
  wire [DEM_WAYS*DEM_BUCKET_BITS-1:0] hash_bucket_f;
  wire [DEM_WAYS*DEM_DIGEST_BITS-1:0] hash_digest_f;
  wire hash_load_ready;
  wire hash_load_done;
  wire hash_ready;

  // Bucket stage
  wire [DEM_WAYS*DEM_BW_BITS-1:0] bkt_word_d;
  wire [DEM_WAYS-1:0] bkt_match_d;
  wire [DEM_WAYS*DEM_SLOT_BITS-1:0] bkt_match_slot_d;
  wire [DEM_WAYS*DEM_BUCKET_BITS-1:0] bkt_bucket_d;
  wire [DEM_WAYS*DEM_DIGEST_BITS-1:0] bkt_digest_d;
  wire [DEM_WAYS-1:0] bkt_kb_read_d;
  wire [DEM_WAYS*DEM_KB_ADDR_BITS-1:0] bkt_kb_addr_d;
  wire bkt_init_done;

  // Key resolution
  wire [DEM_WAYS*DEM_KEY_BITS-1:0] key_key_r;
  wire [DEM_WAYS*DEM_ACTION_BITS-1:0] key_action_r;
  wire key_hit_s;
  wire [DEM_ACTION_BITS-1:0] key_action_s;
  wire [DEM_WAY_BITS-1:0] key_way_s;
  wire [DEM_BUCKET_BITS-1:0] key_bucket_s;
  wire [DEM_SLOT_BITS-1:0] key_slot_s;
  wire key_stash_s;
  wire [DEM_STASH_BITS-1:0] key_stash_index_s;
  wire [DEM_WAYS-1:0] key_way_hit_s;
  wire key_stash_free_s;
  wire [DEM_STASH_BITS-1:0] key_stash_free_index_s;
  wire [DEM_STASH_COUNT_BITS-1:0] key_stash_count;

  // Update engine: slot scheduler
  wire upd_lkp_ready;
  wire [DEM_KIND_BITS-1:0] upd_slot_kind;
  wire [DEM_KEY_BITS-1:0] upd_slot_key;
  wire [DEM_WAYS-1:0] upd_slot_mask;
  wire [DEM_WAY_BITS-1:0] upd_slot_scan_way;
  wire [DEM_BUCKET_BITS-1:0] upd_slot_scan_bucket;
  wire [DEM_WAYS-1:0] upd_lookup_mask;

  // Update engine: table writes
  wire [DEM_WAYS-1:0] upd_bkt_we;
  wire [DEM_WAYS*DEM_BUCKET_BITS-1:0] upd_bkt_addr;
  wire [DEM_WAYS*DEM_BW_BITS-1:0] upd_bkt_wdata;
  wire [DEM_WAYS-1:0] upd_key_we;
  wire [DEM_WAYS-1:0] upd_act_we;
  wire [DEM_WAYS*DEM_KB_ADDR_BITS-1:0] upd_kb_addr;
  wire [DEM_WAYS*DEM_KEY_BITS-1:0] upd_key_wdata;
  wire [DEM_WAYS*DEM_ACTION_BITS-1:0] upd_act_wdata;
  wire upd_stash_we;
  wire [DEM_STASH_BITS-1:0] upd_stash_index;
  wire upd_stash_valid;
  wire [DEM_KEY_BITS-1:0] upd_stash_key;
  wire [DEM_ACTION_BITS-1:0] upd_stash_action;

  // Update engine: hash configuration
  wire upd_hash_valid;
  wire [DEM_WAY_BITS-1:0] upd_hash_way;
  wire [DEM_DEGREE_BITS-1:0] upd_hash_degree;
  wire [DEM_CRC_BITS-1:0] upd_hash_poly;
  wire [DEM_CRC_BITS-1:0] upd_hash_init;
  wire [DEM_CRC_BITS-1:0] upd_hash_xorout;
  wire upd_hash_reflect;

  // Update engine: commands and completions
  wire upd_op_ready;
  wire upd_cpl_valid;
  wire upd_cpl_rehash;
  wire [DEM_STATUS_BITS-1:0] upd_cpl_status;
  wire [DEM_SEQ_BITS-1:0] upd_cpl_seq;
  wire [DEM_WAY_BITS-1:0] upd_cpl_way;
  wire [DEM_BUCKET_BITS-1:0] upd_cpl_bucket;
  wire [DEM_SLOT_BITS-1:0] upd_cpl_slot;
  wire upd_cpl_stash;
  wire [DEM_STASH_BITS-1:0] upd_cpl_stash_index;
  wire [DEM_ACTION_BITS-1:0] upd_cpl_action;
  wire [DEM_MOVES_BITS-1:0] upd_cpl_moves;
  wire [DEM_SEQ_BITS-1:0] upd_cpl_walk_seq;

  // Update engine: migration, learning and status
  wire upd_mig_start;
  wire upd_mig_resume;
  wire upd_move_ready;
  wire upd_move_done;
  wire [DEM_MOVE_BITS-1:0] upd_move_result;
  wire upd_ins_ready;
  wire upd_lrn_done;
  wire upd_lrn_release;
  wire [DEM_WAY_BITS-1:0] upd_spare;
  wire [DEM_MIG_BITS-1:0] upd_mig_state;
  wire [DEM_WAY_BITS-1:0] upd_mig_from;
  wire upd_busy;
  wire [DEM_SEQ_BITS-1:0] upd_seq;

  // Command unit
  wire cmd_irq;
  wire cmd_op_valid;
  wire [DEM_OPCODE_BITS-1:0] cmd_op_opcode;
  wire [DEM_KEY_BITS-1:0] cmd_op_key;
  wire [DEM_ACTION_BITS-1:0] cmd_op_action;
  wire [DEM_WAY_BITS-1:0] cmd_op_way;
  wire [DEM_WAY_BITS-1:0] cmd_op_to;
  wire [DEM_DEGREE_BITS-1:0] cmd_op_degree;
  wire cmd_op_reflect;
  wire [DEM_CRC_BITS-1:0] cmd_op_poly;
  wire [DEM_CRC_BITS-1:0] cmd_op_init;
  wire [DEM_CRC_BITS-1:0] cmd_op_xorout;

  // Command unit: learn unit registers
  wire cmd_lrn_wr_en;
  wire [TOP_REG_WORD_BITS-1:0] cmd_lrn_wr_word;
  wire [DEM_AXI_DATA_BITS-1:0] cmd_lrn_wr_data;
  wire [TOP_STRB_BITS-1:0] cmd_lrn_wr_strb;
  wire cmd_lrn_ar_take;
  wire [TOP_REG_WORD_BITS-1:0] cmd_lrn_ar_word;

  // Learn unit
  wire lrn_ins_valid;
  wire [DEM_KEY_BITS-1:0] lrn_ins_key;
  wire [DEM_ACTION_BITS-1:0] lrn_ins_action;
  wire lrn_wr_error;
  wire [DEM_AXI_DATA_BITS-1:0] lrn_rd_data;
  wire lrn_rd_error;
  wire [TOP_EVTQ_LEVEL_BITS-1:0] lrn_evt_level;

  // Migration engine
  wire mig_move_valid;
  wire [DEM_BUCKET_BITS-1:0] mig_move_bucket;
  wire mig_end_valid;
  wire mig_end_paused;
  wire [DEM_MOVES_BITS-1:0] mig_end_moves;
  wire [DEM_BUCKET_BITS-1:0] mig_bucket;

  // Spine registers, indexed by stage
  reg [DEM_KIND_BITS-1:0] top_kind_stage[DEM_STAGE_A:DEM_STAGE_S];
  reg [DEM_WAYS-1:0] top_mask_stage[DEM_STAGE_A:DEM_STAGE_S];
  reg [DEM_KEY_BITS-1:0] top_key_stage[DEM_STAGE_A:DEM_STAGE_S];
  reg [DEM_TAG_BITS-1:0] top_tag_stage[DEM_STAGE_A:DEM_STAGE_S];
  reg [DEM_WAY_BITS-1:0] top_scan_way_stage[DEM_STAGE_A:DEM_STAGE_F];
  reg [DEM_BUCKET_BITS-1:0] top_scan_bucket_stage[DEM_STAGE_A:DEM_STAGE_F];

  // Result register
  reg top_res_valid_o;
  reg top_res_hit_o;
  reg [DEM_ACTION_BITS-1:0] top_res_action_o;
  reg [DEM_WAY_BITS-1:0] top_res_way_o;
  reg [DEM_BUCKET_BITS-1:0] top_res_bucket_o;
  reg [DEM_SLOT_BITS-1:0] top_res_slot_o;
  reg top_res_stash_o;
  reg [DEM_STASH_BITS-1:0] top_res_stash_index_o;
  reg [DEM_TAG_BITS-1:0] top_res_tag_o;

  // Reset synchronizer
  dem_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_sync(top_rst_n)
  );

  // Accept
  wire top_accept;
  wire [DEM_KIND_BITS-1:0] top_kind_in;
  wire [DEM_WAYS-1:0] top_mask_in;
  wire [DEM_KEY_BITS-1:0] top_key_in;

  assign lkp_ready   = upd_lkp_ready;
  assign top_accept  = lkp_valid & upd_lkp_ready;
  assign top_kind_in = top_accept ? DEM_KIND_LOOKUP : upd_slot_kind;
  assign top_mask_in = top_accept ? upd_lookup_mask : upd_slot_mask;
  assign top_key_in  = top_accept ? lkp_key : upd_slot_key;

  // Spine control
  always @(posedge clk or negedge top_rst_n) begin
    if (!top_rst_n) begin
      for (stage = DEM_STAGE_A; stage <= DEM_STAGE_S; stage = stage + 1) begin
        top_kind_stage[stage] <= DEM_KIND_NONE;
        top_mask_stage[stage] <= {DEM_WAYS{1'b0}};
      end
    end else begin
      top_kind_stage[DEM_STAGE_A] <= top_kind_in;
      top_mask_stage[DEM_STAGE_A] <= top_mask_in;
      for (stage = DEM_STAGE_A + 1; stage <= DEM_STAGE_S; stage = stage + 1) begin
        top_kind_stage[stage] <= top_kind_stage[stage-1];
        top_mask_stage[stage] <= top_mask_stage[stage-1];
      end
    end
  end

  // Spine data
  always @(posedge clk) begin
    top_key_stage[DEM_STAGE_A] <= top_key_in;
    top_tag_stage[DEM_STAGE_A] <= lkp_tag;
    top_scan_way_stage[DEM_STAGE_A] <= upd_slot_scan_way;
    top_scan_bucket_stage[DEM_STAGE_A] <= upd_slot_scan_bucket;
    for (stage = DEM_STAGE_A + 1; stage <= DEM_STAGE_S; stage = stage + 1) begin
      top_key_stage[stage] <= top_key_stage[stage-1];
      top_tag_stage[stage] <= top_tag_stage[stage-1];
    end
    for (stage = DEM_STAGE_A + 1; stage <= DEM_STAGE_F; stage = stage + 1) begin
      top_scan_way_stage[stage] <= top_scan_way_stage[stage-1];
      top_scan_bucket_stage[stage] <= top_scan_bucket_stage[stage-1];
    end
  end

  // Stage taps
  wire [DEM_KIND_BITS-1:0] top_kind_f;
  wire [DEM_WAYS-1:0] top_mask_f;
  wire [DEM_WAY_BITS-1:0] top_scan_way_f;
  wire [DEM_BUCKET_BITS-1:0] top_scan_bucket_f;
  wire [DEM_KIND_BITS-1:0] top_kind_m;
  wire [DEM_WAYS-1:0] top_mask_m;
  wire [DEM_KEY_BITS-1:0] top_key_m;
  wire [DEM_KIND_BITS-1:0] top_kind_d;
  wire [DEM_KIND_BITS-1:0] top_kind_r;
  wire [DEM_KEY_BITS-1:0] top_key_r;
  wire [DEM_KIND_BITS-1:0] top_kind_s;
  wire [DEM_KEY_BITS-1:0] top_key_s;
  wire [DEM_TAG_BITS-1:0] top_tag_s;

  assign top_kind_f = top_kind_stage[DEM_STAGE_F];
  assign top_mask_f = top_mask_stage[DEM_STAGE_F];
  assign top_scan_way_f = top_scan_way_stage[DEM_STAGE_F];
  assign top_scan_bucket_f = top_scan_bucket_stage[DEM_STAGE_F];
  assign top_kind_m = top_kind_stage[DEM_STAGE_M];
  assign top_mask_m = top_mask_stage[DEM_STAGE_M];
  assign top_key_m = top_key_stage[DEM_STAGE_M];
  assign top_kind_d = top_kind_stage[DEM_STAGE_D];
  assign top_kind_r = top_kind_stage[DEM_STAGE_R];
  assign top_key_r = top_key_stage[DEM_STAGE_R];
  assign top_kind_s = top_kind_stage[DEM_STAGE_S];
  assign top_key_s = top_key_stage[DEM_STAGE_S];
  assign top_tag_s = top_tag_stage[DEM_STAGE_S];

  // Key chunks for the hash, chunk c from stage c
  wire [DEM_CHUNKS*DEM_CHUNK_BITS-1:0] top_chunks;

  genvar chunk;
  generate
    for (chunk = 0; chunk < DEM_CHUNKS; chunk = chunk + 1) begin : g_chunk
      if ((chunk + 1) * DEM_CHUNK_BITS <= DEM_KEY_BITS) begin : g_whole
        assign top_chunks[chunk*DEM_CHUNK_BITS+:DEM_CHUNK_BITS] =
            top_key_stage[DEM_STAGE_A+chunk][chunk*DEM_CHUNK_BITS+:DEM_CHUNK_BITS];
      end else begin : g_padded
        assign top_chunks[chunk*DEM_CHUNK_BITS+:DEM_CHUNK_BITS] = {
          {((chunk + 1) * DEM_CHUNK_BITS - DEM_KEY_BITS) {1'b0}},
          top_key_stage[DEM_STAGE_A+chunk][DEM_KEY_BITS-1:chunk*DEM_CHUNK_BITS]
        };
      end
    end
  endgenerate

  // Result register
  always @(posedge clk or negedge top_rst_n) begin
    if (!top_rst_n) begin
      top_res_valid_o <= 1'b0;
      top_res_hit_o   <= 1'b0;
    end else begin
      top_res_valid_o <= (top_kind_s == DEM_KIND_LOOKUP);
      top_res_hit_o   <= (top_kind_s == DEM_KIND_LOOKUP) & key_hit_s;
    end
  end

  always @(posedge clk) begin
    top_res_action_o <= key_action_s;
    top_res_way_o <= key_way_s;
    top_res_bucket_o <= key_bucket_s;
    top_res_slot_o <= key_slot_s;
    top_res_stash_o <= key_stash_s;
    top_res_stash_index_o <= key_stash_index_s;
    top_res_tag_o <= top_tag_s;
  end

  assign res_valid = top_res_valid_o;
  assign res_hit = top_res_hit_o;
  assign res_action = top_res_action_o;
  assign res_way = top_res_way_o;
  assign res_bucket = top_res_bucket_o;
  assign res_slot = top_res_slot_o;
  assign res_stash = top_res_stash_o;
  assign res_stash_index = top_res_stash_index_o;
  assign res_tag = top_res_tag_o;
  assign irq = cmd_irq;

  // Hash generator
  dem_hash u_hash (
      .clk(clk),
      .rst_n(top_rst_n),
      .top_chunks(top_chunks),
      .hash_bucket_f(hash_bucket_f),
      .hash_digest_f(hash_digest_f),
      .upd_hash_valid(upd_hash_valid),
      .hash_load_ready(hash_load_ready),
      .upd_hash_way(upd_hash_way),
      .upd_hash_degree(upd_hash_degree),
      .upd_hash_poly(upd_hash_poly),
      .upd_hash_init(upd_hash_init),
      .upd_hash_xorout(upd_hash_xorout),
      .upd_hash_reflect(upd_hash_reflect),
      .hash_load_done(hash_load_done),
      .hash_ready(hash_ready)
  );

  // Bucket stage
  dem_bkt u_bkt (
      .clk(clk),
      .rst_n(top_rst_n),
      .top_kind_f(top_kind_f),
      .top_mask_f(top_mask_f),
      .top_scan_way_f(top_scan_way_f),
      .top_scan_bucket_f(top_scan_bucket_f),
      .top_kind_m(top_kind_m),
      .top_mask_m(top_mask_m),
      .hash_bucket_f(hash_bucket_f),
      .hash_digest_f(hash_digest_f),
      .upd_bkt_we(upd_bkt_we),
      .upd_bkt_addr(upd_bkt_addr),
      .upd_bkt_wdata(upd_bkt_wdata),
      .bkt_word_d(bkt_word_d),
      .bkt_match_d(bkt_match_d),
      .bkt_match_slot_d(bkt_match_slot_d),
      .bkt_bucket_d(bkt_bucket_d),
      .bkt_digest_d(bkt_digest_d),
      .bkt_kb_read_d(bkt_kb_read_d),
      .bkt_kb_addr_d(bkt_kb_addr_d),
      .bkt_init_done(bkt_init_done)
  );

  // Key resolution
  dem_key u_key (
      .clk(clk),
      .rst_n(top_rst_n),
      .top_kind_m(top_kind_m),
      .top_key_m(top_key_m),
      .top_kind_d(top_kind_d),
      .top_kind_r(top_kind_r),
      .top_key_r(top_key_r),
      .bkt_match_d(bkt_match_d),
      .bkt_bucket_d(bkt_bucket_d),
      .bkt_kb_read_d(bkt_kb_read_d),
      .bkt_kb_addr_d(bkt_kb_addr_d),
      .upd_key_we(upd_key_we),
      .upd_act_we(upd_act_we),
      .upd_kb_addr(upd_kb_addr),
      .upd_key_wdata(upd_key_wdata),
      .upd_act_wdata(upd_act_wdata),
      .upd_stash_we(upd_stash_we),
      .upd_stash_index(upd_stash_index),
      .upd_stash_valid(upd_stash_valid),
      .upd_stash_key(upd_stash_key),
      .upd_stash_action(upd_stash_action),
      .key_key_r(key_key_r),
      .key_action_r(key_action_r),
      .key_hit_s(key_hit_s),
      .key_action_s(key_action_s),
      .key_way_s(key_way_s),
      .key_bucket_s(key_bucket_s),
      .key_slot_s(key_slot_s),
      .key_stash_s(key_stash_s),
      .key_stash_index_s(key_stash_index_s),
      .key_way_hit_s(key_way_hit_s),
      .key_stash_free_s(key_stash_free_s),
      .key_stash_free_index_s(key_stash_free_index_s),
      .key_stash_count(key_stash_count)
  );

  // Update engine
  dem_upd u_upd (
      .clk(clk),
      .rst_n(top_rst_n),
      .bkt_init_done(bkt_init_done),
      .hash_ready(hash_ready),
      .upd_lkp_ready(upd_lkp_ready),
      .upd_slot_kind(upd_slot_kind),
      .upd_slot_key(upd_slot_key),
      .upd_slot_mask(upd_slot_mask),
      .upd_slot_scan_way(upd_slot_scan_way),
      .upd_slot_scan_bucket(upd_slot_scan_bucket),
      .upd_lookup_mask(upd_lookup_mask),
      .top_kind_d(top_kind_d),
      .bkt_word_d(bkt_word_d),
      .bkt_match_d(bkt_match_d),
      .bkt_match_slot_d(bkt_match_slot_d),
      .bkt_bucket_d(bkt_bucket_d),
      .bkt_digest_d(bkt_digest_d),
      .bkt_kb_read_d(bkt_kb_read_d),
      .bkt_kb_addr_d(bkt_kb_addr_d),
      .top_kind_r(top_kind_r),
      .key_key_r(key_key_r),
      .key_action_r(key_action_r),
      .top_kind_s(top_kind_s),
      .key_hit_s(key_hit_s),
      .key_action_s(key_action_s),
      .key_way_s(key_way_s),
      .key_bucket_s(key_bucket_s),
      .key_slot_s(key_slot_s),
      .key_stash_s(key_stash_s),
      .key_stash_index_s(key_stash_index_s),
      .key_way_hit_s(key_way_hit_s),
      .key_stash_free_s(key_stash_free_s),
      .key_stash_free_index_s(key_stash_free_index_s),
      .upd_bkt_we(upd_bkt_we),
      .upd_bkt_addr(upd_bkt_addr),
      .upd_bkt_wdata(upd_bkt_wdata),
      .upd_key_we(upd_key_we),
      .upd_act_we(upd_act_we),
      .upd_kb_addr(upd_kb_addr),
      .upd_key_wdata(upd_key_wdata),
      .upd_act_wdata(upd_act_wdata),
      .upd_stash_we(upd_stash_we),
      .upd_stash_index(upd_stash_index),
      .upd_stash_valid(upd_stash_valid),
      .upd_stash_key(upd_stash_key),
      .upd_stash_action(upd_stash_action),
      .upd_hash_valid(upd_hash_valid),
      .hash_load_ready(hash_load_ready),
      .upd_hash_way(upd_hash_way),
      .upd_hash_degree(upd_hash_degree),
      .upd_hash_poly(upd_hash_poly),
      .upd_hash_init(upd_hash_init),
      .upd_hash_xorout(upd_hash_xorout),
      .upd_hash_reflect(upd_hash_reflect),
      .hash_load_done(hash_load_done),
      .cmd_op_valid(cmd_op_valid),
      .upd_op_ready(upd_op_ready),
      .cmd_op_opcode(cmd_op_opcode),
      .cmd_op_key(cmd_op_key),
      .cmd_op_action(cmd_op_action),
      .cmd_op_way(cmd_op_way),
      .cmd_op_to(cmd_op_to),
      .cmd_op_degree(cmd_op_degree),
      .cmd_op_reflect(cmd_op_reflect),
      .cmd_op_poly(cmd_op_poly),
      .cmd_op_init(cmd_op_init),
      .cmd_op_xorout(cmd_op_xorout),
      .upd_cpl_valid(upd_cpl_valid),
      .upd_cpl_rehash(upd_cpl_rehash),
      .upd_cpl_status(upd_cpl_status),
      .upd_cpl_seq(upd_cpl_seq),
      .upd_cpl_way(upd_cpl_way),
      .upd_cpl_bucket(upd_cpl_bucket),
      .upd_cpl_slot(upd_cpl_slot),
      .upd_cpl_stash(upd_cpl_stash),
      .upd_cpl_stash_index(upd_cpl_stash_index),
      .upd_cpl_action(upd_cpl_action),
      .upd_cpl_moves(upd_cpl_moves),
      .upd_cpl_walk_seq(upd_cpl_walk_seq),
      .upd_mig_start(upd_mig_start),
      .upd_mig_resume(upd_mig_resume),
      .mig_move_valid(mig_move_valid),
      .upd_move_ready(upd_move_ready),
      .mig_move_bucket(mig_move_bucket),
      .upd_move_done(upd_move_done),
      .upd_move_result(upd_move_result),
      .mig_end_valid(mig_end_valid),
      .mig_end_paused(mig_end_paused),
      .mig_end_moves(mig_end_moves),
      .lrn_ins_valid(lrn_ins_valid),
      .upd_ins_ready(upd_ins_ready),
      .lrn_ins_key(lrn_ins_key),
      .lrn_ins_action(lrn_ins_action),
      .upd_lrn_done(upd_lrn_done),
      .upd_lrn_release(upd_lrn_release),
      .upd_spare(upd_spare),
      .upd_mig_state(upd_mig_state),
      .upd_mig_from(upd_mig_from),
      .upd_busy(upd_busy),
      .upd_seq(upd_seq)
  );

  // Command unit
  dem_cmd u_cmd (
      .clk(clk),
      .rst_n(top_rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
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
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .cmd_irq(cmd_irq),
      .cmd_op_valid(cmd_op_valid),
      .upd_op_ready(upd_op_ready),
      .cmd_op_opcode(cmd_op_opcode),
      .cmd_op_key(cmd_op_key),
      .cmd_op_action(cmd_op_action),
      .cmd_op_way(cmd_op_way),
      .cmd_op_to(cmd_op_to),
      .cmd_op_degree(cmd_op_degree),
      .cmd_op_reflect(cmd_op_reflect),
      .cmd_op_poly(cmd_op_poly),
      .cmd_op_init(cmd_op_init),
      .cmd_op_xorout(cmd_op_xorout),
      .upd_cpl_valid(upd_cpl_valid),
      .upd_cpl_rehash(upd_cpl_rehash),
      .upd_cpl_status(upd_cpl_status),
      .upd_cpl_seq(upd_cpl_seq),
      .upd_cpl_way(upd_cpl_way),
      .upd_cpl_bucket(upd_cpl_bucket),
      .upd_cpl_slot(upd_cpl_slot),
      .upd_cpl_stash(upd_cpl_stash),
      .upd_cpl_stash_index(upd_cpl_stash_index),
      .upd_cpl_action(upd_cpl_action),
      .upd_cpl_moves(upd_cpl_moves),
      .upd_cpl_walk_seq(upd_cpl_walk_seq),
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
      .lrn_evt_level(lrn_evt_level)
  );

  // Migration engine
  dem_mig u_mig (
      .clk(clk),
      .rst_n(top_rst_n),
      .upd_mig_start(upd_mig_start),
      .upd_mig_resume(upd_mig_resume),
      .mig_move_valid(mig_move_valid),
      .upd_move_ready(upd_move_ready),
      .mig_move_bucket(mig_move_bucket),
      .upd_move_done(upd_move_done),
      .upd_move_result(upd_move_result),
      .mig_end_valid(mig_end_valid),
      .mig_end_paused(mig_end_paused),
      .mig_end_moves(mig_end_moves),
      .mig_bucket(mig_bucket)
  );

  // Learn unit, flow build only. In the host build the command unit answers
  // its window with SLVERR, and no learn insert is ever offered.
  generate
    if (DEM_LEARN != 0) begin : g_learn
      dem_lrn u_lrn (
          .clk(clk),
          .rst_n(top_rst_n),
          .top_kind_s(top_kind_s),
          .top_key_s(top_key_s),
          .top_tag_s(top_tag_s),
          .key_hit_s(key_hit_s),
          .lrn_ins_valid(lrn_ins_valid),
          .upd_ins_ready(upd_ins_ready),
          .lrn_ins_key(lrn_ins_key),
          .lrn_ins_action(lrn_ins_action),
          .upd_lrn_done(upd_lrn_done),
          .upd_lrn_release(upd_lrn_release),
          .upd_cpl_status(upd_cpl_status),
          .upd_cpl_seq(upd_cpl_seq),
          .upd_cpl_way(upd_cpl_way),
          .upd_cpl_bucket(upd_cpl_bucket),
          .upd_cpl_slot(upd_cpl_slot),
          .upd_cpl_stash(upd_cpl_stash),
          .upd_cpl_stash_index(upd_cpl_stash_index),
          .cmd_lrn_wr_en(cmd_lrn_wr_en),
          .cmd_lrn_wr_word(cmd_lrn_wr_word),
          .cmd_lrn_wr_data(cmd_lrn_wr_data),
          .cmd_lrn_wr_strb(cmd_lrn_wr_strb),
          .lrn_wr_error(lrn_wr_error),
          .cmd_lrn_ar_take(cmd_lrn_ar_take),
          .cmd_lrn_ar_word(cmd_lrn_ar_word),
          .lrn_rd_data(lrn_rd_data),
          .lrn_rd_error(lrn_rd_error),
          .lrn_evt_level(lrn_evt_level)
      );
    end else begin : g_no_learn
      assign lrn_ins_valid = 1'b0;
      assign lrn_ins_key = {DEM_KEY_BITS{1'b0}};
      assign lrn_ins_action = {DEM_ACTION_BITS{1'b0}};
      assign lrn_wr_error = 1'b1;
      assign lrn_rd_data = {DEM_AXI_DATA_BITS{1'b0}};
      assign lrn_rd_error = 1'b1;
      assign lrn_evt_level = {TOP_EVTQ_LEVEL_BITS{1'b0}};
    end
  endgenerate
endmodule
