// Formal harness of the update engine and the migration walk: progress bounds
//
// Every input is free in every cycle. The probe results at _d, _r and _s
// may take any value, which covers whatever the memories and the stash
// return. The command and learn ports may offer any request in any cycle and
// need not hold it until it is taken, which covers the command queue and
// the learn unit (the formal size has no learn unit, so the third source
// stands for the flow build's). Lookups may arrive in any cycle.
module dem_upd_progress_formal (
    input logic clk,
    input logic rst_n,
    input logic bkt_init_done,
    input logic hash_ready,
    input logic lkp_valid,
    input logic build_finish,
    input logic [212:0] bkt_word_d,
    input logic [2:0] bkt_match_d,
    input logic [5:0] bkt_match_slot_d,
    input logic [5:0] bkt_bucket_d,
    input logic [47:0] bkt_digest_d,
    input logic [2:0] bkt_kb_read_d,
    input logic [11:0] bkt_kb_addr_d,
    input logic [23:0] key_key_r,
    input logic [11:0] key_action_r,
    input logic key_hit_s,
    input logic [3:0] key_action_s,
    input logic [2:0] key_way_s,
    input logic [1:0] key_bucket_s,
    input logic [1:0] key_slot_s,
    input logic key_stash_s,
    input logic [1:0] key_stash_index_s,
    input logic [2:0] key_way_hit_s,
    input logic key_stash_free_s,
    input logic [1:0] key_stash_free_index_s,
    input logic cmd_op_valid,
    input logic [3:0] cmd_op_opcode,
    input logic [7:0] cmd_op_key,
    input logic [3:0] cmd_op_action,
    input logic [2:0] cmd_op_way,
    input logic [2:0] cmd_op_to,
    input logic lrn_ins_valid,
    input logic [7:0] lrn_ins_key,
    input logic [3:0] lrn_ins_action
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  localparam integer COUNT_BITS = $clog2(DEM_WALK_CYCLES_MAX + 2);

  // Engine outputs
  logic upd_lkp_ready;
  logic [DEM_KIND_BITS-1:0] upd_slot_kind;
  logic [DEM_KEY_BITS-1:0] upd_slot_key;
  logic [DEM_WAYS-1:0] upd_slot_mask;
  logic [DEM_WAY_BITS-1:0] upd_slot_scan_way;
  logic [DEM_BUCKET_BITS-1:0] upd_slot_scan_bucket;
  logic [DEM_WAYS-1:0] upd_lookup_mask;
  logic [DEM_WAYS-1:0] upd_bkt_we;
  logic [DEM_WAYS*DEM_BUCKET_BITS-1:0] upd_bkt_addr;
  logic [DEM_WAYS*DEM_BW_BITS-1:0] upd_bkt_wdata;
  logic [DEM_WAYS-1:0] upd_key_we;
  logic [DEM_WAYS-1:0] upd_act_we;
  logic [DEM_WAYS*DEM_KB_ADDR_BITS-1:0] upd_kb_addr;
  logic [DEM_WAYS*DEM_KEY_BITS-1:0] upd_key_wdata;
  logic [DEM_WAYS*DEM_ACTION_BITS-1:0] upd_act_wdata;
  logic upd_stash_we;
  logic [DEM_STASH_BITS-1:0] upd_stash_index;
  logic upd_stash_valid;
  logic [DEM_KEY_BITS-1:0] upd_stash_key;
  logic [DEM_ACTION_BITS-1:0] upd_stash_action;
  logic upd_hash_valid;
  logic [DEM_WAY_BITS-1:0] upd_hash_way;
  logic [DEM_DEGREE_BITS-1:0] upd_hash_degree;
  logic [DEM_CRC_BITS-1:0] upd_hash_poly;
  logic [DEM_CRC_BITS-1:0] upd_hash_init;
  logic [DEM_CRC_BITS-1:0] upd_hash_xorout;
  logic upd_hash_reflect;
  logic upd_op_ready;
  logic upd_cpl_valid;
  logic upd_cpl_rehash;
  logic [DEM_STATUS_BITS-1:0] upd_cpl_status;
  logic [DEM_SEQ_BITS-1:0] upd_cpl_seq;
  logic [DEM_WAY_BITS-1:0] upd_cpl_way;
  logic [DEM_BUCKET_BITS-1:0] upd_cpl_bucket;
  logic [DEM_SLOT_BITS-1:0] upd_cpl_slot;
  logic upd_cpl_stash;
  logic [DEM_STASH_BITS-1:0] upd_cpl_stash_index;
  logic [DEM_ACTION_BITS-1:0] upd_cpl_action;
  logic [31:0] upd_cpl_moves;
  logic [DEM_SEQ_BITS-1:0] upd_cpl_walk_seq;
  logic upd_mig_start;
  logic upd_mig_resume;
  logic upd_move_ready;
  logic upd_move_done;
  logic [DEM_MOVE_BITS-1:0] upd_move_result;
  logic upd_ins_ready;
  logic upd_lrn_done;
  logic upd_lrn_release;
  logic [DEM_WAY_BITS-1:0] upd_spare;
  logic [DEM_MIG_BITS-1:0] upd_mig_state;
  logic [DEM_WAY_BITS-1:0] upd_mig_from;
  logic upd_busy;
  logic [DEM_SEQ_BITS-1:0] upd_seq;

  // Migration engine outputs
  logic mig_move_valid;
  logic [DEM_BUCKET_BITS-1:0] mig_move_bucket;
  logic mig_end_valid;
  logic mig_end_paused;
  logic [31:0] mig_end_moves;
  logic [DEM_BUCKET_BITS-1:0] mig_bucket;

  // Spine and builder models
  logic [DEM_KIND_BITS-1:0] top_kind_stage[DEM_STAGE_A:DEM_STAGE_S];
  logic [DEM_KIND_BITS-1:0] top_kind_d;
  logic [DEM_KIND_BITS-1:0] top_kind_r;
  logic [DEM_KIND_BITS-1:0] top_kind_s;
  logic build_running;
  logic build_done;
  logic hash_load_ready;
  logic hash_load_done;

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
      // LOADPOLY's configuration only passes through to the builder
      .cmd_op_degree(6'd32),
      .cmd_op_reflect(1'b0),
      .cmd_op_poly(32'h04C1_1DB7),
      .cmd_op_init(32'd0),
      .cmd_op_xorout(32'd0),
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

  dem_mig u_mig (
      .clk(clk),
      .rst_n(rst_n),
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

  // Slot kinds along the spine, as the top level registers them. Only the
  // kinds reach the engine from the spine, so keys and masks are left out.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = DEM_STAGE_A; stage <= DEM_STAGE_S; stage++) begin
        top_kind_stage[stage] <= DEM_KIND_NONE;
      end
    end else begin
      top_kind_stage[DEM_STAGE_A] <= (lkp_valid && upd_lkp_ready) ? DEM_KIND_LOOKUP : upd_slot_kind;
      for (int stage = DEM_STAGE_A + 1; stage <= DEM_STAGE_S; stage++) begin
        top_kind_stage[stage] <= top_kind_stage[stage-1];
      end
    end
  end

  assign top_kind_d = top_kind_stage[DEM_STAGE_D];
  assign top_kind_r = top_kind_stage[DEM_STAGE_R];
  assign top_kind_s = top_kind_stage[DEM_STAGE_S];

  // Matrix builder. A load starts a build of any length, chosen by
  // build_finish, and done pulses in the cycle after the last write, when the
  // builder is already free again, as in the hash generator.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_running <= 1'b0;
      build_done <= 1'b0;
    end else begin
      build_done <= build_running && build_finish;
      if (upd_hash_valid && hash_load_ready) begin
        build_running <= 1'b1;
      end else if (build_finish) begin
        build_running <= 1'b0;
      end
    end
  end

  assign hash_load_ready = hash_ready && !build_running;
  assign hash_load_done  = hash_ready && build_done;

  logic started = 1'b0;
  logic bkt_init_done_past;
  logic hash_ready_past;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // The proof starts in reset, and reset may return in any later cycle
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // The bucket sweep's done flag and the hash boot state hold once set until
  // the next reset, so they may rise at any time but never fall.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bkt_init_done_past <= 1'b0;
      hash_ready_past <= 1'b0;
    end else begin
      bkt_init_done_past <= bkt_init_done;
      hash_ready_past <= hash_ready;
    end
  end

  always_comb begin
    if (rst_n && started) begin
      if (bkt_init_done_past) begin
        assume (bkt_init_done);
      end
      if (hash_ready_past) begin
        assume (hash_ready);
      end
    end
  end

  // Progress counters, counted as the bound checker counts them. They stop
  // one past their bound, which the assertions catch, to stay narrow.
  logic builder_busy;
  logic walk_step;
  logic [COUNT_BITS-1:0] busy_cycles;
  logic [COUNT_BITS-1:0] walk_cycles;

  assign builder_busy = hash_ready && !hash_load_ready;
  assign walk_step = upd_move_done && (upd_move_result == DEM_MOVE_DONE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles <= '0;
      walk_cycles <= '0;
    end else begin
      if (!upd_busy) begin
        busy_cycles <= '0;
      end else if (!builder_busy && busy_cycles <= DEM_OP_CYCLES_MAX) begin
        busy_cycles <= busy_cycles + 1'b1;
      end
      if (upd_mig_state != DEM_MIG_RUNNING || walk_step) begin
        walk_cycles <= '0;
      end else if (!builder_busy && walk_cycles <= DEM_WALK_CYCLES_MAX) begin
        walk_cycles <= walk_cycles + 1'b1;
      end
    end
  end

  // Lemmas of the operation bound. The walk job takes them as assumptions,
  // because the operation job proves each of them on this same harness.
`ifdef DEM_FORMAL_WALK
  `define DEM_OP_LEMMA(name, expression) name: assume (expression)
`else
  `define DEM_OP_LEMMA(name, expression) name: assert (expression)
`endif

  // Sequencer state and phase codes
  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_CONTROL = 3'd1;
  localparam logic [2:0] ST_HASH_LOAD = 3'd2;
  localparam logic [2:0] ST_HASH_WAIT = 3'd3;
  localparam logic [2:0] ST_SLOT = 3'd4;
  localparam logic [2:0] ST_DECIDE = 3'd5;
  localparam logic [2:0] ST_WRITE = 3'd6;
  localparam logic [1:0] PH_SCAN = 2'd0;
  localparam logic [1:0] PH_FIRST = 2'd1;
  localparam logic [1:0] PH_VICTIM = 2'd2;

  // A slot is at stage j when its grant is j + 2 cycles old. Its results
  // end at these ages: a WRITE at _d, a SCAN once its key is registered after
  // _r, and a PROBE at _s.
  localparam integer AGE_BITS = 5;
  localparam logic [AGE_BITS-1:0] AGE_NONE = '1;
  localparam integer AGE_GAP = DEM_SLOT_GAP + 1;
  localparam integer AGE_WRITE_END = DEM_STAGE_D + 2;
  localparam integer AGE_SCAN_EMPTY = DEM_STAGE_D + 3;
  localparam integer AGE_SCAN_END = DEM_STAGE_R + 3;
  localparam integer AGE_PROBE_END = DEM_STAGE_S + 2;
  localparam integer FIRST_WAIT = DEM_SLOT_GAP;

  logic [2:0] seq_state;
  logic [1:0] seq_phase;
  logic req_valid;
  logic req_sent;
  logic [DEM_KIND_BITS-1:0] req_kind;
  logic [3:0] gap_count;
  logic [AGE_BITS-1:0] grant_age;
  logic [DEM_KIND_BITS-1:0] grant_kind;
  logic [3:0] op_slots;
  logic [3:0] slots_pending;
  logic [3:0] victims_pending;
  logic engine_kind[DEM_STAGE_A:DEM_STAGE_S];
  logic spine_consistent;

  assign seq_state = u_upd.u_seq.upd_state;
  assign seq_phase = u_upd.u_seq.upd_phase;
  assign req_valid = u_upd.u_seq.upd_req_valid;
  assign req_sent = u_upd.u_seq.upd_req_sent;
  assign req_kind = u_upd.u_seq.upd_req_kind;
  assign gap_count = 4'(u_upd.u_sched.upd_gap_count);
  assign slots_pending = {3'd0, req_valid};
  assign victims_pending = 4'($countones(u_upd.u_seq.upd_victims_left));

  // The last granted slot is the only engine slot on the spine
  always_comb begin
    spine_consistent = 1'b1;
    for (int stage = DEM_STAGE_A; stage <= DEM_STAGE_S; stage++) begin
      engine_kind[stage] = (top_kind_stage[stage] == DEM_KIND_PROBE) ||
          (top_kind_stage[stage] == DEM_KIND_SCAN) || (top_kind_stage[stage] == DEM_KIND_WRITE);
      if (engine_kind[stage] != (int'(grant_age) == stage + 2)) begin
        spine_consistent = 1'b0;
      end
      if (int'(grant_age) == stage + 2 && top_kind_stage[stage] != grant_kind) begin
        spine_consistent = 1'b0;
      end
    end
  end

  // Age and kind of the last granted slot, and the slots of this operation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_age  <= AGE_NONE;
      grant_kind <= DEM_KIND_NONE;
      op_slots   <= '0;
    end else begin
      if (u_upd.upd_grant) begin
        grant_age  <= AGE_BITS'(1);
        grant_kind <= req_kind;
      end else if (grant_age != AGE_NONE) begin
        grant_age <= grant_age + 1'b1;
      end
      if (!upd_busy) begin
        op_slots <= '0;
      end else if (u_upd.upd_grant) begin
        op_slots <= op_slots + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && started) begin
      // Table ready holds through an operation and after a grant
      if (upd_busy || (grant_age <= AGE_BITS'(AGE_GAP))) begin
        `DEM_OP_LEMMA(l_table_ready, bkt_init_done_past && hash_ready_past);
      end

      // Roles
      `DEM_OP_LEMMA(l_spare_legal, int'(upd_spare) < DEM_WAYS);
      `DEM_OP_LEMMA(l_mig_state_legal, upd_mig_state != 2'd3);
      if (upd_mig_state != DEM_MIG_IDLE) begin
        `DEM_OP_LEMMA(l_from_legal, int'(upd_mig_from) < DEM_WAYS && upd_mig_from != upd_spare);
      end

      // The walk runs exactly while the roles say so
      `DEM_OP_LEMMA(l_walk_running,
                    (upd_mig_state == DEM_MIG_RUNNING) == (
                    (u_mig.mig_walk_state != 2'd0) || upd_mig_start || mig_end_valid ||
                    u_upd.u_seq.upd_end_pending));
      `DEM_OP_LEMMA(l_walk_state, u_mig.mig_walk_state != 2'd3);
      `DEM_OP_LEMMA(l_walk_one, $countones(
                    {(u_mig.mig_walk_state != 2'd0), upd_mig_start,
                                            mig_end_valid, u_upd.u_seq.upd_end_pending}
                    ) <= 1);

      // Scheduler gap and the spine, both set by the last grant
      `DEM_OP_LEMMA(l_gap_range, gap_count <= 4'(DEM_SLOT_GAP));
      if (grant_age >= 1 && grant_age <= AGE_BITS'(AGE_GAP)) begin
        `DEM_OP_LEMMA(l_gap_after_grant, int'(gap_count) == AGE_GAP - int'(grant_age));
      end
      `DEM_OP_LEMMA(l_slot_kind, upd_slot_kind == ((grant_age == 1) ? grant_kind : DEM_KIND_NONE));
      `DEM_OP_LEMMA(l_spine, spine_consistent);

      // Request flags
      if (seq_state != ST_SLOT && seq_state != ST_DECIDE && seq_state != ST_WRITE) begin
        `DEM_OP_LEMMA(l_idle_no_request, !req_valid && !req_sent && !u_upd.u_seq.upd_scan_ready);
        `DEM_OP_LEMMA(l_idle_no_scan, !u_upd.u_seq.upd_scan_empty);
        if (upd_busy) begin
          `DEM_OP_LEMMA(l_control_slots, op_slots == 0);
        end
      end
      `DEM_OP_LEMMA(l_request_or_sent, !(req_valid && req_sent));
      if (req_valid || req_sent) begin
        `DEM_OP_LEMMA(
            l_request_kind,
            req_kind == DEM_KIND_PROBE || req_kind == DEM_KIND_SCAN || req_kind == DEM_KIND_WRITE);
      end
      if (seq_state == ST_SLOT) begin
        `DEM_OP_LEMMA(l_slot_request, req_valid || req_sent);
        `DEM_OP_LEMMA(l_slot_request_kind, req_kind == DEM_KIND_PROBE || req_kind == DEM_KIND_SCAN);
        `DEM_OP_LEMMA(l_scan_phase, (req_kind == DEM_KIND_SCAN) == (seq_phase == PH_SCAN));
      end
      if (seq_state == ST_WRITE) begin
        `DEM_OP_LEMMA(l_write_request, req_kind == DEM_KIND_WRITE && (req_valid || req_sent));
      end
      if (seq_state == ST_DECIDE) begin
        `DEM_OP_LEMMA(l_decide_after_probe,
                      !req_valid && !req_sent && grant_kind == DEM_KIND_PROBE);
        `DEM_OP_LEMMA(l_decide_age, int'(grant_age) == AGE_PROBE_END + 1);
      end
      if (seq_phase == PH_SCAN && seq_state == ST_SLOT) begin
        `DEM_OP_LEMMA(l_scan_move, u_upd.u_seq.upd_op_move);
      end
      `DEM_OP_LEMMA(l_phase_legal, seq_phase != 2'd3);

      // A slot sent is in flight
      if (req_sent) begin
        `DEM_OP_LEMMA(l_sent_granted, op_slots >= 1 && grant_kind == req_kind && grant_age >= 1);
        if (req_kind == DEM_KIND_WRITE) begin
          `DEM_OP_LEMMA(l_write_age, int'(grant_age) <= AGE_WRITE_END);
        end
        if (req_kind == DEM_KIND_SCAN) begin
          `DEM_OP_LEMMA(l_scan_age, int'(grant_age) <= AGE_SCAN_END);
        end
        if (req_kind == DEM_KIND_PROBE) begin
          `DEM_OP_LEMMA(l_probe_age, int'(grant_age) <= AGE_PROBE_END);
        end
      end
      if (u_upd.u_seq.upd_scan_empty) begin
        `DEM_OP_LEMMA(l_scan_empty_state,
                      seq_state == ST_SLOT && req_sent && req_kind == DEM_KIND_SCAN);
        `DEM_OP_LEMMA(l_scan_empty_age, int'(grant_age) == AGE_SCAN_EMPTY);
      end
      if (u_upd.u_seq.upd_scan_ready) begin
        `DEM_OP_LEMMA(l_scan_ready_state,
                      seq_state == ST_SLOT && req_sent && req_kind == DEM_KIND_SCAN);
        `DEM_OP_LEMMA(l_scan_ready_age, int'(grant_age) == AGE_SCAN_END);
      end

      // A request waits at most one slot gap
      if (req_valid && op_slots == 0) begin
        `DEM_OP_LEMMA(l_first_wait,
                      seq_state == ST_SLOT && int'(busy_cycles) + int'(gap_count) <= FIRST_WAIT);
      end
      if (upd_busy && op_slots >= 1) begin
        `DEM_OP_LEMMA(l_grant_age_busy, grant_age >= 1 && int'(grant_age) <= AGE_GAP);
        `DEM_OP_LEMMA(
            l_busy_by_slots,
            int'(busy_cycles) <= FIRST_WAIT + AGE_GAP * (int'(op_slots) - 1) + int'(grant_age));
      end

      // Slots left to the operation
      `DEM_OP_LEMMA(l_slots_max, int'(op_slots) <= DEM_OP_SLOTS_MAX);
      if (seq_state == ST_SLOT || seq_state == ST_DECIDE || seq_state == ST_WRITE) begin
        if (seq_phase == PH_SCAN) begin
          `DEM_OP_LEMMA(l_slots_scan, int'(op_slots) + int'(slots_pending) == 1);
        end
        if (seq_phase == PH_FIRST && seq_state != ST_WRITE) begin
          `DEM_OP_LEMMA(l_slots_first,
                        int'(op_slots) + int'(slots_pending) <= (u_upd.u_seq.upd_op_move ? 2 : 1));
        end
        if (seq_phase == PH_VICTIM && seq_state != ST_WRITE) begin
          `DEM_OP_LEMMA(
              l_slots_victim,
              int'(op_slots) + int'(slots_pending) + int'(victims_pending) + 1 <= DEM_OP_SLOTS_MAX);
        end
        if (seq_state == ST_WRITE) begin
          `DEM_OP_LEMMA(l_slots_write, int'(op_slots) + int'(slots_pending) <= DEM_OP_SLOTS_MAX);
        end
      end

      // LOADPOLY and the builder
      if (build_running || build_done) begin
        `DEM_OP_LEMMA(l_build_wait, seq_state == ST_HASH_WAIT);
      end
      if (build_done) begin
        `DEM_OP_LEMMA(l_build_done, !build_running);
      end
      if (seq_state == ST_HASH_WAIT) begin
        `DEM_OP_LEMMA(l_hash_wait, (build_running || build_done) && busy_cycles <= 2);
      end
      if (seq_state == ST_HASH_LOAD) begin
        `DEM_OP_LEMMA(l_hash_load, busy_cycles <= 1);
      end
      if (seq_state == ST_CONTROL) begin
        `DEM_OP_LEMMA(l_control_cycles, busy_cycles == 0);
      end
      `DEM_OP_LEMMA(l_state_legal, seq_state != 3'd7);
    end
  end

`ifdef DEM_FORMAL_STEER
  // Cover runs only: the table is ready and reset stays off from the second
  // cycle, and lookups and the data the engine only carries are fixed. This
  // shortens the search, and every trace found is still one of the free
  // harness.
  always_comb begin
    if (started) begin
      assume (rst_n && bkt_init_done && hash_ready);
      assume (!lkp_valid);
      assume (cmd_op_key == '0 && cmd_op_action == '0 && lrn_ins_key == '0 && lrn_ins_action == '0);
      assume (bkt_match_slot_d == '0 && bkt_bucket_d == '0 && bkt_digest_d == '0);
      assume (bkt_kb_addr_d == '0 && key_key_r == '0 && key_action_r == '0);
      assume (key_action_s == '0 && key_way_s == '0 && key_bucket_s == '0 && key_slot_s == '0);
      assume (key_stash_index_s == '0 && key_way_hit_s == '0 && key_stash_free_index_s == '0);
      for (int way = 0; way < DEM_WAYS; way++) begin
        assume (bkt_word_d[way*DEM_BW_BITS+DEM_BW_DIGEST_LSB+:DEM_SLOTS*DEM_DIGEST_BITS] == '0);
      end
    end
  end
`endif

`ifndef DEM_FORMAL_WALK
  // Reachability: a LOADPOLY that waits for the builder, a move with both
  // victim PROBEs and its WRITE, and an operation that uses the slot part of
  // the bound
  always_comb begin
    if (rst_n && started) begin
      cover (seq_state == ST_HASH_WAIT && build_done);
      cover (int'(op_slots) == DEM_OP_SLOTS_MAX);
      cover (!upd_busy && int'(busy_cycles) >= DEM_OP_CYCLES_MAX - DEM_STAGE_S);
    end
  end
`endif

`ifdef DEM_FORMAL_WALK
  // A walk step is the time from one step result (or the walk's start) to
  // the next. It holds at most three operations, the move step itself and one
  // each from the other two sources, each taking its accept cycle and at most
  // DEM_OP_CYCLES_MAX busy cycles. A step that finds its bucket empty is a
  // single SCAN. The walk ends at most one operation after its last result.
  localparam integer OP_COST = DEM_OP_CYCLES_MAX + 1;
  localparam integer STEP_FULL = 3 * (DEM_OP_CYCLES_MAX + 2);
  localparam integer STEP_EMPTY = 2 * (DEM_OP_CYCLES_MAX + 2) + 2 * AGE_GAP;
  localparam integer STEP_IDLE = 3;
  localparam logic [1:0] WALK_REQUEST = 2'd1;
  localparam logic [1:0] WALK_WAIT = 2'd2;
  localparam logic [1:0] SRC_CMD = 2'd0;
  localparam logic [1:0] SRC_MIG = 2'd1;
  localparam logic [1:0] SRC_LRN = 2'd2;

  logic walk_reset;
  logic step_reset;
  logic engine_accept;
  logic engine_idle;
  logic walk_active;
  logic walk_ending;
  logic [1:0] walk_state;
  logic [1:0] rr_last;
  logic [COUNT_BITS-1:0] step_cycles;
  logic [2:0] step_ops;
  logic [2:0] step_idle;
  logic [3:0] empty_steps;
  logic noroom_step;

  assign walk_reset = (upd_mig_state != DEM_MIG_RUNNING) || walk_step;
  assign step_reset = (upd_mig_state != DEM_MIG_RUNNING) || upd_move_done;
  assign engine_accept = u_upd.u_seq.upd_accept;
  assign engine_idle = (seq_state == ST_IDLE);
  assign walk_state = u_mig.mig_walk_state;
  assign rr_last = u_upd.u_seq.upd_rr_last;
  assign walk_active = (walk_state == WALK_REQUEST) || (walk_state == WALK_WAIT);
  assign walk_ending = mig_end_valid || u_upd.u_seq.upd_end_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_cycles <= '0;
      step_ops <= '0;
      step_idle <= '0;
      empty_steps <= '0;
      noroom_step <= 1'b0;
    end else begin
      if (step_reset) begin
        step_cycles <= '0;
        step_ops <= {2'd0, engine_accept};
        step_idle <= '0;
      end else begin
        if (step_cycles <= STEP_FULL) begin
          step_cycles <= step_cycles + 1'b1;
        end
        if (engine_accept) begin
          step_ops <= step_ops + 1'b1;
        end
        if (engine_idle && !engine_accept && step_idle != '1) begin
          step_idle <= step_idle + 1'b1;
        end
      end
      if (walk_reset) begin
        empty_steps <= '0;
        noroom_step <= 1'b0;
      end else if (upd_move_done && upd_move_result == DEM_MOVE_EMPTY) begin
        empty_steps <= empty_steps + 1'b1;
      end else if (upd_move_done) begin
        noroom_step <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && started) begin
      // Proved by upd_progress
      assume (busy_cycles <= DEM_OP_CYCLES_MAX);

      // No matrix build during a walk
      if (upd_mig_state == DEM_MIG_RUNNING) begin
        assert (!build_running && !build_done);
        assert (seq_state != ST_HASH_LOAD && seq_state != ST_HASH_WAIT);
      end

      // The walk's own operation is in flight exactly while it waits
      if (walk_state == WALK_WAIT) begin
        assert ((upd_busy && u_upd.u_seq.upd_op_move) || upd_move_done);
      end
      if (upd_busy && u_upd.u_seq.upd_op_move) begin
        assert (walk_state == WALK_WAIT && !upd_move_done);
      end
      if (walk_state == WALK_WAIT) begin
        assert (rr_last == SRC_MIG);
      end

      // A move reports an empty bucket only from its SCAN
      if (upd_busy && u_upd.u_seq.upd_op_move) begin
        assert (u_upd.u_seq.upd_op_code == DEM_OP_INSERT);
      end
      if (upd_move_done) begin
        assert (walk_state == WALK_WAIT && engine_idle);
      end
      if (upd_mig_start) begin
        assert (engine_idle && step_cycles == 0 && step_ops == 0 && walk_cycles == 0);
        assert (empty_steps == 0 && !noroom_step);
      end

      if (upd_mig_state == DEM_MIG_RUNNING) begin
        // Cycles of the step: idle cycles, finished operations and the one
        // in flight
        if (upd_busy) begin
          assert (step_ops >= 1);
        end
        assert (int'(step_cycles) <= int'(step_idle) +
                (int'(step_ops) - (upd_busy ? 1 : 0)) * OP_COST +
                (upd_busy ? int'(busy_cycles) + 1 : 0));

        // Round-robin: at most one operation from each other source per step
        assert (step_ops <= 3);
        if (walk_state == WALK_REQUEST || upd_mig_start) begin
          assert (step_ops <= 2);
          if (step_ops == 0) begin
            assert (rr_last == SRC_MIG || rr_last == SRC_CMD);
          end
          if (step_ops == 1) begin
            assert (rr_last == SRC_LRN || rr_last == SRC_CMD);
          end
          if (step_ops == 2) begin
            assert (rr_last == SRC_CMD);
          end
        end
        if (walk_ending) begin
          assert (step_ops <= 1);
        end
        if (walk_active || upd_mig_start) begin
          assert (step_idle <= 1);
        end
        assert (step_idle <= STEP_IDLE);

        // Walk cycles: finished steps and the one under way
        assert (int'(walk_cycles) <= int'(empty_steps) * STEP_EMPTY +
                (noroom_step ? STEP_FULL : 0) + int'(step_cycles));
        if (walk_active) begin
          assert (int'(empty_steps) <= int'(mig_bucket) && !noroom_step);
        end
        if (walk_ending) begin
          assert (int'(empty_steps) <= int'(mig_bucket) + (noroom_step ? 0 : 1));
        end
      end

      assert (walk_cycles <= DEM_WALK_CYCLES_MAX);
    end
  end

`ifdef DEM_FORMAL_QUIET
  // Reachability: a walk that passes every bucket without a move. The other
  // sources are kept quiet during the walk to shorten the search.
  always_comb begin
    if (rst_n && started) begin
      assume (!lrn_ins_valid);
      if (upd_mig_state != DEM_MIG_IDLE) begin
        assume (!cmd_op_valid);
      end
      cover (walk_ending && !noroom_step && int'(empty_steps) == DEM_BUCKETS);
    end
  end
`else
  // Reachability: a step that waits for an operation from each other
  // source, four slots between them
  always_comb begin
    if (rst_n && started) begin
      cover (upd_move_done && step_ops == 3 && int'(step_cycles) >= 4 * AGE_GAP);
    end
  end
`endif
`else
  always_comb begin
    if (rst_n && started) begin
      assert (busy_cycles <= DEM_OP_CYCLES_MAX);
    end
  end
`endif

  `undef DEM_OP_LEMMA

endmodule
