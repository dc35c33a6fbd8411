// Checks completions, learn events and lookup results against the reference model
class dem_scoreboard;

  dem_model model;

  int unsigned completions_checked;
  int unsigned events_checked;
  int unsigned lookups_checked;
  int unsigned moves_replayed;
  int unsigned lookups_dropped;
  int unsigned walk_starts;
  int unsigned learns_before_walk_start;
  int unsigned learns_after_walk_start;
  int unsigned errors;

  // Self-tests that feed a wrong report set this, so the error is counted but not raised
  bit expect_errors;

  // Learn profiles as software last wrote them. An enable bit is set here
  // before its write is issued and cleared only once the write is answered,
  // so the mask never misses a profile the block may be using.
  bit [DEM_PROFILES-1:0] profile_enabled;
  dem_action_t profile_action[DEM_PROFILES];
  bit learning_armed;

  // A completion or event read but not yet applied. Its number is the
  // sequence number unwrapped against the model's count of operations.
  typedef struct {
    dem_cpl_t cpl;
    dem_evt_t evt;
    longint number;
    longint cycle;
  } report_t;

  // Doorbelled commands the model has not run yet, oldest first
  local dem_cmd_t commands[$];
  local longint command_cycles[$];

  // Reports waiting for their turn, each stream in the order it was read
  local report_t completions[$];
  local report_t events[$];

  // Numbered completions not yet applied, and what each stream has shown
  local report_t completion_marks[$];
  local longint completion_top;
  local longint event_top;
  local longint event_empty_cycle;

  // SEQ reads: no result seen before cycle can depend on an operation past number
  local report_t horizons[$];
  local longint covered_cycle;

  // Profiles under which each key has missed
  local bit [DEM_PROFILES-1:0] learnable[dem_key_t];

  // Actions a learn insert may have read from a profile being rewritten, and
  // learned keys whose action is one of them until a hit shows which
  local dem_action_t action_choices[DEM_PROFILES][$];
  local dem_action_t open_actions[dem_key_t][$];

  // Numbers of the latest walk start and the latest learn insert
  local longint walk_start_number;
  local longint learn_number;

  // Lookups accepted with no result yet, and results whose window is still open
  local dem_lookup_t in_flight[$];
  local dem_lookup_t waiting[$];

  // Operations applied before the completions read in the latest completion cycle
  local longint completion_cycle;
  local longint unsigned count_before_cycle;

  local int unsigned resolved_since_prune;

  function new(dem_model table_model);
    model = table_model;
    completions_checked = 0;
    events_checked = 0;
    lookups_checked = 0;
    moves_replayed = 0;
    lookups_dropped = 0;
    walk_starts = 0;
    learns_before_walk_start = 0;
    learns_after_walk_start = 0;
    errors = 0;
    expect_errors = 1'b0;
    resolved_since_prune = 0;
    clear();
  endfunction

  local function void clear();
    commands.delete();
    command_cycles.delete();
    completions.delete();
    events.delete();
    completion_marks.delete();
    horizons.delete();
    learnable.delete();
    foreach (action_choices[p]) action_choices[p].delete();
    open_actions.delete();
    in_flight.delete();
    waiting.delete();
    completion_top = 0;
    event_top = 0;
    event_empty_cycle = -1;
    covered_cycle = -1;
    walk_start_number = -1;
    learn_number = -1;
    completion_cycle = -1;
    count_before_cycle = 0;
    profile_enabled = '0;
    foreach (profile_action[p]) profile_action[p] = '0;
    learning_armed = 1'b0;
  endfunction

  // DUT reset. Results already seen are checked if their window is closed.
  // Everything else dies with the DUT state and is counted as dropped.
  function void reset();
    try_resolve();
    if (waiting.size() + in_flight.size() + commands.size() + completions.size() +
        events.size() > 0) begin
      $display("dem_scoreboard: reset drops %0d lookups, %0d commands and %0d reports",
               waiting.size() + in_flight.size(), commands.size(),
               completions.size() + events.size());
    end
    lookups_dropped += waiting.size() + in_flight.size();
    model.reset();
    clear();
  endfunction

  // Learn profiles

  function void profile_enabling(int profile);
    profile_enabled[profile] = 1'b1;
  endfunction

  function void profile_written(int profile, bit enable, dem_action_t action);
    profile_enabled[profile] = enable;
    profile_action[profile] = action;
  endfunction

  // While choices is not empty, a learn insert under profile may have read
  // any of them, and its key takes the first until a hit shows its action
  function void learn_action_choices(int profile, dem_action_t choices[$]);
    action_choices[profile] = choices;
  endfunction

  // A hit on a key learned with an open action settles it if the action is one of the choices
  local function void settle_action(dem_key_t key, bit hit, dem_action_t action);
    if (!open_actions.exists(key) || !hit) return;
    for (int i = 0; i < open_actions[key].size(); i++) begin
      if (open_actions[key][i] == action) begin
        model.settle_action(key, action);
        break;
      end
    end
    open_actions.delete(key);
  endfunction

  // Reports

  // The cycle is that of the doorbell write, from its AW and W acceptance up to
  // its first bvalid. Results passed in before this call are checked as if the
  // command came after them, so a doorbell held back by bready must still be
  // reported before the lookups it can reach return.
  function void doorbell(dem_cmd_t c, longint cycle);
    commands.push_back(c);
    command_cycles.push_back(cycle);
    advance();
  endfunction

  // The cycle is that of the CPL_INFO read
  function void completion(dem_cpl_t got, longint cycle);
    report_t report;
    if (cycle != completion_cycle) begin
      completion_cycle = cycle;
      count_before_cycle = model.applied();
    end
    report = '{default: '0};
    report.cpl = got;
    report.cycle = cycle;
    if (got.status != DEM_ST_BADCMD && got.status != DEM_ST_BADARG) begin
      report.number = unwrap(got.seq);
      if (report.number <= completion_top) begin
        error($sformatf("completion numbered %0d after one numbered %0d: %s", got.seq,
                        16'(completion_top), cpl_text(got)));
      end else begin
        completion_top = report.number;
      end
      completion_marks.push_back(report);
    end
    completions.push_back(report);
    advance();
  endfunction

  // The cycle is that of the EVT_INFO read
  function void event_read(dem_evt_t got, longint cycle);
    report_t report;
    report = '{default: '0};
    report.evt = got;
    report.cycle = cycle;
    report.number = unwrap(got.seq);
    if (report.number <= event_top) begin
      error($sformatf("event numbered %0d after one numbered %0d: %s", got.seq, 16'(event_top),
                      evt_text(got)));
    end else begin
      event_top = report.number;
    end
    events.push_back(report);
    advance();
  endfunction

  // An EVT_INFO read begun at cycle found the queue empty
  function void events_empty(longint cycle);
    if (cycle > event_empty_cycle) event_empty_cycle = cycle;
    advance();
  endfunction

  // A SEQ read begun at cycle returned value
  function void seq_read(bit [15:0] value, longint cycle);
    report_t report;
    report = '{default: '0};
    report.number = unwrap(value);
    report.cycle = cycle;
    horizons.push_back(report);
    try_resolve();
  endfunction

  function void lookup_accepted(bit [DEM_KEY_BITS-1:0] key, bit [15:0] tag, longint cycle);
    dem_lookup_t lookup;
    if (profile_enabled != '0) learning_armed = 1'b1;
    lookup = '{default: '0};
    lookup.key = key;
    lookup.tag = tag;
    lookup.accepted = cycle;
    lookup.first = (cycle > completion_cycle) ? model.applied() : count_before_cycle;
    in_flight.push_back(lookup);
  endfunction

  function void lookup_result(dem_res_t got, longint cycle);
    dem_lookup_t lookup;
    int profile;
    if (in_flight.size() == 0) begin
      error($sformatf("result with no lookup in flight: %s", res_text(got)));
      return;
    end
    lookup = in_flight.pop_front();
    if (got.tag != lookup.tag) begin
      error($sformatf("result tag %h for the lookup accepted with tag %h at cycle %0d", got.tag,
                      lookup.tag, lookup.accepted));
    end
    if (cycle - lookup.accepted != longint'(DEM_RESULT_DELAY)) begin
      error($sformatf("result of the lookup accepted at cycle %0d came at cycle %0d, expected %0d",
                      lookup.accepted, cycle, lookup.accepted + longint'(DEM_RESULT_DELAY)));
    end
    profile = int'(lookup.tag[15:12]);
    if (!got.hit && profile_enabled[profile]) begin
      if (!learnable.exists(lookup.key)) learnable[lookup.key] = '0;
      learnable[lookup.key][profile] = 1'b1;
    end
    lookup.got = got;
    lookup.result_cycle = cycle;
    waiting.push_back(lookup);
    try_resolve();
  endfunction

  // Nothing read is left to apply and every result seen is checked
  function bit settled();
    return completions.size() == 0 && events.size() == 0 && waiting.size() == 0;
  endfunction

  function int unsigned backlog();
    return completions.size() + events.size();
  endfunction

  function void final_check();
    if (in_flight.size() > 0) begin
      error($sformatf("%0d accepted lookups returned no result", in_flight.size()));
      in_flight.delete();
    end
    foreach (commands[i]) begin
      error($sformatf("command doorbelled at cycle %0d never completed: %s", command_cycles[i],
                      cmd_text(commands[i])));
    end
    foreach (completions[i]) begin
      error($sformatf("completion never placed in sequence: %s", cpl_text(completions[i].cpl)));
    end
    foreach (events[i]) begin
      error($sformatf("event never placed in sequence: %s", evt_text(events[i].evt)));
    end

    // Moves after the last completion read cannot be seen, so the open
    // windows are stretched over every move the walk could still make.
    if (model.walk_running()) begin
      error($sformatf("REHASH of way %0d never completed", model.migration_from()));
      if (commands.size() == 0) while (model.replay_move());
    end
    try_resolve();
    if (waiting.size() > 0) begin
      error($sformatf("%0d lookups left unresolved", waiting.size()));
    end
    $display("dem_scoreboard: %0d completions checked, %0d lookups checked, %0d errors",
             completions_checked, lookups_checked, errors);
    $display("dem_scoreboard: %0d moves replayed, %0d lookups dropped at reset", moves_replayed,
             lookups_dropped);
    if (learning_armed || events_checked > 0) begin
      $display("dem_scoreboard: %0d learn events checked, %0d numbered just before a walk start and %0d just after",
               events_checked, learns_before_walk_start, learns_after_walk_start);
    end
  endfunction

  // Sequence order

  // Reports are applied strictly in sequence-number order. The next number N
  // is taken by the head completion or the head event if either carries it.
  // With a REHASH that starts or resumes a walk at the head of the queue, N is
  // its start as soon as no event can hold N; the walk's completion later
  // gives that number back.
  // Otherwise N is a migration move only when nothing else can hold it:
  //   - no completion, because one numbered above N has been read (completions
  //     leave in number order);
  //   - no event, because one numbered above N has been read (events leave in
  //     number order), or because an EVT_INFO read begun after the read of a
  //     completion numbered above N found the queue empty (an operation's event
  //     is queued before any later operation's completion), or because no
  //     lookup has been accepted under an enabled profile since reset;
  //   - and the walk can make a move from the model's state after N - 1.
  // Until then N waits, however long that holds up the reports behind it.
  local function void advance();
    longint next;
    bit completion_ready;
    bit walk_end;
    forever begin
      next = longint'(model.applied()) + 1;

      // Head completion: the walk's own, or the oldest command's
      completion_ready = 1'b0;
      walk_end = 1'b0;
      if (completions.size() > 0) begin
        walk_end = is_walk_end(completions[0].cpl);
        completion_ready = walk_end || commands.size() > 0;
      end
      if (completion_ready &&
          (completions[0].number <= next || (!walk_end && unnumbered(completions[0].cpl)))) begin
        apply_completion(walk_end);
        continue;
      end

      if (events.size() > 0 && events[0].number <= next) begin
        apply_event();
        continue;
      end

      if (walk_start_due()) begin
        if (!events_passed(next)) break;
        start_walk();
        continue;
      end

      if (!completions_passed(next) || !events_passed(next)) break;
      if (model.walk_running() && !model.walk_blocked()) begin
        void'(model.replay_move());
        moves_replayed++;
        continue;
      end
      error($sformatf("number %0d was taken by no completion, event or possible move",
                      16'(next)));
      model.skip_number();
    end
    prune_marks();
    try_resolve();
  endfunction

  // Every command ahead of the REHASH has run, and it would start or resume a walk
  local function bit walk_start_due();
    return commands.size() > 0 && model.starts_walk(commands[0]);
  endfunction

  local function void start_walk();
    dem_cpl_t unused;
    if (learn_number == longint'(model.applied())) learns_before_walk_start++;
    resolve_before(command_cycles[0]);
    if (model.execute(commands[0], unused)) begin
      error($sformatf("REHASH gave a completion where it should start a walk: %s",
                      cmd_text(commands[0])));
    end
    void'(commands.pop_front());
    void'(command_cycles.pop_front());
    walk_start_number = longint'(model.applied());
    walk_starts++;
  endfunction

  // A REHASH behind a running walk can only answer BUSY, so OK or STASHFULL is the walk
  local function bit is_walk_end(dem_cpl_t got);
    return model.walk_running() && got.opcode == DEM_OP_REHASH &&
        (got.status == DEM_ST_OK || got.status == DEM_ST_STASHFULL);
  endfunction

  // Refused without a number, by the block or by the model
  local function bit unnumbered(dem_cpl_t got);
    return got.status == DEM_ST_BADCMD || got.status == DEM_ST_BADARG ||
        model.refused(commands[0]);
  endfunction

  local function bit completions_passed(longint number);
    return completion_top > number;
  endfunction

  local function bit events_passed(longint number);
    if (!learning_armed || event_top > number) return 1'b1;
    foreach (completion_marks[i]) begin
      if (completion_marks[i].number > number) return completion_marks[i].cycle < event_empty_cycle;
    end
    return 1'b0;
  endfunction

  local function void prune_marks();
    while (completion_marks.size() > 0 &&
           completion_marks[0].number <= longint'(model.applied())) begin
      void'(completion_marks.pop_front());
    end
  endfunction

  local function longint unwrap(bit [15:0] seq);
    bit [15:0] diff;
    diff = seq - 16'(model.applied());
    return longint'(model.applied()) + longint'($signed(diff));
  endfunction

  local function void apply_completion(bit walk_end);
    report_t report;
    dem_cpl_t expected;
    dem_cmd_t command;
    int index;
    report = completions.pop_front();
    if (walk_end) begin
      if (!model.walk_blocked()) begin
        error($sformatf("REHASH completed while way %0d still had an entry that could move",
                        model.migration_from()));
      end
      expected = model.end_walk();
    end else begin
      // The command unit's own BADCMD or BADARG can overtake the answer of a
      // REHASH just ahead of it
      index = 0;
      if (commands.size() > 1 && report.cpl.tag != commands[0].tag &&
          commands[0].opcode == DEM_OP_REHASH && commands[1].tag == report.cpl.tag &&
          model.refused(commands[1])) begin
        index = 1;
      end
      if (!model.refused(commands[index])) resolve_before(command_cycles[index]);
      command = commands[index];
      if (command.opcode == DEM_OP_SEARCH) begin
        settle_action(command.key, report.cpl.status == DEM_ST_HIT, report.cpl.action);
      end else if (command.opcode == DEM_OP_MODIFY || command.opcode == DEM_OP_DELETE) begin
        open_actions.delete(command.key);
      end
      commands.delete(index);
      command_cycles.delete(index);
      if (!model.execute(command, expected)) begin
        error($sformatf("completion read where the model started a walk: %s",
                        cpl_text(report.cpl)));
      end
    end
    compare_completion(report.cpl, expected);
    completions_checked++;
  endfunction

  local function void apply_event();
    report_t report;
    dem_evt_t got;
    dem_evt_t expected;
    string note;
    report = events.pop_front();
    got = report.evt;
    if (!learnable.exists(got.key) || !learnable[got.key][got.profile]) begin
      error($sformatf("event for a key that never missed under profile %0d: %s", got.profile,
                      evt_text(got)));
    end
    note = "";
    if (walk_start_number == longint'(model.applied())) begin
      learns_after_walk_start++;
      note = " (the learn insert was numbered just after a walk start)";
    end else if (walk_start_due()) begin
      note = " (the learn insert was numbered ahead of a walk start)";
    end
    learn_number = longint'(model.applied()) + 1;
    if (action_choices[got.profile].size() > 0) begin
      expected = model.learn(got.key, int'(got.profile), action_choices[got.profile][0]);
      if (expected.status == DEM_ST_OK || expected.status == DEM_ST_STASHED) begin
        open_actions[got.key] = action_choices[got.profile];
      end
    end else begin
      expected = model.learn(got.key, int'(got.profile), profile_action[got.profile]);
    end
    if (got.status != expected.status || got.seq != expected.seq || got.way != expected.way ||
        got.bucket != expected.bucket || got.slot != expected.slot ||
        got.stash != expected.stash || got.stash_index != expected.stash_index) begin
      error($sformatf("event mismatch%s\n  got      %s\n  expected %s", note, evt_text(got),
                      evt_text(expected)));
    end
    events_checked++;
  endfunction

  // Lookup windows

  // The next operation is a command doorbelled at cycle, so every result seen
  // at or before it has all its possible states applied.
  local function void resolve_before(longint cycle);
    while (waiting.size() > 0 && waiting[0].result_cycle <= cycle) resolve(waiting.pop_front());
  endfunction

  // A SEQ read bounds the operations that any result seen before it began can
  // reflect, because an operation takes its number no later than the slot that
  // makes it visible. With no learning and no moves possible, only pending
  // commands can still change the table.
  local function void try_resolve();
    while (horizons.size() > 0 && horizons[0].number <= longint'(model.applied())) begin
      if (horizons[0].cycle > covered_cycle) covered_cycle = horizons[0].cycle;
      void'(horizons.pop_front());
    end
    while (waiting.size() > 0 && waiting[0].result_cycle <= covered_cycle) begin
      resolve(waiting.pop_front());
    end

    if (learning_armed || completions.size() > 0 || events.size() > 0) return;
    if (model.walk_running() && !model.walk_blocked()) return;
    while (waiting.size() > 0 &&
           (commands.size() == 0 || command_cycles[0] >= waiting[0].result_cycle)) begin
      resolve(waiting.pop_front());
    end
  endfunction

  local function void resolve(dem_lookup_t lookup);
    dem_res_t states[$];
    dem_res_t expected;
    string text;
    bit matched;

    settle_action(lookup.key, lookup.got.hit, lookup.got.action);
    model.states_between(lookup.key, lookup.first, model.applied(), states);
    matched = 1'b0;
    text = "";
    foreach (states[i]) begin
      expected = states[i];
      expected.tag = lookup.tag;
      if (same_result(expected, lookup.got)) matched = 1'b1;
      text = {text, "\n    ", res_text(expected)};
    end
    if (!matched) begin
      error($sformatf("lookup of key %h accepted at cycle %0d got\n    %s\n  expected one of%s",
                      lookup.key, lookup.accepted, res_text(lookup.got), text));
    end
    lookups_checked++;

    resolved_since_prune++;
    if (resolved_since_prune >= 4096) begin
      resolved_since_prune = 0;
      prune();
    end
  endfunction

  // A lookup accepted later in this cycle may still start its window at
  // count_before_cycle, so history is kept from there at least
  local function void prune();
    longint unsigned floor;
    floor = count_before_cycle;
    if (waiting.size() > 0 && waiting[0].first < floor) floor = waiting[0].first;
    if (in_flight.size() > 0 && in_flight[0].first < floor) floor = in_flight[0].first;
    model.prune_history(floor);
  endfunction

  // Comparison and reporting

  local function void error(string message);
    errors++;
    if (expect_errors) $display("dem_scoreboard: expected error: %s", message);
    else $error("dem_scoreboard: %s", message);
  endfunction

  local function bit same_result(dem_res_t a, dem_res_t b);
    return a.hit == b.hit && a.action == b.action && a.way == b.way && a.bucket == b.bucket &&
        a.slot == b.slot && a.stash == b.stash && a.stash_index == b.stash_index &&
        a.tag == b.tag;
  endfunction

  local function void compare_completion(dem_cpl_t got, dem_cpl_t expected);
    if (got.tag != expected.tag || got.opcode != expected.opcode ||
        got.status != expected.status || got.seq != expected.seq || got.way != expected.way ||
        got.bucket != expected.bucket || got.slot != expected.slot ||
        got.stash != expected.stash || got.stash_index != expected.stash_index ||
        got.action != expected.action || got.moves != expected.moves ||
        got.walk_seq != expected.walk_seq) begin
      error($sformatf("completion mismatch\n  got      %s\n  expected %s", cpl_text(got),
                      cpl_text(expected)));
    end
  endfunction

  static function string cpl_text(dem_cpl_t c);
    return $sformatf(
        "tag %h op %0d status %0d seq %0d way %0d bucket %h slot %0d stash %0d/%0d action %h moves %0d walk %0d",
        c.tag, c.opcode, c.status, c.seq, c.way, c.bucket, c.slot, c.stash, c.stash_index,
        c.action, c.moves, c.walk_seq);
  endfunction

  static function string evt_text(dem_evt_t e);
    return $sformatf("key %h status %0d profile %0d seq %0d way %0d bucket %h slot %0d stash %0d/%0d",
                     e.key, e.status, e.profile, e.seq, e.way, e.bucket, e.slot, e.stash,
                     e.stash_index);
  endfunction

  static function string res_text(dem_res_t r);
    return $sformatf("hit %0d way %0d bucket %h slot %0d stash %0d/%0d action %h tag %h", r.hit,
                     r.way, r.bucket, r.slot, r.stash, r.stash_index, r.action, r.tag);
  endfunction

  static function string cmd_text(dem_cmd_t c);
    return $sformatf("tag %h op %0d key %h action %h way %0d to %0d", c.tag, c.opcode, c.key,
                     c.action, c.way, c.to);
  endfunction

endclass
