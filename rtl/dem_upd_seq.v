// Update engine sequencer. It takes one operation at a time from the command
// unit, the migration engine and the learn unit, round-robin, and steps it
// through its slots: a SCAN for a move, the first PROBE, victim PROBEs while
// no candidate bucket has room, and at most one WRITE. The decide state
// turns each PROBE's results into the write plan, the next victim PROBE, a
// stash entry or FULL.
module dem_upd_seq (
    clk,
    rst_n,
    upd_table_ready,
    cmd_op_valid,
    upd_op_ready,
    cmd_op_opcode,
    cmd_op_way,
    cmd_op_to,
    mig_move_valid,
    upd_move_ready,
    mig_move_bucket,
    mig_end_valid,
    mig_end_paused,
    mig_end_moves,
    lrn_ins_valid,
    upd_ins_ready,
    hash_load_ready,
    hash_load_done,
    upd_grant,
    top_kind_d,
    top_kind_r,
    top_kind_s,
    key_hit_s,
    key_way_s,
    key_bucket_s,
    key_slot_s,
    key_stash_s,
    key_stash_index_s,
    key_stash_free_s,
    key_stash_free_index_s,
    upd_scan_empty_d,
    upd_place_valid,
    upd_place_way,
    upd_place_bucket,
    upd_place_slot,
    upd_place_word,
    upd_first_read,
    upd_evict_bucket,
    upd_evict_slot,
    upd_hit_clear_word,
    upd_spare,
    upd_mig_state,
    upd_mig_from,
    upd_lookup_mask,
    upd_cand_mask,
    upd_from_mask,
    upd_idle,
    upd_decide,
    upd_pick_learn,
    upd_busy,
    upd_hash_valid,
    upd_op_learn,
    upd_op_move,
    upd_op_way,
    upd_req_valid,
    upd_req_kind,
    upd_req_mask,
    upd_req_cand,
    upd_req_scan_way,
    upd_req_scan_bucket,
    upd_req_victim,
    upd_scan_select,
    upd_scan_at_d,
    upd_scan_at_r,
    upd_scan_ready,
    upd_probe_at_d,
    upd_probe_at_r,
    upd_probe_at_s,
    upd_phase_first,
    upd_write_at_d,
    upd_victim_way,
    upd_victim_pick,
    upd_write_load,
    upd_plan_target,
    upd_plan_target_way,
    upd_plan_target_bucket,
    upd_plan_target_slot,
    upd_plan_target_word,
    upd_plan_target_bkt,
    upd_plan_target_key,
    upd_plan_target_act,
    upd_plan_target_victim,
    upd_plan_evict,
    upd_plan_vacate,
    upd_plan_stash,
    upd_plan_stash_index,
    upd_plan_stash_valid,
    upd_res_next_status,
    upd_res_next_way,
    upd_res_next_bucket,
    upd_res_next_slot,
    upd_res_next_stash,
    upd_res_next_stash_index,
    upd_fin,
    upd_fin_commit,
    upd_fin_end,
    upd_fin_status,
    upd_fin_loc_s,
    upd_fin_write,
    upd_fin_action,
    upd_fin_move_result,
    upd_role_start,
    upd_role_resume,
    upd_end_paused,
    upd_end_moves,
    upd_probe_release
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire upd_table_ready;
  // sources
  input wire cmd_op_valid;
  output wire upd_op_ready;
  input wire [DEM_OPCODE_BITS-1:0] cmd_op_opcode;
  input wire [DEM_WAY_BITS-1:0] cmd_op_way;
  input wire [DEM_WAY_BITS-1:0] cmd_op_to;
  input wire mig_move_valid;
  output wire upd_move_ready;
  input wire [DEM_BUCKET_BITS-1:0] mig_move_bucket;
  input wire mig_end_valid;
  input wire mig_end_paused;
  input wire [DEM_MOVES_BITS-1:0] mig_end_moves;
  input wire lrn_ins_valid;
  output wire upd_ins_ready;
  // hash configuration load
  input wire hash_load_ready;
  input wire hash_load_done;
  // slot grant and the kinds of the stages that report back
  input wire upd_grant;
  input wire [DEM_KIND_BITS-1:0] top_kind_d;
  input wire [DEM_KIND_BITS-1:0] top_kind_r;
  input wire [DEM_KIND_BITS-1:0] top_kind_s;
  // probe results at _s
  input wire key_hit_s;
  input wire [DEM_WAY_BITS-1:0] key_way_s;
  input wire [DEM_BUCKET_BITS-1:0] key_bucket_s;
  input wire [DEM_SLOT_BITS-1:0] key_slot_s;
  input wire key_stash_s;
  input wire [DEM_STASH_BITS-1:0] key_stash_index_s;
  input wire key_stash_free_s;
  input wire [DEM_STASH_BITS-1:0] key_stash_free_index_s;
  // from the datapath
  input wire upd_scan_empty_d;
  input wire upd_place_valid;
  input wire [DEM_WAY_BITS-1:0] upd_place_way;
  input wire [DEM_BUCKET_BITS-1:0] upd_place_bucket;
  input wire [DEM_SLOT_BITS-1:0] upd_place_slot;
  input wire [DEM_BW_BITS-1:0] upd_place_word;
  input wire [DEM_WAYS-1:0] upd_first_read;
  input wire [DEM_BUCKET_BITS-1:0] upd_evict_bucket;
  input wire [DEM_SLOT_BITS-1:0] upd_evict_slot;
  input wire [DEM_BW_BITS-1:0] upd_hit_clear_word;
  // roles
  input wire [DEM_WAY_BITS-1:0] upd_spare;
  input wire [DEM_MIG_BITS-1:0] upd_mig_state;
  input wire [DEM_WAY_BITS-1:0] upd_mig_from;
  input wire [DEM_WAYS-1:0] upd_lookup_mask;
  input wire [DEM_WAYS-1:0] upd_cand_mask;
  input wire [DEM_WAYS-1:0] upd_from_mask;
  // operation
  output wire upd_idle;
  output wire upd_decide;
  output wire upd_pick_learn;
  output wire upd_busy;
  output wire upd_hash_valid;
  output reg upd_op_learn;
  output reg upd_op_move;
  output reg [DEM_WAY_BITS-1:0] upd_op_way;
  // slot request
  output reg upd_req_valid;
  output reg [DEM_KIND_BITS-1:0] upd_req_kind;
  output reg [DEM_WAYS-1:0] upd_req_mask;
  output reg [DEM_WAYS-1:0] upd_req_cand;
  output reg [DEM_WAY_BITS-1:0] upd_req_scan_way;
  output reg [DEM_BUCKET_BITS-1:0] upd_req_scan_bucket;
  output wire upd_req_victim;
  output reg [DEM_WAYS-1:0] upd_scan_select;
  // our slot at each stage
  output wire upd_scan_at_d;
  output wire upd_scan_at_r;
  output reg upd_scan_ready;
  output wire upd_probe_at_d;
  output wire upd_probe_at_r;
  output wire upd_probe_at_s;
  output wire upd_phase_first;
  output wire upd_write_at_d;
  // victims
  output reg [DEM_WAY_BITS-1:0] upd_victim_way;
  output wire [DEM_WAY_BITS-1:0] upd_victim_pick;
  // write plan
  output reg upd_write_load;
  output reg upd_plan_target;
  output reg [DEM_WAY_BITS-1:0] upd_plan_target_way;
  output reg [DEM_BUCKET_BITS-1:0] upd_plan_target_bucket;
  output reg [DEM_SLOT_BITS-1:0] upd_plan_target_slot;
  output reg [DEM_BW_BITS-1:0] upd_plan_target_word;
  output reg upd_plan_target_bkt;
  output reg upd_plan_target_key;
  output reg upd_plan_target_act;
  output reg upd_plan_target_victim;
  output reg upd_plan_evict;
  output reg upd_plan_vacate;
  output reg upd_plan_stash;
  output reg [DEM_STASH_BITS-1:0] upd_plan_stash_index;
  output reg upd_plan_stash_valid;
  // result of a WRITE
  output reg [DEM_STATUS_BITS-1:0] upd_res_next_status;
  output reg [DEM_WAY_BITS-1:0] upd_res_next_way;
  output reg [DEM_BUCKET_BITS-1:0] upd_res_next_bucket;
  output reg [DEM_SLOT_BITS-1:0] upd_res_next_slot;
  output reg upd_res_next_stash;
  output reg [DEM_STASH_BITS-1:0] upd_res_next_stash_index;
  // operation finished
  output reg upd_fin;
  output reg upd_fin_commit;
  output reg upd_fin_end;
  output reg [DEM_STATUS_BITS-1:0] upd_fin_status;
  output reg upd_fin_loc_s;
  output reg upd_fin_write;
  output reg upd_fin_action;
  output reg [DEM_MOVE_BITS-1:0] upd_fin_move_result;
  // walk start and end
  output reg upd_role_start;
  output reg upd_role_resume;
  output reg upd_end_paused;
  output reg [DEM_MOVES_BITS-1:0] upd_end_moves;
  // learn entry release at the last PROBE
  output wire upd_probe_release;

  localparam integer STATE_BITS = 3;
  localparam [STATE_BITS-1:0] ST_IDLE = 3'd0;
  localparam [STATE_BITS-1:0] ST_CONTROL = 3'd1;
  localparam [STATE_BITS-1:0] ST_HASH_LOAD = 3'd2;
  localparam [STATE_BITS-1:0] ST_HASH_WAIT = 3'd3;
  localparam [STATE_BITS-1:0] ST_SLOT = 3'd4;
  localparam [STATE_BITS-1:0] ST_DECIDE = 3'd5;
  localparam [STATE_BITS-1:0] ST_WRITE = 3'd6;

  localparam integer PHASE_BITS = 2;
  localparam [PHASE_BITS-1:0] PH_SCAN = 2'd0;
  localparam [PHASE_BITS-1:0] PH_FIRST = 2'd1;
  localparam [PHASE_BITS-1:0] PH_VICTIM = 2'd2;

  localparam integer SOURCES = 3;
  localparam integer SRC_CMD = 0;
  localparam integer SRC_MIG = 1;
  localparam integer SRC_LRN = 2;
  localparam integer SRC_BITS = 2;

  localparam [DEM_WAY_BITS-1:0] WAY_COUNT = DEM_WAYS[DEM_WAY_BITS-1:0];

  function [DEM_WAY_BITS-1:0] lowest_way;
    input [DEM_WAYS-1:0] ways;
    integer position;
    begin
      lowest_way = {DEM_WAY_BITS{1'b0}};
      for (position = DEM_WAYS - 1; position >= 0; position = position - 1) begin
        if (ways[position]) begin
          lowest_way = position[DEM_WAY_BITS-1:0];
        end
      end
    end
  endfunction

  function [DEM_WAYS-1:0] way_onehot;
    input [DEM_WAY_BITS-1:0] way_index;
    integer position;
    begin
      way_onehot = {DEM_WAYS{1'b0}};
      for (position = 0; position < DEM_WAYS; position = position + 1) begin
        way_onehot[position] = (way_index == position[DEM_WAY_BITS-1:0]);
      end
    end
  endfunction

  // Arbitration
  reg [SRC_BITS-1:0] upd_rr_last;
  reg [SOURCES-1:0] upd_pick;
  wire upd_can_accept;
  wire upd_accept;
  wire upd_cmd_table_op;

  // Operation
  reg [STATE_BITS-1:0] upd_state;
  reg [STATE_BITS-1:0] upd_state_next;
  reg [PHASE_BITS-1:0] upd_phase;
  reg [PHASE_BITS-1:0] upd_phase_next;
  reg [DEM_OPCODE_BITS-1:0] upd_op_code;
  reg [DEM_WAY_BITS-1:0] upd_op_to;
  reg upd_op_delete;
  reg upd_op_modify;

  // Slot request
  reg upd_req_sent;
  reg upd_req_new;
  reg [DEM_KIND_BITS-1:0] upd_req_next_kind;
  reg [DEM_WAYS-1:0] upd_req_next_mask;
  reg [DEM_WAYS-1:0] upd_req_next_cand;
  reg upd_scan_empty;

  // First PROBE results at _s
  reg [DEM_WAY_BITS-1:0] upd_hit_way;
  reg [DEM_BUCKET_BITS-1:0] upd_hit_bucket;
  reg [DEM_SLOT_BITS-1:0] upd_hit_slot;
  reg upd_hit_stash;
  reg [DEM_STASH_BITS-1:0] upd_hit_stash_index;
  reg upd_stash_free;
  reg [DEM_STASH_BITS-1:0] upd_stash_free_index;

  // Victims
  reg [DEM_WAY_BITS-1:0] upd_victim_way_next;
  reg [DEM_WAYS-1:0] upd_victims_left;
  reg [DEM_WAYS-1:0] upd_victims_left_next;
  wire [DEM_WAYS-1:0] upd_victims_open;
  wire upd_probe_last;

  // Walk end
  reg upd_end_pending;
  wire upd_rehash_args_ok;

  // Source arbitration, round-robin from the last source served
  assign upd_idle = (upd_state == ST_IDLE);
  assign upd_decide = (upd_state == ST_DECIDE);
  assign upd_can_accept = upd_idle && upd_table_ready && !upd_end_pending;

  always @(*) begin
    upd_pick = {SOURCES{1'b0}};
    case (upd_rr_last)
      SRC_CMD[SRC_BITS-1:0]: begin
        if (mig_move_valid) upd_pick[SRC_MIG] = 1'b1;
        else if (lrn_ins_valid) upd_pick[SRC_LRN] = 1'b1;
        else if (cmd_op_valid) upd_pick[SRC_CMD] = 1'b1;
      end
      SRC_MIG[SRC_BITS-1:0]: begin
        if (lrn_ins_valid) upd_pick[SRC_LRN] = 1'b1;
        else if (cmd_op_valid) upd_pick[SRC_CMD] = 1'b1;
        else if (mig_move_valid) upd_pick[SRC_MIG] = 1'b1;
      end
      default: begin
        if (cmd_op_valid) upd_pick[SRC_CMD] = 1'b1;
        else if (mig_move_valid) upd_pick[SRC_MIG] = 1'b1;
        else if (lrn_ins_valid) upd_pick[SRC_LRN] = 1'b1;
      end
    endcase
  end

  assign upd_op_ready = upd_can_accept && upd_pick[SRC_CMD];
  assign upd_move_ready = upd_can_accept && upd_pick[SRC_MIG];
  assign upd_ins_ready = upd_can_accept && upd_pick[SRC_LRN];
  assign upd_accept = upd_can_accept && (|upd_pick);

  assign upd_cmd_table_op = (cmd_op_opcode == DEM_OP_SEARCH) || (cmd_op_opcode == DEM_OP_INSERT) ||
      (cmd_op_opcode == DEM_OP_DELETE) || (cmd_op_opcode == DEM_OP_MODIFY);

  assign upd_phase_first = (upd_phase == PH_FIRST);

  // Slot results. A stage shows our slot only once its request has been
  // granted: the previous slot left _s before that, since slots are 16 cycles
  // apart, so a SCAN that ended at _d cannot be mistaken for the next one.
  assign upd_scan_at_d = upd_req_sent && (upd_req_kind == DEM_KIND_SCAN) &&
      (top_kind_d == DEM_KIND_SCAN);
  assign upd_scan_at_r = upd_req_sent && (upd_req_kind == DEM_KIND_SCAN) &&
      (top_kind_r == DEM_KIND_SCAN);
  assign upd_probe_at_d = upd_req_sent && (upd_req_kind == DEM_KIND_PROBE) &&
      (top_kind_d == DEM_KIND_PROBE);
  assign upd_probe_at_r = upd_req_sent && (upd_req_kind == DEM_KIND_PROBE) &&
      upd_phase_first && (top_kind_r == DEM_KIND_PROBE);
  assign upd_probe_at_s = upd_req_sent && (upd_req_kind == DEM_KIND_PROBE) &&
      (top_kind_s == DEM_KIND_PROBE);
  assign upd_write_at_d = upd_req_sent && (upd_req_kind == DEM_KIND_WRITE) &&
      (top_kind_d == DEM_KIND_WRITE);

  // Victims
  assign upd_victims_open = upd_phase_first ? (upd_cand_mask & upd_first_read) : upd_victims_left;
  assign upd_victim_pick = lowest_way(upd_victims_open);

  // This PROBE is the operation's last slot when it ends without a WRITE
  assign upd_probe_last = upd_phase_first ?
      (key_hit_s || (!upd_place_valid && (upd_victims_open == {DEM_WAYS{1'b0}}) &&
      !key_stash_free_s)) :
      (!upd_place_valid && (upd_victims_left == {DEM_WAYS{1'b0}}) && !upd_stash_free);

  assign upd_rehash_args_ok = (upd_op_way < WAY_COUNT) && (upd_op_way != upd_spare) &&
      (upd_op_to == upd_spare);

  // Operation sequencer
  always @(*) begin
    upd_state_next = upd_state;
    upd_phase_next = upd_phase;
    upd_req_new = 1'b0;
    upd_req_next_kind = DEM_KIND_PROBE;
    upd_req_next_mask = upd_cand_mask;
    upd_req_next_cand = upd_cand_mask;
    upd_victim_way_next = upd_victim_way;
    upd_victims_left_next = upd_victims_left;

    upd_fin = 1'b0;
    upd_fin_commit = 1'b0;
    upd_fin_end = 1'b0;
    upd_fin_status = DEM_ST_OK;
    upd_fin_loc_s = 1'b0;
    upd_fin_write = 1'b0;
    upd_fin_action = 1'b0;
    upd_fin_move_result = DEM_MOVE_EMPTY;

    upd_write_load = 1'b0;
    upd_plan_target = 1'b0;
    upd_plan_target_way = upd_place_way;
    upd_plan_target_bucket = upd_place_bucket;
    upd_plan_target_slot = upd_place_slot;
    upd_plan_target_word = upd_place_word;
    upd_plan_target_bkt = 1'b1;
    upd_plan_target_key = 1'b1;
    upd_plan_target_act = 1'b1;
    upd_plan_target_victim = 1'b0;
    upd_plan_evict = 1'b0;
    upd_plan_vacate = 1'b0;
    upd_plan_stash = 1'b0;
    upd_plan_stash_index = upd_stash_free_index;
    upd_plan_stash_valid = 1'b1;

    upd_res_next_status = DEM_ST_OK;
    upd_res_next_way = upd_place_way;
    upd_res_next_bucket = upd_place_bucket;
    upd_res_next_slot = upd_place_slot;
    upd_res_next_stash = 1'b0;
    upd_res_next_stash_index = {DEM_STASH_BITS{1'b0}};

    upd_role_start = 1'b0;
    upd_role_resume = 1'b0;

    case (upd_state)
      // Walk end first, then the next source
      ST_IDLE: begin
        if (upd_end_pending) begin
          upd_fin = 1'b1;
          upd_fin_commit = 1'b1;
          upd_fin_end = 1'b1;
          upd_fin_status = upd_end_paused ? DEM_ST_STASHFULL : DEM_ST_OK;
        end else if (upd_accept) begin
          if (upd_pick[SRC_MIG]) begin
            upd_req_new = 1'b1;
            upd_req_next_kind = DEM_KIND_SCAN;
            upd_req_next_mask = upd_from_mask;
            upd_phase_next = PH_SCAN;
            upd_state_next = ST_SLOT;
          end else if (upd_pick[SRC_LRN] || upd_cmd_table_op) begin
            upd_req_new = 1'b1;
            upd_req_next_mask = upd_lookup_mask;
            upd_phase_next = PH_FIRST;
            upd_state_next = ST_SLOT;
          end else begin
            upd_state_next = ST_CONTROL;
          end
        end
      end

      // LOADPOLY and REHASH checks
      ST_CONTROL: begin
        upd_state_next = ST_IDLE;
        case (upd_op_code)
          DEM_OP_LOADPOLY: begin
            if ((upd_op_way == upd_spare) && (upd_mig_state == DEM_MIG_IDLE)) begin
              upd_state_next = ST_HASH_LOAD;
            end else begin
              upd_fin = 1'b1;
              upd_fin_commit = 1'b1;
              upd_fin_status = DEM_ST_BUSY;
            end
          end
          DEM_OP_REHASH: begin
            if (upd_mig_state == DEM_MIG_PAUSED && upd_op_way == upd_mig_from &&
                upd_op_to == upd_spare) begin
              upd_role_resume = 1'b1;
            end else if (upd_mig_state != DEM_MIG_IDLE) begin
              upd_fin = 1'b1;
              upd_fin_commit = 1'b1;
              upd_fin_status = DEM_ST_BUSY;
            end else if (upd_rehash_args_ok) begin
              upd_role_start = 1'b1;
            end else begin
              upd_fin = 1'b1;
              upd_fin_status = DEM_ST_BADARG;
            end
          end
          default: begin
            upd_fin = 1'b1;
            upd_fin_status = DEM_ST_BADCMD;
          end
        endcase
      end

      // Builder handshake, then wait for the matrix
      ST_HASH_LOAD: begin
        if (hash_load_ready) begin
          upd_state_next = ST_HASH_WAIT;
        end
      end

      ST_HASH_WAIT: begin
        if (hash_load_done) begin
          upd_fin = 1'b1;
          upd_fin_commit = 1'b1;
          upd_state_next = ST_IDLE;
        end
      end

      // Slot results. Operations without a WRITE end at _s, so the next
      // operation's PROBE can still take the next slot.
      ST_SLOT: begin
        if (upd_scan_empty) begin
          upd_fin = 1'b1;
          upd_fin_move_result = DEM_MOVE_EMPTY;
          upd_state_next = ST_IDLE;
        end else if (upd_scan_ready) begin
          upd_req_new = 1'b1;
          upd_phase_next = PH_FIRST;
        end else if (upd_probe_at_s) begin
          upd_state_next = ST_DECIDE;
          if (upd_phase_first) begin
            if (upd_op_code == DEM_OP_SEARCH) begin
              upd_fin = 1'b1;
              upd_fin_commit = 1'b1;
              upd_fin_status = key_hit_s ? DEM_ST_HIT : DEM_ST_MISS;
              upd_fin_loc_s = key_hit_s;
              upd_fin_action = key_hit_s;
              upd_state_next = ST_IDLE;
            end else if ((upd_op_delete || upd_op_modify) && !key_hit_s) begin
              upd_fin = 1'b1;
              upd_fin_commit = 1'b1;
              upd_fin_status = DEM_ST_NOTFOUND;
              upd_state_next = ST_IDLE;
            end else if (!upd_op_move && !upd_op_delete && !upd_op_modify && key_hit_s) begin
              upd_fin = 1'b1;
              upd_fin_commit = 1'b1;
              upd_fin_status = DEM_ST_EXISTS;
              upd_fin_loc_s = 1'b1;
              upd_state_next = ST_IDLE;
            end
          end
        end
      end

      // Write plan, next victim, stash or FULL
      ST_DECIDE: begin
        upd_plan_vacate   = upd_op_move;
        upd_req_next_kind = DEM_KIND_WRITE;
        if (upd_op_delete || upd_op_modify) begin
          upd_write_load = 1'b1;
          upd_plan_vacate = 1'b0;
          upd_plan_stash = upd_hit_stash;
          upd_plan_stash_index = upd_hit_stash_index;
          upd_plan_stash_valid = upd_op_modify;
          upd_plan_target = !upd_hit_stash;
          upd_plan_target_way = upd_hit_way;
          upd_plan_target_bucket = upd_hit_bucket;
          upd_plan_target_slot = upd_hit_slot;
          upd_plan_target_word = upd_hit_clear_word;
          upd_plan_target_bkt = upd_op_delete;
          upd_plan_target_key = 1'b0;
          upd_plan_target_act = upd_op_modify;
          upd_res_next_way = upd_hit_way;
          upd_res_next_bucket = upd_hit_bucket;
          upd_res_next_slot = upd_hit_slot;
          upd_res_next_stash = upd_hit_stash;
          upd_res_next_stash_index = upd_hit_stash_index;
        end else if (upd_place_valid && upd_phase_first) begin
          upd_write_load  = 1'b1;
          upd_plan_target = 1'b1;
        end else if (upd_place_valid) begin
          // Relocation: the victim moves to the chosen bucket and the new key
          // takes its slot
          upd_write_load = 1'b1;
          upd_plan_target = 1'b1;
          upd_plan_target_victim = 1'b1;
          upd_plan_evict = 1'b1;
          upd_res_next_way = upd_victim_way;
          upd_res_next_bucket = upd_evict_bucket;
          upd_res_next_slot = upd_evict_slot;
        end else if (upd_victims_open != {DEM_WAYS{1'b0}}) begin
          upd_req_next_kind = DEM_KIND_PROBE;
          upd_req_next_cand = upd_cand_mask & ~way_onehot(upd_victim_pick);
          upd_victim_way_next = upd_victim_pick;
          upd_victims_left_next = upd_victims_open & ~way_onehot(upd_victim_pick);
          upd_phase_next = PH_VICTIM;
        end else if (upd_stash_free) begin
          upd_write_load = 1'b1;
          upd_plan_stash = 1'b1;
          upd_res_next_status = DEM_ST_STASHED;
          upd_res_next_way = {DEM_WAY_BITS{1'b0}};
          upd_res_next_bucket = {DEM_BUCKET_BITS{1'b0}};
          upd_res_next_slot = {DEM_SLOT_BITS{1'b0}};
          upd_res_next_stash = 1'b1;
          upd_res_next_stash_index = upd_stash_free_index;
        end else begin
          upd_fin = 1'b1;
          upd_fin_commit = !upd_op_move;
          upd_fin_status = DEM_ST_FULL;
          upd_fin_move_result = DEM_MOVE_NOROOM;
        end

        if (upd_fin) begin
          upd_state_next = ST_IDLE;
        end else if (upd_write_load) begin
          upd_req_new = 1'b1;
          upd_state_next = ST_WRITE;
        end else begin
          upd_req_new = 1'b1;
          upd_state_next = ST_SLOT;
        end
      end

      // Last write done at _d
      ST_WRITE: begin
        if (upd_write_at_d) begin
          upd_fin = 1'b1;
          upd_fin_commit = 1'b1;
          upd_fin_write = 1'b1;
          upd_fin_move_result = DEM_MOVE_DONE;
          upd_state_next = ST_IDLE;
        end
      end

      default: begin
        upd_state_next = ST_IDLE;
      end
    endcase
  end

  // Control state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_state <= ST_IDLE;
      upd_phase <= PH_FIRST;
      upd_rr_last <= SRC_LRN[SRC_BITS-1:0];
      upd_op_learn <= 1'b0;
      upd_op_move <= 1'b0;
      upd_op_code <= {DEM_OPCODE_BITS{1'b0}};
      upd_op_way <= {DEM_WAY_BITS{1'b0}};
      upd_op_to <= {DEM_WAY_BITS{1'b0}};
      upd_op_delete <= 1'b0;
      upd_op_modify <= 1'b0;
      upd_req_valid <= 1'b0;
      upd_req_sent <= 1'b0;
      upd_req_kind <= DEM_KIND_NONE;
      upd_req_mask <= {DEM_WAYS{1'b0}};
      upd_req_cand <= {DEM_WAYS{1'b0}};
      upd_req_scan_way <= {DEM_WAY_BITS{1'b0}};
      upd_req_scan_bucket <= {DEM_BUCKET_BITS{1'b0}};
      upd_scan_select <= {DEM_WAYS{1'b0}};
      upd_scan_ready <= 1'b0;
      upd_scan_empty <= 1'b0;
      upd_victim_way <= {DEM_WAY_BITS{1'b0}};
      upd_victims_left <= {DEM_WAYS{1'b0}};
      upd_hit_way <= {DEM_WAY_BITS{1'b0}};
      upd_hit_bucket <= {DEM_BUCKET_BITS{1'b0}};
      upd_hit_slot <= {DEM_SLOT_BITS{1'b0}};
      upd_hit_stash <= 1'b0;
      upd_hit_stash_index <= {DEM_STASH_BITS{1'b0}};
      upd_stash_free <= 1'b0;
      upd_stash_free_index <= {DEM_STASH_BITS{1'b0}};
      upd_end_pending <= 1'b0;
      upd_end_paused <= 1'b0;
      upd_end_moves <= {DEM_MOVES_BITS{1'b0}};
    end else begin
      upd_state <= upd_state_next;
      upd_phase <= upd_phase_next;
      upd_victim_way <= upd_victim_way_next;
      upd_victims_left <= upd_victims_left_next;
      upd_scan_ready <= upd_scan_at_r;
      upd_scan_empty <= upd_scan_at_d && upd_scan_empty_d;

      if (upd_accept) begin
        upd_rr_last <= upd_pick[SRC_MIG] ? SRC_MIG[SRC_BITS-1:0] :
            upd_pick[SRC_LRN] ? SRC_LRN[SRC_BITS-1:0] : SRC_CMD[SRC_BITS-1:0];
        upd_op_learn <= upd_pick[SRC_LRN];
        upd_op_move <= upd_pick[SRC_MIG];
        upd_op_code <= upd_pick[SRC_CMD] ? cmd_op_opcode : DEM_OP_INSERT;
        upd_op_way <= cmd_op_way;
        upd_op_to <= cmd_op_to;
      end

      // Opcode decode, a cycle behind the opcode. It is first read when the
      // operation's first PROBE reaches _s.
      upd_op_delete <= (upd_op_code == DEM_OP_DELETE);
      upd_op_modify <= (upd_op_code == DEM_OP_MODIFY);

      // Request: loaded by the sequencer, taken by the scheduler
      if (upd_req_new) begin
        upd_req_valid <= 1'b1;
        upd_req_sent  <= 1'b0;
        upd_req_kind  <= upd_req_next_kind;
        upd_req_mask  <= upd_req_next_mask;
        upd_req_cand  <= upd_req_next_cand;
        if (upd_req_next_kind == DEM_KIND_SCAN) begin
          upd_req_scan_way <= upd_mig_from;
          upd_req_scan_bucket <= mig_move_bucket;
          upd_scan_select <= way_onehot(upd_mig_from);
        end
      end else if (upd_grant) begin
        upd_req_valid <= 1'b0;
        upd_req_sent  <= 1'b1;
      end else if (upd_fin || upd_probe_at_s) begin
        upd_req_sent <= 1'b0;
      end

      // First PROBE results
      if (upd_probe_at_s && upd_phase_first) begin
        upd_hit_way <= key_way_s;
        upd_hit_bucket <= key_bucket_s;
        upd_hit_slot <= key_slot_s;
        upd_hit_stash <= key_stash_s;
        upd_hit_stash_index <= key_stash_index_s;
        upd_stash_free <= key_stash_free_s;
        upd_stash_free_index <= key_stash_free_index_s;
      end

      // Walk end, held until the engine is between operations
      if (mig_end_valid) begin
        upd_end_pending <= 1'b1;
        upd_end_paused  <= mig_end_paused;
        upd_end_moves   <= mig_end_moves;
      end else if (upd_fin_end) begin
        upd_end_pending <= 1'b0;
      end
    end
  end

  // Operation state seen by the datapath and the status
  assign upd_pick_learn = upd_pick[SRC_LRN];
  assign upd_req_victim = (upd_phase == PH_VICTIM);
  assign upd_hash_valid = (upd_state == ST_HASH_LOAD);
  assign upd_busy = (upd_state != ST_IDLE);
  assign upd_probe_release = upd_probe_at_s && upd_op_learn && upd_probe_last;

endmodule
