// Update engine and key resolution, connected to each other as in the top
// level. Only the signals that leave the pair in the top level are ports.
module dem_upd_key (
    clk,
    rst_n,
    bkt_init_done,
    hash_ready,
    upd_lkp_ready,
    upd_slot_kind,
    upd_slot_key,
    upd_slot_mask,
    upd_slot_scan_way,
    upd_slot_scan_bucket,
    upd_lookup_mask,
    top_kind_d,
    bkt_word_d,
    bkt_match_d,
    bkt_match_slot_d,
    bkt_bucket_d,
    bkt_digest_d,
    bkt_kb_read_d,
    bkt_kb_addr_d,
    top_kind_r,
    top_kind_s,
    key_hit_s,
    key_action_s,
    key_way_s,
    key_bucket_s,
    key_slot_s,
    key_stash_s,
    key_stash_index_s,
    upd_bkt_we,
    upd_bkt_addr,
    upd_bkt_wdata,
    upd_hash_valid,
    hash_load_ready,
    upd_hash_way,
    upd_hash_degree,
    upd_hash_poly,
    upd_hash_init,
    upd_hash_xorout,
    upd_hash_reflect,
    hash_load_done,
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
    upd_mig_start,
    upd_mig_resume,
    mig_move_valid,
    upd_move_ready,
    mig_move_bucket,
    upd_move_done,
    upd_move_result,
    mig_end_valid,
    mig_end_paused,
    mig_end_moves,
    lrn_ins_valid,
    upd_ins_ready,
    lrn_ins_key,
    lrn_ins_action,
    upd_lrn_done,
    upd_lrn_release,
    upd_spare,
    upd_mig_state,
    upd_mig_from,
    upd_busy,
    upd_seq,
    top_kind_m,
    top_key_m,
    top_key_r,
    key_stash_count
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire bkt_init_done;
  input wire hash_ready;
  output wire upd_lkp_ready;
  output wire [DEM_KIND_BITS-1:0] upd_slot_kind;
  output wire [DEM_KEY_BITS-1:0] upd_slot_key;
  output wire [DEM_WAYS-1:0] upd_slot_mask;
  output wire [DEM_WAY_BITS-1:0] upd_slot_scan_way;
  output wire [DEM_BUCKET_BITS-1:0] upd_slot_scan_bucket;
  output wire [DEM_WAYS-1:0] upd_lookup_mask;
  input wire [DEM_KIND_BITS-1:0] top_kind_d;
  input wire [DEM_WAYS*DEM_BW_BITS-1:0] bkt_word_d;
  input wire [DEM_WAYS-1:0] bkt_match_d;
  input wire [DEM_WAYS*DEM_SLOT_BITS-1:0] bkt_match_slot_d;
  input wire [DEM_WAYS*DEM_BUCKET_BITS-1:0] bkt_bucket_d;
  input wire [DEM_WAYS*DEM_DIGEST_BITS-1:0] bkt_digest_d;
  input wire [DEM_WAYS-1:0] bkt_kb_read_d;
  input wire [DEM_WAYS*DEM_KB_ADDR_BITS-1:0] bkt_kb_addr_d;
  input wire [DEM_KIND_BITS-1:0] top_kind_r;
  input wire [DEM_KIND_BITS-1:0] top_kind_s;
  output wire key_hit_s;
  output wire [DEM_ACTION_BITS-1:0] key_action_s;
  output wire [DEM_WAY_BITS-1:0] key_way_s;
  output wire [DEM_BUCKET_BITS-1:0] key_bucket_s;
  output wire [DEM_SLOT_BITS-1:0] key_slot_s;
  output wire key_stash_s;
  output wire [DEM_STASH_BITS-1:0] key_stash_index_s;
  output wire [DEM_WAYS-1:0] upd_bkt_we;
  output wire [DEM_WAYS*DEM_BUCKET_BITS-1:0] upd_bkt_addr;
  output wire [DEM_WAYS*DEM_BW_BITS-1:0] upd_bkt_wdata;
  output wire upd_hash_valid;
  input wire hash_load_ready;
  output wire [DEM_WAY_BITS-1:0] upd_hash_way;
  output wire [DEM_DEGREE_BITS-1:0] upd_hash_degree;
  output wire [DEM_CRC_BITS-1:0] upd_hash_poly;
  output wire [DEM_CRC_BITS-1:0] upd_hash_init;
  output wire [DEM_CRC_BITS-1:0] upd_hash_xorout;
  output wire upd_hash_reflect;
  input wire hash_load_done;
  input wire cmd_op_valid;
  output wire upd_op_ready;
  input wire [DEM_OPCODE_BITS-1:0] cmd_op_opcode;
  input wire [DEM_KEY_BITS-1:0] cmd_op_key;
  input wire [DEM_ACTION_BITS-1:0] cmd_op_action;
  input wire [DEM_WAY_BITS-1:0] cmd_op_way;
  input wire [DEM_WAY_BITS-1:0] cmd_op_to;
  input wire [DEM_DEGREE_BITS-1:0] cmd_op_degree;
  input wire cmd_op_reflect;
  input wire [DEM_CRC_BITS-1:0] cmd_op_poly;
  input wire [DEM_CRC_BITS-1:0] cmd_op_init;
  input wire [DEM_CRC_BITS-1:0] cmd_op_xorout;
  output wire upd_cpl_valid;
  output wire upd_cpl_rehash;
  output wire [DEM_STATUS_BITS-1:0] upd_cpl_status;
  output wire [DEM_SEQ_BITS-1:0] upd_cpl_seq;
  output wire [DEM_WAY_BITS-1:0] upd_cpl_way;
  output wire [DEM_BUCKET_BITS-1:0] upd_cpl_bucket;
  output wire [DEM_SLOT_BITS-1:0] upd_cpl_slot;
  output wire upd_cpl_stash;
  output wire [DEM_STASH_BITS-1:0] upd_cpl_stash_index;
  output wire [DEM_ACTION_BITS-1:0] upd_cpl_action;
  output wire [31:0] upd_cpl_moves;
  output wire [DEM_SEQ_BITS-1:0] upd_cpl_walk_seq;
  output wire upd_mig_start;
  output wire upd_mig_resume;
  input wire mig_move_valid;
  output wire upd_move_ready;
  input wire [DEM_BUCKET_BITS-1:0] mig_move_bucket;
  output wire upd_move_done;
  output wire [DEM_MOVE_BITS-1:0] upd_move_result;
  input wire mig_end_valid;
  input wire mig_end_paused;
  input wire [31:0] mig_end_moves;
  input wire lrn_ins_valid;
  output wire upd_ins_ready;
  input wire [DEM_KEY_BITS-1:0] lrn_ins_key;
  input wire [DEM_ACTION_BITS-1:0] lrn_ins_action;
  output wire upd_lrn_done;
  output wire upd_lrn_release;
  output wire [DEM_WAY_BITS-1:0] upd_spare;
  output wire [DEM_MIG_BITS-1:0] upd_mig_state;
  output wire [DEM_WAY_BITS-1:0] upd_mig_from;
  output wire upd_busy;
  output wire [DEM_SEQ_BITS-1:0] upd_seq;
  input wire [DEM_KIND_BITS-1:0] top_kind_m;
  input wire [DEM_KEY_BITS-1:0] top_key_m;
  input wire [DEM_KEY_BITS-1:0] top_key_r;
  output wire [DEM_STASH_COUNT_BITS-1:0] key_stash_count;

  // between the two units
  wire [DEM_WAYS*DEM_KEY_BITS-1:0] key_key_r;
  wire [DEM_WAYS*DEM_ACTION_BITS-1:0] key_action_r;
  wire [DEM_WAYS-1:0] key_way_hit_s;
  wire key_stash_free_s;
  wire [DEM_STASH_BITS-1:0] key_stash_free_index_s;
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

  dem_upd u_upd (
      .clk(clk),
      .rst_n(rst_n),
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

  dem_key u_key (
      .clk(clk),
      .rst_n(rst_n),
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

endmodule
