// Checker for the update engine: slot rule, writes, sequence numbers, handshakes and completions
module dem_upd_sva (
    clk,
    rst_n,
    bkt_init_done,
    hash_ready,
    upd_lkp_ready,
    upd_slot_kind,
    upd_lookup_mask,
    top_kind_d,
    top_kind_s,
    bkt_match_d,
    bkt_match_slot_d,
    bkt_bucket_d,
    bkt_digest_d,
    bkt_kb_read_d,
    bkt_kb_addr_d,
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

  localparam integer WRITE_HOLD = DEM_STAGE_D + 1;
  localparam integer HOLD_BITS = $clog2(WRITE_HOLD + 1);
  localparam integer RUN_BITS = $clog2(DEM_SLOT_GAP + 1);
  localparam integer OP_LIMIT = 8 * (DEM_SLOT_GAP + 1) + 4 * DEM_MATRIX_COLS;

  input logic clk;
  input logic rst_n;
  input logic bkt_init_done;
  input logic hash_ready;
  input logic upd_lkp_ready;
  input logic [DEM_KIND_BITS-1:0] upd_slot_kind;
  input logic [DEM_WAYS-1:0] upd_lookup_mask;
  input logic [DEM_KIND_BITS-1:0] top_kind_d;
  input logic [DEM_KIND_BITS-1:0] top_kind_s;
  input logic [DEM_WAYS-1:0] bkt_match_d;
  input logic [DEM_WAYS*DEM_SLOT_BITS-1:0] bkt_match_slot_d;
  input logic [DEM_WAYS*DEM_BUCKET_BITS-1:0] bkt_bucket_d;
  input logic [DEM_WAYS*DEM_DIGEST_BITS-1:0] bkt_digest_d;
  input logic [DEM_WAYS-1:0] bkt_kb_read_d;
  input logic [DEM_WAYS*DEM_KB_ADDR_BITS-1:0] bkt_kb_addr_d;
  input logic [DEM_WAYS-1:0] upd_bkt_we;
  input logic [DEM_WAYS*DEM_BUCKET_BITS-1:0] upd_bkt_addr;
  input logic [DEM_WAYS*DEM_BW_BITS-1:0] upd_bkt_wdata;
  input logic [DEM_WAYS-1:0] upd_key_we;
  input logic [DEM_WAYS-1:0] upd_act_we;
  input logic [DEM_WAYS*DEM_KB_ADDR_BITS-1:0] upd_kb_addr;
  input logic [DEM_WAYS*DEM_KEY_BITS-1:0] upd_key_wdata;
  input logic [DEM_WAYS*DEM_ACTION_BITS-1:0] upd_act_wdata;
  input logic upd_stash_we;
  input logic [DEM_STASH_BITS-1:0] upd_stash_index;
  input logic upd_stash_valid;
  input logic [DEM_KEY_BITS-1:0] upd_stash_key;
  input logic [DEM_ACTION_BITS-1:0] upd_stash_action;
  input logic upd_hash_valid;
  input logic hash_load_ready;
  input logic [DEM_WAY_BITS-1:0] upd_hash_way;
  input logic [DEM_DEGREE_BITS-1:0] upd_hash_degree;
  input logic [DEM_CRC_BITS-1:0] upd_hash_poly;
  input logic [DEM_CRC_BITS-1:0] upd_hash_init;
  input logic [DEM_CRC_BITS-1:0] upd_hash_xorout;
  input logic upd_hash_reflect;
  input logic hash_load_done;
  input logic cmd_op_valid;
  input logic upd_op_ready;
  input logic [DEM_OPCODE_BITS-1:0] cmd_op_opcode;
  input logic [DEM_KEY_BITS-1:0] cmd_op_key;
  input logic [DEM_ACTION_BITS-1:0] cmd_op_action;
  input logic [DEM_WAY_BITS-1:0] cmd_op_way;
  input logic [DEM_WAY_BITS-1:0] cmd_op_to;
  input logic [DEM_DEGREE_BITS-1:0] cmd_op_degree;
  input logic cmd_op_reflect;
  input logic [DEM_CRC_BITS-1:0] cmd_op_poly;
  input logic [DEM_CRC_BITS-1:0] cmd_op_init;
  input logic [DEM_CRC_BITS-1:0] cmd_op_xorout;
  input logic upd_cpl_valid;
  input logic upd_cpl_rehash;
  input logic [DEM_STATUS_BITS-1:0] upd_cpl_status;
  input logic [DEM_SEQ_BITS-1:0] upd_cpl_seq;
  input logic [DEM_WAY_BITS-1:0] upd_cpl_way;
  input logic [DEM_BUCKET_BITS-1:0] upd_cpl_bucket;
  input logic [DEM_SLOT_BITS-1:0] upd_cpl_slot;
  input logic upd_cpl_stash;
  input logic [DEM_STASH_BITS-1:0] upd_cpl_stash_index;
  input logic [DEM_ACTION_BITS-1:0] upd_cpl_action;
  input logic [31:0] upd_cpl_moves;
  input logic [DEM_SEQ_BITS-1:0] upd_cpl_walk_seq;
  input logic upd_mig_start;
  input logic upd_mig_resume;
  input logic mig_move_valid;
  input logic upd_move_ready;
  input logic [DEM_BUCKET_BITS-1:0] mig_move_bucket;
  input logic upd_move_done;
  input logic [DEM_MOVE_BITS-1:0] upd_move_result;
  input logic mig_end_valid;
  input logic lrn_ins_valid;
  input logic upd_ins_ready;
  input logic [DEM_KEY_BITS-1:0] lrn_ins_key;
  input logic [DEM_ACTION_BITS-1:0] lrn_ins_action;
  input logic upd_lrn_done;
  input logic upd_lrn_release;
  input logic [DEM_WAY_BITS-1:0] upd_spare;
  input logic [DEM_MIG_BITS-1:0] upd_mig_state;
  input logic [DEM_WAY_BITS-1:0] upd_mig_from;
  input logic upd_busy;
  input logic [DEM_SEQ_BITS-1:0] upd_seq;

  // Table invariant on one bucket word
  function automatic logic word_consistent(input logic [DEM_BW_BITS-1:0] word);
    logic [DEM_SLOTS-1:0] valid;
    logic [DEM_DIGEST_BITS-1:0] digest_a;
    logic [DEM_DIGEST_BITS-1:0] digest_b;
    valid = word[DEM_BW_VALID_LSB+:DEM_SLOTS];
    word_consistent = (word[DEM_BW_OCC_LSB+:DEM_OCC_BITS] == $countones(valid));
    for (int slot_a = 0; slot_a < DEM_SLOTS; slot_a++) begin
      for (int slot_b = slot_a + 1; slot_b < DEM_SLOTS; slot_b++) begin
        digest_a = word[DEM_BW_DIGEST_LSB+slot_a*DEM_DIGEST_BITS+:DEM_DIGEST_BITS];
        digest_b = word[DEM_BW_DIGEST_LSB+slot_b*DEM_DIGEST_BITS+:DEM_DIGEST_BITS];
        if (valid[slot_a] && valid[slot_b] && (digest_a == digest_b)) begin
          word_consistent = 1'b0;
        end
      end
    end
  endfunction

  // Every written bucket word keeps the invariant
  function automatic logic words_consistent(input logic [DEM_WAYS-1:0] enables,
                                            input logic [DEM_WAYS*DEM_BW_BITS-1:0] words);
    words_consistent = 1'b1;
    for (int way = 0; way < DEM_WAYS; way++) begin
      if (enables[way] && !word_consistent(words[way*DEM_BW_BITS+:DEM_BW_BITS])) begin
        words_consistent = 1'b0;
      end
    end
  endfunction

  // A PROBE reads each key bank at the digest-matched slot, else at digest[1:0]
  function automatic logic victims_located;
    victims_located = 1'b1;
    for (int way = 0; way < DEM_WAYS; way++) begin
      if (bkt_kb_read_d[way] &&
          (bkt_kb_addr_d[way*DEM_KB_ADDR_BITS+:DEM_KB_ADDR_BITS] != {
            bkt_bucket_d[way*DEM_BUCKET_BITS+:DEM_BUCKET_BITS],
            bkt_match_d[way] ? bkt_match_slot_d[way*DEM_SLOT_BITS+:DEM_SLOT_BITS] :
                bkt_digest_d[way*DEM_DIGEST_BITS+:DEM_SLOT_BITS]})) begin
        victims_located = 1'b0;
      end
    end
  endfunction

  logic table_ready;
  logic table_ready_past;
  logic slot_taken;
  logic [RUN_BITS-1:0] ready_run;
  logic [HOLD_BITS-1:0] write_hold;
  logic write_window;
  logic any_write_enable;
  logic [DEM_WAYS-1:0] spare_onehot;
  logic cmd_accept;
  logic move_accept;
  logic learn_accept;
  logic cmd_numbered;
  logic commit;
  logic cmd_owed;
  logic walk_owed;
  logic move_owed;
  logic learn_owed;
  logic release_owed;
  logic cpl_no_location;
  logic walk_numbered;
  logic [DEM_SEQ_BITS-1:0] walk_number;

  assign table_ready = bkt_init_done && hash_ready;
  assign slot_taken = table_ready_past && !upd_lkp_ready;
  assign write_window = (upd_slot_kind == DEM_KIND_WRITE) || (write_hold != '0);
  assign any_write_enable = (|upd_bkt_we) || (|upd_key_we) || (|upd_act_we) || upd_stash_we;
  assign spare_onehot = DEM_WAYS'(1) << upd_spare;
  assign cmd_accept = cmd_op_valid && upd_op_ready;
  assign move_accept = mig_move_valid && upd_move_ready;
  assign learn_accept = lrn_ins_valid && upd_ins_ready;
  assign cmd_numbered = (upd_cpl_status != DEM_ST_BADARG) && (upd_cpl_status != DEM_ST_BADCMD);
  assign commit = (upd_cpl_valid && cmd_numbered) || upd_lrn_done ||
      (upd_move_done && (upd_move_result == DEM_MOVE_DONE)) || upd_mig_start;
  assign cpl_no_location = (upd_cpl_status == DEM_ST_NOTFOUND) ||
      (upd_cpl_status == DEM_ST_MISS) || (upd_cpl_status == DEM_ST_FULL) ||
      (upd_cpl_status == DEM_ST_BUSY) || (upd_cpl_status == DEM_ST_STASHFULL) ||
      (upd_cpl_status == DEM_ST_BADARG) || (upd_cpl_status == DEM_ST_BADCMD) ||
      upd_cpl_rehash;

  // Slot and write tracking
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_ready_past <= 1'b0;
      ready_run <= '0;
      write_hold <= '0;
    end else begin
      table_ready_past <= table_ready;
      if (!upd_lkp_ready) begin
        ready_run <= '0;
      end else if (ready_run != DEM_SLOT_GAP[RUN_BITS-1:0]) begin
        ready_run <= ready_run + 1'b1;
      end
      if (upd_slot_kind == DEM_KIND_WRITE) begin
        write_hold <= WRITE_HOLD[HOLD_BITS-1:0];
      end else if (write_hold != '0) begin
        write_hold <= write_hold - 1'b1;
      end
    end
  end

  // Operations owed a result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_owed <= 1'b0;
      walk_owed <= 1'b0;
      move_owed <= 1'b0;
      learn_owed <= 1'b0;
      release_owed <= 1'b0;
    end else begin
      if (cmd_accept) begin
        cmd_owed <= 1'b1;
      end else if ((upd_cpl_valid && !upd_cpl_rehash) || upd_mig_start) begin
        cmd_owed <= 1'b0;
      end
      if (upd_mig_start) begin
        walk_owed <= 1'b1;
      end else if (upd_cpl_valid && upd_cpl_rehash) begin
        walk_owed <= 1'b0;
      end
      if (move_accept) begin
        move_owed <= 1'b1;
      end else if (upd_move_done) begin
        move_owed <= 1'b0;
      end
      if (learn_accept) begin
        learn_owed <= 1'b1;
      end else if (upd_lrn_done) begin
        learn_owed <= 1'b0;
      end
      if (learn_accept) begin
        release_owed <= 1'b1;
      end else if (upd_lrn_release) begin
        release_owed <= 1'b0;
      end
    end
  end

  // Lookup ready and slots
  a_ready_low_until_table :
  assert property (@(posedge clk) disable iff (!rst_n) !table_ready |=> !upd_lkp_ready);

  a_slot_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_taken |=> upd_lkp_ready [* DEM_SLOT_GAP]);

  a_slot_gap_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_taken |-> ready_run == DEM_SLOT_GAP[RUN_BITS-1:0]);

  a_slot_only_when_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_slot_kind != DEM_KIND_NONE |-> slot_taken);

  a_slot_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_slot_kind inside {DEM_KIND_NONE, DEM_KIND_PROBE, DEM_KIND_SCAN, DEM_KIND_WRITE});

  a_slot_taken_used :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_taken |-> upd_slot_kind != DEM_KIND_NONE);

  a_slot_with_work :
  assert property (@(posedge clk) disable iff (!rst_n) slot_taken |-> upd_busy);

  a_probe_victims_located :
  assert property (@(posedge clk) disable iff (!rst_n)
    top_kind_d == DEM_KIND_PROBE |-> victims_located());

  // Table writes
  a_write_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) any_write_enable |-> write_window);

  a_write_slot_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_slot_kind == DEM_KIND_WRITE |-> any_write_enable);

  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_window && upd_slot_kind != DEM_KIND_WRITE |-> $stable(
      {upd_bkt_we, upd_bkt_addr, upd_bkt_wdata, upd_key_we, upd_act_we, upd_kb_addr}
  ) && $stable(
      {upd_key_wdata, upd_act_wdata}
  ) && $stable(
      {upd_stash_we, upd_stash_index, upd_stash_valid, upd_stash_key, upd_stash_action}
  ));

  a_write_buckets_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) |upd_bkt_we |-> words_consistent(
      upd_bkt_we, upd_bkt_wdata
  ));

  a_write_key_with_action :
  assert property (@(posedge clk) disable iff (!rst_n) (upd_key_we & ~upd_act_we) == '0);

  // Sequence numbers
  a_seq_step :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> upd_seq == $past(upd_seq) + 1'b1);

  a_seq_held :
  assert property (@(posedge clk) disable iff (!rst_n) !commit |-> $stable(upd_seq));

  a_seq_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    (upd_cpl_valid || upd_lrn_done) && commit |-> upd_cpl_seq == upd_seq);

  a_seq_unnumbered :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_cpl_valid && !cmd_numbered |-> upd_cpl_seq == '0);

  // Walk numbers: each start or resume takes one before the walk's first
  // SCAN, and only the REHASH completion that ends or pauses that part of
  // the walk reports it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_numbered <= 1'b0;
      walk_number   <= '0;
    end else if (upd_mig_start) begin
      walk_numbered <= 1'b1;
      walk_number   <= upd_seq;
    end else if (upd_cpl_valid && upd_cpl_rehash) begin
      walk_numbered <= 1'b0;
    end
  end

  a_walk_seq_before_scan :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_slot_kind == DEM_KIND_SCAN |-> walk_numbered);

  a_walk_seq_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_cpl_valid && upd_cpl_rehash |-> walk_numbered && upd_cpl_walk_seq == walk_number);

  a_walk_seq_zero_otherwise :
  assert property (@(posedge clk) disable iff (!rst_n)
    (upd_cpl_valid && !upd_cpl_rehash) || upd_lrn_done |-> upd_cpl_walk_seq == '0);

  // Source handshakes: a source holds its request until it is taken
  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_op_valid && !upd_op_ready |=> cmd_op_valid && $stable(
      {cmd_op_opcode, cmd_op_key, cmd_op_action, cmd_op_way, cmd_op_to}
  ) && $stable(
      {cmd_op_degree, cmd_op_reflect, cmd_op_poly, cmd_op_init, cmd_op_xorout}
  ));

  a_move_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    mig_move_valid && !upd_move_ready |=> mig_move_valid && $stable(
      mig_move_bucket
  ));

  a_learn_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    lrn_ins_valid && !upd_ins_ready |=> lrn_ins_valid && $stable(
      {lrn_ins_key, lrn_ins_action}
  ));

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {upd_op_ready, upd_move_ready, upd_ins_ready}
  ));

  a_source_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_op_ready || upd_move_ready || upd_ins_ready |-> !upd_busy && table_ready);

  a_move_while_running :
  assert property (@(posedge clk) disable iff (!rst_n)
    move_accept |-> upd_mig_state == DEM_MIG_RUNNING);

  // Hash configuration load
  a_hash_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_hash_valid && !hash_load_ready |=> upd_hash_valid && $stable(
      {upd_hash_way, upd_hash_degree, upd_hash_poly, upd_hash_init, upd_hash_xorout, upd_hash_reflect}
  ));

  a_hash_spare_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_hash_valid |-> upd_hash_way == upd_spare && upd_mig_state == DEM_MIG_IDLE && upd_busy);

  a_hash_load_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
    hash_load_done |=> upd_cpl_valid && upd_cpl_status == DEM_ST_OK);

  a_hash_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_hash_valid && hash_load_ready |=> !upd_hash_valid);

  // Completions: one per accepted command, except a REHASH that starts or
  // resumes a walk, whose completion comes when the walk ends or pauses. The
  // next command may be taken in the cycle the previous one's completion
  // leaves.
  a_cmd_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_accept |-> !cmd_owed || (upd_cpl_valid && !upd_cpl_rehash));

  a_cmd_completion_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (upd_cpl_valid && !upd_cpl_rehash) || upd_mig_start |-> cmd_owed);

  a_cmd_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_accept |-> ##[1:OP_LIMIT] ((upd_cpl_valid && !upd_cpl_rehash) || upd_mig_start));

  a_walk_completion_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_cpl_valid && upd_cpl_rehash |-> walk_owed);

  a_walk_single :
  assert property (@(posedge clk) disable iff (!rst_n) upd_mig_start |-> !walk_owed);

  a_walk_end_running :
  assert property (@(posedge clk) disable iff (!rst_n)
    mig_end_valid |-> upd_mig_state == DEM_MIG_RUNNING);

  a_move_result_owed :
  assert property (@(posedge clk) disable iff (!rst_n) upd_move_done |-> move_owed && !move_accept);

  a_learn_result_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_lrn_done |-> learn_owed && !learn_accept);

  a_learn_release_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_lrn_release |-> release_owed && !learn_accept);

  a_learn_release_at_select :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_lrn_release |-> top_kind_s == DEM_KIND_WRITE || top_kind_s == DEM_KIND_PROBE);

  a_result_pulses :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {upd_cpl_valid, upd_lrn_done, upd_move_done}
  ));

  a_cpl_fields_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_cpl_valid && cpl_no_location |-> {
      upd_cpl_way, upd_cpl_bucket, upd_cpl_slot, upd_cpl_stash, upd_cpl_stash_index
    } == '0);

  a_cpl_action_hit_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    (upd_cpl_valid || upd_lrn_done) && upd_cpl_status != DEM_ST_HIT |-> upd_cpl_action == '0);

  a_cpl_moves_rehash_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    (upd_cpl_valid || upd_lrn_done) && !upd_cpl_rehash |-> upd_cpl_moves == '0);

  a_cpl_stash_or_way :
  assert property (@(posedge clk) disable iff (!rst_n)
    (upd_cpl_valid || upd_lrn_done) && upd_cpl_stash |->
      {upd_cpl_way, upd_cpl_bucket, upd_cpl_slot} == '0);

  // Roles
  a_roles_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(upd_spare) < DEM_WAYS && upd_mig_state != 2'd3 &&
      (upd_mig_state == DEM_MIG_IDLE || (int'(upd_mig_from) < DEM_WAYS && upd_mig_from != upd_spare)));

  a_lookup_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_lookup_mask == ((upd_mig_state == DEM_MIG_IDLE) ? ~spare_onehot : '1));

  a_walk_start_roles :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_mig_start |-> upd_mig_state == DEM_MIG_RUNNING && (!upd_mig_resume || $past(
      upd_mig_state
  ) == DEM_MIG_PAUSED));

endmodule

bind dem_upd dem_upd_sva u_upd_sva (
    .clk(clk),
    .rst_n(rst_n),
    .bkt_init_done(bkt_init_done),
    .hash_ready(hash_ready),
    .upd_lkp_ready(upd_lkp_ready),
    .upd_slot_kind(upd_slot_kind),
    .upd_lookup_mask(upd_lookup_mask),
    .top_kind_d(top_kind_d),
    .top_kind_s(top_kind_s),
    .bkt_match_d(bkt_match_d),
    .bkt_match_slot_d(bkt_match_slot_d),
    .bkt_bucket_d(bkt_bucket_d),
    .bkt_digest_d(bkt_digest_d),
    .bkt_kb_read_d(bkt_kb_read_d),
    .bkt_kb_addr_d(bkt_kb_addr_d),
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
