// Formal harness of the stateful stage: slot order of the counter and meter
// state, and the token bounds of the meter loop
module dem_sfu_order_formal (
    input logic clk,
    input logic rst_n,
    input logic sfu_in_valid,
    input logic sfu_in_ctr_en,
    input logic [1:0] sfu_in_ctr_index,
    input logic sfu_in_mtr_en,
    input logic [1:0] sfu_in_mtr_index,
    input logic [2:0] sfu_in_length,
    input logic [1:0] sfu_in_color
);
  `include "dem_axil.vh"
  `include "dem_sfu_defs.vh"

  localparam integer WORD_BITS = SFU_CTR_WORD_BITS;
  localparam integer TOKEN_BITS = SFU_TOKEN_BITS;
  localparam integer LOOP_TC_LSB = 0;
  localparam integer LOOP_TP_LSB = LOOP_TC_LSB + TOKEN_BITS;
  localparam integer LOOP_ENABLED_BIT = LOOP_TP_LSB + TOKEN_BITS;
  localparam integer LOOP_BITS = LOOP_ENABLED_BIT + 1;

  // Slot copies reach one past the oldest slot that a slot at _l can take
  // its state from
  localparam integer LAST_STAGE = SFU_STAGE_L + SFU_FWD_DEPTH + 1;

  // Token arithmetic wide enough that no sum or product wraps
  localparam integer WIDE_BITS = SFU_PRODUCT_BITS + 4;

  logic s_axil_awready;
  logic s_axil_wready;
  logic [DEM_AXI_RESP_BITS-1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic [DEM_AXI_DATA_BITS-1:0] s_axil_rdata;
  logic [DEM_AXI_RESP_BITS-1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic sfu_out_valid;
  logic [SFU_COLOR_BITS-1:0] sfu_out_color;
  logic [SFU_TAG_BITS-1:0] sfu_out_tag;
  logic sfu_out_counted;
  logic sfu_out_metered;
  logic sfu_slot_req;
  logic irq;

  dem_sfu_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr('0),
      .s_axil_awprot('0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata('0),
      .s_axil_wstrb('0),
      .s_axil_wvalid(1'b0),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(1'b0),
      .s_axil_araddr('0),
      .s_axil_arprot('0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(1'b0),
      .sfu_in_valid(sfu_in_valid),
      .sfu_in_ctr_en(sfu_in_ctr_en),
      .sfu_in_ctr_index(sfu_in_ctr_index),
      .sfu_in_mtr_en(sfu_in_mtr_en),
      .sfu_in_mtr_index(sfu_in_mtr_index),
      .sfu_in_length(sfu_in_length),
      .sfu_in_color(sfu_in_color),
      .sfu_in_tag('0),
      .sfu_out_valid(sfu_out_valid),
      .sfu_out_color(sfu_out_color),
      .sfu_out_tag(sfu_out_tag),
      .sfu_out_counted(sfu_out_counted),
      .sfu_out_metered(sfu_out_metered),
      .sfu_slot_req(sfu_slot_req),
      .irq(irq)
  );

  // The proof starts in reset, and reset may return in any later cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Unit reset, init sweep and slots at _a
  logic unit_rst_n;
  logic init_done;
  logic ctr_init_en;
  logic [SFU_CTR_INDEX_BITS-1:0] ctr_init_index;
  logic mtr_init_en;
  logic [SFU_MTR_INDEX_BITS-1:0] mtr_init_index;
  logic [SFU_CTR_OP_BITS-1:0] ctr_op_a;
  logic [SFU_MTR_OP_BITS-1:0] mtr_op_a;

  assign unit_rst_n = dut.top_rst_n;
  assign init_done = dut.top_init_done;
  assign ctr_init_en = dut.u_ctr.ctr_init_en;
  assign ctr_init_index = dut.u_ctr.ctr_init_index;
  assign mtr_init_en = dut.u_mtr.mtr_init_en;
  assign mtr_init_index = dut.u_mtr.mtr_init_index;
  assign ctr_op_a = dut.u_ctr.ctr_op_a;
  assign mtr_op_a = dut.u_mtr.mtr_op_a;

  function automatic logic ctr_touches(input logic [SFU_CTR_OP_BITS-1:0] op);
    ctr_touches = (op == SFU_CTR_OP_ADD) || (op == SFU_CTR_OP_READ) ||
        (op == SFU_CTR_OP_CLEAR) || (op == SFU_CTR_OP_WRITE);
  endfunction

  // Counter step, wrapping at the count widths
  function automatic logic [WORD_BITS-1:0] ctr_step(
      input logic [SFU_CTR_OP_BITS-1:0] op, input logic [WORD_BITS-1:0] state,
      input logic [SFU_LEN_BITS-1:0] length, input logic [WORD_BITS-1:0] data);
    logic [ SFU_PKT_BITS-1:0] packets;
    logic [SFU_BYTE_BITS-1:0] bytes;
    packets = state[SFU_PKT_BITS-1:0];
    bytes   = state[WORD_BITS-1:SFU_PKT_BITS];
    case (op)
      SFU_CTR_OP_ADD: ctr_step = {bytes + SFU_BYTE_BITS'(length), packets + 1'b1};
      SFU_CTR_OP_CLEAR: ctr_step = '0;
      SFU_CTR_OP_WRITE: ctr_step = data;
      default: ctr_step = state;
    endcase
  endfunction

  function automatic logic [WIDE_BITS-1:0] burst_of(input logic [SFU_BURST_BITS-1:0] burst);
    burst_of = WIDE_BITS'(burst) << SFU_FRAC_BITS;
  endfunction

  // Refill clamped to the burst
  function automatic logic [WIDE_BITS-1:0] refill(
      input logic [TOKEN_BITS-1:0] tokens, input logic [SFU_RATE_BITS-1:0] rate,
      input logic [SFU_TS_BITS-1:0] elapsed, input logic [SFU_BURST_BITS-1:0] burst);
    logic [WIDE_BITS-1:0] level;
    level  = WIDE_BITS'(tokens) + WIDE_BITS'(rate) * WIDE_BITS'(elapsed);
    refill = (level > burst_of(burst)) ? burst_of(burst) : level;
  endfunction

  // Meter step: RFC 2698 and the MTR_SET rule
  function automatic logic [LOOP_BITS-1:0] mtr_step(
      input logic [SFU_MTR_OP_BITS-1:0] op, input logic [SFU_CFG_BITS-1:0] cfg,
      input logic [LOOP_BITS-1:0] state, input logic [SFU_TS_BITS-1:0] elapsed,
      input logic [SFU_LEN_BITS-1:0] length, input logic [SFU_COLOR_BITS-1:0] color,
      input logic fill);
    logic [WIDE_BITS-1:0] tc;
    logic [WIDE_BITS-1:0] tp;
    logic [WIDE_BITS-1:0] need;
    logic enable;
    logic aware;
    logic enabled;
    logic red;
    logic yellow;
    tc = refill(
        state[LOOP_TC_LSB+:TOKEN_BITS],
        cfg[SFU_CFG_CIR_LSB+:SFU_RATE_BITS],
        elapsed,
        cfg[SFU_CFG_CBS_LSB+:SFU_BURST_BITS]
    );
    tp = refill(
        state[LOOP_TP_LSB+:TOKEN_BITS],
        cfg[SFU_CFG_PIR_LSB+:SFU_RATE_BITS],
        elapsed,
        cfg[SFU_CFG_PBS_LSB+:SFU_BURST_BITS]
    );
    need = WIDE_BITS'(length) << SFU_FRAC_BITS;
    enable = cfg[SFU_CFG_ENABLE_BIT];
    aware = cfg[SFU_CFG_AWARE_BIT];
    enabled = state[LOOP_ENABLED_BIT];
    red = (tp < need) || (aware && (color >= SFU_RED));
    yellow = !red && ((tc < need) || (aware && (color == SFU_YELLOW)));
    if (op == SFU_MTR_OP_PACKET && enable) begin
      if (!red) begin
        tp = tp - need;
      end
      if (!red && !yellow) begin
        tc = tc - need;
      end
    end
    if (op == SFU_MTR_OP_SET) begin
      if (fill || (enable && !enabled)) begin
        tc = burst_of(cfg[SFU_CFG_CBS_LSB+:SFU_BURST_BITS]);
        tp = burst_of(cfg[SFU_CFG_PBS_LSB+:SFU_BURST_BITS]);
      end
      enabled = enable;
    end
    mtr_step = {enabled, tp[TOKEN_BITS-1:0], tc[TOKEN_BITS-1:0]};
  endfunction

  // Slot copies
  logic [SFU_CTR_OP_BITS-1:0] ctr_op[SFU_STAGE_R:LAST_STAGE];
  logic [SFU_CTR_INDEX_BITS-1:0] ctr_index[SFU_STAGE_R:LAST_STAGE];
  logic [SFU_LEN_BITS-1:0] ctr_length[SFU_STAGE_R:SFU_STAGE_L];
  logic [WORD_BITS-1:0] ctr_data[SFU_STAGE_R:SFU_STAGE_L];
  logic [SFU_MTR_OP_BITS-1:0] mtr_op[SFU_STAGE_R:LAST_STAGE];
  logic [SFU_MTR_INDEX_BITS-1:0] mtr_index[SFU_STAGE_R:LAST_STAGE];
  logic [SFU_TS_BITS-1:0] mtr_now[SFU_STAGE_R:LAST_STAGE];
  logic [SFU_LEN_BITS-1:0] mtr_length[SFU_STAGE_R:SFU_STAGE_L];
  logic [SFU_COLOR_BITS-1:0] mtr_color[SFU_STAGE_R:SFU_STAGE_L];
  logic mtr_fill[SFU_STAGE_R:SFU_STAGE_L];
  logic [SFU_CFG_BITS-1:0] mtr_new_cfg[SFU_STAGE_R:SFU_STAGE_L];

  // Unit's elapsed time from _q
  logic [SFU_TS_BITS-1:0] mtr_elapsed[SFU_STAGE_Q:SFU_STAGE_L];

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      for (int stage = SFU_STAGE_R; stage <= LAST_STAGE; stage++) begin
        ctr_op[stage] <= SFU_CTR_OP_NONE;
        mtr_op[stage] <= SFU_MTR_OP_NONE;
      end
    end else begin
      ctr_op[SFU_STAGE_R] <= ctr_op_a;
      mtr_op[SFU_STAGE_R] <= mtr_op_a;
      for (int stage = SFU_STAGE_R + 1; stage <= LAST_STAGE; stage++) begin
        ctr_op[stage] <= ctr_op[stage-1];
        mtr_op[stage] <= mtr_op[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    ctr_index[SFU_STAGE_R] <= dut.u_ctr.ctr_index_a;
    ctr_length[SFU_STAGE_R] <= dut.u_ctr.ctr_length_a;
    ctr_data[SFU_STAGE_R] <= {dut.u_ctr.ctr_bytes_a, dut.u_ctr.ctr_packets_a};
    mtr_index[SFU_STAGE_R] <= dut.u_mtr.mtr_index_a;
    mtr_now[SFU_STAGE_R] <= dut.u_mtr.mtr_now_a;
    mtr_length[SFU_STAGE_R] <= dut.u_mtr.mtr_length_a;
    mtr_color[SFU_STAGE_R] <= dut.u_mtr.mtr_color_a;
    mtr_fill[SFU_STAGE_R] <= dut.u_mtr.mtr_fill_a;
    mtr_new_cfg[SFU_STAGE_R] <= dut.u_mtr.mtr_cfg_a;
    for (int stage = SFU_STAGE_R + 1; stage <= LAST_STAGE; stage++) begin
      ctr_index[stage] <= ctr_index[stage-1];
      mtr_index[stage] <= mtr_index[stage-1];
      mtr_now[stage]   <= mtr_now[stage-1];
    end
    for (int stage = SFU_STAGE_R + 1; stage <= SFU_STAGE_L; stage++) begin
      ctr_length[stage] <= ctr_length[stage-1];
      ctr_data[stage] <= ctr_data[stage-1];
      mtr_length[stage] <= mtr_length[stage-1];
      mtr_color[stage] <= mtr_color[stage-1];
      mtr_fill[stage] <= mtr_fill[stage-1];
      mtr_new_cfg[stage] <= mtr_new_cfg[stage-1];
    end
    mtr_elapsed[SFU_STAGE_Q+1] <= dut.u_mtr.mtr_elapsed_q;
    for (int stage = SFU_STAGE_Q + 2; stage <= SFU_STAGE_L; stage++) begin
      mtr_elapsed[stage] <= mtr_elapsed[stage-1];
    end
  end

  assign mtr_elapsed[SFU_STAGE_Q] = dut.u_mtr.mtr_elapsed_q;

  logic ctr_touch[SFU_STAGE_R:LAST_STAGE];
  logic mtr_touch[SFU_STAGE_R:LAST_STAGE];
  logic mtr_set  [SFU_STAGE_R:LAST_STAGE];

  always_comb begin
    for (int stage = SFU_STAGE_R; stage <= LAST_STAGE; stage++) begin
      ctr_touch[stage] = ctr_touches(ctr_op[stage]);
      mtr_touch[stage] = (mtr_op[stage] != SFU_MTR_OP_NONE);
      mtr_set[stage]   = (mtr_op[stage] == SFU_MTR_OP_SET);
    end
  end

  // Slot at _l
  logic ctr_touch_l;
  logic [SFU_CTR_INDEX_BITS-1:0] ctr_index_l;
  logic mtr_touch_l;
  logic [SFU_MTR_OP_BITS-1:0] mtr_op_l;
  logic [SFU_MTR_INDEX_BITS-1:0] mtr_index_l;
  logic [SFU_TS_BITS-1:0] mtr_now_l;
  logic [SFU_TS_BITS-1:0] mtr_elapsed_l;
  logic [SFU_LEN_BITS-1:0] mtr_length_l;

  assign ctr_touch_l = ctr_touch[SFU_STAGE_L];
  assign ctr_index_l = ctr_index[SFU_STAGE_L];
  assign mtr_touch_l = mtr_touch[SFU_STAGE_L];
  assign mtr_op_l = mtr_op[SFU_STAGE_L];
  assign mtr_index_l = mtr_index[SFU_STAGE_L];
  assign mtr_now_l = mtr_now[SFU_STAGE_L];
  assign mtr_elapsed_l = mtr_elapsed[SFU_STAGE_L];
  assign mtr_length_l = mtr_length[SFU_STAGE_L];

  // Shadows of every counter and meter. The init sweep clears an entry with
  // its memory word, and each slot steps its own entry at _l from the shadow
  // alone, so a wrong loop result shows at the next slot on that index.
  logic [WORD_BITS-1:0] ctr_shadow[SFU_CTR_ENTRIES];
  logic [SFU_CFG_BITS-1:0] cfg_shadow[SFU_MTR_ENTRIES];
  logic [LOOP_BITS-1:0] mtr_shadow[SFU_MTR_ENTRIES];
  logic [SFU_TS_BITS-1:0] ts_shadow[SFU_MTR_ENTRIES];

  logic [WORD_BITS-1:0] ctr_expected_l;
  logic [SFU_CFG_BITS-1:0] cfg_expected_l;
  logic [LOOP_BITS-1:0] mtr_expected_l;
  logic [SFU_TS_BITS-1:0] elapsed_expected_l;
  logic [WORD_BITS-1:0] ctr_next_l;
  logic [LOOP_BITS-1:0] mtr_next_l;

  assign ctr_expected_l = ctr_shadow[ctr_index_l];
  assign ctr_next_l = ctr_step(
      ctr_op[SFU_STAGE_L], ctr_expected_l, ctr_length[SFU_STAGE_L], ctr_data[SFU_STAGE_L]
  );
  assign cfg_expected_l = (mtr_op_l == SFU_MTR_OP_SET) ? mtr_new_cfg[SFU_STAGE_L] :
      cfg_shadow[mtr_index_l];
  assign mtr_expected_l = mtr_shadow[mtr_index_l];
  assign elapsed_expected_l = mtr_now_l - ts_shadow[mtr_index_l];
  assign mtr_next_l = mtr_step(
      mtr_op_l,
      cfg_expected_l,
      mtr_expected_l,
      elapsed_expected_l,
      mtr_length_l,
      mtr_color[SFU_STAGE_L],
      mtr_fill[SFU_STAGE_L]
  );

  always_ff @(posedge clk) begin
    if (ctr_init_en) begin
      ctr_shadow[ctr_init_index] <= '0;
    end
    if (ctr_touch_l) begin
      ctr_shadow[ctr_index_l] <= ctr_next_l;
    end
    if (mtr_init_en) begin
      cfg_shadow[mtr_init_index] <= '0;
      mtr_shadow[mtr_init_index] <= '0;
      ts_shadow[mtr_init_index]  <= '0;
    end
    if (mtr_touch_l) begin
      cfg_shadow[mtr_index_l] <= cfg_expected_l;
      mtr_shadow[mtr_index_l] <= mtr_next_l;
      ts_shadow[mtr_index_l]  <= mtr_now_l;
    end
  end

  // Unit state at _l
  logic [WORD_BITS-1:0] ctr_state_l;
  logic [LOOP_BITS-1:0] mtr_state_l;
  logic [SFU_CFG_BITS-1:0] mtr_cfg_l;
  logic [LOOP_BITS-1:0] mtr_loop_l;

  assign ctr_state_l = dut.u_ctr.ctr_state_l;
  assign mtr_state_l = {dut.u_mtr.mtr_enabled_l, dut.u_mtr.mtr_tp_l, dut.u_mtr.mtr_tc_l};
  assign mtr_cfg_l   = dut.u_mtr.mtr_cfg_l;
  assign mtr_loop_l  = dut.u_mtr.mtr_loop_next_l;

`ifndef DEM_FORMAL_TOKENS
  // Slot order
  always_comb begin
    if (started && unit_rst_n) begin
      if (ctr_touch_l) begin
        a_ctr_order : assert (ctr_state_l == ctr_expected_l);
      end
      if (mtr_touch_l) begin
        a_mtr_order : assert (mtr_state_l == mtr_expected_l);
        a_mtr_elapsed : assert (mtr_elapsed_l == elapsed_expected_l);
        a_mtr_cfg : assert (mtr_cfg_l == cfg_expected_l);
      end
    end
  end

  // Covers: forwarding distances and operations
  logic [SFU_FWD_DEPTH:0] ctr_select_l;
  logic [SFU_FWD_DEPTH:0] mtr_select_l;

  assign ctr_select_l = dut.u_ctr.ctr_select_l;
  assign mtr_select_l = dut.u_mtr.mtr_select_c_l;

  for (genvar distance = 0; distance <= SFU_FWD_DEPTH; distance++) begin : g_cover_distance
    always_comb begin
      if (started && unit_rst_n) begin
        c_ctr_distance : cover (ctr_touch_l && ctr_select_l[distance]);
        c_mtr_distance : cover (mtr_touch_l && mtr_select_l[distance]);
      end
    end
  end

  // The slot just past the window takes the memory word
  localparam integer PAST_STAGE = SFU_STAGE_L + SFU_FWD_DEPTH + 1;

  always_comb begin
    if (started && unit_rst_n) begin
      c_ctr_past_window :
      cover (ctr_touch_l && ctr_select_l[0] && ctr_touch[PAST_STAGE] &&
             (ctr_index[PAST_STAGE] == ctr_index_l));
      c_mtr_past_window :
      cover (mtr_touch_l && mtr_select_l[0] && mtr_touch[PAST_STAGE] &&
             (mtr_index[PAST_STAGE] == mtr_index_l));
      c_ctr_clear_forwarded :
      cover (ctr_touch_l && (ctr_op[SFU_STAGE_L] == SFU_CTR_OP_CLEAR) && !ctr_select_l[0] &&
             (ctr_state_l != '0));
      c_ctr_add_after_write :
      cover (ctr_touch_l && (ctr_op[SFU_STAGE_L] == SFU_CTR_OP_ADD) && ctr_select_l[1] &&
             (ctr_op[SFU_STAGE_L+1] == SFU_CTR_OP_WRITE) && (ctr_state_l != '0));
      c_ctr_read_after_add :
      cover (ctr_touch_l && (ctr_op[SFU_STAGE_L] == SFU_CTR_OP_READ) && ctr_select_l[1] &&
             (ctr_op[SFU_STAGE_L+1] == SFU_CTR_OP_ADD));
      c_mtr_packet_after_set :
      cover (mtr_touch_l && (mtr_op_l == SFU_MTR_OP_PACKET) && mtr_select_l[1] &&
             mtr_set[SFU_STAGE_L+1] && mtr_cfg_l[SFU_CFG_ENABLE_BIT]);
      c_mtr_refresh_forwarded :
      cover (mtr_touch_l && (mtr_op_l == SFU_MTR_OP_REFRESH) && !mtr_select_l[0] &&
             (mtr_state_l[LOOP_TC_LSB+:TOKEN_BITS] != '0));
      c_mtr_read_memory :
      cover (mtr_touch_l && (mtr_op_l == SFU_MTR_OP_READ) && mtr_select_l[0] &&
             (mtr_state_l[LOOP_TP_LSB+:TOKEN_BITS] != '0));
    end
  end
`endif

  // Token bounds. They take the unit's own state, configuration and elapsed
  // time at _l, so they need no shadow.
  logic [WIDE_BITS-1:0] cbs_l;
  logic [WIDE_BITS-1:0] pbs_l;
  logic [WIDE_BITS-1:0] need_l;
  logic [WIDE_BITS-1:0] refill_c_l;
  logic [WIDE_BITS-1:0] refill_p_l;
  logic [WIDE_BITS-1:0] tc_next_l;
  logic [WIDE_BITS-1:0] tp_next_l;
  logic packet_l;
  logic set_l;

  assign cbs_l = burst_of(mtr_cfg_l[SFU_CFG_CBS_LSB+:SFU_BURST_BITS]);
  assign pbs_l = burst_of(mtr_cfg_l[SFU_CFG_PBS_LSB+:SFU_BURST_BITS]);
  assign need_l = WIDE_BITS'(mtr_length_l) << SFU_FRAC_BITS;
  assign refill_c_l = refill(
      mtr_state_l[LOOP_TC_LSB+:TOKEN_BITS],
      mtr_cfg_l[SFU_CFG_CIR_LSB+:SFU_RATE_BITS],
      mtr_elapsed_l,
      mtr_cfg_l[SFU_CFG_CBS_LSB+:SFU_BURST_BITS]
  );
  assign refill_p_l = refill(
      mtr_state_l[LOOP_TP_LSB+:TOKEN_BITS],
      mtr_cfg_l[SFU_CFG_PIR_LSB+:SFU_RATE_BITS],
      mtr_elapsed_l,
      mtr_cfg_l[SFU_CFG_PBS_LSB+:SFU_BURST_BITS]
  );
  assign tc_next_l = WIDE_BITS'(mtr_loop_l[LOOP_TC_LSB+:TOKEN_BITS]);
  assign tp_next_l = WIDE_BITS'(mtr_loop_l[LOOP_TP_LSB+:TOKEN_BITS]);
  assign packet_l = (mtr_op_l == SFU_MTR_OP_PACKET);
  assign set_l = (mtr_op_l == SFU_MTR_OP_SET);

`ifdef DEM_FORMAL_TOKENS
  always_comb begin
    if (started && unit_rst_n && mtr_touch_l) begin
      a_tc_burst : assert (tc_next_l <= cbs_l);
      a_tp_burst : assert (tp_next_l <= pbs_l);
      a_tc_floor :
      assert ((tc_next_l == refill_c_l) || (packet_l && (tc_next_l + need_l == refill_c_l)) ||
              (set_l && (tc_next_l == cbs_l)));
      a_tp_floor :
      assert ((tp_next_l == refill_p_l) || (packet_l && (tp_next_l + need_l == refill_p_l)) ||
              (set_l && (tp_next_l == pbs_l)));
    end
  end

  // Covers: clamp, debit to zero, colors, MTR_SET
  logic [WIDE_BITS-1:0] level_c_l;

  assign level_c_l = WIDE_BITS'(mtr_state_l[LOOP_TC_LSB+:TOKEN_BITS]) +
      WIDE_BITS'(mtr_cfg_l[SFU_CFG_CIR_LSB+:SFU_RATE_BITS]) * WIDE_BITS'(mtr_elapsed_l);

  always_comb begin
    if (started && unit_rst_n && mtr_touch_l) begin
      c_clamp_at_burst :
      cover (packet_l && mtr_cfg_l[SFU_CFG_ENABLE_BIT] && (level_c_l > cbs_l) && (cbs_l != '0));
      c_debit_to_zero :
      cover (packet_l && mtr_cfg_l[SFU_CFG_ENABLE_BIT] && (need_l != '0) && (tc_next_l == '0) &&
             (refill_c_l == need_l));
      c_green : cover (dut.u_mtr.mtr_metered_l && (dut.u_mtr.mtr_color_next_l == SFU_GREEN));
      c_yellow :
      cover (dut.u_mtr.mtr_metered_l && (dut.u_mtr.mtr_color_next_l == SFU_YELLOW) &&
             !dut.u_mtr.mtr_aware_yellow_l);
      c_red :
      cover (dut.u_mtr.mtr_metered_l && (dut.u_mtr.mtr_color_next_l == SFU_RED) &&
             !dut.u_mtr.mtr_aware_red_l);
      c_set_clamps :
      cover (set_l && !mtr_fill[SFU_STAGE_L] && (tc_next_l == cbs_l) &&
             (mtr_state_l[LOOP_TC_LSB+:TOKEN_BITS] > cbs_l[TOKEN_BITS-1:0]));
      c_set_fills :
      cover (set_l && mtr_fill[SFU_STAGE_L] && (mtr_state_l[LOOP_TC_LSB+:TOKEN_BITS] < cbs_l) &&
             (tc_next_l == cbs_l));
    end
    if (started && unit_rst_n && (dut.u_mtr.mtr_op_m3 != SFU_MTR_OP_NONE)) begin
      c_product_saturated : cover (dut.u_mtr.u_mul_p.mul_large_m3);
    end
  end
`endif

  // Lemma: init sweep
  always_comb begin
    if (started && unit_rst_n) begin
      l_init_ctr_run : assert (dut.top_ctr_init_run == !init_done);
      l_init_mtr_run : assert (dut.top_mtr_init_run == !init_done);
      if (!init_done) begin
        l_init_stamp : assert (dut.top_stamp < SFU_INIT_CYCLES);
        l_init_ctr_idle : assert (ctr_op_a == SFU_CTR_OP_NONE);
        l_init_mtr_idle : assert (mtr_op_a == SFU_MTR_OP_NONE);
      end
    end
  end

  for (genvar stage = SFU_STAGE_R; stage <= LAST_STAGE; stage++) begin : g_init_empty
    always_comb begin
      if (started && unit_rst_n && !init_done) begin
        l_init_ctr_empty : assert (ctr_op[stage] == SFU_CTR_OP_NONE);
        l_init_mtr_empty : assert (mtr_op[stage] == SFU_MTR_OP_NONE);
      end
    end
  end

  // Lemma: unit pipelines match the copies
  always_comb begin
    if (started && unit_rst_n) begin
      l_mtr_op_r : assert (dut.u_mtr.mtr_op_r == mtr_op[SFU_STAGE_R]);
      l_mtr_op_q : assert (dut.u_mtr.mtr_op_q == mtr_op[SFU_STAGE_Q]);
      l_mtr_op_m1 : assert (dut.u_mtr.mtr_op_m1 == mtr_op[SFU_STAGE_M1]);
      l_mtr_op_m2 : assert (dut.u_mtr.mtr_op_m2 == mtr_op[SFU_STAGE_M1+1]);
      l_mtr_op_m3 : assert (dut.u_mtr.mtr_op_m3 == mtr_op[SFU_STAGE_M3]);
      l_mtr_op_l : assert (dut.u_mtr.mtr_op_l == mtr_op[SFU_STAGE_L]);
      l_mtr_op_w : assert (dut.u_mtr.mtr_op_w == mtr_op[SFU_STAGE_W]);
      if (mtr_touch[SFU_STAGE_R]) begin
        l_mtr_index_r : assert (dut.u_mtr.mtr_index_r == mtr_index[SFU_STAGE_R]);
      end
      if (mtr_touch[SFU_STAGE_Q]) begin
        l_mtr_index_q : assert (dut.u_mtr.mtr_index_q == mtr_index[SFU_STAGE_Q]);
      end
      if (mtr_touch[SFU_STAGE_M1]) begin
        l_mtr_index_m1 : assert (dut.u_mtr.mtr_index_m1 == mtr_index[SFU_STAGE_M1]);
      end
      if (mtr_touch[SFU_STAGE_M1+1]) begin
        l_mtr_index_m2 : assert (dut.u_mtr.mtr_index_m2 == mtr_index[SFU_STAGE_M1+1]);
      end
      if (mtr_touch[SFU_STAGE_M3]) begin
        l_mtr_index_m3 : assert (dut.u_mtr.mtr_index_m3 == mtr_index[SFU_STAGE_M3]);
      end
      if (mtr_touch[SFU_STAGE_L]) begin
        l_mtr_index_l : assert (dut.u_mtr.mtr_index_l == mtr_index[SFU_STAGE_L]);
      end
      if (mtr_touch[SFU_STAGE_W]) begin
        l_mtr_index_w : assert (dut.u_mtr.mtr_index_w == mtr_index[SFU_STAGE_W]);
      end
    end
  end

  for (genvar stage = SFU_STAGE_R; stage <= SFU_STAGE_W; stage++) begin : g_ctr_pipe
    always_comb begin
      if (started && unit_rst_n) begin
        l_ctr_touch : assert (dut.u_ctr.ctr_touch[stage] == ctr_touch[stage]);
        if (ctr_touch[stage]) begin
          l_ctr_index : assert (dut.u_ctr.ctr_index_stage[stage] == ctr_index[stage]);
        end
        if (stage <= SFU_STAGE_M3) begin
          l_ctr_op : assert (dut.u_ctr.ctr_op_stage[stage] == ctr_op[stage]);
        end
      end
    end
  end

  // Lemma: stamps in flight
  for (genvar stage = SFU_STAGE_R; stage <= LAST_STAGE; stage++) begin : g_now
    always_comb begin
      if (started && unit_rst_n && mtr_touch[stage]) begin
        l_mtr_now : assert (mtr_now[stage] == SFU_TS_BITS'(dut.top_stamp - 1 - stage));
      end
    end
  end

`ifdef DEM_FORMAL_TOKENS
  // Lemma: bursts in range
  for (genvar index = 0; index < SFU_MTR_ENTRIES; index++) begin : g_cfg_range
    always_comb begin
      if (started && unit_rst_n && (init_done || (index < dut.top_stamp))) begin
        l_cfg_cbs :
        assert (dut.u_mtr.u_cfg_ram.g_model.ram_array[index][SFU_CFG_CBS_LSB+:SFU_BURST_BITS] <=
                SFU_BURST_MAX);
        l_cfg_pbs :
        assert (dut.u_mtr.u_cfg_ram.g_model.ram_array[index][SFU_CFG_PBS_LSB+:SFU_BURST_BITS] <=
                SFU_BURST_MAX);
      end
    end
  end

  for (genvar stage = SFU_STAGE_R; stage <= SFU_STAGE_L; stage++) begin : g_set_range
    always_comb begin
      if (started && unit_rst_n && mtr_set[stage]) begin
        l_set_cbs : assert (mtr_new_cfg[stage][SFU_CFG_CBS_LSB+:SFU_BURST_BITS] <= SFU_BURST_MAX);
        l_set_pbs : assert (mtr_new_cfg[stage][SFU_CFG_PBS_LSB+:SFU_BURST_BITS] <= SFU_BURST_MAX);
      end
    end
  end
`else
  // Lemma: loop history against the shadows. The slot d past _l left its
  // result in history entry d, which is its index's shadow unless a younger
  // slot on that index has passed _l since.
  logic ctr_newest[SFU_STAGE_L+1:LAST_STAGE];
  logic mtr_newest[SFU_STAGE_L+1:LAST_STAGE];

  always_comb begin
    for (int stage = SFU_STAGE_L + 1; stage <= LAST_STAGE; stage++) begin
      ctr_newest[stage] = ctr_touch[stage];
      mtr_newest[stage] = mtr_touch[stage];
      for (int younger = SFU_STAGE_L + 1; younger < stage; younger++) begin
        if (ctr_touch[younger] && (ctr_index[younger] == ctr_index[stage])) begin
          ctr_newest[stage] = 1'b0;
        end
        if (mtr_touch[younger] && (mtr_index[younger] == mtr_index[stage])) begin
          mtr_newest[stage] = 1'b0;
        end
      end
    end
  end

  for (genvar distance = 1; distance <= SFU_FWD_DEPTH; distance++) begin : g_history
    always_comb begin
      if (started && unit_rst_n) begin
        if (ctr_newest[SFU_STAGE_L+distance]) begin
          l_ctr_history :
          assert (dut.u_ctr.ctr_history[distance] == ctr_shadow[ctr_index[SFU_STAGE_L+distance]]);
        end
        if (mtr_newest[SFU_STAGE_L+distance]) begin
          l_mtr_history :
          assert (dut.u_mtr.mtr_history[(distance-1)*LOOP_BITS+:LOOP_BITS] ==
                  mtr_shadow[mtr_index[SFU_STAGE_L+distance]]);
          l_ts_history :
          assert (ts_shadow[mtr_index[SFU_STAGE_L+distance]] == mtr_now[SFU_STAGE_L+distance]);
        end
      end
    end
  end

  // Lemma: memories against the shadows. A configuration word differs from
  // its shadow while an MTR_SET that wrote it at _r has still to pass _l.
  logic [SFU_ST_BITS-1:0] mtr_word_shadow[SFU_MTR_ENTRIES];

  always_comb begin
    for (int index = 0; index < SFU_MTR_ENTRIES; index++) begin
      mtr_word_shadow[index] = '0;
      mtr_word_shadow[index][SFU_ST_TS_LSB+:SFU_TS_BITS] = ts_shadow[index];
      mtr_word_shadow[index][SFU_ST_TC_LSB+:TOKEN_BITS] =
          mtr_shadow[index][LOOP_TC_LSB+:TOKEN_BITS];
      mtr_word_shadow[index][SFU_ST_TP_LSB+:TOKEN_BITS] =
          mtr_shadow[index][LOOP_TP_LSB+:TOKEN_BITS];
      mtr_word_shadow[index][SFU_ST_ENABLED_BIT] = mtr_shadow[index][LOOP_ENABLED_BIT];
    end
  end

  logic cfg_pending[SFU_MTR_ENTRIES];

  always_comb begin
    for (int index = 0; index < SFU_MTR_ENTRIES; index++) begin
      cfg_pending[index] = 1'b0;
      for (int stage = SFU_STAGE_Q; stage <= SFU_STAGE_L; stage++) begin
        if (mtr_set[stage] && (mtr_index[stage] == index)) begin
          cfg_pending[index] = 1'b1;
        end
      end
    end
  end

  for (genvar index = 0; index < SFU_CTR_ENTRIES; index++) begin : g_ctr_memory
    always_comb begin
      if (started && unit_rst_n && (init_done ?
          !(ctr_touch[SFU_STAGE_W] && (ctr_index[SFU_STAGE_W] == index)) :
          (index < dut.top_stamp))) begin
        l_ctr_memory : assert (dut.u_ctr.u_ram.g_model.ram_array[index] == ctr_shadow[index]);
      end
    end
  end

  for (genvar index = 0; index < SFU_MTR_ENTRIES; index++) begin : g_mtr_memory
    always_comb begin
      if (started && unit_rst_n) begin
        if (init_done || (index < dut.top_stamp)) begin
          l_cfg_cbs : assert (cfg_shadow[index][SFU_CFG_CBS_LSB+:SFU_BURST_BITS] <= SFU_BURST_MAX);
          l_cfg_pbs : assert (cfg_shadow[index][SFU_CFG_PBS_LSB+:SFU_BURST_BITS] <= SFU_BURST_MAX);
        end
        if (init_done ? !(mtr_touch[SFU_STAGE_W] && (mtr_index[SFU_STAGE_W] == index)) :
            (index < dut.top_stamp)) begin
          l_mtr_memory :
          assert (dut.u_mtr.u_state_ram.g_model.ram_array[index] == mtr_word_shadow[index]);
        end
        if (init_done ? !cfg_pending[index] : (index < dut.top_stamp)) begin
          l_cfg_memory : assert (dut.u_mtr.u_cfg_ram.g_model.ram_array[index] == cfg_shadow[index]);
        end
      end
    end
  end
`endif

endmodule
