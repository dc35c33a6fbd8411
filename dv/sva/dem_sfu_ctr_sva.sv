// Checks for the counter pipeline
module dem_sfu_ctr_sva (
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
    ctr_bytes_w,
    ctr_touch,
    ctr_op_m3,
    ctr_distance_m3,
    ctr_select_l,
    ctr_add_l,
    ctr_keep_l,
    ctr_load_l,
    ctr_state_l,
    ctr_loop_l,
    ctr_ram_rd_en,
    ctr_ram_rd_addr,
    ctr_ram_wr_en,
    ctr_ram_wr_addr,
    ctr_ram_wr_data
);
  `include "dem_sfu_defs.vh"

  localparam integer WORD_BITS = SFU_CTR_WORD_BITS;
  localparam integer SELECT_BITS = SFU_FWD_DEPTH + 1;

  // Our own copy of the slots, from _r to the oldest slot that a slot at _l
  // can take its state from
  localparam integer LAST_STAGE = SFU_STAGE_L + SFU_FWD_DEPTH;

  input logic clk;
  input logic rst_n;
  input logic ctr_init_en;
  input logic [SFU_CTR_INDEX_BITS-1:0] ctr_init_index;
  input logic [SFU_CTR_OP_BITS-1:0] ctr_op_a;
  input logic [SFU_CTR_INDEX_BITS-1:0] ctr_index_a;
  input logic [SFU_LEN_BITS-1:0] ctr_length_a;
  input logic [SFU_PKT_BITS-1:0] ctr_packets_a;
  input logic [SFU_BYTE_BITS-1:0] ctr_bytes_a;
  input logic [SFU_PKT_BITS-1:0] ctr_packets_w;
  input logic [SFU_BYTE_BITS-1:0] ctr_bytes_w;
  input logic [SFU_STAGE_W:SFU_STAGE_R] ctr_touch;
  input logic [SFU_CTR_OP_BITS-1:0] ctr_op_m3;
  input logic [SFU_FWD_BITS-1:0] ctr_distance_m3;
  input logic [SELECT_BITS-1:0] ctr_select_l;
  input logic ctr_add_l;
  input logic ctr_keep_l;
  input logic ctr_load_l;
  input logic [WORD_BITS-1:0] ctr_state_l;
  input logic [WORD_BITS-1:0] ctr_loop_l;
  input logic ctr_ram_rd_en;
  input logic [SFU_CTR_INDEX_BITS-1:0] ctr_ram_rd_addr;
  input logic ctr_ram_wr_en;
  input logic [SFU_CTR_INDEX_BITS-1:0] ctr_ram_wr_addr;
  input logic [WORD_BITS-1:0] ctr_ram_wr_data;

  // Next state of one op, with the counts wrapping at their widths
  function automatic logic [WORD_BITS-1:0] next_word(
      input logic [SFU_CTR_OP_BITS-1:0] op, input logic [WORD_BITS-1:0] state,
      input logic [SFU_LEN_BITS-1:0] length, input logic [WORD_BITS-1:0] data);
    logic [ SFU_PKT_BITS-1:0] packets;
    logic [SFU_BYTE_BITS-1:0] bytes;
    packets = state[SFU_PKT_BITS-1:0];
    bytes   = state[WORD_BITS-1:SFU_PKT_BITS];
    case (op)
      SFU_CTR_OP_ADD: next_word = {bytes + SFU_BYTE_BITS'(length), packets + 1'b1};
      SFU_CTR_OP_CLEAR: next_word = '0;
      SFU_CTR_OP_WRITE: next_word = data;
      default: next_word = state;
    endcase
  endfunction

  function automatic logic op_touches(input logic [SFU_CTR_OP_BITS-1:0] op);
    op_touches = (op == SFU_CTR_OP_ADD) || (op == SFU_CTR_OP_READ) ||
        (op == SFU_CTR_OP_CLEAR) || (op == SFU_CTR_OP_WRITE);
  endfunction

  // Slot copy, indexed by stage
  logic [SFU_CTR_OP_BITS-1:0] slot_op[SFU_STAGE_R:LAST_STAGE];
  logic [SFU_CTR_INDEX_BITS-1:0] slot_index[SFU_STAGE_R:LAST_STAGE];
  logic [SFU_LEN_BITS-1:0] slot_length[SFU_STAGE_R:SFU_STAGE_L];
  logic [WORD_BITS-1:0] slot_data[SFU_STAGE_R:SFU_STAGE_L];
  logic [LAST_STAGE:SFU_STAGE_R] slot_touch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = SFU_STAGE_R; stage <= LAST_STAGE; stage++) begin
        slot_op[stage] <= SFU_CTR_OP_NONE;
      end
      slot_touch <= '0;
    end else begin
      slot_op[SFU_STAGE_R] <= ctr_op_a;
      slot_touch[SFU_STAGE_R] <= op_touches(ctr_op_a);
      for (int stage = SFU_STAGE_R + 1; stage <= LAST_STAGE; stage++) begin
        slot_op[stage] <= slot_op[stage-1];
        slot_touch[stage] <= slot_touch[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    slot_index[SFU_STAGE_R]  <= ctr_index_a;
    slot_length[SFU_STAGE_R] <= ctr_length_a;
    slot_data[SFU_STAGE_R]   <= {ctr_bytes_a, ctr_packets_a};
    for (int stage = SFU_STAGE_R + 1; stage <= LAST_STAGE; stage++) begin
      slot_index[stage] <= slot_index[stage-1];
    end
    for (int stage = SFU_STAGE_R + 1; stage <= SFU_STAGE_L; stage++) begin
      slot_length[stage] <= slot_length[stage-1];
      slot_data[stage]   <= slot_data[stage-1];
    end
  end

  // Slot at _l
  logic touch_l;
  logic [SFU_CTR_OP_BITS-1:0] op_l;
  logic [SFU_CTR_INDEX_BITS-1:0] index_l;
  logic [WORD_BITS-1:0] expected_loop_l;

  assign touch_l = slot_touch[SFU_STAGE_L];
  assign op_l = slot_op[SFU_STAGE_L];
  assign index_l = slot_index[SFU_STAGE_L];
  assign expected_loop_l = next_word(
      op_l, ctr_state_l, slot_length[SFU_STAGE_L], slot_data[SFU_STAGE_L]
  );

  // Shadow of every counter, zeroed by the init sweep and updated in slot
  // order with the unit's own loop result
  logic [WORD_BITS-1:0] shadow_words[SFU_CTR_ENTRIES];
  logic shadow_zeroed[SFU_CTR_ENTRIES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < SFU_CTR_ENTRIES; index++) begin
        shadow_zeroed[index] <= 1'b0;
      end
    end else begin
      if (ctr_init_en) begin
        shadow_zeroed[ctr_init_index] <= 1'b1;
        shadow_words[ctr_init_index]  <= '0;
      end
      if (touch_l) begin
        shadow_words[index_l] <= ctr_loop_l;
      end
    end
  end

  // Counter model, zeroed by the init sweep and stepped in slot order from
  // the slots as they enter the unit. Each slot carries its counts before and
  // after its own change to _w.
  logic [WORD_BITS-1:0] model_words[SFU_CTR_ENTRIES];
  logic model_zeroed[SFU_CTR_ENTRIES];
  logic touch_a;
  logic [WORD_BITS-1:0] model_before_a;
  logic [WORD_BITS-1:0] model_after_a;
  logic [SFU_STAGE_W:SFU_STAGE_R] model_known;
  logic [WORD_BITS-1:0] model_before[SFU_STAGE_R:SFU_STAGE_W];
  logic [WORD_BITS-1:0] model_after[SFU_STAGE_R:SFU_STAGE_W];

  assign touch_a = op_touches(ctr_op_a);
  assign model_before_a = model_words[ctr_index_a];
  assign model_after_a = next_word(
      ctr_op_a, model_before_a, ctr_length_a, {ctr_bytes_a, ctr_packets_a}
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < SFU_CTR_ENTRIES; index++) begin
        model_zeroed[index] <= 1'b0;
      end
      model_known <= '0;
    end else begin
      if (ctr_init_en) begin
        model_zeroed[ctr_init_index] <= 1'b1;
        model_words[ctr_init_index]  <= '0;
      end
      if (touch_a) begin
        model_words[ctr_index_a] <= model_after_a;
      end
      model_known <= {model_known[SFU_STAGE_W-1:SFU_STAGE_R], touch_a && model_zeroed[ctr_index_a]};
    end
  end

  always_ff @(posedge clk) begin
    model_before[SFU_STAGE_R] <= model_before_a;
    model_after[SFU_STAGE_R]  <= model_after_a;
    for (int stage = SFU_STAGE_R + 1; stage <= SFU_STAGE_W; stage++) begin
      model_before[stage] <= model_before[stage-1];
      model_after[stage]  <= model_after[stage-1];
    end
  end

  // Forwarding distance: the youngest older slot on the same index among the
  // six that had not written when this slot read
  logic [SFU_FWD_BITS-1:0] expected_distance_l;
  logic [ SELECT_BITS-1:0] expected_select_l;

  always_comb begin
    expected_distance_l = '0;
    for (int distance = SFU_FWD_DEPTH; distance >= 1; distance--) begin
      if (slot_touch[SFU_STAGE_L+distance] && (slot_index[SFU_STAGE_L+distance] == index_l)) begin
        expected_distance_l = SFU_FWD_BITS'(distance);
      end
    end
    expected_select_l = '0;
    if (touch_l) begin
      expected_select_l[expected_distance_l] = 1'b1;
    end
  end

  // Loop result and state of the slot at _w
  logic touch_w;
  logic [SFU_CTR_INDEX_BITS-1:0] index_w;
  logic [WORD_BITS-1:0] loop_w;
  logic [WORD_BITS-1:0] state_w;

  assign touch_w = slot_touch[SFU_STAGE_W];
  assign index_w = slot_index[SFU_STAGE_W];

  always_ff @(posedge clk) begin
    loop_w  <= ctr_loop_l;
    state_w <= ctr_state_l;
  end

  // Slot input
  logic op_legal_a;

  assign op_legal_a = (ctr_op_a == SFU_CTR_OP_NONE) || op_touches(ctr_op_a);

  a_op_code :
  assert property (@(posedge clk) disable iff (!rst_n) op_legal_a)
  else $error("counter op code %0d", $sampled(ctr_op_a));

  a_init_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctr_init_en |-> (ctr_op_a == SFU_CTR_OP_NONE) && (slot_touch[SFU_STAGE_W:SFU_STAGE_R] == '0))
  else $error("counter op in flight during the init sweep");

  a_index_zeroed :
  assert property (@(posedge clk) disable iff (!rst_n) touch_l |-> shadow_zeroed[index_l])
  else $error("counter %0d used before the init sweep cleared it", $sampled(index_l));

  // Control
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        ctr_init_en,
        ctr_op_a,
        ctr_touch,
        ctr_op_m3,
        ctr_distance_m3,
        ctr_select_l,
        ctr_add_l,
        ctr_keep_l,
        ctr_load_l,
        ctr_ram_rd_en,
        ctr_ram_wr_en
      }
  ))
  else $error("counter pipeline control unknown");

  // The distance names the youngest older slot on the same index
  a_distance :
  assert property (@(posedge clk) disable iff (!rst_n) ctr_select_l == expected_select_l)
  else
    $error(
        "counter %0d: history select %b, the youngest match is at distance %0d",
        $sampled(
            index_l
        ),
        $sampled(
            ctr_select_l
        ),
        $sampled(
            expected_distance_l
        )
    );

  // Forwarding and memory path
  a_forward_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      touch_l && shadow_zeroed[index_l] |-> ctr_state_l == shadow_words[index_l])
  else
    $error(
        "counter %0d: state %h at _l, the last result on it is %h",
        $sampled(
            index_l
        ),
        $sampled(
            ctr_state_l
        ),
        $sampled(
            shadow_words[index_l]
        )
    );

  // Slot order: the state at _l is the model's after every earlier slot
  a_state_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_known[SFU_STAGE_L] |-> ctr_state_l == model_before[SFU_STAGE_L])
  else
    $error(
        "counter %0d: state %h at _l, the model holds %h",
        $sampled(
            index_l
        ),
        $sampled(
            ctr_state_l
        ),
        $sampled(
            model_before[SFU_STAGE_L]
        )
    );

  // Loop arithmetic
  a_loop_add :
  assert property (@(posedge clk) disable iff (!rst_n)
      touch_l && (op_l == SFU_CTR_OP_ADD) |-> ctr_loop_l == expected_loop_l)
  else $error("ADD: loop result %h, expected %h", $sampled(ctr_loop_l), $sampled(expected_loop_l));

  a_loop_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      touch_l && (op_l == SFU_CTR_OP_READ) |-> ctr_loop_l == expected_loop_l)
  else $error("READ: loop result %h, expected %h", $sampled(ctr_loop_l), $sampled(expected_loop_l));

  a_loop_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      touch_l && (op_l == SFU_CTR_OP_CLEAR) |-> ctr_loop_l == expected_loop_l)
  else
    $error("CLEAR: loop result %h, expected %h", $sampled(ctr_loop_l), $sampled(expected_loop_l));

  a_loop_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      touch_l && (op_l == SFU_CTR_OP_WRITE) |-> ctr_loop_l == expected_loop_l)
  else
    $error("WRITE: loop result %h, expected %h", $sampled(ctr_loop_l), $sampled(expected_loop_l));

  // Read result
  a_read_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      touch_w |-> {ctr_bytes_w, ctr_packets_w} == state_w)
  else $error("counter result at _w differs from the state selected at _l");

  // Counts against the model: every slot sees the counts left by all earlier
  // slots, and leaves its own change in the memory
  a_result_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_known[SFU_STAGE_W] |-> {ctr_bytes_w, ctr_packets_w} == model_before[SFU_STAGE_W])
  else
    $error(
        "counter %0d: result %h, the model holds %h",
        $sampled(
            index_w
        ),
        $sampled(
            {ctr_bytes_w, ctr_packets_w}
        ),
        $sampled(
            model_before[SFU_STAGE_W]
        )
    );

  a_write_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_known[SFU_STAGE_W] && !ctr_init_en |-> ctr_ram_wr_data == model_after[SFU_STAGE_W])
  else
    $error(
        "counter %0d: written %h, the model holds %h",
        $sampled(
            index_w
        ),
        $sampled(
            ctr_ram_wr_data
        ),
        $sampled(
            model_after[SFU_STAGE_W]
        )
    );

  // Memory ports
  a_read_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctr_ram_rd_en == slot_touch[SFU_STAGE_R] &&
      (!ctr_ram_rd_en || (ctr_ram_rd_addr == slot_index[SFU_STAGE_R])))
  else $error("counter memory read does not follow the slot at _r");

  a_init_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctr_init_en |-> ctr_ram_wr_en && (ctr_ram_wr_addr == ctr_init_index) &&
      (ctr_ram_wr_data == '0))
  else $error("init sweep write of counter %0d missing or not zero", $sampled(ctr_init_index));

  a_write_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      touch_w && !ctr_init_en |-> ctr_ram_wr_en && (ctr_ram_wr_addr == index_w) &&
      (ctr_ram_wr_data == loop_w))
  else $error("counter %0d not written back with its loop result", $sampled(index_w));

  a_write_cause :
  assert property (@(posedge clk) disable iff (!rst_n) ctr_ram_wr_en |-> ctr_init_en || touch_w)
  else $error("counter memory written without a slot or the init sweep");

  // Coverage
  for (genvar distance = 0; distance <= SFU_FWD_DEPTH; distance++) begin : g_distance
    c_distance :
    cover property (@(posedge clk) disable iff (!rst_n) touch_l && ctr_select_l[distance]);
  end

  c_add_carry :
  cover property (@(posedge clk) disable iff (!rst_n)
      touch_l && (op_l == SFU_CTR_OP_ADD) &&
      (ctr_loop_l[SFU_PKT_BITS-1:SFU_LEN_BITS] != ctr_state_l[SFU_PKT_BITS-1:SFU_LEN_BITS]));

  c_clear_forwarded :
  cover property (@(posedge clk) disable iff (!rst_n)
      touch_l && (op_l == SFU_CTR_OP_CLEAR) && !ctr_select_l[0]);

endmodule

bind dem_sfu_ctr dem_sfu_ctr_sva u_dem_sfu_ctr_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ctr_init_en(ctr_init_en),
    .ctr_init_index(ctr_init_index),
    .ctr_op_a(ctr_op_a),
    .ctr_index_a(ctr_index_a),
    .ctr_length_a(ctr_length_a),
    .ctr_packets_a(ctr_packets_a),
    .ctr_bytes_a(ctr_bytes_a),
    .ctr_packets_w(ctr_packets_w),
    .ctr_bytes_w(ctr_bytes_w),
    .ctr_touch(ctr_touch),
    .ctr_op_m3(ctr_op_m3),
    .ctr_distance_m3(ctr_distance_m3),
    .ctr_select_l(ctr_select_l),
    .ctr_add_l(ctr_add_l),
    .ctr_keep_l(ctr_keep_l),
    .ctr_load_l(ctr_load_l),
    .ctr_state_l(ctr_state_l),
    .ctr_loop_l(ctr_loop_l),
    .ctr_ram_rd_en(ctr_ram_rd_en),
    .ctr_ram_rd_addr(ctr_ram_rd_addr),
    .ctr_ram_wr_en(ctr_ram_wr_en),
    .ctr_ram_wr_addr(ctr_ram_wr_addr),
    .ctr_ram_wr_data(ctr_ram_wr_data)
);
