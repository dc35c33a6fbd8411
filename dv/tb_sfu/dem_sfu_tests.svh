// Each op kind once with a few packets around it
class dem_sfu_test_smoke extends dem_sfu_test;
  function new();
    super.new("smoke");
    max_cycles = 200_000;
  endfunction

  task run();
    sfu_desc_t d;
    sfu_cpl_t  cpl;
    sfu_pkt_t  p;

    // Meter 1 color-blind and full, meter 2 color-aware, meter 3 disabled
    d = sfu_make_mtr_set(1, SFU_RATE_1G, 2 * SFU_RATE_1G, 3000, 6000, 1'b1, 1'b0, 1'b1);
    expect_status(d, SFU_STATUS_OK, cpl);
    d = sfu_make_mtr_set(2, SFU_RATE_10M, SFU_RATE_1G, 1500, 1500, 1'b1, 1'b1, 1'b0);
    expect_status(d, SFU_STATUS_OK, cpl);

    // Packets on counters 3 and 4 over every meter mode and pre-color
    for (int i = 0; i < 24; i++) begin
      p = '{default: '0};
      p.ctr_en = i % 5 != 4;
      p.ctr_index = sfu_ctr_index_t'(3 + i % 2);
      p.mtr_en = i % 4 != 0;
      p.mtr_index = sfu_mtr_index_t'(i % 4);
      p.length = sfu_length_t'(64 + 100 * i);
      p.color = 2'(i % 4);
      p.tag = 16'(16'hA000 + i);
      env.send(p);
      if (i % 6 == 5) env.idle(1);
    end
    env.wait_sent();
    env.wait_cycles(SFU_RESULT_EDGES);

    d = sfu_make_desc(SFU_OP_CTR_READ, 3);
    expect_status(d, SFU_STATUS_OK, cpl);
    sfu_log::check(cpl.packets != 0, "smoke: counter 3 reads no packets");
    d = sfu_make_desc(SFU_OP_CTR_READ, 4);
    d.clear = 1'b1;
    expect_status(d, SFU_STATUS_OK, cpl);
    d = sfu_make_desc(SFU_OP_CTR_READ, 4);
    expect_status(d, SFU_STATUS_OK, cpl);
    sfu_log::check(cpl.packets == 0 && cpl.bytes == 0, "smoke: counter 4 not cleared");
    d = sfu_make_desc(SFU_OP_CTR_WRITE, 5);
    d.packets = 64'h0123_4567_89AB_CDEF;
    d.bytes = 64'hFEDC_BA98_7654_3210;
    expect_status(d, SFU_STATUS_OK, cpl);
    d = sfu_make_desc(SFU_OP_CTR_READ, 5);
    expect_status(d, SFU_STATUS_OK, cpl);
    d = sfu_make_desc(SFU_OP_MTR_READ, 1);
    expect_status(d, SFU_STATUS_OK, cpl);
    d = sfu_make_desc(SFU_OP_MTR_READ, 2);
    expect_status(d, SFU_STATUS_OK, cpl);
    d = sfu_make_desc(4'd7, 0);
    expect_status(d, SFU_STATUS_BADCMD, cpl);
    d = sfu_make_desc(SFU_OP_CTR_READ, SFU_COUNTERS);
    expect_status(d, SFU_STATUS_BADARG, cpl);
    $display("smoke: %0d packets, %0d results, colors %0d %0d %0d %0d", env.mon.accepted,
             env.mon.results, env.mon.colors[0], env.mon.colors[1], env.mon.colors[2],
             env.mon.colors[3]);
  endtask
endclass

// Shared steps of the traffic tests
class dem_sfu_traffic_test extends dem_sfu_test;
  function new(string name);
    super.new(name);
  endfunction

  // Meters with rates that give every color at the offered load, in turn
  // color-blind and color-aware, every fourth one disabled
  task automatic configure_meters(int unsigned meters[$], int unsigned cir, int unsigned pir,
                                  int unsigned burst);
    sfu_desc_t d;
    sfu_cpl_t  cpl;
    foreach (meters[i]) begin
      d = sfu_make_mtr_set(meters[i], cir, pir, burst, 2 * burst, i % 4 != 3, i % 2 == 1, 1'b1);
      expect_status(d, SFU_STATUS_OK, cpl);
    end
  endtask

  // Reads back every counter and meter given, for the scoreboard to check
  task automatic read_back(int unsigned counters[$], int unsigned meters[$]);
    sfu_desc_t d;
    sfu_cpl_t  cpl;
    foreach (counters[i]) begin
      d = sfu_make_desc(SFU_OP_CTR_READ, counters[i]);
      expect_status(d, SFU_STATUS_OK, cpl);
    end
    foreach (meters[i]) begin
      d = sfu_make_desc(SFU_OP_MTR_READ, meters[i]);
      expect_status(d, SFU_STATUS_OK, cpl);
    end
  endtask

  // Distinct random indices below limit
  function void pick_indices(int unsigned count, int unsigned limit, ref int unsigned picked[$]);
    int unsigned value;
    bit taken[int unsigned];
    picked = {};
    while (picked.size() < count) begin
      value = env.rng.below(limit);
      if (!taken.exists(value)) begin
        taken[value] = 1'b1;
        picked.push_back(value);
      end
    end
  endfunction
endclass

// Constrained-random phases of packets and software operations, with AXI
// pacing, the pipeline head on and resets at random points in mid-traffic
class dem_sfu_test_random extends dem_sfu_traffic_test;
  dem_sfu_op_gen ops;
  sfu_rng carry_rng;
  int unsigned hot_ctr[$];
  int unsigned hot_mtr[$];
  int unsigned carry_percent;
  int unsigned carries;

  function new();
    super.new("random");
    max_cycles = 3_000_000;
  endfunction

  // A count a few units below a carry out of the counter's low field, out of
  // bit 31 or out of bit 63
  function bit [63:0] near_carry(int unsigned below);
    bit [63:0] value;
    case (carry_rng.below(
        3
    ))
      0: value = carry_rng.next() << SFU_LENGTH_BITS;
      1: value = 64'h1_0000_0000;
      default: value = 64'h0;
    endcase
    return value - 64'(below);
  endfunction

  // Counter written just below a carry, then packets across it and a read.
  // The packets wait for the write's completion, so that they come after it.
  // A reset, or no completion within a phase, ends the step without them, to
  // keep a lost completion from hanging the test.
  task automatic carry_step(int unsigned patience);
    sfu_desc_t d;
    sfu_cpl_t cpl;
    sfu_pkt_t p;
    bit [1:0] resp;
    bit ok;
    int unsigned counter;
    int unsigned short_by;

    counter = hot_ctr[carry_rng.below(hot_ctr.size())];
    short_by = carry_rng.range(1, 4);
    d = sfu_make_desc(SFU_OP_CTR_WRITE, counter);
    d.packets = near_carry(short_by);
    d.bytes = near_carry(carry_rng.range(1, 64));
    d.tag = env.sw.new_tag();
    env.poller.want(d.tag);
    env.ring(d, resp);
    if (resp != AXI_OKAY) return;
    ok = 1'b0;
    fork
      env.wait_completion(d.tag, cpl, ok);
      env.wait_cycles(patience);
    join_any
    disable fork;
    if (!ok) return;

    repeat (carry_rng.range(
        short_by, 6
    )) begin
      p = env.gen.draw_packet();
      p.ctr_en = 1'b1;
      p.ctr_index = sfu_ctr_index_t'(counter);
      env.send(p);
    end
    env.wait_sent();

    d = sfu_make_desc(SFU_OP_CTR_READ, counter);
    d.tag = env.sw.new_tag();
    env.ring(d, resp);
    carries++;
  endtask

  // Operations of ops, now and then a carry step in their place
  task automatic random_ops(int unsigned patience);
    sfu_desc_t d;
    bit [1:0] resp;
    ops_busy = 1'b1;
    while (!ops_stop) begin
      if (carry_rng.percent(carry_percent)) begin
        carry_step(patience);
      end else begin
        d = ops.next();
        d.tag = env.sw.new_tag();
        env.ring(d, resp);
      end
      env.wait_cycles(env.rng.below(op_gap + 1));
    end
    ops_busy = 1'b0;
  endtask

  // New knobs for the generators, pacing and head
  function void new_phase();
    dem_sfu_pkt_gen gen;
    gen = env.gen;
    gen.source_weight = '{env.rng.range(0, 40), env.rng.range(0, 60), env.rng.range(5, 60)};
    gen.recent_distance = env.rng.percent(50) ? 0 : env.rng.range(1, 7);
    gen.index_low = 0;
    gen.index_high = env.rng.percent(50) ? 63 : SFU_COUNTERS - 1;
    gen.ctr_percent = env.rng.range(50, 100);
    gen.mtr_percent = env.rng.range(50, 100);
    gen.length_min = env.rng.percent(20) ? 0 : 40;
    gen.length_max = env.rng.percent(30) ? (1 << SFU_LENGTH_BITS) - 1 : 1518;
    gen.small_percent = env.rng.range(0, 80);
    gen.color_weight = '{
        env.rng.range(1, 60),
        env.rng.range(0, 30),
        env.rng.range(0, 30),
        env.rng.range(0, 10)
    };
    gen.gap_percent = env.rng.percent(40) ? 0 : env.rng.range(1, 10);
    gen.gap_max = env.rng.range(1, 24);
    env.axi.set_pace(env.rng.range(0, 4), env.rng.range(30, 100));
    env.poller.max_gap = env.rng.range(0, 12);
    env.upstream_idle(env.rng.percent(50) ? 0 : env.rng.range(1, 5));
    env.head_honor(!env.rng.percent(10));
    op_gap = env.rng.range(0, 40);
  endfunction

  task run();
    int unsigned phases;
    int unsigned resets;
    int unsigned phase_cycles;
    bit reset_phase[int unsigned];

    phases = arg("PHASES", 8);
    resets = arg("RESETS", 2);
    phase_cycles = arg("PHASE_CYCLES", 12_000);
    carry_percent = arg("CARRY_PERCENT", 4);
    pick_indices(8, SFU_COUNTERS, hot_ctr);
    pick_indices(8, SFU_METERS, hot_mtr);
    env.gen.hot_ctr = hot_ctr;
    env.gen.hot_mtr = hot_mtr;
    ops = new(env.rng.split(20));
    ops.hot_ctr = hot_ctr;
    ops.hot_mtr = hot_mtr;
    carry_rng = env.rng.split(21);
    carries = 0;
    while (reset_phase.size() < resets && reset_phase.size() < phases - 1) begin
      reset_phase[env.rng.range(1, phases-1)] = 1'b1;
    end

    env.head(1'b1, 14);
    env.traffic(1'b1);
    for (int unsigned phase = 0; phase < phases; phase++) begin
      new_phase();
      fork
        random_ops(phase_cycles);
        begin
          if (reset_phase.exists(phase)) begin
            env.wait_cycles(env.rng.range(100, phase_cycles / 2));
            $display("random: reset in phase %0d at stamp %0d", phase, env.stamp());
            env.reset(env.rng.range(1, 20));
            env.wait_init();
          end else if (env.rng.percent(30)) begin
            // Completions left unread for a while fill both queues
            env.wait_cycles(env.rng.range(100, phase_cycles / 2));
            env.completions_stop();
            env.wait_cycles(env.rng.range(200, 2000));
            env.completions_start();
          end
          env.wait_cycles(phase_cycles);
          stop_ops();
        end
      join
    end
    env.traffic(1'b0);
    env.wait_cycles(SFU_RESULT_EDGES + 2);
    env.drain();
    read_back(hot_ctr, hot_mtr);
    $display("random: %0d phases, %0d packets, %0d doorbells, %0d refused, %0d REFRESHes, %s",
             phases, env.mon.accepted, env.sw.doorbells, env.sw.refused, env.mon.refreshes,
             $sformatf("%0d slot requests, %0d carry steps", env.mon.requests, carries));
  endtask
endclass

// One packet every cycle over PACKETS packets on an index pattern: one
// index (distance 1), d indices in turn (distance d), two indices in
// random order, or random indices with every source
typedef enum int {
  RATE_DISTANCE,
  RATE_PAIR,
  RATE_RANDOM
} sfu_rate_pattern_e;

class dem_sfu_test_rate extends dem_sfu_traffic_test;
  sfu_rate_pattern_e pattern;
  int unsigned distance;

  function new(string name, sfu_rate_pattern_e pattern, int unsigned distance);
    super.new(name);
    this.pattern = pattern;
    this.distance = distance;
    max_cycles = 1_500_000;
  endfunction

  task run();
    longint unsigned packets;
    longint unsigned results_before;
    longint unsigned colors_before[4];
    int unsigned counters[$];
    int unsigned meters[$];
    longint share;
    longint pir;
    real per_cycle;

    packets = longint'(arg("PACKETS", 200_000));
    env.gen.length_min = 64;
    env.gen.length_max = 1518;
    env.gen.small_percent = 0;
    env.gen.ctr_percent = 95;
    env.gen.mtr_percent = 95;
    case (pattern)
      RATE_DISTANCE: begin
        env.gen.cycle_indices(distance, env.rng.below(SFU_COUNTERS - 8));
        counters = env.gen.hot_ctr;
        meters   = env.gen.hot_mtr;
      end
      RATE_PAIR: begin
        pick_indices(2, SFU_COUNTERS, counters);
        pick_indices(2, SFU_METERS, meters);
        env.gen.hot_ctr = counters;
        env.gen.hot_mtr = meters;
        env.gen.source_weight = '{100, 0, 0};
      end
      default: begin
        pick_indices(16, SFU_COUNTERS, counters);
        pick_indices(16, SFU_METERS, meters);
        env.gen.hot_ctr = counters;
        env.gen.hot_mtr = meters;
        env.gen.source_weight = '{30, 40, 30};
        env.gen.recent_distance = 0;
        env.gen.index_low = 0;
        env.gen.index_high = SFU_COUNTERS - 1;
      end
    endcase

    // About 790 bytes a cycle spread over the meters: CIR a tenth and PIR
    // a fifth of each meter's share, within the largest rate
    share = (longint'(790) << SFU_FRAC_BITS) / longint'(meters.size());
    pir   = share / 5 < longint'(SFU_RATE_LIMIT) ? share / 5 : longint'(SFU_RATE_LIMIT) - 1;
    configure_meters(meters, 32'(share / 10), 32'(pir), 20_000);

    results_before = env.mon.results;
    colors_before  = env.mon.colors;
    env.mon.start_measure(packets);
    env.driver.budget = longint'(packets);
    env.traffic(1'b1);
    env.driver.wait_budget();
    env.traffic(1'b0);
    env.wait_cycles(SFU_RESULT_EDGES + 2);

    per_cycle = real'(env.mon.measure_accepts) / real'(env.mon.measure_cycles);
    sfu_log::check(
        env.mon.measure_accepts == packets && env.mon.measure_cycles == packets, $sformatf(
        "%s: %0d packets took %0d cycles", name, env.mon.measure_accepts, env.mon.measure_cycles));
    sfu_log::check(env.mon.window_min == 16, $sformatf(
                   "%s: a window of 16 cycles held only %0d packets", name, env.mon.window_min));
    sfu_log::check(
        env.mon.results - results_before == packets, $sformatf(
        "%s: %0d results for %0d packets", name, env.mon.results - results_before, packets));
    sfu_log::check(env.mon.latency_min == SFU_LATENCY && env.mon.latency_max == SFU_LATENCY,
                   $sformatf(
                   "%s: latency %0d to %0d", name, env.mon.latency_min, env.mon.latency_max));
    read_back(counters, meters);
    $display(
        "%s: %0d packets in %0d cycles (%.3f per cycle), %0d results, latency %0d to %0d cycles, colors %0d green %0d yellow %0d red",
        name, env.mon.measure_accepts, env.mon.measure_cycles, per_cycle,
        env.mon.results - results_before, env.mon.latency_min, env.mon.latency_max,
        env.mon.colors[SFU_GREEN] - colors_before[SFU_GREEN],
        env.mon.colors[SFU_YELLOW] - colors_before[SFU_YELLOW],
        env.mon.colors[SFU_RED] - colors_before[SFU_RED]);
  endtask
endclass

// Every packet at the one fixed latency, whatever its indices, color,
// meter mode or meeting, from the first accept edge after reset on
class dem_sfu_test_latency extends dem_sfu_traffic_test;
  function new();
    super.new("latency");
    wait_for_init = 1'b0;
    max_cycles = 2_000_000;
  endfunction

  task run();
    longint unsigned packets;
    int unsigned counters[$];
    int unsigned meters[$];
    dem_sfu_op_gen ops;
    string missing;

    packets = longint'(arg("PACKETS", 100_000));
    pick_indices(16, SFU_COUNTERS, counters);
    pick_indices(16, SFU_METERS, meters);
    env.gen.hot_ctr = counters;
    env.gen.hot_mtr = meters;
    env.gen.source_weight = '{30, 40, 30};
    env.gen.recent_distance = 0;
    env.gen.ctr_percent = 90;
    env.gen.mtr_percent = 85;
    env.gen.length_min = 0;
    env.gen.small_percent = 30;
    env.gen.color_weight = '{40, 25, 25, 10};
    env.head(1'b1, 14);
    env.upstream_idle(3);
    env.mon.start_measure(0);

    // Traffic from the first accept edge, so init-time packets are in too
    env.traffic(1'b1);
    env.wait_init();
    configure_meters(meters, 1 << 20, 1 << 21, 4_000);

    // Operations meeting the traffic on the same indices
    ops = new(env.rng.split(30));
    ops.hot_ctr = counters;
    ops.hot_mtr = meters;
    ops.kind_weight = '{10, 6, 4, 8, 4, 10, 0, 0};
    ops.hot_percent = 100;
    op_gap = 60;
    fork
      op_traffic(ops, 1 << 30);
      begin
        while (env.mon.measure_accepts < packets) env.wait_cycles(256);
        stop_ops();
      end
    join
    env.traffic(1'b0);
    env.wait_cycles(SFU_RESULT_EDGES + 2);

    sfu_log::check(env.mon.latency_min == SFU_LATENCY && env.mon.latency_max == SFU_LATENCY,
                   $sformatf("latency: %0d to %0d cycles", env.mon.latency_min, env.mon.latency_max
                   ));
    sfu_log::check(env.mon.results == env.mon.accepted, $sformatf(
                   "latency: %0d results for %0d packets", env.mon.results, env.mon.accepted));
    missing = "";
    foreach (env.cov.mode_count[i]) begin
      if (env.cov.mode_count[i] == 0) missing = {missing, $sformatf(" mode %0d", i)};
    end
    foreach (env.cov.distance_count[i]) begin
      if (env.cov.distance_count[i] == 0) missing = {missing, $sformatf(" distance %0d", i)};
    end
    for (int color = 0; color < 4; color++) begin
      if (env.mon.colors[color] == 0) missing = {missing, $sformatf(" color %0d", color)};
    end
    sfu_log::check(missing == "", {"latency: no packet with", missing});
    $display("latency: %0d packets, %0d results, latency %0d to %0d cycles, %0d init-time",
             env.mon.accepted, env.mon.results, env.mon.latency_min, env.mon.latency_max,
             env.mon.counted.init);
  endtask
endclass

// The pipeline head answers every request after a 14-cycle round trip,
// with packets in every other cycle and software operations throughout
class dem_sfu_test_slot_pacing extends dem_sfu_traffic_test;
  function new();
    super.new("slot_pacing");
    wait_for_init = 1'b0;
    max_cycles = 2_000_000;
  endfunction

  // One operation at a time: its slot is the first idle one at or after
  // the edge after its doorbell's, that no REFRESH took
  task automatic serial_ops(dem_sfu_op_gen ops, int unsigned count, ref longint worst);
    sfu_desc_t d;
    sfu_cpl_t cpl;
    longint doorbell;
    longint expected;
    repeat (count) begin
      d = ops.next();
      env.run_op(d, cpl);
      if (cpl.status != SFU_STATUS_OK) continue;
      doorbell = env.sw.last_doorbell_slot;
      expected = env.mon.first_free_slot(doorbell + 2);
      sfu_log::check(longint'(cpl.stamp) == expected, $sformatf(
                     "slot_pacing: %s tag %h rung at stamp %0d ran in slot %0d, not %0d",
                     sfu_op_name(
                         cpl.opcode
                     ),
                     cpl.tag,
                     doorbell,
                     cpl.stamp,
                     expected
                     ));
      if (longint'(cpl.stamp) - doorbell > worst) worst = longint'(cpl.stamp) - doorbell;
      env.wait_cycles(env.rng.below(4));
    end
  endtask

  task run();
    dem_sfu_op_gen ops;
    sfu_desc_t d;
    sfu_cpl_t cpl;
    bit [1:0] resp;
    bit [31:0] levels;
    longint worst;
    longint unsigned unexplained;
    longint unsigned requests;
    longint unsigned refreshes;
    int unsigned op_count;
    bit [15:0] tags[$];
    bit ok;

    op_count = arg("OPS", 300);
    env.gen.source_weight = '{20, 40, 40};
    env.gen.index_high = 255;
    env.head(1'b1, 14);
    env.traffic(1'b1);
    env.mon.start_measure(0);
    ops = new(env.rng.split(40));
    ops.kind_weight = '{10, 6, 6, 8, 4, 10, 0, 0};

    // Doorbells during initialisation wait without a request
    env.wait_cycles(env.rng.range(20, 200));
    repeat (3) begin
      d = ops.next();
      d.tag = env.sw.new_tag();
      env.poller.want(d.tag);
      tags.push_back(d.tag);
      env.ring(d, resp);
    end
    sfu_log::check(env.mon.requests == 0, "slot_pacing: requests during initialisation");
    foreach (tags[i]) begin
      env.wait_completion(tags[i], cpl, ok);
      sfu_log::check(ok, "slot_pacing: no completion for an operation rung during init");
    end

    // Operations one at a time under continuous traffic
    worst = 0;
    serial_ops(ops, op_count, worst);

    // Nothing waiting: requests only for REFRESH
    unexplained = env.mon.requests_unexplained;
    requests = env.mon.requests;
    refreshes = env.mon.refreshes;
    env.wait_cycles(2 * SFU_REFRESH_PERIOD + 100);
    sfu_log::check(
        env.mon.requests_unexplained == unexplained, $sformatf(
        "slot_pacing: %0d requests with nothing waiting", env.mon.requests_unexplained - unexplained
        ));
    sfu_log::check(env.mon.requests - requests <= env.mon.refreshes - refreshes + 1, $sformatf(
                   "slot_pacing: %0d requests for %0d REFRESHes",
                   env.mon.requests - requests,
                   env.mon.refreshes - refreshes
                   ));

    // Completion queue full: operations behind it are not injectable
    env.completions_stop();
    repeat (SFU_CPL_DEPTH) begin
      d = ops.next();
      while (dem_sfu_model::check(d) != SFU_STATUS_OK) d = ops.next();
      env.ring(d, resp);
    end
    do begin
      env.sw.read_ok(SFU_REG_LEVELS, levels);
    end while (int'(levels[11:8]) != SFU_CPL_DEPTH);
    repeat (3) begin
      d = ops.next();
      env.ring(d, resp);
    end
    unexplained = env.mon.requests_unexplained;
    env.wait_cycles(4 * 16 + 200);
    sfu_log::check(env.mon.requests_unexplained == unexplained, $sformatf(
                   "slot_pacing: %0d requests with the completion queue full",
                   env.mon.requests_unexplained - unexplained
                   ));
    env.sw.read_ok(SFU_REG_LEVELS, levels);
    sfu_log::check(levels[3:0] == 4'd3 && int'(levels[11:8]) == SFU_CPL_DEPTH, $sformatf(
                   "slot_pacing: LEVELS %h with 3 operations behind a full completion queue", levels
                   ));
    env.completions_start();
    env.drain();

    // Requests answered
    env.wait_cycles(20);
    sfu_log::check(
        env.driver.answered == env.driver.requests, $sformatf(
        "slot_pacing: %0d requests, %0d answered", env.driver.requests, env.driver.answered));
    sfu_log::check(
        env.mon.window_max <= 16 && env.mon.window_min >= 15, $sformatf(
        "slot_pacing: %0d to %0d packets per 16 cycles", env.mon.window_min, env.mon.window_max));
    $display(
        "slot_pacing: %0d operations, %0d slot requests, %0d REFRESHes, %0d packets in %0d cycles (%.3f per 16), %0d to %0d packets in any 16 cycles, slot at most %0d cycles after the doorbell",
        env.sw.doorbells, env.mon.requests, env.mon.refreshes, env.mon.measure_accepts,
        env.mon.measure_cycles,
        16.0 * real'(env.mon.measure_accepts) / real'(env.mon.measure_cycles), env.mon.window_min,
        env.mon.window_max, worst);
  endtask
endclass

// Overload on one meter: the green bytes over the run give CIR, green and
// yellow bytes give PIR, each within 1% of the configured rate
class dem_sfu_test_conform_rate extends dem_sfu_traffic_test;
  int unsigned gbps;

  function new(string name, int unsigned gbps);
    super.new(name);
    this.gbps  = gbps;
    max_cycles = 1_500_000;
  endfunction

  // Rate units to Gb/s at 450 MHz
  static function real to_gbps(real rate_units);
    return rate_units * 8.0 * 450.0e6 / real'(64'd1 << SFU_FRAC_BITS) / 1.0e9;
  endfunction

  task run();
    longint unsigned packets;
    int unsigned cir;
    int unsigned pir;
    int unsigned burst;
    int unsigned meter;
    sfu_desc_t d;
    sfu_cpl_t cpl;
    longint unsigned green_bytes;
    longint unsigned yellow_bytes;
    longint unsigned red_bytes;
    real green_rate;
    real peak_rate;
    real cir_gbps;
    real pir_gbps;

    packets = longint'(arg("PACKETS", 200_000));
    case (gbps)
      1: cir = SFU_RATE_1G;
      10: cir = SFU_RATE_10G;
      100: cir = SFU_RATE_100G;
      default: cir = SFU_RATE_400G;
    endcase
    pir = 2 * cir < SFU_RATE_LIMIT ? 2 * cir : SFU_RATE_LIMIT - 1;

    // Short packets at the low rates, so that the burst is a small part of the run
    case (gbps)
      1: env.gen.length_max = 128;
      10: env.gen.length_max = 256;
      default: env.gen.length_max = 1518;
    endcase
    env.gen.length_min = gbps >= 400 ? 256 : 64;
    // Bursts of a few packets at the high rates, where the run is long
    // against them, so that Tc seldom overflows while Tp refills
    burst = gbps >= 100 ? 8 * env.gen.length_max : env.gen.length_max;
    env.gen.small_percent = 0;
    env.gen.ctr_percent = 100;
    env.gen.mtr_percent = 100;
    env.gen.color_weight = '{1, 1, 1, 1};
    meter = env.rng.below(SFU_METERS);
    env.gen.hot_ctr = {meter};
    env.gen.hot_mtr = {meter};
    env.gen.source_weight = '{100, 0, 0};

    d = sfu_make_mtr_set(meter, cir, pir, burst, burst, 1'b1, 1'b0, 1'b1);
    expect_status(d, SFU_STATUS_OK, cpl);
    env.mon.start_measure(packets);
    env.driver.budget = longint'(packets);
    env.traffic(1'b1);
    env.driver.wait_budget();
    env.traffic(1'b0);
    env.wait_cycles(SFU_RESULT_EDGES + 2);

    green_bytes = env.mon.metered_bytes[SFU_GREEN];
    yellow_bytes = env.mon.metered_bytes[SFU_YELLOW];
    red_bytes = env.mon.metered_bytes[SFU_RED];
    green_rate = real'(green_bytes) / real'(env.mon.measure_cycles);
    peak_rate = real'(green_bytes + yellow_bytes) / real'(env.mon.measure_cycles);
    cir_gbps = to_gbps(real'(cir));
    pir_gbps = to_gbps(real'(pir));
    sfu_log::check(
        env.mon.measure_accepts == packets && env.mon.measure_cycles == packets, $sformatf(
        "%s: %0d packets in %0d cycles", name, env.mon.measure_accepts, env.mon.measure_cycles));
    sfu_log::check(red_bytes > green_bytes + yellow_bytes, $sformatf(
                   "%s: the meter was not overloaded", name));
    sfu_log::check(
        green_rate * 8.0 * 0.45 >= cir_gbps * 0.99 && green_rate * 8.0 * 0.45 <= cir_gbps * 1.01,
        $sformatf(
        "%s: green %.4f Gb/s against CIR %.4f Gb/s", name, green_rate * 8.0 * 0.45, cir_gbps));
    sfu_log::check(
        peak_rate * 8.0 * 0.45 >= pir_gbps * 0.99 && peak_rate * 8.0 * 0.45 <= pir_gbps * 1.01,
        $sformatf(
        "%s: green and yellow %.4f Gb/s against PIR %.4f Gb/s",
        name,
        peak_rate * 8.0 * 0.45,
        pir_gbps
        ));
    d = sfu_make_desc(SFU_OP_MTR_READ, meter);
    expect_status(d, SFU_STATUS_OK, cpl);
    $display(
        "%s: %0d packets in %0d cycles, green %.4f Gb/s for CIR %.4f Gb/s (%.3f%%), green and yellow %.4f Gb/s for PIR %.4f Gb/s (%.3f%%)",
        name, env.mon.measure_accepts, env.mon.measure_cycles, green_rate * 8.0 * 0.45, cir_gbps,
        100.0 * (green_rate * 8.0 * 0.45 / cir_gbps - 1.0), peak_rate * 8.0 * 0.45, pir_gbps,
        100.0 * (peak_rate * 8.0 * 0.45 / pir_gbps - 1.0));
  endtask
endclass

// Reset values, access types, unmapped offsets and the 64-bit counts
class dem_sfu_test_regs extends dem_sfu_traffic_test;
  function new();
    super.new("regs");
    wait_for_init = 1'b0;
    max_cycles = 1_000_000;
  endfunction

  // Reset value of a register, for those that have one
  static function bit [31:0] reset_value(bit [11:0] addr);
    case (addr)
      SFU_REG_ID: return SFU_ID_VALUE;
      SFU_REG_BUILD: return SFU_BUILD_VALUE;
      SFU_REG_GEOMETRY: return SFU_GEOMETRY_VALUE;
      default: return 32'h0;
    endcase
  endfunction

  // An address of the word with random low bits, which are ignored
  function bit [11:0] any_byte(bit [11:0] word);
    return word | 12'(env.rng.below(4));
  endfunction

  task run();
    bit [31:0] value;
    bit [31:0] expected;
    bit [31:0] written;
    bit [31:0] mask;
    bit [31:0] prior[bit [11:0]];
    bit [1:0] resp;
    bit [3:0] strb;
    bit [11:0] word;
    longint slot;
    bit lost;
    int unsigned unmapped;
    int unsigned meters[$];
    sfu_counts_t counts;
    sfu_desc_t d;
    sfu_cpl_t cpl;
    bit [63:0] start_packets;

    // Every register right after reset, before initialisation ends
    for (int offset = 0; offset < 'h1000; offset += 4) begin
      word = 12'(offset);
      if (sfu_reg_kind(word) == REG_UNMAPPED) continue;
      env.read_reg(any_byte(word), value, resp);
      sfu_log::check(resp == AXI_OKAY && value == reset_value(word), $sformatf(
                     "regs: %h reads %h answering %0d after reset, expected %h",
                     word,
                     value,
                     resp,
                     reset_value(
                         word
                     )
                     ));
    end
    env.wait_init();
    env.sw.read_ok(SFU_REG_STATUS, value);
    sfu_log::check(value[0] == 1'b1, $sformatf("regs: STATUS %h after initialisation", value));

    // Read-write registers with random strobes
    repeat (6) begin
      for (int offset = 0; offset < 'h1000; offset += 4) begin
        word = 12'(offset);
        if (sfu_reg_kind(word) != REG_RW) continue;
        env.read_reg(word, value, resp);
        written = 32'(env.rng.next());
        strb = 4'(env.rng.below(16));
        env.write_reg(any_byte(word), written, resp, strb);
        sfu_log::check(resp == AXI_OKAY, $sformatf("regs: write of %h answered %0d", word, resp));
        mask = sfu_strobe_mask(strb);
        expected = ((value & ~mask) | (written & mask)) & sfu_reg_mask(word);
        env.read_reg(any_byte(word), value, resp);
        sfu_log::check(resp == AXI_OKAY && value == expected, $sformatf(
                       "regs: %h reads %h after writing %h with strobes %b, expected %h",
                       word,
                       value,
                       written,
                       strb,
                       expected
                       ));
      end
    end
    env.write_reg(SFU_REG_IRQ_ENABLE, 32'h0, resp);

    // Read-only and write-only registers: writes ignored with OKAY, write-only reads 0
    for (int offset = 0; offset < 'h1000; offset += 4) begin
      word = 12'(offset);
      if (sfu_reg_kind(word) == REG_RO) begin
        env.read_reg(word, prior[word], resp);
        env.write_reg(any_byte(word), 32'(env.rng.next()), resp);
        sfu_log::check(resp == AXI_OKAY, $sformatf(
                       "regs: write of read-only %h answered %0d", word, resp));
        env.read_reg(word, value, resp);
        if (word != SFU_REG_STATUS) begin
          sfu_log::check(
              value == prior[word], $sformatf(
              "regs: read-only %h changed from %h to %h by a write", word, prior[word], value));
        end
      end else if (sfu_reg_kind(word) == REG_WO) begin
        env.read_reg(any_byte(word), value, resp);
        sfu_log::check(resp == AXI_OKAY && value == 0, $sformatf(
                       "regs: write-only %h reads %h answering %0d", word, value, resp));
      end
    end
    env.sw.read_ok(SFU_REG_LEVELS, value);
    sfu_log::check(value == 0, $sformatf("regs: LEVELS %h after reads of DOORBELL", value));

    // Unmapped offsets answer SLVERR, reads returning 0, and writes change nothing
    unmapped = 0;
    for (int offset = 0; offset < 'h1000; offset += 4) begin
      word = 12'(offset);
      if (sfu_reg_kind(word) != REG_UNMAPPED) continue;
      unmapped++;
      env.read_reg(any_byte(word), value, resp);
      sfu_log::check(resp == AXI_SLVERR && value == 0, $sformatf(
                     "regs: unmapped %h reads %h answering %0d", word, value, resp));
      env.write_reg(any_byte(word), 32'(env.rng.next()), resp, 4'(env.rng.below(16)));
      sfu_log::check(resp == AXI_SLVERR, $sformatf(
                     "regs: write of unmapped %h answered %0d", word, resp));
    end
    foreach (prior[addr]) begin
      if (addr == SFU_REG_STATUS) continue;
      env.read_reg(addr, value, resp);
      sfu_log::check(
          value == prior[addr], $sformatf(
          "regs: %h changed from %h to %h by writes of unmapped offsets", addr, prior[addr], value
          ));
    end
    env.sw.read_ok(SFU_REG_LEVELS, value);
    sfu_log::check(value == 0, $sformatf("regs: LEVELS %h after writes of unmapped offsets", value
                   ));

    // The IRQ_STATUS error bit is write-one-to-clear under its strobe,
    // and the completion bit ignores writes
    env.completions_stop();
    d = sfu_make_desc(4'd0, 0);
    d.tag = env.sw.new_tag();
    env.ring(d, resp);
    do env.sw.read_ok(SFU_REG_IRQ_STATUS, value); while (value[1:0] != 2'b11);
    env.write_reg(SFU_REG_IRQ_STATUS, 32'h0000_0001, resp);
    env.sw.read_ok(SFU_REG_IRQ_STATUS, value);
    sfu_log::check(value == 32'h3, $sformatf("regs: IRQ_STATUS %h after writing 1 to bit 0", value
                   ));
    env.write_reg(SFU_REG_IRQ_STATUS, 32'h0000_0002, resp, 4'b1110);
    env.sw.read_ok(SFU_REG_IRQ_STATUS, value);
    sfu_log::check(value == 32'h3, $sformatf(
                   "regs: IRQ_STATUS %h after writing 1 to bit 1 without its strobe", value));
    env.write_reg(SFU_REG_IRQ_STATUS, 32'hFFFF_FFFE, resp, 4'b0001);
    env.sw.read_ok(SFU_REG_IRQ_STATUS, value);
    sfu_log::check(value == 32'h1, $sformatf("regs: IRQ_STATUS %h after clearing bit 1", value));
    env.completions_start();
    env.drain();

    // Global counts under metered traffic: LO as of the edge that took its
    // read, HI the upper half latched by that read, for each count
    pick_indices(4, SFU_METERS, meters);
    configure_meters(meters, 1 << 22, 1 << 23, 3000);
    env.gen.hot_mtr = meters;
    env.gen.hot_ctr = meters;
    env.gen.source_weight = '{80, 0, 20};
    env.gen.gap_percent = 2;
    env.gen.gap_max = 3;
    env.traffic(1'b1);
    repeat (200) begin
      int which;
      bit [11:0] lo;
      which = env.rng.below(4);
      lo = sfu_count_reg(which);
      env.axi.read(lo, value, resp, slot, lost);
      counts = env.mon.counts_at(slot);
      case (which)
        0: expected = counts.green[31:0];
        1: expected = counts.yellow[31:0];
        2: expected = counts.red[31:0];
        default: expected = counts.init[31:0];
      endcase
      sfu_log::check(
          !lost && value == expected, $sformatf(
          "regs: %h reads %0d, %0d counted by the edge with stamp %0d", lo, value, expected, slot));
      case (which)
        0: expected = counts.green[63:32];
        1: expected = counts.yellow[63:32];
        2: expected = counts.red[63:32];
        default: expected = counts.init[63:32];
      endcase
      env.wait_cycles(env.rng.below(20));
      env.sw.read_ok(lo + 12'h4, value);
      sfu_log::check(value == expected, $sformatf(
                     "regs: %h reads %h, latched %h", lo + 12'h4, value, expected));
    end
    env.traffic(1'b0);

    // A counter carried across 2^32 packets and bytes reads back whole
    d = sfu_make_desc(SFU_OP_CTR_WRITE, meters[0]);
    start_packets = 64'hFFFF_FFF0;
    d.packets = start_packets;
    d.bytes = 64'hFFFF_FFFF_FFFF_0000;
    expect_status(d, SFU_STATUS_OK, cpl);
    env.traffic(1'b1);
    env.wait_cycles(200);
    env.traffic(1'b0);
    env.wait_cycles(SFU_RESULT_EDGES + 2);
    d = sfu_make_desc(SFU_OP_CTR_READ, meters[0]);
    expect_status(d, SFU_STATUS_OK, cpl);
    sfu_log::check(cpl.packets > 64'h1_0000_0000 || SFU_PKT_BITS < 64, $sformatf(
                   "regs: counter %0d reads %h packets", meters[0], cpl.packets));
    $display("regs: %0d unmapped offsets, %0d reads, %0d writes", unmapped, env.axi.reads,
             env.axi.writes);
  endtask
endclass

// BADCMD, BADARG of every kind, and the doorbell to a full command queue
class dem_sfu_test_errors extends dem_sfu_traffic_test;
  function new();
    super.new("errors");
    max_cycles = 1_000_000;
  endfunction

  // irq after the enables and status have settled
  task check_irq(bit expected, string what);
    env.wait_cycles(3);
    sfu_log::check(env.sys.irq === expected, $sformatf("errors: irq %b %s", env.sys.irq, what));
  endtask

  task clear_error();
    bit [1:0] resp;
    env.write_reg(SFU_REG_IRQ_STATUS, SFU_IRQ_ERROR, resp);
  endtask

  task run();
    dem_sfu_op_gen ops;
    sfu_desc_t d;
    sfu_cpl_t cpl;
    bit [1:0] resp;
    bit [31:0] value;
    bit [31:0] refused;
    int unsigned meter;
    int unsigned badarg;

    env.gen.gap_percent = 10;
    env.gen.gap_max = 4;
    env.traffic(1'b1);
    env.head(1'b1, 14);
    ops = new(env.rng.split(50));
    meter = env.rng.below(SFU_METERS);
    ops.hot_mtr = {meter};

    // BADCMD for every unknown opcode, each setting the error bit
    for (int opcode = 0; opcode < 16; opcode++) begin
      if (opcode >= 1 && opcode <= 4) continue;
      d = sfu_make_desc(4'(opcode), env.rng.below(SFU_COUNTERS));
      expect_status(d, SFU_STATUS_BADCMD, cpl);
      env.sw.read_ok(SFU_REG_IRQ_STATUS, value);
      sfu_log::check(value[1], $sformatf("errors: no error bit after BADCMD of opcode %0d", opcode
                     ));
      check_irq(1'b0, "with every enable clear");
      clear_error();
    end

    // BADARG of every kind, and the legal values at each limit
    badarg = 0;
    for (int kind = 0; kind < BAD_KINDS; kind++) begin
      repeat (3) begin
        d = ops.bad_arg(sfu_bad_arg_e'(kind));
        expect_status(d, SFU_STATUS_BADARG, cpl);
        badarg++;
      end
    end
    d = sfu_make_desc(SFU_OP_CTR_READ, SFU_COUNTERS - 1);
    expect_status(d, SFU_STATUS_OK, cpl);
    d = sfu_make_desc(SFU_OP_CTR_WRITE, SFU_COUNTERS);
    expect_status(d, SFU_STATUS_BADARG, cpl);
    d = sfu_make_desc(SFU_OP_MTR_READ, SFU_METERS);
    expect_status(d, SFU_STATUS_BADARG, cpl);
    d = sfu_make_mtr_set(
        SFU_METERS - 1,
        SFU_RATE_LIMIT - 1,
        SFU_RATE_LIMIT - 1,
        SFU_BURST_MAX,
        SFU_BURST_MAX,
        1'b1,
        1'b0,
        1'b0
    );
    expect_status(d, SFU_STATUS_OK, cpl);
    d.cir = SFU_RATE_LIMIT;
    expect_status(d, SFU_STATUS_BADARG, cpl);
    d.cir = SFU_RATE_LIMIT - 1;
    d.pbs = SFU_BURST_MAX + 1;
    expect_status(d, SFU_STATUS_BADARG, cpl);
    d = sfu_make_mtr_set(meter, 1000, 999, 0, 0, 1'b1, 1'b1, 1'b1);
    expect_status(d, SFU_STATUS_BADARG, cpl);
    d.pir = 1000;
    expect_status(d, SFU_STATUS_OK, cpl);

    // The error bit drives irq with its enable, and clears by writing 1
    env.write_reg(SFU_REG_IRQ_ENABLE, SFU_IRQ_ERROR, resp);
    check_irq(1'b1, "with the error bit and its enable set");
    clear_error();
    check_irq(1'b0, "after the error bit was cleared");
    env.write_reg(SFU_REG_IRQ_ENABLE, 32'h0, resp);

    // Both queues full: completions left unread, then the doorbell refused
    env.completions_stop();
    env.sw.retry_refused = 1'b0;
    env.sw.read_ok(SFU_REG_CNT_REFUSED, refused);
    repeat (SFU_CPL_DEPTH) begin
      d = ops.next();
      while (dem_sfu_model::check(d) != SFU_STATUS_OK) d = ops.next();
      env.ring(d, resp);
    end
    do env.sw.read_ok(SFU_REG_LEVELS, value); while (int'(value[11:8]) != SFU_CPL_DEPTH);
    env.write_reg(SFU_REG_IRQ_ENABLE, SFU_IRQ_CPL, resp);
    check_irq(1'b1, "with completions waiting and their enable set");
    repeat (SFU_CMD_DEPTH) begin
      d = ops.next();
      env.ring(d, resp);
      sfu_log::check(resp == AXI_OKAY, "errors: doorbell refused before the queue was full");
    end
    env.sw.read_ok(SFU_REG_LEVELS, value);
    sfu_log::check(int'(value[3:0]) == SFU_CMD_DEPTH && int'(value[11:8]) == SFU_CPL_DEPTH,
                   $sformatf("errors: LEVELS %h with both queues full", value));
    env.sw.read_ok(SFU_REG_IRQ_STATUS, value);
    sfu_log::check(!value[1], $sformatf("errors: IRQ_STATUS %h before the refused doorbell", value
                   ));
    d = ops.next();
    env.ring(d, resp);
    sfu_log::check(resp == AXI_SLVERR, $sformatf(
                   "errors: doorbell to a full command queue answered %0d", resp));
    env.sw.read_ok(SFU_REG_CNT_REFUSED, value);
    sfu_log::check(value == refused + 1, $sformatf(
                   "errors: CNT_REFUSED %0d after %0d", value, refused));
    env.sw.read_ok(SFU_REG_IRQ_STATUS, value);
    sfu_log::check(value[1:0] == 2'b11, $sformatf(
                   "errors: IRQ_STATUS %h after the refused doorbell", value));
    env.sw.read_ok(SFU_REG_LEVELS, value);
    sfu_log::check(int'(value[3:0]) == SFU_CMD_DEPTH, $sformatf(
                   "errors: LEVELS %h after the refused doorbell", value));
    env.write_reg(SFU_REG_IRQ_ENABLE, SFU_IRQ_ERROR, resp);
    check_irq(1'b1, "with the error bit and its enable set");
    env.write_reg(SFU_REG_IRQ_ENABLE, 32'h0, resp);
    check_irq(1'b0, "with every enable clear");
    clear_error();
    env.sw.retry_refused = 1'b1;
    env.completions_start();
    env.drain();
    $display("errors: %0d BADCMD, %0d BADARG, %0d refused doorbells",
             env.poller.status_count[SFU_STATUS_BADCMD],
             env.poller.status_count[SFU_STATUS_BADARG], env.sw.refused);
  endtask
endclass

function automatic dem_sfu_test make_main_test(string name);
  dem_sfu_test_smoke smoke;
  dem_sfu_test_random random_test;
  dem_sfu_test_rate rate;
  dem_sfu_test_latency latency;
  dem_sfu_test_slot_pacing slot_pacing;
  dem_sfu_test_conform_rate conform;
  dem_sfu_test_regs regs;
  dem_sfu_test_errors errors;
  int unsigned value;
  case (name)
    "smoke": begin
      smoke = new();
      return smoke;
    end
    "random": begin
      random_test = new();
      return random_test;
    end
    "rate_pair": begin
      rate = new(name, RATE_PAIR, 2);
      return rate;
    end
    "rate_random": begin
      rate = new(name, RATE_RANDOM, 0);
      return rate;
    end
    "latency": begin
      latency = new();
      return latency;
    end
    "slot_pacing": begin
      slot_pacing = new();
      return slot_pacing;
    end
    "regs": begin
      regs = new();
      return regs;
    end
    "errors": begin
      errors = new();
      return errors;
    end
    default: ;
  endcase

  // rate_same is distance 1, rate_d1 to rate_d7 the distances
  if (name == "rate_same") begin
    rate = new(name, RATE_DISTANCE, 1);
    return rate;
  end
  if ($sscanf(name, "rate_d%d", value) == 1 && value >= 1 && value <= 7) begin
    rate = new(name, RATE_DISTANCE, value);
    return rate;
  end
  if ($sscanf(name, "conform_rate_%dg", value) == 1 && value inside {1, 10, 100, 400}) begin
    conform = new(name, value);
    return conform;
  end
  return null;
endfunction
