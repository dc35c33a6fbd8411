// Update engine. It runs one table operation at a time and does every read
// and write in a lookup slot taken by the scheduler, so each table change is
// atomic for lookups. The sequencer steps the operation through its slots.
// This level holds the operation's data (its key and action, the scanned
// entry and the victim fields) and ties the sequencer to the scheduler,
// placement, write, roles and completion blocks.
module dem_upd (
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
    key_key_r,
    key_action_r,
    top_kind_s,
    key_hit_s,
    key_action_s,
    key_way_s,
    key_bucket_s,
    key_slot_s,
    key_stash_s,
    key_stash_index_s,
    key_way_hit_s,
    key_stash_free_s,
    key_stash_free_index_s,
    upd_bkt_we,
    upd_bkt_addr,
    upd_bkt_wdata,
    upd_key_we,
    upd_act_we,
    upd_kb_addr,
    upd_key_wdata,
    upd_act_wdata,
    upd_stash_we,
    upd_stash_index,
    upd_stash_valid,
    upd_stash_key,
    upd_stash_action,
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
    upd_seq
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  input wire clk;
  input wire rst_n;
  // table state
  input wire bkt_init_done;
  input wire hash_ready;
  // slot scheduler: lookup ready (a flop) and the engine's slot, offered only
  // while upd_lkp_ready is low
  output wire upd_lkp_ready;
  output wire [DEM_KIND_BITS-1:0] upd_slot_kind;
  output wire [DEM_KEY_BITS-1:0] upd_slot_key;
  output wire [DEM_WAYS-1:0] upd_slot_mask;
  output wire [DEM_WAY_BITS-1:0] upd_slot_scan_way;
  output wire [DEM_BUCKET_BITS-1:0] upd_slot_scan_bucket;
  // probe mask for lookups, sampled by the spine at accept
  output wire [DEM_WAYS-1:0] upd_lookup_mask;
  // probe results: bucket stage (_d)
  input wire [DEM_KIND_BITS-1:0] top_kind_d;
  input wire [DEM_WAYS*DEM_BW_BITS-1:0] bkt_word_d;
  input wire [DEM_WAYS-1:0] bkt_match_d;
  // The victim slot is taken from the key bank address, the slot its key was
  // read at, so the digest-matched slot is left to the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DEM_WAYS*DEM_SLOT_BITS-1:0] bkt_match_slot_d;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [DEM_WAYS*DEM_BUCKET_BITS-1:0] bkt_bucket_d;
  input wire [DEM_WAYS*DEM_DIGEST_BITS-1:0] bkt_digest_d;
  input wire [DEM_WAYS-1:0] bkt_kb_read_d;
  input wire [DEM_WAYS*DEM_KB_ADDR_BITS-1:0] bkt_kb_addr_d;
  // probe results: bank words (_r)
  input wire [DEM_KIND_BITS-1:0] top_kind_r;
  input wire [DEM_WAYS*DEM_KEY_BITS-1:0] key_key_r;
  input wire [DEM_WAYS*DEM_ACTION_BITS-1:0] key_action_r;
  // probe results: select (_s)
  input wire [DEM_KIND_BITS-1:0] top_kind_s;
  input wire key_hit_s;
  input wire [DEM_ACTION_BITS-1:0] key_action_s;
  input wire [DEM_WAY_BITS-1:0] key_way_s;
  input wire [DEM_BUCKET_BITS-1:0] key_bucket_s;
  input wire [DEM_SLOT_BITS-1:0] key_slot_s;
  input wire key_stash_s;
  input wire [DEM_STASH_BITS-1:0] key_stash_index_s;
  input wire [DEM_WAYS-1:0] key_way_hit_s;
  input wire key_stash_free_s;
  input wire [DEM_STASH_BITS-1:0] key_stash_free_index_s;
  // bucket writes, held from the WRITE slot's accept until it has passed _d
  output wire [DEM_WAYS-1:0] upd_bkt_we;
  output wire [DEM_WAYS*DEM_BUCKET_BITS-1:0] upd_bkt_addr;
  output wire [DEM_WAYS*DEM_BW_BITS-1:0] upd_bkt_wdata;
  // key and action writes
  output wire [DEM_WAYS-1:0] upd_key_we;
  output wire [DEM_WAYS-1:0] upd_act_we;
  output wire [DEM_WAYS*DEM_KB_ADDR_BITS-1:0] upd_kb_addr;
  output wire [DEM_WAYS*DEM_KEY_BITS-1:0] upd_key_wdata;
  output wire [DEM_WAYS*DEM_ACTION_BITS-1:0] upd_act_wdata;
  // stash write
  output wire upd_stash_we;
  output wire [DEM_STASH_BITS-1:0] upd_stash_index;
  output wire upd_stash_valid;
  output wire [DEM_KEY_BITS-1:0] upd_stash_key;
  output wire [DEM_ACTION_BITS-1:0] upd_stash_action;
  // hash configuration load
  output wire upd_hash_valid;
  input wire hash_load_ready;
  output wire [DEM_WAY_BITS-1:0] upd_hash_way;
  output wire [DEM_DEGREE_BITS-1:0] upd_hash_degree;
  output wire [DEM_CRC_BITS-1:0] upd_hash_poly;
  output wire [DEM_CRC_BITS-1:0] upd_hash_init;
  output wire [DEM_CRC_BITS-1:0] upd_hash_xorout;
  output wire upd_hash_reflect;
  input wire hash_load_done;
  // command source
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
  // results, shared by commands (upd_cpl_valid) and learn inserts (upd_lrn_done)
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
  output wire [DEM_MOVES_BITS-1:0] upd_cpl_moves;
  output wire [DEM_SEQ_BITS-1:0] upd_cpl_walk_seq;
  // migration engine
  output wire upd_mig_start;
  output wire upd_mig_resume;
  input wire mig_move_valid;
  output wire upd_move_ready;
  input wire [DEM_BUCKET_BITS-1:0] mig_move_bucket;
  output wire upd_move_done;
  output wire [DEM_MOVE_BITS-1:0] upd_move_result;
  input wire mig_end_valid;
  input wire mig_end_paused;
  input wire [DEM_MOVES_BITS-1:0] mig_end_moves;
  // learn unit
  input wire lrn_ins_valid;
  output wire upd_ins_ready;
  input wire [DEM_KEY_BITS-1:0] lrn_ins_key;
  input wire [DEM_ACTION_BITS-1:0] lrn_ins_action;
  output wire upd_lrn_done;
  output wire upd_lrn_release;
  // roles and status
  output wire [DEM_WAY_BITS-1:0] upd_spare;
  output wire [DEM_MIG_BITS-1:0] upd_mig_state;
  output wire [DEM_WAY_BITS-1:0] upd_mig_from;
  output wire upd_busy;
  output wire [DEM_SEQ_BITS-1:0] upd_seq;

  // Bucket word with one slot emptied
  function [DEM_BW_BITS-1:0] bucket_clear;
    input [DEM_BW_BITS-1:0] word;
    input [DEM_SLOT_BITS-1:0] slot_index;
    integer slot;
    begin
      bucket_clear = word;
      for (slot = 0; slot < DEM_SLOTS; slot = slot + 1) begin
        if (slot_index == slot[DEM_SLOT_BITS-1:0]) begin
          bucket_clear[DEM_BW_VALID_LSB+slot] = 1'b0;
          bucket_clear[DEM_BW_DIGEST_LSB+slot*DEM_DIGEST_BITS+:DEM_DIGEST_BITS] =
              {DEM_DIGEST_BITS{1'b0}};
        end
      end
      bucket_clear[DEM_BW_OCC_LSB+:DEM_OCC_BITS] = word[DEM_BW_OCC_LSB+:DEM_OCC_BITS] - 1'b1;
    end
  endfunction

  // Lowest set bit of a slot vector
  function [DEM_SLOT_BITS-1:0] lowest_slot;
    input [DEM_SLOTS-1:0] slots;
    integer slot;
    begin
      lowest_slot = {DEM_SLOT_BITS{1'b0}};
      for (slot = DEM_SLOTS - 1; slot >= 0; slot = slot - 1) begin
        if (slots[slot]) begin
          lowest_slot = slot[DEM_SLOT_BITS-1:0];
        end
      end
    end
  endfunction

  // Operation state from the sequencer
  wire upd_table_ready;
  wire upd_idle;
  wire upd_decide;
  wire upd_pick_learn;
  wire upd_op_learn;
  wire upd_op_move;
  wire [DEM_WAY_BITS-1:0] upd_op_way;

  // Operation data
  reg [DEM_KEY_BITS-1:0] upd_op_key;
  reg [DEM_ACTION_BITS-1:0] upd_op_action;
  reg [DEM_DEGREE_BITS-1:0] upd_op_degree;
  reg [DEM_CRC_BITS-1:0] upd_op_poly;
  reg [DEM_CRC_BITS-1:0] upd_op_init;
  reg [DEM_CRC_BITS-1:0] upd_op_xorout;
  reg upd_op_reflect;

  // Slot request
  wire upd_req_valid;
  wire [DEM_KIND_BITS-1:0] upd_req_kind;
  wire [DEM_WAYS-1:0] upd_req_mask;
  wire [DEM_WAYS-1:0] upd_req_cand;
  wire [DEM_WAY_BITS-1:0] upd_req_scan_way;
  wire [DEM_BUCKET_BITS-1:0] upd_req_scan_bucket;
  wire upd_req_victim;
  reg [DEM_KEY_BITS-1:0] upd_req_victim_key;
  wire upd_grant;

  // Slot results
  wire upd_scan_at_d;
  wire upd_scan_at_r;
  wire upd_scan_ready;
  wire upd_probe_at_d;
  wire upd_probe_at_r;
  wire upd_probe_at_s;
  wire upd_phase_first;
  wire upd_write_at_d;
  wire [DEM_WAYS-1:0] upd_scan_select;
  reg [DEM_BW_BITS-1:0] upd_scan_word_d;
  reg [DEM_KEY_BITS-1:0] upd_scan_key_r;
  reg [DEM_ACTION_BITS-1:0] upd_scan_action_r;
  wire upd_scan_empty_d;
  reg [DEM_KEY_BITS-1:0] upd_scan_key;
  reg [DEM_ACTION_BITS-1:0] upd_scan_action;
  reg [DEM_BW_BITS-1:0] upd_vacate_word;
  reg [DEM_BW_BITS-1:0] upd_hit_word_s;
  reg [DEM_BW_BITS-1:0] upd_hit_clear_word;

  // Placement and victims
  wire [DEM_WAYS*DEM_BW_BITS-1:0] upd_probe_word;
  wire upd_place_valid;
  wire [DEM_WAY_BITS-1:0] upd_place_way;
  wire [DEM_BUCKET_BITS-1:0] upd_place_bucket;
  wire [DEM_SLOT_BITS-1:0] upd_place_slot;
  wire [DEM_BW_BITS-1:0] upd_place_word;
  wire [DEM_WAYS-1:0] upd_first_read;
  wire [DEM_WAYS*DEM_BUCKET_BITS-1:0] upd_first_bucket;
  wire [DEM_WAYS*DEM_SLOT_BITS-1:0] upd_first_slot;
  wire [DEM_WAYS*DEM_BW_BITS-1:0] upd_first_word;
  wire [DEM_WAYS*DEM_KEY_BITS-1:0] upd_victim_keys;
  wire [DEM_WAYS*DEM_ACTION_BITS-1:0] upd_victim_actions;
  wire [DEM_WAY_BITS-1:0] upd_victim_way;
  wire [DEM_WAY_BITS-1:0] upd_victim_pick;
  reg [DEM_KEY_BITS-1:0] upd_victim_pick_key;
  reg [DEM_KEY_BITS-1:0] upd_victim_key;
  reg [DEM_ACTION_BITS-1:0] upd_victim_action;
  reg [DEM_BUCKET_BITS-1:0] upd_evict_bucket;
  reg [DEM_SLOT_BITS-1:0] upd_evict_slot;
  reg [DEM_BW_BITS-1:0] upd_evict_word;

  // Write plan
  wire upd_write_load;
  wire upd_plan_target;
  wire [DEM_WAY_BITS-1:0] upd_plan_target_way;
  wire [DEM_BUCKET_BITS-1:0] upd_plan_target_bucket;
  wire [DEM_SLOT_BITS-1:0] upd_plan_target_slot;
  wire [DEM_BW_BITS-1:0] upd_plan_target_word;
  wire upd_plan_target_bkt;
  wire upd_plan_target_key;
  wire upd_plan_target_act;
  wire upd_plan_target_victim;
  wire upd_plan_evict;
  wire upd_plan_vacate;
  wire upd_plan_stash;
  wire [DEM_STASH_BITS-1:0] upd_plan_stash_index;
  wire upd_plan_stash_valid;
  wire upd_write_start;

  // Result of a WRITE
  wire [DEM_STATUS_BITS-1:0] upd_res_next_status;
  wire [DEM_WAY_BITS-1:0] upd_res_next_way;
  wire [DEM_BUCKET_BITS-1:0] upd_res_next_bucket;
  wire [DEM_SLOT_BITS-1:0] upd_res_next_slot;
  wire upd_res_next_stash;
  wire [DEM_STASH_BITS-1:0] upd_res_next_stash_index;

  // Finish
  wire upd_fin;
  wire upd_fin_commit;
  wire upd_fin_end;
  wire [DEM_STATUS_BITS-1:0] upd_fin_status;
  wire upd_fin_loc_s;
  wire upd_fin_write;
  wire upd_fin_action;
  wire [DEM_MOVE_BITS-1:0] upd_fin_move_result;

  // Roles and walk end
  wire [DEM_WAYS-1:0] upd_cand_mask;
  wire [DEM_WAYS-1:0] upd_from_mask;
  wire upd_role_start;
  wire upd_role_resume;
  wire upd_end_paused;
  wire [DEM_MOVES_BITS-1:0] upd_end_moves;

  wire upd_probe_release;

  integer way;

  // Table ready after reset
  assign upd_table_ready = bkt_init_done && hash_ready;

  // Scanned bucket of the from way. The way is selected by a one-hot copy
  // of the scan way, and the key and action are registered before they are
  // used, because a 5-to-1 select of a 320-bit key left too little slack in
  // front of the registers it feeds.
  always @(*) begin
    upd_scan_word_d = {DEM_BW_BITS{1'b0}};
    upd_scan_key_r = {DEM_KEY_BITS{1'b0}};
    upd_scan_action_r = {DEM_ACTION_BITS{1'b0}};
    for (way = 0; way < DEM_WAYS; way = way + 1) begin
      upd_scan_word_d = upd_scan_word_d |
          ({DEM_BW_BITS{upd_scan_select[way]}} & bkt_word_d[way*DEM_BW_BITS+:DEM_BW_BITS]);
      upd_scan_key_r = upd_scan_key_r |
          ({DEM_KEY_BITS{upd_scan_select[way]}} & key_key_r[way*DEM_KEY_BITS+:DEM_KEY_BITS]);
      upd_scan_action_r = upd_scan_action_r | ({DEM_ACTION_BITS{upd_scan_select[way]}} &
          key_action_r[way*DEM_ACTION_BITS+:DEM_ACTION_BITS]);
    end
  end

  assign upd_scan_empty_d = ~|upd_scan_word_d[DEM_BW_VALID_LSB+:DEM_SLOTS];

  // Victim fields and the hit way's bucket word
  always @(*) begin
    upd_victim_pick_key = {DEM_KEY_BITS{1'b0}};
    upd_victim_key = {DEM_KEY_BITS{1'b0}};
    upd_victim_action = {DEM_ACTION_BITS{1'b0}};
    upd_evict_bucket = {DEM_BUCKET_BITS{1'b0}};
    upd_evict_slot = {DEM_SLOT_BITS{1'b0}};
    upd_evict_word = {DEM_BW_BITS{1'b0}};
    upd_hit_word_s = {DEM_BW_BITS{1'b0}};
    for (way = 0; way < DEM_WAYS; way = way + 1) begin
      if (upd_victim_pick == way[DEM_WAY_BITS-1:0]) begin
        upd_victim_pick_key = upd_victim_keys[way*DEM_KEY_BITS+:DEM_KEY_BITS];
      end
      if (upd_victim_way == way[DEM_WAY_BITS-1:0]) begin
        upd_victim_key = upd_victim_keys[way*DEM_KEY_BITS+:DEM_KEY_BITS];
        upd_victim_action = upd_victim_actions[way*DEM_ACTION_BITS+:DEM_ACTION_BITS];
        upd_evict_bucket = upd_first_bucket[way*DEM_BUCKET_BITS+:DEM_BUCKET_BITS];
        upd_evict_slot = upd_first_slot[way*DEM_SLOT_BITS+:DEM_SLOT_BITS];
        upd_evict_word = upd_first_word[way*DEM_BW_BITS+:DEM_BW_BITS];
      end
      upd_hit_word_s = upd_hit_word_s |
          ({DEM_BW_BITS{key_way_hit_s[way]}} & upd_probe_word[way*DEM_BW_BITS+:DEM_BW_BITS]);
    end
  end

  // Operation data. The source's fields are taken in every idle cycle rather
  // than only at accept, so that these wide enables do not wait for the
  // arbitration. Nothing reads them between operations.
  always @(posedge clk) begin
    if (upd_idle) begin
      upd_op_key <= upd_pick_learn ? lrn_ins_key : cmd_op_key;
      upd_op_action <= upd_pick_learn ? lrn_ins_action : cmd_op_action;
      upd_op_degree <= cmd_op_degree;
      upd_op_poly <= cmd_op_poly;
      upd_op_init <= cmd_op_init;
      upd_op_xorout <= cmd_op_xorout;
      upd_op_reflect <= cmd_op_reflect;
    end else if (upd_scan_ready) begin
      upd_op_key <= upd_scan_key;
      upd_op_action <= upd_scan_action;
    end

    // Bucket word of the hit with its slot emptied, for DELETE
    if (upd_probe_at_s && upd_phase_first) begin
      upd_hit_clear_word <= bucket_clear(upd_hit_word_s, key_slot_s);
    end

    if (upd_scan_at_d) begin
      upd_vacate_word <=
          bucket_clear(upd_scan_word_d, lowest_slot(upd_scan_word_d[DEM_BW_VALID_LSB+:DEM_SLOTS]));
    end

    if (upd_scan_at_r) begin
      upd_scan_key <= upd_scan_key_r;
      upd_scan_action <= upd_scan_action_r;
    end

    // Taken in every decide cycle, used only by a victim PROBE
    if (upd_decide) begin
      upd_req_victim_key <= upd_victim_pick_key;
    end
  end

  // Sequencer
  dem_upd_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .upd_table_ready(upd_table_ready),
      .cmd_op_valid(cmd_op_valid),
      .upd_op_ready(upd_op_ready),
      .cmd_op_opcode(cmd_op_opcode),
      .cmd_op_way(cmd_op_way),
      .cmd_op_to(cmd_op_to),
      .mig_move_valid(mig_move_valid),
      .upd_move_ready(upd_move_ready),
      .mig_move_bucket(mig_move_bucket),
      .mig_end_valid(mig_end_valid),
      .mig_end_paused(mig_end_paused),
      .mig_end_moves(mig_end_moves),
      .lrn_ins_valid(lrn_ins_valid),
      .upd_ins_ready(upd_ins_ready),
      .hash_load_ready(hash_load_ready),
      .hash_load_done(hash_load_done),
      .upd_grant(upd_grant),
      .top_kind_d(top_kind_d),
      .top_kind_r(top_kind_r),
      .top_kind_s(top_kind_s),
      .key_hit_s(key_hit_s),
      .key_way_s(key_way_s),
      .key_bucket_s(key_bucket_s),
      .key_slot_s(key_slot_s),
      .key_stash_s(key_stash_s),
      .key_stash_index_s(key_stash_index_s),
      .key_stash_free_s(key_stash_free_s),
      .key_stash_free_index_s(key_stash_free_index_s),
      .upd_scan_empty_d(upd_scan_empty_d),
      .upd_place_valid(upd_place_valid),
      .upd_place_way(upd_place_way),
      .upd_place_bucket(upd_place_bucket),
      .upd_place_slot(upd_place_slot),
      .upd_place_word(upd_place_word),
      .upd_first_read(upd_first_read),
      .upd_evict_bucket(upd_evict_bucket),
      .upd_evict_slot(upd_evict_slot),
      .upd_hit_clear_word(upd_hit_clear_word),
      .upd_spare(upd_spare),
      .upd_mig_state(upd_mig_state),
      .upd_mig_from(upd_mig_from),
      .upd_lookup_mask(upd_lookup_mask),
      .upd_cand_mask(upd_cand_mask),
      .upd_from_mask(upd_from_mask),
      .upd_idle(upd_idle),
      .upd_decide(upd_decide),
      .upd_pick_learn(upd_pick_learn),
      .upd_busy(upd_busy),
      .upd_hash_valid(upd_hash_valid),
      .upd_op_learn(upd_op_learn),
      .upd_op_move(upd_op_move),
      .upd_op_way(upd_op_way),
      .upd_req_valid(upd_req_valid),
      .upd_req_kind(upd_req_kind),
      .upd_req_mask(upd_req_mask),
      .upd_req_cand(upd_req_cand),
      .upd_req_scan_way(upd_req_scan_way),
      .upd_req_scan_bucket(upd_req_scan_bucket),
      .upd_req_victim(upd_req_victim),
      .upd_scan_select(upd_scan_select),
      .upd_scan_at_d(upd_scan_at_d),
      .upd_scan_at_r(upd_scan_at_r),
      .upd_scan_ready(upd_scan_ready),
      .upd_probe_at_d(upd_probe_at_d),
      .upd_probe_at_r(upd_probe_at_r),
      .upd_probe_at_s(upd_probe_at_s),
      .upd_phase_first(upd_phase_first),
      .upd_write_at_d(upd_write_at_d),
      .upd_victim_way(upd_victim_way),
      .upd_victim_pick(upd_victim_pick),
      .upd_write_load(upd_write_load),
      .upd_plan_target(upd_plan_target),
      .upd_plan_target_way(upd_plan_target_way),
      .upd_plan_target_bucket(upd_plan_target_bucket),
      .upd_plan_target_slot(upd_plan_target_slot),
      .upd_plan_target_word(upd_plan_target_word),
      .upd_plan_target_bkt(upd_plan_target_bkt),
      .upd_plan_target_key(upd_plan_target_key),
      .upd_plan_target_act(upd_plan_target_act),
      .upd_plan_target_victim(upd_plan_target_victim),
      .upd_plan_evict(upd_plan_evict),
      .upd_plan_vacate(upd_plan_vacate),
      .upd_plan_stash(upd_plan_stash),
      .upd_plan_stash_index(upd_plan_stash_index),
      .upd_plan_stash_valid(upd_plan_stash_valid),
      .upd_res_next_status(upd_res_next_status),
      .upd_res_next_way(upd_res_next_way),
      .upd_res_next_bucket(upd_res_next_bucket),
      .upd_res_next_slot(upd_res_next_slot),
      .upd_res_next_stash(upd_res_next_stash),
      .upd_res_next_stash_index(upd_res_next_stash_index),
      .upd_fin(upd_fin),
      .upd_fin_commit(upd_fin_commit),
      .upd_fin_end(upd_fin_end),
      .upd_fin_status(upd_fin_status),
      .upd_fin_loc_s(upd_fin_loc_s),
      .upd_fin_write(upd_fin_write),
      .upd_fin_action(upd_fin_action),
      .upd_fin_move_result(upd_fin_move_result),
      .upd_role_start(upd_role_start),
      .upd_role_resume(upd_role_resume),
      .upd_end_paused(upd_end_paused),
      .upd_end_moves(upd_end_moves),
      .upd_probe_release(upd_probe_release)
  );

  assign upd_write_start = upd_grant && (upd_req_kind == DEM_KIND_WRITE);

  // Slot scheduler
  dem_upd_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .upd_table_ready(upd_table_ready),
      .upd_req_valid(upd_req_valid),
      .upd_req_kind(upd_req_kind),
      .upd_grant(upd_grant),
      .upd_lkp_ready(upd_lkp_ready),
      .upd_slot_kind(upd_slot_kind)
  );

  // A victim PROBE carries the victim's key, every other slot the
  // operation's own key (a WRITE slot's key is not used)
  assign upd_slot_key = upd_req_victim ? upd_req_victim_key : upd_op_key;
  assign upd_slot_mask = upd_req_mask;
  assign upd_slot_scan_way = upd_req_scan_way;
  assign upd_slot_scan_bucket = upd_req_scan_bucket;

  // Placement
  dem_upd_place u_place (
      .clk(clk),
      .rst_n(rst_n),
      .upd_probe_d(upd_probe_at_d),
      .upd_probe_first(upd_phase_first),
      .upd_probe_r(upd_probe_at_r),
      .upd_probe_cand(upd_req_cand),
      .bkt_word_d(bkt_word_d),
      .bkt_match_d(bkt_match_d),
      .bkt_bucket_d(bkt_bucket_d),
      .bkt_digest_d(bkt_digest_d),
      .bkt_kb_read_d(bkt_kb_read_d),
      .bkt_kb_addr_d(bkt_kb_addr_d),
      .key_key_r(key_key_r),
      .key_action_r(key_action_r),
      .upd_probe_word(upd_probe_word),
      .upd_place_valid(upd_place_valid),
      .upd_place_way(upd_place_way),
      .upd_place_bucket(upd_place_bucket),
      .upd_place_slot(upd_place_slot),
      .upd_place_word(upd_place_word),
      .upd_first_read(upd_first_read),
      .upd_first_bucket(upd_first_bucket),
      .upd_first_slot(upd_first_slot),
      .upd_first_word(upd_first_word),
      .upd_victim_key(upd_victim_keys),
      .upd_victim_action(upd_victim_actions)
  );

  // Table writes
  dem_upd_write u_write (
      .clk(clk),
      .rst_n(rst_n),
      .upd_write_plan(upd_decide),
      .upd_write_load(upd_write_load),
      .upd_write_start(upd_write_start),
      .upd_write_end(upd_write_at_d),
      .upd_plan_target(upd_plan_target),
      .upd_plan_target_way(upd_plan_target_way),
      .upd_plan_target_bucket(upd_plan_target_bucket),
      .upd_plan_target_slot(upd_plan_target_slot),
      .upd_plan_target_word(upd_plan_target_word),
      .upd_plan_target_bkt(upd_plan_target_bkt),
      .upd_plan_target_key(upd_plan_target_key),
      .upd_plan_target_act(upd_plan_target_act),
      .upd_plan_target_victim(upd_plan_target_victim),
      .upd_plan_evict(upd_plan_evict),
      .upd_plan_evict_way(upd_victim_way),
      .upd_plan_evict_bucket(upd_evict_bucket),
      .upd_plan_evict_slot(upd_evict_slot),
      .upd_plan_evict_word(upd_evict_word),
      .upd_plan_vacate(upd_plan_vacate),
      .upd_plan_vacate_way(upd_req_scan_way),
      .upd_plan_vacate_bucket(upd_req_scan_bucket),
      .upd_plan_vacate_word(upd_vacate_word),
      .upd_plan_stash(upd_plan_stash),
      .upd_plan_stash_index(upd_plan_stash_index),
      .upd_plan_stash_valid(upd_plan_stash_valid),
      .upd_op_key(upd_op_key),
      .upd_op_action(upd_op_action),
      .upd_victim_key(upd_victim_key),
      .upd_victim_action(upd_victim_action),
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
      .upd_stash_action(upd_stash_action)
  );

  // Way roles
  dem_upd_roles u_roles (
      .clk(clk),
      .rst_n(rst_n),
      .upd_role_start(upd_role_start),
      .upd_role_resume(upd_role_resume),
      .upd_role_from(upd_op_way),
      .upd_role_end(upd_fin_end),
      .upd_role_end_paused(upd_end_paused),
      .upd_spare(upd_spare),
      .upd_mig_state(upd_mig_state),
      .upd_mig_from(upd_mig_from),
      .upd_lookup_mask(upd_lookup_mask),
      .upd_cand_mask(upd_cand_mask),
      .upd_from_mask(upd_from_mask)
  );

  // Hash configuration load
  assign upd_hash_way = upd_op_way;
  assign upd_hash_degree = upd_op_degree;
  assign upd_hash_poly = upd_op_poly;
  assign upd_hash_init = upd_op_init;
  assign upd_hash_xorout = upd_op_xorout;
  assign upd_hash_reflect = upd_op_reflect;

  // Results
  dem_upd_cpl u_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .upd_fin(upd_fin),
      .upd_fin_commit(upd_fin_commit),
      .upd_fin_end(upd_fin_end),
      .upd_fin_status(upd_fin_status),
      .upd_fin_loc_s(upd_fin_loc_s),
      .upd_fin_write(upd_fin_write),
      .upd_fin_action(upd_fin_action),
      .upd_fin_move_result(upd_fin_move_result),
      .upd_op_learn(upd_op_learn),
      .upd_op_move(upd_op_move),
      .key_way_s(key_way_s),
      .key_bucket_s(key_bucket_s),
      .key_slot_s(key_slot_s),
      .key_stash_s(key_stash_s),
      .key_stash_index_s(key_stash_index_s),
      .key_action_s(key_action_s),
      .upd_res_load(upd_decide),
      .upd_res_next_status(upd_res_next_status),
      .upd_res_next_way(upd_res_next_way),
      .upd_res_next_bucket(upd_res_next_bucket),
      .upd_res_next_slot(upd_res_next_slot),
      .upd_res_next_stash(upd_res_next_stash),
      .upd_res_next_stash_index(upd_res_next_stash_index),
      .upd_end_moves(upd_end_moves),
      .upd_role_start(upd_role_start),
      .upd_role_resume(upd_role_resume),
      .upd_write_start(upd_write_start),
      .top_kind_s(top_kind_s),
      .upd_probe_release(upd_probe_release),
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
      .upd_lrn_done(upd_lrn_done),
      .upd_lrn_release(upd_lrn_release),
      .upd_move_done(upd_move_done),
      .upd_move_result(upd_move_result),
      .upd_mig_start(upd_mig_start),
      .upd_mig_resume(upd_mig_resume),
      .upd_seq(upd_seq)
  );

endmodule
