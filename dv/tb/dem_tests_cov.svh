  // Tests that close coverage holes at the top level

  // Reset while learn inserts are pending and events wait unread. Learning
  // restarts from its reset state: profiles off, counters and the event queue
  // empty, SEQ at 0, and a key lost with the table can be learned again.
  class dem_test_cov_learn_reset extends dem_learn_test;
    function new();
      super.new("cov_learn_reset");
      max_cycles = 400_000;
    endfunction

    task automatic expect_zero(input bit [11:0] addr, input string what);
      bit [31:0] value;
      read_reg(addr, value);
      dem_log::check(value == 0, $sformatf("%s: %s reads %h after reset", name, what, value));
    endtask

    task run_learn();
      dem_key_t keys[$];
      dem_cmd_t c;
      dem_cpl_t cpl;
      dem_evt_t evt;
      int unsigned level;
      int unsigned cam;
      int unsigned evt_drop;

      for (int round = 0; round < 2; round++) begin
        enable_profile(3);
        enable_profile(12);
        keys.delete();

        // Misses of new keys under both profiles with no event read, so the
        // event queue fills and later misses are dropped
        env.evt_poller.enabled = 1'b0;
        env.lkp_drv.profiles = '{4'd0};
        env.lkp_drv.valid_percent = 100;
        env.lkp_drv.enabled = 1'b1;
        for (int i = 0; i < 3 * DEM_EVTQ_DEPTH; i++) keys.push_back(fresh_key());
        for (int i = 0; i < DEM_EVTQ_DEPTH; i++) begin
          env.lkp_drv.add_script(keys[i], (i % 2 == 0) ? 4'd3 : 4'd12, 1 + env.rng.below(3));
        end

        // Reset with inserts pending in the first round. In the second, the
        // event queue fills first, the next keys wait pending and the rest
        // are dropped.
        if (round == 0) begin
          env.wait_cycles(env.rng.range(40, 300));
        end else begin
          env.lkp_drv.wait_script();
          level = 0;
          for (int wait_count = 0; wait_count < 100 && level < DEM_EVTQ_DEPTH; wait_count++) begin
            env.wait_cycles(50);
            event_level(level);
          end
          for (int i = DEM_EVTQ_DEPTH; i < keys.size(); i++) begin
            env.lkp_drv.add_script(keys[i], (i % 2 == 0) ? 4'd3 : 4'd12, 1);
          end
          env.lkp_drv.wait_script();
          env.wait_cycles(200);
          event_level(level);
          drop_counts(cam, evt_drop);
          dem_log::check(level == DEM_EVTQ_DEPTH && evt_drop > 0,
              $sformatf("%s: event queue at %0d with %0d drops entries_old the reset", name, level,
              evt_drop));
        end
        env.reset_assert();
        env.lkp_drv.script.delete();
        env.wait_cycles(env.rng.range(1, 20));
        env.reset_release();
        env.wait_ready();

        // Learning state at its reset values
        expect_zero(REG_LRN_PROFILE + 12'(16 * 3), "LRN_PROFILE3");
        expect_zero(REG_LRN_PROFILE + 12'(16 * 12 + 4), "LRN_ACTION12_0");
        expect_zero(REG_EVT_INFO, "EVT_INFO");
        expect_zero(REG_EVT_SEQ, "EVT_SEQ");
        expect_zero(REG_LEVELS, "LEVELS");
        expect_zero(REG_CNT_LRN_CAM_DROP, "CNT_LRN_CAM_DROP");
        expect_zero(REG_CNT_LRN_EVT_DROP, "CNT_LRN_EVT_DROP");
        expect_zero(REG_IRQ_STATUS, "IRQ_STATUS");
        expect_zero(REG_SEQ, "SEQ");

        // Profiles are off after reset, so a miss learns nothing
        env.lkp_drv.add_script(keys[0], 4'd3, 2);
        env.lkp_drv.wait_script();
        env.wait_cycles(200);
        c = make_cmd(DEM_OP_SEARCH, keys[0]);
        expect_status(c, DEM_ST_MISS, cpl);
        dem_log::check(cpl.seq == 16'd1, $sformatf("%s: first SEARCH after reset took SEQ %0d",
            name, cpl.seq));

        // The same key learned again, as the second numbered operation
        enable_profile(3);
        env.evt_poller.enabled = 1'b1;
        learn_and_check(keys[0], 3, 2, DEM_ST_OK, evt);
        dem_log::check(evt.seq == 16'd2, $sformatf("%s: learn insert after reset took SEQ %0d",
            name, evt.seq));
        env.settle(1'b0);
      end
      $display("%s: two resets while learning, the lost key learned again each time", name);
    endtask
  endclass

  // Stash entries changed in place: a MODIFY of a stashed key keeps its entry
  // and the count of entries in use, and a freed entry is the next one taken
  class dem_test_cov_stash_modify extends dem_test;
    function new();
      super.new("cov_stash_modify");
      max_cycles = 200_000;
    endfunction

    task automatic stash_in_use(output int unsigned count);
      bit [31:0] value;
      env.sw.read_ok(REG_STATUS, value);
      count = 32'(value[21:16]);
    endtask

    task run();
      dem_collider collider;
      dem_key_t base;
      dem_key_t key;
      dem_key_t stashed[$];
      int unsigned index[$];
      dem_action_t changed;
      dem_cmd_t c;
      dem_cpl_t cpl;
      int unsigned in_use;
      int unsigned in_use_now;

      env.pool.absent_percent = 20;
      env.lkp_drv.enabled = 1'b1;

      // Keys equal in bucket and digest in every active way: one per way,
      // then every further key goes to the stash
      collider = new(env.model, DEM_WAYS'((1 << (DEM_WAYS - 1)) - 1));
      base = env.rng.key();
      key = base;
      for (int i = 0; i < DEM_WAYS - 1 + 4; i++) begin
        env.pool.add(key);
        c = make_cmd(DEM_OP_INSERT, key, env.rng.action());
        expect_status(c, (i < DEM_WAYS - 1) ? DEM_ST_OK : DEM_ST_STASHED, cpl);
        if (cpl.status == DEM_ST_STASHED) begin
          stashed.push_back(key);
          index.push_back(int'(cpl.stash_index));
        end
        do key = collider.key(base, env.rng); while (env.model.present(key));
      end
      stash_in_use(in_use);
      dem_log::check(in_use == 4, $sformatf("%s: %0d stash entries in use, expected 4", name,
          in_use));

      // MODIFY of each stashed key, in place
      foreach (stashed[i]) begin
        changed = env.rng.action();
        c = make_cmd(DEM_OP_MODIFY, stashed[i], changed);
        expect_status(c, DEM_ST_OK, cpl);
        dem_log::check(cpl.stash && int'(cpl.stash_index) == index[i],
            $sformatf("%s: MODIFY of stash entry %0d answered %s", name, index[i],
            dem_scoreboard::cpl_text(cpl)));
        c = make_cmd(DEM_OP_SEARCH, stashed[i]);
        expect_status(c, DEM_ST_HIT, cpl);
        dem_log::check(cpl.action == changed && cpl.stash && int'(cpl.stash_index) == index[i],
            $sformatf("%s: SEARCH after MODIFY answered %s", name,
            dem_scoreboard::cpl_text(cpl)));
      end
      stash_in_use(in_use_now);
      dem_log::check(in_use_now == in_use, $sformatf(
          "%s: MODIFY moved the stash count from %0d to %0d", name, in_use, in_use_now));

      // A deleted entry is the lowest free one, so the next stashed key takes it
      c = make_cmd(DEM_OP_DELETE, stashed[1]);
      expect_status(c, DEM_ST_OK, cpl);
      stash_in_use(in_use_now);
      dem_log::check(in_use_now == in_use - 1, $sformatf("%s: %0d stash entries after a DELETE",
          name, in_use_now));
      env.pool.add(key);
      c = make_cmd(DEM_OP_INSERT, key, env.rng.action());
      expect_status(c, DEM_ST_STASHED, cpl);
      dem_log::check(int'(cpl.stash_index) == index[1], $sformatf(
          "%s: INSERT took stash entry %0d, expected the freed entry %0d", name, cpl.stash_index,
          index[1]));
      env.wait_cycles(200);
      dem_log::check(env.lkp_mon.stash_hits > 0, $sformatf("%s: no lookup hit the stash", name));
    endtask
  endclass

  function automatic dem_test make_cov_test(string name);
    dem_test_cov_learn_reset learn_reset;
    dem_test_cov_stash_modify stash_modify;
    case (name)
      "cov_stash_modify": begin
        stash_modify = new();
        return stash_modify;
      end
      "cov_learn_reset": begin
        learn_reset = new();
        return learn_reset;
      end
      default: return null;
    endcase
  endfunction
