// Reference model self-test with hash vectors, commands and a full migration
module dem_model_selftest;
  import dem_tb_pkg::*;

  dem_model model;
  int faults;
  bit [63:0] random_state;

  function automatic bit [63:0] next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return random_state;
  endfunction

  function automatic dem_key_t random_key();
    dem_key_t key;
    for (int i = 0; i < DEM_KEY_BITS; i += 64) key = dem_key_t'({key, next_random()});
    return key;
  endfunction

  // One call per statement, because Verilator merges two calls of the same
  // function in one expression
  function automatic dem_action_t random_action();
    dem_action_t action;
    for (int i = 0; i < DEM_ACTION_BITS; i += 64) action = dem_action_t'({action, next_random()});
    return action;
  endfunction

  function automatic void fail(string message);
    faults++;
    $error("dem_model_selftest: %s", message);
  endfunction

  function automatic dem_cpl_t run(dem_cmd_t c);
    dem_cpl_t cpl;
    if (!model.execute(c, cpl)) fail($sformatf("opcode %0d gave no completion", c.opcode));
    if (cpl.walk_seq != 0) fail($sformatf("opcode %0d gave walk start %0d", c.opcode, cpl.walk_seq));
    return cpl;
  endfunction

  function automatic dem_cmd_t command(bit [DEM_OPCODE_BITS-1:0] opcode, dem_key_t key,
                                       dem_action_t action);
    dem_cmd_t c;
    c = '{default: '0};
    c.opcode = opcode;
    c.tag = 16'(next_random());
    c.key = key;
    c.action = action;
    return c;
  endfunction

  // Hash vectors

  task automatic check_vectors(string path);
    int fd;
    string line;
    string word;
    int fields;
    int lines;
    int vectors;
    int way;
    int degree;
    bit [31:0] poly;
    bit [31:0] init;
    bit [31:0] xorout;
    int reflect;
    bit zlib_seen;
    dem_key_t key;
    bit [31:0] want_crc;
    bit [31:0] want_bucket;
    bit [31:0] want_digest;
    bit [31:0] got_crc;
    int got_bucket;
    bit [DEM_DIGEST_BITS-1:0] got_digest;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    lines = 0;
    vectors = 0;
    way = -1;
    zlib_seen = 1'b0;
    while ($fgets(line, fd) > 0) begin
      lines++;
      word = "";
      if ($sscanf(line, "%s", word) < 1 || word.len() == 0 || word[0] == "#") continue;

      if (word == "cfg") begin
        fields = $sscanf(line, "%s %d %h %h %h %d", word, degree, poly, init, xorout, reflect);
        if (fields != 6) begin
          fail($sformatf("%s:%0d: unreadable cfg line", path, lines));
          way = -1;
          continue;
        end
        way = (way + 1) % DEM_WAYS;
        model.set_config(way, degree, poly, init, xorout, reflect[0]);
        if (degree == 32 && poly == 32'h04C1_1DB7 && init == 32'hFFFF_FFFF &&
            xorout == 32'hFFFF_FFFF && reflect == 1) begin
          zlib_seen = 1'b1;
        end
      end else if (word == "key") begin
        fields = $sscanf(line, "%s %h %h %h %h", word, key, want_crc, want_bucket, want_digest);
        if (fields != 5 || way < 0) begin
          fail($sformatf("%s:%0d: unreadable key line or no cfg before it", path, lines));
          continue;
        end
        got_crc = model.crc(way, key);
        model.hash(way, key, got_bucket, got_digest);
        if (got_crc != want_crc || got_bucket != int'(want_bucket) ||
            got_digest != want_digest[DEM_DIGEST_BITS-1:0]) begin
          fail($sformatf("%s:%0d: crc %h bucket %0h digest %h, expected %h %0h %0h", path, lines,
                         got_crc, got_bucket, got_digest, want_crc, want_bucket, want_digest));
        end
        vectors++;
      end else begin
        fail($sformatf("%s:%0d: unknown line '%s'", path, lines, word));
      end
    end
    $fclose(fd);
    if (vectors == 0) fail($sformatf("%s holds no vectors", path));
    if (!zlib_seen) fail($sformatf("%s has no vectors for the zlib configuration", path));
    $display("dem_model_selftest: %0d hash vectors from %s", vectors, path);
  endtask

  // Commands on random keys against a plain shadow table

  task automatic check_commands(int count);
    dem_action_t shadow[dem_key_t];
    dem_key_t keys[$];
    dem_key_t key;
    dem_cmd_t c;
    dem_cpl_t cpl;
    dem_res_t result;
    int unsigned expected_seq;
    int choice;
    int pick;

    model.reset();
    expected_seq = 0;

    // Refused commands take no number
    c = command(4'd0, '0, '0);
    cpl = run(c);
    if (cpl.status != DEM_ST_BADCMD || cpl.seq != 0) fail("opcode 0 not refused with BADCMD");
    c = command(4'd9, '0, '0);
    cpl = run(c);
    if (cpl.status != DEM_ST_BADCMD || cpl.seq != 0) fail("opcode 9 not refused with BADCMD");
    c = command(DEM_OP_LOADPOLY, '0, '0);
    c.way = 3'(DEM_WAYS - 1);
    c.degree = 6'(DEM_MIN_DEGREE - 1);
    cpl = run(c);
    if (cpl.status != DEM_ST_BADARG || cpl.seq != 0) fail("LOADPOLY degree not refused");
    c.way = 3'(DEM_WAYS - 2);
    c.degree = 6'd32;
    cpl = run(c);
    expected_seq++;
    if (cpl.status != DEM_ST_BUSY || cpl.seq != 16'(expected_seq)) fail("LOADPOLY of an active way");
    c = command(DEM_OP_REHASH, '0, '0);
    c.way = 3'(DEM_WAYS - 1);
    c.to = 3'd0;
    cpl = run(c);
    if (cpl.status != DEM_ST_BADARG || cpl.seq != 0) fail("REHASH from the spare");
    c.way = 3'd1;
    c.to = 3'd1;
    cpl = run(c);
    if (cpl.status != DEM_ST_BADARG || cpl.seq != 0) fail("REHASH to its own way");

    for (int i = 0; i < count; i++) begin
      choice = int'(next_random() % 8);
      if (keys.size() == 0 || choice < 3) key = random_key();
      else begin
        pick = int'(next_random() % 64'(keys.size()));
        key = keys[pick];
      end
      case (choice)
        0, 3, 4: c = command(DEM_OP_INSERT, key, random_action());
        1, 5: c = command(DEM_OP_SEARCH, key, '0);
        2, 6: c = command(DEM_OP_DELETE, key, '0);
        default: c = command(DEM_OP_MODIFY, key, random_action());
      endcase
      cpl = run(c);
      expected_seq++;
      if (cpl.seq != 16'(expected_seq) || cpl.tag != c.tag || cpl.opcode != c.opcode) begin
        fail($sformatf("command %0d: seq %0d tag %h op %0d", i, cpl.seq, cpl.tag, cpl.opcode));
      end
      result = model.lookup(key);
      case (c.opcode)
        DEM_OP_INSERT: begin
          if (shadow.exists(key)) begin
            if (cpl.status != DEM_ST_EXISTS) fail("INSERT of a present key");
          end else if (cpl.status == DEM_ST_OK || cpl.status == DEM_ST_STASHED) begin
            shadow[key] = c.action;
            keys.push_back(key);
            if (cpl.stash != (cpl.status == DEM_ST_STASHED)) fail("INSERT location");
          end else begin
            fail($sformatf("INSERT status %0d", cpl.status));
          end
        end
        DEM_OP_SEARCH: begin
          if (shadow.exists(key) != (cpl.status == DEM_ST_HIT)) fail("SEARCH status");
          if (shadow.exists(key) && cpl.action != shadow[key]) fail("SEARCH action");
        end
        DEM_OP_DELETE: begin
          if (shadow.exists(key) != (cpl.status == DEM_ST_OK)) fail("DELETE status");
          shadow.delete(key);
        end
        default: begin
          if (shadow.exists(key) != (cpl.status == DEM_ST_OK)) fail("MODIFY status");
          if (shadow.exists(key)) shadow[key] = c.action;
        end
      endcase
      if (shadow.exists(key) != result.hit ||
          (result.hit && result.action != shadow[key])) begin
        fail($sformatf("command %0d: lookup disagrees with the shadow table", i));
      end
      if (cpl.status != DEM_ST_HIT && cpl.action != '0) fail("action given without HIT");
    end
    if (model.entries() != shadow.num()) fail("entry count disagrees with the shadow table");
    faults += model.check_invariants();
  endtask

  // A loaded table moved into the spare under a new polynomial

  task automatic check_migration(int count);
    dem_action_t shadow[dem_key_t];
    dem_key_t key;
    dem_cmd_t c;
    dem_cpl_t cpl;
    int unsigned from_entries;
    int unsigned moves;
    int unsigned start_seq;
    int spare;
    int from;

    model.reset();
    for (int i = 0; i < count; i++) begin
      key = random_key();
      c = command(DEM_OP_INSERT, key, random_action());
      cpl = run(c);
      if (cpl.status == DEM_ST_OK || cpl.status == DEM_ST_STASHED) shadow[key] = c.action;
    end
    spare = model.spare_way();
    from = 1;
    from_entries = model.way_count(from);

    c = command(DEM_OP_LOADPOLY, '0, '0);
    c.way = 3'(spare);
    c.degree = 6'd32;
    c.poly = 32'h741B_8CD7;
    c.init = 32'hFFFF_FFFF;
    c.xorout = 32'h0000_0000;
    c.reflect = 1'b0;
    cpl = run(c);
    if (cpl.status != DEM_ST_OK) fail($sformatf("LOADPOLY of the spare: status %0d", cpl.status));

    c = command(DEM_OP_REHASH, '0, '0);
    c.way = 3'(from);
    c.to = 3'(spare);
    start_seq = model.seq() + 1;
    if (model.execute(c, cpl)) fail("REHASH did not start a walk");
    if (model.seq() != start_seq || model.walk_start_seq() != 16'(start_seq)) begin
      fail($sformatf("walk start took number %0d, expected %0d", model.seq(), start_seq));
    end

    // A second REHASH during the walk
    cpl = run(c);
    if (cpl.status != DEM_ST_BUSY) fail("REHASH during a walk not BUSY");
    c.opcode = DEM_OP_LOADPOLY;
    c.way = 3'(spare);
    c.degree = 6'd32;
    cpl = run(c);
    if (cpl.status != DEM_ST_BUSY) fail("LOADPOLY during a walk not BUSY");

    moves = 0;
    while (model.replay_move()) moves++;
    if (!model.walk_blocked()) fail("walk stopped while a move was possible");
    cpl = model.end_walk();
    if (cpl.status != DEM_ST_OK || cpl.moves != moves || moves != from_entries) begin
      fail($sformatf("REHASH status %0d moves %0d, replayed %0d of %0d", cpl.status, cpl.moves,
                     moves, from_entries));
    end
    if (model.spare_way() != from || !model.is_active(spare)) fail("roles not swapped");
    if (cpl.seq != 16'(model.seq()) || cpl.seq != 16'(start_seq + 2 + moves + 1)) begin
      fail($sformatf("REHASH completion seq %0d after a start numbered %0d and %0d moves", cpl.seq,
                     start_seq, moves));
    end
    if (cpl.walk_seq != 16'(start_seq)) begin
      fail($sformatf("REHASH completion gives walk start %0d, expected %0d", cpl.walk_seq,
                     start_seq));
    end
    foreach (shadow[k]) begin
      if (model.lookup(k).action != shadow[k] || !model.lookup(k).hit) begin
        fail("key lost or changed by the walk");
      end
    end
    if (model.entries() != shadow.num()) fail("entry count changed by the walk");
    faults += model.check_invariants();
    $display("dem_model_selftest: %0d of %0d keys moved from way %0d into way %0d", moves,
             shadow.num(), from, spare);
  endtask

  // The scoreboard places a walk start by its number against a learn insert
  // numbered just before or just after it. A second model plays the block and
  // produces the reports; a wrong walk start number in the completion must be
  // caught.

  function automatic int walk_start_case(bit learn_first, bit corrupt);
    dem_model block;
    dem_model reference;
    dem_scoreboard board;
    dem_key_t key;
    dem_key_t learned;
    dem_cmd_t c;
    dem_cmd_t rehash;
    dem_cpl_t cpl;
    dem_res_t miss;
    dem_evt_t evt;
    longint cycle;

    block = new();
    reference = new();
    board = new(reference);
    board.expect_errors = corrupt;
    cycle = 100;

    // A few keys, one command at a time
    for (int i = 0; i < 3 * DEM_SLOTS; i++) begin
      c = command(DEM_OP_INSERT, random_key(), random_action());
      c.tag = 16'(i + 1);
      void'(block.execute(c, cpl));
      board.doorbell(c, cycle++);
      board.completion(cpl, cycle++);
    end

    // A miss under an enabled profile, so the key may be learned
    learned = random_key();
    board.profile_enabling(2);
    board.profile_written(2, 1'b1, '0);
    miss = '{default: '0};
    miss.tag = 16'h2000;
    board.lookup_accepted(learned, miss.tag, cycle);
    cycle += longint'(DEM_RESULT_DELAY);
    board.lookup_result(miss, cycle++);

    // The block's order: learn insert and walk start, then the moves and the end
    rehash = command(DEM_OP_REHASH, '0, '0);
    rehash.tag = 16'h0100;
    rehash.way = 3'(0);
    rehash.to = 3'(block.spare_way());
    if (learn_first) evt = block.learn(learned, 2, '0);
    void'(block.execute(rehash, cpl));
    if (!learn_first) evt = block.learn(learned, 2, '0);
    while (block.replay_move());
    cpl = block.end_walk();
    if (corrupt) cpl.walk_seq++;

    // Reports as the pollers would read them
    board.doorbell(rehash, cycle++);
    board.event_read(evt, cycle++);
    board.completion(cpl, cycle++);
    board.events_empty(cycle++);
    if (learn_first && board.learns_before_walk_start != 1) fail("learn before the walk start not seen");
    if (!learn_first && board.learns_after_walk_start != 1) fail("learn after the walk start not seen");
    if (board.walk_starts != 1 || board.moves_replayed != cpl.moves) begin
      fail($sformatf("scoreboard saw %0d walk starts and %0d of %0d moves", board.walk_starts,
                     board.moves_replayed, cpl.moves));
    end
    return int'(board.errors);
  endfunction

  task automatic check_walk_start_order();
    if (walk_start_case(1'b1, 1'b0) != 0) fail("learn numbered before a walk start misplaced");
    if (walk_start_case(1'b0, 1'b0) != 0) fail("learn numbered after a walk start misplaced");
    if (walk_start_case(1'b0, 1'b1) == 0) fail("wrong walk start number not caught");
  endtask

  // Fill with random distinct keys up to the first FULL

  task automatic measure_occupancy();
    dem_key_t key;
    dem_cmd_t c;
    dem_cpl_t cpl;
    int unsigned used;
    int unsigned capacity;
    int unsigned stashed;
    real percent;

    model.reset();
    stashed = 0;
    forever begin
      key = random_key();
      if (model.present(key)) continue;
      c = command(DEM_OP_INSERT, key, random_action());
      cpl = run(c);
      if (cpl.status == DEM_ST_FULL) break;
      if (cpl.status == DEM_ST_STASHED) stashed++;
      else if (cpl.status != DEM_ST_OK) fail($sformatf("INSERT status %0d", cpl.status));
    end
    model.occupancy(used, capacity);
    percent = 100.0 * used / capacity;
    $display("dem_model_selftest: first FULL at %0d of %0d active slots (%.2f%%), %0d stashed",
             used, capacity, percent, stashed);
    if (percent < 90.0) fail("occupancy below 90% of the active slots");
    faults += model.check_invariants();
  endtask

  initial begin
    string path;
    int seed;

    faults = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    model = new();

    if (!$value$plusargs("vectors=%s", path)) begin
      path = (DEM_BUILD_ID == 1) ? "dv/tests/cases/hash_vectors_flow.txt" :
          "dv/tests/cases/hash_vectors_host.txt";
    end
    check_vectors(path);
    model.reset();
    check_commands(4000);
    check_migration(3 * DEM_BUCKETS * DEM_SLOTS);
    check_walk_start_order();
    if ($test$plusargs("occupancy")) measure_occupancy();

    if (faults != 0) $error("dem_model_selftest: %0d faults", faults);
    else $display("dem_model_selftest: passed");
    $finish;
  end

endmodule
