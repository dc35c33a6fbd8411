// Meter pipeline: per-meter configuration and token state, refill, two-rate
// three-color decision and debit. A slot reads both memories at _r and writes
// its state back at _w, so at _r we find the youngest older slot on the same
// meter still in flight and take its loop result from a six-deep history at
// _l. Its distance is also the elapsed time, so the refill products and every
// difference the loop compares against are formed over _m1 to _m3, outside
// the loop, and _l is left with the history mux, its adds and compares and
// one select.
module dem_sfu_mtr (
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
    mtr_metered_w,
    mtr_color_w,
    mtr_cfg_w,
    mtr_tc_w,
    mtr_tp_w
);
  `include "dem_sfu_defs.vh"

  input wire clk;
  input wire rst_n;
  // init sweep
  input wire mtr_init_en;
  input wire [SFU_MTR_INDEX_BITS-1:0] mtr_init_index;
  // slot at _a
  input wire [SFU_MTR_OP_BITS-1:0] mtr_op_a;
  input wire [SFU_MTR_INDEX_BITS-1:0] mtr_index_a;
  input wire [SFU_LEN_BITS-1:0] mtr_length_a;
  input wire [SFU_COLOR_BITS-1:0] mtr_color_a;
  input wire [SFU_TS_BITS-1:0] mtr_now_a;
  input wire mtr_fill_a;
  input wire [SFU_CFG_BITS-1:0] mtr_cfg_a;
  // slot at _w
  output reg mtr_metered_w;
  output reg [SFU_COLOR_BITS-1:0] mtr_color_w;
  output reg [SFU_CFG_BITS-1:0] mtr_cfg_w;
  output wire [SFU_TOKEN_BITS-1:0] mtr_tc_w;
  output wire [SFU_TOKEN_BITS-1:0] mtr_tp_w;

  localparam integer TOKEN_BITS = SFU_TOKEN_BITS;
  localparam integer HISTORY = SFU_FWD_DEPTH;

  // Loop word: the state word without its timestamp
  localparam integer LOOP_TC_LSB = 0;
  localparam integer LOOP_TP_LSB = LOOP_TC_LSB + TOKEN_BITS;
  localparam integer LOOP_ENABLED_BIT = LOOP_TP_LSB + TOKEN_BITS;
  localparam integer LOOP_BITS = LOOP_ENABLED_BIT + 1;

  // Differences carry a sign bit
  localparam integer DIFF_BITS = TOKEN_BITS + 1;

  // A need is below 2^NEED_BITS tokens, so is a need less a refill
  localparam integer NEED_BITS = SFU_LEN_BITS + SFU_FRAC_BITS;

  // Elapsed time in two halves, the high one formed for both borrows
  localparam integer TS_LOW_BITS = SFU_TS_BITS / 2;
  localparam integer TS_HIGH_BITS = SFU_TS_BITS - TS_LOW_BITS;

  // History select at _l: bit 0 picks the memory word, bit d the loop
  // result of the slot d ahead
  localparam integer SELECT_BITS = HISTORY + 1;

  // Select codes of the loop: refill or burst, with or without the debit
  localparam [1:0] PICK_REFILL = 2'b00;
  localparam [1:0] PICK_REFILL_DEBIT = 2'b01;
  localparam [1:0] PICK_BURST = 2'b10;
  localparam [1:0] PICK_BURST_DEBIT = 2'b11;

  // Token count of a length or burst in bytes
  function [TOKEN_BITS-1:0] length_tokens;
    input [SFU_LEN_BITS-1:0] length;
    begin
      length_tokens = {
        {(TOKEN_BITS - SFU_LEN_BITS - SFU_FRAC_BITS) {1'b0}}, length, {SFU_FRAC_BITS{1'b0}}
      };
    end
  endfunction

  function [TOKEN_BITS-1:0] burst_tokens;
    input [SFU_BURST_BITS-1:0] burst;
    begin
      burst_tokens = {burst, {SFU_FRAC_BITS{1'b0}}};
    end
  endfunction

  // Youngest older slot on the same meter, one-hot by distance
  function [HISTORY-1:0] youngest;
    input [HISTORY-1:0] hits;
    integer distance;
    begin
      youngest = {HISTORY{1'b0}};
      for (distance = HISTORY - 1; distance >= 0; distance = distance - 1) begin
        if (hits[distance]) begin
          youngest = {HISTORY{1'b0}};
          youngest[distance] = 1'b1;
        end
      end
    end
  endfunction

  function [SFU_FWD_BITS-1:0] distance_of;
    input [HISTORY-1:0] select;
    integer distance;
    begin
      distance_of = {SFU_FWD_BITS{1'b0}};
      for (distance = 0; distance < HISTORY; distance = distance + 1) begin
        if (select[distance]) begin
          distance_of = distance_of | (distance[SFU_FWD_BITS-1:0] + 1'b1);
        end
      end
    end
  endfunction

  integer entry;

  // _r
  reg [SFU_MTR_OP_BITS-1:0] mtr_op_r;
  reg [SFU_MTR_INDEX_BITS-1:0] mtr_index_r;
  reg [SFU_LEN_BITS-1:0] mtr_length_r;
  reg [SFU_COLOR_BITS-1:0] mtr_color_r;
  reg [SFU_TS_BITS-1:0] mtr_now_r;
  reg mtr_fill_r;
  reg [SFU_CFG_BITS-1:0] mtr_new_cfg_r;
  wire mtr_touch_r;
  wire mtr_set_r;
  wire [HISTORY-1:0] mtr_hits_r;
  wire [HISTORY-1:0] mtr_select_next_r;
  wire mtr_cfg_en;
  wire mtr_cfg_we;
  wire [SFU_MTR_INDEX_BITS-1:0] mtr_cfg_addr;
  wire [SFU_CFG_BITS-1:0] mtr_cfg_wdata;
  wire mtr_st_rd_en;

  // _q
  reg [SFU_MTR_OP_BITS-1:0] mtr_op_q;
  reg [SFU_MTR_INDEX_BITS-1:0] mtr_index_q;
  reg [SFU_LEN_BITS-1:0] mtr_length_q;
  reg [SFU_COLOR_BITS-1:0] mtr_color_q;
  reg [SFU_TS_BITS-1:0] mtr_now_q;
  reg mtr_fill_q;
  reg [SFU_CFG_BITS-1:0] mtr_new_cfg_q;
  reg [HISTORY-1:0] mtr_select_q;
  reg [SFU_FWD_BITS-1:0] mtr_distance_q;
  wire mtr_touch_q;
  wire [SFU_CFG_BITS-1:0] mtr_cfg_rdata;
  wire [SFU_ST_BITS-1:0] mtr_st_rdata;
  wire [SFU_CFG_BITS-1:0] mtr_cfg_q;
  wire [SFU_TS_BITS-1:0] mtr_ts_q;
  wire [TS_LOW_BITS:0] mtr_elapsed_low_q;
  wire [TS_HIGH_BITS-1:0] mtr_elapsed_high_q;
  wire [TS_HIGH_BITS-1:0] mtr_elapsed_high_less_q;
  wire [SFU_TS_BITS-1:0] mtr_elapsed_q;
  wire [LOOP_BITS-1:0] mtr_stored_q;

  // _m1
  reg [SFU_MTR_OP_BITS-1:0] mtr_op_m1;
  reg [SFU_MTR_INDEX_BITS-1:0] mtr_index_m1;
  reg [SFU_LEN_BITS-1:0] mtr_length_m1;
  reg [SFU_COLOR_BITS-1:0] mtr_color_m1;
  reg [SFU_TS_BITS-1:0] mtr_now_m1;
  reg mtr_fill_m1;
  reg [SFU_CFG_BITS-1:0] mtr_cfg_m1;
  reg [HISTORY-1:0] mtr_select_m1;
  reg [LOOP_BITS-1:0] mtr_stored_m1;

  // _m2
  reg [SFU_MTR_OP_BITS-1:0] mtr_op_m2;
  reg [SFU_MTR_INDEX_BITS-1:0] mtr_index_m2;
  reg [SFU_LEN_BITS-1:0] mtr_length_m2;
  reg [SFU_COLOR_BITS-1:0] mtr_color_m2;
  reg [SFU_TS_BITS-1:0] mtr_now_m2;
  reg mtr_fill_m2;
  reg [SFU_CFG_BITS-1:0] mtr_cfg_m2;
  reg [HISTORY-1:0] mtr_select_m2;
  reg [LOOP_BITS-1:0] mtr_stored_m2;

  // _m3
  reg [SFU_MTR_OP_BITS-1:0] mtr_op_m3;
  reg [SFU_MTR_INDEX_BITS-1:0] mtr_index_m3;
  reg [SFU_LEN_BITS-1:0] mtr_length_m3;
  reg [SFU_COLOR_BITS-1:0] mtr_color_m3;
  reg [SFU_TS_BITS-1:0] mtr_now_m3;
  reg mtr_fill_m3;
  reg [SFU_CFG_BITS-1:0] mtr_cfg_m3;
  reg [HISTORY-1:0] mtr_select_m3;
  reg [LOOP_BITS-1:0] mtr_stored_m3;
  wire mtr_touch_m3;
  wire mtr_set_m3;
  wire mtr_metered_m3;
  wire mtr_aware_red_m3;
  wire mtr_aware_yellow_m3;
  wire [SELECT_BITS-1:0] mtr_select_all_m3;
  wire [TOKEN_BITS-1:0] mtr_need_m3;
  wire [TOKEN_BITS-1:0] mtr_cbs_m3;
  wire [TOKEN_BITS-1:0] mtr_pbs_m3;
  wire mtr_burst_short_c_m3;
  wire mtr_burst_short_p_m3;
  wire [TOKEN_BITS-1:0] mtr_gain_c_m3;
  wire [TOKEN_BITS-1:0] mtr_gain_p_m3;
  wire [DIFF_BITS-1:0] mtr_gain_less_need_c_m3;
  wire [DIFF_BITS-1:0] mtr_gain_less_need_p_m3;
  wire [DIFF_BITS-1:0] mtr_gain_less_burst_c_m3;
  wire [DIFF_BITS-1:0] mtr_gain_less_burst_p_m3;

  // _l
  reg [SFU_MTR_OP_BITS-1:0] mtr_op_l;
  reg [SFU_MTR_INDEX_BITS-1:0] mtr_index_l;
  reg [SFU_TS_BITS-1:0] mtr_now_l;
  reg [SFU_CFG_BITS-1:0] mtr_cfg_l;
  reg [SELECT_BITS-1:0] mtr_select_c_l;
  reg [SELECT_BITS-1:0] mtr_select_p_l;
  reg [LOOP_BITS-1:0] mtr_stored_l;
  reg mtr_metered_l;
  reg mtr_set_fill_l;
  reg mtr_set_enable_l;
  reg mtr_aware_red_l;
  reg mtr_aware_yellow_l;
  reg mtr_debit_p_ok_l;
  reg mtr_debit_c_ok_l;
  reg [TOKEN_BITS-1:0] mtr_gain_c_l;
  reg [TOKEN_BITS-1:0] mtr_gain_p_l;
  reg [DIFF_BITS-1:0] mtr_gain_less_need_c_l;
  reg [DIFF_BITS-1:0] mtr_gain_less_need_p_l;
  reg [DIFF_BITS-1:0] mtr_gain_less_burst_c_l;
  reg [DIFF_BITS-1:0] mtr_gain_less_burst_p_l;
  reg [TOKEN_BITS-1:0] mtr_burst_less_need_c_l;
  reg [TOKEN_BITS-1:0] mtr_burst_less_need_p_l;
  reg mtr_burst_short_c_l;
  reg mtr_burst_short_p_l;
  reg [TOKEN_BITS-1:0] mtr_tc_l;
  reg [TOKEN_BITS-1:0] mtr_tp_l;
  reg mtr_enabled_l;
  wire mtr_touch_l;
  wire mtr_set_l;
  wire mtr_enable_l;
  wire [TOKEN_BITS-1:0] mtr_cbs_l;
  wire [TOKEN_BITS-1:0] mtr_pbs_l;
  wire [TOKEN_BITS-1:0] mtr_deficit_c_l;
  wire [TOKEN_BITS-1:0] mtr_deficit_p_l;
  wire [TOKEN_BITS-1:0] mtr_room_c_l;
  wire [TOKEN_BITS-1:0] mtr_room_p_l;
  wire [TOKEN_BITS-1:0] mtr_refill_c_l;
  wire [TOKEN_BITS-1:0] mtr_refill_p_l;
  wire [TOKEN_BITS-1:0] mtr_left_c_l;
  wire [TOKEN_BITS-1:0] mtr_left_p_l;
  wire mtr_capped_c_l;
  wire mtr_capped_p_l;
  wire mtr_short_c_l;
  wire mtr_short_p_l;
  wire mtr_red_l;
  wire mtr_yellow_l;
  wire mtr_fill_all_l;
  wire mtr_debit_c_l;
  wire mtr_debit_p_l;
  wire [1:0] mtr_pick_c_l;
  wire [1:0] mtr_pick_p_l;
  reg [TOKEN_BITS-1:0] mtr_tc_next_l;
  reg [TOKEN_BITS-1:0] mtr_tp_next_l;
  wire mtr_enabled_next_l;
  wire [LOOP_BITS-1:0] mtr_loop_next_l;
  wire [SFU_COLOR_BITS-1:0] mtr_color_next_l;

  // _w and the loop history, newest first; entry 0 is the slot at _w
  reg [SFU_MTR_OP_BITS-1:0] mtr_op_w;
  reg [SFU_MTR_INDEX_BITS-1:0] mtr_index_w;
  reg [SFU_TS_BITS-1:0] mtr_now_w;
  reg [HISTORY*LOOP_BITS-1:0] mtr_history;
  wire mtr_touch_w;
  wire [LOOP_BITS-1:0] mtr_loop_w;
  wire mtr_st_wr_en;
  wire [SFU_MTR_INDEX_BITS-1:0] mtr_st_wr_addr;
  reg [SFU_ST_BITS-1:0] mtr_st_wdata;

  // Slot kinds by stage
  assign mtr_touch_r = (mtr_op_r != SFU_MTR_OP_NONE);
  assign mtr_touch_q = (mtr_op_q != SFU_MTR_OP_NONE);
  assign mtr_touch_m3 = (mtr_op_m3 != SFU_MTR_OP_NONE);
  assign mtr_touch_l = (mtr_op_l != SFU_MTR_OP_NONE);
  assign mtr_touch_w = (mtr_op_w != SFU_MTR_OP_NONE);
  assign mtr_set_r = (mtr_op_r == SFU_MTR_OP_SET);
  assign mtr_set_m3 = (mtr_op_m3 == SFU_MTR_OP_SET);
  assign mtr_set_l = (mtr_op_l == SFU_MTR_OP_SET);

  // Accept to _r
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mtr_op_r <= SFU_MTR_OP_NONE;
    end else begin
      mtr_op_r <= mtr_op_a;
    end
  end

  always @(posedge clk) begin
    mtr_index_r <= mtr_index_a;
    mtr_length_r <= mtr_length_a;
    mtr_color_r <= mtr_color_a;
    mtr_now_r <= mtr_now_a;
    mtr_fill_r <= mtr_fill_a;
    mtr_new_cfg_r <= mtr_cfg_a;
  end

  // Older slots on the same meter, distances 1 to 6
  // The memory returns the old word on a read of the word being written, so
  // the slot at _w counts too.
  assign mtr_hits_r = {
    mtr_touch_w && (mtr_index_w == mtr_index_r),
    mtr_touch_l && (mtr_index_l == mtr_index_r),
    mtr_touch_m3 && (mtr_index_m3 == mtr_index_r),
    (mtr_op_m2 != SFU_MTR_OP_NONE) && (mtr_index_m2 == mtr_index_r),
    (mtr_op_m1 != SFU_MTR_OP_NONE) && (mtr_index_m1 == mtr_index_r),
    mtr_touch_q && (mtr_index_q == mtr_index_r)
  };
  assign mtr_select_next_r = {HISTORY{mtr_touch_r}} & youngest(mtr_hits_r);

  // Configuration memory
  // SET writes its own word at _r and reads nothing, so every later slot
  // reads the new word. The init sweep owns the port while it runs.
  assign mtr_cfg_en = mtr_init_en || mtr_touch_r;
  assign mtr_cfg_we = mtr_init_en || mtr_set_r;
  assign mtr_cfg_addr = mtr_init_en ? mtr_init_index : mtr_index_r;
  assign mtr_cfg_wdata = mtr_init_en ? {SFU_CFG_BITS{1'b0}} : mtr_new_cfg_r;

  dem_ram_sp #(
      .DEPTH(SFU_MTR_ENTRIES),
      .WIDTH(SFU_CFG_BITS),
      .OUT_REG(0),
      .ADDR_BITS(SFU_MTR_INDEX_BITS)
  ) u_cfg_ram (
      .clk(clk),
      .ram_en(mtr_cfg_en),
      .ram_we(mtr_cfg_we),
      .ram_addr(mtr_cfg_addr),
      .ram_wdata(mtr_cfg_wdata),
      .ram_rdata(mtr_cfg_rdata)
  );

  // State memory
  assign mtr_st_rd_en   = mtr_touch_r;
  assign mtr_st_wr_en   = mtr_init_en || mtr_touch_w;
  assign mtr_st_wr_addr = mtr_init_en ? mtr_init_index : mtr_index_w;

  dem_ram_tp #(
      .DEPTH(SFU_MTR_ENTRIES),
      .WIDTH(SFU_ST_BITS)
  ) u_state_ram (
      .clk(clk),
      .rst_n(rst_n),
      .ram_rd_en(mtr_st_rd_en),
      .ram_rd_addr(mtr_index_r),
      .ram_rd_data(mtr_st_rdata),
      .ram_wr_en(mtr_st_wr_en),
      .ram_wr_addr(mtr_st_wr_addr),
      .ram_wr_data(mtr_st_wdata)
  );

  // _r to _q
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mtr_op_q <= SFU_MTR_OP_NONE;
      mtr_select_q <= {HISTORY{1'b0}};
      mtr_distance_q <= {SFU_FWD_BITS{1'b0}};
    end else begin
      mtr_op_q <= mtr_op_r;
      mtr_select_q <= mtr_select_next_r;
      mtr_distance_q <= distance_of(mtr_select_next_r);
    end
  end

  always @(posedge clk) begin
    mtr_index_q <= mtr_index_r;
    mtr_length_q <= mtr_length_r;
    mtr_color_q <= mtr_color_r;
    mtr_now_q <= mtr_now_r;
    mtr_fill_q <= mtr_fill_r;
    mtr_new_cfg_q <= mtr_new_cfg_r;
  end

  // Configuration
  assign mtr_cfg_q = (mtr_op_q == SFU_MTR_OP_SET) ? mtr_new_cfg_q : mtr_cfg_rdata;

  // Elapsed time
  // Every slot on a meter sets its timestamp to its own now, so an older slot
  // still in flight at distance d means exactly d cycles have elapsed. Else we
  // subtract the stored timestamp in halves, with the high half formed for
  // both borrows of the low one, so the read data meets half a carry chain.
  assign mtr_ts_q = mtr_st_rdata[SFU_ST_TS_LSB+:SFU_TS_BITS];
  assign mtr_elapsed_low_q = {1'b1, mtr_now_q[TS_LOW_BITS-1:0]} - {1'b0, mtr_ts_q[TS_LOW_BITS-1:0]};
  assign mtr_elapsed_high_q = mtr_now_q[SFU_TS_BITS-1:TS_LOW_BITS] -
      mtr_ts_q[SFU_TS_BITS-1:TS_LOW_BITS];
  assign mtr_elapsed_high_less_q = mtr_now_q[SFU_TS_BITS-1:TS_LOW_BITS] +
      ~mtr_ts_q[SFU_TS_BITS-1:TS_LOW_BITS];
  assign mtr_elapsed_q = (mtr_distance_q != {SFU_FWD_BITS{1'b0}}) ?
      {{(SFU_TS_BITS - SFU_FWD_BITS) {1'b0}}, mtr_distance_q} : {
    mtr_elapsed_low_q[TS_LOW_BITS] ? mtr_elapsed_high_q : mtr_elapsed_high_less_q,
    mtr_elapsed_low_q[TS_LOW_BITS-1:0]
  };

  assign mtr_stored_q[LOOP_TC_LSB+:TOKEN_BITS] = mtr_st_rdata[SFU_ST_TC_LSB+:TOKEN_BITS];
  assign mtr_stored_q[LOOP_TP_LSB+:TOKEN_BITS] = mtr_st_rdata[SFU_ST_TP_LSB+:TOKEN_BITS];
  assign mtr_stored_q[LOOP_ENABLED_BIT] = mtr_st_rdata[SFU_ST_ENABLED_BIT];

  // _q to _m1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mtr_op_m1 <= SFU_MTR_OP_NONE;
      mtr_select_m1 <= {HISTORY{1'b0}};
    end else begin
      mtr_op_m1 <= mtr_op_q;
      mtr_select_m1 <= mtr_select_q;
    end
  end

  always @(posedge clk) begin
    mtr_index_m1 <= mtr_index_q;
    mtr_length_m1 <= mtr_length_q;
    mtr_color_m1 <= mtr_color_q;
    mtr_now_m1 <= mtr_now_q;
    mtr_fill_m1 <= mtr_fill_q;
    mtr_cfg_m1 <= mtr_cfg_q;
    mtr_stored_m1 <= mtr_stored_q;
  end

  // Refills and their differences, _m1 to _m3
  // With A the refill, N the length and B the burst in tokens, the loop needs
  // T + A and T + (A - N), and compares T with N - A and B - A. min(T + A, B)
  // < N exactly when T + A < N or B < N, so the compare with N does not wait
  // for the clamp.
  assign mtr_need_m3 = length_tokens(mtr_length_m3);
  assign mtr_cbs_m3  = burst_tokens(mtr_cfg_m3[SFU_CFG_CBS_LSB+:SFU_BURST_BITS]);
  assign mtr_pbs_m3  = burst_tokens(mtr_cfg_m3[SFU_CFG_PBS_LSB+:SFU_BURST_BITS]);

  dem_sfu_mtr_mul u_mul_c (
      .clk(clk),
      .mul_rate_q(mtr_cfg_q[SFU_CFG_CIR_LSB+:SFU_RATE_BITS]),
      .mul_elapsed_q(mtr_elapsed_q),
      .mul_need_m3(mtr_need_m3),
      .mul_burst_m3(mtr_cbs_m3),
      .mul_gain_m3(mtr_gain_c_m3),
      .mul_gain_less_need_m3(mtr_gain_less_need_c_m3),
      .mul_gain_less_burst_m3(mtr_gain_less_burst_c_m3)
  );

  dem_sfu_mtr_mul u_mul_p (
      .clk(clk),
      .mul_rate_q(mtr_cfg_q[SFU_CFG_PIR_LSB+:SFU_RATE_BITS]),
      .mul_elapsed_q(mtr_elapsed_q),
      .mul_need_m3(mtr_need_m3),
      .mul_burst_m3(mtr_pbs_m3),
      .mul_gain_m3(mtr_gain_p_m3),
      .mul_gain_less_need_m3(mtr_gain_less_need_p_m3),
      .mul_gain_less_burst_m3(mtr_gain_less_burst_p_m3)
  );

  // _m1 to _m2 to _m3
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mtr_op_m2 <= SFU_MTR_OP_NONE;
      mtr_select_m2 <= {HISTORY{1'b0}};
      mtr_op_m3 <= SFU_MTR_OP_NONE;
      mtr_select_m3 <= {HISTORY{1'b0}};
    end else begin
      mtr_op_m2 <= mtr_op_m1;
      mtr_select_m2 <= mtr_select_m1;
      mtr_op_m3 <= mtr_op_m2;
      mtr_select_m3 <= mtr_select_m2;
    end
  end

  always @(posedge clk) begin
    mtr_index_m2 <= mtr_index_m1;
    mtr_length_m2 <= mtr_length_m1;
    mtr_color_m2 <= mtr_color_m1;
    mtr_now_m2 <= mtr_now_m1;
    mtr_fill_m2 <= mtr_fill_m1;
    mtr_cfg_m2 <= mtr_cfg_m1;
    mtr_stored_m2 <= mtr_stored_m1;
    mtr_index_m3 <= mtr_index_m2;
    mtr_length_m3 <= mtr_length_m2;
    mtr_color_m3 <= mtr_color_m2;
    mtr_now_m3 <= mtr_now_m2;
    mtr_fill_m3 <= mtr_fill_m2;
    mtr_cfg_m3 <= mtr_cfg_m2;
    mtr_stored_m3 <= mtr_stored_m2;
  end

  // Loop decode at _m3
  // The history select goes to _l one-hot with a bit for the memory word, in
  // one copy for each bucket. Everything of the color and the debit that does
  // not hang on the tokens is decided here.
  assign mtr_select_all_m3 = {mtr_select_m3, mtr_touch_m3 && (mtr_select_m3 == {HISTORY{1'b0}})};
  assign mtr_metered_m3 = (mtr_op_m3 == SFU_MTR_OP_PACKET) && mtr_cfg_m3[SFU_CFG_ENABLE_BIT];
  assign mtr_aware_red_m3 = mtr_cfg_m3[SFU_CFG_AWARE_BIT] && (mtr_color_m3 >= SFU_RED);
  assign mtr_aware_yellow_m3 = mtr_cfg_m3[SFU_CFG_AWARE_BIT] && (mtr_color_m3 == SFU_YELLOW);
  assign mtr_burst_short_c_m3 = (mtr_cbs_m3 < mtr_need_m3);
  assign mtr_burst_short_p_m3 = (mtr_pbs_m3 < mtr_need_m3);

  // _m3 to _l
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mtr_op_l <= SFU_MTR_OP_NONE;
      mtr_select_c_l <= {SELECT_BITS{1'b0}};
      mtr_select_p_l <= {SELECT_BITS{1'b0}};
      mtr_metered_l <= 1'b0;
      mtr_set_fill_l <= 1'b0;
      mtr_set_enable_l <= 1'b0;
    end else begin
      mtr_op_l <= mtr_op_m3;
      mtr_select_c_l <= mtr_select_all_m3;
      mtr_select_p_l <= mtr_select_all_m3;
      mtr_metered_l <= mtr_metered_m3;
      mtr_set_fill_l <= mtr_set_m3 && mtr_fill_m3;
      mtr_set_enable_l <= mtr_set_m3 && mtr_cfg_m3[SFU_CFG_ENABLE_BIT];
    end
  end

  always @(posedge clk) begin
    mtr_index_l <= mtr_index_m3;
    mtr_now_l <= mtr_now_m3;
    mtr_cfg_l <= mtr_cfg_m3;
    mtr_stored_l <= mtr_stored_m3;
    mtr_aware_red_l <= mtr_aware_red_m3;
    mtr_aware_yellow_l <= mtr_aware_yellow_m3;
    mtr_debit_p_ok_l <= mtr_metered_m3 && !mtr_aware_red_m3 && !mtr_burst_short_p_m3;
    mtr_debit_c_ok_l <= mtr_metered_m3 && !mtr_aware_red_m3 && !mtr_burst_short_p_m3 &&
        !mtr_aware_yellow_m3 && !mtr_burst_short_c_m3;
    mtr_gain_c_l <= mtr_gain_c_m3;
    mtr_gain_p_l <= mtr_gain_p_m3;
    mtr_gain_less_need_c_l <= mtr_gain_less_need_c_m3;
    mtr_gain_less_need_p_l <= mtr_gain_less_need_p_m3;
    mtr_gain_less_burst_c_l <= mtr_gain_less_burst_c_m3;
    mtr_gain_less_burst_p_l <= mtr_gain_less_burst_p_m3;
    mtr_burst_less_need_c_l <= mtr_cbs_m3 - mtr_need_m3;
    mtr_burst_less_need_p_l <= mtr_pbs_m3 - mtr_need_m3;
    mtr_burst_short_c_l <= mtr_burst_short_c_m3;
    mtr_burst_short_p_l <= mtr_burst_short_p_m3;
  end

  // State select: the history entry of the youngest older slot, or memory
  always @(*) begin
    mtr_tc_l = {TOKEN_BITS{mtr_select_c_l[0]}} & mtr_stored_l[LOOP_TC_LSB+:TOKEN_BITS];
    mtr_tp_l = {TOKEN_BITS{mtr_select_p_l[0]}} & mtr_stored_l[LOOP_TP_LSB+:TOKEN_BITS];
    mtr_enabled_l = mtr_select_c_l[0] && mtr_stored_l[LOOP_ENABLED_BIT];
    for (entry = 1; entry <= HISTORY; entry = entry + 1) begin
      mtr_tc_l = mtr_tc_l | ({TOKEN_BITS{mtr_select_c_l[entry]}} &
          mtr_history[(entry-1)*LOOP_BITS+LOOP_TC_LSB+:TOKEN_BITS]);
      mtr_tp_l = mtr_tp_l | ({TOKEN_BITS{mtr_select_p_l[entry]}} &
          mtr_history[(entry-1)*LOOP_BITS+LOOP_TP_LSB+:TOKEN_BITS]);
      mtr_enabled_l = mtr_enabled_l ||
          (mtr_select_c_l[entry] && mtr_history[(entry-1)*LOOP_BITS+LOOP_ENABLED_BIT]);
    end
  end

  assign mtr_cbs_l = burst_tokens(mtr_cfg_l[SFU_CFG_CBS_LSB+:SFU_BURST_BITS]);
  assign mtr_pbs_l = burst_tokens(mtr_cfg_l[SFU_CFG_PBS_LSB+:SFU_BURST_BITS]);
  assign mtr_enable_l = mtr_cfg_l[SFU_CFG_ENABLE_BIT];

  // Loop adds
  assign mtr_refill_c_l = mtr_tc_l + mtr_gain_c_l;
  assign mtr_refill_p_l = mtr_tp_l + mtr_gain_p_l;
  assign mtr_left_c_l = mtr_tc_l + mtr_gain_less_need_c_l[TOKEN_BITS-1:0];
  assign mtr_left_p_l = mtr_tp_l + mtr_gain_less_need_p_l[TOKEN_BITS-1:0];

  // Loop compares
  // With D a negative difference, T + D < 0 exactly when T <= ~D, so each
  // decision is a compare with no sum. N - A is below the need, and B - A
  // below the burst, so ~D has zeros above them.
  assign mtr_deficit_c_l = {
    {(TOKEN_BITS - NEED_BITS) {1'b0}}, ~mtr_gain_less_need_c_l[NEED_BITS-1:0]
  };
  assign mtr_deficit_p_l = {
    {(TOKEN_BITS - NEED_BITS) {1'b0}}, ~mtr_gain_less_need_p_l[NEED_BITS-1:0]
  };
  assign mtr_room_c_l = ~mtr_gain_less_burst_c_l[TOKEN_BITS-1:0];
  assign mtr_room_p_l = ~mtr_gain_less_burst_p_l[TOKEN_BITS-1:0];

  // Bucket reaches its burst, or the tokens fall short of the length
  assign mtr_capped_c_l = !mtr_gain_less_burst_c_l[DIFF_BITS-1] || (mtr_tc_l > mtr_room_c_l);
  assign mtr_capped_p_l = !mtr_gain_less_burst_p_l[DIFF_BITS-1] || (mtr_tp_l > mtr_room_p_l);
  assign mtr_short_c_l = mtr_gain_less_need_c_l[DIFF_BITS-1] && (mtr_tc_l <= mtr_deficit_c_l);
  assign mtr_short_p_l = mtr_gain_less_need_p_l[DIFF_BITS-1] && (mtr_tp_l <= mtr_deficit_p_l);

  // Color and debit
  assign mtr_red_l = mtr_aware_red_l || mtr_burst_short_p_l || mtr_short_p_l;
  assign mtr_yellow_l = !mtr_red_l && (mtr_aware_yellow_l || mtr_burst_short_c_l || mtr_short_c_l);
  assign mtr_color_next_l = mtr_red_l ? SFU_RED : mtr_yellow_l ? SFU_YELLOW : SFU_GREEN;
  assign mtr_debit_c_l = mtr_debit_c_ok_l && !mtr_short_c_l && !mtr_short_p_l;
  assign mtr_debit_p_l = mtr_debit_p_ok_l && !mtr_short_p_l;

  // SET with fill, or enabling a disabled meter, starts with full buckets
  assign mtr_fill_all_l = mtr_set_fill_l || (mtr_set_enable_l && !mtr_enabled_l);

  assign mtr_pick_c_l = {mtr_fill_all_l || mtr_capped_c_l, mtr_debit_c_l};
  assign mtr_pick_p_l = {mtr_fill_all_l || mtr_capped_p_l, mtr_debit_p_l};

  always @(*) begin
    case (mtr_pick_c_l)
      PICK_REFILL: mtr_tc_next_l = mtr_refill_c_l;
      PICK_REFILL_DEBIT: mtr_tc_next_l = mtr_left_c_l;
      PICK_BURST: mtr_tc_next_l = mtr_cbs_l;
      PICK_BURST_DEBIT: mtr_tc_next_l = mtr_burst_less_need_c_l;
    endcase
  end

  always @(*) begin
    case (mtr_pick_p_l)
      PICK_REFILL: mtr_tp_next_l = mtr_refill_p_l;
      PICK_REFILL_DEBIT: mtr_tp_next_l = mtr_left_p_l;
      PICK_BURST: mtr_tp_next_l = mtr_pbs_l;
      PICK_BURST_DEBIT: mtr_tp_next_l = mtr_burst_less_need_p_l;
    endcase
  end

  assign mtr_enabled_next_l = mtr_set_l ? mtr_enable_l : mtr_enabled_l;
  assign mtr_loop_next_l = {mtr_enabled_next_l, mtr_tp_next_l, mtr_tc_next_l};

  // _l to _w
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mtr_op_w <= SFU_MTR_OP_NONE;
      mtr_metered_w <= 1'b0;
      mtr_color_w <= SFU_GREEN;
    end else begin
      mtr_op_w <= mtr_op_l;
      mtr_metered_w <= mtr_metered_l;
      mtr_color_w <= mtr_metered_l ? mtr_color_next_l : SFU_GREEN;
    end
  end

  always @(posedge clk) begin
    mtr_index_w <= mtr_index_l;
    mtr_now_w   <= mtr_now_l;
    mtr_cfg_w   <= mtr_cfg_l;
    mtr_history <= {mtr_history[(HISTORY-1)*LOOP_BITS-1:0], mtr_loop_next_l};
  end

  // Write-back
  assign mtr_loop_w = mtr_history[LOOP_BITS-1:0];
  assign mtr_tc_w   = mtr_loop_w[LOOP_TC_LSB+:TOKEN_BITS];
  assign mtr_tp_w   = mtr_loop_w[LOOP_TP_LSB+:TOKEN_BITS];

  always @(*) begin
    mtr_st_wdata = {SFU_ST_BITS{1'b0}};
    if (!mtr_init_en) begin
      mtr_st_wdata[SFU_ST_TS_LSB+:SFU_TS_BITS] = mtr_now_w;
      mtr_st_wdata[SFU_ST_TC_LSB+:TOKEN_BITS] = mtr_tc_w;
      mtr_st_wdata[SFU_ST_TP_LSB+:TOKEN_BITS] = mtr_tp_w;
      mtr_st_wdata[SFU_ST_ENABLED_BIT] = mtr_loop_w[LOOP_ENABLED_BIT];
    end
  end

endmodule
