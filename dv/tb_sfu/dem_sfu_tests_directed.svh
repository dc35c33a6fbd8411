// Directed tests of the stateful stage: forwarding, placement, starvation, init, reset and meetings

// Input and output ports by stamp, with the REFRESH walk replayed from the
// input cycles as the specification places it
class dem_sfu_watch;
  localparam longint INIT = longint'(SFU_INIT_LENGTH);
  localparam longint PERIOD = longint'(SFU_REFRESH_PERIOD);
  localparam longint LATENCY = longint'(SFU_LATENCY);
  localparam longint METER_COUNT = longint'(SFU_METERS);

  virtual dem_sfu_pkt_if vif;
  sfu_clock clock;

  bit valid[longint];
  sfu_pkt_t packet[longint];
  bit request[longint];
  bit has_result[longint];
  sfu_result_t result[longint];

  // REFRESH walk: a REFRESH ran in the slot, and the walk after the edge
  bit refresh[longint];
  bit waiting_after[longint];
  longint runs_after[longint];
  longint drops_after[longint];

  // Last accept stamp seen since the last reset, -1 for none
  longint last;
  int unsigned resets;

  local longint flight[$];
  local bit waiting;
  local longint runs;
  local longint drops;

  function new(virtual dem_sfu_pkt_if vif, sfu_clock clock);
    this.vif = vif;
    this.clock = clock;
    resets = 0;
    clear();
  endfunction

  function void clear();
    valid.delete();
    packet.delete();
    request.delete();
    has_result.delete();
    result.delete();
    refresh.delete();
    waiting_after.delete();
    runs_after.delete();
    drops_after.delete();
    flight.delete();
    last = -1;
    waiting = 1'b0;
    runs = 0;
    drops = 0;
  endfunction

  task run();
    longint edge_number;
    longint stamp;
    sfu_pkt_t p;
    sfu_result_t r;
    bit fell_due;
    forever begin
      @(posedge vif.clk);
      edge_number = clock.edge_number();
      if (edge_number < 3) begin
        if (last >= 0 || flight.size() > 0) begin
          clear();
          resets++;
        end
        continue;
      end
      stamp = edge_number - 3;

      // Results in order
      if (vif.out_valid === 1'b1 && flight.size() > 0) begin
        r.color = vif.out_color;
        r.tag = vif.out_tag;
        r.counted = vif.out_counted;
        r.metered = vif.out_metered;
        result[flight[0]] = r;
        has_result[flight[0]] = 1'b1;
        void'(flight.pop_front());
      end

      // Input cycle
      p = '{default: '0};
      p.stamp = 32'(stamp);
      valid[stamp] = vif.in_valid === 1'b1;
      request[stamp] = vif.slot_req === 1'b1;
      if (valid[stamp]) begin
        p.ctr_en = vif.in_ctr_en;
        p.ctr_index = sfu_ctr_index_t'(vif.in_ctr_index);
        p.mtr_en = vif.in_mtr_en;
        p.mtr_index = sfu_mtr_index_t'(vif.in_mtr_index);
        p.length = sfu_length_t'(vif.in_length);
        p.color = vif.in_color;
        p.tag = vif.in_tag;
        flight.push_back(stamp);
      end
      packet[stamp] = p;

      // REFRESH walk
      fell_due = stamp >= INIT && stamp % PERIOD == 0;
      if (fell_due) begin
        if (waiting) drops++;
        else waiting = 1'b1;
      end
      refresh[stamp] = 1'b0;
      if (!valid[stamp] && waiting) begin
        refresh[stamp] = 1'b1;
        waiting = 1'b0;
        runs++;
      end
      waiting_after[stamp] = waiting;
      runs_after[stamp] = runs;
      drops_after[stamp] = drops;
      last = stamp;
    end
  endtask

  // The port at one stamp, false for a stamp not seen
  function bit packet_at(longint stamp);
    return valid.exists(stamp) && valid[stamp];
  endfunction

  function bit requested(longint stamp);
    return request.exists(stamp) && request[stamp];
  endfunction

  function bit waits(longint stamp);
    return waiting_after.exists(stamp) && waiting_after[stamp];
  endfunction

  function bit on_counter(longint stamp, int index);
    return packet_at(stamp) && packet[stamp].ctr_en && int'(packet[stamp].ctr_index) == index;
  endfunction

  function bit on_meter(longint stamp, int index);
    return packet_at(stamp) && packet[stamp].mtr_en && int'(packet[stamp].mtr_index) == index;
  endfunction

  // First idle slot at or after first that no REFRESH took, -1 if none seen yet
  function longint first_free_idle(longint first);
    for (longint s = first < INIT ? INIT : first; s <= last; s++) begin
      if (valid.exists(s) && !valid[s] && !refresh[s]) return s;
    end
    return -1;
  endfunction

  // Requests sampled at the edges from first to final
  function int unsigned requests_in(longint first, longint upto);
    int unsigned count;
    count = 0;
    for (longint s = first; s <= upto && s <= last; s++) begin
      if (requested(s)) count++;
    end
    return count;
  endfunction

  // Requests sampled at the edges from first to upto while no REFRESH was
  // due in the cycle before the request's cycle, that is waiting in it or
  // falling due at the edge that ends it
  function int unsigned requests_for_ops(longint first, longint upto);
    int unsigned count;
    bit due;
    count = 0;
    for (longint s = first; s <= upto && s <= last; s++) begin
      due = s - 1 >= INIT && (s - 1) % PERIOD == 0;
      if (requested(s) && !waits(s - 2) && !due) count++;
    end
    return count;
  endfunction

  // First edge at or after first that sampled a request, -1 if none yet
  function longint first_request(longint first);
    for (longint s = first; s <= last; s++) begin
      if (requested(s)) return s;
    end
    return -1;
  endfunction

  // Normal packets counted on a counter in the slots from first to final
  function void tally(int index, longint first, longint upto, output longint unsigned packets,
                      output longint unsigned bytes);
    packets = 0;
    bytes   = 0;
    for (longint s = first < INIT ? INIT : first; s <= upto && s <= last; s++) begin
      if (on_counter(s, index)) begin
        packets++;
        bytes += longint'(packet[s].length);
      end
    end
  endfunction
endclass

// A read and a write driven at chosen edges, bypassing the master
typedef struct {
  longint aw_stamp;
  longint w_stamp;
  longint ar_stamp;
  bit [1:0] bresp;
  bit [31:0] rdata;
  bit [1:0] rresp;
  bit done;
} sfu_axi_exact_t;

