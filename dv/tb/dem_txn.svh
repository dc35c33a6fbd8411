  // Stimulus transactions: commands, lookup bursts, AXI pacing and reset points

  typedef class dem_cmd_gen;

  // Where a command or lookup takes its key
  typedef enum int {
    KEY_PRESENT,
    KEY_ABSENT,
    KEY_FRESH,
    KEY_COLLIDING
  } dem_key_source_e;

  // Keys whose CRC has chosen low bits in chosen ways. The CRC is affine in
  // the key, so a target is met by flipping a combination of key bits that
  // elimination finds once per set of ways.
  class dem_crc_solver;
    localparam int IMAGE_BITS = DEM_WAYS * DEM_CRC_BITS;
    typedef bit [IMAGE_BITS-1:0] image_t;

    local dem_model model;
    local int low_bits[DEM_WAYS];
    local image_t rows[$];
    local dem_key_t combos[$];
    local int pivots[$];

    // bits[w] low CRC bits are set in way w, none where it is 0
    function new(dem_model model, int bits[DEM_WAYS]);
      image_t zero_image;
      image_t image;
      dem_key_t combo;
      this.model = model;
      low_bits = bits;
      zero_image = image_of('0);
      for (int i = 0; i < DEM_KEY_BITS; i++) begin
        combo = '0;
        combo[i] = 1'b1;
        image = image_of(combo) ^ zero_image;
        foreach (rows[r]) begin
          if (image[pivots[r]]) begin
            image = image ^ rows[r];
            combo = combo ^ combos[r];
          end
        end
        if (image != '0) begin
          for (int b = IMAGE_BITS - 1; b >= 0; b--) begin
            if (image[b]) begin
              pivots.push_back(b);
              break;
            end
          end
          rows.push_back(image);
          combos.push_back(combo);
        end
      end
    endfunction

    function image_t image_of(dem_key_t key);
      image_t image;
      bit [31:0] part;
      image = '0;
      for (int w = 0; w < DEM_WAYS; w++) begin
        if (low_bits[w] > 0) begin
          part = model.crc(w, key) & dem_model::degree_mask(low_bits[w]);
          image = image | (image_t'(part) << (w * DEM_CRC_BITS));
        end
      end
      return image;
    endfunction

    // A key that differs from base in a combination of bits and whose CRC in
    // each chosen way has the low bits of target[w]. Clear if there is none.
    function bit find_key(dem_key_t base, bit [31:0] target[DEM_WAYS], output dem_key_t key);
      image_t wanted;
      bit [31:0] part;
      wanted = '0;
      for (int w = 0; w < DEM_WAYS; w++) begin
        if (low_bits[w] > 0) begin
          part = target[w] & dem_model::degree_mask(low_bits[w]);
          wanted = wanted | (image_t'(part) << (w * DEM_CRC_BITS));
        end
      end
      wanted = wanted ^ image_of(base);
      key = base;
      foreach (rows[r]) begin
        if (wanted[pivots[r]]) begin
          wanted = wanted ^ rows[r];
          key = key ^ combos[r];
        end
      end
      return wanted == '0;
    endfunction
  endclass

  // Keys built against the model's table. A bucket collider shares its
  // bucket with an anchor key in chosen ways, so a few anchors fill their
  // buckets and drive placements into relocation, the stash and FULL. A
  // false digest key is absent but has the bucket and digest of a held key
  // in up to four ways; its partners are kept so that a miss can be told
  // apart from a false digest match.
  class dem_key_maker;
    dem_model model;
    dem_rng rng;
    dem_key_t anchors[$];
    int unsigned anchor_count;
    int unsigned share_percent;
    int unsigned same_digest_percent;
    dem_key_t partners[dem_key_t][$];
    local dem_crc_solver solvers[string];

    function new(dem_model model, dem_rng rng);
      this.model = model;
      this.rng = rng;
      anchor_count = 2;
      share_percent = 70;
      same_digest_percent = 12;
    endfunction

    function void reset();
      anchors.delete();
      partners.delete();
    endfunction

    // One solver per set of ways and their configurations
    local function dem_crc_solver solver(bit [DEM_WAYS-1:0] ways);
      string name;
      int bits[DEM_WAYS];
      name = $sformatf("%b", ways);
      for (int w = 0; w < DEM_WAYS; w++) begin
        bits[w] = ways[w] ? DEM_MIN_DEGREE : 0;
        if (ways[w]) begin
          name = {name, $sformatf(" %0d %h %h %h %0d", model.cfg_degree[w], model.cfg_poly[w],
                                  model.cfg_init[w], model.cfg_xorout[w], model.cfg_reflect[w])};
        end
      end
      if (!solvers.exists(name)) solvers[name] = new(model, bits);
      return solvers[name];
    endfunction

    // An absent key whose CRC has the low bits of target in each of ways
    local function bit solve_key(bit [DEM_WAYS-1:0] ways, bit [31:0] target[DEM_WAYS],
                             output dem_key_t key);
      for (int attempt = 0; attempt < 4; attempt++) begin
        if (!solver(ways).find_key(rng.key(), target, key)) return 1'b0;
        if (!model.present(key)) return 1'b1;
      end
      return 1'b0;
    endfunction

    // A new key sharing its candidate bucket with an anchor in a random
    // nonempty set of the candidate ways, its digest random or the anchor's
    function dem_key_t bucket_collider();
      int ways[$];
      bit [DEM_WAYS-1:0] chosen;
      bit [31:0] target[DEM_WAYS];
      bit [31:0] anchor_crc;
      bit [31:0] bucket_mask;
      dem_key_t anchor;
      dem_key_t key;

      while (anchors.size() < anchor_count) anchors.push_back(rng.key());
      anchor = anchors[rng.below(anchor_count)];
      model.candidate_ways(ways);
      chosen = '0;
      foreach (ways[i]) if (rng.percent(share_percent)) chosen[ways[i]] = 1'b1;
      if (chosen == '0) chosen[ways[rng.below(ways.size())]] = 1'b1;

      bucket_mask = (32'd1 << DEM_BUCKET_BITS) - 32'd1;
      for (int w = 0; w < DEM_WAYS; w++) begin
        anchor_crc = model.crc(w, anchor);
        target[w] = (anchor_crc & bucket_mask) | (32'(rng.next()) & ~bucket_mask);
        if (rng.percent(same_digest_percent)) target[w] = anchor_crc;
      end
      if (solve_key(chosen, target, key)) return key;
      return rng.key();
    endfunction

    // An absent key with the bucket and digest of held keys in up to count
    // probed ways, or clear if the table holds no key to pair with
    function bit false_digest(dem_key_t keys[$], int count, output dem_key_t key);
      dem_key_t partner[DEM_WAYS];
      bit [DEM_WAYS-1:0] found;
      bit [DEM_WAYS-1:0] chosen;
      bit [31:0] target[DEM_WAYS];
      dem_key_t candidate;
      dem_res_t place;
      int taken;
      int start;

      key = '0;
      found = '0;
      if (keys.size() == 0) return 1'b0;
      for (int i = 0; i < 48 && found != '1; i++) begin
        candidate = keys[rng.below(keys.size())];
        place = model.lookup(candidate);
        if (!place.hit || place.stash || !model.is_probed(int'(place.way))) continue;
        if (found[place.way]) continue;
        found[place.way] = 1'b1;
        partner[place.way] = candidate;
      end
      if (found == '0) return 1'b0;

      // At most four ways, which the shortest key can always meet
      chosen = '0;
      taken = 0;
      for (int w = 0; w < DEM_WAYS; w++) target[w] = 32'(rng.next());
      start = int'(rng.below(DEM_WAYS));
      for (int i = 0; i < DEM_WAYS && taken < count && taken < DEM_WAYS - 1; i++) begin
        int w;
        w = (start + i) % DEM_WAYS;
        if (!found[w] || chosen[w]) continue;
        chosen[w] = 1'b1;
        target[w] = model.crc(w, partner[w]);
        taken++;
      end
      if (chosen == '0) return 1'b0;
      if (!solve_key(chosen, target, key)) return 1'b0;
      partners[key] = {};
      for (int w = 0; w < DEM_WAYS; w++) if (chosen[w]) partners[key].push_back(partner[w]);
      return 1'b1;
    endfunction

    function void forget(dem_key_t key);
      if (partners.exists(key)) partners.delete(key);
    endfunction

    // Probed ways in which key's digest sits in its bucket beside one of
    // its partners, as the model's table stands now
    function int false_ways(dem_key_t key);
      dem_key_t list[$];
      bit [DEM_WAYS-1:0] counted;
      dem_res_t place;
      int bucket;
      int partner_bucket;
      bit [DEM_DIGEST_BITS-1:0] digest;
      bit [DEM_DIGEST_BITS-1:0] partner_digest;
      int count;
      if (!partners.exists(key)) return 0;
      list = partners[key];
      counted = '0;
      count = 0;
      foreach (list[i]) begin
        place = model.lookup(list[i]);
        if (!place.hit || place.stash || counted[place.way]) continue;
        if (!model.is_probed(int'(place.way))) continue;
        model.hash(int'(place.way), key, bucket, digest);
        model.hash(int'(place.way), list[i], partner_bucket, partner_digest);
        if (bucket == partner_bucket && digest == partner_digest) begin
          counted[place.way] = 1'b1;
          count++;
        end
      end
      return count;
    endfunction
  endclass

  // Keys offered on the lookup port
  class dem_key_pool;
    dem_key_t keys[$];
    dem_key_t absent[$];
    dem_key_t focus[$];
    dem_key_t false_keys[$];
    int unsigned absent_percent;
    int unsigned focus_percent;
    dem_key_maker maker;
    local bit known[dem_key_t];

    function new();
      absent_percent = 25;
      focus_percent  = 0;
    endfunction

    function void add(dem_key_t key);
      if (known.exists(key)) return;
      known[key] = 1'b1;
      keys.push_back(key);
    endfunction

    function void add_absent(dem_rng rng, int unsigned count);
      repeat (count) absent.push_back(rng.key());
    endfunction

    function dem_key_t draw(dem_rng rng);
      int unsigned roll;
      roll = rng.below(100);
      if (roll < focus_percent && focus.size() > 0) return focus[rng.below(focus.size())];
      if ((roll < focus_percent + absent_percent || keys.size() == 0) && absent.size() > 0) begin
        return absent[rng.below(absent.size())];
      end
      if (keys.size() > 0) return keys[rng.below(keys.size())];
      return rng.key();
    endfunction

    // Replaces the oldest false digest keys with new ones against the table as it is
    function void refresh_false(dem_rng rng, int unsigned count, int unsigned keep);
      dem_key_t key;
      if (maker == null) return;
      repeat (count) begin
        if (maker.false_digest(keys, int'(rng.range(1, DEM_WAYS - 1)), key)) false_keys.push_back(key);
      end
      while (false_keys.size() > keep) maker.forget(false_keys.pop_front());
    endfunction
  endclass

  // A command: opcode by weight, and where its key comes from. The generator
  // fills the descriptor in post_randomize.
  class dem_cmd_item;
    int unsigned search_weight;
    int unsigned insert_weight;
    int unsigned delete_weight;
    int unsigned modify_weight;
    int unsigned loadpoly_weight;
    int unsigned rehash_weight;
    int unsigned badcmd_weight;

    // Key sources in percent: an INSERT takes a fresh, colliding or present
    // key, any other command an absent, colliding or present one
    int unsigned fresh_percent;
    int unsigned absent_percent;
    int unsigned colliding_percent;

    rand bit [DEM_OPCODE_BITS-1:0] opcode;
    rand dem_key_source_e key_source;

    dem_cmd_gen gen;
    dem_cmd_t cmd;

    constraint c_opcode {
      opcode dist {
        DEM_OP_SEARCH := search_weight,
        DEM_OP_INSERT := insert_weight,
        DEM_OP_DELETE := delete_weight,
        DEM_OP_MODIFY := modify_weight,
        DEM_OP_LOADPOLY := loadpoly_weight,
        DEM_OP_REHASH := rehash_weight,
        4'd0 := badcmd_weight,
        [4'd7 : 4'd15] :/ badcmd_weight
      };
    }

    constraint c_key_source {
      if (opcode == DEM_OP_INSERT) {
        key_source dist {
          KEY_FRESH := fresh_percent,
          KEY_COLLIDING := colliding_percent,
          KEY_PRESENT := 100 - fresh_percent - colliding_percent
        };
      } else {
        key_source dist {
          KEY_ABSENT := absent_percent,
          KEY_COLLIDING := colliding_percent,
          KEY_PRESENT := 100 - absent_percent - colliding_percent
        };
      }
    }

    function new(dem_cmd_gen gen);
      this.gen = gen;
    endfunction

    function void post_randomize();
      cmd = gen.fill(opcode, key_source);
    endfunction
  endclass

  // Argument fields of LOADPOLY and REHASH: legal, naming the wrong way for
  // the roles (BUSY, or BADARG for REHASH with no migration), or failing the
  // descriptor checks (BADARG). A legal REHASH can resume a paused walk.
  typedef enum int {
    FIELDS_LEGAL,
    FIELDS_WRONG_WAY,
    FIELDS_BAD
  } dem_fields_e;

  class dem_ctrl_item;
    bit loadpoly;
    int spare;
    bit paused;
    int paused_from;
    int paused_to;
    int unsigned legal_percent;
    int unsigned resume_percent;

    // Decided before the solver runs: Verilator's solver treats each dist as
    // a hard choice, so a dist on resume could contradict the fields
    bit resume;

    rand dem_fields_e fields;
    rand int way;
    rand int to;
    rand int degree;

    constraint c_range {
      way inside {[0 : 7]};
      to inside {[0 : 7]};
      degree inside {[0 : 63]};
    }

    constraint c_fields {
      if (resume) {
        fields == FIELDS_LEGAL;
      } else {
        fields dist {
          FIELDS_LEGAL := legal_percent,
          FIELDS_WRONG_WAY := (100 - legal_percent) / 2,
          FIELDS_BAD := (100 - legal_percent) / 2
        };
      }
    }

    constraint c_loadpoly {
      if (loadpoly) {
        if (fields == FIELDS_LEGAL) {
          way == spare;
          degree inside {[DEM_MIN_DEGREE : DEM_CRC_BITS]};
        } else if (fields == FIELDS_WRONG_WAY) {
          way < DEM_WAYS;
          way != spare;
          degree inside {[DEM_MIN_DEGREE : DEM_CRC_BITS]};
        } else {
          way >= DEM_WAYS || degree < DEM_MIN_DEGREE || degree > DEM_CRC_BITS;
        }
      }
    }

    constraint c_rehash {
      if (!loadpoly) {
        if (fields == FIELDS_LEGAL) {
          way < DEM_WAYS;
          way != spare;
          to == spare;
          resume -> way == paused_from && to == paused_to;
        } else if (fields == FIELDS_WRONG_WAY) {
          way < DEM_WAYS;
          to < DEM_WAYS;
          way != to;
          way == spare || to != spare;
        } else {
          way >= DEM_WAYS || to >= DEM_WAYS || way == to;
        }
      }
    }

    function new();
      legal_percent  = 70;
      resume_percent = 60;
    endfunction

    function void pre_randomize();
      resume = paused && !loadpoly && ($urandom_range(99) < resume_percent);
    endfunction
  endclass

  // Random commands over a set of keys
  class dem_cmd_gen;
    dem_rng rng;
    dem_key_pool pool;
    dem_model model;
    dem_key_t universe[$];
    dem_cmd_item item;
    dem_ctrl_item ctrl;

    int unsigned insert_weight;
    int unsigned delete_weight;
    int unsigned modify_weight;
    int unsigned search_weight;
    int unsigned loadpoly_weight;
    int unsigned rehash_weight;
    int unsigned badcmd_weight;

    // Chance that an INSERT takes a new key, that any other command names an
    // absent one, and that either takes a key built to collide
    int unsigned fresh_percent;
    int unsigned absent_percent;
    int unsigned colliding_percent;

    int unsigned failures;

    function new(dem_rng rng, dem_key_pool pool);
      this.rng = rng;
      this.pool = pool;
      model = (pool.maker != null) ? pool.maker.model : null;
      insert_weight = 40;
      delete_weight = 20;
      modify_weight = 15;
      search_weight = 25;
      loadpoly_weight = 0;
      rehash_weight = 0;
      badcmd_weight = 0;
      fresh_percent = 30;
      absent_percent = 5;
      colliding_percent = 0;
      failures = 0;
      item = new(this);
      item.srandom(32'(rng.next()));
      ctrl = new();
      ctrl.srandom(32'(rng.next()));
    endfunction

    function void add(dem_key_t key);
      universe.push_back(key);
      pool.add(key);
    endfunction

    function dem_cmd_t next();
      int unsigned source_limit;
      item.search_weight = search_weight;
      item.insert_weight = insert_weight;
      item.delete_weight = delete_weight;
      item.modify_weight = modify_weight;
      item.loadpoly_weight = loadpoly_weight;
      item.rehash_weight = rehash_weight;
      item.badcmd_weight = badcmd_weight;

      // Percentages that leave no room for present keys are cut back
      item.colliding_percent = (colliding_percent > 100) ? 100 : colliding_percent;
      source_limit = 100 - item.colliding_percent;
      item.fresh_percent = (fresh_percent > source_limit) ? source_limit : fresh_percent;
      item.absent_percent = (absent_percent > source_limit) ? source_limit : absent_percent;
      if (item.randomize() == 0) begin
        failures++;
        dem_log::error("dem_cmd_gen: cannot draw a command");
        item.cmd = fill(DEM_OP_SEARCH, KEY_PRESENT);
      end
      return item.cmd;
    endfunction

    // The descriptor for a drawn opcode and key source
    function dem_cmd_t fill(bit [DEM_OPCODE_BITS-1:0] opcode, dem_key_source_e source);
      dem_cmd_t c;
      c = '{default: '0};
      c.opcode = opcode;
      c.action = rng.action();
      case (opcode)
        DEM_OP_LOADPOLY, DEM_OP_REHASH: fill_ctrl(c);
        default: c.key = draw_key(opcode, source);
      endcase
      return c;
    endfunction

    local function dem_key_t draw_key(bit [DEM_OPCODE_BITS-1:0] opcode, dem_key_source_e source);
      dem_key_t key;
      if (universe.size() == 0) source = (opcode == DEM_OP_INSERT) ? KEY_FRESH : KEY_ABSENT;
      case (source)
        KEY_FRESH: begin
          key = rng.key();
          add(key);
        end
        KEY_ABSENT: begin
          if (pool.absent.size() > 0) key = pool.absent[rng.below(pool.absent.size())];
          else key = rng.key();
        end
        KEY_COLLIDING: begin
          if (pool.maker == null) begin
            key = rng.key();
          end else if (opcode == DEM_OP_INSERT) begin
            key = pool.maker.bucket_collider();
          end else if (!pool.maker.false_digest(universe, int'(rng.range(1, DEM_WAYS - 1)), key)) begin
            key = rng.key();
          end
          if (opcode == DEM_OP_INSERT) add(key);
        end
        default: key = present_key();
      endcase
      return key;
    endfunction

    // A key of the universe, one the model holds where a few tries find one
    local function dem_key_t present_key();
      dem_key_t key;
      for (int i = 0; i < 4; i++) begin
        key = universe[rng.below(universe.size())];
        if (model == null || model.present(key)) break;
      end
      return key;
    endfunction

    local function void fill_ctrl(ref dem_cmd_t c);
      ctrl.loadpoly = (c.opcode == DEM_OP_LOADPOLY);
      ctrl.spare = (model != null) ? model.spare_way() : DEM_WAYS - 1;
      ctrl.paused = (model != null) && model.migration_state() == int'(DEM_MIG_PAUSED);
      ctrl.paused_from = (model != null) ? model.migration_from() : 0;
      ctrl.paused_to = (model != null) ? model.migration_to() : 0;
      if (ctrl.randomize() == 0) begin
        failures++;
        dem_log::error("dem_cmd_gen: cannot draw LOADPOLY or REHASH fields");
      end
      c.way = 3'(ctrl.way);
      c.to = 3'(ctrl.to);
      c.degree = 6'(ctrl.degree);

      // Fields the command does not use are ignored, so they carry noise
      c.reflect = rng.percent(50);
      c.poly = 32'(rng.next()) | 32'h1;
      c.init = 32'(rng.next());
      c.xorout = 32'(rng.next());
      if (!ctrl.loadpoly && rng.percent(50)) c.degree = 6'(rng.next());
      if (ctrl.loadpoly && rng.percent(50)) c.to = 3'(rng.next());
    endfunction

    // After a reset the table is empty, so keys start again
    function void restart();
      universe.delete();
      if (pool.maker != null) pool.maker.reset();
    endfunction
  endclass

  // A lookup burst: a number of cycles, each offering a lookup with some
  // chance, then idle cycles. The mix sets how many lookups name present
  // keys, absent keys and false digest keys.
  typedef enum int {
    MIX_HITS,
    MIX_MISSES,
    MIX_FALSE,
    MIX_EVEN
  } dem_lkp_mix_e;

  class dem_lkp_burst;
    bit gaps;

    rand int unsigned length;
    rand int unsigned idle;
    rand int unsigned valid_percent;
    rand dem_lkp_mix_e mix;

    int unsigned hit_percent;
    int unsigned false_percent;

    constraint c_length {length inside {[64 : 1024]};}

    constraint c_gaps {
      if (gaps) {
        valid_percent dist {
          100 := 50,
          [60 : 99] :/ 35,
          [10 : 59] :/ 15
        };
        idle dist {
          0 := 50,
          [1 : 4] :/ 30,
          [5 : 40] :/ 20
        };
      } else {
        valid_percent == 100;
        idle == 0;
      }
    }

    constraint c_mix {
      mix dist {
        MIX_HITS := 40,
        MIX_MISSES := 20,
        MIX_FALSE := 20,
        MIX_EVEN := 20
      };
    }

    function void post_randomize();
      case (mix)
        MIX_HITS: begin
          hit_percent   = 80;
          false_percent = 5;
        end
        MIX_MISSES: begin
          hit_percent   = 20;
          false_percent = 5;
        end
        MIX_FALSE: begin
          hit_percent   = 30;
          false_percent = 50;
        end
        default: begin
          hit_percent   = 34;
          false_percent = 33;
        end
      endcase
    endfunction
  endclass

  // AXI pacing for a run of transactions: valid delays on AW, W and AR, the
  // order of AW and W, and ready patterns on B and R
  typedef enum int {
    ORDER_AW_FIRST,
    ORDER_W_FIRST,
    ORDER_TOGETHER,
    ORDER_ANY
  } dem_write_order_e;

  class dem_axi_pattern;
    rand int unsigned aw_delay_max;
    rand int unsigned w_delay_max;
    rand int unsigned ar_delay_max;
    rand dem_write_order_e write_order;
    rand int unsigned b_ready_percent;
    rand int unsigned r_ready_percent;
    rand int unsigned b_stall_max;
    rand int unsigned r_stall_max;
    rand int unsigned life;

    constraint c_delays {
      aw_delay_max dist {
        0 := 40,
        [1 : 3] :/ 40,
        [4 : 15] :/ 20
      };
      w_delay_max dist {
        0 := 40,
        [1 : 3] :/ 40,
        [4 : 15] :/ 20
      };
      ar_delay_max dist {
        0 := 40,
        [1 : 3] :/ 40,
        [4 : 15] :/ 20
      };
    }

    constraint c_order {
      write_order dist {
        ORDER_AW_FIRST := 20,
        ORDER_W_FIRST := 20,
        ORDER_TOGETHER := 20,
        ORDER_ANY := 40
      };
    }

    constraint c_ready {
      b_ready_percent dist {
        100 := 30,
        [50 : 99] :/ 50,
        [10 : 49] :/ 20
      };
      r_ready_percent dist {
        100 := 30,
        [50 : 99] :/ 50,
        [10 : 49] :/ 20
      };
      b_stall_max inside {[1 : 12]};
      r_stall_max inside {[1 : 12]};
    }

    constraint c_life {life inside {[64 : 511]};}
  endclass

  // When in a test rst_n is asserted, and for how long
  typedef enum int {
    RESET_IN_TRAFFIC,
    RESET_IN_WALK,
    RESET_IN_INIT
  } dem_reset_moment_e;

  class dem_reset_point;
    int unsigned chance;

    rand bit enabled;
    rand dem_reset_moment_e moment;
    rand int unsigned delay;
    rand int unsigned hold;

    constraint c_enabled {
      enabled dist {
        1'b1 := chance,
        1'b0 := 100 - chance
      };
    }

    constraint c_moment {
      moment dist {
        RESET_IN_TRAFFIC := 50,
        RESET_IN_WALK := 30,
        RESET_IN_INIT := 20
      };
    }

    constraint c_timing {
      hold inside {[1 : 20]};
      if (moment == RESET_IN_INIT) delay inside {[1 : DEM_BUCKETS - 1]};
      else delay inside {[20 : 3000]};
    }

    function new();
      chance = 50;
    endfunction
  endclass

  // One phase of the random test: its length, command mix, whether software
  // stops popping completions for a while, and learning (flow build)
  typedef enum int {
    PHASE_BALANCED,
    PHASE_INSERTS,
    PHASE_CROWD,
    PHASE_REHASH,
    PHASE_CONTROL
  } dem_phase_mix_e;

  class dem_phase_item;
    bit learn_allowed;
    int unsigned learn_percent;

    rand dem_phase_mix_e mix;
    rand int unsigned commands;
    rand bit learning;
    rand int unsigned stall_after;
    rand int unsigned stall_cycles;

    constraint c_mix {
      mix dist {
        PHASE_BALANCED := 30,
        PHASE_INSERTS := 15,
        PHASE_CROWD := 20,
        PHASE_REHASH := 15,
        PHASE_CONTROL := 20
      };
    }

    constraint c_length {commands inside {[100 : 400]};}

    constraint c_learning {
      learning dist {
        1'b1 := learn_percent,
        1'b0 := 100 - learn_percent
      };
    }

    function new();
      learn_percent = 40;
    endfunction

    function void pre_randomize();
      if (!learn_allowed) learn_percent = 0;
    endfunction

    // No learning beside a walk start, whose order against a learn insert
    // the testbench cannot see
    function void post_randomize();
      if (mix == PHASE_REHASH || mix == PHASE_CONTROL) learning = 1'b0;
    endfunction

    constraint c_stall {
      stall_after inside {[50 : 2000]};
      stall_cycles dist {
        0 := 40,
        [500 : 3000] :/ 60
      };
    }
  endclass
