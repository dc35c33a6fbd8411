// Counter pipeline: a packet and a byte count per index in a two-port memory
// that a slot reads at _r and writes back at _w. Six older slots may still be
// on their way to the write port when a slot reads, so at _r we compare its
// index with theirs and carry the distance of the youngest match to _l. There
// the state is taken from the history of the last six loop results at that
// distance, or from the memory word when nothing matched, and the loop result
// becomes both the write data and the newest history entry.
module dem_sfu_ctr (
    clk,
    rst_n,
    ctr_init_en,
    ctr_init_index,
    ctr_op_a,
    ctr_index_a,
    ctr_length_a,
    ctr_packets_a,
    ctr_bytes_a,
    ctr_packets_w,
    ctr_bytes_w
);
  `include "dem_sfu_defs.vh"

  input wire clk;
  input wire rst_n;
  // init sweep
  input wire ctr_init_en;
  input wire [SFU_CTR_INDEX_BITS-1:0] ctr_init_index;
  // slot at _a
  input wire [SFU_CTR_OP_BITS-1:0] ctr_op_a;
  input wire [SFU_CTR_INDEX_BITS-1:0] ctr_index_a;
  input wire [SFU_LEN_BITS-1:0] ctr_length_a;
  input wire [SFU_PKT_BITS-1:0] ctr_packets_a;
  input wire [SFU_BYTE_BITS-1:0] ctr_bytes_a;
  // state before the slot's own change (_w)
  output wire [SFU_PKT_BITS-1:0] ctr_packets_w;
  output wire [SFU_BYTE_BITS-1:0] ctr_bytes_w;

  localparam integer WORD_BITS = SFU_CTR_WORD_BITS;
  localparam integer BYTE_LSB = SFU_PKT_BITS;

  // The loop adds in a narrow low field as wide as the length and selects the
  // high field or its increment on the low carry, so no full-width carry chain
  // follows the history mux.
  localparam integer LOW_BITS = SFU_LEN_BITS;
  localparam integer PKT_HIGH_BITS = SFU_PKT_BITS - LOW_BITS;
  localparam integer BYTE_HIGH_BITS = SFU_BYTE_BITS - LOW_BITS;
  localparam [LOW_BITS:0] LOW_ONE = {{LOW_BITS{1'b0}}, 1'b1};

  // History select: bit 0 picks the memory word, bit d the loop result of
  // the slot d ahead
  localparam integer SELECT_BITS = SFU_FWD_DEPTH + 1;

  integer stage;
  integer entry;
  integer compare;
  integer decode;
  integer pick;

  // Slot pipeline, indexed by stage
  reg [SFU_STAGE_W:SFU_STAGE_R] ctr_touch;
  reg [SFU_CTR_OP_BITS-1:0] ctr_op_stage[SFU_STAGE_R:SFU_STAGE_M3];
  reg [SFU_FWD_BITS-1:0] ctr_distance_stage[SFU_STAGE_Q:SFU_STAGE_M3];
  reg [SFU_CTR_INDEX_BITS-1:0] ctr_index_stage[SFU_STAGE_R:SFU_STAGE_W];
  reg [SFU_LEN_BITS-1:0] ctr_length_stage[SFU_STAGE_R:SFU_STAGE_L];
  reg [WORD_BITS-1:0] ctr_data_stage[SFU_STAGE_R:SFU_STAGE_L];
  reg [WORD_BITS-1:0] ctr_word_stage[SFU_STAGE_M1:SFU_STAGE_L];

  // Read stage
  wire ctr_touch_a;
  wire [SFU_CTR_INDEX_BITS-1:0] ctr_index_r;
  reg [SFU_FWD_BITS-1:0] ctr_distance_r;
  wire ctr_ram_rd_en;
  wire [SFU_CTR_INDEX_BITS-1:0] ctr_ram_rd_addr;
  wire [WORD_BITS-1:0] ctr_word_q;

  // Decode for the loop
  wire [SFU_CTR_OP_BITS-1:0] ctr_op_m3;
  wire [SFU_FWD_BITS-1:0] ctr_distance_m3;
  reg [SELECT_BITS-1:0] ctr_select_m3;

  // Loop stage
  reg [SELECT_BITS-1:0] ctr_select_l;
  reg ctr_add_l;
  reg ctr_keep_l;
  reg ctr_load_l;
  reg [WORD_BITS-1:0] ctr_state_l;
  wire [SFU_LEN_BITS-1:0] ctr_length_l;
  wire [LOW_BITS:0] ctr_packets_low_l;
  wire [PKT_HIGH_BITS-1:0] ctr_packets_high_l;
  wire [PKT_HIGH_BITS-1:0] ctr_packets_up_l;
  wire [LOW_BITS:0] ctr_bytes_low_l;
  wire [BYTE_HIGH_BITS-1:0] ctr_bytes_high_l;
  wire [BYTE_HIGH_BITS-1:0] ctr_bytes_up_l;
  wire [WORD_BITS-1:0] ctr_sum_l;
  wire [WORD_BITS-1:0] ctr_loop_l;

  // Loop history; entry 1 is also the write data at _w
  reg [WORD_BITS-1:0] ctr_history[1:SFU_FWD_DEPTH];
  reg [WORD_BITS-1:0] ctr_state_w;

  // Write port
  wire ctr_ram_wr_en;
  wire [SFU_CTR_INDEX_BITS-1:0] ctr_ram_wr_addr;
  wire [WORD_BITS-1:0] ctr_ram_wr_data;

  // Every op but NONE reads, writes back and counts for forwarding
  assign ctr_touch_a = (ctr_op_a == SFU_CTR_OP_ADD) || (ctr_op_a == SFU_CTR_OP_READ) ||
      (ctr_op_a == SFU_CTR_OP_CLEAR) || (ctr_op_a == SFU_CTR_OP_WRITE);

  // Control pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctr_touch <= {(SFU_STAGE_W - SFU_STAGE_R + 1) {1'b0}};
      for (stage = SFU_STAGE_R; stage <= SFU_STAGE_M3; stage = stage + 1) begin
        ctr_op_stage[stage] <= SFU_CTR_OP_NONE;
      end
      for (stage = SFU_STAGE_Q; stage <= SFU_STAGE_M3; stage = stage + 1) begin
        ctr_distance_stage[stage] <= {SFU_FWD_BITS{1'b0}};
      end
      ctr_select_l <= {SELECT_BITS{1'b0}};
      ctr_add_l <= 1'b0;
      ctr_keep_l <= 1'b0;
      ctr_load_l <= 1'b0;
    end else begin
      ctr_touch <= {ctr_touch[SFU_STAGE_W-1:SFU_STAGE_R], ctr_touch_a};
      ctr_op_stage[SFU_STAGE_R] <= ctr_op_a;
      for (stage = SFU_STAGE_R + 1; stage <= SFU_STAGE_M3; stage = stage + 1) begin
        ctr_op_stage[stage] <= ctr_op_stage[stage-1];
      end
      ctr_distance_stage[SFU_STAGE_Q] <= ctr_distance_r;
      for (stage = SFU_STAGE_Q + 1; stage <= SFU_STAGE_M3; stage = stage + 1) begin
        ctr_distance_stage[stage] <= ctr_distance_stage[stage-1];
      end
      ctr_select_l <= ctr_select_m3;
      ctr_add_l <= (ctr_op_m3 == SFU_CTR_OP_ADD);
      ctr_keep_l <= (ctr_op_m3 == SFU_CTR_OP_READ);
      ctr_load_l <= (ctr_op_m3 == SFU_CTR_OP_WRITE);
    end
  end

  // Data pipeline
  always @(posedge clk) begin
    ctr_index_stage[SFU_STAGE_R]  <= ctr_index_a;
    ctr_length_stage[SFU_STAGE_R] <= ctr_length_a;
    ctr_data_stage[SFU_STAGE_R]   <= {ctr_bytes_a, ctr_packets_a};
    for (stage = SFU_STAGE_R + 1; stage <= SFU_STAGE_W; stage = stage + 1) begin
      ctr_index_stage[stage] <= ctr_index_stage[stage-1];
    end
    for (stage = SFU_STAGE_R + 1; stage <= SFU_STAGE_L; stage = stage + 1) begin
      ctr_length_stage[stage] <= ctr_length_stage[stage-1];
      ctr_data_stage[stage]   <= ctr_data_stage[stage-1];
    end
    ctr_word_stage[SFU_STAGE_M1] <= ctr_word_q;
    for (stage = SFU_STAGE_M1 + 1; stage <= SFU_STAGE_L; stage = stage + 1) begin
      ctr_word_stage[stage] <= ctr_word_stage[stage-1];
    end
  end

  // Index compare at _r
  // The slot at _w counts too, because the memory returns the old word when
  // it is read at the address being written in the same cycle.
  assign ctr_index_r = ctr_index_stage[SFU_STAGE_R];

  always @* begin
    ctr_distance_r = {SFU_FWD_BITS{1'b0}};
    for (compare = SFU_FWD_DEPTH; compare >= 1; compare = compare - 1) begin
      if (ctr_touch[SFU_STAGE_R] && ctr_touch[SFU_STAGE_R+compare] &&
          (ctr_index_stage[SFU_STAGE_R+compare] == ctr_index_r)) begin
        ctr_distance_r = compare[SFU_FWD_BITS-1:0];
      end
    end
  end

  // Counter memory
  assign ctr_ram_rd_en   = ctr_touch[SFU_STAGE_R];
  assign ctr_ram_rd_addr = ctr_index_r;
  assign ctr_ram_wr_en   = ctr_init_en || ctr_touch[SFU_STAGE_W];
  assign ctr_ram_wr_addr = ctr_init_en ? ctr_init_index : ctr_index_stage[SFU_STAGE_W];
  assign ctr_ram_wr_data = {WORD_BITS{!ctr_init_en}} & ctr_history[1];

  dem_ram_tp #(
      .DEPTH(SFU_CTR_ENTRIES),
      .WIDTH(WORD_BITS)
  ) u_ram (
      .clk(clk),
      .rst_n(rst_n),
      .ram_rd_en(ctr_ram_rd_en),
      .ram_rd_addr(ctr_ram_rd_addr),
      .ram_rd_data(ctr_word_q),
      .ram_wr_en(ctr_ram_wr_en),
      .ram_wr_addr(ctr_ram_wr_addr),
      .ram_wr_data(ctr_ram_wr_data)
  );

  // Loop decode at _m3
  // The distance and the op go to _l one-hot, to keep the decode out of the
  // loop.
  assign ctr_op_m3 = ctr_op_stage[SFU_STAGE_M3];
  assign ctr_distance_m3 = ctr_distance_stage[SFU_STAGE_M3];

  always @* begin
    ctr_select_m3 = {SELECT_BITS{1'b0}};
    for (decode = 0; decode <= SFU_FWD_DEPTH; decode = decode + 1) begin
      if (ctr_distance_m3 == decode[SFU_FWD_BITS-1:0]) begin
        ctr_select_m3[decode] = ctr_touch[SFU_STAGE_M3];
      end
    end
  end

  // History mux
  always @* begin
    ctr_state_l = {WORD_BITS{ctr_select_l[0]}} & ctr_word_stage[SFU_STAGE_L];
    for (pick = 1; pick <= SFU_FWD_DEPTH; pick = pick + 1) begin
      ctr_state_l = ctr_state_l | ({WORD_BITS{ctr_select_l[pick]}} & ctr_history[pick]);
    end
  end

  // Counter adds
  assign ctr_length_l = ctr_length_stage[SFU_STAGE_L];
  assign ctr_packets_low_l = {1'b0, ctr_state_l[LOW_BITS-1:0]} + LOW_ONE;
  assign ctr_packets_high_l = ctr_state_l[SFU_PKT_BITS-1:LOW_BITS];
  assign ctr_packets_up_l = ctr_packets_high_l + 1'b1;
  assign ctr_bytes_low_l = {1'b0, ctr_state_l[BYTE_LSB+:LOW_BITS]} + {1'b0, ctr_length_l};
  assign ctr_bytes_high_l = ctr_state_l[WORD_BITS-1:BYTE_LSB+LOW_BITS];
  assign ctr_bytes_up_l = ctr_bytes_high_l + 1'b1;
  assign ctr_sum_l = {
    ctr_bytes_low_l[LOW_BITS] ? ctr_bytes_up_l : ctr_bytes_high_l,
    ctr_bytes_low_l[LOW_BITS-1:0],
    ctr_packets_low_l[LOW_BITS] ? ctr_packets_up_l : ctr_packets_high_l,
    ctr_packets_low_l[LOW_BITS-1:0]
  };

  // Result select; CLEAR leaves it zero
  assign ctr_loop_l = ({WORD_BITS{ctr_add_l}} & ctr_sum_l) |
      ({WORD_BITS{ctr_keep_l}} & ctr_state_l) |
      ({WORD_BITS{ctr_load_l}} & ctr_data_stage[SFU_STAGE_L]);

  // Loop history and read result
  always @(posedge clk) begin
    ctr_history[1] <= ctr_loop_l;
    for (entry = 2; entry <= SFU_FWD_DEPTH; entry = entry + 1) begin
      ctr_history[entry] <= ctr_history[entry-1];
    end
    ctr_state_w <= ctr_state_l;
  end

  assign ctr_packets_w = ctr_state_w[SFU_PKT_BITS-1:0];
  assign ctr_bytes_w   = ctr_state_w[WORD_BITS-1:BYTE_LSB];

endmodule
