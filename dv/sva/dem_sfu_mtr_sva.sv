// Checks for the meter pipeline
module dem_sfu_mtr_sva (
    clk,
    rst_n,
    mtr_init_en,
    mtr_init_index,
    mtr_op_a,
    mtr_index_a,
    mtr_length_a,
    mtr_color_a,
    mtr_now_a,
    mtr_fill_a,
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
    mtr_elapsed_q,
    mtr_select_q,
    mtr_select_c_l,
    mtr_select_p_l,
    mtr_cfg_l,
    mtr_tc_l,
    mtr_tp_l,
    mtr_enabled_l,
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
    mtr_st_wr_addr,
    mtr_st_wdata,
    mtr_metered_w,
    mtr_color_w,
    mtr_cfg_w,
    mtr_tc_w,
    mtr_tp_w
);
  `include "dem_sfu_defs.vh"

  // Loop word of the unit: Tc, Tp and the enabled flag from bit 0 up
  localparam integer LOOP_TC_LSB = 0;
  localparam integer LOOP_TP_LSB = LOOP_TC_LSB + SFU_TOKEN_BITS;
  localparam integer LOOP_ENABLED_BIT = LOOP_TP_LSB + SFU_TOKEN_BITS;
  localparam integer LOOP_BITS = LOOP_ENABLED_BIT + 1;
  localparam integer SELECT_BITS = SFU_FWD_DEPTH + 1;

  input logic clk;
  input logic rst_n;
  input logic mtr_init_en;
  input logic [SFU_MTR_INDEX_BITS-1:0] mtr_init_index;
  input logic [SFU_MTR_OP_BITS-1:0] mtr_op_a;
  input logic [SFU_MTR_INDEX_BITS-1:0] mtr_index_a;
  input logic [SFU_LEN_BITS-1:0] mtr_length_a;
  input logic [SFU_COLOR_BITS-1:0] mtr_color_a;
  input logic [SFU_TS_BITS-1:0] mtr_now_a;
  input logic mtr_fill_a;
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
  input logic [SFU_TS_BITS-1:0] mtr_elapsed_q;
  input logic [SFU_FWD_DEPTH-1:0] mtr_select_q;
  input logic [SELECT_BITS-1:0] mtr_select_c_l;
  input logic [SELECT_BITS-1:0] mtr_select_p_l;
  input logic [SFU_CFG_BITS-1:0] mtr_cfg_l;
  input logic [SFU_TOKEN_BITS-1:0] mtr_tc_l;
  input logic [SFU_TOKEN_BITS-1:0] mtr_tp_l;
  input logic mtr_enabled_l;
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
  input logic [SFU_MTR_INDEX_BITS-1:0] mtr_st_wr_addr;
  input logic [SFU_ST_BITS-1:0] mtr_st_wdata;
  input logic mtr_metered_w;
  input logic [SFU_COLOR_BITS-1:0] mtr_color_w;
  input logic [SFU_CFG_BITS-1:0] mtr_cfg_w;
  input logic [SFU_TOKEN_BITS-1:0] mtr_tc_w;
  input logic [SFU_TOKEN_BITS-1:0] mtr_tp_w;

  // Meter arithmetic in wide integers, so that no sum or product wraps
  typedef logic [127:0] wide_t;

  // Effect of one slot on its meter, as the specification gives it
  typedef struct packed {
    logic [SFU_CFG_BITS-1:0] cfg;
    logic [SFU_TOKEN_BITS-1:0] tc;
    logic [SFU_TOKEN_BITS-1:0] tp;
    logic enabled;
    logic metered;
    logic [SFU_COLOR_BITS-1:0] color;
  } step_t;

  function automatic step_t meter_step(
      input logic [SFU_MTR_OP_BITS-1:0] op, input logic [SFU_CFG_BITS-1:0] cfg,
      input logic [SFU_CFG_BITS-1:0] new_cfg, input logic fill, input logic [SFU_TOKEN_BITS-1:0] tc,
      input logic [SFU_TOKEN_BITS-1:0] tp, input logic enabled,
      input logic [SFU_TS_BITS-1:0] elapsed, input logic [SFU_LEN_BITS-1:0] length,
      input logic [SFU_COLOR_BITS-1:0] color);
    step_t step;
    wide_t cir;
    wide_t pir;
    wide_t cbs;
    wide_t pbs;
    wide_t need;
    wide_t tc1;
    wide_t tp1;
    logic  enable;
    logic  aware;
    logic  red;
    logic  yellow;

    // SET refills at its own rates and clamps to its own bursts
    step = '0;
    step.cfg = (op == SFU_MTR_OP_SET) ? new_cfg : cfg;
    cir = wide_t'(step.cfg[SFU_CFG_CIR_LSB+:SFU_RATE_BITS]);
    pir = wide_t'(step.cfg[SFU_CFG_PIR_LSB+:SFU_RATE_BITS]);
    cbs = wide_t'(step.cfg[SFU_CFG_CBS_LSB+:SFU_BURST_BITS]) << SFU_FRAC_BITS;
    pbs = wide_t'(step.cfg[SFU_CFG_PBS_LSB+:SFU_BURST_BITS]) << SFU_FRAC_BITS;
    enable = step.cfg[SFU_CFG_ENABLE_BIT];
    aware = step.cfg[SFU_CFG_AWARE_BIT];

    // Refill
    tc1 = wide_t'(tc) + cir * wide_t'(elapsed);
    tp1 = wide_t'(tp) + pir * wide_t'(elapsed);
    if (tc1 > cbs) tc1 = cbs;
    if (tp1 > pbs) tp1 = pbs;
    step.enabled = enabled;

    case (op)
      SFU_MTR_OP_PACKET: begin
        if (enable) begin
          need = wide_t'(length) << SFU_FRAC_BITS;
          red = (tp1 < need) || (aware && ((color == 2'd2) || (color == 2'd3)));
          yellow = !red && ((tc1 < need) || (aware && (color == 2'd1)));
          step.metered = 1'b1;
          if (red) begin
            step.color = SFU_RED;
          end else if (yellow) begin
            step.color = SFU_YELLOW;
            tp1 = tp1 - need;
          end else begin
            step.color = SFU_GREEN;
            tc1 = tc1 - need;
            tp1 = tp1 - need;
          end
        end
      end
      SFU_MTR_OP_SET: begin
        if (fill || (enable && !enabled)) begin
          tc1 = cbs;
          tp1 = pbs;
        end
        step.enabled = enable;
      end
      default: ;
    endcase
    step.tc = tc1[SFU_TOKEN_BITS-1:0];
    step.tp = tp1[SFU_TOKEN_BITS-1:0];
    return step;
  endfunction

  function automatic logic [SFU_TOKEN_BITS-1:0] burst_tokens(
      input logic [SFU_BURST_BITS-1:0] burst);
    burst_tokens = SFU_TOKEN_BITS'(burst) << SFU_FRAC_BITS;
  endfunction

  // Meter model, zeroed by the init sweep and stepped in slot order as the
  // slots enter the unit. Each slot carries its meter's state before and
  // after its own step down to _w.
  logic [SFU_CFG_BITS-1:0] model_cfg[SFU_MTR_ENTRIES];
  logic [SFU_TOKEN_BITS-1:0] model_tc[SFU_MTR_ENTRIES];
  logic [SFU_TOKEN_BITS-1:0] model_tp[SFU_MTR_ENTRIES];
  logic model_enabled[SFU_MTR_ENTRIES];
  logic [SFU_TS_BITS-1:0] model_ts[SFU_MTR_ENTRIES];
  logic model_zeroed[SFU_MTR_ENTRIES];

  logic touch_a;
  logic [SFU_TS_BITS-1:0] elapsed_a;
  logic [LOOP_BITS-1:0] before_a;
  step_t step_a;

  assign touch_a = (mtr_op_a != SFU_MTR_OP_NONE);
  assign elapsed_a = mtr_now_a - model_ts[mtr_index_a];
  assign before_a = {model_enabled[mtr_index_a], model_tp[mtr_index_a], model_tc[mtr_index_a]};
  assign step_a = meter_step(
      mtr_op_a,
      model_cfg[mtr_index_a],
      mtr_cfg_a,
      mtr_fill_a,
      model_tc[mtr_index_a],
      model_tp[mtr_index_a],
      model_enabled[mtr_index_a],
      elapsed_a,
      mtr_length_a,
      mtr_color_a
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < SFU_MTR_ENTRIES; index++) begin
        model_zeroed[index] <= 1'b0;
      end
    end else begin
      if (mtr_init_en) begin
        model_zeroed[mtr_init_index] <= 1'b1;
        model_cfg[mtr_init_index] <= '0;
        model_tc[mtr_init_index] <= '0;
        model_tp[mtr_init_index] <= '0;
        model_enabled[mtr_init_index] <= 1'b0;
        model_ts[mtr_init_index] <= '0;
      end
      if (touch_a) begin
        model_cfg[mtr_index_a] <= step_a.cfg;
        model_tc[mtr_index_a] <= step_a.tc;
        model_tp[mtr_index_a] <= step_a.tp;
        model_enabled[mtr_index_a] <= step_a.enabled;
        model_ts[mtr_index_a] <= mtr_now_a;
      end
    end
  end

  // Slot copy, indexed by stage
  logic [SFU_MTR_OP_BITS-1:0] slot_op[SFU_STAGE_R:SFU_STAGE_W];
  logic [SFU_STAGE_W:SFU_STAGE_R] slot_known;
  logic [SFU_MTR_INDEX_BITS-1:0] slot_index[SFU_STAGE_R:SFU_STAGE_W];
  logic [SFU_TS_BITS-1:0] slot_now[SFU_STAGE_R:SFU_STAGE_W];
  logic [SFU_COLOR_BITS-1:0] slot_color[SFU_STAGE_R:SFU_STAGE_W];
  logic [SFU_LEN_BITS-1:0] slot_length[SFU_STAGE_R:SFU_STAGE_L];
  logic [SFU_TS_BITS-1:0] unit_elapsed[SFU_STAGE_M1:SFU_STAGE_L];
  logic [SFU_TS_BITS-1:0] slot_elapsed[SFU_STAGE_R:SFU_STAGE_W];
  logic [LOOP_BITS-1:0] slot_before[SFU_STAGE_R:SFU_STAGE_W];
  step_t slot_step[SFU_STAGE_R:SFU_STAGE_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = SFU_STAGE_R; stage <= SFU_STAGE_W; stage++) begin
        slot_op[stage] <= SFU_MTR_OP_NONE;
      end
      slot_known <= '0;
    end else begin
      slot_op[SFU_STAGE_R] <= mtr_op_a;
      slot_known <= {slot_known[SFU_STAGE_W-1:SFU_STAGE_R], touch_a && model_zeroed[mtr_index_a]};
      for (int stage = SFU_STAGE_R + 1; stage <= SFU_STAGE_W; stage++) begin
        slot_op[stage] <= slot_op[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    slot_index[SFU_STAGE_R] <= mtr_index_a;
    slot_now[SFU_STAGE_R] <= mtr_now_a;
    slot_color[SFU_STAGE_R] <= mtr_color_a;
    slot_length[SFU_STAGE_R] <= mtr_length_a;
    unit_elapsed[SFU_STAGE_M1] <= mtr_elapsed_q;
    slot_elapsed[SFU_STAGE_R] <= elapsed_a;
    slot_before[SFU_STAGE_R] <= before_a;
    slot_step[SFU_STAGE_R] <= step_a;
    for (int stage = SFU_STAGE_R + 1; stage <= SFU_STAGE_W; stage++) begin
      slot_index[stage] <= slot_index[stage-1];
      slot_now[stage] <= slot_now[stage-1];
      slot_color[stage] <= slot_color[stage-1];
      slot_elapsed[stage] <= slot_elapsed[stage-1];
      slot_before[stage] <= slot_before[stage-1];
      slot_step[stage] <= slot_step[stage-1];
    end
    for (int stage = SFU_STAGE_R + 1; stage <= SFU_STAGE_L; stage++) begin
      slot_length[stage] <= slot_length[stage-1];
    end
    for (int stage = SFU_STAGE_M1 + 1; stage <= SFU_STAGE_L; stage++) begin
      unit_elapsed[stage] <= unit_elapsed[stage-1];
    end
  end

  // Slots by stage
  logic known_q;
  logic known_l;
  logic known_w;
  logic touch_l;
  logic touch_w;
  logic [SFU_MTR_OP_BITS-1:0] op_l;
  step_t step_l;
  step_t step_w;
  logic [LOOP_BITS-1:0] state_l;
  logic [LOOP_BITS-1:0] expected_next_l;
  logic [SFU_ST_BITS-1:0] expected_wdata_w;
  logic pipe_busy;
  logic [7*SFU_MTR_OP_BITS+7:0] control;

  assign known_q = slot_known[SFU_STAGE_Q];
  assign known_l = slot_known[SFU_STAGE_L];
  assign known_w = slot_known[SFU_STAGE_W];
  assign touch_l = (slot_op[SFU_STAGE_L] != SFU_MTR_OP_NONE);
  assign touch_w = (slot_op[SFU_STAGE_W] != SFU_MTR_OP_NONE);
  assign op_l = slot_op[SFU_STAGE_L];
  assign step_l = slot_step[SFU_STAGE_L];
  assign step_w = slot_step[SFU_STAGE_W];
  assign state_l = {mtr_enabled_l, mtr_tp_l, mtr_tc_l};
  assign expected_next_l = {step_l.enabled, step_l.tp, step_l.tc};

  always_comb begin
    expected_wdata_w = '0;
    expected_wdata_w[SFU_ST_TS_LSB+:SFU_TS_BITS] = slot_now[SFU_STAGE_W];
    expected_wdata_w[SFU_ST_TC_LSB+:SFU_TOKEN_BITS] = step_w.tc;
    expected_wdata_w[SFU_ST_TP_LSB+:SFU_TOKEN_BITS] = step_w.tp;
    expected_wdata_w[SFU_ST_ENABLED_BIT] = step_w.enabled;
  end

  assign pipe_busy = (mtr_op_r != SFU_MTR_OP_NONE) || (mtr_op_q != SFU_MTR_OP_NONE) ||
      (mtr_op_m1 != SFU_MTR_OP_NONE) || (mtr_op_m2 != SFU_MTR_OP_NONE) ||
      (mtr_op_m3 != SFU_MTR_OP_NONE) || (mtr_op_l != SFU_MTR_OP_NONE) ||
      (mtr_op_w != SFU_MTR_OP_NONE);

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

  // Slot order
  a_op_l :
  assert property (@(posedge clk) disable iff (!rst_n) mtr_op_l == op_l)
  else $error("meter op at _l is %0d, slot op %0d", $sampled(mtr_op_l), $sampled(op_l));

  a_index_l :
  assert property (@(posedge clk) disable iff (!rst_n)
      touch_l |-> mtr_index_l == slot_index[SFU_STAGE_L])
  else $error("meter index at _l is not that of the slot");

  // Forwarding
  a_elapsed :
  assert property (@(posedge clk) disable iff (!rst_n)
      known_q |-> (mtr_elapsed_q == slot_elapsed[SFU_STAGE_Q]))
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
            slot_elapsed[SFU_STAGE_Q]
        )
    );

  a_state_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      known_l |-> (state_l == slot_before[SFU_STAGE_L]))
  else
    $error(
        "meter %0d: state %h at _l, the model holds %h",
        $sampled(
            mtr_index_l
        ),
        $sampled(
            state_l
        ),
        $sampled(
            slot_before[SFU_STAGE_L]
        )
    );

  // Configuration order
  a_cfg_order :
  assert property (@(posedge clk) disable iff (!rst_n) known_l |-> (mtr_cfg_l == step_l.cfg))
  else $error("meter %0d: slot at _l uses a stale configuration", $sampled(mtr_index_l));

  // Loop arithmetic: refill, RFC 2698 debit, and the MTR_SET fill and enable
  // rule, against the model's wide integers
  a_refill :
  assert property (@(posedge clk) disable iff (!rst_n)
      known_l && ((op_l == SFU_MTR_OP_REFRESH) || (op_l == SFU_MTR_OP_READ) ||
      ((op_l == SFU_MTR_OP_PACKET) && !step_l.metered)) |-> (mtr_loop_next_l == expected_next_l))
  else
    $error(
        "meter %0d op %0d: refill %h, expected %h",
        $sampled(
            mtr_index_l
        ),
        $sampled(
            op_l
        ),
        $sampled(
            mtr_loop_next_l
        ),
        $sampled(
            expected_next_l
        )
    );

  a_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      known_l && (op_l == SFU_MTR_OP_PACKET) && step_l.metered |->
      (mtr_loop_next_l == expected_next_l))
  else
    $error(
        "meter %0d: packet leaves %h, expected %h",
        $sampled(
            mtr_index_l
        ),
        $sampled(
            mtr_loop_next_l
        ),
        $sampled(
            expected_next_l
        )
    );

  a_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      known_l && (op_l == SFU_MTR_OP_SET) |-> (mtr_loop_next_l == expected_next_l))
  else
    $error(
        "meter %0d: SET leaves %h, expected %h",
        $sampled(
            mtr_index_l
        ),
        $sampled(
            mtr_loop_next_l
        ),
        $sampled(
            expected_next_l
        )
    );

  // Token bounds. No slot may leave a bucket above its burst, not even an
  // MTR_SET that lowers the burst, which clamps.
  a_tc_bound :
  assert property (@(posedge clk) disable iff (!rst_n) touch_l |->
      (mtr_loop_next_l[LOOP_TC_LSB+:SFU_TOKEN_BITS] <=
       burst_tokens(
      mtr_cfg_l[SFU_CFG_CBS_LSB+:SFU_BURST_BITS]
  )))
  else $error("meter %0d: Tc above CBS", $sampled(mtr_index_l));

  a_tp_bound :
  assert property (@(posedge clk) disable iff (!rst_n) touch_l |->
      (mtr_loop_next_l[LOOP_TP_LSB+:SFU_TOKEN_BITS] <=
       burst_tokens(
      mtr_cfg_l[SFU_CFG_PBS_LSB+:SFU_BURST_BITS]
  )))
  else $error("meter %0d: Tp above PBS", $sampled(mtr_index_l));

  // No bucket goes below zero: it leaves the loop at its refill clamped to
  // the burst, or that less the length for a packet, in unwrapped sums, or
  // full after MTR_SET. Refills use the unit's own state, configuration and
  // elapsed time at _l.
  wide_t cbs_l;
  wide_t pbs_l;
  wide_t need_l;
  wide_t refill_c_l;
  wide_t refill_p_l;
  wide_t tc_next_l;
  wide_t tp_next_l;
  logic  packet_l;
  logic  set_l;

  always_comb begin
    cbs_l = wide_t'(mtr_cfg_l[SFU_CFG_CBS_LSB+:SFU_BURST_BITS]) << SFU_FRAC_BITS;
    pbs_l = wide_t'(mtr_cfg_l[SFU_CFG_PBS_LSB+:SFU_BURST_BITS]) << SFU_FRAC_BITS;
    need_l = wide_t'(slot_length[SFU_STAGE_L]) << SFU_FRAC_BITS;
    refill_c_l = wide_t'(mtr_tc_l) +
        wide_t'(mtr_cfg_l[SFU_CFG_CIR_LSB+:SFU_RATE_BITS]) * wide_t'(unit_elapsed[SFU_STAGE_L]);
    refill_p_l = wide_t'(mtr_tp_l) +
        wide_t'(mtr_cfg_l[SFU_CFG_PIR_LSB+:SFU_RATE_BITS]) * wide_t'(unit_elapsed[SFU_STAGE_L]);
    if (refill_c_l > cbs_l) refill_c_l = cbs_l;
    if (refill_p_l > pbs_l) refill_p_l = pbs_l;
    tc_next_l = wide_t'(mtr_loop_next_l[LOOP_TC_LSB+:SFU_TOKEN_BITS]);
    tp_next_l = wide_t'(mtr_loop_next_l[LOOP_TP_LSB+:SFU_TOKEN_BITS]);
  end

  assign packet_l = (op_l == SFU_MTR_OP_PACKET);
  assign set_l = (op_l == SFU_MTR_OP_SET);

  a_tc_floor :
  assert property (@(posedge clk) disable iff (!rst_n) touch_l |->
      (tc_next_l == refill_c_l) || (packet_l && (tc_next_l + need_l == refill_c_l)) ||
      (set_l && (tc_next_l == cbs_l)))
  else
    $error(
        "meter %0d: Tc leaves the loop at %h, refill %h, need %h",
        $sampled(
            mtr_index_l
        ),
        $sampled(
            tc_next_l
        ),
        $sampled(
            refill_c_l
        ),
        $sampled(
            need_l
        )
    );

  a_tp_floor :
  assert property (@(posedge clk) disable iff (!rst_n) touch_l |->
      (tp_next_l == refill_p_l) || (packet_l && (tp_next_l + need_l == refill_p_l)) ||
      (set_l && (tp_next_l == pbs_l)))
  else
    $error(
        "meter %0d: Tp leaves the loop at %h, refill %h, need %h",
        $sampled(
            mtr_index_l
        ),
        $sampled(
            tp_next_l
        ),
        $sampled(
            refill_p_l
        ),
        $sampled(
            need_l
        )
    );

  // Results at _w
  a_metered :
  assert property (@(posedge clk) disable iff (!rst_n) known_w |-> mtr_metered_w == step_w.metered)
  else
    $error(
        "meter %0d: metered %b, expected %b",
        $sampled(
            slot_index[SFU_STAGE_W]
        ),
        $sampled(
            mtr_metered_w
        ),
        $sampled(
            step_w.metered
        )
    );

  a_metered_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !touch_w |-> !mtr_metered_w)
  else $error("meter result marked metered without a slot");

  a_color :
  assert property (@(posedge clk) disable iff (!rst_n)
      known_w && step_w.metered |-> (mtr_color_w == step_w.color))
  else
    $error(
        "meter %0d: color %0d, expected %0d",
        $sampled(
            slot_index[SFU_STAGE_W]
        ),
        $sampled(
            mtr_color_w
        ),
        $sampled(
            step_w.color
        )
    );

  a_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      known_w |-> (mtr_cfg_w == step_w.cfg) && (mtr_tc_w == step_w.tc) && (mtr_tp_w == step_w.tp))
  else
    $error("meter %0d: configuration or buckets at _w differ", $sampled(slot_index[SFU_STAGE_W]));

  // State memory write
  a_write_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      known_w && !mtr_init_en |-> mtr_st_wr_en && (mtr_st_wr_addr == slot_index[SFU_STAGE_W]) &&
      (mtr_st_wdata == expected_wdata_w))
  else $error("meter %0d not written back with its state", $sampled(slot_index[SFU_STAGE_W]));

  a_write_cause :
  assert property (@(posedge clk) disable iff (!rst_n) mtr_st_wr_en |-> mtr_init_en || touch_w)
  else $error("meter state memory written without a slot or the init sweep");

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
  assert property (@(posedge clk) disable iff (!rst_n) (mtr_op_q != SFU_MTR_OP_NONE) |->
      !$isunknown(
      {mtr_select_q, mtr_index_q}
  ))
  else $error("meter forwarding select unknown");

  // The history select is one-hot for a slot, in the same copy per bucket
  a_select_single :
  assert property (@(posedge clk) disable iff (!rst_n) touch_l ? $onehot(
      mtr_select_c_l
  ) : (mtr_select_c_l == '0))
  else $error("meter history select %b", $sampled(mtr_select_c_l));

  a_select_copies :
  assert property (@(posedge clk) disable iff (!rst_n) mtr_select_p_l == mtr_select_c_l)
  else
    $error(
        "meter history select copies differ: %b %b",
        $sampled(
            mtr_select_c_l
        ),
        $sampled(
            mtr_select_p_l
        )
    );

  // Coverage
  for (genvar distance = 1; distance <= SFU_FWD_DEPTH; distance++) begin : g_distance
    c_forward :
    cover property (@(posedge clk) disable iff (!rst_n)
        (mtr_op_q != SFU_MTR_OP_NONE) && mtr_select_q[distance-1]);
  end

  for (genvar kind = 0; kind < 3; kind++) begin : g_color
    c_color :
    cover property (@(posedge clk) disable iff (!rst_n)
        known_w && step_w.metered && (step_w.color == kind));
  end

  c_aware_precolor_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      known_l && step_l.metered && step_l.cfg[SFU_CFG_AWARE_BIT] &&
      (slot_color[SFU_STAGE_L] == 2'd3) && (step_l.color == SFU_RED));

  c_refill_clamped_c :
  cover property (@(posedge clk) disable iff (!rst_n) (mtr_op_m3 != SFU_MTR_OP_NONE) &&
      mtr_large_c_m3);

  c_refill_clamped_p :
  cover property (@(posedge clk) disable iff (!rst_n) (mtr_op_m3 != SFU_MTR_OP_NONE) &&
      mtr_large_p_m3);

  c_set_full :
  cover property (@(posedge clk) disable iff (!rst_n) mtr_fill_all_l);

  c_set_refill :
  cover property (@(posedge clk) disable iff (!rst_n)
      known_l && (op_l == SFU_MTR_OP_SET) && !mtr_fill_all_l && (expected_next_l != '0));

  c_capped_both :
  cover property (@(posedge clk) disable iff (!rst_n) touch_l && mtr_capped_c_l && mtr_capped_p_l);

endmodule

bind dem_sfu_mtr dem_sfu_mtr_sva u_dem_sfu_mtr_sva (
    .clk(clk),
    .rst_n(rst_n),
    .mtr_init_en(mtr_init_en),
    .mtr_init_index(mtr_init_index),
    .mtr_op_a(mtr_op_a),
    .mtr_index_a(mtr_index_a),
    .mtr_length_a(mtr_length_a),
    .mtr_color_a(mtr_color_a),
    .mtr_now_a(mtr_now_a),
    .mtr_fill_a(mtr_fill_a),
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
    .mtr_elapsed_q(mtr_elapsed_q),
    .mtr_select_q(mtr_select_q),
    .mtr_select_c_l(mtr_select_c_l),
    .mtr_select_p_l(mtr_select_p_l),
    .mtr_cfg_l(mtr_cfg_l),
    .mtr_tc_l(mtr_tc_l),
    .mtr_tp_l(mtr_tp_l),
    .mtr_enabled_l(mtr_enabled_l),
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
    .mtr_st_wr_addr(mtr_st_wr_addr),
    .mtr_st_wdata(mtr_st_wdata),
    .mtr_metered_w(mtr_metered_w),
    .mtr_color_w(mtr_color_w),
    .mtr_cfg_w(mtr_cfg_w),
    .mtr_tc_w(mtr_tc_w),
    .mtr_tp_w(mtr_tp_w)
);
