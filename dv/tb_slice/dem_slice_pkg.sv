// Pipeline head, cross-block monitor and tests of the slice testbench
package dem_slice_pkg;

  import dem_tb_pkg::*;
  import dem_env_pkg::*;

  // Stage fields of the action, as in the stage specification's integration example
  localparam int SLICE_INDEX_BITS = 15;
  localparam int SLICE_CTR_INDEX_LSB = 0;
  localparam int SLICE_CTR_EN_BIT = 15;
  localparam int SLICE_MTR_INDEX_LSB = 16;
  localparam int SLICE_MTR_EN_BIT = 31;

  // Stage figures taken from its testbench package
  localparam longint SLICE_INIT_LENGTH = longint'(dem_sfu_tb_pkg::SFU_INIT_LENGTH);
  localparam int SLICE_COUNTERS = dem_sfu_tb_pkg::SFU_COUNTERS;
  localparam int SLICE_METERS = dem_sfu_tb_pkg::SFU_METERS;
  localparam int SLICE_STAGE_RESULT_EDGES = dem_sfu_env_pkg::SFU_RESULT_EDGES;

  // Register fields the tests read
  localparam bit [11:0] SLICE_SFU_LEVELS = dem_sfu_tb_pkg::SFU_REG_LEVELS;

  typedef dem_sfu_tb_pkg::sfu_desc_t slice_desc_t;
  typedef dem_sfu_tb_pkg::sfu_cpl_t slice_cpl_t;

  // What the stage makes of a lookup result
  typedef struct packed {
    bit ctr_en;
    bit [SLICE_INDEX_BITS-1:0] ctr_index;
    bit mtr_en;
    bit [SLICE_INDEX_BITS-1:0] mtr_index;
  } slice_fields_t;

  // A miss returns action 0. Indices of a disabled counter or meter are
  // ignored by the stage, so they are left out.
  function automatic slice_fields_t slice_fields(dem_res_t state);
    slice_fields_t fields;
    fields = '0;
    if (!state.hit) return fields;
    fields.ctr_en = state.action[SLICE_CTR_EN_BIT];
    fields.mtr_en = state.action[SLICE_MTR_EN_BIT];
    if (fields.ctr_en) fields.ctr_index = state.action[SLICE_CTR_INDEX_LSB+:SLICE_INDEX_BITS];
    if (fields.mtr_en) fields.mtr_index = state.action[SLICE_MTR_INDEX_LSB+:SLICE_INDEX_BITS];
    return fields;
  endfunction

  // Action of a flow. Bits [63:32] are free for MODIFY.
  function automatic dem_action_t slice_action(bit ctr_en, int ctr_index, bit mtr_en, int mtr_index,
                                               bit [31:0] upper);
    dem_action_t action;
    action = '0;
    action[SLICE_CTR_INDEX_LSB+:SLICE_INDEX_BITS] = SLICE_INDEX_BITS'(ctr_index);
    action[SLICE_CTR_EN_BIT] = ctr_en;
    action[SLICE_MTR_INDEX_LSB+:SLICE_INDEX_BITS] = SLICE_INDEX_BITS'(mtr_index);
    action[SLICE_MTR_EN_BIT] = mtr_en;
    action[63:32] = upper;
    return action;
  endfunction

  // One slot request: the edge that registered it at the head and the accept
  // edge of the cycle held for it
  typedef struct {
    longint unsigned request;
    longint unsigned held;
  } slice_hold_t;

  // Pipeline head. It offers a lookup from the key pool in every cycle it
  // can, with the parser's length and pre-color beside it. A slot request is
  // registered at the head, and the cycle after it holds lkp_valid low with
  // the pending key kept back for the next cycle.
  class dem_slice_head;
    virtual dem_lkp_if lkp;
    virtual dem_slice_if parser;
    virtual dem_sfu_pkt_if stage;
    virtual dem_sys_if sys;
    dem_rng rng;
    dem_key_pool pool;

    bit enabled;
    longint unsigned requests;
    longint unsigned holds;
    longint unsigned holds_ready_low;
    slice_hold_t hold_log[$];

    // Held cycles less than 16 cycles from one with lkp_ready low, and the
    // first such pair
    longint unsigned close_pairs;
    longint unsigned first_pair_ready_low;
    longint unsigned first_pair_held;
    local longint last_ready_low;
    local longint last_held;

    local bit request_q;
    local bit driven;
    local bit pending;
    local dem_key_t key;
    local bit [15:0] tag;
    local bit [13:0] length;
    local bit [1:0] color;
    local bit [15:0] next_tag;

    function new(virtual dem_lkp_if lkp, virtual dem_slice_if parser, virtual dem_sfu_pkt_if stage,
                 virtual dem_sys_if sys, dem_rng rng, dem_key_pool pool);
      this.lkp = lkp;
      this.parser = parser;
      this.stage = stage;
      this.sys = sys;
      this.rng = rng;
      this.pool = pool;
      enabled = 1'b0;
      requests = 0;
      holds = 0;
      holds_ready_low = 0;
      close_pairs = 0;
      last_ready_low = -64;
      last_held = -64;
      request_q = 1'b0;
      pending = 1'b0;
      next_tag = '0;
      drive_idle();
    endfunction

    // Lengths mostly of Ethernet frames, some runts and some jumbo
    local function void draw();
      int unsigned roll;
      key = pool.draw(rng);
      tag = next_tag;
      next_tag++;
      roll = rng.below(100);
      if (roll < 2) length = 14'(rng.below(64));
      else if (roll < 20) length = 14'(rng.range(64, 128));
      else if (roll < 90) length = 14'(rng.range(64, 1518));
      else length = 14'(rng.range(1519, 16383));
      roll = rng.below(100);
      color = (roll < 60) ? 2'd0 : (roll < 80) ? 2'd1 : (roll < 95) ? 2'd2 : 2'd3;
      pending = 1'b1;
    endfunction

    local function void drive_idle();
      lkp.valid <= 1'b0;
      lkp.key <= rng.key();
      lkp.tag <= 16'(rng.next());
      parser.length <= 14'(rng.next());
      parser.color <= 2'(rng.next());
    endfunction

    // Drives the port for the coming edge
    local function void offer();
      driven = 1'b0;
      if (enabled && request_q) begin
        holds++;
        hold_log.push_back('{request: sys.cycle, held: sys.cycle + 1});
      end else if (enabled) begin
        if (!pending) draw();
        lkp.valid <= 1'b1;
        lkp.key <= key;
        lkp.tag <= tag;
        parser.length <= length;
        parser.color <= color;
        driven = 1'b1;
        return;
      end
      drive_idle();
    endfunction

    local function void pair(bit held, bit ready_low);
      longint edge_number;
      edge_number = longint'(sys.cycle);
      if (held && edge_number - last_ready_low < 16 ||
          ready_low && !held && edge_number - last_held < 16) begin
        if (close_pairs == 0) begin
          first_pair_ready_low = ready_low && !held ? edge_number : last_ready_low;
          first_pair_held = held ? edge_number : last_held;
        end
        close_pairs++;
      end
      if (held) last_held = edge_number;
      if (ready_low) last_ready_low = edge_number;
    endfunction

    task run();
      forever begin
        offer();
        @(posedge lkp.clk);
        if (driven && lkp.ready === 1'b1 && lkp.rst_n === 1'b1) pending = 1'b0;
        if (enabled && request_q && lkp.ready !== 1'b1) holds_ready_low++;
        if (enabled) pair(request_q, lkp.rst_n === 1'b1 && lkp.ready !== 1'b1);
        request_q = lkp.rst_n === 1'b1 && stage.slot_req === 1'b1;
        if (request_q) requests++;
      end
    endtask
  endclass

  // Follows every lookup from the exact-match port to the stage's input and
  // output. The stage fields of each result are predicted from the
  // exact-match model, and the packets that the stage must count are kept per
  // counter, so that every CTR_READ of a flow can be checked against them.
  class dem_slice_monitor;
    virtual dem_lkp_if lkp;
    virtual dem_slice_if parser;
    virtual dem_sfu_pkt_if stage;
    virtual dem_sys_if sys;
    dem_model model;
    dem_sfu_env_pkg::sfu_clock clock;
    dem_slice_head head;

    typedef struct {
      dem_key_t key;
      bit [15:0] tag;
      bit [13:0] length;
      bit [1:0] color;
      longint unsigned first;
      longint unsigned cycle;
    } slice_lookup_t;

    typedef struct {
      bit [15:0] tag;
      bit counted;
      bit meterable;
    } slice_expect_t;

    typedef struct {
      longint stamp;
      bit [13:0] length;
    } slice_count_t;

    longint unsigned packets;
    longint unsigned init_packets;
    longint unsigned counted_packets;
    longint unsigned counted_bytes;
    longint unsigned meterable_packets;
    longint unsigned metered_packets;
    longint unsigned results;
    longint unsigned reads;
    longint unsigned clearing_reads;
    longint unsigned held_cycles;
    int round_trip_min;
    int round_trip_max;

    // Packets counted per counter over the run, for the report
    longint unsigned hits[int];

    local slice_lookup_t lookups[$];
    local slice_expect_t expected[$];

    // Packets on each counter since its last clearing read, in stamp order
    local slice_count_t since_clear[int][$];

    function new(virtual dem_lkp_if lkp, virtual dem_slice_if parser, virtual dem_sfu_pkt_if stage,
                 virtual dem_sys_if sys, dem_model model, dem_sfu_env_pkg::sfu_clock clock,
                 dem_slice_head head);
      this.lkp = lkp;
      this.parser = parser;
      this.stage = stage;
      this.sys = sys;
      this.model = model;
      this.clock = clock;
      this.head = head;
      packets = 0;
      init_packets = 0;
      counted_packets = 0;
      counted_bytes = 0;
      meterable_packets = 0;
      metered_packets = 0;
      results = 0;
      reads = 0;
      clearing_reads = 0;
      held_cycles = 0;
      round_trip_min = 1 << 30;
      round_trip_max = -1;
    endfunction

    task run();
      forever begin
        @(posedge lkp.clk);
        if (lkp.rst_n !== 1'b1) continue;
        stage_output();
        stage_input();
        accept();
      end
    endtask

    function int unsigned in_flight();
      return lookups.size() + expected.size();
    endfunction

    // Stage fields of every state the key can have been seen in; they must agree
    local function bit predict(slice_lookup_t lookup, output slice_fields_t fields);
      dem_res_t states[$];
      model.states_between(lookup.key, lookup.first, model.applied(), states);
      fields = slice_fields(states[0]);
      foreach (states[i]) if (slice_fields(states[i]) != fields) return 1'b0;
      return 1'b1;
    endfunction

    local function void accept();
      slice_lookup_t lookup;
      if (lkp.valid !== 1'b1 || lkp.ready !== 1'b1) return;
      lookup.key = lkp.key;
      lookup.tag = lkp.tag;
      lookup.length = parser.length;
      lookup.color = parser.color;
      lookup.first = model.applied();
      lookup.cycle = sys.cycle;
      lookups.push_back(lookup);
    endfunction

    // Held cycles reach the stage as idle input cycles
    local function void held();
      slice_hold_t hold;
      int round_trip;
      while (head.hold_log.size() > 0 &&
             head.hold_log[0].held + longint'(DEM_RESULT_DELAY) <= sys.cycle) begin
        hold = head.hold_log.pop_front();
        if (hold.held + longint'(DEM_RESULT_DELAY) < sys.cycle) begin
          dem_log::error($sformatf(
                         "slice: the cycle held at edge %0d was never seen by the stage", hold.held
                         ));
          continue;
        end
        dem_log::check(stage.in_valid === 1'b0, $sformatf(
                       "slice: the cycle held at edge %0d reached the stage as a packet", hold.held
                       ));
        round_trip = int'(sys.cycle - hold.request);
        if (round_trip < round_trip_min) round_trip_min = round_trip;
        if (round_trip > round_trip_max) round_trip_max = round_trip;
        held_cycles++;
      end
    endfunction

    local function void stage_input();
      slice_lookup_t lookup;
      slice_fields_t fields;
      slice_expect_t next;
      longint stamp;
      bit normal;

      held();
      if (stage.in_valid !== 1'b1) return;
      stamp = clock.slot();
      if (lookups.size() == 0) begin
        dem_log::error(
            $sformatf(
            "slice: stage input with tag %h at stamp %0d and no lookup", stage.in_tag, stamp));
        return;
      end
      lookup = lookups.pop_front();
      packets++;

      dem_log::check(
          sys.cycle == lookup.cycle + longint'(DEM_RESULT_DELAY) &&
                     stage.in_tag == lookup.tag && stage.in_length == lookup.length &&
                     stage.in_color == lookup.color,
          $sformatf(
          "slice: stage input tag %h length %0d color %0d at edge %0d, lookup tag %h length %0d color %0d accepted at edge %0d",
          stage.in_tag,
          stage.in_length,
          stage.in_color,
          sys.cycle,
          lookup.tag,
          lookup.length,
          lookup.color,
          lookup.cycle
          ));

      if (!predict(lookup, fields)) begin
        dem_log::error($sformatf(
                       "slice: key %h accepted at edge %0d has states with different stage fields",
                       lookup.key,
                       lookup.cycle
                       ));
      end
      dem_log::check(
          stage.in_ctr_en == fields.ctr_en && stage.in_mtr_en == fields.mtr_en &&
                     (!fields.ctr_en || stage.in_ctr_index == fields.ctr_index) &&
                     (!fields.mtr_en || stage.in_mtr_index == fields.mtr_index),
          $sformatf(
          "slice: tag %h reached the stage as counter %0d/%0d meter %0d/%0d, model %0d/%0d and %0d/%0d",
          lookup.tag,
          stage.in_ctr_en,
          stage.in_ctr_index,
          stage.in_mtr_en,
          stage.in_mtr_index,
          fields.ctr_en,
          fields.ctr_index,
          fields.mtr_en,
          fields.mtr_index
          ));

      normal = stamp >= SLICE_INIT_LENGTH;
      if (!normal) init_packets++;
      next.tag = lookup.tag;
      next.counted = normal && fields.ctr_en;
      next.meterable = normal && fields.mtr_en;
      expected.push_back(next);
      if (next.meterable) meterable_packets++;
      if (next.counted) begin
        since_clear[int'(fields.ctr_index)].push_back('{stamp: stamp, length: lookup.length});
        hits[int'(fields.ctr_index)] = (hits.exists(int'(fields.ctr_index)) ?
                                        hits[int'(fields.ctr_index)] : 0) + 1;
        counted_packets++;
        counted_bytes += longint'(lookup.length);
      end
    endfunction

    // Order and tags are checked against the stage's own model as well. Here
    // the flags are held to what the exact-match model predicts.
    local function void stage_output();
      slice_expect_t next;
      if (stage.out_valid !== 1'b1) return;
      if (expected.size() == 0) begin
        dem_log::error($sformatf("slice: stage result with tag %h and no packet", stage.out_tag));
        return;
      end
      next = expected.pop_front();
      dem_log::check(
          stage.out_tag == next.tag && stage.out_counted == next.counted &&
                     (!stage.out_metered || next.meterable),
          $sformatf(
          "slice: stage result tag %h counted %0d metered %0d, expected tag %h counted %0d%s",
          stage.out_tag,
          stage.out_counted,
          stage.out_metered,
          next.tag,
          next.counted,
          next.meterable ? "" : " and not metered"
          ));
      if (stage.out_metered === 1'b1) metered_packets++;
      results++;
    endfunction

    // A CTR_READ of a flow's counter returns the packets of lower stamps
    // since the last clearing read
    function void counter_read(int index, bit clear, slice_cpl_t cpl);
      longint unsigned packets_expected;
      longint unsigned bytes_expected;
      int count;
      packets_expected = 0;
      bytes_expected = 0;
      count = 0;
      if (since_clear.exists(index)) begin
        for (int i = 0; i < since_clear[index].size(); i++) begin
          if (since_clear[index][i].stamp >= longint'(cpl.stamp)) break;
          packets_expected++;
          bytes_expected += longint'(since_clear[index][i].length);
          count++;
        end
      end
      dem_log::check(cpl.packets == packets_expected && cpl.bytes == bytes_expected, $sformatf(
                     "slice: CTR_READ tag %h of counter %0d at stamp %0d returned %0d packets and %0d bytes, the lookups give %0d and %0d",
                     cpl.tag,
                     index,
                     cpl.stamp,
                     cpl.packets,
                     cpl.bytes,
                     packets_expected,
                     bytes_expected
                     ));
      if (clear) begin
        repeat (count) void'(since_clear[index].pop_front());
        clearing_reads++;
      end
      reads++;
    endfunction
  endclass

  // Base test: both environments, the head and the monitor
  class dem_slice_test;
    string name;
    bit [63:0] seed;
    longint unsigned max_cycles;

    dem_env em;
    dem_sfu_env_pkg::dem_sfu_env sfu;
    dem_slice_head head;
    dem_slice_monitor mon;
    dem_rng rng;

    function new(string name);
      this.name  = name;
      max_cycles = 2_000_000;
    endfunction

    function int unsigned arg(string key, int unsigned fallback);
      int unsigned value;
      if ($value$plusargs({key, "=%d"}, value)) return value;
      return fallback;
    endfunction

    // The environments' own drivers sit on spare bundles, and the monitors
    // are pointed at the ports
    function void build(virtual dem_sys_if sys, virtual dem_axil_if axil, virtual dem_lkp_if lkp,
                        virtual dem_lkp_if lkp_spare, virtual dem_slice_if parser,
                        virtual dem_sfu_sys_if sfu_sys, virtual dem_sfu_axil_if sfu_axil,
                        virtual dem_sfu_pkt_if stage, virtual dem_sfu_pkt_if stage_spare,
                        bit [63:0] seed);
      this.seed = seed;
      em = new(sys, axil, lkp_spare, seed);
      em.lkp_mon.vif = lkp;
      sfu = new(sfu_sys, sfu_axil, stage_spare, seed ^ 64'h5EED_0F0E_5F00_0001);
      sfu.mon.vif = stage;
      rng = em.rng.split(16);
      head = new(lkp, parser, stage, sys, rng.split(1), em.pool);
      mon = new(lkp, parser, stage, sys, em.model, sfu.clock, head);
    endfunction

    virtual task start();
      fork
        em.poller.run();
        em.lkp_mon.run();
        sfu.poller.run();
        sfu.mon.run();
        head.run();
        mon.run();
      join_none
    endtask

    virtual task run();
    endtask

    virtual function bit checked();
      return mon.results > 0;
    endfunction

    task run_test();
      longint unsigned start_cycle;
      int unsigned errors;
      start_cycle = em.sys.cycle;
      $display(
          "TEST %s seed %0d: flow build (latency %0d) into the stage (%0d counters, %0d meters)",
          name, seed, SPEC_LATENCY, SLICE_COUNTERS, SLICE_METERS);
      start();
      run();
      em.finish();
      sfu.finish();
      $display(
          "TEST %s: %0d cycles, %0d lookups and %0d completions checked in the exact-match unit, %0d packets and %0d operations in the stage",
          name, em.sys.cycle - start_cycle, em.sb.lookups_checked, em.sb.completions_checked,
          sfu.sb.packets_checked, sfu.sb.operations_checked);
      errors = dem_log::errors + em.sb.errors + dem_sfu_env_pkg::sfu_log::errors + sfu.sb.errors;
      if (errors == 0 && checked() && em.sb.lookups_checked > 0 && sfu.sb.packets_checked > 0) begin
        $display("TEST %s PASSED", name);
      end else begin
        $error(
            "TEST %s FAILED: %0d slice and exact-match errors, %0d exact-match scoreboard errors, %0d stage errors, %0d stage scoreboard errors",
            name, dem_log::errors, em.sb.errors, dem_sfu_env_pkg::sfu_log::errors, sfu.sb.errors);
      end
    endtask
  endclass

  // Flows inserted during the stage's init sweep, then lookups every cycle
  // the head can while both blocks have commands pending, with every result,
  // completion and counter checked, and the lookup rate measured. The rate
  // target is checked where check_rate is set.
  class dem_slice_test_traffic extends dem_slice_test;

    // Flows, and keys that are toggled in and out of the table with both
    // enables clear. Every key is one base key apart in the low word, so a
    // descriptor stages in a few writes.
    dem_key_t flow_keys[$];
    dem_action_t flow_actions[$];
    dem_key_t side_keys[$];
    dem_key_t absent_keys[$];
    int unsigned flow_meters[$];
    int unsigned live_flows;
    local int flow_of_tag[bit [15:0]];
    local bit flow_counter[int];

    // Stage operations by software tag, and the final reads among them
    local slice_desc_t stage_ops[bit [15:0]];
    local bit final_reads[bit [15:0]];
    int unsigned final_done;

    // Command traffic of both blocks
    bit em_stop;
    bit em_busy;
    longint unsigned em_sent;
    bit stage_stop;
    bit stage_busy;
    longint unsigned stage_sent;
    int unsigned stage_gap;

    bit check_rate;
    int unsigned default_lookups;

    function new(string name, bit check_rate, int unsigned default_lookups);
      super.new(name);
      this.check_rate = check_rate;
      this.default_lookups = default_lookups;
      max_cycles = 1_500_000;
      stage_gap = 0;
    endfunction

    virtual function bit checked();
      return mon.results > 0 && mon.reads > 0 && final_done == flow_keys.size() &&
          flow_keys.size() > 0;
    endfunction

    virtual task start();
      super.start();
      fork
        watch_em();
        watch_stage();
      join_none
    endtask

    // Flow keys with distinct counters; meters shared among a few flows.
    // One flow in eight is not counted and one in four is not metered.
    local function void make_keys(int unsigned flows, int unsigned meters);
      dem_key_t base;
      bit used_word[bit [31:0]];
      bit used_meter[int];
      bit [31:0] word;
      int index;
      base = rng.key();
      repeat (meters) begin
        do index = int'(rng.below(SLICE_METERS)); while (used_meter.exists(index));
        used_meter[index] = 1'b1;
        flow_meters.push_back(index);
      end
      repeat (flows + 32 + 32) begin
        do word = 32'(rng.next()); while (used_word.exists(word));
        used_word[word] = 1'b1;
        if (flow_keys.size() < flows) begin
          do index = int'(rng.below(SLICE_COUNTERS)); while (flow_counter.exists(index));
          flow_counter[index] = 1'b1;
          flow_keys.push_back(base ^ dem_key_t'(word));
          flow_actions.push_back(slice_action(
                                 rng.below(
                                     8
                                 ) != 0,
                                 index,
                                 rng.below(
                                     4
                                 ) != 0,
                                 int'(flow_meters[rng.below(
                                     meters
                                 )]),
                                 32'(rng.next())
                                 ));
        end else if (side_keys.size() < 32) begin
          side_keys.push_back(base ^ dem_key_t'(word));
        end else begin
          absent_keys.push_back(base ^ dem_key_t'(word));
        end
      end
    endfunction

    // Action of a side key: bits set at random, both enables clear
    local function dem_action_t side_action();
      dem_action_t action;
      action = rng.action();
      action[SLICE_CTR_EN_BIT] = 1'b0;
      action[SLICE_MTR_EN_BIT] = 1'b0;
      return action;
    endfunction

    // Adds a flow to the lookup pool once its INSERT completion is read
    task watch_em();
      int seen;
      dem_cpl_t cpl;
      int flow;
      seen = 0;
      forever begin
        @(posedge em.sys.clk);
        while (seen < em.poller.received.size()) begin
          cpl = em.poller.received[seen];
          seen++;
          if (cpl.opcode != DEM_OP_INSERT || !flow_of_tag.exists(cpl.tag)) continue;
          flow = flow_of_tag[cpl.tag];
          flow_of_tag.delete(cpl.tag);
          if (cpl.status == DEM_ST_OK || cpl.status == DEM_ST_STASHED) begin
            em.pool.add(flow_keys[flow]);
            live_flows++;
          end else begin
            dem_log::error($sformatf(
                           "slice: INSERT of flow %0d answered %s", flow, status_name(cpl.status)));
          end
        end
      end
    endtask

    // Checks each CTR_READ of a flow's counter against the lookups
    task watch_stage();
      longint unsigned seen;
      slice_cpl_t cpl;
      slice_desc_t desc;
      int index;
      seen = 0;
      forever begin
        @(posedge em.sys.clk);
        while (seen < sfu.poller.count) begin
          index = sfu.poller.received.size() - int'(sfu.poller.count - seen);
          seen++;
          if (index < 0) begin
            dem_log::error("slice: a stage completion left the poller's list unread");
            continue;
          end
          cpl = sfu.poller.received[index];
          if (!stage_ops.exists(cpl.tag)) begin
            dem_log::error($sformatf("slice: stage completion of unknown tag %h", cpl.tag));
            continue;
          end
          desc = stage_ops[cpl.tag];
          stage_ops.delete(cpl.tag);
          if (final_reads.exists(cpl.tag)) final_done++;
          if (cpl.status == dem_sfu_tb_pkg::SFU_STATUS_OK &&
              desc.opcode == dem_sfu_tb_pkg::SFU_OP_CTR_READ && flow_counter.exists(
                  int'(desc.index)
              )) begin
            mon.counter_read(int'(desc.index), desc.clear, cpl);
          end
        end
      end
    endtask

    local task insert_flows();
      dem_cmd_t c;
      bit [1:0] resp;
      foreach (flow_keys[i]) begin
        c = make_cmd(DEM_OP_INSERT, flow_keys[i], flow_actions[i]);
        c.tag = em.sw.new_tag();
        flow_of_tag[c.tag] = i;
        em.sw.submit_as(c, resp);
        dem_log::check(resp == AXI_OKAY, $sformatf("slice: INSERT of flow %0d not rung", i));
      end
    endtask

    // SEARCH anything, MODIFY a flow's bits [63:32], INSERT a present flow,
    // and INSERT, DELETE and MODIFY of side keys
    local function dem_cmd_t em_command();
      int unsigned roll;
      int unsigned pick;
      dem_action_t action;
      roll = rng.below(100);
      pick = rng.below(flow_keys.size());
      if (roll < 30) begin
        case (rng.below(
            3
        ))
          0: return make_cmd(DEM_OP_SEARCH, flow_keys[pick]);
          1: return make_cmd(DEM_OP_SEARCH, side_keys[rng.below(side_keys.size())]);
          default: return make_cmd(DEM_OP_SEARCH, absent_keys[rng.below(absent_keys.size())]);
        endcase
      end
      if (roll < 55) begin
        action = flow_actions[pick];
        action[63:32] = 32'(rng.next());
        return make_cmd(DEM_OP_MODIFY, flow_keys[pick], action);
      end
      if (roll < 65) return make_cmd(DEM_OP_INSERT, flow_keys[pick], flow_actions[pick]);
      pick = rng.below(side_keys.size());
      if (roll < 80) return make_cmd(DEM_OP_INSERT, side_keys[pick], side_action());
      if (roll < 95) return make_cmd(DEM_OP_DELETE, side_keys[pick]);
      return make_cmd(DEM_OP_MODIFY, side_keys[pick], side_action());
    endfunction

    local task em_traffic();
      dem_cmd_t c;
      bit [1:0] resp;
      em_busy = 1'b1;
      em_sent = 0;
      while (!em_stop) begin
        c = em_command();
        em.sw.submit(c, resp);
        if (resp == AXI_OKAY) em_sent++;
      end
      em_busy = 1'b0;
    endtask

    // Operations of every kind on the flows' counters and meters and on
    // others, but no CTR_WRITE of a flow's counter, whose count the lookups
    // alone give
    local task stage_traffic();
      dem_sfu_env_pkg::dem_sfu_op_gen gen;
      slice_desc_t desc;
      bit [1:0] resp;
      gen = new(sfu.rng.split(16));
      gen.hot_ctr.delete();
      foreach (flow_counter[index]) gen.hot_ctr.push_back(index);
      gen.hot_mtr = flow_meters;

      // Mostly reads, which stage in two writes, so that the queue stays full
      gen.kind_weight = '{30, 10, 2, 6, 2, 20, 1, 1};
      gen.noise_percent = 0;
      stage_busy = 1'b1;
      stage_sent = 0;
      while (!stage_stop) begin
        do begin
          desc = gen.next();
        end while (desc.opcode == dem_sfu_tb_pkg::SFU_OP_CTR_WRITE && flow_counter.exists(
            int'(desc.index)
        ));
        desc.tag = sfu.sw.new_tag();
        stage_ops[desc.tag] = desc;
        sfu.ring(desc, resp);
        if (resp == dem_sfu_env_pkg::AXI_OKAY) stage_sent++;
        sfu.wait_cycles(sfu.rng.below(stage_gap + 1));
      end
      stage_busy = 1'b0;
    endtask

    // Every flow's counter, counted or not, read once at the end
    local task final_counter_reads();
      slice_desc_t desc;
      bit [1:0] resp;
      foreach (flow_actions[i]) begin
        desc = dem_sfu_env_pkg::sfu_make_desc(
            dem_sfu_tb_pkg::SFU_OP_CTR_READ,
            int'(flow_actions[i][SLICE_CTR_INDEX_LSB+:SLICE_INDEX_BITS])
        );
        desc.tag = sfu.sw.new_tag();
        stage_ops[desc.tag] = desc;
        final_reads[desc.tag] = 1'b1;
        sfu.ring(desc, resp);
        dem_log::check(resp == dem_sfu_env_pkg::AXI_OKAY, "slice: final CTR_READ not rung");
      end
      sfu.drain();
      em.wait_cycles(4);
    endtask

    task run();
      int unsigned flows;
      int unsigned meters;
      longint unsigned lookups;
      longint unsigned start;
      longint unsigned holds;
      longint unsigned holds_ready_low;
      longint unsigned requests;
      longint unsigned idle_slots;
      longint unsigned refreshes;
      longint unsigned em_samples;
      longint unsigned em_empty;
      longint unsigned stage_samples;
      longint unsigned stage_empty;
      longint unsigned init_done;
      longint unsigned flows_done;
      longint unsigned counted_flows;
      bit [31:0] value;

      flows   = arg("FLOWS", 512);
      meters  = arg("METERS", 48);
      lookups = 64'(arg("LOOKUPS", default_lookups));
      make_keys(flows, meters);
      em.axi.set_pace(0, 100);
      em.poller.max_gap = 0;
      em.poller.read_all = 1'b0;
      em.sw.backoff_max = 2;
      em.pool.absent_percent = 15;
      sfu.axi.set_pace(0, 100);
      sfu.poller.max_gap = 0;

      // Reset released for both blocks, then the table
      em.wait_cycles(rng.range(4, 12));
      em.reset_release();
      em.wait_ready();

      // Flows inserted during the init sweep, lookups from the start. A flow
      // joins the pool once its completion is read, so its lookups all hit.
      head.enabled = 1'b1;
      insert_flows();
      start = em.sys.cycle;
      while (flow_of_tag.num() > 0 && em.sys.cycle - start < 100_000) em.wait_cycles(1);
      dem_log::check(live_flows == flow_keys.size(), $sformatf(
                     "slice: %0d of %0d flows in the table", live_flows, flow_keys.size()));
      flows_done = longint'(sfu.stamp());
      foreach (side_keys[i]) em.pool.add(side_keys[i]);
      fork
        em_traffic();
      join_none

      // Stage operations queued just before the sweep ends
      sfu.wait_stamp(SLICE_INIT_LENGTH - 256);
      fork
        stage_traffic();
      join_none
      sfu.wait_init();
      init_done = longint'(sfu.stamp());
      do begin
        em.sw.read_ok(REG_LEVELS, value);
      end while (value[3:0] < 4);

      // Measured with commands pending in both blocks
      holds = head.holds;
      holds_ready_low = head.holds_ready_low;
      requests = sfu.mon.requests;
      idle_slots = sfu.mon.idle_slots;
      refreshes = sfu.mon.refreshes;
      em.lkp_mon.start_measure(lookups);
      fork
        begin
          while (em.lkp_mon.measuring) @(posedge em.sys.clk);
          holds = head.holds - holds;
          holds_ready_low = head.holds_ready_low - holds_ready_low;
          requests = sfu.mon.requests - requests;
          idle_slots = sfu.mon.idle_slots - idle_slots;
          refreshes = sfu.mon.refreshes - refreshes;
        end
      join_none
      em_samples = 0;
      em_empty = 0;
      stage_samples = 0;
      stage_empty = 0;
      while (em.lkp_mon.measuring) begin
        fork
          begin
            bit [31:0] levels;
            em.sw.read_ok(REG_LEVELS, levels);
            em_samples++;
            if (levels[3:0] == 0) em_empty++;
          end
          begin
            bit [31:0] levels;
            sfu.sw.read_ok(SLICE_SFU_LEVELS, levels);
            stage_samples++;
            if (levels[3:0] == 0) stage_empty++;
          end
        join
        em.wait_cycles(rng.range(16, 64));
      end
      em.wait_cycles(2);

      // Traffic stopped, lookups drained, every counter read
      em_stop = 1'b1;
      stage_stop = 1'b1;
      while (em_busy || stage_busy) em.wait_cycles(1);
      head.enabled = 1'b0;
      em.wait_cycles(DEM_RESULT_DELAY + SLICE_STAGE_RESULT_EDGES + 4);
      em.drain();
      sfu.drain();
      final_counter_reads();

      counted_flows = 0;
      foreach (flow_actions[i]) begin
        if (flow_actions[i][SLICE_CTR_EN_BIT] && mon.hits.exists(
                int'(flow_actions[i][SLICE_CTR_INDEX_LSB+:SLICE_INDEX_BITS])
            )) begin
          counted_flows++;
        end
      end
      $display(
          "slice: %0d flows (%0d counted at least once), %0d meters, flows in the table by stamp %0d, stage initialised by stamp %0d",
          flow_keys.size(), counted_flows, flow_meters.size(), flows_done, init_done);
      $display(
          "slice: commands pending: %0d lookups in %0d cycles (%.3f per 16), min %0d per 16 cycles",
          em.lkp_mon.measure_accepts, em.lkp_mon.measure_cycles,
          16.0 * real'(em.lkp_mon.measure_accepts) / real'(em.lkp_mon.measure_cycles),
          em.lkp_mon.window_min);
      $display(
          "slice: cycles without a lookup: %0d with lkp_ready low, %0d held for %0d slot requests (%0d of them with lkp_ready low too)",
          em.lkp_mon.measure_stalls, holds, requests, holds_ready_low);
      if (head.close_pairs > 0) begin
        $display(
            "slice: %0d held cycles less than 16 cycles from one with lkp_ready low over the run, the first held at edge %0d with lkp_ready low at edge %0d",
            head.close_pairs, head.first_pair_held, head.first_pair_ready_low);
      end
      $display(
          "slice: stage input: %0d idle cycles, %0d REFRESHes; all %0d held cycles of the run reached the stage idle, %0d to %0d cycles after their requests",
          idle_slots, refreshes, mon.held_cycles, mon.round_trip_min, mon.round_trip_max);
      $display(
          "slice: command queue empty in %0d of %0d samples (exact-match), %0d of %0d (stage); %0d commands and %0d stage operations rung",
          em_empty, em_samples, stage_empty, stage_samples, em_sent, stage_sent);
      $display(
          "slice: %0d packets at the stage (%0d at init time), %0d counted (%0d bytes), %0d meterable, %0d metered",
          mon.packets, mon.init_packets, mon.counted_packets, mon.counted_bytes,
          mon.meterable_packets, mon.metered_packets);
      $display(
          "slice: %0d CTR_READs of flows checked (%0d clearing, %0d final), %0d stage results checked",
          mon.reads, mon.clearing_reads, final_done, mon.results);

      if (check_rate) begin
        dem_log::check(em.lkp_mon.window_min >= 15, $sformatf(
                       "slice: a 16-cycle window accepted %0d lookups with commands pending",
                       em.lkp_mon.window_min
                       ));
        dem_log::check(em.lkp_mon.measure_accepts * 16 >= em.lkp_mon.measure_cycles * 15, $sformatf(
                       "slice: %0d lookups in %0d cycles, below 15 in 16",
                       em.lkp_mon.measure_accepts,
                       em.lkp_mon.measure_cycles
                       ));
      end
      dem_log::check(em_empty == 0, $sformatf(
                     "slice: the exact-match command queue was empty in %0d of %0d samples",
                     em_empty,
                     em_samples
                     ));
      dem_log::check(stage_empty == 0, $sformatf(
                     "slice: the stage's command queue was empty in %0d of %0d samples",
                     stage_empty,
                     stage_samples
                     ));
      dem_log::check(mon.in_flight() == 0, $sformatf(
                     "slice: %0d lookups or stage results never seen", mon.in_flight()));
      dem_log::check(final_done == flow_keys.size(), $sformatf(
                     "slice: %0d of %0d final counter reads checked", final_done, flow_keys.size()
                     ));
    endtask
  endclass

  // The rate test measures over the requirements' 200,000 lookups. The
  // counters test runs the same traffic over 50,000 lookups with every check
  // but the rate target.
  function automatic dem_slice_test slice_make_test(string name);
    dem_slice_test_traffic test;
    case (name)
      "rate": test = new("rate", 1'b1, 200_000);
      "counters": test = new("counters", 1'b0, 50_000);
      default: test = null;
    endcase
    return test;
  endfunction

endpackage
