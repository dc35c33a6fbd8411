  // Migration tests: LOADPOLY and REHASH at the top level

  // Hash configurations as the interface specification lists them after reset
  function automatic dem_cmd_t reset_config(int way);
    case (way)
      0: return make_loadpoly(0, 32, 32'h04C1_1DB7, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1'b1);
      1: return make_loadpoly(1, 32, 32'h1EDC_6F41, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1'b1);
      2: return make_loadpoly(2, 32, 32'hA833_982B, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1'b1);
      3: return make_loadpoly(3, 32, 32'h8141_41AB, 32'h0000_0000, 32'h0000_0000, 1'b0);
      default: return make_loadpoly(4, 32, 32'hF4AC_FB13, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1'b1);
    endcase
  endfunction

  // New configurations for a spare
  localparam int SPARE_CONFIGS = 4;

  function automatic dem_cmd_t spare_config(int way, int pick);
    case (pick % SPARE_CONFIGS)
      // CRC-32/BZIP2
      0: return make_loadpoly(way, 32, 32'h04C1_1DB7, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1'b0);
      // CRC-30/CDMA
      1: return make_loadpoly(way, 30, 32'h2030_B9C7, 32'h3FFF_FFFF, 32'h3FFF_FFFF, 1'b0);
      // CRC-32/CD-ROM-EDC
      2: return make_loadpoly(way, 32, 32'h8001_801B, 32'h0000_0000, 32'h0000_0000, 1'b1);
      // Lowest degree allowed, with the CRC-32C polynomial cut to it
      default:
      return make_loadpoly(way, DEM_MIN_DEGREE, 32'h1EDC_6F41, 32'hFFFF_FFFF, 32'h0000_0000, 1'b1);
    endcase
  endfunction

  // CRC of a key under a LOADPOLY descriptor's configuration
  function automatic bit [31:0] config_crc(dem_cmd_t c, dem_key_t key);
    return dem_model::crc_of(int'(c.degree), c.poly, c.init, c.xorout, c.reflect, key);
  endfunction

  function automatic int config_bucket(dem_cmd_t c, dem_key_t key);
    return int'(config_crc(c, key) & ((32'd1 << DEM_BUCKET_BITS) - 32'd1));
  endfunction

  // Steps shared by the migration tests
  class dem_mig_test extends dem_test;
    dem_cmd_gen gen;

    // Lookup results of the last sweep, by key
    dem_res_t swept[dem_key_t];

    function new(string name);
      super.new(name);
    endfunction

    virtual task setup();
      super.setup();
      gen = new(env.rng.split(20), env.pool);
    endtask

    // AXI and completion polling at full speed, for bulk inserts
    function void fast_pace();
      env.axi.set_pace(0, 100);
      env.poller.max_gap = 0;
      env.poller.read_all = 1'b0;
    endfunction

    function void normal_pace();
      env.axi.set_pace(1, 80);
      env.poller.max_gap = 4;
      env.poller.read_all = 1'b1;
    endfunction

    // Random AXI pacing and lookup bursts; without gaps a lookup is offered
    // in every cycle, as the rate checks need
    function void random_traffic(bit gaps);
      env.axi.use_patterns = 1'b1;
      env.lkp_drv.use_bursts = 1'b1;
      env.lkp_drv.burst.gaps = gaps;
    endfunction

    function bit same_place(dem_res_t a, dem_res_t b);
      return a.hit == b.hit && a.action == b.action && a.way == b.way && a.bucket == b.bucket &&
          a.slot == b.slot && a.stash == b.stash && a.stash_index == b.stash_index;
    endfunction

    function int unsigned tag_count(bit [15:0] tag);
      int unsigned count;
      count = 0;
      foreach (env.poller.received[i]) if (env.poller.received[i].tag == tag) count++;
      return count;
    endfunction

    // Inserts the keys with the queues kept busy but never refusing, then
    // waits for every completion
    task automatic insert_keys(dem_key_t keys[$]);
      dem_cmd_t c;
      bit [1:0] resp;
      foreach (keys[i]) begin
        while (env.sw.doorbells - env.poller.count >= QUEUE_ENTRIES - 2) @(posedge env.sys.clk);
        c = make_cmd(DEM_OP_INSERT, keys[i], dem_action_t'(env.rng.next() & 64'hFFFF_FFFF));
        gen.add(keys[i]);
        env.sw.submit(c, resp);
        dem_log::check(resp == AXI_OKAY, $sformatf("%s: INSERT doorbell answered %0d", name, resp));
      end
      env.drain();
    endtask

    // Random keys that differ only in their low 160 bits, so that staging
    // each INSERT writes few registers. Those bits still reach every bucket
    // and digest bit of all five ways.
    task automatic fill(int unsigned count);
      dem_key_t keys[$];
      dem_key_t base;
      dem_key_t low_bits;
      base = env.rng.key();
      low_bits = (DEM_KEY_BITS > 160) ? ((dem_key_t'(1) << 160) - dem_key_t'(1)) : '1;
      repeat (count) keys.push_back(base ^ (env.rng.key() & low_bits));
      insert_keys(keys);
    endtask

    task automatic check_status(string what, int spare, bit [DEM_MIG_BITS-1:0] state, int from,
                                int stash);
      bit [31:0] value;
      env.sw.read_ok(REG_STATUS, value);
      dem_log::check(value[0] && int'(value[6:4]) == spare && value[9:8] == state &&
          (from < 0 || int'(value[14:12]) == from) && int'(value[21:16]) == stash,
          $sformatf("%s: STATUS reads %h %s, expected spare %0d, state %0d, from %0d, %0d stashed",
          name, value, what, spare, state, from, stash));
    endtask

    task automatic wait_running();
      bit [31:0] value;
      do begin
        env.sw.read_ok(REG_STATUS, value);
      end while (value[9:8] != DEM_MIG_RUNNING);
    endtask

    // Rings a REHASH and leaves its completion to the poller
    task automatic start_rehash(int from, int to, output dem_cmd_t c);
      bit [1:0] resp;
      c = make_rehash(from, to);
      c.tag = env.sw.new_tag();
      env.poller.want(c.tag);
      env.sw.submit_as(c, resp);
      dem_log::check(resp == AXI_OKAY, $sformatf("%s: REHASH doorbell answered %0d", name, resp));
    endtask

    task automatic finish_rehash(dem_cmd_t c, bit [DEM_STATUS_BITS-1:0] status,
                                 output dem_cpl_t cpl);
      bit ok;
      env.poller.wait_tag(c.tag, cpl, ok);
      dem_log::check(ok && cpl.status == status, $sformatf(
          "%s: REHASH %0d to %0d answered %s, expected %s", name, c.way, c.to,
          status_name(cpl.status), status_name(status)));
    endtask

    // Offers every key once, one a cycle, and again for those the port did
    // not take, until each has one result. Keys and tags are read back from
    // the port, so a change of focus that the driver sees a cycle late only
    // costs a pass.
    task automatic sweep(dem_key_t keys[$]);
      virtual dem_lkp_if vif;
      dem_key_t offered[bit [15:0]];
      dem_key_t pending[$];
      dem_key_t saved_focus[$];
      dem_res_t res;
      int unsigned saved_focus_percent;
      int unsigned saved_valid_percent;
      bit saved_enabled;
      bit saved_bursts;
      int unsigned passes;
      int unsigned index;

      vif = env.lkp_drv.vif;
      swept.delete();
      if (keys.size() == 0) return;
      saved_focus = env.pool.focus;
      saved_focus_percent = env.pool.focus_percent;
      saved_valid_percent = env.lkp_drv.valid_percent;
      saved_enabled = env.lkp_drv.enabled;
      saved_bursts = env.lkp_drv.use_bursts;
      env.lkp_drv.use_bursts = 1'b0;
      env.pool.focus_percent = 100;
      env.lkp_drv.valid_percent = 100;
      env.lkp_drv.enabled = 1'b1;

      pending = keys;
      passes = 0;
      while (pending.size() > 0 && passes < 8) begin
        passes++;
        @(negedge env.sys.clk);
        env.pool.focus.delete();
        env.pool.focus.push_back(pending[0]);
        index = 0;
        forever begin
          @(posedge env.sys.clk);
          if (vif.res_valid === 1'b1 && offered.exists(16'(vif.res_tag))) begin
            res = '{default: '0};
            res.hit = vif.res_hit;
            res.action = vif.res_action;
            res.way = 3'(vif.res_way);
            res.bucket = 12'(vif.res_bucket);
            res.slot = vif.res_slot;
            res.stash = vif.res_stash;
            res.stash_index = 5'(vif.res_stash_index);
            res.tag = vif.res_tag;
            swept[offered[16'(vif.res_tag)]] = res;
            offered.delete(16'(vif.res_tag));
          end
          @(negedge env.sys.clk);
          if (index >= pending.size() + SPEC_LATENCY + 4) break;
          if (index < pending.size() && vif.valid === 1'b1) offered[16'(vif.tag)] = vif.key;
          index++;
          if (index < pending.size()) env.pool.focus[0] = pending[index];
        end
        offered.delete();
        begin
          dem_key_t missing[$];
          foreach (pending[i]) if (!swept.exists(pending[i])) missing.push_back(pending[i]);
          pending = missing;
        end
      end
      dem_log::check(pending.size() == 0, $sformatf("%s: %0d keys never got a lookup result",
          name, pending.size()));

      env.pool.focus = saved_focus;
      env.pool.focus_percent = saved_focus_percent;
      env.lkp_drv.valid_percent = saved_valid_percent;
      env.lkp_drv.enabled = saved_enabled;
      env.lkp_drv.use_bursts = saved_bursts;
    endtask

    // With the table at rest, every key the model holds gives one hit with
    // its action and place
    task automatic check_table(string what);
      dem_key_t keys[$];
      dem_res_t expected;
      int unsigned wrong;
      int unsigned found;
      env.model.present_keys(keys);
      sweep(keys);
      wrong = 0;
      found = 0;
      foreach (keys[i]) begin
        expected = env.model.lookup(keys[i]);
        if (!swept.exists(keys[i])) continue;
        if (same_place(expected, swept[keys[i]])) begin
          found++;
          continue;
        end
        wrong++;
        if (wrong <= 8) begin
          dem_log::error($sformatf("%s: %s, key %h looked up as\n    %s\n  expected\n    %s", name,
              what, keys[i], dem_scoreboard::res_text(swept[keys[i]]),
              dem_scoreboard::res_text(expected)));
        end
      end
      $display("%s: %s, %0d keys looked up, %0d found once at their place", name, what,
          keys.size(), found);
    endtask

    task automatic check_missing(string what, dem_key_t keys[$]);
      int unsigned hits;
      sweep(keys);
      hits = 0;
      foreach (keys[i]) if (swept.exists(keys[i]) && swept[keys[i]].hit) hits++;
      dem_log::check(hits == 0, $sformatf("%s: %s, %0d of %0d absent keys hit", name, what, hits,
          keys.size()));
    endtask

    // Deletes keys the walk moved into way to, then looks them up: a copy left
    // behind anywhere probed would hit
    task automatic check_single_copy(int to, int unsigned count);
      dem_key_t keys[$];
      dem_key_t moved[$];
      dem_cmd_t c;
      dem_cpl_t cpl;
      env.model.way_keys(to, keys);
      for (int i = 0; i < keys.size() && moved.size() < count; i += 1 + keys.size() / count) begin
        moved.push_back(keys[i]);
      end
      foreach (moved[i]) begin
        c = make_cmd(DEM_OP_DELETE, moved[i]);
        expect_status(c, DEM_ST_OK, cpl);
      end
      check_missing("deleted moved keys", moved);
    endtask

    // Fills the stash with keys equal in bucket and digest in every active
    // way, then puts group keys in way from that are equal in bucket and
    // digest in every candidate way of a walk from from into spare. The
    // spare's new configuration must be loaded and from must be the lowest
    // active way, so that each group key lands in from. The walk then places
    // DEM_WAYS - 1 group keys, one per candidate way, and pauses at the next.
    task automatic craft_overload(int from, int spare, int unsigned group_size,
                                  output dem_key_t group[$], output dem_key_t stashed[$]);
      bit [DEM_WAYS-1:0] active;
      bit [DEM_WAYS-1:0] candidates;
      dem_collider stash_collider;
      dem_collider group_collider;
      dem_key_t base;
      dem_key_t key;
      dem_cmd_t c;
      dem_cpl_t cpl;
      int bucket;
      bit used[int];

      group = {};
      stashed = {};
      active = ~(DEM_WAYS'(1) << spare);
      candidates = (active & ~(DEM_WAYS'(1) << from)) | (DEM_WAYS'(1) << spare);

      // Stash
      stash_collider = new(env.model, active);
      base = env.rng.key();
      key = base;
      while (env.model.stash_count() < DEM_STASH_ENTRIES) begin
        c = make_cmd(DEM_OP_INSERT, key, env.rng.action());
        gen.add(key);
        env.run_cmd(c, cpl);
        if (cpl.status == DEM_ST_STASHED) begin
          stashed.push_back(key);
        end else if (cpl.status != DEM_ST_OK) begin
          dem_log::error($sformatf("%s: stash filler answered %s", name, status_name(cpl.status)));
          break;
        end
        do key = stash_collider.key(base, env.rng); while (env.model.present(key));
      end

      // Group
      group_collider = new(env.model, candidates);
      do begin
        base = env.rng.key();
      end while (env.model.bucket_count(from, env.model.candidate_bucket(from, base)) != 0);
      key = base;
      while (group.size() < group_size) begin
        bucket = env.model.candidate_bucket(from, key);
        if (!env.model.present(key) && env.model.bucket_count(from, bucket) == 0 &&
            !used.exists(bucket)) begin
          c = make_cmd(DEM_OP_INSERT, key, env.rng.action());
          gen.add(key);
          expect_status(c, DEM_ST_OK, cpl);
          dem_log::check(cpl.way == 3'(from), $sformatf("%s: group key placed in way %0d, not %0d",
              name, cpl.way, from));
          group.push_back(key);
          used[bucket] = 1'b1;
        end
        key = group_collider.key(base, env.rng);
      end
    endtask

    // Moves the walk makes before it stops at the first group key that finds
    // no place, counted in the walk order of way from
    function int unsigned moves_to_pause(int from, dem_key_t group[$]);
      dem_key_t order[$];
      int unsigned seen;
      env.model.way_keys(from, order);
      seen = 0;
      foreach (order[i]) begin
        if (order[i] inside {group}) begin
          seen++;
          if (seen == DEM_WAYS) return i;
        end
      end
      dem_log::error($sformatf("%s: fewer than %0d group keys in way %0d", name, DEM_WAYS, from));
      return 0;
    endfunction
  endclass

  // DR3: a walk at high fill under full traffic
  class dem_test_rehash_fill extends dem_mig_test;
    int unsigned default_percent;

    function new(string name, int unsigned percent);
      super.new(name);
      default_percent = percent;
      max_cycles = 12_000_000;
    endfunction

    task run();
      int unsigned percent;
      int unsigned used;
      int unsigned capacity;
      int unsigned from_entries;
      int unsigned moves_before;
      int unsigned config_pick;
      longint unsigned walk_start;
      longint unsigned walk_cycles;
      longint unsigned stalls;
      int window_min;
      dem_cmd_t c;
      dem_cmd_t rehash;
      dem_cpl_t cpl;

      percent = arg("FILL_PERCENT", default_percent);
      capacity = (DEM_WAYS - 1) * DEM_BUCKETS * DEM_SLOTS;

      // Fill with lookups off to save time
      fast_pace();
      fill(capacity * percent / 100);
      env.model.occupancy(used, capacity);
      from_entries = env.model.way_count(0);
      $display("%s: %0d keys, %0d of %0d active slots (%.1f%%), %0d stashed, %0d in way 0", name,
          env.model.entries(), used, capacity, 100.0 * real'(used) / real'(capacity),
          env.model.stash_count(), from_entries);

      config_pick = env.rng.below(SPARE_CONFIGS);
      c = spare_config(DEM_WAYS - 1, int'(config_pick));
      expect_status(c, DEM_ST_OK, cpl);

      // Walk with commands and a lookup offered in every cycle
      normal_pace();
      random_traffic(1'b0);
      gen.insert_weight = 25;
      gen.delete_weight = 25;
      gen.modify_weight = 25;
      gen.search_weight = 25;
      gen.fresh_percent = 50;
      env.pool.absent_percent = 10;
      env.lkp_drv.valid_percent = 100;
      env.lkp_drv.enabled = 1'b1;
      traffic_gap = 160;
      moves_before = env.sb.moves_replayed;
      fork
        traffic(gen, 64'hFFFF_FFFF_FFFF);
      join_none
      start_rehash(0, DEM_WAYS - 1, rehash);
      wait_running();
      walk_start = env.sys.cycle;
      env.lkp_mon.latency_min = 1 << 30;
      env.lkp_mon.latency_max = -1;
      env.lkp_mon.start_measure(64'hFFFF_FFFF_FFFF);
      finish_rehash(rehash, DEM_ST_OK, cpl);
      env.lkp_mon.measuring = 1'b0;
      walk_cycles = env.sys.cycle - walk_start;
      window_min = env.lkp_mon.window_min;
      stalls = env.lkp_mon.measure_stalls;
      stop_traffic();
      env.drain();

      $display("%s: configuration %0d, REHASH %s after %0d moves in %0d cycles, %0d commands",
          name, config_pick, status_name(cpl.status), cpl.moves, walk_cycles, traffic_sent);
      $display("%s: during the walk %0d lookups, %0d slots taken, min %0d per 16 cycles", name,
          env.lkp_mon.measure_accepts, stalls, window_min);
      $display("%s: latency %0d to %0d cycles during the walk", name, env.lkp_mon.latency_min,
          env.lkp_mon.latency_max);
      dem_log::check(cpl.moves >= from_entries / 2 &&
          env.sb.moves_replayed - moves_before == cpl.moves, $sformatf(
          "%s: %0d moves reported, %0d replayed, way 0 held %0d", name, cpl.moves,
          env.sb.moves_replayed - moves_before, from_entries));
      dem_log::check(window_min >= 15, $sformatf("%s: a 16-cycle window took %0d lookups",
          name, window_min));
      dem_log::check(stalls > 0, $sformatf("%s: no slot taken during the walk", name));
      dem_log::check(env.lkp_mon.latency_min == SPEC_LATENCY &&
          env.lkp_mon.latency_max == SPEC_LATENCY, $sformatf("%s: latency not fixed", name));
      check_status("after the walk", 0, DEM_MIG_IDLE, -1, env.model.stash_count());
      env.lkp_drv.enabled = 1'b0;
      check_table("after the walk");
      check_single_copy(DEM_WAYS - 1, 16);
    endtask
  endclass

  // DR2: lookups of the last moved keys in every cycle around the last move
  // and the role change
  class dem_test_rehash_swap extends dem_mig_test;
    function new();
      super.new("rehash_swap_dr2");
      max_cycles = 2_000_000;
    endfunction

    // Keys that land in way from, in its last buckets. Anchors are placed in
    // ways 0 to from - 1 first, each equal in bucket and digest to the ones
    // before it, and every crafted key equals them there too, so the ways
    // below from are never eligible for it.
    task automatic place_last(int from, int unsigned count, output dem_key_t placed[$]);
      int bits[DEM_WAYS];
      bit [31:0] target[DEM_WAYS];
      dem_crc_solver solver;
      dem_key_t key;
      dem_cmd_t c;
      dem_cpl_t cpl;

      placed = {};
      for (int w = 0; w <= from; w++) begin
        bits = '{default: 0};
        for (int v = 0; v < w; v++) bits[v] = DEM_MIN_DEGREE;
        bits[w] = (w == from) ? DEM_BUCKET_BITS : 0;
        solver = new(env.model, bits);
        for (int i = 0; i < ((w == from) ? int'(count) : 1); i++) begin
          if (w == from) target[w] = 32'(DEM_BUCKETS - 1 - i);
          if (!solver.find_key(env.rng.key(), target, key)) begin
            dem_log::error($sformatf("%s: no key for way %0d", name, w));
            return;
          end
          c = make_cmd(DEM_OP_INSERT, key, env.rng.action());
          gen.add(key);
          expect_status(c, DEM_ST_OK, cpl);
          dem_log::check(int'(cpl.way) == w, $sformatf("%s: crafted key placed in way %0d, not %0d",
              name, cpl.way, w));
          if (w < from) target[w] = env.model.crc(w, key);
          else placed.push_back(key);
        end
      end
    endtask

    task run();
      int froms[2];
      int from;
      int spare;
      dem_key_t crafted[$];
      dem_key_t order[$];
      dem_key_t last[$];
      dem_key_t final_key;
      dem_res_t final_place[$];
      dem_cmd_t c;
      dem_cmd_t rehash;
      dem_cpl_t cpl;
      int unsigned misses;
      int unsigned before_hits;
      int unsigned after_hits;
      int unsigned other_hits;
      int unsigned background;

      background = arg("BACKGROUND", DEM_BUCKETS);
      froms = '{1, DEM_WAYS - 2};
      spare = DEM_WAYS - 1;
      env.pool.absent_percent = 10;
      foreach (froms[round]) begin
        from = froms[round];
        if (round > 0) begin
          env.reset(env.rng.range(2, 10));
          env.wait_ready();
        end

        // Crafted keys first, on an empty table, then the background
        fast_pace();
        place_last(from, 4, crafted);
        fill(background);
        c = spare_config(spare, int'(env.rng.below(SPARE_CONFIGS)));
        expect_status(c, DEM_ST_OK, cpl);

        // The walk's last entries, the very last one in the last bucket
        env.model.way_keys(from, order);
        last = order[order.size()-6:order.size()-1];
        final_key = last[$];
        dem_log::check(env.model.lookup(final_key).bucket == 12'(DEM_BUCKETS - 1),
            $sformatf("%s: the last entry of way %0d is not in its last bucket", name, from));
        foreach (last[i]) env.lkp_mon.add_watch(last[i]);

        // Half the lookups ask for the last entry, the rest for the five before it
        env.pool.focus.delete();
        foreach (last[i]) env.pool.focus.push_back(last[i]);
        repeat (last.size() - 2) env.pool.focus.push_back(final_key);
        env.pool.focus_percent = 100;
        env.lkp_drv.valid_percent = 100;
        env.lkp_drv.enabled = 1'b1;
        normal_pace();
        start_rehash(from, spare, rehash);
        finish_rehash(rehash, DEM_ST_OK, cpl);
        env.wait_cycles(200);
        env.lkp_drv.enabled = 1'b0;
        env.pool.focus.delete();
        env.pool.focus_percent = 0;
        env.wait_cycles(SPEC_LATENCY + 4);

        // Each last key hit exactly once in every lookup: in way from, then
        // where the walk put it
        foreach (last[i]) begin
          final_place.push_back(env.model.lookup(last[i]));
          misses = env.lkp_mon.watched(last[i], dem_lkp_monitor::OUTCOME_MISS);
          before_hits = env.lkp_mon.watched(last[i], from);
          after_hits = final_place[i].stash ?
              env.lkp_mon.watched(last[i], dem_lkp_monitor::OUTCOME_STASH) :
              env.lkp_mon.watched(last[i], int'(final_place[i].way));
          other_hits = 0;
          for (int outcome = 0; outcome < dem_lkp_monitor::OUTCOME_MISS; outcome++) other_hits +=
              env.lkp_mon.watched(last[i], outcome);
          other_hits -= before_hits + after_hits;
          $display("%s: from %0d, entry %0d from the end: %0d hits in way %0d, %0d at %s %0d",
              name, from, last.size() - 1 - i, before_hits, from, after_hits,
              final_place[i].stash ? "stash entry" : "way", final_place[i].stash ?
              int'(final_place[i].stash_index) : int'(final_place[i].way));
          $display("%s: from %0d, entry %0d from the end: %0d misses, %0d hits elsewhere", name,
              from, last.size() - 1 - i, misses, other_hits);
          dem_log::check(misses == 0 && other_hits == 0, $sformatf(
              "%s: a last moved key missed %0d times and hit elsewhere %0d times", name, misses,
              other_hits));
          if (i == last.size() - 1) begin
            dem_log::check(before_hits > 0 && after_hits > 0, $sformatf(
                "%s: lookups did not see the last entry on both sides of its move", name));
          end
        end
        final_place.delete();
        dem_log::check(cpl.moves == order.size(), $sformatf("%s: %0d moves for %0d entries", name,
            cpl.moves, order.size()));
        check_status("after the walk", from, DEM_MIG_IDLE, -1, env.model.stash_count());
        check_table("after the walk");
      end
    endtask
  endclass

  // A walk that pauses on an overloaded bucket with the stash full, then resumes
  class dem_test_rehash_stashfull extends dem_mig_test;
    function new();
      super.new("rehash_stashfull");
      max_cycles = 2_000_000;
    endfunction

    task run();
      int unsigned group_size;
      int unsigned expected_moves;
      int unsigned from_entries;
      int unsigned freed;
      int spare;
      dem_key_t group[$];
      dem_key_t stashed[$];
      dem_key_t order[$];
      dem_cmd_t c;
      dem_cmd_t rehash;
      dem_cmd_t retry;
      dem_cmd_t resume;
      dem_cpl_t cpl;
      int ways_used[DEM_WAYS];
      bit [31:0] value;

      spare = DEM_WAYS - 1;
      group_size = DEM_WAYS + 1;
      fast_pace();
      fill(arg("BACKGROUND", 512));
      c = spare_config(spare, int'(env.rng.below(SPARE_CONFIGS)));
      expect_status(c, DEM_ST_OK, cpl);
      craft_overload(0, spare, group_size, group, stashed);
      check_status("with the stash filled", spare, DEM_MIG_IDLE, -1, DEM_STASH_ENTRIES);
      expected_moves = moves_to_pause(0, group);
      from_entries = env.model.way_count(0);

      // Lookups run throughout, half of them on the crafted keys
      foreach (group[i]) env.pool.focus.push_back(group[i]);
      foreach (stashed[i]) env.pool.focus.push_back(stashed[i]);
      env.pool.focus_percent = 50;
      env.pool.absent_percent = 10;
      env.lkp_drv.enabled = 1'b1;
      normal_pace();
      random_traffic(1'b1);

      start_rehash(0, spare, rehash);
      finish_rehash(rehash, DEM_ST_STASHFULL, cpl);
      $display("%s: REHASH %s after %0d moves, expected %0d, with %0d entries in way 0", name,
          status_name(cpl.status), cpl.moves, expected_moves, from_entries);
      dem_log::check(cpl.moves == expected_moves, $sformatf("%s: paused after %0d moves, not %0d",
          name, cpl.moves, expected_moves));
      check_status("while paused", spare, DEM_MIG_PAUSED, 0, DEM_STASH_ENTRIES);
      env.sw.read_ok(REG_SEQ, value);
      dem_log::check(value[15:0] == 16'(env.model.seq()),
          $sformatf("%s: SEQ reads %0d while paused, expected %0d", name, value, env.model.seq()));

      // Paused: nothing lost, one group key in each candidate way, the rest in way 0
      env.wait_cycles(2000);
      env.lkp_drv.enabled = 1'b0;
      check_table("while paused");
      ways_used = '{default: 0};
      foreach (group[i]) begin
        if (swept.exists(group[i]) && swept[group[i]].hit && !swept[group[i]].stash) begin
          ways_used[swept[group[i]].way]++;
        end
      end
      for (int w = 0; w < DEM_WAYS; w++) begin
        dem_log::check(ways_used[w] == ((w == 0) ? int'(group_size) - (DEM_WAYS - 1) : 1),
            $sformatf("%s: %0d group keys in way %0d while paused", name, ways_used[w], w));
      end

      // Resumed with the stash still full, the walk pauses again at once
      env.lkp_drv.enabled = 1'b1;
      start_rehash(0, spare, retry);
      finish_rehash(retry, DEM_ST_STASHFULL, cpl);
      dem_log::check(cpl.moves == expected_moves, $sformatf(
          "%s: paused again after %0d moves, not %0d", name, cpl.moves, expected_moves));
      check_status("after the second pause", spare, DEM_MIG_PAUSED, 0, DEM_STASH_ENTRIES);

      // Free exactly the entries the rest of the group needs, and resume
      freed = group_size - (DEM_WAYS - 1);
      for (int i = 0; i < int'(freed); i++) begin
        c = make_cmd(DEM_OP_DELETE, stashed[i]);
        expect_status(c, DEM_ST_OK, cpl);
        dem_log::check(cpl.stash, $sformatf("%s: deleted stash filler was not in the stash", name));
      end
      check_status("after the deletes", spare, DEM_MIG_PAUSED, 0, DEM_STASH_ENTRIES - freed);
      start_rehash(0, spare, resume);
      finish_rehash(resume, DEM_ST_OK, cpl);
      $display("%s: resumed REHASH %s after %0d moves in all", name, status_name(cpl.status),
          cpl.moves);
      dem_log::check(cpl.moves == from_entries, $sformatf("%s: %0d moves in all for %0d entries",
          name, cpl.moves, from_entries));
      env.wait_cycles(500);
      env.lkp_drv.enabled = 1'b0;
      env.drain();
      dem_log::check(tag_count(rehash.tag) == 1 && tag_count(retry.tag) == 1 &&
          tag_count(resume.tag) == 1, $sformatf(
          "%s: %0d, %0d and %0d completions for the three REHASH commands", name,
          tag_count(rehash.tag), tag_count(retry.tag), tag_count(resume.tag)));
      check_status("after the walk", 0, DEM_MIG_IDLE, -1, DEM_STASH_ENTRIES);
      check_table("after the walk");
    endtask
  endclass

  // Reset during a running and during a paused walk
  class dem_test_rehash_reset extends dem_mig_test;
    function new();
      super.new("rehash_reset");
      max_cycles = 2_000_000;
    endfunction

    int aw_edge;
    int ar_edge;
    int ready_edge;
    int accept_edge;
    int offered_edges;
    bit watching;

    int busy_edges;

    // Nothing is offered or answered while the internal reset holds, from
    // rst_n falling to the second edge after it rises
    task watch_reset();
      virtual dem_lkp_if lkp;
      int released_edges;
      lkp = env.lkp_drv.vif;
      busy_edges = 0;
      released_edges = 0;
      while (released_edges < 2) begin
        @(posedge env.sys.clk);
        if (env.sys.rst_n === 1'b1) released_edges++;
        if (env.axi.vif.awready !== 1'b0 || env.axi.vif.wready !== 1'b0 ||
            env.axi.vif.arready !== 1'b0 || env.axi.vif.bvalid !== 1'b0 ||
            env.axi.vif.rvalid !== 1'b0 || lkp.ready !== 1'b0 || lkp.res_valid !== 1'b0 ||
            env.sys.irq !== 1'b0) begin
          busy_edges++;
        end
      end
    endtask

    // Edges after rst_n rose, counting the first as 1, at which each port
    // first took a transfer or showed ready
    task watch_release();
      virtual dem_lkp_if lkp;
      int edge_count;
      lkp = env.lkp_drv.vif;
      aw_edge = -1;
      ar_edge = -1;
      ready_edge = -1;
      accept_edge = -1;
      offered_edges = 0;
      edge_count = 0;
      watching = 1'b1;
      while (accept_edge < 0 && edge_count < DEM_BUCKETS + 64) begin
        @(posedge env.sys.clk);
        edge_count++;
        if (env.axi.vif.awready === 1'b1 && aw_edge < 0) aw_edge = edge_count;
        if (env.axi.vif.arready === 1'b1 && ar_edge < 0) ar_edge = edge_count;
        if (lkp.ready === 1'b1 && ready_edge < 0) ready_edge = edge_count;
        if (lkp.valid === 1'b1) offered_edges++;
        if (lkp.valid === 1'b1 && lkp.ready === 1'b1) accept_edge = edge_count;
      end
      watching = 1'b0;
    endtask

    // One key in each of ways 0 to 3, all equal in bucket and digest, then
    // keys equal to them in ways 1 to 3 only. Those land in way 0, and a walk
    // from way 0 can move them nowhere but the spare.
    task automatic place_for_spare(int unsigned count);
      int bits[DEM_WAYS];
      bit [31:0] target[DEM_WAYS];
      dem_crc_solver solver;
      dem_key_t key;
      dem_cmd_t c;
      dem_cpl_t cpl;

      bits = '{default: 0};
      for (int w = 0; w < DEM_WAYS - 1; w++) bits[w] = DEM_MIN_DEGREE;
      key = env.rng.key();
      for (int w = 0; w < DEM_WAYS; w++) target[w] = env.model.crc(w, key);
      for (int round = 0; round < 2; round++) begin
        solver = new(env.model, bits);
        for (int i = 0; i < ((round == 0) ? DEM_WAYS - 1 : int'(count)); i++) begin
          if (!solver.find_key(env.rng.key(), target, key)) begin
            dem_log::error($sformatf("%s: no key for the spare", name));
            return;
          end
          c = make_cmd(DEM_OP_INSERT, key, env.rng.action());
          gen.add(key);
          expect_status(c, DEM_ST_OK, cpl);
          dem_log::check(int'(cpl.way) == ((round == 0) ? i : 0), $sformatf(
              "%s: key for the spare placed in way %0d", name, cpl.way));
        end
        bits[0] = 0;
      end
    endtask

    task run();
      dem_key_t old_keys[$];
      dem_key_t group[$];
      dem_key_t stashed[$];
      dem_key_t keys[$];
      dem_cmd_t c;
      dem_cmd_t rehash;
      dem_cmd_t configs[DEM_WAYS];
      dem_cpl_t cpl;
      bit [31:0] status_value;
      bit [31:0] poly_value;
      bit [31:0] value;
      bit [1:0] read_resp;
      bit [1:0] write_resp;
      int from;
      int spare;
      int unsigned wrong;
      bit [31:0] seq_before;

      for (int w = 0; w < DEM_WAYS; w++) configs[w] = reset_config(w);
      env.pool.absent_percent = 10;

      // Round 0 resets a running walk, round 1 a paused one. Round 0 starts
      // from reset roles; round 1 from those the check walk of round 0 left.
      for (int round = 0; round < 2; round++) begin
        spare = env.model.spare_way();
        from = (spare == 0) ? 1 : 0;
        fast_pace();
        fill(arg("KEYS", 600));
        c = spare_config(spare, round);
        expect_status(c, DEM_ST_OK, cpl);
        normal_pace();
        env.lkp_drv.enabled = 1'b1;
        if (round == 0) begin
          start_rehash(from, spare, rehash);
          wait_running();
          env.sw.read_ok(REG_SEQ, value);
          seq_before = value;
          env.wait_cycles(env.rng.range(500, 3000));
          env.sw.read_ok(REG_SEQ, value);
          dem_log::check(value != seq_before, $sformatf("%s: no move within the wait", name));
        end else begin
          craft_overload(from, spare, DEM_WAYS + 1, group, stashed);
          start_rehash(from, spare, rehash);
          finish_rehash(rehash, DEM_ST_STASHFULL, cpl);
          check_status("before the reset", spare, DEM_MIG_PAUSED, from, DEM_STASH_ENTRIES);
        end

        // Commands and lookups of present keys up to the reset
        env.model.present_keys(old_keys);
        env.pool.focus = old_keys;
        env.pool.focus_percent = 100;
        fork
          traffic(gen, 1_000_000);
        join_none
        env.wait_cycles(env.rng.range(20, 400));
        traffic_stop = 1'b1;
        env.reset_assert();
        fork
          watch_reset();
        join_none
        env.poller.enabled = 1'b0;
        env.wait_cycles(env.rng.range(1, 20));
        while (traffic_busy) @(posedge env.sys.clk);
        traffic_stop = 1'b0;
        gen.universe.delete();

        // An AXI read and write and a lookup in the first cycle after rst_n rises
        env.axi.set_pace(0, 100);
        poly_value = 32'(env.rng.next());
        env.reset_release();
        fork
          watch_release();
        join_none
        fork
          env.sw.read(REG_STATUS, status_value, read_resp);
          env.sw.write(REG_DESC_POLY, poly_value, write_resp);
        join
        dem_log::check(aw_edge == 3 && ar_edge == 3, $sformatf(
            "%s: AXI ready first at edge %0d (AW) and %0d (AR) after rst_n rose", name, aw_edge,
            ar_edge));
        dem_log::check(read_resp == AXI_OKAY && status_value == STATUS_RESET_VALUE,
            $sformatf("%s: first STATUS read answered %0d with %h", name, read_resp,
            status_value));
        dem_log::check(write_resp == AXI_OKAY, $sformatf("%s: first write answered %0d", name,
            write_resp));
        while (watching) @(posedge env.sys.clk);
        dem_log::check(busy_edges == 0, $sformatf(
            "%s: a ready, valid or irq was high at %0d edges of the internal reset", name,
            busy_edges));
        $display("%s: round %0d, AXI ready at edge %0d, lkp_ready at edge %0d after rst_n rose",
            name, round, aw_edge, ready_edge);
        $display("%s: round %0d, first lookup taken at edge %0d, offered at each of them", name,
            round, accept_edge);
        dem_log::check(ready_edge == DEM_BUCKETS + 5 && accept_edge == ready_edge &&
            offered_edges == accept_edge, $sformatf(
            "%s: lkp_ready first at edge %0d and a lookup taken at edge %0d, expected %0d",
            name, ready_edge, accept_edge, DEM_BUCKETS + 5));

        // Empty table, reset roles and nothing committed since the reset
        env.wait_ready();
        check_status("after the reset", DEM_WAYS - 1, DEM_MIG_IDLE, 0, 0);
        env.lkp_drv.enabled = 1'b0;
        check_missing("keys present before the reset", old_keys);
        env.wait_cycles(4 * DEM_BUCKETS);
        env.sw.read_ok(REG_SEQ, value);
        dem_log::check(value == 0, $sformatf("%s: SEQ reads %0d after the reset", name, value));
        env.sw.read_ok(REG_LEVELS, value);
        dem_log::check(value == 0, $sformatf("%s: LEVELS reads %h after the reset", name, value));
        env.sw.read_ok(REG_CPL_INFO, value);
        dem_log::check(value == 0, $sformatf("%s: CPL_INFO reads %h after the reset", name,
            value));
        env.sw.read_ok(REG_DESC_POLY, value);
        dem_log::check(value == poly_value, $sformatf(
            "%s: DESC_POLY reads %h after the write in the first cycle, expected %h", name, value,
            poly_value));
        env.poller.enabled = 1'b1;
        env.pool.focus.delete();
        env.pool.focus_percent = 0;

        // Reset configurations in every way: new keys in ways 0 to 3, then a
        // walk from way 0 into way 4 without LOADPOLY
        normal_pace();
        env.lkp_drv.enabled = 1'b1;
        place_for_spare(32);
        fill(arg("KEYS", 600));
        start_rehash(0, DEM_WAYS - 1, rehash);
        finish_rehash(rehash, DEM_ST_OK, cpl);
        env.lkp_drv.enabled = 1'b0;
        check_table("walk after the reset");
        env.model.present_keys(keys);
        wrong = 0;
        foreach (keys[i]) begin
          if (swept[keys[i]].stash) continue;
          if (int'(swept[keys[i]].bucket) != config_bucket(configs[swept[keys[i]].way], keys[i]))
            wrong++;
        end
        dem_log::check(wrong == 0 && env.model.way_count(DEM_WAYS - 1) > 32, $sformatf(
            "%s: %0d keys outside their bucket under the reset configurations, %0d in way %0d",
            name, wrong, env.model.way_count(DEM_WAYS - 1), DEM_WAYS - 1));
        $display("%s: round %0d, %0d keys checked against the reset configurations, %0d in way %0d",
            name, round, keys.size(), env.model.way_count(DEM_WAYS - 1), DEM_WAYS - 1);
      end
    endtask
  endclass

  // DR5: LOADPOLY and REHASH rung back to back
  class dem_test_loadpoly_rehash extends dem_mig_test;
    function new();
      super.new("loadpoly_rehash_dr5");
      max_cycles = 2_000_000;
    endfunction

    task run();
      dem_cmd_t loadpoly;
      dem_cmd_t rehash;
      dem_cmd_t search;
      dem_cmd_t c;
      dem_cpl_t cpl;
      dem_key_t keys[$];
      bit [1:0] resp;
      bit ok;
      int from;
      int spare;
      int unsigned wrong;
      int unsigned ahead;
      longint unsigned gap;

      fast_pace();
      fill(arg("KEYS", DEM_BUCKETS));
      env.pool.absent_percent = 10;
      env.lkp_drv.enabled = 1'b1;
      random_traffic(1'b1);

      // Round 0 rings the two alone; round 1 puts searches ahead of them so
      // both wait in the queue together
      for (int round = 0; round < 2; round++) begin
        spare = env.model.spare_way();
        from = (spare == 0) ? 1 : 0;
        ahead = (round == 0) ? 0 : 3;
        for (int i = 0; i < int'(ahead); i++) begin
          search = make_cmd(DEM_OP_SEARCH, gen.universe[env.rng.below(gen.universe.size())]);
          env.sw.submit(search, resp);
        end
        loadpoly = spare_config(spare, (round == 0) ? 0 : SPARE_CONFIGS - 1);
        loadpoly.tag = env.sw.new_tag();
        env.poller.want(loadpoly.tag);
        env.sw.submit_as(loadpoly, resp);
        gap = env.sys.cycle;
        start_rehash(from, spare, rehash);
        gap = env.sys.cycle - gap;
        dem_log::check(tag_count(loadpoly.tag) == 0, $sformatf(
            "%s: LOADPOLY completed before the REHASH doorbell", name));
        env.poller.wait_tag(loadpoly.tag, cpl, ok);
        dem_log::check(ok && cpl.status == DEM_ST_OK, $sformatf("%s: LOADPOLY answered %s", name,
            status_name(cpl.status)));
        finish_rehash(rehash, DEM_ST_OK, cpl);
        env.drain();
        $display("%s: round %0d, LOADPOLY of way %0d and REHASH %0d to %0d %0d cycles apart", name,
            round, spare, from, spare, gap);
        $display("%s: round %0d, REHASH %s after %0d moves", name, round, status_name(cpl.status),
            cpl.moves);

        // Every key once, and those in the new way at their bucket under the
        // loaded configuration
        env.lkp_drv.enabled = 1'b0;
        check_table($sformatf("round %0d", round));
        env.model.present_keys(keys);
        wrong = 0;
        foreach (keys[i]) begin
          if (swept[keys[i]].stash || int'(swept[keys[i]].way) != spare) continue;
          if (int'(swept[keys[i]].bucket) != config_bucket(loadpoly, keys[i])) wrong++;
        end
        dem_log::check(wrong == 0 && env.model.way_count(spare) > 0, $sformatf(
            "%s: %0d of %0d keys in way %0d off their bucket under the loaded configuration",
            name, wrong, env.model.way_count(spare), spare));
        check_status($sformatf("after round %0d", round), from, DEM_MIG_IDLE, -1,
            env.model.stash_count());

        // Round 1 walks into the way round 0 emptied, which would show any
        // entry left behind there
        check_single_copy(spare, 16);
        env.lkp_drv.enabled = 1'b1;
      end
    endtask
  endclass

  // DR6 and the argument checks of LOADPOLY and REHASH
  class dem_test_rehash_busy extends dem_mig_test;
    function new();
      super.new("rehash_busy_dr6");
      max_cycles = 2_000_000;
    endfunction

    task automatic expect_seq(string what, int unsigned expected);
      bit [31:0] value;
      env.sw.read_ok(REG_SEQ, value);
      dem_log::check(value == 32'(expected & 16'hFFFF), $sformatf(
          "%s: SEQ reads %0d %s, expected %0d", name, value, what, expected));
    endtask

    task automatic expect_refused(int spare, bit [DEM_STATUS_BITS-1:0] busy_status);
      dem_cmd_t c;
      dem_cpl_t cpl;
      int active;
      active = (spare == 0) ? 1 : 0;

      // Descriptor checks
      c = spare_config(spare, 0);
      c.degree = 6'(DEM_MIN_DEGREE - 1);
      expect_status(c, DEM_ST_BADARG, cpl);
      c.degree = 6'(DEM_CRC_BITS + 1);
      expect_status(c, DEM_ST_BADARG, cpl);
      c.degree = 6'd0;
      expect_status(c, DEM_ST_BADARG, cpl);
      for (int way = DEM_WAYS; way < 8; way++) begin
        c = spare_config(way, 0);
        expect_status(c, DEM_ST_BADARG, cpl);
      end
      c = make_rehash(active, active);
      expect_status(c, DEM_ST_BADARG, cpl);
      c = make_rehash(spare, spare);
      expect_status(c, DEM_ST_BADARG, cpl);
      c = make_rehash(DEM_WAYS, spare);
      expect_status(c, DEM_ST_BADARG, cpl);
      c = make_rehash(active, DEM_WAYS);
      expect_status(c, DEM_ST_BADARG, cpl);
      c = make_rehash(7, 7);
      expect_status(c, DEM_ST_BADARG, cpl);

      // Role checks: BADARG with no migration, BUSY during one
      c = make_rehash(spare, active);
      expect_status(c, busy_status, cpl);
      c = make_rehash(active, (active + 1) % DEM_WAYS == spare ? (active + 2) % DEM_WAYS :
                      (active + 1) % DEM_WAYS);
      expect_status(c, busy_status, cpl);
    endtask

    task run();
      dem_cmd_t c;
      dem_cmd_t first;
      dem_cmd_t second;
      dem_cmd_t resume;
      dem_cpl_t cpl;
      dem_key_t group[$];
      dem_key_t stashed[$];
      bit [31:0] value;
      bit [31:0] seq_value;
      int spare;
      int from;

      fast_pace();
      fill(arg("KEYS", DEM_BUCKETS));
      normal_pace();
      random_traffic(1'b1);
      env.pool.absent_percent = 10;
      env.lkp_drv.enabled = 1'b1;
      spare = DEM_WAYS - 1;

      // No migration: refusals take no number, BUSY takes one
      env.sw.read_ok(REG_SEQ, seq_value);
      expect_refused(spare, DEM_ST_BADARG);
      expect_seq("after the refusals", seq_value);
      for (int way = 0; way < DEM_WAYS - 1; way++) begin
        c = spare_config(way, way);
        expect_status(c, DEM_ST_BUSY, cpl);
      end
      expect_seq("after LOADPOLY to every active way", seq_value + DEM_WAYS - 1);
      c = make_loadpoly(spare, DEM_MIN_DEGREE, 32'h1EDC_6F41, 32'h0, 32'h0, 1'b0);
      expect_status(c, DEM_ST_OK, cpl);
      c = spare_config(spare, 0);
      c.degree = 6'(DEM_CRC_BITS);
      expect_status(c, DEM_ST_OK, cpl);

      // A running walk, with the same REHASH rung again straight behind it
      start_rehash(0, spare, first);
      start_rehash(0, spare, second);
      finish_rehash(second, DEM_ST_BUSY, cpl);
      check_status("with the walk running", spare, DEM_MIG_RUNNING, 0, env.model.stash_count());
      c = make_rehash(0, spare);
      expect_status(c, DEM_ST_BUSY, cpl);
      c = make_rehash(1, spare);
      expect_status(c, DEM_ST_BUSY, cpl);
      c = spare_config(spare, 1);
      expect_status(c, DEM_ST_BUSY, cpl);
      c = spare_config(0, 1);
      expect_status(c, DEM_ST_BUSY, cpl);
      expect_refused(spare, DEM_ST_BUSY);
      env.sw.read_ok(REG_STATUS, value);
      dem_log::check(value[9:8] == DEM_MIG_RUNNING, $sformatf(
          "%s: the walk ended before the checks, STATUS %h", name, value));
      finish_rehash(first, DEM_ST_OK, cpl);
      env.wait_cycles(4 * DEM_BUCKETS);
      env.drain();
      dem_log::check(tag_count(first.tag) == 1 && tag_count(second.tag) == 1, $sformatf(
          "%s: %0d completions for the running REHASH and %0d for the second", name,
          tag_count(first.tag), tag_count(second.tag)));
      $display("%s: running walk of %0d moves completed once, second REHASH answered BUSY", name,
          cpl.moves);

      // A paused walk from way 1 into way 0
      spare = 0;
      from = 1;
      c = spare_config(spare, 2);
      expect_status(c, DEM_ST_OK, cpl);
      c = spare_config(from, 2);
      expect_status(c, DEM_ST_BUSY, cpl);
      craft_overload(from, spare, DEM_WAYS + 1, group, stashed);
      start_rehash(from, spare, first);
      finish_rehash(first, DEM_ST_STASHFULL, cpl);
      check_status("with the walk paused", spare, DEM_MIG_PAUSED, from, DEM_STASH_ENTRIES);
      c = make_rehash(2, spare);
      expect_status(c, DEM_ST_BUSY, cpl);
      c = make_rehash(from, 2);
      expect_status(c, DEM_ST_BUSY, cpl);
      c = spare_config(spare, 3);
      expect_status(c, DEM_ST_BUSY, cpl);
      expect_refused(spare, DEM_ST_BUSY);
      check_status("after the refused commands", spare, DEM_MIG_PAUSED, from, DEM_STASH_ENTRIES);

      // Room for the rest of the group, then the same REHASH resumes
      for (int i = 0; i < 2; i++) begin
        c = make_cmd(DEM_OP_DELETE, stashed[i]);
        expect_status(c, DEM_ST_OK, cpl);
      end
      start_rehash(from, spare, resume);
      finish_rehash(resume, DEM_ST_OK, cpl);
      env.wait_cycles(4 * DEM_BUCKETS);
      env.drain();
      dem_log::check(tag_count(first.tag) == 1 && tag_count(resume.tag) == 1, $sformatf(
          "%s: %0d completions for the paused REHASH and %0d for the resume", name,
          tag_count(first.tag), tag_count(resume.tag)));
      check_status("after the resumed walk", from, DEM_MIG_IDLE, -1, env.model.stash_count());
      $display("%s: %0d completions for %0d doorbells, BUSY %0d, BADARG %0d", name,
          env.poller.count, env.sw.doorbells, env.poller.status_count[DEM_ST_BUSY],
          env.poller.status_count[DEM_ST_BADARG]);
      dem_log::check(env.poller.count == env.sw.doorbells, $sformatf(
          "%s: %0d completions for %0d doorbells", name, env.poller.count, env.sw.doorbells));
      env.lkp_drv.enabled = 1'b0;
      check_table("after the resumed walk");
    endtask
  endclass

  // A spare loaded with zlib's crc32 places moved keys at its bucket
  class dem_test_rehash_zlib extends dem_mig_test;
    function new();
      super.new("rehash_zlib");
      max_cycles = 1_000_000;
    endfunction

    function string keys_path();
      string path;
      if ($value$plusargs("ZLIB_KEYS=%s", path)) return path;
      return (DEM_BUILD_ID == 1) ? "dv/tests/cases/zlib_keys_flow.txt" :
          "dv/tests/cases/zlib_keys_host.txt";
    endfunction

    // Lines of KEY CRC KIND
    task automatic read_keys(output dem_key_t keys[$], output bit [31:0] crcs[dem_key_t],
                             output bit twins[dem_key_t]);
      int fd;
      string text;
      string kind;
      dem_key_t key;
      bit [31:0] crc;
      keys = {};
      crcs.delete();
      twins.delete();
      fd = $fopen(keys_path(), "r");
      if (fd == 0) begin
        dem_log::error($sformatf("%s: cannot open %s", name, keys_path()));
        return;
      end
      while ($fgets(text, fd) != 0) begin
        if (text.len() == 0 || text[0] == "#" || text[0] == "\n") continue;
        if ($sscanf(text, "%h %h %s", key, crc, kind) != 3) begin
          dem_log::error($sformatf("%s: cannot read line: %s", name, text));
          continue;
        end
        keys.push_back(key);
        crcs[key] = crc;
        if (kind == "twin") twins[key] = 1'b1;
      end
      $fclose(fd);
    endtask

    // Keys equal to key in bucket and digest in the ways set in bits
    function dem_key_t blocker(dem_crc_solver solver, dem_key_t key);
      bit [31:0] target[DEM_WAYS];
      dem_key_t found;
      for (int w = 0; w < DEM_WAYS; w++) target[w] = env.model.crc(w, key);
      if (!solver.find_key(env.rng.key(), target, found)) begin
        dem_log::error($sformatf("%s: no blocker for key %h", name, key));
      end
      return found;
    endfunction

    task run();
      dem_cmd_t zlib;
      dem_cmd_t rehash;
      dem_cpl_t cpl;
      dem_crc_solver way0_solver;
      dem_crc_solver active_solver;
      dem_key_t keys[$];
      dem_key_t first[$];
      dem_key_t last[$];
      dem_key_t from_keys[$];
      bit [31:0] crcs[dem_key_t];
      bit twins[dem_key_t];
      bit in_from[dem_key_t];
      int bits[DEM_WAYS];
      int unsigned model_wrong;
      int unsigned moved;
      int unsigned wrong;
      int unsigned in_zlib_ways;
      int unsigned shared;
      int from;
      int spare;
      string slot_name;
      bit held[string];
      bit [DEM_DIGEST_BITS-1:0] digest;
      int bucket;

      spare = DEM_WAYS - 1;
      from = 1;
      zlib = make_loadpoly(spare, 32, 32'h04C1_1DB7, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1'b1);
      expect_status(zlib, DEM_ST_OK, cpl);

      // The model's CRC under this configuration against zlib
      read_keys(keys, crcs, twins);
      model_wrong = 0;
      foreach (keys[i]) if (env.model.crc(spare, keys[i]) != crcs[keys[i]]) model_wrong++;
      dem_log::check(keys.size() > 0 && model_wrong == 0, $sformatf(
          "%s: the model differs from zlib crc32 on %0d of %0d keys", name, model_wrong,
          keys.size()));

      // Blockers around each file key but the twins: one equal to it in
      // bucket and digest in way 0, inserted first so that it takes way 0 and
      // the file key way 1, then two equal to it in ways 0 to 3, which take
      // ways 2 and 3. The walk can then move the file key only into the spare.
      // A twin meets its partner's blockers and competes with the partner for
      // one digest in one bucket of the spare.
      bits = '{default: 0};
      bits[0] = DEM_MIN_DEGREE;
      way0_solver = new(env.model, bits);
      for (int w = 1; w < DEM_WAYS - 1; w++) bits[w] = DEM_MIN_DEGREE;
      active_solver = new(env.model, bits);
      foreach (keys[i]) begin
        if (twins.exists(keys[i])) continue;
        first.push_back(blocker(way0_solver, keys[i]));
        last.push_back(blocker(active_solver, keys[i]));
        last.push_back(blocker(active_solver, keys[i]));
      end
      fast_pace();
      insert_keys(first);
      insert_keys(keys);
      insert_keys(last);
      env.model.way_keys(from, from_keys);
      foreach (from_keys[i]) if (crcs.exists(from_keys[i])) in_from[from_keys[i]] = 1'b1;

      normal_pace();
      env.pool.absent_percent = 10;
      env.pool.focus = keys;
      env.pool.focus_percent = 50;
      env.lkp_drv.enabled = 1'b1;
      start_rehash(from, spare, rehash);
      finish_rehash(rehash, DEM_ST_OK, cpl);
      env.lkp_drv.enabled = 1'b0;
      env.pool.focus.delete();
      env.pool.focus_percent = 0;

      // Way 0 and the spare both hash with zlib's crc32: bucket from the
      // file, and no two file keys with one digest in a bucket
      sweep(keys);
      moved = 0;
      wrong = 0;
      in_zlib_ways = 0;
      shared = 0;
      foreach (keys[i]) begin
        if (!swept.exists(keys[i]) || !swept[keys[i]].hit) begin
          wrong++;
          continue;
        end
        if (swept[keys[i]].stash || !(int'(swept[keys[i]].way) inside {0, spare})) continue;
        in_zlib_ways++;
        if (in_from.exists(keys[i]) && int'(swept[keys[i]].way) == spare) moved++;
        dem_model::split(crcs[keys[i]], bucket, digest);
        if (int'(swept[keys[i]].bucket) != bucket) begin
          wrong++;
          if (wrong <= 8) begin
            dem_log::error($sformatf("%s: key %h in way %0d bucket %h, its crc32 is %h", name,
                keys[i], swept[keys[i]].way, swept[keys[i]].bucket, crcs[keys[i]]));
          end
        end
        slot_name = $sformatf("%0d %0d %0d", swept[keys[i]].way, swept[keys[i]].bucket, digest);
        if (held.exists(slot_name)) shared++;
        held[slot_name] = 1'b1;
      end
      $display("%s: %0d file keys, %0d in way %0d before the walk, %0d moved into way %0d",
          name, keys.size(), in_from.num(), from, moved, spare);
      $display("%s: %0d keys in the crc32 ways checked, %0d wrong, %0d digests shared in a bucket",
          name, in_zlib_ways, wrong, shared);
      dem_log::check(wrong == 0 && shared == 0, $sformatf("%s: %0d keys wrong, %0d digests shared",
          name, wrong, shared));
      dem_log::check(moved >= keys.size() / 2, $sformatf(
          "%s: only %0d of %0d file keys moved into way %0d", name, moved, keys.size(), spare));
      check_status("after the walk", from, DEM_MIG_IDLE, -1, env.model.stash_count());
      check_table("after the walk");
    endtask
  endclass

  function automatic dem_test make_mig_test(string name);
    dem_test_rehash_fill fill;
    dem_test_rehash_swap swap;
    dem_test_rehash_stashfull stashfull;
    dem_test_rehash_reset reset;
    dem_test_loadpoly_rehash loadpoly_rehash;
    dem_test_rehash_busy busy;
    dem_test_rehash_zlib zlib;
    case (name)
      "rehash_fill85_dr3": begin
        fill = new(name, 85);
        return fill;
      end
      "rehash_fill90_dr3": begin
        fill = new(name, 90);
        return fill;
      end
      "rehash_swap_dr2": begin
        swap = new();
        return swap;
      end
      "rehash_stashfull": begin
        stashfull = new();
        return stashfull;
      end
      "rehash_reset": begin
        reset = new();
        return reset;
      end
      "loadpoly_rehash_dr5": begin
        loadpoly_rehash = new();
        return loadpoly_rehash;
      end
      "rehash_busy_dr6": begin
        busy = new();
        return busy;
      end
      "rehash_zlib": begin
        zlib = new();
        return zlib;
      end
      default: return null;
    endcase
  endfunction
