// Migration walk over the old way. We request one move step at a time for
// the current bucket and stay on it while steps report a moved entry, so a
// bucket is left only once the update engine finds it empty. A step without
// room pauses the walk at its bucket, and a resume picks up from there with
// the move count kept.
module dem_mig (
    clk,
    rst_n,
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
    mig_bucket
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  input wire clk;
  input wire rst_n;
  // walk start, or resume of a paused walk at its bucket
  input wire upd_mig_start;
  input wire upd_mig_resume;
  // move steps
  output wire mig_move_valid;
  input wire upd_move_ready;
  output wire [DEM_BUCKET_BITS-1:0] mig_move_bucket;
  input wire upd_move_done;
  input wire [DEM_MOVE_BITS-1:0] upd_move_result;
  // walk end: old way empty, or paused for lack of room
  output wire mig_end_valid;
  output wire mig_end_paused;
  output wire [DEM_MOVES_BITS-1:0] mig_end_moves;
  // bucket the walk is at
  output wire [DEM_BUCKET_BITS-1:0] mig_bucket;

  localparam integer WALK_BITS = 2;
  localparam [WALK_BITS-1:0] WALK_IDLE = 2'd0;
  localparam [WALK_BITS-1:0] WALK_REQUEST = 2'd1;
  localparam [WALK_BITS-1:0] WALK_WAIT = 2'd2;

  localparam integer LAST_BUCKET_INDEX = DEM_BUCKETS - 1;
  localparam [DEM_BUCKET_BITS-1:0] LAST_BUCKET = LAST_BUCKET_INDEX[DEM_BUCKET_BITS-1:0];

  reg [WALK_BITS-1:0] mig_walk_state;
  reg [DEM_BUCKET_BITS-1:0] mig_bucket_q;
  reg [DEM_MOVES_BITS-1:0] mig_moves;
  reg mig_end_valid_q;
  reg mig_end_paused_q;

  wire mig_walk_fresh;
  wire mig_step_done;
  wire mig_step_moved;
  wire mig_step_empty;
  wire mig_walk_last;
  wire mig_step_again;
  wire mig_step_end;

  assign mig_walk_fresh = (mig_walk_state == WALK_IDLE) && upd_mig_start && !upd_mig_resume;
  assign mig_step_done  = (mig_walk_state == WALK_WAIT) && upd_move_done;
  assign mig_step_moved = mig_step_done && (upd_move_result == DEM_MOVE_DONE);
  assign mig_step_empty = mig_step_done && (upd_move_result == DEM_MOVE_EMPTY);
  assign mig_walk_last  = (mig_bucket_q == LAST_BUCKET);

  // Any result other than a move or an empty bucket pauses the walk, so an
  // unknown code never drops entries from the old way.
  assign mig_step_again = mig_step_moved || (mig_step_empty && !mig_walk_last);
  assign mig_step_end   = mig_step_done && !mig_step_again;

  // Walk control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mig_walk_state <= WALK_IDLE;
    end else begin
      case (mig_walk_state)
        WALK_IDLE: begin
          if (upd_mig_start) begin
            mig_walk_state <= WALK_REQUEST;
          end
        end
        WALK_REQUEST: begin
          if (upd_move_ready) begin
            mig_walk_state <= WALK_WAIT;
          end
        end
        WALK_WAIT: begin
          if (mig_step_again) begin
            mig_walk_state <= WALK_REQUEST;
          end else if (mig_step_end) begin
            mig_walk_state <= WALK_IDLE;
          end
        end
        default: begin
          mig_walk_state <= WALK_IDLE;
        end
      endcase
    end
  end

  // Bucket and move count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mig_bucket_q <= {DEM_BUCKET_BITS{1'b0}};
      mig_moves <= {DEM_MOVES_BITS{1'b0}};
    end else if (mig_walk_fresh) begin
      mig_bucket_q <= {DEM_BUCKET_BITS{1'b0}};
      mig_moves <= {DEM_MOVES_BITS{1'b0}};
    end else begin
      if (mig_step_empty && !mig_walk_last) begin
        mig_bucket_q <= mig_bucket_q + 1'b1;
      end
      if (mig_step_moved) begin
        mig_moves <= mig_moves + 1'b1;
      end
    end
  end

  // Walk end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mig_end_valid_q  <= 1'b0;
      mig_end_paused_q <= 1'b0;
    end else begin
      mig_end_valid_q <= mig_step_end;
      if (mig_step_end) begin
        mig_end_paused_q <= !mig_step_empty;
      end
    end
  end

  assign mig_move_valid = (mig_walk_state == WALK_REQUEST);
  assign mig_move_bucket = mig_bucket_q;
  assign mig_bucket = mig_bucket_q;
  assign mig_end_valid = mig_end_valid_q;
  assign mig_end_paused = mig_end_paused_q;
  assign mig_end_moves = mig_moves;

endmodule
