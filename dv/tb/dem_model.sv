// Transaction-level model of the table, stash, way roles and migration walk
class dem_model;

  // Hash configurations
  int cfg_degree[DEM_WAYS];
  bit [31:0] cfg_poly[DEM_WAYS];
  bit [31:0] cfg_init[DEM_WAYS];
  bit [31:0] cfg_xorout[DEM_WAYS];
  bit cfg_reflect[DEM_WAYS];
  local bit [31:0] cfg_generation[DEM_WAYS];

  // Ways
  local bit slot_valid[DEM_WAYS][DEM_BUCKETS][DEM_SLOTS];
  local bit [DEM_DIGEST_BITS-1:0] slot_digest[DEM_WAYS][DEM_BUCKETS][DEM_SLOTS];
  local dem_key_t slot_key[DEM_WAYS][DEM_BUCKETS][DEM_SLOTS];
  local dem_action_t slot_action[DEM_WAYS][DEM_BUCKETS][DEM_SLOTS];
  local int bucket_occupancy[DEM_WAYS][DEM_BUCKETS];
  local int way_entries[DEM_WAYS];

  // Stash
  local bit stash_valid[DEM_STASH_ENTRIES];
  local dem_key_t stash_key[DEM_STASH_ENTRIES];
  local dem_action_t stash_action[DEM_STASH_ENTRIES];

  // Key index, CRC cache and per-key history
  local dem_loc_t where[dem_key_t];
  local dem_crc_cache_t crc_cache[dem_key_t];
  local dem_hist_t history[dem_key_t][$];

  // Roles and migration
  local int spare;
  local bit [DEM_MIG_BITS-1:0] mig_state;
  local int mig_from;
  local int mig_to;
  local int walk_bucket;
  local int unsigned walk_moves;
  local bit [15:0] walk_tag;
  local bit [15:0] walk_seq;

  // Operations applied since reset, whose low 16 bits are the sequence number
  local longint unsigned applied_count;

  function new();
    reset();
  endfunction

  function void reset();
    for (int w = 0; w < DEM_WAYS; w++) begin
      for (int b = 0; b < DEM_BUCKETS; b++) begin
        for (int s = 0; s < DEM_SLOTS; s++) slot_valid[w][b][s] = 1'b0;
        bucket_occupancy[w][b] = 0;
      end
      way_entries[w] = 0;
      set_default_config(w);
    end
    for (int i = 0; i < DEM_STASH_ENTRIES; i++) stash_valid[i] = 1'b0;
    where.delete();
    crc_cache.delete();
    history.delete();
    spare = DEM_WAYS - 1;
    mig_state = DEM_MIG_IDLE;
    mig_from = 0;
    mig_to = 0;
    walk_bucket = 0;
    walk_moves = 0;
    walk_tag = '0;
    walk_seq = '0;
    applied_count = 0;
  endfunction

  // Default configurations
  local function void set_default_config(int way);
    case (way)
      0: set_config(0, 32, 32'h04C1_1DB7, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1'b1);
      1: set_config(1, 32, 32'h1EDC_6F41, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1'b1);
      2: set_config(2, 32, 32'hA833_982B, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1'b1);
      3: set_config(3, 32, 32'h8141_41AB, 32'h0000_0000, 32'h0000_0000, 1'b0);
      default: set_config(way, 32, 32'hF4AC_FB13, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1'b1);
    endcase
  endfunction

  // Loads a configuration without the LOADPOLY checks, for hash tests. Entries
  // already in the way are not rehashed, so use it on an empty way only.
  function void set_config(int way, int degree, bit [31:0] poly, bit [31:0] init,
                           bit [31:0] xorout, bit reflect);
    bit [31:0] mask;
    mask = degree_mask(degree);
    cfg_degree[way] = degree;
    cfg_poly[way] = poly & mask;
    cfg_init[way] = init & mask;
    cfg_xorout[way] = xorout & mask;
    cfg_reflect[way] = reflect;
    cfg_generation[way] = cfg_generation[way] + 1;
  endfunction

  // Hash function

  static function bit [31:0] degree_mask(int degree);
    return (degree >= 32) ? 32'hFFFF_FFFF : ((32'd1 << degree) - 32'd1);
  endfunction

  static function bit [31:0] reverse_bits(bit [31:0] value, int degree);
    bit [31:0] result;
    result = '0;
    for (int i = 0; i < degree; i++) result[i] = value[degree-1-i];
    return result;
  endfunction

  static function bit [31:0] crc_of(int degree, bit [31:0] poly, bit [31:0] init,
                                    bit [31:0] xorout, bit reflect, dem_key_t key);
    bit [DEM_CHUNKS*DEM_CHUNK_BITS-1:0] message;
    bit [31:0] mask;
    bit [31:0] state;
    bit [31:0] feedback_poly;
    bit feedback;
    mask = degree_mask(degree);
    message = '0;
    message[DEM_KEY_BITS-1:0] = key;

    // Reflected: bits of each byte from 0 up, so the message bits in order
    if (reflect) begin
      state = reverse_bits(init & mask, degree);
      feedback_poly = reverse_bits(poly & mask, degree);
      for (int i = 0; i < DEM_CHUNKS * DEM_CHUNK_BITS; i++) begin
        feedback = state[0] ^ message[i];
        state = state >> 1;
        if (feedback) state = state ^ feedback_poly;
      end
    end else begin
      state = init & mask;
      feedback_poly = poly & mask;
      for (int i = 0; i < DEM_CHUNKS * DEM_CHUNK_BITS / 8; i++) begin
        for (int b = 7; b >= 0; b--) begin
          feedback = state[degree-1] ^ message[8*i+b];
          state = (state << 1) & mask;
          if (feedback) state = state ^ feedback_poly;
        end
      end
    end
    return (state ^ xorout) & mask;
  endfunction

  function bit [31:0] crc(int way, dem_key_t key);
    return crc_of(cfg_degree[way], cfg_poly[way], cfg_init[way], cfg_xorout[way],
                  cfg_reflect[way], key);
  endfunction

  function void hash(int way, dem_key_t key, output int bucket,
                     output bit [DEM_DIGEST_BITS-1:0] digest);
    split(crc(way, key), bucket, digest);
  endfunction

  static function void split(bit [31:0] value, output int bucket,
                             output bit [DEM_DIGEST_BITS-1:0] digest);
    bucket = int'(value & ((32'd1 << DEM_BUCKET_BITS) - 32'd1));
    digest = DEM_DIGEST_BITS'(value >> DEM_BUCKET_BITS);
  endfunction

  // Same as hash, through the cache kept for keys in the table
  local function void cached_hash(int way, dem_key_t key, output int bucket,
                                  output bit [DEM_DIGEST_BITS-1:0] digest);
    dem_crc_cache_t entry;
    if (crc_cache.exists(key)) entry = crc_cache[key];
    else entry = '{default: '0};
    if (!entry.known[way] || entry.generation[way] != cfg_generation[way]) begin
      entry.crc[way] = crc(way, key);
      entry.generation[way] = cfg_generation[way];
      entry.known[way] = 1'b1;
      crc_cache[key] = entry;
    end
    split(entry.crc[way], bucket, digest);
  endfunction

  // Roles

  function int spare_way();
    return spare;
  endfunction

  function bit is_active(int way);
    return way != spare;
  endfunction

  function int migration_state();
    return int'(mig_state);
  endfunction

  function int migration_from();
    return mig_from;
  endfunction

  function int migration_to();
    return mig_to;
  endfunction

  function bit walk_running();
    return mig_state == DEM_MIG_RUNNING;
  endfunction

  function int unsigned walk_move_count();
    return walk_moves;
  endfunction

  // Number taken by the latest walk start or resume
  function bit [15:0] walk_start_seq();
    return walk_seq;
  endfunction

  function bit is_probed(int way);
    return (way != spare) || (mig_state != DEM_MIG_IDLE);
  endfunction

  // Candidate ways of a placement, in increasing order
  function void candidate_ways(output int ways[$]);
    ways = {};
    for (int w = 0; w < DEM_WAYS; w++) begin
      if (mig_state == DEM_MIG_IDLE) begin
        if (w != spare) ways.push_back(w);
      end else if (w != mig_from) begin
        ways.push_back(w);
      end
    end
  endfunction

  // Sequence numbers

  function int unsigned seq();
    return int'(applied_count[15:0]);
  endfunction

  function longint unsigned applied();
    return applied_count;
  endfunction

  local function void take_seq();
    applied_count++;
  endfunction

  // Inspection

  function bit present(dem_key_t key);
    return where.exists(key);
  endfunction

  function int candidate_bucket(int way, dem_key_t key);
    int bucket;
    bit [DEM_DIGEST_BITS-1:0] digest;
    hash(way, key, bucket, digest);
    return bucket;
  endfunction

  function void occupancy(output int unsigned used, output int unsigned capacity);
    used = 0;
    for (int w = 0; w < DEM_WAYS; w++) if (w != spare) used += way_entries[w];
    capacity = (DEM_WAYS - 1) * DEM_BUCKETS * DEM_SLOTS;
  endfunction

  function int unsigned way_count(int way);
    return way_entries[way];
  endfunction

  function int bucket_count(int way, int bucket);
    return bucket_occupancy[way][bucket];
  endfunction

  function int unsigned stash_count();
    int unsigned count;
    count = 0;
    for (int i = 0; i < DEM_STASH_ENTRIES; i++) if (stash_valid[i]) count++;
    return count;
  endfunction

  function int unsigned entries();
    return where.num();
  endfunction

  function void present_keys(output dem_key_t keys[$]);
    dem_key_t key;
    keys = {};
    if (where.first(key) != 0) begin
      do keys.push_back(key); while (where.next(key) != 0);
    end
  endfunction

  function void stash_keys(output dem_key_t keys[$]);
    keys = {};
    for (int i = 0; i < DEM_STASH_ENTRIES; i++) if (stash_valid[i]) keys.push_back(stash_key[i]);
  endfunction

  function void way_keys(int way, output dem_key_t keys[$]);
    keys = {};
    for (int b = 0; b < DEM_BUCKETS; b++) begin
      for (int s = 0; s < DEM_SLOTS; s++) begin
        if (slot_valid[way][b][s]) keys.push_back(slot_key[way][b][s]);
      end
    end
  endfunction

  // Lookup result for the current table
  function dem_res_t lookup(dem_key_t key);
    dem_res_t result;
    dem_loc_t loc;
    result = '{default: '0};
    if (!where.exists(key)) return result;
    loc = where[key];
    result.hit = 1'b1;
    if (loc.stash) begin
      result.stash = 1'b1;
      result.stash_index = 5'(loc.index);
      result.action = stash_action[loc.index];
    end else begin
      result.way = 3'(loc.way);
      result.bucket = 12'(loc.bucket);
      result.slot = 2'(loc.slot);
      result.action = slot_action[loc.way][loc.bucket][loc.slot];
    end
    return result;
  endfunction

  // History

  // Records the key's state under the current operation number
  local function void note(dem_key_t key);
    dem_hist_t record;
    record.count = applied_count;
    record.state = lookup(key);
    if (history.exists(key) && history[key].size() > 0 &&
        history[key][history[key].size()-1].count == applied_count) begin
      history[key][history[key].size()-1] = record;
    end else begin
      history[key].push_back(record);
    end
  endfunction

  // The key's state after operation first, then after each change up to last
  function void states_between(dem_key_t key, longint unsigned first, longint unsigned last,
                               output dem_res_t states[$]);
    dem_hist_t records[$];
    dem_res_t state;
    states = {};
    state = '{default: '0};
    if (history.exists(key)) records = history[key];
    foreach (records[i]) if (records[i].count <= first) state = records[i].state;
    states.push_back(state);
    foreach (records[i]) begin
      if (records[i].count > first && records[i].count <= last) states.push_back(records[i].state);
    end
  endfunction

  function int unsigned history_keys();
    return history.num();
  endfunction

  // Drops history that no state at or after operation floor depends on
  function void prune_history(longint unsigned floor);
    dem_key_t key;
    dem_key_t empty[$];
    dem_hist_t records[$];
    int last_before;
    if (history.first(key) == 0) return;
    do begin
      records = history[key];
      last_before = -1;
      foreach (records[i]) if (records[i].count <= floor) last_before = i;
      if (last_before > 0) begin
        records = records[last_before:$];
        history[key] = records;
      end
      if (records.size() == 1 && records[0].count <= floor && !records[0].state.hit) begin
        empty.push_back(key);
      end
    end while (history.next(key) != 0);
    foreach (empty[i]) history.delete(empty[i]);
  endfunction

  // Table writes

  local function void put_slot(int way, int bucket, int slot, dem_key_t key,
                               dem_action_t action);
    int cand_bucket;
    bit [DEM_DIGEST_BITS-1:0] digest;
    cached_hash(way, key, cand_bucket, digest);
    if (cand_bucket != bucket) $error("dem_model: key placed off its bucket in way %0d", way);
    if (!slot_valid[way][bucket][slot]) begin
      bucket_occupancy[way][bucket]++;
      way_entries[way]++;
    end
    slot_valid[way][bucket][slot] = 1'b1;
    slot_digest[way][bucket][slot] = digest;
    slot_key[way][bucket][slot] = key;
    slot_action[way][bucket][slot] = action;
    where[key] = '{stash: 1'b0, way: way, bucket: bucket, slot: slot, index: 0};
  endfunction

  local function void clear_slot(int way, int bucket, int slot);
    if (!slot_valid[way][bucket][slot]) return;
    slot_valid[way][bucket][slot] = 1'b0;
    bucket_occupancy[way][bucket]--;
    way_entries[way]--;
  endfunction

  local function void put_stash(int index, dem_key_t key, dem_action_t action);
    stash_valid[index] = 1'b1;
    stash_key[index] = key;
    stash_action[index] = action;
    where[key] = '{stash: 1'b1, way: 0, bucket: 0, slot: 0, index: index};
  endfunction

  // Placement

  local function bit eligible(int way, int bucket, bit [DEM_DIGEST_BITS-1:0] digest);
    if (bucket_occupancy[way][bucket] >= DEM_SLOTS) return 1'b0;
    return digest_slot(way, bucket, digest) < 0;
  endfunction

  local function int digest_slot(int way, int bucket, bit [DEM_DIGEST_BITS-1:0] digest);
    for (int s = 0; s < DEM_SLOTS; s++) begin
      if (slot_valid[way][bucket][s] && slot_digest[way][bucket][s] == digest) return s;
    end
    return -1;
  endfunction

  local function int free_slot(int way, int bucket);
    for (int s = 0; s < DEM_SLOTS; s++) if (!slot_valid[way][bucket][s]) return s;
    return -1;
  endfunction

  local function int free_stash();
    for (int i = 0; i < DEM_STASH_ENTRIES; i++) if (!stash_valid[i]) return i;
    return -1;
  endfunction

  // Least-loaded eligible candidate bucket of key, ties to the lowest way
  local function int best_bucket(dem_key_t key, int ways[$], int skip_way, output int bucket);
    int best_way;
    int best_occupancy;
    int cand_bucket;
    bit [DEM_DIGEST_BITS-1:0] digest;
    best_way = -1;
    best_occupancy = DEM_SLOTS;
    bucket = 0;
    foreach (ways[i]) begin
      if (ways[i] == skip_way) continue;
      cached_hash(ways[i], key, cand_bucket, digest);
      if (eligible(ways[i], cand_bucket, digest) &&
          bucket_occupancy[ways[i]][cand_bucket] < best_occupancy) begin
        best_way = ways[i];
        best_occupancy = bucket_occupancy[ways[i]][cand_bucket];
        bucket = cand_bucket;
      end
    end
    return best_way;
  endfunction

  // Placement rules 2 to 4 over the current candidate ways, or kind NONE for rule 5
  local function dem_plan_t make_plan(dem_key_t key);
    dem_plan_t plan;
    int ways[$];
    int bucket;
    int victim;
    int victim_way;
    int victim_bucket;
    bit [DEM_DIGEST_BITS-1:0] digest;
    plan = '{kind: DEM_PLACE_NONE, default: 0};
    candidate_ways(ways);

    // Plain placement
    plan.way = best_bucket(key, ways, -1, plan.bucket);
    if (plan.way >= 0) begin
      plan.kind = DEM_PLACE_WAY;
      plan.slot = free_slot(plan.way, plan.bucket);
      return plan;
    end

    // One relocation per candidate way
    foreach (ways[i]) begin
      cached_hash(ways[i], key, bucket, digest);
      victim = digest_slot(ways[i], bucket, digest);
      if (victim < 0) victim = int'(digest[DEM_SLOT_BITS-1:0]);
      victim_way = best_bucket(slot_key[ways[i]][bucket][victim], ways, ways[i], victim_bucket);
      if (victim_way >= 0) begin
        plan.kind = DEM_PLACE_WAY;
        plan.way = ways[i];
        plan.bucket = bucket;
        plan.slot = victim;
        plan.relocate = 1'b1;
        plan.victim_way = victim_way;
        plan.victim_bucket = victim_bucket;
        plan.victim_slot = free_slot(victim_way, victim_bucket);
        return plan;
      end
    end

    // Stash
    plan.way = 0;
    plan.index = free_stash();
    if (plan.index >= 0) plan.kind = DEM_PLACE_STASH;
    return plan;
  endfunction

  local function void apply_plan(dem_plan_t plan, dem_key_t key, dem_action_t action);
    dem_key_t victim_key;
    if (plan.kind == DEM_PLACE_STASH) begin
      put_stash(plan.index, key, action);
    end else if (plan.kind == DEM_PLACE_WAY) begin
      if (plan.relocate) begin
        victim_key = slot_key[plan.way][plan.bucket][plan.slot];
        put_slot(plan.victim_way, plan.victim_bucket, plan.victim_slot, victim_key,
                 slot_action[plan.way][plan.bucket][plan.slot]);
        clear_slot(plan.way, plan.bucket, plan.slot);
        note(victim_key);
      end
      put_slot(plan.way, plan.bucket, plan.slot, key, action);
    end
    note(key);
  endfunction

  local function void remove(dem_key_t key);
    dem_loc_t loc;
    loc = where[key];
    if (loc.stash) stash_valid[loc.index] = 1'b0;
    else clear_slot(loc.way, loc.bucket, loc.slot);
    where.delete(key);
    crc_cache.delete(key);
    note(key);
  endfunction

  // Commands

  local function void set_location(ref dem_cpl_t cpl, input dem_key_t key);
    dem_res_t state;
    state = lookup(key);
    cpl.way = state.way;
    cpl.bucket = state.bucket;
    cpl.slot = state.slot;
    cpl.stash = state.stash;
    cpl.stash_index = state.stash_index;
  endfunction

  // Refused from the descriptor, and for REHASH the roles, without running, so
  // no sequence number is taken
  function bit refused(dem_cmd_t c);
    return refusal(c) != DEM_ST_OK;
  endfunction

  local function bit [DEM_STATUS_BITS-1:0] refusal(dem_cmd_t c);
    int way;
    int to;
    int degree;
    way = int'(c.way);
    to = int'(c.to);
    degree = int'(c.degree);
    if (c.opcode < DEM_OP_SEARCH || c.opcode > DEM_OP_REHASH) return DEM_ST_BADCMD;
    if (c.opcode == DEM_OP_LOADPOLY) begin
      if (way >= DEM_WAYS || degree < DEM_MIN_DEGREE || degree > DEM_CRC_BITS) begin
        return DEM_ST_BADARG;
      end
    end
    if (c.opcode == DEM_OP_REHASH) begin
      if (way >= DEM_WAYS || to >= DEM_WAYS || way == to) return DEM_ST_BADARG;
      if (mig_state == DEM_MIG_IDLE && (way == spare || to != spare)) return DEM_ST_BADARG;
    end
    return DEM_ST_OK;
  endfunction

  // A REHASH that would start or resume a walk now. The start takes a number
  // but posts no completion until the walk ends or pauses.
  function bit starts_walk(dem_cmd_t c);
    if (c.opcode != DEM_OP_REHASH || refused(c)) return 1'b0;
    if (mig_state == DEM_MIG_IDLE) return 1'b1;
    return mig_state == DEM_MIG_PAUSED && int'(c.way) == mig_from && int'(c.to) == mig_to;
  endfunction

  // Learn insert: an INSERT with the profile's default action, reported as an event
  function dem_evt_t learn(dem_key_t key, int profile, dem_action_t action);
    dem_cmd_t c;
    dem_cpl_t cpl;
    dem_evt_t evt;
    c = '{default: '0};
    c.opcode = DEM_OP_INSERT;
    c.key = key;
    c.action = action;
    void'(execute(c, cpl));
    evt = '{default: '0};
    evt.key = key;
    evt.status = cpl.status;
    evt.profile = 4'(profile);
    evt.seq = cpl.seq;
    evt.way = cpl.way;
    evt.bucket = cpl.bucket;
    evt.slot = cpl.slot;
    evt.stash = cpl.stash;
    evt.stash_index = cpl.stash_index;
    return evt;
  endfunction

  // Gives a key a different action without a number, for a learn insert
  // whose action was read from a profile in the cycle it was rewritten. The
  // key's recorded states take the action too.
  function void settle_action(dem_key_t key, dem_action_t action);
    dem_loc_t loc;
    if (!where.exists(key)) return;
    loc = where[key];
    if (loc.stash) stash_action[loc.index] = action;
    else slot_action[loc.way][loc.bucket][loc.slot] = action;
    if (!history.exists(key)) return;
    for (int i = 0; i < history[key].size(); i++) begin
      if (history[key][i].state.hit) history[key][i].state.action = action;
    end
  endfunction

  // Takes a number with no effect, to step past one the testbench cannot place
  function void skip_number();
    take_seq();
  endfunction

  function bit execute(dem_cmd_t c, output dem_cpl_t cpl);
    dem_plan_t plan;
    cpl = '{default: '0};
    cpl.tag = c.tag;
    cpl.opcode = c.opcode;

    // Refused without a number
    cpl.status = refusal(c);
    if (cpl.status != DEM_ST_OK) return 1'b1;

    // Walk start or resume
    if (starts_walk(c)) begin
      if (mig_state == DEM_MIG_IDLE) begin
        mig_from = int'(c.way);
        mig_to = int'(c.to);
        if (way_entries[mig_to] != 0) $error("dem_model: spare way %0d not empty at REHASH", mig_to);
        walk_bucket = 0;
        walk_moves = 0;
      end
      take_seq();
      mig_state = DEM_MIG_RUNNING;
      walk_tag = c.tag;
      walk_seq = 16'(applied_count);
      return 1'b0;
    end

    take_seq();
    cpl.seq = 16'(applied_count);
    case (c.opcode)
      DEM_OP_SEARCH: begin
        if (where.exists(c.key)) begin
          cpl.status = DEM_ST_HIT;
          set_location(cpl, c.key);
          cpl.action = lookup(c.key).action;
        end else begin
          cpl.status = DEM_ST_MISS;
        end
      end
      DEM_OP_INSERT: begin
        if (where.exists(c.key)) begin
          cpl.status = DEM_ST_EXISTS;
          set_location(cpl, c.key);
        end else begin
          plan = make_plan(c.key);
          if (plan.kind == DEM_PLACE_NONE) begin
            cpl.status = DEM_ST_FULL;
            crc_cache.delete(c.key);
          end else begin
            apply_plan(plan, c.key, c.action);
            cpl.status = (plan.kind == DEM_PLACE_STASH) ? DEM_ST_STASHED : DEM_ST_OK;
            set_location(cpl, c.key);
          end
        end
      end
      DEM_OP_DELETE: begin
        if (where.exists(c.key)) begin
          cpl.status = DEM_ST_OK;
          set_location(cpl, c.key);
          remove(c.key);
        end else begin
          cpl.status = DEM_ST_NOTFOUND;
        end
      end
      DEM_OP_MODIFY: begin
        if (where.exists(c.key)) begin
          dem_loc_t loc;
          loc = where[c.key];
          if (loc.stash) stash_action[loc.index] = c.action;
          else slot_action[loc.way][loc.bucket][loc.slot] = c.action;
          note(c.key);
          cpl.status = DEM_ST_OK;
          set_location(cpl, c.key);
        end else begin
          cpl.status = DEM_ST_NOTFOUND;
        end
      end
      DEM_OP_LOADPOLY: begin
        if (int'(c.way) != spare || mig_state != DEM_MIG_IDLE) begin
          cpl.status = DEM_ST_BUSY;
        end else begin
          set_config(spare, int'(c.degree), c.poly, c.init, c.xorout, c.reflect);
          cpl.status = DEM_ST_OK;
        end
      end
      default: begin
        // REHASH that neither starts nor resumes
        cpl.status = DEM_ST_BUSY;
      end
    endcase
    return 1'b1;
  endfunction

  // Migration walk

  // Next entry of the from way. Nothing is ever placed in the from way
  // during a migration, so the cursor only moves forward.
  local function bit walk_next(output int bucket, output int slot);
    bucket = 0;
    slot = 0;
    while (walk_bucket < DEM_BUCKETS && bucket_occupancy[mig_from][walk_bucket] == 0) begin
      walk_bucket++;
    end
    if (walk_bucket >= DEM_BUCKETS) return 1'b0;
    bucket = walk_bucket;
    for (int s = 0; s < DEM_SLOTS; s++) begin
      if (slot_valid[mig_from][bucket][s]) begin
        slot = s;
        break;
      end
    end
    return 1'b1;
  endfunction

  // The walk cannot make its next move: the from way is empty, or its next
  // entry finds no place with the stash full
  function bit walk_blocked();
    int bucket;
    int slot;
    dem_plan_t plan;
    if (mig_state != DEM_MIG_RUNNING) return 1'b1;
    if (!walk_next(bucket, slot)) return 1'b1;
    plan = make_plan(slot_key[mig_from][bucket][slot]);
    return plan.kind == DEM_PLACE_NONE;
  endfunction

  function bit replay_move();
    int bucket;
    int slot;
    dem_key_t key;
    dem_action_t action;
    dem_plan_t plan;
    if (mig_state != DEM_MIG_RUNNING) return 1'b0;
    if (!walk_next(bucket, slot)) return 1'b0;
    key = slot_key[mig_from][bucket][slot];
    action = slot_action[mig_from][bucket][slot];
    plan = make_plan(key);
    if (plan.kind == DEM_PLACE_NONE) return 1'b0;
    take_seq();
    clear_slot(mig_from, bucket, slot);
    apply_plan(plan, key, action);
    walk_moves++;
    return 1'b1;
  endfunction

  // Ends the walk if the from way is empty, otherwise pauses it
  function dem_cpl_t end_walk();
    dem_cpl_t cpl;
    cpl = '{default: '0};
    cpl.tag = walk_tag;
    cpl.opcode = DEM_OP_REHASH;
    if (mig_state != DEM_MIG_RUNNING) begin
      $error("dem_model: end_walk with no walk running");
      return cpl;
    end
    if (way_entries[mig_from] != 0) begin
      mig_state = DEM_MIG_PAUSED;
      cpl.status = DEM_ST_STASHFULL;
    end else begin
      spare = mig_from;
      mig_state = DEM_MIG_IDLE;
      cpl.status = DEM_ST_OK;
    end
    take_seq();
    cpl.seq = 16'(applied_count);
    cpl.walk_seq = walk_seq;
    cpl.moves = walk_moves;
    return cpl;
  endfunction

  // Invariants

  // Checks the model against itself and returns the number of faults
  function int check_invariants();
    int faults;
    int count;
    int bucket;
    bit [DEM_DIGEST_BITS-1:0] digest;
    dem_key_t key;
    int held;
    faults = 0;
    held = 0;
    for (int w = 0; w < DEM_WAYS; w++) begin
      count = 0;
      for (int b = 0; b < DEM_BUCKETS; b++) begin
        int valid_slots;
        valid_slots = 0;
        for (int s = 0; s < DEM_SLOTS; s++) begin
          if (!slot_valid[w][b][s]) continue;
          valid_slots++;
          key = slot_key[w][b][s];
          hash(w, key, bucket, digest);
          if (bucket != b || digest != slot_digest[w][b][s]) begin
            $error("dem_model: way %0d bucket %0d slot %0d holds a key of bucket %0d", w, b, s,
                   bucket);
            faults++;
          end
          for (int t = s + 1; t < DEM_SLOTS; t++) begin
            if (slot_valid[w][b][t] && slot_digest[w][b][t] == slot_digest[w][b][s]) begin
              $error("dem_model: way %0d bucket %0d holds digest %h twice", w, b,
                     slot_digest[w][b][s]);
              faults++;
            end
          end
          if (!where.exists(key) || where[key].stash || where[key].way != w ||
              where[key].bucket != b || where[key].slot != s) begin
            $error("dem_model: index disagrees for way %0d bucket %0d slot %0d", w, b, s);
            faults++;
          end
        end
        if (valid_slots != bucket_occupancy[w][b]) begin
          $error("dem_model: way %0d bucket %0d occupancy %0d with %0d valid slots", w, b,
                 bucket_occupancy[w][b], valid_slots);
          faults++;
        end
        count += valid_slots;
      end
      if (count != way_entries[w]) begin
        $error("dem_model: way %0d count %0d with %0d entries", w, way_entries[w], count);
        faults++;
      end
      if (!is_probed(w) && count != 0) begin
        $error("dem_model: way %0d holds %0d entries but is not probed", w, count);
        faults++;
      end
      held += count;
    end
    for (int i = 0; i < DEM_STASH_ENTRIES; i++) begin
      if (!stash_valid[i]) continue;
      held++;
      key = stash_key[i];
      if (!where.exists(key) || !where[key].stash || where[key].index != i) begin
        $error("dem_model: index disagrees for stash entry %0d", i);
        faults++;
      end
    end
    if (held != where.num()) begin
      $error("dem_model: %0d entries held, %0d keys indexed", held, where.num());
      faults++;
    end
    return faults;
  endfunction

endclass