class dem_sfu_directed_test extends dem_sfu_test;
  localparam int OWN = 16;
  localparam longint INIT = longint'(SFU_INIT_LENGTH);
  localparam longint PERIOD = longint'(SFU_REFRESH_PERIOD);
  localparam longint LATENCY = longint'(SFU_LATENCY);
  localparam longint METER_COUNT = longint'(SFU_METERS);


  dem_sfu_watch watch;
  bit [15:0] packet_tag;
  int unsigned meetings;

  // Scripts go out at their planned stamps, which an idle cycle owed by the
  // head emulator would shift
  bit plan_exact;

  // Planned input cycles, checked against what the port saw
  local longint plan_stamp[$];
  local bit plan_valid[$];
  local bit [15:0] plan_tag[$];
  local int unsigned plan_resets[$];

  function new(string name);
    super.new(name);
    packet_tag = 16'hC000;
    meetings   = 0;
    plan_exact = 1'b1;
  endfunction

  virtual task setup();
    watch = new(env.driver.vif, env.clock);
    fork
      watch.run();
    join_none
    super.setup();
  endtask

  // Generator traffic on every input cycle, on indices from low up
  function void filler(int unsigned low);
    env.gen.source_weight = '{0, 0, 100};
    env.gen.index_low = low;
    env.gen.index_high = SFU_COUNTERS - 1;
    env.gen.gap_percent = 0;
    env.gen.gap_max = 0;
    env.traffic(1'b1);
  endfunction

  // Draws from the environment's seeded generator
  function int unsigned draw(int unsigned bound);
    return env.rng.below(bound);
  endfunction

  function int unsigned draw_range(int unsigned low, int unsigned high);
    return env.rng.range(low, high);
  endfunction

  function bit chance(int unsigned percent);
    return env.rng.percent(percent);
  endfunction

  function bit [63:0] draw_word();
    return env.rng.next();
  endfunction

  function bit [1:0] any_color();
    return 2'(env.rng.below(4));
  endfunction

  function sfu_pkt_t make_packet(bit ctr_en, int ctr, bit mtr_en, int mtr, int length,
                                 bit [1:0] color);
    sfu_pkt_t p;
    p = '{default: '0};
    p.ctr_en = ctr_en;
    p.ctr_index = sfu_ctr_index_t'(ctr);
    p.mtr_en = mtr_en;
    p.mtr_index = sfu_mtr_index_t'(mtr);
    p.length = sfu_length_t'(length);
    p.color = color;
    p.tag = packet_tag;
    packet_tag++;
    return p;
  endfunction

  function sfu_item_t item_packet(sfu_pkt_t p);
    sfu_item_t item;
    item.valid = 1'b1;
    item.pkt   = p;
    return item;
  endfunction

  function sfu_item_t item_idle();
    sfu_item_t item;
    item.valid = 1'b0;
    item.pkt   = '{default: '0};
    return item;
  endfunction

  // A generator packet, on the filler indices
  function sfu_item_t item_filler();
    return item_packet(env.gen.draw_packet());
  endfunction

  function int unsigned random_length();
    int unsigned kind;
    kind = draw(4);
    case (kind)
      0: return draw(128);
      1: return draw_range(64, 1500);
      2: return draw_range(1000, 3000);
      default: return draw(1 << SFU_LENGTH_BITS);
    endcase
  endfunction

  // Puts items on the input from the edge with the given stamp on, one a
  // cycle, and returns just after edge stamp - 1. The script must be empty,
  // and the driver must not owe idle cycles.
  // With flush set, items[0] is an idle cycle kept only where a REFRESH
  // will wait for it, and a filler packet otherwise, so that a later planned
  // idle cycle is free for an operation.
  task automatic place_at(longint stamp, ref sfu_item_t items[$], input bit flush = 1'b0);
    bit waiting;
    if (env.clock.slot() > stamp - 2)
      sfu_log::error(
          $sformatf("%s: input for stamp %0d planned at stamp %0d", name, stamp, env.clock.slot()));
    env.wait_stamp(stamp - 2);
    @(negedge env.sys.clk);
    sfu_log::check(env.driver.script.size() == 0, $sformatf(
                   "%s: script busy where stamp %0d was planned", name, stamp));
    if (flush) begin
      // The walk after edge stamp - 2, then the input already offered for
      // stamp - 1, then the due check of stamp itself
      waiting = watch.waits(stamp - 2);
      if (due(stamp - 1)) waiting = 1'b1;
      if (watch.vif.in_valid !== 1'b1) waiting = 1'b0;
      if (due(stamp)) waiting = 1'b1;
      if (!waiting) items[0] = item_filler();
    end
    foreach (items[i]) begin
      env.driver.script.push_back(items[i]);
      plan_stamp.push_back(stamp + longint'(i));
      plan_valid.push_back(items[i].valid);
      plan_tag.push_back(items[i].pkt.tag);
      plan_resets.push_back(watch.resets);
    end

    // Back on an edge, where the clock's stamp is exact
    @(posedge env.sys.clk);
  endtask

  // A REFRESH falls due at the edge with this stamp
  function bit due(longint stamp);
    return stamp >= INIT && stamp % PERIOD == 0;
  endfunction

  // First start at or after first such that no REFRESH falls due in the
  // stamps start + 1 to start + length
  function longint clear_of_refresh(longint first, longint length);
    longint start;
    start = first;
    for (longint s = first + 1; s <= start + length; s++) begin
      if (due(s)) start = s;
    end
    return start;
  endfunction

  // Planned input cycles that have passed, against the port. Those planned
  // before a reset that came first are dropped.
  function void check_plan();
    while (plan_stamp.size() > 0 &&
           (plan_stamp[0] <= watch.last || plan_resets[0] != watch.resets)) begin
      if (plan_exact && plan_resets[0] == watch.resets && watch.valid.exists(plan_stamp[0])) begin
        sfu_log::check(
            watch.valid[plan_stamp[0]] == plan_valid[0] &&
                       (!plan_valid[0] || watch.packet[plan_stamp[0]].tag == plan_tag[0]),
            $sformatf(
            "%s: stamp %0d was planned %s tag %h, the port saw %0d tag %h",
            name,
            plan_stamp[0],
            plan_valid[0] ? "a packet" : "idle",
            plan_tag[0],
            watch.valid[plan_stamp[0]],
            watch.packet[plan_stamp[0]].tag
            ));
      end
      void'(plan_stamp.pop_front());
      void'(plan_valid.pop_front());
      void'(plan_tag.pop_front());
      void'(plan_resets.pop_front());
    end
  endfunction

  task wait_script();
    env.driver.wait_script();
    @(posedge env.sys.clk);
    check_plan();
  endtask

  // AXI

  // A write and a read offered for the edge with the given stamps, bypassing
  // the master, which must be idle (pollers paused, no doorbell in progress).
  // The spec takes each transfer as it arrives, so any later edge is an error.
  task automatic axi_at(input longint w_stamp, input bit [11:0] waddr, input bit [31:0] wdata,
                        input longint r_stamp, input bit [11:0] raddr,
                        output sfu_axi_exact_t result);
    virtual dem_sfu_axil_if vif;
    bit aw_on;
    bit w_on;
    bit ar_on;
    bit b_wait;
    bit r_wait;
    bit was_written;
    bit was_read;
    longint first;
    int unsigned edges;
    vif = env.axi.vif;
    result = '{
        aw_stamp: -1,
        w_stamp: -1,
        ar_stamp: -1,
        bresp: 2'b11,
        rdata: '0,
        rresp: 2'b11,
        done: 1'b0
    };
    aw_on = w_stamp >= 0;
    w_on = w_stamp >= 0;
    ar_on = r_stamp >= 0;
    b_wait = aw_on;
    r_wait = ar_on;
    first = aw_on && (!ar_on || w_stamp < r_stamp) ? w_stamp : r_stamp;
    if (env.clock.slot() > first - 1)
      sfu_log::error(
          $sformatf(
          "%s: AXI access for stamp %0d planned at stamp %0d", name, first, env.clock.slot()));
    edges = 0;
    while (aw_on || w_on || ar_on || b_wait || r_wait) begin
      env.wait_stamp(first - 1);
      if (aw_on && vif.awvalid !== 1'b1 && env.clock.slot() >= w_stamp - 1) begin
        vif.awaddr  <= waddr;
        vif.awprot  <= '0;
        vif.awvalid <= 1'b1;
        vif.wdata   <= wdata;
        vif.wstrb   <= 4'hF;
        vif.wvalid  <= 1'b1;
        vif.bready  <= 1'b1;
      end
      if (ar_on && vif.arvalid !== 1'b1 && env.clock.slot() >= r_stamp - 1) begin
        vif.araddr  <= raddr;
        vif.arprot  <= '0;
        vif.arvalid <= 1'b1;
        vif.rready  <= 1'b1;
      end
      was_written = !aw_on && !w_on;
      was_read = !ar_on;
      @(posedge vif.clk);
      edges++;
      if (vif.rst_n !== 1'b1 || edges > 200) break;
      if (aw_on && vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
        aw_on = 1'b0;
        vif.awvalid <= 1'b0;
        result.aw_stamp = env.clock.slot();
      end
      if (w_on && vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
        w_on = 1'b0;
        vif.wvalid <= 1'b0;
        result.w_stamp = env.clock.slot();
      end
      if (ar_on && vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
        ar_on = 1'b0;
        vif.arvalid <= 1'b0;
        result.ar_stamp = env.clock.slot();
      end
      if (b_wait && was_written && vif.bvalid === 1'b1) begin
        b_wait = 1'b0;
        result.bresp = vif.bresp;
        vif.bready <= 1'b0;
      end
      if (r_wait && was_read && vif.rvalid === 1'b1) begin
        r_wait = 1'b0;
        result.rdata = vif.rdata;
        result.rresp = vif.rresp;
        vif.rready <= 1'b0;
      end
      first = env.clock.slot() + 1;
    end
    // Only what is still driven is taken back, because a master access may
    // start in this time step and the simulators need not order two
    // nonblocking writes to one signal from two processes
    if (aw_on) vif.awvalid <= 1'b0;
    if (w_on) vif.wvalid <= 1'b0;
    if (ar_on) vif.arvalid <= 1'b0;
    if (b_wait) vif.bready <= 1'b0;
    if (r_wait) vif.rready <= 1'b0;
    result.done = !(aw_on || w_on || ar_on || b_wait || r_wait);
    sfu_log::check(result.done || vif.rst_n !== 1'b1, $sformatf(
                   "%s: AXI access planned for stamp %0d never finished", name, first));
    if (w_stamp >= 0 && result.done)
      sfu_log::check(result.aw_stamp == w_stamp && result.w_stamp == w_stamp, $sformatf(
                     "%s: write to %h offered for edge %0d was taken at %0d and %0d",
                     name,
                     waddr,
                     w_stamp,
                     result.aw_stamp,
                     result.w_stamp
                     ));
    if (r_stamp >= 0 && result.done)
      sfu_log::check(result.ar_stamp == r_stamp, $sformatf(
                     "%s: read of %h offered for edge %0d was taken at %0d",
                     name,
                     raddr,
                     r_stamp,
                     result.ar_stamp
                     ));
  endtask

  // A register read through the master, with the stamp of its address edge
  task automatic read_at_slot(input bit [11:0] addr, output bit [31:0] data, output longint slot);
    bit [1:0] resp;
    bit lost;
    env.axi.read(addr, data, resp, slot, lost);
    sfu_log::check(resp == AXI_OKAY && !lost, $sformatf(
                   "%s: read of %h answered %0d", name, addr, resp));
  endtask

  // Descriptor with a new tag staged through the master
  task automatic stage(inout sfu_desc_t d);
    bit ok;
    d.tag = env.sw.new_tag();
    env.poller.want(d.tag);
    env.sw.stage(d, ok);
    sfu_log::check(ok, $sformatf("%s: staging of %s cut short", name, sfu_desc_text(d)));
    d = env.sw.staged();
  endtask

  // Bookkeeping of a doorbell written outside the software layer, as ring does it
  function void doorbell_done(sfu_desc_t d, bit [1:0] resp, longint accept_slot);
    if (resp != AXI_OKAY) begin
      env.sw.refused++;
      return;
    end
    env.sw.doorbells++;
    env.sw.last_doorbell_slot = accept_slot + 1;
    if (dem_sfu_model::check(d) == SFU_STATUS_OK) begin
      env.sw.valid_doorbells++;
      env.sw.waiting_edges.push_back(accept_slot + 1);
      env.sw.recent_edges[env.sw.valid_doorbells] = accept_slot + 1;
      if (env.sw.recent_edges.exists(env.sw.valid_doorbells - 256))
        env.sw.recent_edges.delete(env.sw.valid_doorbells - 256);
    end
    env.sb.doorbell(d, 32'(accept_slot + 1));
  endfunction

  // Staged descriptor rung by a doorbell performed in the cycle before the
  // edge with the given stamp, with a read performed in the same cycle
  task automatic doorbell_at(input sfu_desc_t d, input longint perform, input bit with_read,
                             input bit [11:0] raddr, output sfu_axi_exact_t result);
    axi_at(perform - 1, SFU_REG_DOORBELL, 32'(draw_word()), with_read ? perform - 1 : -1, raddr,
           result);
    if (result.done) doorbell_done(d, result.bresp, result.aw_stamp);
  endtask

  // Rings an operation while the input is busy and gives it idle input
  // cycles until it completes; its completion stamp must be the first idle
  // slot after the doorbell's edge plus 2 that no REFRESH took
  task automatic run_op_idle(inout sfu_desc_t d, output sfu_cpl_t cpl);
    bit [1:0] resp;
    bit ok;
    bit done;
    longint door;
    longint slot;
    longint expected;
    sfu_cpl_t got;
    string text;
    sfu_item_t items[$];
    d.tag = env.sw.new_tag();
    env.poller.want(d.tag);
    env.ring(d, resp);
    sfu_log::check(resp == AXI_OKAY, $sformatf(
                   "%s: doorbell of %s answered %0d", name, sfu_desc_text(d), resp));
    door = env.sw.last_doorbell_slot;
    done = 1'b0;
    ok   = 1'b0;
    fork
      begin
        env.wait_completion(d.tag, got, ok);
        done = 1'b1;
      end
    join_none

    // Two idle cycles, the second not where a REFRESH falls due, so that
    // one waiting REFRESH takes the first and the operation the second
    for (int tries = 0; tries < 20 && !done; tries++) begin
      slot = env.stamp() + 3;
      if (slot < door + 2) slot = door + 2;
      if (due(slot + 1)) slot++;
      items.delete();
      items.push_back(item_idle());
      items.push_back(item_idle());
      place_at(slot, items);
      for (int i = 0; i < 40 && !done; i++) @(posedge env.sys.clk);
    end
    wait (done);
    cpl  = got;
    text = sfu_desc_text(d);
    sfu_log::check(ok && cpl.status == SFU_STATUS_OK, $sformatf(
                   "%s: %s completed with status %0d", name, text, cpl.status));
    expected = watch.first_free_idle(door + 2);
    sfu_log::check(longint'(cpl.stamp) == expected, $sformatf(
                   "%s: %s doorbell at %0d ran in slot %0d, first free idle slot %0d",
                   name,
                   text,
                   door,
                   cpl.stamp,
                   expected
                   ));
  endtask

  // Meter configurations whose colors depend on every earlier packet
  function sfu_desc_t meter_config(int index, bit fill);
    bit [31:0] cir;
    bit [31:0] pir;
    bit [31:0] cbs;
    bit [31:0] pbs;
    int unsigned profile;
    profile = draw(5);
    case (profile)
      0: begin
        cir = 32'(4) << SFU_FRAC_BITS;
        pir = 32'(8) << SFU_FRAC_BITS;
        cbs = 3000;
        pbs = 6000;
      end
      1: begin
        cir = draw_range(1, 1 << 27);
        pir = draw_range(cir, (1 << 29) - 1);
        cbs = draw(20_000);
        pbs = draw(40_000);
      end
      2: begin
        cir = 32'(50) << SFU_FRAC_BITS;
        pir = 32'(50) << SFU_FRAC_BITS;
        cbs = 1600;
        pbs = 1600;
      end
      3: begin
        cir = SFU_RATE_1M;
        pir = 2 * SFU_RATE_1M;
        cbs = 3000;
        pbs = 6000;
      end
      default: begin
        cir = draw_range(1 << 22, 1 << 28);
        pir = draw_range(cir, (1 << 29) - 1);
        cbs = draw_range(1000, 5000);
        pbs = cbs + draw(5000);
      end
    endcase
    return sfu_make_mtr_set(index, cir, pir, cbs, pbs, !chance(10), chance(40), fill);
  endfunction

  // Meters 0 to count-1 configured, enabled and full
  task automatic set_meters(int count);
    sfu_desc_t d;
    sfu_cpl_t  cpl;
    for (int i = 0; i < count; i++) begin
      d = meter_config(i, 1'b1);
      d.enable = 1'b1;
      run_op_idle(d, cpl);
    end
  endtask

  // Every own counter and meter read
  task automatic read_back(int count);
    sfu_desc_t d;
    sfu_cpl_t  cpl;
    for (int i = 0; i < count; i++) begin
      d = sfu_make_desc(SFU_OP_CTR_READ, i);
      run_op_idle(d, cpl);
      d = sfu_make_desc(SFU_OP_MTR_READ, i);
      run_op_idle(d, cpl);
    end
  endtask

  // The test's own checks, and its meetings where it has any
  virtual function void directed_checks();
  endfunction

  task run();
    run_directed();
    wait_script();
    directed_checks();
  endtask

  virtual task run_directed();
  endtask
endclass

// Two packets on one counter or meter at every distance, then runs of one index
class dem_sfu_test_fwd_packets extends dem_sfu_directed_test;
  function new();
    super.new("fwd_packets");
    max_cycles = 400_000;
  endfunction

  task run_directed();
    sfu_item_t items[$];
    sfu_pkt_t first;
    sfu_pkt_t second;
    int ctr;
    int mtr;
    int other;
    int length;
    bit ctr_en;
    bit mtr_en;
    sfu_pkt_t p;

    filler(OWN);
    set_meters(OWN);

    // Pairs: 0 counter and meter the same, 1 the counter only, 2 the meter only
    for (int distance = 1; distance <= 7; distance++) begin
      for (int variant = 0; variant < 3; variant++) begin
        for (int repeat_index = 0; repeat_index < 3; repeat_index++) begin
          ctr   = draw(OWN);
          mtr   = draw(OWN);
          first = make_packet(1'b1, ctr, 1'b1, mtr, random_length(), any_color());
          other = (mtr + 1 + draw(OWN - 1)) % OWN;
          case (variant)
            0: second = make_packet(1'b1, ctr, 1'b1, mtr, random_length(), any_color());
            1: second = make_packet(1'b1, ctr, chance(70), other, random_length(), any_color());
            default:
            second = make_packet(chance(70), (ctr + 1 + draw(OWN - 1)) % OWN, 1'b1, mtr,
                                 random_length(), any_color());
          endcase
          items.delete();
          items.push_back(item_packet(first));
          for (int i = 1; i < distance; i++) begin
            if (chance(25)) items.push_back(item_idle());
            else items.push_back(item_filler());
          end
          items.push_back(item_packet(second));
          place_at(env.stamp() + 3 + longint'(draw(12)), items);
          wait_script();
        end
      end
    end

    // Runs of one counter and meter every cycle, and of 2 to 7 indices in turn
    for (int period = 1; period <= 7; period++) begin
      for (int repeat_index = 0; repeat_index < 3; repeat_index++) begin
        int ctrs[7];
        int mtrs[7];
        foreach (ctrs[i]) begin
          ctrs[i] = draw(OWN);
          mtrs[i] = draw(OWN);
        end
        items.delete();
        length = draw_range(8, 40);
        for (int i = 0; i < length; i++) begin
          ctr_en = !chance(5);
          mtr_en = !chance(5);
          p = make_packet(ctr_en, ctrs[i%period], mtr_en, mtrs[i%period], random_length(),
                          any_color());
          items.push_back(item_packet(p));
        end
        place_at(env.stamp() + 3 + longint'(draw(40)), items);
        wait_script();
      end
    end

    env.wait_cycles(SFU_RESULT_EDGES);
    read_back(OWN);
  endtask
endclass

// A software operation at every distance from a packet on its index
class dem_sfu_test_fwd_op extends dem_sfu_directed_test;
  // The operation follows the packet, or the packet the operation
  bit op_after;

  function new(string name, bit op_after);
    super.new(name);
    this.op_after = op_after;
    max_cycles = 400_000;
  endfunction

  // Kinds: CTR_READ, CTR_READ with clear, CTR_WRITE, MTR_SET with fill,
  // MTR_SET without fill, MTR_READ
  function sfu_desc_t op_of(int kind, int index);
    sfu_desc_t d;
    case (kind)
      0: d = sfu_make_desc(SFU_OP_CTR_READ, index);
      1: begin
        d = sfu_make_desc(SFU_OP_CTR_READ, index);
        d.clear = 1'b1;
      end
      2: begin
        d = sfu_make_desc(SFU_OP_CTR_WRITE, index);
        d.packets = draw_word();
        d.bytes = draw_word();
        if (chance(50)) d.packets = 64'(draw(1000));
      end
      3: d = meter_config(index, 1'b1);
      4: d = meter_config(index, 1'b0);
      default: d = sfu_make_desc(SFU_OP_MTR_READ, index);
    endcase
    return d;
  endfunction

  // A packet on counter or meter index, whatever else it touches
  function sfu_pkt_t packet_on(int kind, int index);
    if (kind <= 2)
      return make_packet(1'b1, index, chance(80), draw(OWN), random_length(), any_color());
    return make_packet(chance(80), draw(OWN), 1'b1, index, random_length(), any_color());
  endfunction

  // One case. With exact set, the doorbell is performed in the cycle before
  // edge D, chosen so that edges D and D+1 are idle where the plan allows
  // and D+2 is the operation's slot.
  task automatic one_case(int kind, longint distance, bit exact);
    sfu_desc_t d;
    sfu_desc_t check_desc;
    sfu_cpl_t cpl;
    sfu_item_t items[$];
    sfu_axi_exact_t axi;
    bit [1:0] resp;
    bit ok;
    int index;
    longint lead;
    longint op_at;
    longint packet_at;
    longint start;
    longint door;
    longint op_slot;
    string text;

    index = draw(OWN);
    d = op_of(kind, index);

    // Items: a lead of packets, then the packet and the operation, then more
    // traffic and a last packet on the index at distance 8 or more
    lead = 8 + longint'(draw(4));
    items.delete();
    items.push_back(item_packet(packet_on(kind, index)));
    for (longint i = 1; i < lead; i++) items.push_back(item_filler());
    if (op_after) begin
      packet_at = lead;
      op_at = lead + distance;
    end else begin
      op_at = lead;
      packet_at = lead + distance;
    end
    for (longint i = lead; i <= lead + distance + 8; i++) begin
      if (i == packet_at) items.push_back(item_packet(packet_on(kind, index)));
      else if (i == op_at) items.push_back(item_idle());
      else if (i > op_at && chance(25)) items.push_back(item_idle());
      else items.push_back(item_filler());
    end
    items.push_back(item_packet(packet_on(kind, index)));

    // A leading idle cycle for a waiting REFRESH, and no REFRESH falling due
    // in the rest
    items.push_front(item_idle());
    packet_at++;
    op_at++;

    if (exact) begin
      // Staged first, so the doorbell edge can be planned, with the
      // completion poller off the bus
      env.completions_stop();
      stage(d);
      start = clear_of_refresh(env.stamp() + 6, longint'(items.size()));
      door  = start + op_at - 2;
      for (longint i = op_at - 2; i < op_at; i++) begin
        if (i != packet_at) items[i] = item_idle();
      end
      place_at(start, items, 1'b1);
      doorbell_at(d, door, 1'b0, 12'h000, axi);
      env.completions_start();
      sfu_log::check(axi.bresp == AXI_OKAY, $sformatf(
                     "%s: doorbell of %s answered %0d", name, sfu_desc_text(d), axi.bresp));
    end else begin
      d.tag = env.sw.new_tag();
      env.poller.want(d.tag);
      env.ring(d, resp);
      sfu_log::check(resp == AXI_OKAY, $sformatf(
                     "%s: doorbell of %s answered %0d", name, sfu_desc_text(d), resp));
      start = env.stamp() + 3;
      door  = env.sw.last_doorbell_slot;
      if (start + op_at < door + 2) start = door + 2 - op_at;
      start = clear_of_refresh(start, longint'(items.size()));
      place_at(start, items, 1'b1);
    end
    op_slot = start + op_at;

    env.wait_completion(d.tag, cpl, ok);
    text = sfu_desc_text(d);
    sfu_log::check(ok && cpl.status == SFU_STATUS_OK, $sformatf(
                   "%s: %s completed with status %0d", name, text, cpl.status));
    sfu_log::check(longint'(cpl.stamp) == op_slot, $sformatf(
                   "%s: %s at distance %0d %s the packet, doorbell before edge %0d: %s %0d, %s %0d",
                   name,
                   text,
                   distance,
                   op_after ? "after" : "before",
                   door,
                   "slot",
                   cpl.stamp,
                   "expected",
                   op_slot
                   ));
    wait_script();

    // The index read back, so that writes and clears show in a completion
    if (kind <= 2) check_desc = sfu_make_desc(SFU_OP_CTR_READ, index);
    else check_desc = sfu_make_desc(SFU_OP_MTR_READ, index);
    run_op_idle(check_desc, cpl);
  endtask

  task run_directed();
    int kinds[$];
    int distances[$];
    int pick;
    filler(OWN);
    set_meters(OWN);

    for (int kind = 0; kind < 6; kind++) begin
      for (int distance = 1; distance <= 7; distance++) begin
        kinds.push_back(kind);
        distances.push_back(distance);
      end
    end
    while (kinds.size() > 0) begin
      pick = draw(kinds.size());
      one_case(kinds[pick], longint'(distances[pick]), chance(50));
      kinds.delete(pick);
      distances.delete(pick);
    end
    read_back(OWN);
  endtask
endclass

// Clearing reads under traffic on their counter: the reads and a final read
// add up to what was sent
class dem_sfu_test_ctr_clear_traffic extends dem_sfu_directed_test;
  function new();
    super.new("ctr_clear_traffic");
    max_cycles = 400_000;
  endfunction

  task run_directed();
    sfu_desc_t d;
    sfu_cpl_t cpl;
    bit [1:0] resp;
    bit ok;
    bit [15:0] tags[$];
    int counter;
    int reads;
    int count;
    longint unsigned sum_packets;
    longint unsigned sum_bytes;
    longint unsigned sent_packets;
    longint unsigned sent_bytes;

    filler(OWN);
    set_meters(4);
    counter = draw(OWN);

    // Every packet on the counter, with idle cycles only where requested
    env.gen.hot_ctr = {counter};
    env.gen.hot_mtr = {0, 1, 2, 3};
    env.gen.source_weight = '{100, 0, 0};
    env.gen.ctr_percent = 95;
    env.head(1'b1, 14);
    env.head_honor(1'b1);
    env.upstream_idle(1);

    sum_packets = 0;
    sum_bytes = 0;
    reads = 0;
    for (int round = 0; round < 30; round++) begin
      tags.delete();
      count = 1 + draw(3);
      repeat (count) begin
        d = sfu_make_desc(SFU_OP_CTR_READ, counter);
        d.clear = 1'b1;
        d.tag = env.sw.new_tag();
        env.poller.want(d.tag);
        env.ring(d, resp);
        sfu_log::check(resp == AXI_OKAY, $sformatf("%s: doorbell answered %0d", name, resp));
        if (resp == AXI_OKAY) tags.push_back(d.tag);
      end
      foreach (tags[i]) begin
        env.wait_completion(tags[i], cpl, ok);
        sfu_log::check(ok && cpl.status == SFU_STATUS_OK, $sformatf(
                       "%s: clearing read tag %h status %0d", name, tags[i], cpl.status));
        sum_packets += cpl.packets;
        sum_bytes += cpl.bytes;
        reads++;
      end
      env.wait_cycles(draw(60));
    end

    // Traffic stopped, then the final read without clear
    env.traffic(1'b0);
    env.head(1'b0);
    env.upstream_idle(0);
    env.wait_cycles(SFU_RESULT_EDGES + 4);
    d = sfu_make_desc(SFU_OP_CTR_READ, counter);
    env.run_op(d, cpl);
    watch.tally(counter, 0, watch.last, sent_packets, sent_bytes);
    sfu_log::check(sum_packets + cpl.packets == sent_packets && sum_bytes + cpl.bytes == sent_bytes,
                   $sformatf(
                   "%s: %0d clearing reads sum %0d packets %0d bytes, final read %0d %0d, %s %0d %0d",
                   name,
                   reads,
                   sum_packets,
                   sum_bytes,
                   cpl.packets,
                   cpl.bytes,
                   "sent",
                   sent_packets,
                   sent_bytes
                   ));
    sfu_log::check(
        sent_packets > 1000 && reads >= 30, $sformatf(
        "%s: only %0d packets on counter %0d and %0d reads", name, sent_packets, counter, reads));
    $display("%s: counter %0d, %0d clearing reads, %0d packets and %0d bytes sent", name, counter,
             reads, sent_packets, sent_bytes);
  endtask
endclass

// MTR_SET with and without fill under traffic on its meter
class dem_sfu_test_mtr_set_traffic extends dem_sfu_directed_test;
  localparam bit [31:0] RATE_20M = 32'd23_302;
  localparam bit [31:0] RATE_21M = 32'd24_467;
  localparam bit [31:0] MIB = 32'd1_048_576;

  // MTR_SETs of the random phase, in slot order
  sfu_desc_t sets[$];
  longint set_slots[$];

  function new();
    super.new("mtr_set_traffic");
    max_cycles = 400_000;
  endfunction

  // A flow on the meter: one 1,500-byte packet every spacing cycles
  task automatic send_flow(int meter, int packets, int spacing);
    sfu_item_t items[$];
    sfu_pkt_t  p;
    for (int i = 0; i < packets; i++) begin
      p = make_packet(chance(50), draw(OWN), 1'b1, meter, 1500, any_color());
      items.push_back(item_packet(p));
      for (int j = 1; j < spacing; j++) items.push_back(item_filler());
    end
    place_at(env.stamp() + 3, items);
    wait_script();
  endtask

  // Packets on the meter with stamps from first to upto: their number and
  // how many had the color
  function void colors_in(int meter, longint first, longint upto, bit [1:0] color,
                          output int unsigned packets, output int unsigned matching);
    packets  = 0;
    matching = 0;
    for (longint s = first; s <= upto && s <= watch.last; s++) begin
      if (watch.valid[s] && watch.packet[s].mtr_en && int'(watch.packet[s].mtr_index) == meter &&
          watch.has_result[s]) begin
        packets++;
        if (watch.result[s].color == color && watch.result[s].metered) matching++;
      end
    end
  endfunction

  task automatic sr2_case();
    sfu_desc_t d;
    sfu_cpl_t cpl;
    sfu_cpl_t state;
    sfu_item_t items[$];
    sfu_pkt_t p;
    int meter;
    int length;
    longint read_slot;
    longint no_fill_slot;
    longint fill_slot;
    longint safe_until;
    int unsigned packets;
    int unsigned matching;

    // 10 and 20 Mb/s with 1 MiB bursts, full
    meter = draw(OWN);
    d = sfu_make_mtr_set(meter, SFU_RATE_10M, RATE_20M, MIB, MIB, 1'b1, 1'b0, 1'b1);
    run_op_idle(d, cpl);

    // Emptied at line rate, then by ever shorter packets until one byte is red
    items.delete();
    repeat (70) begin
      p = make_packet(1'b1, draw(OWN), 1'b1, meter, 16383, any_color());
      items.push_back(item_packet(p));
    end
    length = 8192;
    while (length >= 1) begin
      repeat (3) begin
        p = make_packet(1'b1, draw(OWN), 1'b1, meter, length, any_color());
        items.push_back(item_packet(p));
      end
      length = length / 2;
    end
    place_at(env.stamp() + 3, items);
    wait_script();

    // 100 Gb/s of 1,500-byte packets is one every 54 cycles
    send_flow(meter, 5, 54);
    d = sfu_make_desc(SFU_OP_MTR_READ, meter);
    run_op_idle(d, state);
    read_slot = longint'(state.stamp);
    sfu_log::check(state.tp < (47'd16 << SFU_FRAC_BITS), $sformatf(
                   "%s: meter %0d not empty after the drain, Tp %0d", name, meter, state.tp));

    // Retuned to 21 Mb/s without fill: the peak bucket refills at 21 Mb/s
    // from a few bytes, so no 1,500-byte packet can pass for about 250,000
    // cycles, and the flow stays red
    send_flow(meter, 5, 54);
    d = sfu_make_mtr_set(meter, SFU_RATE_10M, RATE_21M, MIB, MIB, 1'b1, 1'b0, 1'b0);
    run_op_idle(d, cpl);
    no_fill_slot = longint'(cpl.stamp);
    send_flow(meter, 20, 54);
    send_flow(meter, 200, 1);
    send_flow(meter, 10, 54);
    safe_until = read_slot + longint'(((64'd1500 << SFU_FRAC_BITS) - 64'(state.tp)) / 64'(RATE_21M));
    colors_in(meter, no_fill_slot + 1, safe_until, SFU_RED, packets, matching);
    sfu_log::check(packets >= 230 && matching == packets, $sformatf(
                   "%s: after MTR_SET without fill %0d of %0d packets on meter %0d red",
                   name,
                   matching,
                   packets,
                   meter
                   ));

    // Retuned with fill: both buckets full, so the next hundred or so packets
    // of 1,500 bytes are green
    d = sfu_make_mtr_set(meter, SFU_RATE_10M, RATE_21M, MIB, MIB, 1'b1, 1'b0, 1'b1);
    run_op_idle(d, cpl);
    fill_slot = longint'(cpl.stamp);
    send_flow(meter, 100, 1);
    send_flow(meter, 5, 54);
    colors_in(meter, fill_slot + 1, fill_slot + 300, SFU_GREEN, packets, matching);
    sfu_log::check(packets >= 100 && matching == packets, $sformatf(
                   "%s: after MTR_SET with fill %0d of %0d packets on meter %0d green",
                   name,
                   matching,
                   packets,
                   meter
                   ));
    d = sfu_make_desc(SFU_OP_MTR_READ, meter);
    run_op_idle(d, cpl);
  endtask

  // Random retunes of hot meters while the generator sends on them
  task automatic random_phase();
    sfu_desc_t d;
    sfu_cpl_t cpl;
    int meter;
    env.gen.hot_ctr = {0, 1, 2, 3, 4, 5, 6, 7};
    env.gen.hot_mtr = {0, 1, 2, 3};
    env.gen.source_weight = '{80, 0, 20};
    env.gen.length_max = 3000;
    env.head(1'b1, 14);
    env.head_honor(1'b1);
    env.upstream_idle(2);
    for (int i = 0; i < 40; i++) begin
      meter = draw(4);
      if (chance(20)) begin
        d = sfu_make_desc(SFU_OP_MTR_READ, meter);
        env.run_op(d, cpl);
      end else begin
        d = meter_config(meter, chance(50));
        env.run_op(d, cpl);
        sfu_log::check(cpl.status == SFU_STATUS_OK, $sformatf(
                       "%s: %s status %0d", name, sfu_desc_text(d), cpl.status));
        d.tag = cpl.tag;
        sets.push_back(d);
        set_slots.push_back(longint'(cpl.stamp));
      end
      env.wait_cycles(draw(100));
    end
    env.head(1'b0);
    env.upstream_idle(0);
  endtask

  task run_directed();
    filler(OWN);
    set_meters(OWN);
    sr2_case();
    random_phase();
    env.traffic(1'b0);
    env.wait_cycles(SFU_RESULT_EDGES + 4);
  endtask

  // The first packet on a meter after its MTR_SET: unmetered with its
  // pre-color if disabled, green if the buckets were filled and it fits
  function void directed_checks();
    bit enabled[int];
    longint next_set;
    int meter;
    int unsigned checked;
    for (int i = 0; i < 4; i++) enabled[i] = 1'b1;
    checked = 0;
    foreach (sets[i]) begin
      meter = int'(sets[i].index);
      next_set = watch.last;
      for (int j = i + 1; j < sets.size(); j++) begin
        if (int'(sets[j].index) == meter) begin
          next_set = set_slots[j];
          break;
        end
      end
      for (longint s = set_slots[i] + 1; s < next_set; s++) begin
        if (watch.valid[s] && watch.packet[s].mtr_en && int'(watch.packet[s].mtr_index) == meter)
        begin
          if (!sets[i].enable) begin
            sfu_log::check(
                !watch.result[s].metered && watch.result[s].color == watch.packet[s].color,
                $sformatf(
                "%s: packet of stamp %0d on disabled meter %0d: color %0d metered %0d",
                name,
                s,
                meter,
                watch.result[s].color,
                watch.result[s].metered
                ));
            checked++;
          end else if ((sets[i].fill || !enabled[meter]) &&
                       32'(watch.packet[s].length) <= sets[i].cbs &&
                       32'(watch.packet[s].length) <= sets[i].pbs &&
                       (!sets[i].aware || watch.packet[s].color == SFU_GREEN)) begin
            sfu_log::check(watch.result[s].metered && watch.result[s].color == SFU_GREEN, $sformatf(
                           "%s: packet of stamp %0d on meter %0d just filled: %s %0d",
                           name,
                           s,
                           meter,
                           "color",
                           watch.result[s].color
                           ));
            checked++;
          end
          break;
        end
      end
      enabled[meter] = sets[i].enable;
    end
    $display("%s: %0d MTR_SETs in the random phase, %0d first packets checked", name, sets.size(),
             checked);
  endfunction
endclass

// Starved idle cycles at the narrow timestamp size: REFRESHes wait and are
// dropped, and with requests ignored a meter that nothing touches for 2^T
// cycles refills short
class dem_sfu_test_starve extends dem_sfu_directed_test;
  bit honored;
  longint starve_end;
  longint probe_stamp[4];

  function new(string name, bit honored);
    super.new(name);
    this.honored = honored;
    max_cycles   = 600_000;
  endfunction

  // STATUS and CNT_REFRESH_DROP against the walk, where it stood still around the read
  task automatic check_walk();
    bit [31:0] status;
    bit [31:0] drops;
    longint slot;
    bit due_bit;
    int meter;
    read_at_slot(SFU_REG_STATUS, status, slot);
    if (slot >= 2 && watch.runs_after[slot] == watch.runs_after[slot-2] &&
        watch.waiting_after[slot] == watch.waiting_after[slot-2]) begin
      due_bit = watch.waiting_after[slot] || due(slot + 1);
      meter   = int'(watch.runs_after[slot] % METER_COUNT);
      sfu_log::check(status[0] && status[1] == due_bit && int'(status[31:16]) == meter, $sformatf(
                     "%s: STATUS %h after stamp %0d, walk %0d runs, REFRESH due %0d",
                     name,
                     status,
                     slot,
                     watch.runs_after[slot],
                     watch.waiting_after[slot]
                     ));
    end
    read_at_slot(SFU_REG_CNT_REFRESH_DROP, drops, slot);
    if (slot >= 2 && watch.drops_after[slot] == watch.drops_after[slot-2]) begin
      sfu_log::check(longint'(drops) == watch.drops_after[slot], $sformatf(
                     "%s: CNT_REFRESH_DROP %0d after stamp %0d, %0d dropped",
                     name,
                     drops,
                     slot,
                     watch.drops_after[slot]
                     ));
    end
  endtask

  // Stamp of the last packet on a meter from first on
  function longint last_on(int meter, longint first);
    longint found;
    found = -1;
    for (longint s = first; s <= watch.last; s++) begin
      if (watch.valid[s] && watch.packet[s].mtr_en && int'(watch.packet[s].mtr_index) == meter)
        found = s;
    end
    return found;
  endfunction

  task run_directed();
    sfu_desc_t d;
    sfu_cpl_t cpl;
    sfu_item_t items[$];
    bit [1:0] resp;
    bit ok;
    longint start;
    longint last[4];
    longint gap[4];
    longint first_probe;
    longint final_probe;
    bit [15:0] waiting_tag;

    filler(OWN);

    // Probe meters 0 to 3 refill one byte a cycle into 50,000-byte buckets;
    // meters 4 to 7 are left alone through the starvation, 8 to 11 take
    // the generator's packets
    for (int i = 0; i < 4; i++) begin
      d = sfu_make_mtr_set(i, 32'd1 << SFU_FRAC_BITS, 32'd1 << SFU_FRAC_BITS, 50_000, 50_000, 1'b1,
                           1'b0, 1'b1);
      run_op_idle(d, cpl);
    end
    for (int i = 4; i < 12; i++) begin
      d = meter_config(i, 1'b1);
      d.enable = 1'b1;
      run_op_idle(d, cpl);
    end
    env.gen.hot_ctr = {8, 9, 10, 11};
    env.gen.hot_mtr = {8, 9, 10, 11};
    env.gen.source_weight = '{40, 0, 60};

    // From here the head alone makes idle cycles, if it honors requests
    env.head(1'b1, 14);
    env.head_honor(honored);
    env.upstream_idle(0);
    plan_exact = !honored;
    env.wait_cycles(40);

    // Each probe meter emptied below 1,000 bytes by three green packets and a red one
    items.delete();
    for (int i = 0; i < 4; i++) begin
      repeat (4) items.push_back(item_packet(make_packet(1'b1, i, 1'b1, i, 16383, SFU_GREEN)));
    end
    start = env.stamp() + 3;
    place_at(start, items);
    wait_script();
    for (int i = 0; i < 4; i++) last[i] = last_on(i, start);

    // Probes: meter 0 after 2^T + 300 cycles, 1 after exactly 2^T, 2 after
    // 2^T - 1, 3 after 2^T + 1
    gap = '{
        (1 << SFU_TS_BITS) + 300,
        1 << SFU_TS_BITS,
        (1 << SFU_TS_BITS) - 1,
        (1 << SFU_TS_BITS) + 1
    };
    for (int i = 0; i < 4; i++) probe_stamp[i] = last[i] + gap[i];

    // Walk and drops checked along the way, and with requests honored an
    // operation rung that REFRESHes keep from running
    waiting_tag = '0;
    for (int i = 0; i < 8; i++) begin
      env.wait_cycles(7000 + draw(500));
      check_walk();
      if (i == 2 && honored) begin
        d = sfu_make_desc(SFU_OP_MTR_READ, 9);
        d.tag = env.sw.new_tag();
        env.poller.want(d.tag);
        env.ring(d, resp);
        waiting_tag = d.tag;
      end
    end

    // The probes, each on its own meter at its stamp, with generator packets between
    first_probe = probe_stamp[0];
    final_probe = probe_stamp[0];
    foreach (probe_stamp[i]) begin
      if (probe_stamp[i] < first_probe) first_probe = probe_stamp[i];
      if (probe_stamp[i] > final_probe) final_probe = probe_stamp[i];
    end
    items.delete();
    for (longint s = first_probe; s <= final_probe; s++) begin
      items.push_back(item_filler());
      for (int i = 0; i < 4; i++) begin
        if (probe_stamp[i] == s)
          items[items.size()-1] = item_packet(make_packet(1'b1, i, 1'b1, i, 16383, SFU_GREEN));
      end
    end
    place_at(first_probe, items);
    wait_script();
    if (honored) begin
      for (int i = 0; i < 4; i++) probe_stamp[i] = last_on(i, first_probe - 20);
    end
    starve_end = env.stamp();
    check_walk();

    // Idle cycles again: the operation runs, then every meter is read and
    // the meters left alone take packets
    env.upstream_idle(30);
    if (honored) begin
      env.wait_completion(waiting_tag, cpl, ok);
      sfu_log::check(ok && longint'(cpl.stamp) > final_probe, $sformatf(
                     "%s: MTR_READ rung in the starvation ran at stamp %0d, before it ended at %0d",
                     name,
                     cpl.stamp,
                     final_probe
                     ));
    end
    env.wait_cycles(200);
    check_walk();
    env.upstream_idle(0);
    env.head(1'b0);
    plan_exact = 1'b1;
    env.wait_cycles(20);
    items.delete();
    for (int i = 0; i < 40; i++) begin
      items.push_back(item_packet(
                      make_packet(1'b1, 4 + i % 8, 1'b1, 4 + i % 8, random_length(), any_color())));
    end
    place_at(env.stamp() + 3, items);
    wait_script();
    for (int i = 0; i < 12; i++) begin
      d = sfu_make_desc(SFU_OP_MTR_READ, i);
      run_op_idle(d, cpl);
    end
  endtask

  // Probe colors from the refill rule alone: with requests ignored no slot
  // touches a probe meter, so elapsed wraps; with them honored the walk
  // refreshes every meter within about 30,000 cycles and every probe is green
  function void directed_checks();
    bit [1:0] expected[4];
    if (honored) expected = '{SFU_GREEN, SFU_GREEN, SFU_GREEN, SFU_GREEN};
    else expected = '{SFU_RED, SFU_RED, SFU_GREEN, SFU_RED};
    foreach (probe_stamp[i]) begin
      sfu_log::check(watch.has_result.exists(probe_stamp[i]
                     ) && watch.valid[probe_stamp[i]] && watch.has_result[probe_stamp[i]] &&
                         watch.result[probe_stamp[i]].color == expected[i],
                     $sformatf(
                     "%s: probe of meter %0d at stamp %0d: color %0d, expected %0d",
                     name,
                     i,
                     probe_stamp[i],
                     watch.result[probe_stamp[i]].color,
                     expected[i]
                     ));
    end
    sfu_log::check(
        watch.drops_after[starve_end] > 1000, $sformatf(
        "%s: only %0d REFRESHes dropped in the starvation", name, watch.drops_after[starve_end]));
    $display("%s: %0d REFRESHes run and %0d dropped by stamp %0d", name,
             watch.runs_after[watch.last], watch.drops_after[watch.last], watch.last);
  endfunction
endclass
// Slot requests with the completion queue full: none while nothing is
// injectable, and one soon after each CPL_POP that lets a valid operation in
class dem_sfu_test_slot_full_cpl extends dem_sfu_directed_test;
  function new();
    super.new("slot_full_cpl");
    max_cycles = 200_000;
  endfunction

  task automatic levels(output int commands, output int completions);
    bit [31:0] value;
    env.sw.read_ok(SFU_REG_LEVELS, value);
    commands = int'(value[3:0]);
    completions = int'(value[11:8]);
  endtask

  // Head read and popped by hand; returns the edge at which the pop took effect
  task automatic pop_one(output longint effect);
    sfu_cpl_t cpl;
    longint info_slot;
    longint slot;
    bit found;
    bit ok;
    bit lost;
    bit [1:0] resp;
    env.poller.read_head(found, cpl, info_slot, ok);
    sfu_log::check(found && ok, $sformatf("%s: no completion to pop", name));
    env.axi.write(SFU_REG_CPL_POP, 32'(draw_word()), 4'hF, resp, slot, lost);
    sfu_log::check(resp == AXI_OKAY && !lost, $sformatf("%s: CPL_POP answered %0d", name, resp));
    effect = slot + 1;
    if (found) env.poller.deliver(cpl, info_slot);
  endtask

  // No request from first on for the given cycles, with the queue levels unchanged
  task automatic expect_blocked(int cycles, int commands, int completions, string what);
    longint first;
    int got_commands;
    int got_completions;
    int unsigned requests;
    first = env.stamp() + 1;
    env.wait_cycles(cycles);
    requests = watch.requests_for_ops(first, env.stamp());
    sfu_log::check(requests == 0, $sformatf(
                   "%s: %0d slot requests with no REFRESH due in stamps %0d to %0d, %s",
                   name,
                   requests,
                   first,
                   env.stamp(),
                   what
                   ));
    levels(got_commands, got_completions);
    sfu_log::check(got_commands == commands && got_completions == completions, $sformatf(
                   "%s: LEVELS %0d commands %0d completions, expected %0d and %0d, %s",
                   name,
                   got_commands,
                   got_completions,
                   commands,
                   completions,
                   what
                   ));
  endtask

  // A request within 16 cycles of the pop, then the queue full again
  task automatic expect_request(longint effect, string what);
    int commands;
    int completions;
    longint request;
    env.wait_stamp(effect + 20);
    request = watch.first_request(effect);
    sfu_log::check(request >= effect + 1 && request <= effect + 16, $sformatf(
                   "%s: first slot request at stamp %0d after a CPL_POP effective at %0d, %s",
                   name,
                   request,
                   effect,
                   what
                   ));
    if (request >= 0)
      $display(
          "%s: request sampled %0d edges after the CPL_POP took effect, %s",
          name,
          request - effect,
          what
      );
    for (int i = 0; i < 100; i++) begin
      levels(commands, completions);
      if (completions == SFU_CPL_DEPTH) break;
    end
  endtask

  task run_directed();
    sfu_desc_t d;
    bit [1:0] resp;
    int commands;
    int completions;
    longint effect;

    filler(OWN);
    env.head(1'b1, 14);
    env.head_honor(1'b1);
    env.upstream_idle(0);
    env.completions_stop();
    env.sw.retry_refused = 1'b0;

    // Eight reads fill the completion queue
    for (int i = 0; i < SFU_CPL_DEPTH; i++) begin
      d = sfu_make_desc(SFU_OP_CTR_READ, draw(OWN));
      d.tag = env.sw.new_tag();
      env.ring(d, resp);
    end
    for (int i = 0; i < 200; i++) begin
      levels(commands, completions);
      if (completions == SFU_CPL_DEPTH) break;
      env.wait_cycles(10);
    end
    sfu_log::check(
        commands == 0 && completions == SFU_CPL_DEPTH, $sformatf(
        "%s: LEVELS %0d commands %0d completions after eight reads", name, commands, completions));

    // A valid operation, a BADCMD and two more valid ones wait behind it
    d = sfu_make_desc(SFU_OP_CTR_WRITE, draw(OWN));
    d.packets = 64'd1000;
    d.bytes = 64'd64000;
    env.ring(d, resp);
    d = sfu_make_desc(4'd0, 0);
    env.ring(d, resp);
    d = sfu_make_desc(SFU_OP_MTR_READ, draw(OWN));
    env.ring(d, resp);
    d = sfu_make_desc(SFU_OP_CTR_READ, draw(OWN));
    env.ring(d, resp);
    expect_blocked(300, 4, SFU_CPL_DEPTH, "with the completion queue full and packets only");
    env.upstream_idle(5);
    expect_blocked(300, 4, SFU_CPL_DEPTH, "with the completion queue full and upstream idles");
    env.upstream_idle(0);
    expect_blocked(40, 4, SFU_CPL_DEPTH, "with the completion queue full");

    // Pop: the CTR_WRITE runs and fills the queue again
    pop_one(effect);
    expect_request(effect, "CTR_WRITE let in");
    expect_blocked(200, 3, SFU_CPL_DEPTH, "after the CTR_WRITE");

    // Pop: the BADCMD is answered in the freed entry, and only then the MTR_READ waits
    pop_one(effect);
    expect_blocked(300, 2, SFU_CPL_DEPTH, "after the BADCMD took the freed entry");

    pop_one(effect);
    expect_request(effect, "MTR_READ let in");
    expect_blocked(200, 1, SFU_CPL_DEPTH, "after the MTR_READ");
    pop_one(effect);
    expect_request(effect, "CTR_READ let in");

    env.completions_start();
    env.head(1'b0);
  endtask
endclass

// Operations rung during the init sweep: no request until it ends, then
// requests and completions
class dem_sfu_test_slot_init extends dem_sfu_directed_test;
  // Idle cycles planned around the end of the sweep
  bit idle_around_end;

  function new();
    super.new("slot_init");
    wait_for_init = 1'b0;
    max_cycles = 400_000;
  endfunction

  virtual task setup();
    watch = new(env.driver.vif, env.clock);
    fork
      watch.run();
    join_none
    env.start();
    filler(OWN);
    env.head(1'b1, 14);
    env.head_honor(1'b1);
    env.upstream_idle(3);
    env.wait_cycles(draw_range(4, 12));
    env.reset_release();
  endtask

  task run_directed();
    sfu_desc_t d;
    sfu_cpl_t cpl;
    bit [1:0] resp;
    bit [31:0] value;
    bit [15:0] first_tag;
    bit ok;
    sfu_item_t items[$];
    longint request;
    int unsigned early;

    idle_around_end = seed[0];
    env.wait_stamp(0);

    // Rung during the sweep: CTR_WRITE, MTR_SET, BADCMD, CTR_READ, BADARG
    d = sfu_make_desc(SFU_OP_CTR_WRITE, 3);
    d.packets = 64'd7;
    d.bytes = 64'd700;
    d.tag = env.sw.new_tag();
    first_tag = d.tag;
    env.poller.want(first_tag);
    env.ring(d, resp);
    d = meter_config(3, 1'b1);
    env.ring(d, resp);
    d = sfu_make_desc(4'd12, 3);
    env.ring(d, resp);
    d = sfu_make_desc(SFU_OP_CTR_READ, 3);
    env.ring(d, resp);
    d = sfu_make_desc(SFU_OP_MTR_READ, SFU_METERS);
    env.ring(d, resp);
    sfu_log::check(env.sw.doorbells == 5, $sformatf(
                   "%s: %0d of 5 doorbells taken", name, env.sw.doorbells));
    env.sw.read_ok(SFU_REG_LEVELS, value);
    sfu_log::check(value[3:0] == 5 && value[11:8] == 0, $sformatf(
                   "%s: LEVELS %h during the sweep", name, value));
    env.sw.read_ok(SFU_REG_STATUS, value);
    sfu_log::check(!value[0], $sformatf("%s: STATUS %h during the sweep", name, value));
    sfu_log::check(env.stamp() < INIT - 100, $sformatf(
                   "%s: doorbells took until stamp %0d", name, env.stamp()));

    // Packets only near the end of the sweep, so the first request is not
    // held back by an idle cycle; on odd seeds idle cycles around its end
    env.wait_stamp(INIT - 80);
    env.upstream_idle(0);
    if (idle_around_end) begin
      repeat (6) items.push_back(item_idle());
      place_at(INIT - 2, items);
    end
    // The first REFRESH falls due at edge I, so it is due in the cycle
    // before, and with packets in the 15 cycles before that the first
    // request is high in the cycle after edge I
    env.wait_stamp(INIT + 60);
    early = watch.requests_in(0, INIT);
    sfu_log::check(early == 0, $sformatf(
                   "%s: %0d slot requests before stamp %0d", name, early, INIT + 1));
    request = watch.first_request(0);
    if (!idle_around_end) begin
      sfu_log::check(request == INIT + 1, $sformatf(
                     "%s: first slot request sampled at stamp %0d, the sweep ended after %0d",
                     name,
                     request,
                     INIT - 1
                     ));
    end

    // Idle cycles made upstream, because at an 8-cycle refresh period a
    // REFRESH takes every requested one
    if (PERIOD < 16) env.upstream_idle(10);

    // The first operation moves to the issue register at the first edge
    // after the sweep, so it takes the idle slot that follows
    env.wait_completion(first_tag, cpl, ok);
    if (idle_around_end) begin
      sfu_log::check(ok && longint'(cpl.stamp) == INIT + 1, $sformatf(
                     "%s: first operation in slot %0d, idle slots %0d to %0d",
                     name,
                     cpl.stamp,
                     INIT - 2,
                     INIT + 3
                     ));
    end
    sfu_log::check(ok && longint'(cpl.stamp) >= INIT, $sformatf(
                   "%s: first operation in slot %0d, in the sweep", name, cpl.stamp));
    env.drain();
    env.head(1'b0);
    env.upstream_idle(0);
  endtask
endclass

// Packets every cycle through the init sweep and into normal operation
class dem_sfu_test_init_packets extends dem_sfu_directed_test;
  localparam int COUNTER = 7;

  function new();
    super.new("init_packets");
    wait_for_init = 1'b0;
    max_cycles = 400_000;
  endfunction

  virtual task setup();
    watch = new(env.driver.vif, env.clock);
    fork
      watch.run();
    join_none
    env.start();
    env.completions_stop();
    env.gen.source_weight = '{30, 0, 70};
    env.gen.hot_ctr = {COUNTER};
    env.gen.hot_mtr = {COUNTER};
    env.gen.index_low = 0;
    env.gen.index_high = SFU_COUNTERS - 1;
    env.gen.gap_percent = 0;
    env.traffic(1'b1);
    env.wait_cycles(draw_range(4, 12));
    env.reset_release();
  endtask

  task run_directed();
    sfu_item_t items[$];
    sfu_axi_exact_t axi;
    sfu_desc_t d;
    sfu_cpl_t cpl;
    bit [63:0] count;
    longint read_at;
    longint unsigned packets;
    longint unsigned bytes;
    string message;

    // The last two init-time packets and the first two normal ones on one counter
    for (int i = 0; i < 4; i++) begin
      items.push_back(item_packet(
                      make_packet(1'b1, COUNTER, 1'b1, COUNTER, random_length(), any_color())));
    end
    place_at(INIT - 2, items);

    // STATUS bit 0 rises in the cycle after the last init edge: a read
    // performed in that cycle sees it, one a cycle earlier does not
    read_at = seed[0] ? INIT - 1 : INIT - 2;
    axi_at(-1, 12'h000, 0, read_at, SFU_REG_STATUS, axi);
    sfu_log::check(
        axi.done && axi.rdata[0] == (read_at == INIT - 1), $sformatf(
        "%s: STATUS %h read in the cycle after the edge of stamp %0d", name, axi.rdata, read_at));
    env.completions_start();
    env.wait_stamp(INIT + 40);

    // CNT_INIT counts every init-time packet
    env.read_count(SFU_REG_CNT_INIT_LO, count);
    message = $sformatf("%s: CNT_INIT %0d, expected %0d", name, count, INIT);
    sfu_log::check(count == 64'(INIT), message);

    // Then the counter and its meter in normal operation
    filler(OWN);
    d = sfu_make_desc(SFU_OP_CTR_READ, COUNTER);
    run_op_idle(d, cpl);
    watch.tally(COUNTER, 0, longint'(cpl.stamp) - 1, packets, bytes);
    sfu_log::check(cpl.packets == packets && cpl.bytes == bytes, $sformatf(
                   "%s: counter %0d reads %0d packets %0d bytes, %0d and %0d normal ones sent",
                   name,
                   COUNTER,
                   cpl.packets,
                   cpl.bytes,
                   packets,
                   bytes
                   ));
    d = meter_config(COUNTER, 1'b1);
    d.enable = 1'b1;
    run_op_idle(d, cpl);
    env.gen.hot_ctr = {COUNTER};
    env.gen.hot_mtr = {COUNTER};
    env.gen.source_weight = '{50, 0, 50};
    env.wait_cycles(300);
  endtask

  function void directed_checks();
    int unsigned init_results;
    init_results = 0;
    for (longint s = 0; s < INIT; s++) begin
      if (!watch.packet_at(s)) begin
        sfu_log::error($sformatf("%s: no packet at init stamp %0d", name, s));
        break;
      end
      if (!watch.has_result.exists(s)) continue;
      init_results++;
      if (watch.result[s].color != watch.packet[s].color || watch.result[s].counted ||
          watch.result[s].metered) begin
        sfu_log::error($sformatf(
                       "%s: init-time packet of stamp %0d: color %0d of %0d, %s %0d %0d",
                       name,
                       s,
                       watch.result[s].color,
                       watch.packet[s].color,
                       "counted and metered",
                       watch.result[s].counted,
                       watch.result[s].metered
                       ));
        break;
      end
    end
    sfu_log::check(longint'(init_results) == INIT, $sformatf(
                   "%s: %0d init-time results of %0d", name, init_results, INIT));
    for (longint s = INIT; s < INIT + 2; s++) begin
      sfu_log::check(watch.has_result.exists(s
                     ) && watch.result[s].counted && !watch.result[s].metered &&
                         watch.result[s].color == watch.packet[s].color,
                     $sformatf(
                     "%s: first normal packets: stamp %0d counted %0d metered %0d",
                     name,
                     s,
                     watch.result[s].counted,
                     watch.result[s].metered
                     ));
    end
  endfunction
endclass
// Reset alone in mid-traffic with operations in flight and queued, then an
// AXI read, an AXI write and a packet in the first cycle after it ends
class dem_sfu_test_reset_mid extends dem_sfu_directed_test;
  function new();
    super.new("reset_mid");
    max_cycles = 1_500_000;
  endfunction

  // Traffic on the own indices with requests honored, and operations run
  task automatic busy_phase();
    sfu_desc_t d;
    sfu_cpl_t cpl;
    int unsigned kind;
    int count;
    env.gen.hot_ctr = {0, 1, 2, 3, 4, 5, 6, 7};
    env.gen.hot_mtr = {0, 1, 2, 3};
    env.gen.source_weight = '{50, 0, 50};
    env.gen.index_low = OWN;
    env.gen.gap_percent = 0;
    env.traffic(1'b1);
    env.head(1'b1, 14);
    env.head_honor(1'b1);
    env.upstream_idle(2);
    for (int i = 0; i < 4; i++) begin
      d = meter_config(i, 1'b1);
      d.enable = 1'b1;
      env.run_op(d, cpl);
    end
    count = 6 + draw(6);
    repeat (count) begin
      kind = draw(4);
      case (kind)
        0: d = sfu_make_desc(SFU_OP_CTR_READ, draw(8));
        1: begin
          d = sfu_make_desc(SFU_OP_CTR_WRITE, draw(8));
          d.packets = draw_word();
          d.bytes = draw_word();
        end
        2: d = meter_config(draw(4), chance(50));
        default: d = sfu_make_desc(SFU_OP_MTR_READ, draw(4));
      endcase
      env.run_op(d, cpl);
      env.wait_cycles(draw(50));
    end
  endtask

  // Completions held, an error raised, operations queued behind one in the
  // issue register, then one injected, and reset a few cycles later
  task automatic reset_with_work();
    sfu_desc_t d;
    bit [1:0] resp;
    bit [31:0] value;
    sfu_item_t items[$];
    longint slot;

    env.completions_stop();
    env.sw.write_ok(SFU_REG_IRQ_ENABLE, 32'h3);
    for (int i = 0; i < 3; i++) begin
      d = sfu_make_desc(SFU_OP_MTR_READ, draw(4));
      env.ring(d, resp);
    end
    d = sfu_make_desc(4'd9, 0);
    env.ring(d, resp);
    for (int i = 0; i < 100; i++) begin
      env.sw.read_ok(SFU_REG_LEVELS, value);
      if (value[3:0] == 0 && value[11:8] >= 4) break;
      env.wait_cycles(10);
    end

    // No idle cycles from here except the planned one
    env.head(1'b0);
    env.upstream_idle(0);
    env.wait_cycles(20);
    for (int i = 0; i < 4; i++) begin
      d = sfu_make_desc(SFU_OP_CTR_READ, draw(8));
      d.clear = chance(50);
      env.ring(d, resp);
    end
    env.sw.read_ok(SFU_REG_LEVELS, value);
    sfu_log::check(value[3:0] == 3 && value[11:8] >= 3, $sformatf(
                   "%s: LEVELS %h before the reset", name, value));
    env.sw.read_ok(SFU_REG_IRQ_STATUS, value);
    sfu_log::check(value[1:0] == 2'b11, $sformatf("%s: IRQ_STATUS %h before the reset", name, value
                   ));

    items.push_back(item_idle());
    slot = env.stamp() + 3;
    place_at(slot, items);
    env.wait_stamp(slot + 1 + longint'(draw(6)));
    check_plan();
    env.reset_assert();
  endtask

  // The first cycle after the reset: a read and a write offered while it is
  // asserted, taken at edge 3, with generator packets on the input throughout
  task automatic first_cycle(int round);
    virtual dem_sfu_axil_if vif;
    bit [11:0] raddr;
    bit [11:0] waddr;
    bit [31:0] wdata;
    bit [31:0] expected;
    bit [31:0] value;
    bit [1:0] bresp;
    bit [31:0] rdata;
    bit [1:0] rresp;
    longint aw_edge;
    longint w_edge;
    longint ar_edge;
    bit b_seen;
    bit r_seen;
    sfu_desc_t zero;
    vif = env.axi.vif;

    case ((int'(seed) + round) % 6)
      0: begin
        raddr = SFU_REG_LEVELS;
        expected = 0;
      end
      1: begin
        raddr = SFU_REG_STATUS;
        expected = 0;
      end
      2: begin
        raddr = SFU_REG_CPL_INFO;
        expected = 0;
      end
      3: begin
        raddr = SFU_REG_IRQ_STATUS;
        expected = 0;
      end
      4: begin
        raddr = SFU_REG_CNT_INIT_LO;
        expected = 0;
      end
      default: begin
        raddr = SFU_REG_ID;
        expected = SFU_ID_VALUE;
      end
    endcase
    waddr = (int'(seed) + round) % 2 == 0 ? SFU_REG_DOORBELL : SFU_REG_IRQ_ENABLE;
    wdata = waddr == SFU_REG_DOORBELL ? 32'(draw_word()) : 32'h3;

    env.wait_cycles(2);
    vif.awaddr  <= waddr;
    vif.awprot  <= '0;
    vif.awvalid <= 1'b1;
    vif.wdata   <= wdata;
    vif.wstrb   <= 4'hF;
    vif.wvalid  <= 1'b1;
    vif.bready  <= 1'b1;
    vif.araddr  <= raddr;
    vif.arprot  <= '0;
    vif.arvalid <= 1'b1;
    vif.rready  <= 1'b1;
    env.wait_cycles(draw(4));
    env.reset_release();

    aw_edge = -1;
    w_edge  = -1;
    ar_edge = -1;
    b_seen  = 1'b0;
    r_seen  = 1'b0;
    for (int i = 0; i < 20 && !(b_seen && r_seen); i++) begin
      @(posedge vif.clk);
      if (aw_edge >= 0 && w_edge >= 0 && !b_seen && vif.bvalid === 1'b1) begin
        b_seen = 1'b1;
        bresp  = vif.bresp;
        vif.bready <= 1'b0;
      end
      if (ar_edge >= 0 && !r_seen && vif.rvalid === 1'b1) begin
        r_seen = 1'b1;
        rdata  = vif.rdata;
        rresp  = vif.rresp;
        vif.rready <= 1'b0;
      end
      if (aw_edge < 0 && vif.awready === 1'b1) begin
        aw_edge = env.clock.edge_number();
        vif.awvalid <= 1'b0;
      end
      if (w_edge < 0 && vif.wready === 1'b1) begin
        w_edge = env.clock.edge_number();
        vif.wvalid <= 1'b0;
      end
      if (ar_edge < 0 && vif.arready === 1'b1) begin
        ar_edge = env.clock.edge_number();
        vif.arvalid <= 1'b0;
      end
    end
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.bready  <= 1'b0;
    vif.rready  <= 1'b0;

    sfu_log::check(aw_edge == 3 && w_edge == 3 && ar_edge == 3, $sformatf(
                   "%s: write to %h taken at edges %0d and %0d, read of %h at edge %0d, %s",
                   name,
                   waddr,
                   aw_edge,
                   w_edge,
                   raddr,
                   ar_edge,
                   "offered in reset, expected edge 3"
                   ));
    sfu_log::check(b_seen && bresp == AXI_OKAY && r_seen && rresp == AXI_OKAY && rdata == expected,
                   $sformatf(
                   "%s: first-cycle read of %h gave %h response %0d, %s %h",
                   name,
                   raddr,
                   rdata,
                   rresp,
                   "expected",
                   expected
                   ));
    if (waddr == SFU_REG_DOORBELL && b_seen) begin
      // The staging registers are 0 after reset, so this is a BADCMD with tag 0
      zero = '{default: '0};
      doorbell_done(zero, bresp, 0);
    end
    env.wait_cycles(2);
    sfu_log::check(watch.packet_at(0), $sformatf("%s: no packet at stamp 0 after the reset", name));
    if (waddr == SFU_REG_IRQ_ENABLE) begin
      env.sw.read_ok(SFU_REG_IRQ_ENABLE, value);
      sfu_log::check(value == 32'h3, $sformatf(
                     "%s: IRQ_ENABLE %h after the first-cycle write", name, value));
    end
  endtask

  // After the sweep: every own counter holds only what came since the reset,
  // and every meter is disabled and empty
  task automatic after_init();
    sfu_desc_t d;
    sfu_cpl_t cpl;
    longint unsigned packets;
    longint unsigned bytes;
    env.wait_init();
    env.completions_start();
    filler(OWN);
    env.gen.hot_ctr = {0, 1, 2, 3, 4, 5, 6, 7};
    env.gen.source_weight = '{50, 0, 50};
    for (int i = 0; i < 8; i++) begin
      d = sfu_make_desc(SFU_OP_CTR_READ, i);
      run_op_idle(d, cpl);
      watch.tally(i, 0, longint'(cpl.stamp) - 1, packets, bytes);
      sfu_log::check(cpl.packets == packets && cpl.bytes == bytes, $sformatf(
                     "%s: counter %0d after the reset %0d packets %0d bytes, sent %0d and %0d",
                     name,
                     i,
                     cpl.packets,
                     cpl.bytes,
                     packets,
                     bytes
                     ));
    end
    for (int i = 0; i < 4; i++) begin
      d = sfu_make_desc(SFU_OP_MTR_READ, i);
      run_op_idle(d, cpl);
      sfu_log::check(!cpl.enable && cpl.cir == 0 && cpl.cbs == 0 && cpl.tc == 0 && cpl.tp == 0,
                     $sformatf(
                     "%s: meter %0d after the reset enable %0d cir %0d tc %0d",
                     name,
                     i,
                     cpl.enable,
                     cpl.cir,
                     cpl.tc
                     ));
    end
  endtask

  task run_directed();
    int rounds;
    rounds = 2;
    for (int round = 0; round < rounds; round++) begin
      busy_phase();
      reset_with_work();
      first_cycle(round);
      after_init();
    end
    busy_phase();
    env.head(1'b0);
    env.upstream_idle(0);
  endtask
endclass
// Meeting: a doorbell in the cycle an operation leaves a full command queue
// is refused. Each trial reads LEVELS in the doorbell's cycle, so the trial
// whose LEVELS reads 8 while the next trial's reads 7 is the meeting.
class dem_sfu_test_meet_doorbell_full extends dem_sfu_directed_test;
  function new();
    super.new("meet_doorbell_full");
    max_cycles = 400_000;
  endfunction

  task run_directed();
    sfu_desc_t d;
    sfu_desc_t probe;
    sfu_item_t items[$];
    sfu_axi_exact_t axi;
    bit [1:0] resp;
    bit [31:0] value;
    int level[int];
    int refused;
    longint e;

    filler(OWN);
    env.head(1'b0);
    env.upstream_idle(0);
    env.sw.retry_refused = 1'b0;
    refused = 0;
    for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
      level.delete();
      for (int k = -1; k <= 4; k++) begin
        // One operation in the issue register and eight queued, none can run
        for (int i = 0; i < SFU_CMD_DEPTH + 1; i++) begin
          d = sfu_make_desc(SFU_OP_CTR_READ, draw(OWN));
          env.ring(d, resp);
        end
        env.sw.read_ok(SFU_REG_LEVELS, value);
        sfu_log::check(int'(value[3:0]) == SFU_CMD_DEPTH, $sformatf(
                       "%s: LEVELS %h with the command queue filled", name, value));

        // The idle slot at e takes the operation in the issue register, and
        // the doorbell is performed in the cycle before edge e + k
        env.completions_stop();
        probe = sfu_make_desc(SFU_OP_CTR_READ, draw(OWN));
        stage(probe);
        items.delete();
        items.push_back(item_idle());
        repeat (5) items.push_back(item_filler());
        items.push_back(item_idle());
        e = clear_of_refresh(env.stamp() + 4, 6) + 6;
        place_at(e - 6, items, 1'b1);
        doorbell_at(probe, e + longint'(k), 1'b1, SFU_REG_LEVELS, axi);
        level[k] = int'(axi.rdata[3:0]);
        sfu_log::check(axi.bresp == (level[k] == SFU_CMD_DEPTH ? AXI_SLVERR : AXI_OKAY), $sformatf(
                       "%s: doorbell before edge %0d, idle slot %0d: %s %0d, %s %0d",
                       name,
                       e + longint'(k),
                       e,
                       "LEVELS in its cycle",
                       level[k],
                       "response",
                       axi.bresp
                       ));
        if (axi.bresp == AXI_SLVERR) refused++;

        // Everything runs and completes
        env.completions_start();
        env.upstream_idle(30);
        env.drain();
        env.upstream_idle(0);
        env.wait_cycles(20);
      end
      for (int k = -1; k < 4; k++) begin
        if (level[k] == SFU_CMD_DEPTH && level[k+1] == SFU_CMD_DEPTH - 1) begin
          meetings++;
          $display("%s: an operation left the full queue at edge e + %0d", name, k);
        end
      end
    end

    env.sw.read_ok(SFU_REG_CNT_REFUSED, value);
    sfu_log::check(int'(value) == refused, $sformatf(
                   "%s: CNT_REFUSED %0d, %0d refused", name, value, refused));
    env.sw.read_ok(SFU_REG_IRQ_STATUS, value);
    sfu_log::check(value[1] == (refused > 0), $sformatf(
                   "%s: IRQ_STATUS %h after %0d refusals", name, value, refused));
    sfu_log::check(meetings == 2, $sformatf(
                   "%s: the meeting was seen in %0d of 2 sweeps", name, meetings));
  endtask
endclass

// Value of a head register for a completion as the poller read it
function automatic bit [31:0] sfu_head_field(sfu_cpl_t c, bit [11:0] addr);
  case (addr)
    SFU_REG_CPL_INFO: return {1'b1, 3'b000, c.status, 4'b0000, c.opcode, c.tag};
    SFU_REG_CPL_STAMP: return c.stamp;
    SFU_REG_CPL_PKTS_LO: return c.packets[31:0];
    SFU_REG_CPL_PKTS_HI: return c.packets[63:32];
    SFU_REG_CPL_BYTES_LO: return c.bytes[31:0];
    SFU_REG_CPL_BYTES_HI: return c.bytes[63:32];
    SFU_REG_CPL_CIR: return c.cir;
    SFU_REG_CPL_PIR: return c.pir;
    SFU_REG_CPL_CBS: return c.cbs;
    SFU_REG_CPL_PBS: return c.pbs;
    SFU_REG_CPL_MTR_FLAGS: return {30'd0, c.aware, c.enable};
    SFU_REG_CPL_TC_LO: return c.tc[31:0];
    SFU_REG_CPL_TC_HI: return {17'd0, c.tc[46:32]};
    SFU_REG_CPL_TP_LO: return c.tp[31:0];
    SFU_REG_CPL_TP_HI: return {17'd0, c.tp[46:32]};
    default: return '0;
  endcase
endfunction

// Meeting: a head register read in the cycle its CPL_POP is performed
// returns the old head, and a read one cycle later the new one
class dem_sfu_test_meet_cpl_read_pop extends dem_sfu_directed_test;
  function new();
    super.new("meet_cpl_read_pop");
    max_cycles = 200_000;
  endfunction

  task run_directed();
    sfu_desc_t d;
    sfu_cpl_t old;
    sfu_axi_exact_t axi;
    bit [1:0] resp;
    bit [31:0] value;
    bit [15:0] tags[$];
    bit [11:0] regs[$];
    bit [11:0] raddr;
    bit found;
    bit ok;
    bit same;
    longint info_slot;
    longint a;
    int entries;
    int unsigned kind;
    bit [31:0] field;

    filler(OWN);
    set_meters(4);
    env.traffic(1'b0);
    env.completions_stop();
    for (int trial = 0; trial < 24; trial++) begin
      // entries completions in the queue
      entries = 1 + draw(3);
      tags.delete();
      for (int i = 0; i < entries; i++) begin
        kind = draw(3);
        case (kind)
          0: d = sfu_make_desc(SFU_OP_CTR_READ, draw(OWN));
          1: d = sfu_make_desc(SFU_OP_MTR_READ, draw(4));
          default: begin
            d = sfu_make_desc(SFU_OP_CTR_WRITE, draw(OWN));
            d.packets = draw_word();
            d.bytes = draw_word();
          end
        endcase
        d.tag = env.sw.new_tag();
        env.ring(d, resp);
        tags.push_back(d.tag);
      end
      for (int i = 0; i < 50; i++) begin
        env.sw.read_ok(SFU_REG_LEVELS, value);
        if (int'(value[11:8]) == entries) break;
      end
      sfu_log::check(int'(value[11:8]) == entries, $sformatf(
                     "%s: LEVELS %h, %0d completions expected", name, value, entries));

      // The head read in full, then one register read with the pop
      env.poller.read_head(found, old, info_slot, ok);
      regs = {SFU_REG_CPL_INFO, SFU_REG_CPL_STAMP};
      if (old.opcode == SFU_OP_CTR_READ) regs = {regs, SFU_REG_CPL_PKTS_LO, SFU_REG_CPL_BYTES_LO};
      if (old.opcode == SFU_OP_MTR_READ)
        regs = {regs, SFU_REG_CPL_CIR, SFU_REG_CPL_TC_LO, SFU_REG_CPL_TP_LO, SFU_REG_CPL_MTR_FLAGS};
      raddr = regs[draw(regs.size())];
      same  = trial % 3 != 2;
      if (!same) raddr = SFU_REG_CPL_INFO;
      a = env.stamp() + 4;
      axi_at(a, SFU_REG_CPL_POP, 32'(draw_word()), same ? a : a + 1, raddr, axi);
      if (same) begin
        field = sfu_head_field(old, raddr);
        sfu_log::check(axi.rdata == field, $sformatf(
                       "%s: %h read with its CPL_POP gave %h, the old head has %h",
                       name,
                       raddr,
                       axi.rdata,
                       field
                       ));
        if (axi.aw_stamp == a && axi.ar_stamp == a) meetings++;
      end else begin
        sfu_log::check(entries > 1 ? axi.rdata[31] && axi.rdata[15:0] == tags[1] : axi.rdata == 0,
                       $sformatf(
                       "%s: CPL_INFO read the cycle after its CPL_POP gave %h, %0d entries before",
                       name,
                       axi.rdata,
                       entries
                       ));
      end
      if (found && ok) env.poller.deliver(old, info_slot);

      // The rest popped by the poller's own reads
      do env.poller.poll(found); while (found);
    end
    env.completions_start();
    sfu_log::check(meetings >= 10, $sformatf("%s: %0d meetings", name, meetings));
  endtask
endclass

// Meeting: a completion push and a CPL_POP in the same cycle both take
// effect. The push of an operation in slot e is at edge e + 8, so the pop is
// performed in the cycle before that edge.
class dem_sfu_test_meet_cpl_push_pop extends dem_sfu_directed_test;
  function new();
    super.new("meet_cpl_push_pop");
    max_cycles = 300_000;
  endfunction

  // An operation rung and given the idle slot returned
  task automatic ring_slot(output bit [15:0] tag, output longint slot);
    sfu_desc_t d;
    sfu_item_t items[$];
    bit [1:0] resp;
    longint door;
    if (chance(50)) d = sfu_make_desc(SFU_OP_CTR_READ, draw(OWN));
    else d = sfu_make_desc(SFU_OP_MTR_READ, draw(OWN));
    d.tag = env.sw.new_tag();
    env.ring(d, resp);
    tag  = d.tag;
    door = env.sw.last_doorbell_slot;
    slot = env.stamp() + 3;
    if (slot < door + 1) slot = door + 1;
    slot = clear_of_refresh(slot, 1);
    items.push_back(item_idle());
    items.push_back(item_idle());
    place_at(slot, items, 1'b1);
    slot++;
  endtask

  task automatic levels(output int commands, output int completions);
    bit [31:0] value;
    env.sw.read_ok(SFU_REG_LEVELS, value);
    commands = int'(value[3:0]);
    completions = int'(value[11:8]);
  endtask

  task run_directed();
    sfu_cpl_t old;
    sfu_axi_exact_t axi;
    bit [15:0] tags[$];
    bit [15:0] tag;
    bit [31:0] value;
    bit found;
    bit ok;
    longint info_slot;
    longint slot;
    int order[$];
    int entries;
    int commands;
    int completions;

    filler(OWN);
    env.head(1'b0);
    env.upstream_idle(0);
    env.completions_stop();

    // The push's edge: CPL_INFO read in the cycle before it and after it
    for (int late = 0; late < 2; late++) begin
      ring_slot(tag, slot);
      axi_at(-1, 12'h000, 0, slot + LATENCY - 1 + longint'(late), SFU_REG_CPL_INFO, axi);
      sfu_log::check(axi.rdata[31] == late[0] && (late == 0 || axi.rdata[15:0] == tag), $sformatf(
                     "%s: CPL_INFO %h read in the cycle after edge %0d, slot %0d",
                     name,
                     axi.rdata,
                     slot + LATENCY - 1 + longint'(late),
                     slot
                     ));
      env.wait_cycles(4);
      do env.poller.poll(found); while (found);
    end

    for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
      for (int i = 0; i < SFU_CPL_DEPTH; i++) order.push_back(i);
    end
    while (order.size() > 0) begin
      int pick;
      pick = draw(order.size());
      entries = order[pick];
      order.delete(pick);

      // entries completions waiting
      tags.delete();
      for (int i = 0; i < entries; i++) begin
        ring_slot(tag, slot);
        tags.push_back(tag);
      end
      env.wait_cycles(SFU_RESULT_EDGES + 4);
      levels(commands, completions);
      sfu_log::check(commands == 0 && completions == entries, $sformatf(
                     "%s: LEVELS %0d commands %0d completions, %0d expected",
                     name,
                     commands,
                     completions,
                     entries
                     ));
      if (entries > 0) env.poller.read_head(found, old, info_slot, ok);

      // The operation's push and the pop at edge slot + 8
      ring_slot(tag, slot);
      tags.push_back(tag);
      axi_at(slot + LATENCY - 1, SFU_REG_CPL_POP, 32'(draw_word()), -1, 12'h000, axi);
      if (entries > 0) env.poller.deliver(old, info_slot);
      if (axi.aw_stamp == slot + LATENCY - 1) meetings++;

      // An empty queue ignores the pop, so the push alone is left
      levels(commands, completions);
      sfu_log::check(completions == (entries == 0 ? 1 : entries), $sformatf(
                     "%s: %0d completions after a push and a pop in one cycle, %0d before",
                     name,
                     completions,
                     entries
                     ));
      env.sw.read_ok(SFU_REG_CPL_INFO, value);
      sfu_log::check(value[31] && value[15:0] == tags[entries>0?1 : 0], $sformatf(
                     "%s: head %h after the push and pop, %0d entries before", name, value, entries
                     ));
      do env.poller.poll(found); while (found);
    end
    env.completions_start();
    sfu_log::check(meetings == 2 * SFU_CPL_DEPTH, $sformatf("%s: %0d meetings", name, meetings));
  endtask
endclass

// Meeting: a REFRESH and a software operation waiting in one idle cycle. The
// REFRESH takes it and the operation the next idle cycle (narrow size).
class dem_sfu_test_meet_refresh_op extends dem_sfu_directed_test;
  function new();
    super.new("meet_refresh_op");
    max_cycles = 200_000;
  endfunction

  task run_directed();
    sfu_desc_t d;
    sfu_cpl_t cpl;
    sfu_item_t items[$];
    bit [1:0] resp;
    bit ok;
    longint door;
    longint due;
    longint first;
    longint second;
    longint gap;
    string text;

    filler(OWN);
    env.head(1'b0);
    env.upstream_idle(0);
    env.wait_cycles(40);
    for (int trial = 0; trial < 24; trial++) begin
      if (chance(50)) d = sfu_make_desc(SFU_OP_CTR_READ, draw(OWN));
      else d = sfu_make_desc(SFU_OP_MTR_READ, draw(OWN));
      d.tag = env.sw.new_tag();
      env.poller.want(d.tag);
      env.ring(d, resp);
      door = env.sw.last_doorbell_slot;

      // A REFRESH falls due at due and waits; the first idle slot is its,
      // the second, before the next one falls due, the operation's
      due  = (env.stamp() + 8 + PERIOD) / PERIOD * PERIOD;
      if (due < door + 2) due += PERIOD;
      first = due + longint'(draw(SFU_REFRESH_PERIOD - 1));
      gap = 1 + longint'(draw(int'(due + PERIOD - 1 - first)));
      second = first + gap;
      items.delete();
      items.push_back(item_idle());
      for (longint i = 1; i < gap; i++) items.push_back(item_filler());
      items.push_back(item_idle());
      place_at(first, items);
      env.wait_completion(d.tag, cpl, ok);
      text = sfu_desc_text(d);
      sfu_log::check(ok && longint'(cpl.stamp) == second, $sformatf(
                     "%s: %s in slot %0d, idle slots %0d (REFRESH due since %0d) and %0d",
                     name,
                     text,
                     cpl.stamp,
                     first,
                     due,
                     second
                     ));
      sfu_log::check(watch.refresh[first], $sformatf("%s: no REFRESH in slot %0d", name, first));
      if (longint'(cpl.stamp) == second) meetings++;
    end
  endtask
endclass

// Meeting: a REFRESH falls due while another waits and is dropped, also at
// an idle edge that serves the waiting one (narrow size)
class dem_sfu_test_meet_refresh_drop extends dem_sfu_directed_test;
  function new();
    super.new("meet_refresh_drop");
    max_cycles = 200_000;
  endfunction

  task run_directed();
    sfu_item_t items[$];
    bit [31:0] count_before;
    bit [31:0] count_after;
    bit [31:0] rise;
    bit [31:0] status;
    longint slot;
    longint base;
    longint start;
    longint idle_at;
    longint predicted;
    int periods;
    bit boundary;
    int boundaries;
    bit due_bit;
    int meter;

    filler(OWN);
    env.traffic(1'b0);
    boundaries = 0;
    for (int trial = 0; trial < 16; trial++) begin
      boundary = trial % 2 == 1;
      env.wait_cycles(2 * SFU_REFRESH_PERIOD);
      read_at_slot(SFU_REG_CNT_REFRESH_DROP, count_before, slot);

      // Packets from just after a REFRESH ran until the idle slot idle_at
      base = (env.stamp() + 8 + PERIOD) / PERIOD * PERIOD;
      start = base + 1;
      periods = 1 + draw(6);
      idle_at = base + periods * PERIOD;
      if (!boundary) idle_at -= 1 + longint'(draw(SFU_REFRESH_PERIOD - 1));
      items.delete();
      for (longint s = start; s < idle_at; s++) items.push_back(item_filler());
      place_at(start, items);
      wait_script();
      env.wait_cycles(4);

      // All but the first of the REFRESHes falling due in start to idle_at are dropped
      predicted = (idle_at / PERIOD) - (start - 1) / PERIOD - 1;
      if (predicted < 0) predicted = 0;
      read_at_slot(SFU_REG_CNT_REFRESH_DROP, count_after, slot);
      rise = count_after - count_before;
      sfu_log::check(
          longint'(rise) == predicted && predicted ==
                     watch.drops_after[idle_at] - watch.drops_after[start - 1],
          $sformatf(
          "%s: CNT_REFRESH_DROP rose by %0d over packets in %0d to %0d, %s %0d",
          name,
          rise,
          start,
          idle_at - 1,
          "predicted",
          predicted
          ));
      if (idle_at / PERIOD > (start - 1) / PERIOD)
        sfu_log::check(watch.refresh[idle_at], $sformatf(
                       "%s: no REFRESH in the idle slot %0d", name, idle_at));
      if (predicted > 0 && boundary) boundaries++;
      if (predicted > 0) meetings++;

      // The walk goes on from the REFRESH that ran
      read_at_slot(SFU_REG_STATUS, status, slot);
      due_bit = due(slot + 1);
      meter   = int'(watch.runs_after[slot] % METER_COUNT);
      sfu_log::check(status[1] == due_bit && int'(status[31:16]) == meter, $sformatf(
                     "%s: STATUS %h after %0d REFRESHes", name, status, watch.runs_after[slot]));
    end
    sfu_log::check(boundaries > 0, $sformatf("%s: no drop at an idle edge", name));
  endtask
endclass

// Meeting: a write of 1 to the error bit in the cycle a new error sets it
// leaves it set. A BADCMD or BADARG rung during the init sweep is answered
// as the sweep ends, and each trial, after its own reset, performs the W1C
// and a read of IRQ_STATUS one cycle later than the trial before.
class dem_sfu_test_meet_w1c_error extends dem_sfu_directed_test;
  function new();
    super.new("meet_w1c_error");
    max_cycles = 400_000;
  endfunction

  task run_directed();
    sfu_desc_t d;
    sfu_axi_exact_t axi;
    bit [1:0] resp;
    bit [31:0] value;
    bit seen[int];
    bit final_bit[int];
    longint at;

    for (int kind = 0; kind < 2; kind++) begin
      seen.delete();
      final_bit.delete();
      for (int k = -3; k <= 4; k++) begin
        env.reset(2 + draw(3));
        env.wait_stamp(0);
        env.sw.write_ok(SFU_REG_IRQ_ENABLE, 32'h2);
        if (kind == 0) d = sfu_make_desc(4'(5 + draw(11)), 0);
        else d = sfu_make_desc(SFU_OP_CTR_WRITE, SFU_COUNTERS + draw(100));
        env.ring(d, resp);
        sfu_log::check(resp == AXI_OKAY, $sformatf("%s: doorbell answered %0d", name, resp));

        // The W1C and the read performed in the cycle before edge I + k
        env.completions_stop();
        at = INIT + longint'(k) - 1;
        axi_at(at, SFU_REG_IRQ_STATUS, 32'h2, at, SFU_REG_IRQ_STATUS, axi);
        seen[k] = axi.rdata[1];
        env.wait_cycles(20);
        env.sw.read_ok(SFU_REG_IRQ_STATUS, value);
        final_bit[k] = value[1];
        sfu_log::check(value[1] == !seen[k], $sformatf(
                       "%s: W1C before edge %0d saw the error bit %0d, it is %0d after",
                       name,
                       at + 1,
                       seen[k],
                       value[1]
                       ));
        sfu_log::check(env.sys.irq === value[1], $sformatf(
                       "%s: irq %b with IRQ_STATUS %h", name, env.sys.irq, value));
        env.completions_start();
        env.drain();
      end
      for (int k = -3; k < 4; k++) begin
        if (!seen[k] && seen[k+1]) begin
          meetings++;
          $display("%s: the error bit set at edge %0d, stamp I + %0d", name, INIT + longint'(k), k);
        end
      end
    end
    sfu_log::check(meetings == 2, $sformatf(
                   "%s: the meeting was seen in %0d of 2 sweeps", name, meetings));
  endtask
endclass

// Meeting: a read of CNT_x_LO in the cycle the count changes returns LO and
// latches HI of the count before the change. A packet of slot e is counted
// at edge e + 9, so the read's address is taken at edge e + 8.
class dem_sfu_test_meet_cnt_lo extends dem_sfu_directed_test;
  function new();
    super.new("meet_cnt_lo");
    wait_for_init = 1'b0;
    max_cycles = 300_000;
  endfunction

  virtual task setup();
    watch = new(env.driver.vif, env.clock);
    fork
      watch.run();
    join_none
    env.start();
    env.completions_stop();
    env.traffic(1'b0);
    env.wait_cycles(draw_range(4, 12));
    env.reset_release();
  endtask

  // One packet at a planned slot with a read of the count register as it
  // changes (late clear) or one cycle later (late set)
  task automatic probe(sfu_pkt_t p, bit [11:0] lo_addr, longint unsigned count, bit late);
    sfu_item_t items[$];
    sfu_axi_exact_t axi;
    bit [31:0] hi;
    longint e;
    items.push_back(item_packet(p));
    e = env.stamp() + 6;
    place_at(e, items);
    axi_at(-1, 12'h000, 0, e + LATENCY + late, lo_addr, axi);
    env.sw.read_ok(lo_addr + 12'h4, hi);
    sfu_log::check(axi.rdata == 32'(count + late) && hi == 32'(64'(count + late) >> 32), $sformatf(
                   "%s: %h read in the cycle after edge %0d gave %h, HI %h, %s %0d",
                   name,
                   lo_addr,
                   e + LATENCY + late,
                   axi.rdata,
                   hi,
                   "expected",
                   count + late
                   ));
    if (!late && axi.ar_stamp == e + LATENCY) meetings++;
  endtask

  task run_directed();
    sfu_desc_t d;
    sfu_cpl_t cpl;
    sfu_pkt_t p;
    longint unsigned counts[4];
    int color;

    // CNT_INIT during the sweep
    counts = '{0, 0, 0, 0};
    filler(OWN);
    env.traffic(1'b0);
    for (int i = 0; i < 6; i++) begin
      env.wait_stamp(64 + 96 * i);
      p = make_packet(1'b1, draw(OWN), 1'b1, 0, random_length(), any_color());
      probe(p, SFU_REG_CNT_INIT_LO, counts[3], i % 2 == 1);
      counts[3]++;
    end
    env.wait_init();
    env.completions_start();

    // Meter 0 color-aware and meter 1 color-blind, both with empty buckets of
    // 0 bytes: a packet of 0 bytes keeps a green or yellow pre-color, and any
    // longer packet is red
    d = sfu_make_mtr_set(0, SFU_RATE_1M, SFU_RATE_1M, 0, 0, 1'b1, 1'b1, 1'b1);
    env.run_op(d, cpl);
    d = sfu_make_mtr_set(1, SFU_RATE_1M, SFU_RATE_1M, 0, 0, 1'b1, 1'b0, 1'b1);
    env.run_op(d, cpl);
    for (int i = 0; i < 24; i++) begin
      color = i % 3;
      case (color)
        0: p = make_packet(1'b1, draw(OWN), 1'b1, 0, 0, SFU_GREEN);
        1: p = make_packet(1'b1, draw(OWN), 1'b1, 0, 0, SFU_YELLOW);
        default: p = make_packet(1'b1, draw(OWN), 1'b1, 1, draw_range(1, 16383), any_color());
      endcase
      env.completions_stop();
      probe(p, sfu_count_reg(color), counts[color], (i / 3) % 2 == 1);
      env.completions_start();
      counts[color]++;
      env.wait_cycles(draw(8));
    end
    sfu_log::check(meetings == 15, $sformatf(
                   "%s: %0d of 15 reads met their count's change", name, meetings));
  endtask

  // Each probe packet had the color its meter forces
  function void directed_checks();
    int unsigned checked;
    checked = 0;
    for (longint s = INIT; s <= watch.last; s++) begin
      if (watch.valid[s] && watch.packet[s].mtr_en && watch.packet[s].tag >= 16'hC000) begin
        checked++;
        sfu_log::check(watch.has_result.exists(s
                       ) && watch.result[s].metered && watch.result[s].color ==
                           (watch.packet[s].length == 0 ? watch.packet[s].color : SFU_RED),
                       $sformatf(
                       "%s: packet of stamp %0d, length %0d, pre-color %0d came out %0d",
                       name,
                       s,
                       watch.packet[s].length,
                       watch.packet[s].color,
                       watch.result[s].color
                       ));
      end
    end
    sfu_log::check(checked == 24, $sformatf("%s: %0d probe packets seen", name, checked));
  endfunction
endclass

// Meeting: a BADCMD or BADARG answer at an edge where a slot's completion
// enters the completion queue. The slot's completion enters first and the
// answer at the next edge without one, after one or two slot completions
// here. The failing descriptor's doorbell is swept from just before the first
// slot completion to just after the last, with LEVELS read in the cycle after
// the edge where the answer leaves the command queue.
class dem_sfu_test_meet_answer_cpl extends dem_sfu_directed_test;
  function new();
    super.new("meet_answer_cpl");
    max_cycles = 400_000;
  endfunction

  // An unknown opcode, or an index out of range
  function sfu_desc_t failing_desc();
    if (chance(50)) begin
      return sfu_make_desc(chance(25) ? 4'd0 : 4'(draw_range(5, 15)), draw(OWN));
    end
    if (chance(50)) return sfu_make_desc(SFU_OP_CTR_READ, SFU_COUNTERS + int'(draw(16)));
    return sfu_make_desc(SFU_OP_MTR_READ, SFU_METERS + int'(draw(16)));
  endfunction

  // ops operations in idle slots e to e + ops - 1, and the failing
  // descriptor leaving the command queue at edge e + LATENCY + k
  task automatic sweep(int ops, int k);
    sfu_desc_t d;
    sfu_desc_t failing;
    sfu_item_t items[$];
    sfu_axi_exact_t axi;
    sfu_cpl_t order[$];
    bit [15:0] tags[$];
    bit [1:0] resp;
    bit found;
    longint door;
    longint start;
    longint first;
    int entered;
    int answer_at;
    int expected_at;
    int received;

    for (int i = 0; i < ops; i++) begin
      d = sfu_make_desc(chance(50) ? SFU_OP_CTR_READ : SFU_OP_MTR_READ, draw(OWN));
      d.tag = env.sw.new_tag();
      env.ring(d, resp);
      tags.push_back(d.tag);
    end
    door = env.sw.last_doorbell_slot;
    failing = failing_desc();
    stage(failing);

    // Idle cycles after a flushed one, the first slot's completion at edge first
    repeat (ops + 1) items.push_back(item_idle());
    start = env.stamp() + 3;
    if (start < door + 1) start = door + 1;
    start = clear_of_refresh(start, longint'(ops) + 1);
    place_at(start, items, 1'b1);
    first = start + 1 + LATENCY;
    received = env.poller.received.size();

    // Doorbell performed in the cycle before edge first + k - 1
    axi_at(first + longint'(k) - 2, SFU_REG_DOORBELL, 32'(draw_word()), first + longint'(k),
           SFU_REG_LEVELS, axi);
    doorbell_done(failing, axi.bresp, axi.aw_stamp);
    sfu_log::check(axi.done && axi.bresp == AXI_OKAY && axi.aw_stamp == first + longint'(k) - 2,
                   $sformatf(
                   "%s: doorbell planned for edge %0d taken at %0d, response %0d",
                   name,
                   first + longint'(k) - 2,
                   axi.aw_stamp,
                   axi.bresp
                   ));

    // Slot completions up to edge first + k, and the answer where it is not held
    entered = k < 0 ? 0 : (k + 1 > ops ? ops : k + 1);
    if (k < 0 || k >= ops) entered++;
    sfu_log::check(int'(axi.rdata[3:0]) == 0 && int'(axi.rdata[11:8]) == entered, $sformatf(
                   "%s: %0d operations, answer at edge first + %0d: LEVELS %h, %0d completions due",
                   name,
                   ops,
                   k,
                   axi.rdata,
                   entered
                   ));
    if (k >= 0 && k < ops && int'(axi.rdata[11:8]) == entered) meetings++;

    // Queue order: the slots in turn, and the answer first only when it left
    // ahead of every slot
    do env.poller.poll(found); while (found);
    for (int i = received; i < env.poller.received.size(); i++)
      order.push_back(env.poller.received[i]);
    answer_at = -1;
    foreach (order[i]) begin
      if (order[i].tag == failing.tag) answer_at = i;
      else if (tags.size() > 0 && order[i].tag == tags[0]) void'(tags.pop_front());
    end
    expected_at = k < 0 ? 0 : ops;
    sfu_log::check(order.size() == ops + 1 && answer_at == expected_at && tags.size() == 0,
                   $sformatf(
                   "%s: %0d operations, answer at edge first + %0d: %0d completions, answer %0d of them, expected %0d",
                   name,
                   ops,
                   k,
                   order.size(),
                   answer_at,
                   expected_at
                   ));
  endtask

  task run_directed();
    int planned;
    filler(OWN);
    env.head(1'b0);
    env.upstream_idle(0);
    env.completions_stop();
    planned = 0;
    for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
      for (int ops = 1; ops <= 2; ops++) begin
        for (int k = -1; k <= ops; k++) begin
          sweep(ops, k);
          if (k >= 0 && k < ops) planned++;
        end
      end
    end
    env.completions_start();
    sfu_log::check(meetings == planned, $sformatf(
                   "%s: %0d of %0d answers held behind a slot completion", name, meetings, planned
                   ));
  endtask
endclass

function automatic dem_sfu_test make_directed_test(string name);
  dem_sfu_test_fwd_packets fwd_packets;
  dem_sfu_test_fwd_op fwd_op;
  dem_sfu_test_ctr_clear_traffic ctr_clear_traffic;
  dem_sfu_test_mtr_set_traffic mtr_set_traffic;
  dem_sfu_test_starve starve;
  dem_sfu_test_slot_full_cpl slot_full_cpl;
  dem_sfu_test_slot_init slot_init;
  dem_sfu_test_init_packets init_packets;
  dem_sfu_test_reset_mid reset_mid;
  dem_sfu_test_meet_doorbell_full meet_doorbell_full;
  dem_sfu_test_meet_cpl_read_pop meet_cpl_read_pop;
  dem_sfu_test_meet_cpl_push_pop meet_cpl_push_pop;
  dem_sfu_test_meet_refresh_op meet_refresh_op;
  dem_sfu_test_meet_refresh_drop meet_refresh_drop;
  dem_sfu_test_meet_w1c_error meet_w1c_error;
  dem_sfu_test_meet_cnt_lo meet_cnt_lo;
  dem_sfu_test_meet_answer_cpl meet_answer_cpl;
  case (name)
    "fwd_packets": begin
      fwd_packets = new();
      return fwd_packets;
    end
    "fwd_op_after_packet": begin
      fwd_op = new(name, 1'b1);
      return fwd_op;
    end
    "fwd_packet_after_op": begin
      fwd_op = new(name, 1'b0);
      return fwd_op;
    end
    "ctr_clear_traffic": begin
      ctr_clear_traffic = new();
      return ctr_clear_traffic;
    end
    "mtr_set_traffic": begin
      mtr_set_traffic = new();
      return mtr_set_traffic;
    end
    "starve_honored": begin
      starve = new(name, 1'b1);
      return starve;
    end
    "starve_unhonored": begin
      starve = new(name, 1'b0);
      return starve;
    end
    "slot_full_cpl": begin
      slot_full_cpl = new();
      return slot_full_cpl;
    end
    "slot_init": begin
      slot_init = new();
      return slot_init;
    end
    "init_packets": begin
      init_packets = new();
      return init_packets;
    end
    "reset_mid": begin
      reset_mid = new();
      return reset_mid;
    end
    "meet_doorbell_full": begin
      meet_doorbell_full = new();
      return meet_doorbell_full;
    end
    "meet_cpl_read_pop": begin
      meet_cpl_read_pop = new();
      return meet_cpl_read_pop;
    end
    "meet_cpl_push_pop": begin
      meet_cpl_push_pop = new();
      return meet_cpl_push_pop;
    end
    "meet_refresh_op": begin
      meet_refresh_op = new();
      return meet_refresh_op;
    end
    "meet_refresh_drop": begin
      meet_refresh_drop = new();
      return meet_refresh_drop;
    end
    "meet_w1c_error": begin
      meet_w1c_error = new();
      return meet_w1c_error;
    end
    "meet_cnt_lo": begin
      meet_cnt_lo = new();
      return meet_cnt_lo;
    end
    "meet_answer_cpl": begin
      meet_answer_cpl = new();
      return meet_answer_cpl;
    end
    default: return null;
  endcase
endfunction
