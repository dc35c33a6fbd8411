// Meter pipeline testbench: random slots at the unit's ports, every result
// checked against a model of the meter arithmetic
module tb_sfu_mtr;
  `include "dem_sfu_defs.vh"

  typedef logic [127:0] num_t;

  localparam integer METERS = SFU_MTR_ENTRIES;
  localparam integer T = SFU_TS_BITS;
  localparam integer F = SFU_FRAC_BITS;

  // A slot driven at one falling edge is at _w this many falling edges later
  localparam integer CHECK_DELAY = SFU_STAGE_W - SFU_STAGE_A;

  // Slots of traffic per epoch, and epochs (each begins with reset and sweep)
  localparam integer DEFAULT_SLOTS = (METERS > 64) ? 40000 : 60000;
  localparam integer EPOCHS = 3;
  localparam integer POOL = 6;
  localparam integer MAX_ERRORS = 20;

  localparam num_t TS_SPAN = num_t'(1) << T;
  localparam num_t RATE_MAX = (num_t'(1) << SFU_RATE_BITS) - 1;
  localparam num_t BURST_LIMIT = num_t'(SFU_BURST_MAX);
  localparam num_t LENGTH_MAX = (num_t'(1) << SFU_LEN_BITS) - 1;
  localparam num_t TOKEN_SPAN = num_t'(1) << SFU_TOKEN_BITS;

  // Phases of traffic
  localparam integer PHASE_HOT = 0;
  localparam integer PHASE_SPREAD = 1;
  localparam integer PHASE_CONFIG = 2;
  localparam integer PHASE_GAP = 3;
  localparam integer PHASE_IDLE = 4;
  localparam integer PHASE_EDGE = 5;

  // Boundary cases taken in turn by PHASE_EDGE, and the sequences of each
  // phase
  localparam integer EDGE_CASES = 24;
  localparam integer EDGE_SEQUENCES = 6;

  // Clock and reset
  // Reset is asserted just after time 0, so the unit's asynchronous reset
  // sees an edge whatever order the processes start in.
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  initial #1 rst_n = 1'b0;

  // Unit ports
  logic mtr_init_en = 1'b0;
  logic [SFU_MTR_INDEX_BITS-1:0] mtr_init_index = '0;
  logic [SFU_MTR_OP_BITS-1:0] mtr_op_a = SFU_MTR_OP_NONE;
  logic [SFU_MTR_INDEX_BITS-1:0] mtr_index_a = '0;
  logic [SFU_LEN_BITS-1:0] mtr_length_a = '0;
  logic [SFU_COLOR_BITS-1:0] mtr_color_a = '0;
  logic [SFU_TS_BITS-1:0] mtr_now_a = '0;
  logic mtr_fill_a = 1'b0;
  logic [SFU_CFG_BITS-1:0] mtr_cfg_a = '0;
  wire mtr_metered_w;
  wire [SFU_COLOR_BITS-1:0] mtr_color_w;
  wire [SFU_CFG_BITS-1:0] mtr_cfg_w;
  wire [SFU_TOKEN_BITS-1:0] mtr_tc_w;
  wire [SFU_TOKEN_BITS-1:0] mtr_tp_w;

  dem_sfu_mtr u_mtr (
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
      .mtr_metered_w(mtr_metered_w),
      .mtr_color_w(mtr_color_w),
      .mtr_cfg_w(mtr_cfg_w),
      .mtr_tc_w(mtr_tc_w),
      .mtr_tp_w(mtr_tp_w)
  );

  // Model of every meter, in the units of the specification
  num_t model_cir[METERS];
  num_t model_pir[METERS];
  num_t model_cbs[METERS];
  num_t model_pbs[METERS];
  bit model_enable[METERS];
  bit model_aware[METERS];
  num_t model_tc[METERS];
  num_t model_tp[METERS];
  num_t model_ts[METERS];
  bit model_enabled[METERS];

  // Last touch of each meter, for coverage only
  longint last_slot[METERS];
  longint unsigned last_stamp[METERS];

  // Expected result of a slot, due at _w
  typedef struct packed {
    longint due;
    logic [SFU_MTR_OP_BITS-1:0] op;
    logic [SFU_MTR_INDEX_BITS-1:0] index;
    logic metered;
    logic [SFU_COLOR_BITS-1:0] color;
    logic [SFU_CFG_BITS-1:0] cfg;
    logic [SFU_TOKEN_BITS-1:0] tc;
    logic [SFU_TOKEN_BITS-1:0] tp;
  } expect_t;

  expect_t expect_queue[$];

  // Slot planned by a boundary phase
  typedef struct packed {
    logic [SFU_MTR_OP_BITS-1:0] op;
    int meter;
    num_t length;
    logic [SFU_COLOR_BITS-1:0] color;
    logic fill;
    num_t cir;
    num_t pir;
    num_t cbs;
    num_t pbs;
    logic enable;
    logic aware;
  } plan_t;

  plan_t plan_queue[$];
  integer edge_case = 0;

  // Run state
  longint falls = 0;
  longint slots = 0;
  longint unsigned stamp = 0;
  integer idle_run = 0;
  integer seed = 1;
  integer traffic_slots = DEFAULT_SLOTS;
  integer pool_index[POOL];
  integer hot_count = 1;
  integer hot_index[3];
  integer phase = PHASE_HOT;
  integer phase_left = 0;
  integer touch_percent = 50;
  logic jump_done = 1'b0;

  // Results and coverage
  integer checks = 0;
  integer errors = 0;
  integer distance_count[1:8];
  integer color_count[3];
  integer aware_metered = 0;
  integer disabled_packets = 0;
  integer reads = 0;
  integer refreshes = 0;
  integer set_fill = 0;
  integer set_enabling = 0;
  integer set_refill = 0;
  integer set_lowered = 0;
  integer capped = 0;
  integer over_range = 0;
  integer over_burst = 0;
  integer near_top = 0;
  integer aimed = 0;
  integer wraps = 0;
  integer jumps = 0;
  integer resets = 0;

  // Refills against the burst and refilled tokens against the need, within
  // one token unit: [bucket (0 committed, 1 peak)][offset + 1][color-aware]
  integer burst_edge[2][3][2];
  integer need_edge[2][3][2];

  // Random draws
  function automatic longint unsigned draw64();
    return {$urandom, $urandom};
  endfunction

  function automatic longint unsigned draw_below(longint unsigned bound);
    return draw64() % bound;
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // Value of up to width bits, spread evenly over its magnitudes
  function automatic num_t draw_magnitude(int width);
    int   bits;
    num_t value;
    bits  = int'(draw_below(longint'(width) + 1));
    value = num_t'(draw64()) & ((num_t'(1) << bits) - 1);
    if (bits > 0) value = value | (num_t'(1) << (bits - 1));
    return value;
  endfunction

  function automatic num_t draw_rate();
    case ($urandom % 10)
      0: return 0;
      1: return RATE_MAX;
      2: return num_t'(draw64()) % (RATE_MAX + 1);
      default: return draw_magnitude(SFU_RATE_BITS);
    endcase
  endfunction

  function automatic num_t draw_burst();
    case ($urandom % 10)
      0: return 0;
      1: return BURST_LIMIT;
      2: return num_t'(draw64()) % (BURST_LIMIT + 1);
      default: return draw_magnitude(SFU_BURST_BITS - 1);
    endcase
  endfunction

  function automatic num_t draw_length();
    case ($urandom % 10)
      0: return 0;
      1: return LENGTH_MAX;
      2: return num_t'(draw64()) % (LENGTH_MAX + 1);
      default: return draw_magnitude(SFU_LEN_BITS);
    endcase
  endfunction

  function automatic num_t min_of(num_t left, num_t right);
    return (left < right) ? left : right;
  endfunction

  // Configuration word as the unit stores it
  function automatic logic [SFU_CFG_BITS-1:0] pack_cfg(num_t cir, num_t pir, num_t cbs, num_t pbs,
                                                       bit enable, bit aware);
    logic [SFU_CFG_BITS-1:0] word;
    word = '0;
    word[SFU_CFG_CIR_LSB+:SFU_RATE_BITS] = cir[SFU_RATE_BITS-1:0];
    word[SFU_CFG_PIR_LSB+:SFU_RATE_BITS] = pir[SFU_RATE_BITS-1:0];
    word[SFU_CFG_CBS_LSB+:SFU_BURST_BITS] = cbs[SFU_BURST_BITS-1:0];
    word[SFU_CFG_PBS_LSB+:SFU_BURST_BITS] = pbs[SFU_BURST_BITS-1:0];
    word[SFU_CFG_ENABLE_BIT] = enable;
    word[SFU_CFG_AWARE_BIT] = aware;
    return word;
  endfunction

  // Init: every field of configuration and state is zero
  function automatic void model_clear();
    for (int meter = 0; meter < METERS; meter++) begin
      model_cir[meter] = 0;
      model_pir[meter] = 0;
      model_cbs[meter] = 0;
      model_pbs[meter] = 0;
      model_enable[meter] = 1'b0;
      model_aware[meter] = 1'b0;
      model_tc[meter] = 0;
      model_tp[meter] = 0;
      model_ts[meter] = 0;
      model_enabled[meter] = 1'b0;
      last_slot[meter] = -1;
      last_stamp[meter] = 0;
    end
  endfunction

  // Refill to now at the given rates and bursts
  function automatic void refill(int meter, num_t now, num_t cir, num_t pir, num_t cbs, num_t pbs,
                                 output num_t tc1, output num_t tp1);
    num_t elapsed;
    num_t gain_c;
    num_t gain_p;
    elapsed = (now + TS_SPAN - model_ts[meter]) % TS_SPAN;
    gain_c  = cir * elapsed;
    gain_p  = pir * elapsed;
    if (gain_c >= TOKEN_SPAN || gain_p >= TOKEN_SPAN) over_range++;
    if (gain_c > (BURST_LIMIT << F) || gain_p > (BURST_LIMIT << F)) over_burst++;
    if ((gain_c >= TOKEN_SPAN / 2 && gain_c < TOKEN_SPAN * 2) ||
        (gain_p >= TOKEN_SPAN / 2 && gain_p < TOKEN_SPAN * 2)) begin
      near_top++;
    end
    tc1 = min_of(model_tc[meter] + gain_c, cbs << F);
    tp1 = min_of(model_tp[meter] + gain_p, pbs << F);
    if (model_tc[meter] + gain_c > (cbs << F)) capped++;
  endfunction

  // Counts a slot whose refill or decision lands within one token unit of a
  // boundary, where the compare decides rather than the sign of the
  // difference
  function automatic void note_edges(logic [SFU_MTR_OP_BITS-1:0] op, int meter, num_t now,
                                     num_t length, logic [SFU_COLOR_BITS-1:0] color);
    num_t elapsed;
    num_t need;
    num_t gain[2];
    num_t tokens[2];
    num_t burst[2];
    num_t refilled[2];
    bit aware;
    bit shown[2];

    elapsed = (now + TS_SPAN - model_ts[meter]) % TS_SPAN;
    gain[0] = model_cir[meter] * elapsed;
    gain[1] = model_pir[meter] * elapsed;
    tokens[0] = model_tc[meter];
    tokens[1] = model_tp[meter];
    burst[0] = model_cbs[meter] << F;
    burst[1] = model_pbs[meter] << F;
    aware = model_aware[meter];
    for (int bucket = 0; bucket < 2; bucket++) begin
      refilled[bucket] = min_of(tokens[bucket] + gain[bucket], burst[bucket]);
      for (int offset = 0; offset < 3; offset++) begin
        if (gain[bucket] < burst[bucket] &&
            tokens[bucket] + gain[bucket] + 1 == burst[bucket] + num_t'(offset)) begin
          burst_edge[bucket][offset][aware]++;
        end
      end
    end

    // The committed bucket shows only when the peak one passes and the
    // pre-color leaves it the decision
    if (op != SFU_MTR_OP_PACKET || !model_enable[meter]) return;
    need = length << F;
    shown[1] = need <= burst[1] && !(aware && color >= SFU_RED);
    shown[0] = shown[1] && refilled[1] >= need && need <= burst[0] && !(aware && color != SFU_GREEN);
    for (int bucket = 0; bucket < 2; bucket++) begin
      for (int offset = 0; offset < 3; offset++) begin
        if (shown[bucket] && gain[bucket] < need &&
            refilled[bucket] + 1 == need + num_t'(offset)) begin
          need_edge[bucket][offset][aware]++;
        end
      end
    end
  endfunction

  // One slot applied to the model, in slot order
  function automatic expect_t model_apply(
      logic [SFU_MTR_OP_BITS-1:0] op, int meter, num_t length, logic [SFU_COLOR_BITS-1:0] color,
      num_t now, bit fill, num_t cir, num_t pir, num_t cbs, num_t pbs, bit enable, bit aware);
    expect_t result;
    num_t tc1;
    num_t tp1;
    num_t need;
    bit red;
    bit yellow;
    result = '0;
    result.op = op;
    result.index = meter[SFU_MTR_INDEX_BITS-1:0];
    if (op == SFU_MTR_OP_PACKET || op == SFU_MTR_OP_READ || op == SFU_MTR_OP_REFRESH) begin
      note_edges(op, meter, now, length, color);
    end
    case (op)
      SFU_MTR_OP_PACKET: begin
        refill(meter, now, model_cir[meter], model_pir[meter], model_cbs[meter], model_pbs[meter],
               tc1, tp1);
        if (model_enable[meter]) begin
          need = length << F;
          red = (tp1 < need) || (model_aware[meter] && (color == 2 || color == 3));
          yellow = !red && ((tc1 < need) || (model_aware[meter] && color == 1));
          result.metered = 1'b1;
          if (red) begin
            result.color = SFU_RED;
          end else if (yellow) begin
            result.color = SFU_YELLOW;
            tp1 = tp1 - need;
          end else begin
            result.color = SFU_GREEN;
            tc1 = tc1 - need;
            tp1 = tp1 - need;
          end
          color_count[result.color]++;
          if (model_aware[meter]) aware_metered++;
        end else begin
          disabled_packets++;
        end
        model_tc[meter] = tc1;
        model_tp[meter] = tp1;
      end
      SFU_MTR_OP_REFRESH, SFU_MTR_OP_READ: begin
        refill(meter, now, model_cir[meter], model_pir[meter], model_cbs[meter], model_pbs[meter],
               tc1, tp1);
        model_tc[meter] = tc1;
        model_tp[meter] = tp1;
        if (op == SFU_MTR_OP_READ) begin
          result.cfg = pack_cfg(
              model_cir[meter],
              model_pir[meter],
              model_cbs[meter],
              model_pbs[meter],
              model_enable[meter],
              model_aware[meter]
          );
          result.tc = tc1[SFU_TOKEN_BITS-1:0];
          result.tp = tp1[SFU_TOKEN_BITS-1:0];
          reads++;
        end else begin
          refreshes++;
        end
      end
      SFU_MTR_OP_SET: begin
        model_cir[meter] = cir;
        model_pir[meter] = pir;
        model_cbs[meter] = cbs;
        model_pbs[meter] = pbs;
        model_enable[meter] = enable;
        model_aware[meter] = aware;
        if (fill || (enable && !model_enabled[meter])) begin
          if (fill) set_fill++;
          else set_enabling++;
          model_tc[meter] = cbs << F;
          model_tp[meter] = pbs << F;
        end else begin
          if (model_tc[meter] > (cbs << F) || model_tp[meter] > (pbs << F)) set_lowered++;
          refill(meter, now, cir, pir, cbs, pbs, tc1, tp1);
          model_tc[meter] = tc1;
          model_tp[meter] = tp1;
          set_refill++;
        end
        model_enabled[meter] = enable;
      end
      default: ;
    endcase
    if (op != SFU_MTR_OP_NONE) begin
      model_ts[meter] = now;
    end
    return result;
  endfunction

  // Checks at _w
  task automatic check_outputs();
    expect_t want;
    bit due;
    due = (expect_queue.size() > 0) && (expect_queue[0].due == falls);
    if (due) begin
      want = expect_queue.pop_front();
    end else begin
      want = '0;
    end
    if (expect_queue.size() > 0 && expect_queue[0].due < falls) begin
      report_error($sformatf("expected result of edge %0d lost", expect_queue[0].due));
      void'(expect_queue.pop_front());
    end
    checks++;
    if (mtr_metered_w !== want.metered) begin
      report_error($sformatf(
                   "op %0d meter %0d: metered %b, expected %b",
                   want.op,
                   want.index,
                   mtr_metered_w,
                   want.metered
                   ));
    end else if (want.metered && mtr_color_w !== want.color) begin
      report_error(
          $sformatf(
          "op %0d meter %0d: color %0d, expected %0d", want.op, want.index, mtr_color_w, want.color
          ));
    end
    if (due && want.op == SFU_MTR_OP_READ) begin
      checks++;
      if (mtr_cfg_w !== want.cfg) begin
        report_error(
            $sformatf(
            "READ meter %0d: configuration %h, expected %h", want.index, mtr_cfg_w, want.cfg));
      end
      if (mtr_tc_w !== want.tc || mtr_tp_w !== want.tp) begin
        report_error($sformatf(
                     "READ meter %0d: Tc %0d Tp %0d, expected %0d %0d",
                     want.index,
                     mtr_tc_w,
                     mtr_tp_w,
                     want.tc,
                     want.tp
                     ));
      end
    end
  endtask

  task automatic report_error(string text);
    errors++;
    $error("edge %0d: %s", falls, text);
    if (errors >= MAX_ERRORS) begin
      $display("TEST sfu_mtr FAILED: %0d errors", errors);
      $finish;
    end
  endtask

  // Empty slot, its fields noise
  task automatic drive_none();
    mtr_op_a = SFU_MTR_OP_NONE;
    mtr_index_a = SFU_MTR_INDEX_BITS'($urandom);
    mtr_length_a = SFU_LEN_BITS'($urandom);
    mtr_color_a = SFU_COLOR_BITS'($urandom);
    mtr_fill_a = 1'($urandom);
    mtr_cfg_a = SFU_CFG_BITS'({$urandom, $urandom, $urandom, $urandom});
  endtask

  // One falling edge: check the slot at _w, then present an empty slot
  task automatic fall();
    @(negedge clk);
    falls++;
    check_outputs();
    mtr_init_en = 1'b0;
    drive_none();
  endtask

  // Reset, held for a few cycles. Slots in flight are dropped with it.
  task automatic apply_reset();
    rst_n = 1'b0;
    expect_queue.delete();
    repeat (2 + $urandom % 4) fall();
    rst_n = 1'b1;
  endtask

  // Init sweep at stamps 0 to M - 1, which a reset may cut short
  task automatic init_sweep(bit may_cut);
    int cut;
    cut = (may_cut && chance(50)) ? int'(draw_below(longint'(METERS))) : METERS;
    model_clear();
    stamp = 0;
    for (int meter = 0; meter < METERS; meter++) begin
      fall();
      if (meter == cut) begin
        apply_reset();
        resets++;
        fall();
        meter = 0;
        cut   = METERS;
        stamp = 0;
      end
      mtr_init_en = 1'b1;
      mtr_init_index = SFU_MTR_INDEX_BITS'(meter);
      mtr_now_a = stamp[T-1:0];
      stamp++;
    end
  endtask

  // Meters that traffic is drawn from: both ends and a few others
  task automatic pick_pool();
    for (int entry = 0; entry < POOL; entry++) begin
      if (METERS <= POOL) pool_index[entry] = entry % METERS;
      else if (entry == 0) pool_index[entry] = 0;
      else if (entry == 1) pool_index[entry] = METERS - 1;
      else pool_index[entry] = int'(draw_below(longint'(METERS)));
    end
  endtask

  // Slot of a plan, its unused fields zero
  function automatic plan_t plan_slot(logic [SFU_MTR_OP_BITS-1:0] op, int meter, num_t length,
                                      logic [SFU_COLOR_BITS-1:0] color);
    plan_t slot;
    slot = '0;
    slot.op = op;
    slot.meter = meter;
    slot.length = length;
    slot.color = color;
    return slot;
  endfunction

  function automatic void plan_none(int count);
    repeat (count) plan_queue.push_back(plan_slot(SFU_MTR_OP_NONE, 0, 0, SFU_GREEN));
  endfunction

  // One boundary sequence on a meter: a SET that fills both buckets, a green
  // packet of L bytes, and G cycles later a slot whose refill of the aimed
  // bucket is W * 2^F + offset token units. With W = L the refill lands at
  // the burst plus offset. With W < L it leaves a whole byte count plus
  // offset, and a packet of that many bytes meets it. The case number picks
  // the bucket, color mode, boundary and offset.
  function automatic bit plan_edge(int which);
    bit peak;
    bit aware;
    bit on_need;
    int offset;
    int gap;
    int meter;
    num_t length_limit;
    num_t whole_limit;
    num_t taken;
    num_t whole;
    num_t gain;
    num_t rate;
    num_t burst;
    num_t upper;
    bit found;
    plan_t slot;
    logic [SFU_MTR_OP_BITS-1:0] last_op;
    num_t last_length;
    logic [SFU_COLOR_BITS-1:0] last_color;

    peak = which[0];
    aware = which[1];
    on_need = which[2];
    offset = (which / 8) % 3 - 1;
    length_limit = min_of(LENGTH_MAX, BURST_LIMIT - 1);

    // Length, refill and gap that a rate can give
    found = 1'b0;
    for (int attempt = 0; attempt < 64 && !found; attempt++) begin
      gap = chance(40) ? 1 : 1 + int'($urandom % 12);
      if (offset != 0 && gap % 2 == 0) gap--;
      whole_limit = (RATE_MAX * num_t'(gap) + 1) >> F;
      if (on_need) begin
        whole = num_t'(draw_below(longint'(min_of(whole_limit, length_limit - 1)) + 1));
        taken = whole + 1 + num_t'(draw_below(longint'(length_limit - whole)));
      end else begin
        if (whole_limit == 0) continue;
        whole = 1 + num_t'(draw_below(longint'(min_of(whole_limit, length_limit))));
        taken = whole;
      end
      if (whole == 0 && offset < 0) continue;
      gain = whole << F;
      if (offset > 0) gain = gain + 1;
      if (offset < 0) gain = gain - 1;
      if (gain % num_t'(gap) != 0) continue;
      rate = gain / num_t'(gap);
      if (rate > RATE_MAX) continue;
      found = 1'b1;
    end
    if (!found) return 1'b0;

    // Burst of the aimed bucket. A packet that meets the committed bucket's
    // tokens must pass the peak one, so its burst is larger.
    if (on_need) begin
      upper = min_of(LENGTH_MAX + taken - whole, peak ? BURST_LIMIT : BURST_LIMIT - 1);
    end else begin
      upper = min_of(BURST_LIMIT, taken + (chance(50) ? 64 : BURST_LIMIT));
    end
    burst = taken + num_t'(draw_below(longint'(upper - taken) + 1));

    meter = pool_index[$urandom%POOL];
    slot = plan_slot(SFU_MTR_OP_SET, meter, 0, SFU_GREEN);
    slot.fill = 1'b1;
    slot.enable = 1'b1;
    slot.aware = aware;
    if (peak) begin
      slot.pir = rate;
      slot.pbs = burst;
      slot.cir = chance(50) ? rate : num_t'(draw_below(longint'(rate) + 1));
      slot.cbs = draw_burst();
    end else begin
      slot.cir = rate;
      slot.cbs = burst;
      slot.pir = rate + num_t'(draw_below(longint'(RATE_MAX - rate) + 1));
      if (on_need) slot.pbs = burst + 1 + num_t'(draw_below(longint'(BURST_LIMIT - burst)));
      else slot.pbs = taken + num_t'(draw_below(longint'(BURST_LIMIT - taken) + 1));
    end
    plan_queue.push_back(slot);
    plan_none(int'($urandom % 8));

    plan_queue.push_back(
        plan_slot(SFU_MTR_OP_PACKET, meter, taken, aware ? SFU_GREEN : SFU_COLOR_BITS'($urandom)));
    plan_none(gap - 1);

    // The aimed slot, then a READ of what it left
    last_color = SFU_COLOR_BITS'($urandom);
    if (on_need) begin
      last_op = SFU_MTR_OP_PACKET;
      last_length = burst - taken + whole;
      if (aware) last_color = (peak && chance(30)) ? SFU_YELLOW : SFU_GREEN;
    end else begin
      last_op = chance(50) ? SFU_MTR_OP_READ : chance(50) ? SFU_MTR_OP_PACKET : SFU_MTR_OP_REFRESH;
      last_length = draw_length();
    end
    plan_queue.push_back(plan_slot(last_op, meter, last_length, last_color));
    plan_none(int'($urandom % 8));
    plan_queue.push_back(plan_slot(SFU_MTR_OP_READ, meter, 0, SFU_GREEN));
    return 1'b1;
  endfunction

  task automatic next_phase();
    int weight;

    // Now and then boundary sequences between two phases
    if (phase != PHASE_EDGE && chance(15)) begin
      plan_queue.delete();
      repeat (EDGE_SEQUENCES) begin
        void'(plan_edge(edge_case));
        edge_case = (edge_case + 1) % EDGE_CASES;
      end
      if (plan_queue.size() > 0) begin
        phase = PHASE_EDGE;
        phase_left = plan_queue.size();
        return;
      end
    end

    weight = $urandom % 100;
    phase = (weight < 35) ? PHASE_HOT : (weight < 50) ? PHASE_SPREAD :
        (weight < 70) ? PHASE_CONFIG : (weight < 90) ? PHASE_GAP : PHASE_IDLE;
    hot_count = 1 + $urandom % 3;
    for (int entry = 0; entry < 3; entry++) begin
      hot_index[entry] = pool_index[$urandom%POOL];
    end
    touch_percent = 25 + $urandom % 76;
    jump_done = 1'b0;
    case (phase)
      PHASE_GAP: phase_left = 8 + $urandom % 8;
      // A meter left alone for 2^T cycles or more refills short
      PHASE_IDLE: phase_left = (T <= 10) ? int'(TS_SPAN) + $urandom % 64 : 8 + $urandom % 64;
      default: phase_left = 50 + $urandom % 400;
    endcase
  endtask

  // Time skipped while the pipe is empty. The unit cannot tell it from as
  // many empty slots, and it reaches elapsed times that saturate the refill
  // products at every size and wraps the timestamp.
  function automatic longint unsigned draw_jump();
    case ($urandom % 4)
      0: return draw_below(64'd4096);
      1: return longint'(TS_SPAN) * (1 + draw_below(64'd3)) + draw_below(64'd1024);
      default: return longint'(draw_magnitude(T + 2));
    endcase
  endfunction

  // Jump after which a meter's next refill product lands near the top of the
  // token range, between a quarter of it and twice it, where the clamp acts
  function automatic bit aim_jump(int meter, output longint unsigned jump);
    num_t rate;
    num_t target;
    num_t elapsed;
    num_t idle;
    rate = chance(50) ? model_cir[meter] : model_pir[meter];
    if (rate == 0 || last_slot[meter] < 0) return 1'b0;
    target = (TOKEN_SPAN >> 2) << ($urandom % 3);
    target = target + (num_t'(draw64()) % target);
    elapsed = (target + rate - 1) / rate;
    idle = num_t'(stamp) - num_t'(last_stamp[meter]);
    if (elapsed >= TS_SPAN || elapsed <= idle) return 1'b0;
    jump = longint'(elapsed - idle);
    return 1'b1;
  endfunction

  // Next slot of the traffic
  task automatic next_slot(bit first);
    logic [SFU_MTR_OP_BITS-1:0] op;
    int meter;
    int weight;
    num_t length;
    logic [SFU_COLOR_BITS-1:0] color;
    bit fill;
    num_t cir;
    num_t pir;
    num_t cbs;
    num_t pbs;
    num_t swap;
    bit enable;
    bit aware;
    num_t now;
    longint unsigned jump;
    bit aim;
    bit busy;
    longint distance;
    expect_t result;
    plan_t planned;

    if (phase_left == 0) next_phase();
    phase_left--;

    // Skip ahead once the pipe has drained, and most times touch a meter at
    // once at an elapsed time chosen for it
    aim = 1'b0;
    if (phase == PHASE_GAP && idle_run >= CHECK_DELAY && !jump_done) begin
      aim = chance(75) && aim_jump(hot_index[0], jump);
      stamp = stamp + (aim ? jump : draw_jump());
      jump_done = 1'b1;
      jumps++;
    end

    op = SFU_MTR_OP_NONE;
    meter = 0;
    busy = (phase == PHASE_HOT) || (phase == PHASE_SPREAD) || (phase == PHASE_CONFIG);
    if (aim) begin
      op = chance(50) ? SFU_MTR_OP_READ : SFU_MTR_OP_PACKET;
      meter = hot_index[0];
      phase_left = 0;
      aimed++;
    end else if (first || (busy && chance(touch_percent))) begin
      weight = $urandom % 100;
      if (phase == PHASE_CONFIG) begin
        op = (weight < 40) ? SFU_MTR_OP_SET : (weight < 65) ? SFU_MTR_OP_READ :
            (weight < 75) ? SFU_MTR_OP_REFRESH : SFU_MTR_OP_PACKET;
      end else begin
        op = (weight < 6) ? SFU_MTR_OP_SET : (weight < 14) ? SFU_MTR_OP_READ :
            (weight < 22) ? SFU_MTR_OP_REFRESH : SFU_MTR_OP_PACKET;
      end
      meter = (phase == PHASE_SPREAD) ? int'(draw_below(longint'(METERS))) :
          hot_index[$urandom%hot_count];
    end

    length = draw_length();
    color = SFU_COLOR_BITS'($urandom);
    fill = chance(25);
    cir = draw_rate();
    pir = draw_rate();
    if (pir < cir) begin
      swap = pir;
      pir  = cir;
      cir  = swap;
    end
    cbs = draw_burst();
    pbs = draw_burst();
    enable = chance(80);
    aware = chance(40);
    now = num_t'(stamp) % TS_SPAN;

    // Planned slot of a boundary phase
    if (phase == PHASE_EDGE) begin
      planned = plan_queue.pop_front();
      op = planned.op;
      meter = planned.meter;
      length = planned.length;
      color = planned.color;
      fill = planned.fill;
      cir = planned.cir;
      pir = planned.pir;
      cbs = planned.cbs;
      pbs = planned.pbs;
      enable = planned.enable;
      aware = planned.aware;
    end

    // Coverage of distances and wraps
    if (op != SFU_MTR_OP_NONE) begin
      if (last_slot[meter] >= 0) begin
        distance = slots - last_slot[meter];
        distance_count[(distance>=8)?8 : int'(distance)]++;
        if (stamp - last_stamp[meter] >= longint'(TS_SPAN)) wraps++;
      end
      last_slot[meter] = slots;
      last_stamp[meter] = stamp;
      idle_run = 0;
    end else begin
      idle_run++;
    end

    result = model_apply(op, meter, length, color, now, fill, cir, pir, cbs, pbs, enable, aware);
    result.due = falls + longint'(CHECK_DELAY);
    if (op != SFU_MTR_OP_NONE) expect_queue.push_back(result);

    mtr_op_a = op;
    mtr_index_a = SFU_MTR_INDEX_BITS'(meter);
    mtr_length_a = length[SFU_LEN_BITS-1:0];
    mtr_color_a = color;
    mtr_now_a = now[T-1:0];
    mtr_fill_a = fill;
    mtr_cfg_a = pack_cfg(cir, pir, cbs, pbs, enable, aware);
    if (op != SFU_MTR_OP_SET) drive_noise();
    if (op == SFU_MTR_OP_NONE) mtr_index_a = SFU_MTR_INDEX_BITS'($urandom);
    slots++;
    stamp++;
  endtask

  // Arguments a slot does not use carry noise
  task automatic drive_noise();
    mtr_fill_a = 1'($urandom);
    mtr_cfg_a  = SFU_CFG_BITS'({$urandom, $urandom, $urandom, $urandom});
  endtask

  // Traffic of one epoch, which may end in a reset
  task automatic traffic(bit may_reset);
    int reset_at;
    reset_at = may_reset ? int'(draw_below(longint'(traffic_slots))) : -1;
    pick_pool();
    plan_queue.delete();
    phase = PHASE_CONFIG;
    phase_left = 200;
    hot_count = 3;
    for (int entry = 0; entry < 3; entry++) begin
      hot_index[entry] = pool_index[entry];
    end
    touch_percent = 90;
    idle_run = 0;
    for (int slot = 0; slot < traffic_slots; slot++) begin
      fall();
      if (slot == reset_at) begin
        apply_reset();
        resets++;
        return;
      end
      next_slot(slot == 0);
    end
  endtask

  // Coverage goals of a run
  task automatic check_goal(string name, int count, int goal);
    $display("  %s: %0d", name, count);
    if (count < goal) begin
      errors++;
      $error("coverage goal missed: %s is %0d, below %0d", name, count, goal);
    end
  endtask

  initial begin
    string edge_name;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("SLOTS=%d", traffic_slots)) traffic_slots = DEFAULT_SLOTS;
    void'($urandom(seed));
    for (int distance = 1; distance <= 8; distance++) distance_count[distance] = 0;
    for (int index = 0; index < 3; index++) color_count[index] = 0;
    for (int bucket = 0; bucket < 2; bucket++) begin
      for (int offset = 0; offset < 3; offset++) begin
        for (int mode = 0; mode < 2; mode++) begin
          burst_edge[bucket][offset][mode] = 0;
          need_edge[bucket][offset][mode]  = 0;
        end
      end
    end
    $display("tb_sfu_mtr: %0d meters, T %0d, F %0d, seed %0d, %0d slots per epoch", METERS, T, F,
             seed, traffic_slots);

    repeat (3) fall();
    rst_n = 1'b1;
    for (int epoch = 0; epoch < EPOCHS; epoch++) begin
      init_sweep(epoch > 0);
      traffic(epoch < EPOCHS - 1);
    end
    repeat (CHECK_DELAY + 2) fall();
    if (expect_queue.size() != 0) begin
      report_error($sformatf("%0d results never checked", expect_queue.size()));
    end

    $display("tb_sfu_mtr: %0d slots, %0d checks, %0d errors", slots, checks, errors);
    for (int distance = 1; distance <= 7; distance++) begin
      check_goal($sformatf("distance %0d", distance), distance_count[distance], 10);
    end
    check_goal("green", color_count[SFU_GREEN], 10);
    check_goal("yellow", color_count[SFU_YELLOW], 10);
    check_goal("red", color_count[SFU_RED], 10);
    check_goal("color-aware metered", aware_metered, 10);
    check_goal("packets on disabled meters", disabled_packets, 10);
    check_goal("READ", reads, 10);
    check_goal("REFRESH", refreshes, 10);
    check_goal("SET with fill", set_fill, 3);
    check_goal("SET enabling", set_enabling, 3);
    check_goal("SET refill", set_refill, 3);
    check_goal("SET below tokens", set_lowered, 3);
    check_goal("refill at burst", capped, 10);
    for (int bucket = 0; bucket < 2; bucket++) begin
      for (int offset = 0; offset < 3; offset++) begin
        for (int mode = 0; mode < 2; mode++) begin
          edge_name = $sformatf(
              "%s, offset %0d, %s",
              bucket == 1 ? "peak" : "committed",
              offset - 1,
              mode == 1 ? "color-aware" : "color-blind"
          );
          check_goal({"refill at burst ", edge_name}, burst_edge[bucket][offset][mode], 3);
          check_goal({"tokens at need ", edge_name}, need_edge[bucket][offset][mode], 3);
        end
      end
    end
    // Only at sizes where one refill can reach that far
    if (RATE_MAX * (TS_SPAN - 1) > (BURST_LIMIT << F)) begin
      check_goal("product past largest burst", over_burst, 3);
    end
    if (RATE_MAX * (TS_SPAN - 1) >= TOKEN_SPAN) check_goal("product past tokens", over_range, 3);
    if (RATE_MAX * (TS_SPAN - 1) >= TOKEN_SPAN * 2) begin
      check_goal("aimed refills", aimed, 10);
      check_goal("product near the token range top", near_top, 10);
    end
    check_goal("timestamp wraps", wraps, 3);
    check_goal("time jumps", jumps, 3);
    check_goal("resets", resets, 1);
    if (errors == 0) begin
      $display("TEST sfu_mtr PASSED");
    end else begin
      $display("TEST sfu_mtr FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
