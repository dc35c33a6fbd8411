// Requests that meet in one cycle, and the SEARCH rate

  // The meeting tests drive single AXI accesses at chosen edges, bypassing the
  // master. Each one owns the bus while it does, so the pollers are paused and
  // no other traffic runs. An edge is named by the cycle count read just after
  // it; an access accepted at edge e is performed in the cycle after edge e.
  class dem_meet_test extends dem_learn_test;

    // Meetings that the test itself saw at the exact cycle
    int unsigned meetings;

    function new(string name);
      super.new(name);
      meetings = 0;
    endfunction

    // Returns just after the edge that reads cycle, or at once if it has passed
    task wait_edge(longint unsigned cycle);
      while (env.sys.cycle < cycle) @(posedge env.sys.clk);
    endtask

    // A write with AW and W offered together at edge first and held until both
    // are taken. The edge where the later of the two was taken is returned.
    task automatic write_at(input longint unsigned first, input bit [11:0] addr,
                            input bit [31:0] data, output longint unsigned accepted,
                            output bit [1:0] resp);
      virtual dem_axil_if vif;
      bit aw_on;
      bit w_on;
      vif = env.axi.vif;
      wait_edge(first - 1);
      vif.awaddr  <= addr;
      vif.awprot  <= '0;
      vif.awvalid <= 1'b1;
      vif.wdata   <= data;
      vif.wstrb   <= 4'hF;
      vif.wvalid  <= 1'b1;
      vif.bready  <= 1'b1;
      aw_on = 1'b1;
      w_on = 1'b1;
      accepted = 0;
      resp = AXI_SLVERR;
      while (aw_on || w_on) begin
        @(posedge env.sys.clk);
        if (aw_on && vif.awready === 1'b1) begin
          aw_on = 1'b0;
          vif.awvalid <= 1'b0;
          accepted = env.sys.cycle;
        end
        if (w_on && vif.wready === 1'b1) begin
          w_on = 1'b0;
          vif.wvalid <= 1'b0;
          accepted = env.sys.cycle;
        end
      end
      do @(posedge env.sys.clk); while (vif.bvalid !== 1'b1);
      resp = vif.bresp;
      vif.bready <= 1'b0;
    endtask

    // A read offered at edge first and held until taken
    task automatic read_at(input longint unsigned first, input bit [11:0] addr,
                           output longint unsigned accepted, output bit [31:0] data,
                           output bit [1:0] resp);
      virtual dem_axil_if vif;
      vif = env.axi.vif;
      wait_edge(first - 1);
      vif.araddr  <= addr;
      vif.arprot  <= '0;
      vif.arvalid <= 1'b1;
      vif.rready  <= 1'b1;
      do @(posedge env.sys.clk); while (vif.arready !== 1'b1);
      accepted = env.sys.cycle;
      vif.arvalid <= 1'b0;
      do @(posedge env.sys.clk); while (vif.rvalid !== 1'b1);
      data = vif.rdata;
      resp = vif.rresp;
      vif.rready <= 1'b0;
    endtask

    // Rings the doorbell for the staged descriptor at edge first and tells the
    // scoreboard if it was taken
    task automatic doorbell_at(input longint unsigned first, output longint unsigned accepted,
                               output bit [1:0] resp);
      write_at(first, REG_DOORBELL, 32'(env.rng.next()), accepted, resp);
      if (resp == AXI_OKAY) begin
        env.sw.doorbells++;
        env.sb.doorbell(env.sw.staged(), longint'(accepted));
      end
    endtask

    // Stages a descriptor under a fresh tag without ringing
    task automatic stage_cmd(inout dem_cmd_t c);
      bit ok;
      c.tag = env.sw.new_tag();
      env.sw.stage(c, ok);
      dem_log::check(ok, $sformatf("%s: staging interrupted", name));
    endtask

    task automatic levels(output bit [31:0] value);
      read_reg(REG_LEVELS, value);
    endtask

    // Reset with rst_n released between edges. The edge returned is the first
    // one that samples rst_n high, edge 1 of the interface specification.
    task automatic reset_to_edge_one(input int unsigned cycles, output longint unsigned edge_one);
      env.reset_assert();
      env.wait_cycles(cycles);
      env.reset_release();
      @(posedge env.sys.clk);
      edge_one = env.sys.cycle;
    endtask

    // Checks that an exact meeting was reached at least once
    function void expect_meetings(string what);
      $display("%s: %s met at the exact cycle %0d times", name, what, meetings);
      dem_log::check(meetings > 0, $sformatf("%s: the sweep never reached the cycle of %s", name,
          what));
    endfunction
  endclass

  // A doorbell performed in the cycle a command leaves a full command queue is
  // refused. After reset the queue fills while the table initialises, and the
  // first command leaves once the table is ready, so the doorbell is swept over
  // the edges around lkp_ready rising, one reset per offset. A read of LEVELS
  // performed in the doorbell's cycle shows the queue at the start of that
  // cycle, which decides the answer; the last offset that still reads a full
  // queue is the cycle the command leaves.
  class dem_test_meet_doorbell_full extends dem_meet_test;
    function new();
      super.new("meet_doorbell_full");
      max_cycles = 1_500_000;
    endfunction

    task run();
      int first;
      int last;
      longint unsigned edge_one;
      longint unsigned ready_edge;
      longint unsigned rise;
      longint unsigned accepted;
      longint unsigned read_edge;
      bit [1:0] resp;
      bit [1:0] read_resp;
      bit [31:0] value;
      bit [31:0] level_value;
      dem_cmd_t c;
      int last_full;
      int refused_last;
      int accepted_first;
      bit full_at[int];

      first = -int'(arg("FIRST", 8));
      last = int'(arg("LAST", 8));
      refused_last = first - 1;
      accepted_first = last + 1;
      for (int offset = first; offset <= last; offset++) begin
        reset_to_edge_one(env.rng.range(2, 6), edge_one);
        ready_edge = edge_one + 64'(DEM_BUCKETS) + 4;
        env.poller.pause();
        fork
          begin
            do @(posedge env.sys.clk); while (env.lkp_drv.vif.ready !== 1'b1);
            rise = env.sys.cycle;
          end
          begin

            // Eight commands wait for the table
            for (int i = 0; i < DEM_CMDQ_DEPTH; i++) begin
              c = make_cmd(DEM_OP_SEARCH, env.rng.key());
              env.sw.submit(c, resp);
              dem_log::check(resp == AXI_OKAY, $sformatf("%s: doorbell %0d during init refused",
                  name, i));
            end
            levels(value);
            dem_log::check(int'(value[3:0]) == DEM_CMDQ_DEPTH, $sformatf(
                "%s: LEVELS reads %h with the command queue filled", name, value));
            c = make_cmd(DEM_OP_SEARCH, env.rng.key());
            stage_cmd(c);

            // The doorbell and a read of LEVELS at lkp_ready plus offset
            fork
              doorbell_at(longint'(ready_edge) + longint'(offset), accepted, resp);
              read_at(longint'(ready_edge) + longint'(offset), REG_LEVELS, read_edge, level_value,
                      read_resp);
            join
          end
        join
        dem_log::check(rise == ready_edge, $sformatf(
            "%s: lkp_ready first high at edge %0d, expected edge 2^B + 5 (%0d)", name, rise,
            ready_edge));
        dem_log::check(read_edge == accepted && read_resp == AXI_OKAY, $sformatf(
            "%s: doorbell taken at edge %0d, LEVELS read at %0d answered %0d", name, accepted,
            read_edge, read_resp));
        full_at[offset] = int'(level_value[3:0]) == DEM_CMDQ_DEPTH;
        dem_log::check((resp != AXI_OKAY) == full_at[offset], $sformatf(
            "%s: doorbell at edge %0d answered %0d with LEVELS reading %h in its cycle", name,
            accepted, resp, level_value));

        env.poller.enabled = 1'b1;
        env.drain();
        read_reg(REG_CNT_REFUSED, value);
        dem_log::check(value == ((resp == AXI_OKAY) ? 0 : 1), $sformatf(
            "%s: CNT_REFUSED reads %0d after a doorbell answered %0d", name, value, resp));
        read_reg(REG_IRQ_STATUS, value);
        dem_log::check(value[2] == (resp != AXI_OKAY), $sformatf(
            "%s: IRQ_STATUS reads %h after a doorbell answered %0d", name, value, resp));
        dem_log::check(env.poller.count == 64'(DEM_CMDQ_DEPTH + ((resp == AXI_OKAY) ? 1 : 0)),
            $sformatf("%s: %0d completions after the doorbell at offset %0d", name,
            env.poller.count, offset));
        $display("%s: doorbell taken at edge %0d, %0d from lkp_ready, LEVELS %h, answered %s",
            name, accepted, longint'(accepted) - longint'(ready_edge), level_value,
            resp == AXI_OKAY ? "OKAY" : "SLVERR");
        if (resp == AXI_OKAY) begin
          if (accepted_first > last) accepted_first = offset;
        end else begin
          refused_last = offset;
        end
      end

      // The command leaves in the cycle of the last full reading
      last_full = first - 1;
      foreach (full_at[offset]) if (full_at[offset]) last_full = offset;
      if (last_full >= first && last_full < last && !full_at[last_full+1]) meetings++;
      $display("%s: refused up to offset %0d, taken from offset %0d", name, refused_last,
          accepted_first);
      dem_log::check(refused_last < accepted_first, $sformatf(
          "%s: a doorbell was refused after one at an earlier offset was taken", name));
      expect_meetings("a doorbell and a command leaving the full queue");
    endtask
  endclass

  // A W1C of the error bit in the cycle of a new error leaves the bit set. The
  // error is a BADCMD completion behind a SEARCH. With only the error enabled,
  // irq first reads high three edges after the cycle of the error, which places
  // the error at the cycle; the W1C is swept across it.
  class dem_test_meet_w1c_error extends dem_meet_test;
    function new();
      super.new("meet_w1c_error");
      max_cycles = 600_000;
    endfunction

    // First edge at which irq reads high, from the current edge for limit edges
    task automatic irq_rise(input int unsigned limit, output longint first);
      first = -1;
      repeat (limit) begin
        @(posedge env.sys.clk);
        if (env.sys.irq === 1'b1) begin
          first = longint'(env.sys.cycle);
          return;
        end
      end
    endtask

    task run();
      int first;
      int last;
      longint unsigned search_edge;
      longint unsigned op_edge;
      longint unsigned doorbell_edge;
      longint unsigned clear_edge;
      longint rise;
      bit [1:0] resp;
      bit [1:0] clear_resp;
      bit [31:0] value;
      dem_cmd_t c;
      bit irq_after;
      int unsigned kept;
      int unsigned cleared;

      first = int'(arg("FIRST", 3));
      last = int'(arg("LAST", 16));
      kept = 0;
      cleared = 0;
      env.sw.write_ok(REG_IRQ_ENABLE, IRQ_ERROR);
      for (int offset = first; offset <= last; offset++) begin
        env.sw.write_ok(REG_IRQ_STATUS, IRQ_ERROR);
        env.wait_cycles(4);
        dem_log::check(env.sys.irq === 1'b0, $sformatf("%s: irq high after the clear", name));

        // A SEARCH, then the BADCMD behind it, at fixed spacing so that the
        // error comes at the same offset every time
        env.poller.pause();
        c = make_cmd(DEM_OP_SEARCH, env.rng.key());
        stage_cmd(c);
        doorbell_at(env.sys.cycle + 2, search_edge, resp);
        dem_log::check(resp == AXI_OKAY, $sformatf("%s: SEARCH doorbell answered %0d", name, resp));
        c = make_cmd(4'd0);
        c.tag = env.sw.new_tag();
        write_at(search_edge + 4, REG_DESC_OP, {c.tag, 16'h0000}, op_edge, resp);
        write_at(op_edge + 4, REG_DOORBELL, 32'(env.rng.next()), doorbell_edge, resp);
        dem_log::check(resp == AXI_OKAY, $sformatf("%s: BADCMD doorbell answered %0d", name, resp));
        env.sw.doorbells++;
        env.sb.doorbell(c, longint'(doorbell_edge));

        // W1C at the offset, with irq watched from the doorbell on
        fork
          irq_rise(400, rise);
          write_at(doorbell_edge + 64'(offset), REG_IRQ_STATUS, IRQ_ERROR, clear_edge, clear_resp);
        join
        env.wait_cycles(8);
        irq_after = env.sys.irq === 1'b1;
        read_reg(REG_IRQ_STATUS, value);
        dem_log::check(clear_resp == AXI_OKAY, $sformatf("%s: W1C answered %0d", name, clear_resp));

        // irq rises whether the error is cleared after it or not; the bit stays
        // set if the W1C came no later than the error's cycle, three edges
        // before the rise
        if (rise < 0) begin
          dem_log::error($sformatf("%s: no error seen after the BADCMD, W1C at edge %0d", name,
              clear_edge));
        end else begin
          $display("%s: BADCMD doorbell at edge %0d, W1C at %0d, irq up at %0d, error bit %0d",
              name, doorbell_edge, clear_edge, rise, value[2]);
          if (longint'(clear_edge) == rise - 3) meetings++;
          if (longint'(clear_edge) <= rise - 3) begin
            kept++;
            dem_log::check(value[2] && irq_after, $sformatf(
                "%s: W1C at edge %0d, irq rose at %0d: error bit %0d irq %0d, expected set", name,
                clear_edge, rise, value[2], irq_after));
          end else begin
            cleared++;
            dem_log::check(!value[2] && !irq_after, $sformatf(
                "%s: W1C at edge %0d, irq rose at %0d: error bit %0d irq %0d, expected clear",
                name, clear_edge, rise, value[2], irq_after));
          end
        end
        env.poller.enabled = 1'b1;
        env.drain();

        // The staging registers as software knows them
        env.sw.write_ok(REG_DESC_OP, {c.tag, 16'h0000});
      end
      $display("%s: error bit kept %0d times, cleared %0d times", name, kept, cleared);
      dem_log::check(kept > 0 && cleared > 0, $sformatf(
          "%s: the W1C never fell on both sides of the error", name));
      expect_meetings("a W1C and a new error");
      env.sw.write_ok(REG_IRQ_STATUS, IRQ_ERROR);
      env.sw.write_ok(REG_IRQ_ENABLE, 32'h0);
    endtask
  endclass

  // A read of a completion head register performed in the cycle of its pop
  // returns the old head. The read is offered on its own channel at offsets
  // around the pop, so the meeting is arranged exactly.
  class dem_test_meet_cpl_read_pop extends dem_meet_test;
    function new();
      super.new("meet_cpl_read_pop");
      max_cycles = 400_000;
    endfunction

    task run();
      bit [11:0] heads[$];
      bit [11:0] addr;
      dem_cmd_t c;
      dem_cpl_t head;
      dem_cpl_t next_head;
      longint unsigned info_cycle;
      longint unsigned base;
      longint unsigned pop_edge;
      longint unsigned read_edge;
      bit [31:0] old_value;
      bit [31:0] new_value;
      bit [31:0] value;
      bit [1:0] pop_resp;
      bit [1:0] read_resp;
      bit found;
      bit ok;
      int first;
      int last;

      heads = '{REG_CPL_INFO, REG_CPL_SEQ, REG_CPL_LOC};
      first = -int'(arg("FIRST", 3));
      last = int'(arg("LAST", 3));
      for (int round = 0; round < 2; round++) begin
        foreach (heads[h]) begin
          for (int offset = first; offset <= last; offset++) begin
            addr = heads[h];

            // Two completions waiting; inserts so that the location differs
            env.poller.pause();
            for (int i = 0; i < 2; i++) begin
              c = make_cmd(DEM_OP_INSERT, env.rng.key(), env.rng.action());
              env.pool.add(c.key);
              env.sw.submit(c, pop_resp);
            end
            level_wait(8, 4, 2);
            env.poller.read_head(found, head, info_cycle, ok);
            read_reg(addr, old_value);

            // Pop at base, read at base plus offset
            base = env.sys.cycle + 6;
            fork
              write_at(base, REG_CPL_POP, 32'h0, pop_edge, pop_resp);
              read_at(longint'(base) + longint'(offset), addr, read_edge, value, read_resp);
            join
            env.poller.deliver(head, info_cycle);
            read_reg(addr, new_value);
            env.poller.read_head(found, next_head, info_cycle, ok);
            dem_log::check(found && next_head.tag != head.tag,
                $sformatf("%s: the pop did not take the head", name));
            if (read_edge == pop_edge) meetings++;
            dem_log::check(pop_resp == AXI_OKAY && read_resp == AXI_OKAY &&
                value == ((read_edge <= pop_edge) ? old_value : new_value), $sformatf(
                "%s: %h read at edge %0d, pop at %0d: %h, old head %h, new head %h", name, addr,
                read_edge, pop_edge, value, old_value, new_value));
            env.poller.enabled = 1'b1;
            env.drain();
          end
        end
      end
      expect_meetings("a head read and its pop");
    endtask
  endclass

  // An event push and an EVT_POP in the same cycle both take effect. One event
  // waits in the queue while a new key is learned, and the pop is swept over
  // the cycles in which the new event can be pushed. With only the event bit
  // enabled, irq drops while the queue is empty, which happens only if the
  // pop came before the push, so the first offset without a drop is the
  // push's cycle.
  class dem_test_meet_evt_push_pop extends dem_meet_test;
    function new();
      super.new("meet_evt_push_pop");
      max_cycles = 1_000_000;
    endfunction

    task run_learn();
      dem_key_t key;
      dem_key_t waiting_key;
      dem_evt_t head;
      longint unsigned info_cycle;
      longint unsigned base;
      longint unsigned pop_edge;
      bit [1:0] resp;
      bit [31:0] value;
      bit found;
      bit ok;
      bit dropped;
      bit dropped_before;
      bit kept_full;
      int last;

      last = int'(arg("LAST", 120));
      dropped_before = 1'b0;
      kept_full = 1'b0;
      env.sw.write_ok(REG_IRQ_ENABLE, IRQ_EVT);
      enable_profile(3);
      env.lkp_drv.valid_percent = 0;
      env.lkp_drv.enabled = 1'b1;
      env.evt_poller.enabled = 1'b0;
      env.poller.pause();

      // One event waiting
      waiting_key = fresh_key();
      env.lkp_drv.add_script(waiting_key, 4'd3);
      level_wait(16, 5, 1);

      for (int offset = 0; offset <= last; offset++) begin
        env.evt_poller.read_head(found, head, info_cycle, ok);
        dem_log::check(found && head.key == waiting_key,
            $sformatf("%s: head event is %s", name, dem_scoreboard::evt_text(head)));

        // A new miss, then the pop at the offset from its acceptance
        key = fresh_key();
        env.lkp_drv.add_script(key, 4'd3);
        env.lkp_drv.wait_script();
        base = env.sys.cycle;
        dropped = 1'b0;
        fork
          write_at(base + 64'(offset), REG_EVT_POP, 32'h0, pop_edge, resp);
          repeat (offset + 200) begin
            @(posedge env.sys.clk);
            if (env.sys.irq !== 1'b1) dropped = 1'b1;
          end
        join
        dem_log::check(resp == AXI_OKAY, $sformatf("%s: EVT_POP answered %0d", name, resp));
        env.evt_poller.deliver(head, info_cycle);

        // Both took effect: one event left, the new key's
        dem_log::check(!(dropped && kept_full), $sformatf(
            "%s: the queue emptied with the pop %0d cycles after the miss, not with earlier ones",
            name, offset));
        if (!dropped && dropped_before) begin
          $display("%s: the pop %0d cycles after the miss met the push", name, offset);
          meetings++;
        end
        if (!dropped) kept_full = 1'b1;
        dropped_before = dropped;
        levels(value);
        dem_log::check(value[20:16] == 1, $sformatf(
            "%s: pop at %0d cycles after the miss: %0d events left, expected 1", name, offset,
            value[20:16]));
        waiting_key = key;
      end

      // The last event is popped normally
      env.evt_poller.enabled = 1'b1;
      env.poller.enabled = 1'b1;
      env.wait_cycles(200);
      levels(value);
      dem_log::check(value[20:16] == 0, $sformatf("%s: LEVELS reads %h at the end", name, value));
      dem_log::check(env.evt_poller.count == 64'(last + 2), $sformatf(
          "%s: %0d events for %0d learned keys", name, env.evt_poller.count, last + 2));
      env.sw.write_ok(REG_IRQ_ENABLE, 32'h0);
      expect_meetings("an event push and EVT_POP");
    endtask
  endclass

  // A rewrite of a profile's default action while its keys are pending. Sixteen
  // new keys miss back to back under one profile, and the low word of its
  // action is rewritten at an offset swept over one insert period. In number
  // order the keys must take the old action and then the new one, switching
  // once. Which of the two an insert issued in the cycle of the write takes
  // is left open, so the scoreboard takes the action a key is then seen with.
  class dem_test_meet_profile_rewrite extends dem_meet_test;
    function new();
      super.new("meet_profile_rewrite");
      max_cycles = 1_500_000;
    endfunction

    task run_learn();
      dem_key_t keys[$];
      dem_action_t old_action;
      dem_action_t new_action;
      dem_action_t choices[$];
      dem_evt_t evt;
      dem_cmd_t c;
      dem_cpl_t cpl;
      longint unsigned base;
      longint unsigned write_edge;
      bit [1:0] resp;
      bit ok;
      int profile;
      int last;
      int old_count;
      int most_old;
      int fewest_old;
      bit [15:0] seqs[$];
      bit is_new[$];
      int order[$];

      last = int'(arg("LAST", 48));
      profile = 5;
      most_old = 0;
      fewest_old = DEM_LEARN_CAM_ENTRIES;
      env.lkp_drv.valid_percent = 0;
      env.lkp_drv.enabled = 1'b1;
      env.evt_poller.enabled = 1'b1;

      for (int offset = 0; offset <= last; offset++) begin
        old_action = env.rng.action();
        new_action = old_action ^ dem_action_t'(env.rng.next() | 64'h0000_0001_0000_0001);
        env.sw.set_profile(profile, 1'b1, old_action);
        actions[profile] = old_action;
        choices = '{old_action, new_action};
        env.sb.learn_action_choices(profile, choices);

        // The low word is only staged, so the timed write below is the top
        // word's, which commits both
        env.sw.write_ok(REG_LRN_PROFILE + 12'(16 * profile + 4), 32'(new_action));

        // Sixteen misses, then the rewrite
        keys = {};
        for (int i = 0; i < DEM_LEARN_CAM_ENTRIES; i++) begin
          keys.push_back(fresh_key());
          env.lkp_drv.add_script(keys[i], 4'(profile));
        end
        env.lkp_drv.wait_script();
        base = env.sys.cycle;
        env.evt_poller.pause();
        env.poller.pause();
        write_at(base + 64'(offset), REG_LRN_PROFILE + 12'(16 * profile + 4 * DEM_ACTION_WORDS),
                 32'(new_action >> (32 * (DEM_ACTION_WORDS - 1))), write_edge, resp);
        dem_log::check(resp == AXI_OKAY, $sformatf("%s: LRN_ACTION write answered %0d", name,
            resp));

        // The same commit again through the software layer, which keeps its
        // copy of the profile and tells the scoreboard
        env.sw.write_ok(REG_LRN_PROFILE + 12'(16 * profile + 4 * DEM_ACTION_WORDS),
                        32'(new_action >> (32 * (DEM_ACTION_WORDS - 1))));
        env.evt_poller.enabled = 1'b1;
        env.poller.enabled = 1'b1;

        foreach (keys[i]) begin
          wait_event_of(keys[i], 1, 20_000, ok);
          dem_log::check(ok, $sformatf("%s: key %0d of the burst not learned", name, i));
        end

        // Actions in number order
        seqs = {};
        is_new = {};
        foreach (keys[i]) begin
          void'(find_event(keys[i], evt));
          c = make_cmd(DEM_OP_SEARCH, keys[i]);
          expect_status(c, DEM_ST_HIT, cpl);
          dem_log::check(cpl.action == old_action || cpl.action == new_action, $sformatf(
              "%s: key %0d learned with action %h, profile had %h then %h", name, i, cpl.action,
              old_action, new_action));
          seqs.push_back(evt.seq);
          is_new.push_back(cpl.action == new_action);
        end
        order = {};
        foreach (keys[i]) order.push_back(i);
        order.sort() with (16'(seqs[item] - seqs[0]));
        old_count = 0;
        foreach (order[i]) begin
          if (!is_new[order[i]]) begin
            dem_log::check(old_count == i, $sformatf(
                "%s: rewrite at offset %0d: a key numbered %0d took the old action after a new one",
                name, offset, seqs[order[i]]));
            old_count++;
          end
        end
        $display("%s: rewrite at edge %0d, %0d after the last miss: %0d keys old, %0d new", name,
            write_edge, offset, old_count, DEM_LEARN_CAM_ENTRIES - old_count);
        // The slot phase at the rewrite is not visible at the ports, so the
        // split is not required to grow with the offset
        if (old_count > most_old) most_old = old_count;
        if (old_count < fewest_old) fewest_old = old_count;
        choices = {};
        env.sb.learn_action_choices(profile, choices);

        // The burst is deleted, so the table stays small
        foreach (keys[i]) begin
          c = make_cmd(DEM_OP_DELETE, keys[i]);
          expect_status(c, DEM_ST_OK, cpl);
        end
      end
      dem_log::check(most_old > 0, $sformatf("%s: no key took the old action at any offset", name));
      dem_log::check(fewest_old < DEM_LEARN_CAM_ENTRIES, $sformatf(
          "%s: no key took the new action at any offset", name));
    endtask
  endclass

  // Reset while learning, with pending keys, waiting events and a learn insert
  // in flight (in the host build, with commands and lookups in flight), then an
  // AXI write, an AXI read and a lookup offered from edge 1, so each is taken at
  // the first edge the interface specification allows.
  class dem_test_meet_reset_learning extends dem_meet_test;
    function new();
      super.new("meet_reset_learning");
      max_cycles = 1_500_000;
    endfunction

    task run();
      dem_key_t keys[$];
      dem_cmd_t c;
      dem_cpl_t cpl;
      longint unsigned edge_one;
      longint unsigned write_edge;
      longint unsigned read_edge;
      longint unsigned lookup_edge;
      bit [31:0] value;
      bit [31:0] read_value;
      bit [1:0] write_resp;
      bit [1:0] read_resp;
      bit [1:0] resp;
      int rounds;

      rounds = int'(arg("ROUNDS", 6));
      env.lkp_drv.valid_percent = 0;
      env.lkp_drv.enabled = 1'b1;
      for (int round = 0; round < rounds; round++) begin
        keys = {};
        if (DEM_LEARN != 0) begin
          enable_profile(6);
          env.evt_poller.pause();
          for (int i = 0; i < DEM_LEARN_CAM_ENTRIES + 8; i++) begin
            keys.push_back(fresh_key());
            env.lkp_drv.add_script(keys[i], 4'd6);
          end
          env.lkp_drv.wait_script();

          // Events waiting and keys still pending; reset a few cycles on
          level_wait(16, 5, 2);
          env.wait_cycles(env.rng.below(40));
          levels(value);
          dem_log::check(value[20:16] > 0 && int'(value[20:16]) < DEM_LEARN_CAM_ENTRIES, $sformatf(
              "%s: LEVELS reads %h before the reset", name, value));
        end else begin
          for (int i = 0; i < 6; i++) begin
            c = make_cmd(DEM_OP_INSERT, env.rng.key(), env.rng.action());
            keys.push_back(c.key);
            env.sw.submit(c, resp);
          end
          foreach (keys[i]) env.lkp_drv.add_script(keys[i], 4'd0);
          env.wait_cycles(env.rng.below(20));
        end
        env.poller.pause();
        env.evt_poller.pause();
        env.lkp_drv.enabled = 1'b0;
        reset_to_edge_one(env.rng.range(1, 8), edge_one);
        env.lkp_drv.script = {};

        // Offered from edge 2, taken at edge 3 (AXI) and 2^B + 5 (lookup)
        env.lkp_drv.add_script(keys[0], 4'd6);
        env.lkp_drv.enabled = 1'b1;
        fork
          write_at(edge_one, REG_IRQ_ENABLE, 32'h5, write_edge, write_resp);
          read_at(edge_one, REG_LEVELS, read_edge, read_value, read_resp);
          begin
            do @(posedge env.sys.clk);
            while (!(env.lkp_drv.vif.valid === 1'b1 && env.lkp_drv.vif.ready === 1'b1));
            lookup_edge = env.sys.cycle;
          end
        join
        dem_log::check(write_edge == edge_one + 2 && read_edge == edge_one + 2, $sformatf(
            "%s: write taken at edge %0d, read at %0d, expected edge 3 (%0d)", name, write_edge,
            read_edge, edge_one + 2));
        dem_log::check(lookup_edge == edge_one + 64'(DEM_BUCKETS) + 4, $sformatf(
            "%s: lookup taken at edge %0d, expected edge 2^B + 5 (%0d)", name, lookup_edge,
            edge_one + 64'(DEM_BUCKETS) + 4));
        dem_log::check(write_resp == AXI_OKAY && read_resp == AXI_OKAY && read_value == 0,
            $sformatf("%s: after reset write answered %0d, LEVELS read %h (%0d)", name,
            write_resp, read_value, read_resp));
        read_reg(REG_IRQ_ENABLE, value);
        dem_log::check(value == 32'h5, $sformatf("%s: IRQ_ENABLE reads %h after the first write",
            name, value));
        env.sw.write_ok(REG_IRQ_ENABLE, 32'h0);
        env.poller.enabled = 1'b1;

        // Nothing from before the reset survives: no event, no key
        env.wait_cycles(300);
        levels(value);
        dem_log::check(value == 0, $sformatf("%s: LEVELS reads %h after the reset", name, value));
        read_reg(REG_SEQ, value);
        dem_log::check(value == 0, $sformatf("%s: SEQ reads %h after the reset", name, value));
        c = make_cmd(DEM_OP_SEARCH, keys[1]);
        expect_status(c, DEM_ST_MISS, cpl);

        // A key pending before the reset is learned again
        if (DEM_LEARN != 0) begin
          dem_evt_t evt;
          enable_profile(6);
          env.evt_poller.enabled = 1'b1;
          learn_and_check(keys[2], 6, 2, DEM_ST_OK, evt);
        end
      end
    endtask
  endclass

  // Back-to-back SEARCH commands with the command queue kept non-empty. Every
  // SEARCH takes one pipeline slot, seen at the port as one cycle with
  // lkp_ready low, so the slot spacing gives the rate: one SEARCH every 16
  // cycles, sustained over the commands measured.
  class dem_test_search_rate extends dem_meet_test;
    localparam int PERIOD = 16;

    function new();
      super.new("search_rate");
      max_cycles = 1_000_000;
    endfunction

    task run();
      dem_cmd_t c;
      bit [1:0] resp;
      bit [31:0] seq_before;
      bit [31:0] seq_after;
      bit [31:0] value;
      longint unsigned slots[$];
      longint unsigned span;
      int unsigned count;
      int unsigned warmup;
      int unsigned longer;
      int unsigned gap;
      int unsigned max_gap;
      bit sending;

      count = arg("COUNT", 2000);
      warmup = 16;
      env.axi.set_pace(0, 100);
      env.poller.read_all = 1'b0;
      env.poller.max_gap = 0;
      env.sw.retry_refused = 1'b0;
      read_reg(REG_SEQ, seq_before);

      // Doorbells of one staged descriptor keep eight commands outstanding, so the
      // queue never refuses one and never runs dry while completions are popped
      c = make_cmd(DEM_OP_SEARCH, env.rng.key());
      c.tag = env.sw.new_tag();
      sending = 1'b1;
      fork
        begin
          for (int i = 0; i < int'(count + warmup); i++) begin
            while (env.sw.doorbells - env.poller.count >= 64'(DEM_CMDQ_DEPTH)) @(posedge env.sys.clk);
            env.sw.submit_as(c, resp);
            dem_log::check(resp == AXI_OKAY, $sformatf("%s: doorbell %0d refused", name, i));
          end
          env.drain();
          sending = 1'b0;
        end
        begin
          while (sending) begin
            @(posedge env.sys.clk);
            if (env.lkp_drv.vif.ready !== 1'b1) slots.push_back(env.sys.cycle);
          end
        end
      join
      read_reg(REG_SEQ, seq_after);
      dem_log::check(16'(seq_after - seq_before) == 16'(count + warmup), $sformatf(
          "%s: SEQ moved by %0d for %0d SEARCH commands", name, 16'(seq_after - seq_before),
          count + warmup));
      read_reg(REG_CNT_REFUSED, value);
      dem_log::check(value == 0, $sformatf("%s: %0d doorbells refused", name, value));

      // Slots of the measured commands, after the queue has filled
      if (slots.size() < warmup + count) begin
        dem_log::error($sformatf("%s: %0d slots seen for %0d commands", name, slots.size(),
            count + warmup));
        return;
      end
      longer = 0;
      max_gap = 0;
      for (int i = int'(warmup) + 1; i < int'(warmup + count); i++) begin
        gap = int'(slots[i] - slots[i-1]);
        if (gap > max_gap) max_gap = gap;
        if (gap > PERIOD) longer++;
      end
      span = slots[warmup+count-1] - slots[warmup];
      $display("%s: %0d SEARCH commands in %0d cycles (%.2f per command), longest gap %0d, %0d gaps over %0d",
          name, count, span, real'(span) / real'(count - 1), max_gap, longer, PERIOD);
      dem_log::check(span <= 64'(PERIOD) * 64'(count - 1) && longer == 0, $sformatf(
          "%s: %0d SEARCH commands took %0d cycles, expected one every %0d", name, count, span,
          PERIOD));
    endtask
  endclass

  function automatic dem_test make_meet_test(string name);
    dem_test_meet_doorbell_full doorbell_full;
    dem_test_meet_w1c_error w1c_error;
    dem_test_meet_cpl_read_pop cpl_read_pop;
    dem_test_meet_evt_push_pop evt_push_pop;
    dem_test_meet_profile_rewrite profile_rewrite;
    dem_test_meet_reset_learning reset_learning;
    dem_test_search_rate search_rate;
    case (name)
      "meet_doorbell_full": begin
        doorbell_full = new();
        return doorbell_full;
      end
      "meet_w1c_error": begin
        w1c_error = new();
        return w1c_error;
      end
      "meet_cpl_read_pop": begin
        cpl_read_pop = new();
        return cpl_read_pop;
      end
      "meet_evt_push_pop": begin
        evt_push_pop = new();
        return evt_push_pop;
      end
      "meet_profile_rewrite": begin
        profile_rewrite = new();
        return profile_rewrite;
      end
      "meet_reset_learning": begin
        reset_learning = new();
        return reset_learning;
      end
      "search_rate": begin
        search_rate = new();
        return search_rate;
      end
      default: return null;
    endcase
  endfunction
