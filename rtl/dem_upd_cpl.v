// Update engine results, sequence number and walk start
module dem_upd_cpl (
    clk,
    rst_n,
    upd_fin,
    upd_fin_commit,
    upd_fin_end,
    upd_fin_status,
    upd_fin_loc_s,
    upd_fin_write,
    upd_fin_action,
    upd_fin_move_result,
    upd_op_learn,
    upd_op_move,
    key_way_s,
    key_bucket_s,
    key_slot_s,
    key_stash_s,
    key_stash_index_s,
    key_action_s,
    upd_res_load,
    upd_res_next_status,
    upd_res_next_way,
    upd_res_next_bucket,
    upd_res_next_slot,
    upd_res_next_stash,
    upd_res_next_stash_index,
    upd_end_moves,
    upd_role_start,
    upd_role_resume,
    upd_write_start,
    top_kind_s,
    upd_probe_release,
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
    upd_lrn_done,
    upd_lrn_release,
    upd_move_done,
    upd_move_result,
    upd_mig_start,
    upd_mig_resume,
    upd_seq
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  input wire clk;
  input wire rst_n;
  // operation finished: its status, where its location comes from, and
  // whether it takes a sequence number
  input wire upd_fin;
  input wire upd_fin_commit;
  input wire upd_fin_end;
  input wire [DEM_STATUS_BITS-1:0] upd_fin_status;
  input wire upd_fin_loc_s;
  input wire upd_fin_write;
  input wire upd_fin_action;
  input wire [DEM_MOVE_BITS-1:0] upd_fin_move_result;
  input wire upd_op_learn;
  input wire upd_op_move;
  // select stage
  input wire [DEM_WAY_BITS-1:0] key_way_s;
  input wire [DEM_BUCKET_BITS-1:0] key_bucket_s;
  input wire [DEM_SLOT_BITS-1:0] key_slot_s;
  input wire key_stash_s;
  input wire [DEM_STASH_BITS-1:0] key_stash_index_s;
  input wire [DEM_ACTION_BITS-1:0] key_action_s;
  // result of a planned WRITE
  input wire upd_res_load;
  input wire [DEM_STATUS_BITS-1:0] upd_res_next_status;
  input wire [DEM_WAY_BITS-1:0] upd_res_next_way;
  input wire [DEM_BUCKET_BITS-1:0] upd_res_next_bucket;
  input wire [DEM_SLOT_BITS-1:0] upd_res_next_slot;
  input wire upd_res_next_stash;
  input wire [DEM_STASH_BITS-1:0] upd_res_next_stash_index;
  // walk end and start
  input wire [DEM_MOVES_BITS-1:0] upd_end_moves;
  input wire upd_role_start;
  input wire upd_role_resume;
  // learn entry release
  input wire upd_write_start;
  input wire [DEM_KIND_BITS-1:0] top_kind_s;
  input wire upd_probe_release;
  // outputs of the unit
  output reg upd_cpl_valid;
  output reg upd_cpl_rehash;
  output reg [DEM_STATUS_BITS-1:0] upd_cpl_status;
  output reg [DEM_SEQ_BITS-1:0] upd_cpl_seq;
  output reg [DEM_WAY_BITS-1:0] upd_cpl_way;
  output reg [DEM_BUCKET_BITS-1:0] upd_cpl_bucket;
  output reg [DEM_SLOT_BITS-1:0] upd_cpl_slot;
  output reg upd_cpl_stash;
  output reg [DEM_STASH_BITS-1:0] upd_cpl_stash_index;
  output reg [DEM_ACTION_BITS-1:0] upd_cpl_action;
  output reg [DEM_MOVES_BITS-1:0] upd_cpl_moves;
  output reg [DEM_SEQ_BITS-1:0] upd_cpl_walk_seq;
  output reg upd_lrn_done;
  output wire upd_lrn_release;
  output reg upd_move_done;
  output reg [DEM_MOVE_BITS-1:0] upd_move_result;
  output reg upd_mig_start;
  output reg upd_mig_resume;
  output reg [DEM_SEQ_BITS-1:0] upd_seq;

  reg [DEM_STATUS_BITS-1:0] upd_res_status;
  reg [DEM_WAY_BITS-1:0] upd_res_way;
  reg [DEM_BUCKET_BITS-1:0] upd_res_bucket;
  reg [DEM_SLOT_BITS-1:0] upd_res_slot;
  reg upd_res_stash;
  reg [DEM_STASH_BITS-1:0] upd_res_stash_index;
  reg upd_release_write;
  wire upd_fin_cpl;
  wire upd_walk_take;
  reg [DEM_SEQ_BITS-1:0] upd_walk_seq;

  // Result of the WRITE, reported once it has passed _d. It is taken in every
  // decide cycle, so that its load does not wait for the decision.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_res_status <= DEM_ST_OK;
      upd_res_way <= {DEM_WAY_BITS{1'b0}};
      upd_res_bucket <= {DEM_BUCKET_BITS{1'b0}};
      upd_res_slot <= {DEM_SLOT_BITS{1'b0}};
      upd_res_stash <= 1'b0;
      upd_res_stash_index <= {DEM_STASH_BITS{1'b0}};
    end else if (upd_res_load) begin
      upd_res_status <= upd_res_next_status;
      upd_res_way <= upd_res_next_way;
      upd_res_bucket <= upd_res_next_bucket;
      upd_res_slot <= upd_res_next_slot;
      upd_res_stash <= upd_res_next_stash;
      upd_res_stash_index <= upd_res_next_stash_index;
    end
  end

  // Completion fields, shared by commands and learn inserts. The start or
  // resume of a walk takes a number of its own, in the cycle the REHASH is
  // found to start or resume it, and the completion that ends or pauses that
  // part of the walk reports it.
  assign upd_fin_cpl   = upd_fin && (upd_fin_end || !upd_op_move);
  assign upd_walk_take = upd_role_start || upd_role_resume;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_cpl_valid <= 1'b0;
      upd_lrn_done <= 1'b0;
      upd_move_done <= 1'b0;
      upd_cpl_rehash <= 1'b0;
      upd_cpl_status <= DEM_ST_OK;
      upd_cpl_seq <= {DEM_SEQ_BITS{1'b0}};
      upd_cpl_way <= {DEM_WAY_BITS{1'b0}};
      upd_cpl_bucket <= {DEM_BUCKET_BITS{1'b0}};
      upd_cpl_slot <= {DEM_SLOT_BITS{1'b0}};
      upd_cpl_stash <= 1'b0;
      upd_cpl_stash_index <= {DEM_STASH_BITS{1'b0}};
      upd_cpl_action <= {DEM_ACTION_BITS{1'b0}};
      upd_cpl_moves <= {DEM_MOVES_BITS{1'b0}};
      upd_cpl_walk_seq <= {DEM_SEQ_BITS{1'b0}};
      upd_move_result <= DEM_MOVE_EMPTY;
      upd_seq <= {DEM_SEQ_BITS{1'b0}};
      upd_walk_seq <= {DEM_SEQ_BITS{1'b0}};
    end else begin
      upd_cpl_valid <= upd_fin && (upd_fin_end || (!upd_op_learn && !upd_op_move));
      upd_lrn_done  <= upd_fin && !upd_fin_end && upd_op_learn;
      upd_move_done <= upd_fin && !upd_fin_end && upd_op_move;

      if (upd_fin_cpl) begin
        upd_cpl_rehash <= upd_fin_end;
        upd_cpl_status <= upd_fin_write ? upd_res_status : upd_fin_status;
        upd_cpl_seq <= upd_fin_commit ? upd_seq + 1'b1 : {DEM_SEQ_BITS{1'b0}};
        if (upd_fin_loc_s) begin
          upd_cpl_way <= key_way_s;
          upd_cpl_bucket <= key_bucket_s;
          upd_cpl_slot <= key_slot_s;
          upd_cpl_stash <= key_stash_s;
          upd_cpl_stash_index <= key_stash_index_s;
        end else if (upd_fin_write) begin
          upd_cpl_way <= upd_res_way;
          upd_cpl_bucket <= upd_res_bucket;
          upd_cpl_slot <= upd_res_slot;
          upd_cpl_stash <= upd_res_stash;
          upd_cpl_stash_index <= upd_res_stash_index;
        end else begin
          upd_cpl_way <= {DEM_WAY_BITS{1'b0}};
          upd_cpl_bucket <= {DEM_BUCKET_BITS{1'b0}};
          upd_cpl_slot <= {DEM_SLOT_BITS{1'b0}};
          upd_cpl_stash <= 1'b0;
          upd_cpl_stash_index <= {DEM_STASH_BITS{1'b0}};
        end
        upd_cpl_action <= upd_fin_action ? key_action_s : {DEM_ACTION_BITS{1'b0}};
        upd_cpl_moves <= upd_fin_end ? upd_end_moves : {DEM_MOVES_BITS{1'b0}};
        upd_cpl_walk_seq <= upd_fin_end ? upd_walk_seq : {DEM_SEQ_BITS{1'b0}};
      end

      if (upd_fin && !upd_fin_end && upd_op_move) begin
        upd_move_result <= upd_fin_move_result;
      end

      if ((upd_fin && upd_fin_commit) || upd_walk_take) begin
        upd_seq <= upd_seq + 1'b1;
      end
      if (upd_walk_take) begin
        upd_walk_seq <= upd_seq + 1'b1;
      end
    end
  end

  // Walk start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_mig_start  <= 1'b0;
      upd_mig_resume <= 1'b0;
    end else begin
      upd_mig_start  <= upd_role_start || upd_role_resume;
      upd_mig_resume <= upd_role_resume;
    end
  end

  // The learn unit frees its entry when the insert's WRITE reaches _s. Only
  // one engine slot is in flight, so the next WRITE at _s is this one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_release_write <= 1'b0;
    end else if (upd_write_start && upd_op_learn) begin
      upd_release_write <= 1'b1;
    end else if (top_kind_s == DEM_KIND_WRITE) begin
      upd_release_write <= 1'b0;
    end
  end

  assign upd_lrn_release = ((top_kind_s == DEM_KIND_WRITE) && upd_release_write) ||
      upd_probe_release;

endmodule
