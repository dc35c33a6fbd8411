// Checks for the meter pipeline
module dem_sfu_mtr_sva (
    clk,
    rst_n,
    mtr_init_en,
    mtr_init_index,
    mtr_op_a,
    mtr_cfg_a,
    mtr_op_r,
    mtr_op_q,
    mtr_op_m1,
    mtr_op_m2,
    mtr_op_m3,
    mtr_op_l,
    mtr_op_w,
    mtr_index_q,
    mtr_index_l,
    mtr_now_q,
    mtr_elapsed_q,
    mtr_select_q,
    mtr_select_l,
    mtr_cfg_l,
    mtr_state_l,
    mtr_loop_next_l,
    mtr_large_c_m3,
    mtr_large_p_m3,
    mtr_fill_all_l,
    mtr_capped_c_l,
    mtr_capped_p_l,
    mtr_cfg_en,
    mtr_cfg_we,
    mtr_st_rd_en,
    mtr_st_wr_en,
    mtr_metered_w,
    mtr_color_w
);
  `include "dem_sfu_defs.vh"

  // Loop word of the unit: Tc, Tp and the enabled flag from bit 0 up
  localparam integer LOOP_TC_LSB = 0;
  localparam integer LOOP_TP_LSB = LOOP_TC_LSB + SFU_TOKEN_BITS;
  localparam integer LOOP_ENABLED_BIT = LOOP_TP_LSB + SFU_TOKEN_BITS;
  localparam integer LOOP_BITS = LOOP_ENABLED_BIT + 1;
  localparam integer SET_PIPE = SFU_STAGE_L - SFU_STAGE_A;

  input logic clk;
  input logic rst_n;
  input logic mtr_init_en;
  input logic [SFU_MTR_INDEX_BITS-1:0] mtr_init_index;
  input logic [SFU_MTR_OP_BITS-1:0] mtr_op_a;
  input logic [SFU_CFG_BITS-1:0] mtr_cfg_a;
  input logic [SFU_MTR_OP_BITS-1:0] mtr_op_r;
  input logic [SFU_MTR_OP_BITS-1:0] mtr_op_q;
  input logic [SFU_MTR_OP_BITS-1:0] mtr_op_m1;
  input logic [SFU_MTR_OP_BITS-1:0] mtr_op_m2;
  input logic [SFU_MTR_OP_BITS-1:0] mtr_op_m3;
  input logic [SFU_MTR_OP_BITS-1:0] mtr_op_l;
  input logic [SFU_MTR_OP_BITS-1:0] mtr_op_w;
  input logic [SFU_MTR_INDEX_BITS-1:0] mtr_index_q;
  input logic [SFU_MTR_INDEX_BITS-1:0] mtr_index_l;
  input logic [SFU_TS_BITS-1:0] mtr_now_q;
  input logic [SFU_TS_BITS-1:0] mtr_elapsed_q;
  input logic [SFU_FWD_DEPTH-1:0] mtr_select_q;
  input logic [SFU_FWD_DEPTH-1:0] mtr_select_l;
  input logic [SFU_CFG_BITS-1:0] mtr_cfg_l;
  input logic [LOOP_BITS-1:0] mtr_state_l;
  input logic [LOOP_BITS-1:0] mtr_loop_next_l;
  input logic mtr_large_c_m3;
  input logic mtr_large_p_m3;
  input logic mtr_fill_all_l;
  input logic mtr_capped_c_l;
  input logic mtr_capped_p_l;
  input logic mtr_cfg_en;
  input logic mtr_cfg_we;
  input logic mtr_st_rd_en;
  input logic mtr_st_wr_en;
  input logic mtr_metered_w;
  input logic [SFU_COLOR_BITS-1:0] mtr_color_w;

  function automatic logic [SFU_TOKEN_BITS-1:0] burst_tokens(
      input logic [SFU_BURST_BITS-1:0] burst);
    burst_tokens = SFU_TOKEN_BITS'(burst) << SFU_FRAC_BITS;
  endfunction

  logic touch_q;
  logic pipe_busy;
  logic touch_l;
  logic set_l;
  logic [SFU_CFG_BITS-1:0] set_cfg_pipe[1:SET_PIPE];

  // Shadows of every meter, in slot order
  logic [LOOP_BITS-1:0] shadow_state[SFU_MTR_ENTRIES];
  logic [SFU_TS_BITS-1:0] shadow_ts[SFU_MTR_ENTRIES];
  logic [SFU_CFG_BITS-1:0] shadow_cfg[SFU_MTR_ENTRIES];
  logic [LOOP_BITS-1:0] shadow_state_l;
  logic [SFU_TS_BITS-1:0] shadow_ts_q;
  logic [SFU_TS_BITS-1:0] expected_elapsed_q;
  logic [SFU_CFG_BITS-1:0] expected_cfg_l;

  logic [SFU_TOKEN_BITS-1:0] tc_next_l;
  logic [SFU_TOKEN_BITS-1:0] tp_next_l;
  logic [SFU_TOKEN_BITS-1:0] cbs_l;
  logic [SFU_TOKEN_BITS-1:0] pbs_l;
  logic [7*SFU_MTR_OP_BITS+7:0] control;

  assign touch_q = (mtr_op_q != SFU_MTR_OP_NONE);
  assign pipe_busy = (mtr_op_r != SFU_MTR_OP_NONE) || (mtr_op_q != SFU_MTR_OP_NONE) ||
      (mtr_op_m1 != SFU_MTR_OP_NONE) || (mtr_op_m2 != SFU_MTR_OP_NONE) ||
      (mtr_op_m3 != SFU_MTR_OP_NONE) || (mtr_op_l != SFU_MTR_OP_NONE) ||
      (mtr_op_w != SFU_MTR_OP_NONE);
  assign touch_l = (mtr_op_l != SFU_MTR_OP_NONE);
  assign set_l = (mtr_op_l == SFU_MTR_OP_SET);

  // The configuration each SET brings, carried here to _l on our own
  always_ff @(posedge clk) begin
    set_cfg_pipe[1] <= mtr_cfg_a;
    for (int stage = 2; stage <= SET_PIPE; stage++) begin
      set_cfg_pipe[stage] <= set_cfg_pipe[stage-1];
    end
  end

  // State and configuration shadows change as a slot leaves _l, and the
  // timestamp shadow as it leaves _q, so at those stages each holds the
  // effect of exactly the older slots. The init sweep zeroes all three.
  always_ff @(posedge clk) begin
    if (mtr_init_en) begin
      shadow_state[mtr_init_index] <= '0;
      shadow_ts[mtr_init_index] <= '0;
      shadow_cfg[mtr_init_index] <= '0;
    end
    if (touch_l) begin
      shadow_state[mtr_index_l] <= mtr_loop_next_l;
    end
    if (set_l) begin
      shadow_cfg[mtr_index_l] <= set_cfg_pipe[SET_PIPE];
    end
    if (touch_q) begin
      shadow_ts[mtr_index_q] <= mtr_now_q;
    end
  end

  assign shadow_state_l = shadow_state[mtr_index_l];
  assign shadow_ts_q = shadow_ts[mtr_index_q];
  assign expected_elapsed_q = mtr_now_q - shadow_ts_q;
  assign expected_cfg_l = set_l ? set_cfg_pipe[SET_PIPE] : shadow_cfg[mtr_index_l];

  assign tc_next_l = mtr_loop_next_l[LOOP_TC_LSB+:SFU_TOKEN_BITS];
  assign tp_next_l = mtr_loop_next_l[LOOP_TP_LSB+:SFU_TOKEN_BITS];
  assign cbs_l = burst_tokens(mtr_cfg_l[SFU_CFG_CBS_LSB+:SFU_BURST_BITS]);
  assign pbs_l = burst_tokens(mtr_cfg_l[SFU_CFG_PBS_LSB+:SFU_BURST_BITS]);

  assign control = {
    mtr_op_r,
    mtr_op_q,
    mtr_op_m1,
    mtr_op_m2,
    mtr_op_m3,
    mtr_op_l,
    mtr_op_w,
    mtr_init_en,
    mtr_cfg_en,
    mtr_cfg_we,
    mtr_st_rd_en,
    mtr_st_wr_en,
    mtr_metered_w,
    mtr_color_w
  };

  // Forwarding
  a_state_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n) touch_l |-> (mtr_state_l == shadow_state_l))
  else
    $error(
        "meter %0d: state at _l is not the result of its last older slot", $sampled(mtr_index_l)
    );

  a_elapsed :
  assert property (@(posedge clk) disable iff (!rst_n)
      touch_q |-> (mtr_elapsed_q == expected_elapsed_q))
  else
    $error(
        "meter %0d: elapsed %0d, expected %0d",
        $sampled(
            mtr_index_q
        ),
        $sampled(
            mtr_elapsed_q
        ),
        $sampled(
            expected_elapsed_q
        )
    );

  // Configuration order
  a_cfg_order :
  assert property (@(posedge clk) disable iff (!rst_n) touch_l |-> (mtr_cfg_l == expected_cfg_l))
  else $error("meter %0d: slot at _l uses a stale configuration", $sampled(mtr_index_l));

  // Token bounds. No slot may leave a bucket above its burst, not even an
  // MTR_SET that lowers the burst, which clamps.
  a_tc_bound :
  assert property (@(posedge clk) disable iff (!rst_n) touch_l |-> (tc_next_l <= cbs_l))
  else $error("meter %0d: Tc above CBS", $sampled(mtr_index_l));

  a_tp_bound :
  assert property (@(posedge clk) disable iff (!rst_n) touch_l |-> (tp_next_l <= pbs_l))
  else $error("meter %0d: Tp above PBS", $sampled(mtr_index_l));

  // Init sweep owns both memories, so no slot may be in the unit
  a_init_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      mtr_init_en |-> (mtr_op_a == SFU_MTR_OP_NONE) && !pipe_busy)
  else $error("slot in the meter pipeline during the init sweep");

  // Control known after reset
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(control))
  else $error("meter pipeline control signal unknown");

  a_select_known :
  assert property (@(posedge clk) disable iff (!rst_n) touch_q |-> !$isunknown(
      {mtr_select_q, mtr_index_q}
  ))
  else $error("meter forwarding select unknown");

  a_select_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mtr_select_l))
  else $error("meter forwarding selects several history entries");

  // Coverage
  for (genvar distance = 1; distance <= SFU_FWD_DEPTH; distance++) begin : g_distance
    c_forward :
    cover property (@(posedge clk) disable iff (!rst_n) touch_q && mtr_select_q[distance-1]);
  end

  c_refill_clamped_c :
  cover property (@(posedge clk) disable iff (!rst_n) (mtr_op_m3 != SFU_MTR_OP_NONE) &&
      mtr_large_c_m3);

  c_refill_clamped_p :
  cover property (@(posedge clk) disable iff (!rst_n) (mtr_op_m3 != SFU_MTR_OP_NONE) &&
      mtr_large_p_m3);

  c_set_full :
  cover property (@(posedge clk) disable iff (!rst_n) mtr_fill_all_l);

  c_capped_both :
  cover property (@(posedge clk) disable iff (!rst_n) touch_l && mtr_capped_c_l && mtr_capped_p_l);

endmodule

bind dem_sfu_mtr dem_sfu_mtr_sva u_dem_sfu_mtr_sva (
    .clk(clk),
    .rst_n(rst_n),
    .mtr_init_en(mtr_init_en),
    .mtr_init_index(mtr_init_index),
    .mtr_op_a(mtr_op_a),
    .mtr_cfg_a(mtr_cfg_a),
    .mtr_op_r(mtr_op_r),
    .mtr_op_q(mtr_op_q),
    .mtr_op_m1(mtr_op_m1),
    .mtr_op_m2(mtr_op_m2),
    .mtr_op_m3(mtr_op_m3),
    .mtr_op_l(mtr_op_l),
    .mtr_op_w(mtr_op_w),
    .mtr_index_q(mtr_index_q),
    .mtr_index_l(mtr_index_l),
    .mtr_now_q(mtr_now_q),
    .mtr_elapsed_q(mtr_elapsed_q),
    .mtr_select_q(mtr_select_q),
    .mtr_select_l(mtr_select_l),
    .mtr_cfg_l(mtr_cfg_l),
    .mtr_state_l(mtr_state_l),
    .mtr_loop_next_l(mtr_loop_next_l),
    .mtr_large_c_m3(u_mul_c.mul_large_m3),
    .mtr_large_p_m3(u_mul_p.mul_large_m3),
    .mtr_fill_all_l(mtr_fill_all_l),
    .mtr_capped_c_l(mtr_capped_c_l),
    .mtr_capped_p_l(mtr_capped_p_l),
    .mtr_cfg_en(mtr_cfg_en),
    .mtr_cfg_we(mtr_cfg_we),
    .mtr_st_rd_en(mtr_st_rd_en),
    .mtr_st_wr_en(mtr_st_wr_en),
    .mtr_metered_w(mtr_metered_w),
    .mtr_color_w(mtr_color_w)
);
