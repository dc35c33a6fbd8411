// Learning and register tests of the top-level testbench

  // Learning tests share their helpers. The host build has no learn unit, so
  // there every learning test checks that misses under each profile learn nothing.
  class dem_learn_test extends dem_test;
    dem_action_t actions[DEM_PROFILES];

    function new(string name);
      super.new(name);
    endfunction

    virtual task run_learn();
    endtask

    task run();
      if (DEM_LEARN == 0) no_learning();
      else run_learn();
    endtask

    // Profile p on with a random default action
    task enable_profile(int profile);
      actions[profile] = env.rng.action();
      env.sw.set_profile(profile, 1'b1, actions[profile]);
    endtask

    task automatic read_reg(input bit [11:0] addr, output bit [31:0] value);
      env.sw.read_ok(addr, value);
    endtask

    // Waits until a LEVELS field reads level
    task automatic level_wait(int unsigned lsb, int unsigned width, int unsigned level);
      bit [31:0] value;
      int unsigned waited;
      waited = 0;
      do begin
        read_reg(REG_LEVELS, value);
        if (((value >> lsb) & ((32'd1 << width) - 1)) == level) return;
        env.wait_cycles(8);
        waited += 8;
      end while (waited < 20_000);
      dem_log::error($sformatf("%s: LEVELS reads %h, waiting for %0d at bit %0d", name, value,
          level, lsb));
    endtask

    task automatic drop_counts(output int unsigned cam, output int unsigned evt);
      bit [31:0] value;
      read_reg(REG_CNT_LRN_CAM_DROP, value);
      cam = value;
      read_reg(REG_CNT_LRN_EVT_DROP, value);
      evt = value;
    endtask

    task automatic event_level(output int unsigned level);
      bit [31:0] value;
      read_reg(REG_LEVELS, value);
      level = 32'(value[20:16]);
    endtask

    function dem_key_t fresh_key();
      dem_key_t key;
      do key = env.rng.key(); while (env.model.present(key));
      return key;
    endfunction

    // The last event read for key
    function bit find_event(dem_key_t key, output dem_evt_t evt);
      evt = '{default: '0};
      for (int i = env.evt_poller.received.size() - 1; i >= 0; i--) begin
        if (env.evt_poller.received[i].key == key) begin
          evt = env.evt_poller.received[i];
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    task automatic wait_event_of(input dem_key_t key, input int unsigned count,
                                 input int unsigned limit, output bit ok);
      int unsigned waited;
      waited = 0;
      while (env.evt_poller.events_of(key) < count && waited < limit) begin
        @(posedge env.sys.clk);
        waited++;
      end
      ok = env.evt_poller.events_of(key) >= count;
    endtask

    // Waits until SEQ has not moved for quiet cycles and, where events are
    // popped, the event queue is empty
    task automatic wait_quiet(int unsigned quiet = 400);
      bit [31:0] seq;
      bit [31:0] last;
      bit [31:0] levels;
      longint unsigned since;
      read_reg(REG_SEQ, last);
      since = env.sys.cycle;
      while (env.sys.cycle - since < 64'(quiet)) begin
        env.wait_cycles(50);
        read_reg(REG_SEQ, seq);
        read_reg(REG_LEVELS, levels);
        if (seq != last || levels[3:0] != 0 ||
            (env.evt_poller.enabled && levels[20:16] != 0)) begin
          last  = seq;
          since = env.sys.cycle;
        end
      end
    endtask

    // Learns key under profile from copies back-to-back misses and checks the
    // one event it posts; the key then hits with the profile's action there.
    // Events of the key read before the misses are given by earlier where the
    // misses were scripted ahead of the call.
    task automatic learn_and_check(input dem_key_t key, input int profile,
                                   input int unsigned copies,
                                   input bit [DEM_STATUS_BITS-1:0] status, output dem_evt_t evt,
                                   input int earlier = -1);
      bit ok;
      dem_cmd_t c;
      dem_cpl_t cpl;
      if (earlier < 0) earlier = int'(env.evt_poller.events_of(key));
      env.lkp_drv.add_script(key, 4'(profile), copies);
      env.lkp_drv.wait_script();
      wait_event_of(key, earlier + 1, 20_000, ok);
      env.wait_cycles(300);
      void'(find_event(key, evt));
      dem_log::check(ok && env.evt_poller.events_of(key) == earlier + 1,
          $sformatf("%s: %0d misses of key %h gave %0d events", name, copies, key,
          env.evt_poller.events_of(key) - earlier));
      dem_log::check(evt.status == status && int'(evt.profile) == profile,
          $sformatf("%s: event %s, expected status %s profile %0d", name,
          dem_scoreboard::evt_text(evt), status_name(status), profile));
      if (status == DEM_ST_OK || status == DEM_ST_STASHED) begin
        c = make_cmd(DEM_OP_SEARCH, key);
        expect_status(c, DEM_ST_HIT, cpl);
        dem_log::check(cpl.action == actions[profile] && cpl.way == evt.way &&
            cpl.bucket == evt.bucket && cpl.slot == evt.slot && cpl.stash == evt.stash &&
            cpl.stash_index == evt.stash_index,
            $sformatf("%s: learned key found as %s, event %s, profile action %h", name,
            dem_scoreboard::cpl_text(cpl), dem_scoreboard::evt_text(evt), actions[profile]));
      end
    endtask

    // Host build: misses under every profile leave the table and SEQ alone
    task no_learning();
      dem_key_t keys[$];
      dem_cmd_t c;
      dem_cpl_t cpl;
      bit [31:0] value;
      bit [1:0] resp;
      for (int p = 0; p < DEM_PROFILES; p++) begin
        env.sw.write(REG_LRN_PROFILE + 12'(16 * p), 32'h1, resp);
        dem_log::check(resp == AXI_SLVERR, $sformatf("%s: LRN_PROFILE%0d write answered %0d",
            name, p, resp));
        keys.push_back(fresh_key());
        env.lkp_drv.add_script(keys[p], 4'(p), 4);
      end
      env.lkp_drv.enabled = 1'b1;
      env.lkp_drv.wait_script();
      env.wait_cycles(2000);
      read_reg(REG_SEQ, value);
      dem_log::check(value == 0, $sformatf("%s: SEQ reads %h after misses in the host build", name,
          value));
      read_reg(REG_IRQ_STATUS, value);
      dem_log::check(value == 0, $sformatf("%s: IRQ_STATUS reads %h", name, value));
      foreach (keys[i]) begin
        c = make_cmd(DEM_OP_SEARCH, keys[i]);
        expect_status(c, DEM_ST_MISS, cpl);
      end
      $display("%s: host build, %0d keys missed under all %0d profiles, none learned", name,
          keys.size(), DEM_PROFILES);
    endtask
  endclass

  // Misses of one new key in consecutive cycles learn it once
  class dem_test_learn_b2b extends dem_learn_test;
    function new();
      super.new("learn_b2b");
      max_cycles = 400_000;
    endfunction

    task run_learn();
      dem_key_t key;
      dem_key_t other;
      dem_key_t keys[$];
      dem_evt_t evt;
      bit ok;
      bit [31:0] seq_before;
      bit [31:0] seq_after;
      int unsigned cam;
      int unsigned evt_drop;
      int unsigned copies[$];
      int unsigned learned;

      enable_profile(5);
      enable_profile(9);
      env.evt_poller.enabled = 1'b1;

      // Background traffic under a disabled profile, over present and absent keys
      for (int i = 0; i < 40; i++) begin
        dem_cmd_t c;
        bit [1:0] resp;
        c = make_cmd(DEM_OP_INSERT, env.rng.key(), env.rng.action());
        env.pool.add(c.key);
        env.sw.submit(c, resp);
      end
      env.drain();
      env.pool.absent_percent = 30;
      env.lkp_drv.profiles = '{4'd0};
      env.lkp_drv.valid_percent = 100;
      env.lkp_drv.enabled = 1'b1;
      env.lkp_mon.start_measure(64'hFFFF_FFFF);

      // Runs of 2, 3, 8 and 200 misses, the last one spanning the insert
      copies = '{2, 3, 8, 200};
      foreach (copies[i]) begin
        key = fresh_key();
        env.lkp_mon.add_watch(key);
        read_reg(REG_SEQ, seq_before);
        learn_and_check(key, (i % 2 == 0) ? 5 : 9, copies[i], DEM_ST_OK, evt);
        read_reg(REG_SEQ, seq_after);
        dem_log::check(16'(seq_after - seq_before) == 16'd2,
            $sformatf("learn_b2b: SEQ moved by %0d for one learn insert and one SEARCH",
            16'(seq_after - seq_before)));
      end
      dem_log::check(env.lkp_mon.watched(key, dem_lkp_monitor::OUTCOME_MISS) > 0 &&
          env.lkp_mon.watched(key, evt.stash ? dem_lkp_monitor::OUTCOME_STASH : int'(evt.way)) > 0,
          "learn_b2b: the 200-miss run saw no miss or no hit");

      // One key under two enabled profiles back to back: the first one learns it
      key = fresh_key();
      env.lkp_drv.add_script(key, 4'd9, 1);
      learn_and_check(key, 9, 1, DEM_ST_OK, evt, 0);
      key = fresh_key();
      env.lkp_drv.add_script(key, 4'd5, 1);
      env.lkp_drv.add_script(key, 4'd9, 1);
      env.lkp_drv.add_script(key, 4'd5, 1);
      learn_and_check(key, 5, 0, DEM_ST_OK, evt, 0);

      // The same key with one other lookup between, and two keys interleaved
      key = fresh_key();
      other = fresh_key();
      env.lkp_drv.add_script(key, 4'd5, 1);
      env.lkp_drv.add_script(other, 4'd0, 1);
      learn_and_check(key, 5, 1, DEM_ST_OK, evt, 0);
      key = fresh_key();
      other = fresh_key();
      for (int i = 0; i < 32; i++) begin
        env.lkp_drv.add_script(key, 4'd5, 1);
        env.lkp_drv.add_script(other, 4'd9, 1);
      end
      learn_and_check(key, 5, 0, DEM_ST_OK, evt, 0);
      learn_and_check(other, 9, 0, DEM_ST_OK, evt, 0);

      // Sixteen new keys, each missed twice in a row, fill the pending entries
      // without a drop
      for (int i = 0; i < DEM_LEARN_CAM_ENTRIES; i++) begin
        keys.push_back(fresh_key());
        env.lkp_drv.add_script(keys[i], 4'(i % 2 == 0 ? 5 : 9), 2);
      end
      env.lkp_drv.wait_script();
      foreach (keys[i]) begin
        wait_event_of(keys[i], 1, 20_000, ok);
      end
      wait_quiet();
      learned = 0;
      foreach (keys[i]) if (env.evt_poller.events_of(keys[i]) == 1) learned++;
      drop_counts(cam, evt_drop);
      dem_log::check(learned == DEM_LEARN_CAM_ENTRIES && cam == 0 && evt_drop == 0,
          $sformatf("learn_b2b: %0d of %0d doubled keys learned once, drops %0d and %0d",
          learned, DEM_LEARN_CAM_ENTRIES, cam, evt_drop));
      env.settle(1'b0);
      foreach (keys[i]) begin
        dem_log::check(env.model.present(keys[i]), $sformatf("learn_b2b: key %0d not in the model",
            i));
      end

      $display("learn_b2b: %0d events (%0d OK), %0d lookups, min %0d per 16 cycles, drops %0d/%0d",
          env.evt_poller.count, env.evt_poller.status_count[DEM_ST_OK], env.lkp_mon.results,
          env.lkp_mon.window_min, cam, evt_drop);
      dem_log::check(env.evt_poller.count == env.evt_poller.status_count[DEM_ST_OK],
          "learn_b2b: an event that is not OK");
      dem_log::check(env.lkp_mon.window_min >= 15, "learn_b2b: fewer than 15 lookups in 16 cycles");
    endtask
  endclass

  // DR1: learn inserts that end FULL and EXISTS, the same keys learned again, and
  // a pending-key CAM that fills and drains
  class dem_test_learn_dr1 extends dem_learn_test;
    function new();
      super.new("learn_dr1");
      max_cycles = 800_000;
    endfunction

    task run_learn();
      enable_profile(2);
      enable_profile(12);
      env.evt_poller.enabled = 1'b1;
      env.lkp_drv.profiles = '{4'd0};
      env.lkp_drv.valid_percent = 50;
      env.pool.absent_percent = 30;
      env.lkp_drv.enabled = 1'b1;
      full_case();
      exists_case();
      cam_case();
      $display("learn_dr1: %0d events: OK %0d, EXISTS %0d, STASHED %0d, FULL %0d",
          env.evt_poller.count, env.evt_poller.status_count[DEM_ST_OK],
          env.evt_poller.status_count[DEM_ST_EXISTS], env.evt_poller.status_count[DEM_ST_STASHED],
          env.evt_poller.status_count[DEM_ST_FULL]);
    endtask

    // Keys equal in bucket and digest in every active way: four take the
    // candidate buckets, 32 the stash, and every further one ends FULL
    task full_case();
      dem_collider collider;
      dem_key_t base;
      dem_key_t key;
      dem_key_t held[$];
      dem_key_t refused[$];
      dem_cmd_t c;
      dem_cpl_t cpl;
      dem_evt_t evt;
      int unsigned full_count;

      collider = new(env.model, (1 << (DEM_WAYS - 1)) - 1);
      base = fresh_key();
      held.push_back(base);
      while (held.size() < DEM_WAYS - 1 + DEM_STASH_ENTRIES + 20) begin
        key = collider.key(base, env.rng);
        if (!(key inside {held})) held.push_back(key);
      end
      while (held.size() > DEM_WAYS - 1 + DEM_STASH_ENTRIES) refused.push_back(held.pop_back());
      foreach (held[i]) begin
        c = make_cmd(DEM_OP_INSERT, held[i], env.rng.action());
        expect_status(c, (i < DEM_WAYS - 1) ? DEM_ST_OK : DEM_ST_STASHED, cpl);
        env.pool.add(held[i]);
      end

      // More FULL learns than there are pending entries, one after another
      full_count = 0;
      foreach (refused[i]) begin
        learn_and_check(refused[i], (i % 2 == 0) ? 2 : 12, 2, DEM_ST_FULL, evt);
        if (evt.status == DEM_ST_FULL) full_count++;
        dem_log::check(!evt.stash && evt.way == 0 && evt.bucket == 0 && evt.slot == 0,
            $sformatf("learn_dr1: FULL event with a location: %s", dem_scoreboard::evt_text(evt)));
      end

      // Space in the stash, then in a way: the same keys are learned there
      c = make_cmd(DEM_OP_DELETE, held[DEM_WAYS - 1 + 7]);
      expect_status(c, DEM_ST_OK, cpl);
      learn_and_check(refused[0], 2, 2, DEM_ST_STASHED, evt);
      dem_log::check(evt.stash && evt.stash_index == 5'd7,
          $sformatf("learn_dr1: relearned key went to %s, freed stash entry 7",
          dem_scoreboard::evt_text(evt)));
      c = make_cmd(DEM_OP_DELETE, held[2]);
      expect_status(c, DEM_ST_OK, cpl);
      learn_and_check(refused[1], 12, 2, DEM_ST_OK, evt);
      dem_log::check(!evt.stash && evt.way == 3'd2,
          $sformatf("learn_dr1: relearned key went to %s, freed way 2",
          dem_scoreboard::evt_text(evt)));

      // The rest still find no place
      for (int i = 2; i < 6; i++) learn_and_check(refused[i], 2, 1, DEM_ST_FULL, evt);
      $display("learn_dr1: %0d FULL learns in a row, then learned into stash entry 7 and way 2",
          full_count);

      // Empty the table again
      foreach (held[i]) begin
        if (i == 2 || i == DEM_WAYS - 1 + 7) continue;
        c = make_cmd(DEM_OP_DELETE, held[i]);
        expect_status(c, DEM_ST_OK, cpl);
      end
      for (int i = 0; i < 2; i++) begin
        c = make_cmd(DEM_OP_DELETE, refused[i]);
        expect_status(c, DEM_ST_OK, cpl);
      end
    endtask

    // A software INSERT of a key races its misses. Lookups start a number of
    // cycles before or after the doorbell; either order is legal, and the
    // scoreboard checks both completion and event against the sequence.
    task exists_case();
      dem_key_t key;
      dem_key_t raced[$];
      dem_cmd_t c;
      dem_cpl_t cpl;
      dem_evt_t evt;
      bit [1:0] resp;
      bit ok;
      int offset;
      int unsigned learn_first;
      int unsigned command_first;
      int unsigned hit_only;

      learn_first = 0;
      command_first = 0;
      hit_only = 0;
      for (int i = 0; i < 24; i++) begin
        key = fresh_key();
        c = make_cmd(DEM_OP_INSERT, key, env.rng.action());
        c.tag = env.sw.new_tag();
        env.poller.want(c.tag);
        env.sw.stage(c, ok);
        offset = int'(env.rng.range(0, 48)) - 16;
        if (offset < 0) begin
          env.lkp_drv.add_script(key, 4'd12, 40);
          env.wait_cycles(-offset);
          env.sw.submit_as(c, resp);
        end else begin
          fork
            env.sw.submit_as(c, resp);
            begin
              env.wait_cycles(offset);
              env.lkp_drv.add_script(key, 4'd12, 40);
            end
          join
        end
        env.poller.wait_tag(c.tag, cpl, ok);
        env.lkp_drv.wait_script();
        env.wait_cycles(400);
        if (env.evt_poller.events_of(key) == 0) begin
          hit_only++;
        end else begin
          void'(find_event(key, evt));
          if (evt.status == DEM_ST_EXISTS) begin
            command_first++;
            raced.push_back(key);
            dem_log::check(cpl.status == DEM_ST_OK && evt.way == cpl.way &&
                evt.bucket == cpl.bucket && evt.slot == cpl.slot,
                $sformatf("learn_dr1: EXISTS event %s after %s", dem_scoreboard::evt_text(evt),
                dem_scoreboard::cpl_text(cpl)));
          end else begin
            learn_first++;
            dem_log::check(cpl.status == DEM_ST_EXISTS,
                $sformatf("learn_dr1: INSERT answered %s after the key was learned",
                status_name(cpl.status)));
          end
        end
        dem_log::check(env.evt_poller.events_of(key) <= 1,
            $sformatf("learn_dr1: raced key learned %0d times", env.evt_poller.events_of(key)));
      end
      $display("learn_dr1: raced INSERTs: learn first %0d, INSERT first %0d, no miss learned %0d",
          learn_first, command_first, hit_only);
      dem_log::check(command_first > 0, "learn_dr1: no learn insert ended EXISTS");

      // Deleted, the keys whose learn ended EXISTS are learned again
      foreach (raced[i]) begin
        c = make_cmd(DEM_OP_DELETE, raced[i]);
        expect_status(c, DEM_ST_OK, cpl);
        learn_and_check(raced[i], 2, 3, DEM_ST_OK, evt);
      end
      $display("learn_dr1: %0d keys learned again after EXISTS and DELETE", raced.size());
    endtask

    // Bursts of new keys, one per cycle, fill the pending entries. Each miss is
    // learned once or counted as a drop.
    task cam_case();
      dem_key_t burst[$];
      dem_key_t dropped[$];
      dem_evt_t evt;
      int unsigned cam_before;
      int unsigned evt_before;
      int unsigned cam;
      int unsigned evt_drop;
      int unsigned learned;
      int unsigned sizes[2];

      sizes = '{40, 20};
      for (int round = 0; round < 2; round++) begin
        wait_quiet();
        drop_counts(cam_before, evt_before);
        burst.delete();
        for (int i = 0; i < int'(sizes[round]); i++) begin
          burst.push_back(fresh_key());
          env.lkp_drv.add_script(burst[i], 4'(i % 2 == 0 ? 2 : 12), 1);
        end
        env.lkp_drv.wait_script();
        env.wait_cycles(200);
        wait_quiet();
        drop_counts(cam, evt_drop);
        learned = 0;
        foreach (burst[i]) begin
          if (env.evt_poller.events_of(burst[i]) == 1) learned++;
          else if (round == 0) dropped.push_back(burst[i]);
          dem_log::check(env.evt_poller.events_of(burst[i]) <= 1,
              "learn_dr1: burst key learned twice");
        end
        $display("learn_dr1: burst of %0d new keys: %0d learned, %0d CAM drops, %0d event drops",
            sizes[round], learned, cam - cam_before, evt_drop - evt_before);
        dem_log::check(learned + (cam - cam_before) + (evt_drop - evt_before) == sizes[round],
            "learn_dr1: burst misses neither learned nor counted once");
        dem_log::check(learned >= DEM_LEARN_CAM_ENTRIES && cam > cam_before,
            "learn_dr1: the burst did not fill the pending entries");
      end

      // Dropped keys learn once the entries have drained
      for (int i = 0; i < 8 && i < dropped.size(); i++) begin
        learn_and_check(dropped[i], 12, 1, DEM_ST_OK, evt);
      end
    endtask
  endclass

  // A full event queue and a full CAM: drops counted by the rule, lookups never
  // held up, learning resumed once software pops events again
  class dem_test_learn_full extends dem_learn_test;
    function new();
      super.new("learn_full");
      max_cycles = 600_000;
    endfunction

    task run_learn();
      dem_key_t queued[$];
      dem_key_t pending[$];
      dem_key_t dropped[$];
      dem_key_t burst[$];
      dem_evt_t evt;
      bit [31:0] value;
      int unsigned level;
      int unsigned cam;
      int unsigned evt_drop;
      int unsigned cam_before;
      int unsigned evt_before;
      int unsigned waited;
      int unsigned learned;
      longint unsigned stalls_before;
      bit ok;

      enable_profile(3);
      env.lkp_drv.profiles = '{4'd1};
      env.lkp_drv.valid_percent = 100;
      env.pool.absent_percent = 40;
      env.lkp_drv.enabled = 1'b1;
      env.lkp_mon.start_measure(64'hFFFF_FFFF);

      // Software stops popping: 16 learns fill the event queue
      env.evt_poller.pause();
      for (int i = 0; i < DEM_EVTQ_DEPTH; i++) begin
        queued.push_back(fresh_key());
        env.lkp_drv.add_script(queued[i], 4'd3, 2);
        waited = 0;
        do begin
          env.wait_cycles(20);
          waited += 20;
          event_level(level);
        end while (level < i + 1 && waited < 4000);
      end
      event_level(level);
      read_reg(REG_IRQ_STATUS, value);
      dem_log::check(level == DEM_EVTQ_DEPTH && value[1],
          $sformatf("learn_full: event queue holds %0d, IRQ_STATUS %h", level, value));

      // Sixteen more keys wait in the CAM without a drop
      for (int i = 0; i < DEM_LEARN_CAM_ENTRIES; i++) begin
        pending.push_back(fresh_key());
        env.lkp_drv.add_script(pending[i], 4'd3, 1);
        env.lkp_drv.wait_script();
        env.wait_cycles(3);
      end
      env.wait_cycles(500);
      event_level(level);
      drop_counts(cam, evt_drop);
      dem_log::check(level == DEM_EVTQ_DEPTH && cam == 0 && evt_drop == 0,
          $sformatf("learn_full: with the CAM filled, %0d events and drops %0d/%0d", level, cam,
          evt_drop));

      // Misses of pending keys are not counted; new keys are, as event drops
      foreach (pending[i]) env.lkp_drv.add_script(pending[i], 4'd3, 1);
      env.lkp_drv.wait_script();
      env.wait_cycles(50);
      for (int i = 0; i < 10; i++) begin
        dropped.push_back(fresh_key());
        env.lkp_drv.add_script(dropped[i], 4'd3, 1);
        env.lkp_drv.wait_script();
        env.wait_cycles(3);
      end
      for (int i = 0; i < 5; i++) env.lkp_drv.add_script(dropped[i], 4'd3, 1);
      env.lkp_drv.wait_script();

      // No work can run, so lookups are taken every cycle
      stalls_before = env.lkp_mon.measure_stalls;
      env.wait_cycles(2000);
      dem_log::check(env.lkp_mon.measure_stalls == stalls_before,
          $sformatf("learn_full: lkp_ready low in %0d cycles with learning stopped",
          env.lkp_mon.measure_stalls - stalls_before));
      drop_counts(cam, evt_drop);
      $display("learn_full: queue full and CAM full: %0d event drops, %0d CAM drops, %0d stalls in 2000 cycles",
          evt_drop, cam, env.lkp_mon.measure_stalls - stalls_before);
      dem_log::check(evt_drop == 15 && cam == 0,
          $sformatf("learn_full: 15 misses dropped with both full counted %0d/%0d (event/CAM)",
          evt_drop, cam));

      // Popping again lets the pending keys through
      env.evt_poller.enabled = 1'b1;
      foreach (pending[i]) wait_event_of(pending[i], 1, 40_000, ok);
      wait_quiet();
      learned = 0;
      foreach (queued[i]) if (env.evt_poller.events_of(queued[i]) == 1) learned++;
      foreach (pending[i]) if (env.evt_poller.events_of(pending[i]) == 1) learned++;
      foreach (dropped[i]) begin
        dem_log::check(env.evt_poller.events_of(dropped[i]) == 0,
            "learn_full: a dropped key was learned");
      end
      dem_log::check(learned == DEM_EVTQ_DEPTH + DEM_LEARN_CAM_ENTRIES,
          $sformatf("learn_full: %0d of %0d queued and pending keys learned once", learned,
          DEM_EVTQ_DEPTH + DEM_LEARN_CAM_ENTRIES));

      // Learning resumes
      foreach (dropped[i]) learn_and_check(dropped[i], 3, 1, DEM_ST_OK, evt);

      // A burst fills the CAM while the queue keeps draining: CAM drops only
      wait_quiet();
      drop_counts(cam_before, evt_before);
      for (int i = 0; i < 24; i++) begin
        burst.push_back(fresh_key());
        env.lkp_drv.add_script(burst[i], 4'd3, 1);
      end
      env.lkp_drv.wait_script();
      env.wait_cycles(200);
      wait_quiet();
      drop_counts(cam, evt_drop);
      learned = 0;
      foreach (burst[i]) if (env.evt_poller.events_of(burst[i]) == 1) learned++;
      $display("learn_full: burst of 24 with popping: %0d learned, %0d CAM drops, %0d event drops",
          learned, cam - cam_before, evt_drop - evt_before);
      dem_log::check(evt_drop == evt_before && learned + cam - cam_before == 24 && cam > cam_before,
          "learn_full: burst drops not counted as CAM drops");
      $display("learn_full: %0d events, %0d lookups, min %0d per 16 cycles", env.evt_poller.count,
          env.lkp_mon.results, env.lkp_mon.window_min);
      dem_log::check(env.lkp_mon.window_min >= 15,
          "learn_full: fewer than 15 lookups in 16 cycles");
    endtask
  endclass

  // DR7: learning under several profiles before, across and after a series of
  // walks, with random commands and lookups; the scoreboard places every
  // report by its number and checks every location. Before each walk starts,
  // commands pause, a few new keys miss, and the REHASH is rung a swept number
  // of cycles after them, so learn inserts land in the cycles around the walk
  // start and are numbered on both sides of it.
  //
  // Which operation the update engine takes next is not visible at the ports,
  // so one walk start may meet no learn insert on one side. We walk again,
  // with the next delay of the sweep, until a learn insert has been numbered
  // on each side of a walk start, and fail once MAX_WALKS walks have not
  // shown both.
  class dem_test_learn_mig extends dem_learn_test;
    bit feeding;

    function new();
      super.new("learn_mig");
      max_cycles = 4_000_000;
    endfunction

    // New absent keys keep the misses coming, and learned keys join the commands
    task feed(dem_cmd_gen gen, int unsigned period);
      int unsigned taken;
      taken = 0;
      while (feeding) begin
        env.wait_cycles(period);
        env.pool.absent.push_back(env.rng.key());
        if (env.pool.absent.size() > 96) void'(env.pool.absent.pop_front());
        while (taken < env.evt_poller.received.size()) begin
          if (env.rng.percent(50)) gen.add(env.evt_poller.received[taken].key);
          taken++;
        end
      end
    endtask

    task run_learn();
      dem_cmd_gen gen;
      dem_cmd_t c;
      dem_cmd_t rehash;
      dem_cpl_t cpl;
      bit [1:0] resp;
      bit [31:0] value;
      bit ok;
      int unsigned fill;
      int unsigned walks;
      int unsigned max_walks;
      int unsigned walk;
      int unsigned step;
      int unsigned span;
      int unsigned delay;
      int unsigned misses;
      int unsigned moves_before;
      longint unsigned events_before;
      longint unsigned walk_events;
      int spare;
      int from;
      bit [3:0] profiles[$];

      fill = arg("FILL", 1500);
      walks = arg("WALKS", 3);
      max_walks = arg("MAX_WALKS", 12);
      step = arg("STEP", 1);
      span = arg("SPAN", 16);
      misses = arg("MISSES", 4);
      gen = new(env.rng.split(21), env.pool);
      gen.fresh_percent = 30;
      env.axi.set_pace(1, 80);
      env.pool.absent_percent = 30;
      profiles = '{4'd0, 4'd2, 4'd7, 4'd11, 4'd14};
      env.lkp_drv.profiles = profiles;
      env.lkp_drv.enabled = 1'b1;
      env.evt_poller.enabled = 1'b1;

      for (int i = 0; i < int'(fill); i++) begin
        c = make_cmd(DEM_OP_INSERT, env.rng.key(), env.rng.action());
        gen.add(c.key);
        env.sw.submit(c, resp);
      end
      env.drain();

      // Learning runs from here on, before and through every walk
      enable_profile(2);
      enable_profile(7);
      enable_profile(11);
      feeding = 1'b1;
      fork
        feed(gen, arg("FEED", 200));
      join_none
      c = make_loadpoly(DEM_WAYS - 1, 32, 32'h741B_8CD7, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1'b1);
      expect_status(c, DEM_ST_OK, cpl);
      env.wait_cycles(2000);

      traffic_gap = 120;
      walk_events = 0;
      spare = DEM_WAYS - 1;
      walk = 0;
      while (walk < walks || (walk < max_walks && !both_sides_seen())) begin
        from = (spare + 1) % DEM_WAYS;
        delay = (walk * step) % span;

        // Commands pause and background lookups move to a profile that does
        // not learn, so the REHASH meets only the scripted learn inserts. The
        // pollers stay off the bus until the doorbell has been taken, which
        // keeps the swept delay exact.
        stop_traffic();
        env.drain();
        env.lkp_drv.profiles = '{4'd0};
        wait_quiet(200);
        rehash = make_rehash(from, spare);
        rehash.tag = env.sw.new_tag();
        env.poller.want(rehash.tag);
        env.sw.stage(rehash, ok);
        env.poller.pause();
        env.evt_poller.pause();
        env.axi.set_pace(0, 100);
        for (int i = 0; i < int'(misses); i++) begin
          env.lkp_drv.add_script(fresh_key(), 4'(i % 2 == 1 ? 7 : 2));
        end
        env.lkp_drv.wait_script();
        env.wait_cycles(delay);
        env.sw.submit_as(rehash, resp);
        dem_log::check(resp == AXI_OKAY, "learn_mig: REHASH doorbell refused");
        env.poller.enabled = 1'b1;
        env.evt_poller.enabled = 1'b1;
        env.lkp_drv.profiles = profiles;
        env.axi.set_pace(1, 80);
        moves_before = env.sb.moves_replayed;
        events_before = env.evt_poller.count;

        // Commands and learning across the walk
        fork
          traffic(gen, 64'hFFFF_FFFF_FFFF);
        join_none
        env.poller.wait_tag(rehash.tag, cpl, ok);
        dem_log::check(ok && cpl.status == DEM_ST_OK, $sformatf(
            "learn_mig: REHASH %0d to %0d did not finish with OK", from, spare));
        env.drain();
        env.settle(1'b0);
        $display("learn_mig: REHASH %0d to %0d rung %0d cycles after the misses: %s with %0d moves (%0d replayed), %0d events in the walk",
            from, spare, delay, status_name(cpl.status), cpl.moves,
            env.sb.moves_replayed - moves_before, env.evt_poller.count - events_before);
        $display("learn_mig: after walk %0d, learn inserts numbered just before a walk start %0d, just after %0d",
            walk + 1, env.sb.learns_before_walk_start, env.sb.learns_after_walk_start);
        dem_log::check(cpl.moves > 0 && env.sb.moves_replayed - moves_before == cpl.moves,
            "learn_mig: moves replayed differ from the REHASH count");
        walk_events += env.evt_poller.count - events_before;
        read_reg(REG_STATUS, value);
        dem_log::check(int'(value[6:4]) == from && value[9:8] == DEM_MIG_IDLE,
            $sformatf("learn_mig: STATUS reads %h after the walk", value));
        spare = from;
        walk++;
      end

      // Learning and commands under the last roles
      env.wait_cycles(3000);
      feeding = 1'b0;
      stop_traffic();
      env.drain();
      env.settle(1'b0);
      $display("learn_mig: %0d walks, %0d commands, %0d events (%0d during walks)", walk,
          env.sw.doorbells, env.evt_poller.count, walk_events);
      $display("learn_mig: events OK %0d, EXISTS %0d, STASHED %0d, FULL %0d; %0d lookups",
          env.evt_poller.status_count[DEM_ST_OK], env.evt_poller.status_count[DEM_ST_EXISTS],
          env.evt_poller.status_count[DEM_ST_STASHED], env.evt_poller.status_count[DEM_ST_FULL],
          env.lkp_mon.results);
      $display("learn_mig: %0d walk starts, learn inserts numbered just before %0d and just after %0d",
          env.sb.walk_starts, env.sb.learns_before_walk_start, env.sb.learns_after_walk_start);
      dem_log::check(walk_events >= 20 * walk, "learn_mig: fewer than 20 learns per walk");
      dem_log::check(env.sb.walk_starts == walk, "learn_mig: walk starts differ from the REHASH count");
      dem_log::check(both_sides_seen(), $sformatf(
          "learn_mig: in %0d walks no learn insert was numbered next to a walk start on one side",
          walk));
    endtask

    function bit both_sides_seen();
      return env.sb.learns_before_walk_start > 0 && env.sb.learns_after_walk_start > 0;
    endfunction
  endclass

  // Every register: reset value, access type, strobes, unmapped offsets, the
  // interrupt and the same-cycle cases of the AXI slave
  class dem_test_regs extends dem_learn_test;
    bit [11:0] mapped[$];
    int unsigned unmapped_count;
    int unsigned learn_window_count;
    int unsigned aligned_pairs;

    function new();
      super.new("regs");
      max_cycles = 400_000;
    endfunction

    function bit [31:0] reset_value(bit [11:0] word);
      case (word)
        REG_ID: return TB_ID_VALUE;
        REG_BUILD: return BUILD_VALUE;
        REG_GEOMETRY: return GEOMETRY_VALUE;
        REG_STATUS: return STATUS_RESET_VALUE | STATUS_TABLE_READY;
        default: return 0;
      endcase
    endfunction

    task automatic expect_reg(bit [11:0] addr, bit [31:0] mask, bit [31:0] expected, string what);
      bit [31:0] value;
      read_reg(addr, value);
      dem_log::check((value & mask) == expected, $sformatf("regs: %s: %h reads %h, expected %h",
          what, addr, value & mask, expected));
    endtask

    // irq is sampled at each edge; the cycle of the first edge at which it reads
    // level is recorded
    task automatic irq_edge(input bit level, input int unsigned limit, output longint first);
      first = -1;
      repeat (limit) begin
        @(posedge env.sys.clk);
        if (env.sys.irq === level) begin
          first = longint'(env.sys.cycle);
          return;
        end
      end
    endtask

    // A write that should move irq to level. A write performed in the cycle
    // after the edge that accepted it sets the bits for the cycle after that,
    // and irq follows one cycle later still, so an edge sampling it sees the
    // change at the accept edge plus three.
    task automatic irq_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, bit level,
                             string what);
      longint first;
      longint unsigned accepted;
      bit [1:0] resp;
      bit lost;
      dem_log::check(env.sys.irq === !level, $sformatf("regs: irq is %b earlier %s", env.sys.irq,
          what));
      fork
        irq_edge(level, 64, first);
        env.axi.write(addr, data, strb, resp, accepted, lost);
      join
      dem_log::check(resp == AXI_OKAY && first == longint'(accepted) + 3,
          $sformatf("regs: %s: irq reached %b at edge %0d, write accepted at edge %0d", what, level,
          first, accepted));
    endtask

    task automatic irq_stays(bit level, string what);
      longint first;
      irq_edge(!level, 32, first);
      dem_log::check(first < 0, $sformatf("regs: irq left %b %s", level, what));
    endtask

    task run();
      env.axi.set_pace(2, 70);
      aligned_pairs = 0;
      access_map();
      read_write();
      counters();
      queue_heads();
      interrupts();
      same_cycle();
      if (DEM_LEARN == 0) host_build();
      $display("regs: %0d mapped words, %0d unmapped (%0d in the learn window)", mapped.size(),
          unmapped_count, learn_window_count);
      $display("regs: %0d of %0d same-cycle write and read pairs accepted at one edge",
          aligned_pairs, DEM_LEARN != 0 ? 6 : 5);
    endtask

    // Every word: reset value and answer, then writes to every unmapped word
    task access_map();
      bit [31:0] value;
      bit [1:0] resp;
      bit [11:0] addr;
      bit [11:0] unmapped[$];
      unmapped_count = 0;
      learn_window_count = 0;
      for (int word = 0; word < 1024; word++) begin
        addr = 12'(4 * word);
        env.sw.read(addr, value, resp);
        if (reg_kind(addr) == REG_UNMAPPED) begin
          unmapped.push_back(addr);
          if (addr >= 12'h300 && addr < 12'h500) learn_window_count++;
          dem_log::check(resp == AXI_SLVERR && value == 0,
              $sformatf("regs: unmapped read of %h answered %0d with %h", addr, resp, value));
        end else begin
          mapped.push_back(addr);
          dem_log::check(resp == AXI_OKAY && value == reset_value(addr),
              $sformatf("regs: %h answered %0d with %h after reset, expected %h", addr, resp, value,
              reset_value(addr)));
        end
      end
      unmapped_count = unmapped.size();
      if (DEM_LEARN == 0) begin
        dem_log::check(learn_window_count == 128, $sformatf(
            "regs: %0d words of the learn window unmapped in the host build", learn_window_count));
      end
      foreach (unmapped[i]) begin
        env.sw.write_strobed(unmapped[i], 32'(env.rng.next()), 4'(env.rng.below(16)), resp);
        dem_log::check(resp == AXI_SLVERR, $sformatf("regs: unmapped write of %h answered %0d",
            unmapped[i], resp));
      end
      foreach (mapped[i]) begin
        env.sw.read(mapped[i], value, resp);
        dem_log::check(resp == AXI_OKAY && value == reset_value(mapped[i]),
            $sformatf("regs: %h reads %h after the unmapped writes", mapped[i], value));
      end

      // Address bits [1:0] are ignored
      for (int low = 1; low < 4; low++) begin
        env.sw.read(REG_BUILD | 12'(low), value, resp);
        dem_log::check(resp == AXI_OKAY && value == BUILD_VALUE,
            $sformatf("regs: BUILD at offset %0d answered %0d with %h", low, resp, value));
        env.sw.read(unmapped[0] | 12'(low), value, resp);
        dem_log::check(resp == AXI_SLVERR, "regs: unmapped word at an unaligned offset not SLVERR");
      end
    endtask

    // Read-write registers: every bit, each byte lane alone, random strobes
    task read_write();
      bit [31:0] expected;
      bit [31:0] data;
      bit [31:0] mask;
      bit [31:0] value;
      bit [3:0] strb;
      bit [1:0] resp;
      int unsigned count;
      count = 0;
      foreach (mapped[i]) begin
        if (reg_kind(mapped[i]) != REG_RW) continue;
        count++;
        mask = reg_mask(mapped[i]);
        env.sw.write_strobed(mapped[i], 32'hFFFF_FFFF, 4'hF, resp);
        expect_reg(mapped[i], 32'hFFFF_FFFF, mask, "all ones written");
        expected = mask;
        for (int lane = 0; lane < 4; lane++) begin
          data = 32'(env.rng.next());
          strb = 4'(1 << lane);
          env.sw.write_strobed(mapped[i], data, strb, resp);
          expected = (expected & ~strobe_mask(strb)) | (data & strobe_mask(strb) & mask);
          expect_reg(mapped[i], 32'hFFFF_FFFF, expected, $sformatf("lane %0d written", lane));
        end
        repeat (2) begin
          data = 32'(env.rng.next());
          strb = 4'(env.rng.below(16));
          env.sw.write_strobed(mapped[i], data, strb, resp);
          expected = (expected & ~strobe_mask(strb)) | (data & strobe_mask(strb) & mask);
          expect_reg(mapped[i], 32'hFFFF_FFFF, expected, "random strobes");
        end

        // Unaligned address, then back to 0
        env.sw.write_strobed(mapped[i] | 12'h2, 32'h0, 4'hF, resp);
        read_reg(mapped[i], value);
        dem_log::check(resp == AXI_OKAY && value == 0,
            $sformatf("regs: %h reads %h after a write of 0 at offset 2", mapped[i], value));
      end
      $display("regs: %0d read-write registers checked bit by bit and lane by lane", count);
    endtask

    // Counters and status against what the testbench saw
    task counters();
      dem_cmd_t c;
      dem_cpl_t cpl;
      dem_key_t keys[$];
      dem_key_t key;
      dem_key_t base;
      dem_collider collider;
      bit [31:0] value;
      bit [1:0] resp;

      // Four keys take the candidate buckets, two more the stash
      collider = new(env.model, (1 << (DEM_WAYS - 1)) - 1);
      base = env.rng.key();
      keys.push_back(base);
      while (keys.size() < DEM_WAYS + 1) begin
        key = collider.key(base, env.rng);
        if (!(key inside {keys})) keys.push_back(key);
      end
      for (int i = 0; i < 20; i++) keys.push_back(env.rng.key());
      foreach (keys[i]) begin
        c = make_cmd(DEM_OP_INSERT, keys[i], env.rng.action());
        env.pool.add(keys[i]);
        env.sw.submit(c, resp);
      end
      env.drain();
      env.settle(1'b0);
      expect_reg(REG_STATUS, 32'hFFFF_FFFF, STATUS_RESET_VALUE | STATUS_TABLE_READY | (2 << 16),
          "two keys in the stash");
      read_reg(REG_SEQ, value);
      dem_log::check(value == env.model.seq(), $sformatf("regs: SEQ reads %h after %0d commands",
          value, env.model.seq()));

      // Lookup counters, with the tag's profile bits spread over every profile
      env.pool.absent_percent = 40;
      env.lkp_drv.valid_percent = 70;
      env.lkp_drv.enabled = 1'b1;
      env.wait_cycles(3000);
      env.lkp_drv.enabled = 1'b0;
      env.wait_cycles(SPEC_LATENCY + 5);
      expect_reg(REG_CNT_LOOKUP, 32'hFFFF_FFFF, 32'(env.lkp_mon.results), "lookups returned");
      expect_reg(REG_CNT_HIT, 32'hFFFF_FFFF, 32'(env.lkp_mon.way_hits + env.lkp_mon.stash_hits),
          "hits");
      expect_reg(REG_CNT_MISS, 32'hFFFF_FFFF, 32'(env.lkp_mon.misses), "misses");
      $display("regs: counters: %0d lookups, %0d hits, %0d misses; SEQ %0d", env.lkp_mon.results,
          env.lkp_mon.way_hits + env.lkp_mon.stash_hits, env.lkp_mon.misses, env.model.seq());
      for (int i = 0; i < DEM_WAYS + 1; i++) begin
        c = make_cmd(DEM_OP_DELETE, keys[i]);
        expect_status(c, DEM_ST_OK, cpl);
      end
    endtask

    // Read-only registers ignore writes, answering OKAY, with every counter
    // nonzero and a completion waiting
    task read_only();
      bit [31:0] old_value;
      bit [31:0] new_value;
      bit [1:0] resp;
      int unsigned count;
      count = 0;
      foreach (mapped[i]) begin
        if (reg_kind(mapped[i]) != REG_RO) continue;
        count++;
        read_reg(mapped[i], old_value);
        env.sw.write_strobed(mapped[i], ~old_value, 4'(env.rng.range(1, 15)), resp);
        read_reg(mapped[i], new_value);
        dem_log::check(resp == AXI_OKAY && new_value == old_value,
            $sformatf("regs: read-only %h answered %0d and went from %h to %h", mapped[i], resp,
            old_value, new_value));
      end
      $display("regs: %0d read-only registers ignore writes", count);
    endtask

    // Head registers, pops with no strobes, and pops of empty queues
    task queue_heads();
      dem_cmd_t c;
      bit [31:0] value;
      bit [31:0] info;
      bit [1:0] resp;
      bit found;
      bit ok;
      dem_cpl_t cpl;
      longint unsigned info_cycle;

      // Ten doorbells with every strobe low: eight completions wait, two
      // commands behind them
      env.poller.pause();
      env.sw.doorbell_strobe = 0;
      for (int i = 0; i < DEM_CPLQ_DEPTH + 2; i++) begin
        c = make_cmd(DEM_OP_SEARCH, env.rng.key());
        env.sw.submit(c, resp);
      end
      env.sw.doorbell_strobe = -1;
      level_wait(8, 4, DEM_CPLQ_DEPTH);
      env.wait_cycles(200);
      expect_reg(REG_LEVELS, 32'hFFFF_FFFF, 32'(DEM_CPLQ_DEPTH << 8) | 32'd2,
          "eight completions and two commands");
      expect_reg(REG_IRQ_STATUS, 32'hFFFF_FFFF, IRQ_CPL, "completions waiting");

      // Read-only heads ignore writes, the pop reads 0 and pops nothing
      read_reg(REG_CPL_INFO, info);
      dem_log::check(info[31], "regs: CPL_INFO not valid with completions waiting");
      read_only();
      read_reg(REG_CPL_POP, value);
      dem_log::check(value == 0, $sformatf("regs: CPL_POP reads %h", value));
      expect_reg(REG_CPL_INFO, 32'hFFFF_FFFF, info, "head after a read of CPL_POP");

      // Pops with every strobe low
      env.poller.pop_strobe = 0;
      env.poller.poll(found);
      level_wait(0, 4, 1);
      env.poller.enabled = 1'b1;
      env.drain();
      env.poller.pause();
      env.poller.pop_strobe = -1;
      expect_reg(REG_LEVELS, 32'h0000_0F0F, 0, "queues after popping without strobes");

      // A pop of the empty queue is ignored
      env.sw.write_strobed(REG_CPL_POP, 32'(env.rng.next()), 4'hF, resp);
      dem_log::check(resp == AXI_OKAY, "regs: CPL_POP on an empty queue not OKAY");
      c = make_cmd(DEM_OP_SEARCH, env.rng.key());
      env.sw.submit(c, resp);
      level_wait(8, 4, 1);
      env.poller.read_head(found, cpl, info_cycle, ok);
      dem_log::check(found && cpl.tag == c.tag && cpl.status == DEM_ST_MISS,
          $sformatf("regs: after a pop of the empty queue the head is %s",
          dem_scoreboard::cpl_text(cpl)));
      env.poller.enabled = 1'b1;
      env.drain();
      expect_reg(REG_CPL_INFO, 32'hFFFF_FFFF, 0, "empty completion queue");

      if (DEM_LEARN != 0) event_heads();
    endtask

    // Flow build: the event queue head, its pop and the EVT bit
    task event_heads();
      dem_key_t keys[3];
      bit [31:0] value;
      bit [31:0] info;
      bit [31:0] rdata;
      bit [1:0] resp;
      bit [1:0] rresp;
      bit found;
      bit ok;
      dem_evt_t evt;
      longint unsigned info_cycle;
      longint unsigned write_cycle;
      longint unsigned read_cycle;

      env.evt_poller.pause();
      env.sw.set_profile(6, 1'b1, env.rng.action());
      env.lkp_drv.enabled = 1'b1;
      env.lkp_drv.valid_percent = 0;
      foreach (keys[i]) begin
        keys[i] = env.rng.key();
        env.lkp_drv.add_script(keys[i], 4'd6, 2);
      end
      env.lkp_drv.wait_script();
      level_wait(16, 5, 3);
      expect_reg(REG_IRQ_STATUS, 32'hFFFF_FFFF, IRQ_EVT, "events waiting");
      read_reg(REG_EVT_INFO, info);
      dem_log::check(info[31] && info[11:8] == 4'd6 && info[3:0] == DEM_ST_OK,
          $sformatf("regs: EVT_INFO reads %h", info));
      read_only();
      read_reg(REG_EVT_POP, value);
      dem_log::check(value == 0, $sformatf("regs: EVT_POP reads %h", value));
      expect_reg(REG_LEVELS, 32'h001F_0000, 3 << 16, "events after a read of EVT_POP");

      // Pops with every strobe low, then a pop of the empty queue
      env.evt_poller.pop_strobe = 0;
      env.evt_poller.poll(found);
      expect_reg(REG_LEVELS, 32'h001F_0000, 2 << 16, "events after a pop without strobes");

      // The head read in the cycle of its pop
      env.evt_poller.read_head(found, evt, info_cycle, ok);
      read_reg(REG_EVT_INFO, info);
      env.axi.write_read(REG_EVT_POP, 32'h0, 4'hF, REG_EVT_INFO, resp, rdata, rresp, write_cycle,
                         read_cycle);
      if (write_cycle == read_cycle) aligned_pairs++;
      env.evt_poller.deliver(evt, info_cycle);
      dem_log::check(resp == AXI_OKAY && rresp == AXI_OKAY &&
          (read_cycle > write_cycle || rdata == info),
          $sformatf("regs: EVT_INFO read accepted at %0d, pop at %0d, read %h, head was %h",
          read_cycle, write_cycle, rdata, info));
      expect_reg(REG_LEVELS, 32'h001F_0000, 1 << 16, "events after a pop with a read");
      env.evt_poller.enabled = 1'b1;
      while (env.evt_poller.count < 3) @(posedge env.sys.clk);
      env.evt_poller.pause();
      env.evt_poller.pop_strobe = -1;
      env.sw.write_strobed(REG_EVT_POP, 32'(env.rng.next()), 4'hF, resp);
      dem_log::check(resp == AXI_OKAY, "regs: EVT_POP on an empty queue not OKAY");
      expect_reg(REG_LEVELS, 32'h001F_0000, 0, "events after a pop of the empty queue");
      expect_reg(REG_EVT_INFO, 32'hFFFF_FFFF, 0, "empty event queue");
      foreach (keys[i]) begin
        dem_log::check(env.evt_poller.events_of(keys[i]) == 1, "regs: a key was not learned once");
      end
      env.sw.set_profile(6, 1'b0, '0);
      env.evt_poller.enabled = 1'b1;
    endtask

    // Interrupt sources, their enables and the sticky error bit
    task interrupts();
      dem_cmd_t c;
      dem_cpl_t cpl;
      bit [1:0] resp;
      dem_key_t key;
      bit [15:0] rehash_tag;
      int unsigned count;
      int unsigned overtaken;

      // Completion waiting
      env.poller.pause();
      env.sw.write_ok(REG_IRQ_ENABLE, 0);
      c = make_cmd(DEM_OP_SEARCH, env.rng.key());
      env.sw.submit(c, resp);
      level_wait(8, 4, 1);
      expect_reg(REG_IRQ_STATUS, 32'hFFFF_FFFF, IRQ_CPL, "a completion waiting");
      irq_stays(1'b0, "with no enable");
      env.sw.write_ok(REG_IRQ_ENABLE, IRQ_EVT | IRQ_ERROR);
      irq_stays(1'b0, "with the completion bit masked");
      irq_write(REG_IRQ_ENABLE, IRQ_CPL, 4'hF, 1'b1, "completion enable set");
      env.sw.write_ok(REG_IRQ_STATUS, IRQ_CPL | IRQ_EVT);
      expect_reg(REG_IRQ_STATUS, 32'hFFFF_FFFF, IRQ_CPL, "completion bit written with 1");
      irq_stays(1'b1, "after a write of 1 to the completion bit");
      irq_write(REG_IRQ_ENABLE, 0, 4'hF, 1'b0, "completion enable cleared");
      env.sw.write_ok(REG_IRQ_ENABLE, IRQ_CPL);
      env.poller.enabled = 1'b1;
      env.drain();
      env.wait_cycles(4);
      dem_log::check(env.sys.irq === 1'b0, "regs: irq high with the completion queue empty");
      expect_reg(REG_IRQ_STATUS, 32'hFFFF_FFFF, 0, "completion queue empty");

      // Event waiting
      if (DEM_LEARN != 0) begin
        env.sw.write_ok(REG_IRQ_ENABLE, IRQ_CPL | IRQ_ERROR);
        env.evt_poller.pause();
        env.sw.set_profile(8, 1'b1, env.rng.action());
        key = env.rng.key();
        env.lkp_drv.add_script(key, 4'd8, 1);
        env.lkp_drv.wait_script();
        level_wait(16, 5, 1);
        expect_reg(REG_IRQ_STATUS, 32'hFFFF_FFFF, IRQ_EVT, "an event waiting");
        irq_stays(1'b0, "with the event bit masked");
        irq_write(REG_IRQ_ENABLE, IRQ_EVT, 4'hF, 1'b1, "event enable set");
        env.sw.write_ok(REG_IRQ_STATUS, IRQ_EVT);
        expect_reg(REG_IRQ_STATUS, 32'hFFFF_FFFF, IRQ_EVT, "event bit written with 1");
        env.evt_poller.enabled = 1'b1;
        while (env.evt_poller.events_of(key) == 0) @(posedge env.sys.clk);
        env.wait_cycles(4);
        dem_log::check(env.sys.irq === 1'b0, "regs: irq high with the event queue empty");
        env.sw.set_profile(8, 1'b0, '0);
      end

      // Error: sticky, cleared only by a 1 in its byte lane
      overtaken = 0;
      env.sw.write_ok(REG_IRQ_ENABLE, IRQ_CPL | IRQ_EVT);
      c = make_cmd(4'd0, env.rng.key());
      expect_status(c, DEM_ST_BADCMD, cpl);
      env.drain();
      expect_reg(REG_IRQ_STATUS, 32'hFFFF_FFFF, IRQ_ERROR, "after a BADCMD");
      irq_stays(1'b0, "with the error bit masked");
      irq_write(REG_IRQ_ENABLE, IRQ_ERROR, 4'hF, 1'b1, "error enable set");
      env.sw.write_strobed(REG_IRQ_STATUS, IRQ_ERROR, 4'b1110, resp);
      env.sw.write_ok(REG_IRQ_STATUS, IRQ_CPL | IRQ_EVT);
      expect_reg(REG_IRQ_STATUS, 32'hFFFF_FFFF, IRQ_ERROR, "error bit after writes that keep it");
      irq_stays(1'b1, "after writes that keep the error bit");
      irq_write(REG_IRQ_STATUS, IRQ_ERROR, 4'b0001, 1'b0, "error bit cleared");
      expect_reg(REG_IRQ_STATUS, 32'hFFFF_FFFF, 0, "after clearing the error bit");

      // BADARG sets it too. A BADCMD right behind a REHASH refused from the
      // roles may overtake its answer, more so while learn inserts keep the
      // update engine busy.
      if (DEM_LEARN != 0) env.sw.set_profile(10, 1'b1, env.rng.action());
      for (int i = 0; i < 4; i++) begin
        if (DEM_LEARN != 0) begin
          repeat (8) env.lkp_drv.add_script(env.rng.key(), 4'd10, 1);
          env.lkp_drv.wait_script();
          env.wait_cycles(16 * i);
        end
        c = make_rehash(0, 1);
        env.sw.submit(c, resp);
        rehash_tag = c.tag;
        c = make_cmd(DEM_OP_REHASH + 4'(1 + i), env.sw.staged().key);
        env.sw.submit(c, resp);
        env.drain();
        count = env.poller.received.size();
        dem_log::check(env.poller.received[count-2].status == DEM_ST_BADCMD ||
            env.poller.received[count-1].status == DEM_ST_BADCMD, "regs: no BADCMD answer");
        if (env.poller.received[count-1].tag == rehash_tag) overtaken++;
      end
      if (DEM_LEARN != 0) begin
        env.sw.set_profile(10, 1'b0, '0);
        env.wait_cycles(3000);
        level_wait(16, 5, 0);
      end
      $display("regs: %0d of 4 BADCMD answers overtook the REHASH ahead of them", overtaken);
      expect_reg(REG_IRQ_STATUS, 32'hFFFF_FFFF, IRQ_ERROR, "after a BADARG");
      irq_write(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'hF, 1'b0, "error bit cleared by all ones");
      env.sw.write_ok(REG_IRQ_ENABLE, 0);
    endtask

    // A write and a read performed in one cycle: the read sees the state before
    task same_cycle();
      bit [31:0] old_value;
      bit [31:0] new_value;
      bit [31:0] rdata;
      bit [31:0] info;
      bit [1:0] bresp;
      bit [1:0] rresp;
      longint unsigned write_cycle;
      longint unsigned read_cycle;
      dem_cmd_t c;
      dem_cpl_t first;
      dem_cpl_t second;
      longint unsigned info_cycle;
      bit found;
      bit ok;
      bit [1:0] resp;

      // A read-write register
      for (int i = 0; i < 4; i++) begin
        read_reg(REG_DESC_POLY, old_value);
        new_value = 32'(env.rng.next());
        env.wait_cycles(i);
        env.axi.write_read(REG_DESC_POLY, new_value, 4'hF, REG_DESC_POLY, bresp, rdata, rresp,
                           write_cycle, read_cycle);
        env.sw.write_ok(REG_DESC_POLY, new_value);
        if (write_cycle == read_cycle) aligned_pairs++;
        dem_log::check(bresp == AXI_OKAY && rresp == AXI_OKAY &&
            rdata == ((read_cycle > write_cycle) ? new_value : old_value),
            $sformatf("regs: DESC_POLY read accepted at %0d, write at %0d, read %h (old %h, new %h)",
            read_cycle, write_cycle, rdata, old_value, new_value));
      end

      // The completion head in the cycle of its pop
      env.poller.pause();
      for (int i = 0; i < 2; i++) begin
        c = make_cmd(DEM_OP_SEARCH, env.rng.key());
        env.sw.submit(c, resp);
      end
      level_wait(8, 4, 2);
      env.poller.read_head(found, first, info_cycle, ok);
      read_reg(REG_CPL_INFO, info);
      env.axi.write_read(REG_CPL_POP, 32'h0, 4'hF, REG_CPL_INFO, bresp, rdata, rresp, write_cycle,
                         read_cycle);
      if (write_cycle == read_cycle) aligned_pairs++;
      env.poller.deliver(first, info_cycle);
      dem_log::check(bresp == AXI_OKAY && rresp == AXI_OKAY && (read_cycle > write_cycle ?
          rdata[15:0] != first.tag : rdata == info),
          $sformatf("regs: CPL_INFO read accepted at %0d, pop at %0d, read %h, head was %h",
          read_cycle, write_cycle, rdata, info));
      env.poller.read_head(found, second, info_cycle, ok);
      dem_log::check(found && second.tag != first.tag, "regs: the pop did not take the head");
      env.poller.enabled = 1'b1;
      env.drain();
    endtask

    // Host build: no learn unit behind the window, the bit or the fields
    task host_build();
      bit [31:0] value;
      dem_key_t key;
      expect_reg(REG_BUILD, 32'h0200_0000, 0, "learn unit bit");
      expect_reg(REG_GEOMETRY, 32'h0FF0_0000, 0, "event queue depth");
      env.sw.write_ok(REG_IRQ_ENABLE, IRQ_EVT);
      for (int p = 0; p < DEM_PROFILES; p++) begin
        key = env.rng.key();
        env.lkp_drv.add_script(key, 4'(p), 2);
      end
      env.lkp_drv.enabled = 1'b1;
      env.lkp_drv.wait_script();
      env.wait_cycles(200);
      expect_reg(REG_IRQ_STATUS, 32'hFFFF_FFFF, 0, "misses under every profile");
      expect_reg(REG_LEVELS, 32'h001F_0000, 0, "event queue entries");
      dem_log::check(env.sys.irq === 1'b0,
          "regs: irq high in the host build with the event enable");
      env.sw.write_ok(REG_IRQ_ENABLE, 0);
    endtask
  endclass

  function automatic dem_test make_learn_test(string name);
    dem_test_learn_b2b b2b;
    dem_test_learn_dr1 dr1;
    dem_test_learn_full full;
    dem_test_learn_mig mig;
    dem_test_regs regs;
    case (name)
      "learn_b2b": begin
        b2b = new();
        return b2b;
      end
      "learn_dr1": begin
        dr1 = new();
        return dr1;
      end
      "learn_full": begin
        full = new();
        return full;
      end
      "learn_mig": begin
        mig = new();
        return mig;
      end
      "regs": begin
        regs = new();
        return regs;
      end
      default: return null;
    endcase
  endfunction
