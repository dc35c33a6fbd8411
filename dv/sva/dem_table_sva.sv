// Table invariants on dem_top, bound into every instance
module dem_table_sva (
    clk,
    rst_n,
    lkp_valid,
    lkp_ready,
    lkp_key,
    res_valid,
    res_hit,
    top_kind_f,
    top_kind_m,
    top_kind_d,
    top_kind_s,
    bkt_init_done,
    hash_ready,
    hash_load_ready,
    upd_bkt_we,
    upd_bkt_addr,
    upd_bkt_wdata,
    upd_key_we,
    upd_kb_addr,
    upd_key_wdata,
    upd_stash_we,
    upd_stash_index,
    upd_stash_valid,
    upd_stash_key,
    key_way_hit_s,
    key_stash_hit_c,
    upd_busy,
    upd_mig_state,
    upd_move_done,
    upd_move_result,
    upd_spare,
    upd_mig_from,
    upd_mig_start,
    upd_mig_resume,
    mig_bucket
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  localparam integer BANK_DEPTH = DEM_BUCKETS * DEM_SLOTS;
  localparam integer RES_DELAY = DEM_LATENCY + 1;

  input logic clk;
  input logic rst_n;
  input logic lkp_valid;
  input logic lkp_ready;
  input logic [DEM_KEY_BITS-1:0] lkp_key;
  input logic res_valid;
  input logic res_hit;
  input logic [DEM_KIND_BITS-1:0] top_kind_f;
  input logic [DEM_KIND_BITS-1:0] top_kind_m;
  input logic [DEM_KIND_BITS-1:0] top_kind_d;
  input logic [DEM_KIND_BITS-1:0] top_kind_s;
  input logic bkt_init_done;
  input logic hash_ready;
  input logic hash_load_ready;
  input logic [DEM_WAYS-1:0] upd_bkt_we;
  input logic [DEM_WAYS*DEM_BUCKET_BITS-1:0] upd_bkt_addr;
  input logic [DEM_WAYS*DEM_BW_BITS-1:0] upd_bkt_wdata;
  input logic [DEM_WAYS-1:0] upd_key_we;
  input logic [DEM_WAYS*DEM_KB_ADDR_BITS-1:0] upd_kb_addr;
  input logic [DEM_WAYS*DEM_KEY_BITS-1:0] upd_key_wdata;
  input logic upd_stash_we;
  input logic [DEM_STASH_BITS-1:0] upd_stash_index;
  input logic upd_stash_valid;
  input logic [DEM_KEY_BITS-1:0] upd_stash_key;
  input logic [DEM_WAYS-1:0] key_way_hit_s;
  input logic key_stash_hit_c;
  input logic upd_busy;
  input logic [DEM_MIG_BITS-1:0] upd_mig_state;
  input logic upd_move_done;
  input logic [DEM_MOVE_BITS-1:0] upd_move_result;
  input logic [DEM_WAY_BITS-1:0] upd_spare;
  input logic [DEM_WAY_BITS-1:0] upd_mig_from;
  input logic upd_mig_start;
  input logic upd_mig_resume;
  input logic [DEM_BUCKET_BITS-1:0] mig_bucket;

  typedef logic [DEM_KEY_BITS-1:0] key_t;

  // Shadow of the table, built from the write ports. A WRITE slot writes the
  // bucket memories at _f, the stash at _m and the key banks at _d, and we
  // count its keys only once all three are done, at _k.
  logic [DEM_BW_BITS-1:0] bucket_word[DEM_WAYS][DEM_BUCKETS];
  key_t bank_key[DEM_WAYS][BANK_DEPTH];
  logic stash_valid[DEM_STASH_ENTRIES];
  key_t stash_key[DEM_STASH_ENTRIES];
  int key_copies[key_t];

  // Slots and stash entry touched by the WRITE in flight, as they were before it
  logic write_open;
  logic [DEM_SLOTS-1:0] touched_slots[DEM_WAYS];
  logic [DEM_BUCKET_BITS-1:0] touched_bucket[DEM_WAYS];
  logic [DEM_SLOTS-1:0] old_valid[DEM_WAYS];
  key_t old_key[DEM_WAYS][DEM_SLOTS];
  logic stash_touched;
  logic [DEM_STASH_BITS-1:0] stash_touched_index;
  logic old_stash_valid;
  key_t old_stash_key;

  // Results of the last WRITE to commit
  logic commit_done;
  logic commit_duplicate;
  logic commit_bad_word;

  logic write_at_f;
  logic write_at_m;
  logic write_at_d;
  logic write_at_k;

  assign write_at_f = (top_kind_f == DEM_KIND_WRITE);
  assign write_at_m = (top_kind_m == DEM_KIND_WRITE);
  assign write_at_d = (top_kind_d == DEM_KIND_WRITE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_at_k <= 1'b0;
    end else begin
      write_at_k <= write_at_d;
    end
  end

  function automatic logic word_consistent(input logic [DEM_BW_BITS-1:0] word);
    logic [DEM_SLOTS-1:0] valid;
    valid = word[DEM_BW_VALID_LSB+:DEM_SLOTS];
    word_consistent = (word[DEM_BW_OCC_LSB+:DEM_OCC_BITS] == $countones(valid));
    for (int slot = 0; slot < DEM_SLOTS; slot++) begin
      for (int other = slot + 1; other < DEM_SLOTS; other++) begin
        if (valid[slot] && valid[other] &&
            (word[DEM_BW_DIGEST_LSB+slot*DEM_DIGEST_BITS+:DEM_DIGEST_BITS] ==
             word[DEM_BW_DIGEST_LSB+other*DEM_DIGEST_BITS+:DEM_DIGEST_BITS])) begin
          word_consistent = 1'b0;
        end
      end
    end
  endfunction

  function automatic int copies_of(input key_t key);
    copies_of = key_copies.exists(key) ? key_copies[key] : 0;
  endfunction

  function automatic void count_copy(input key_t key, input int change);
    key_copies[key] = copies_of(key) + change;
  endfunction

  // Memory writes, and the sweep that empties the table after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int way = 0; way < DEM_WAYS; way++) begin
        for (int bucket = 0; bucket < DEM_BUCKETS; bucket++) begin
          bucket_word[way][bucket] <= '0;
        end
      end
      for (int entry = 0; entry < DEM_STASH_ENTRIES; entry++) begin
        stash_valid[entry] <= 1'b0;
      end
    end else begin
      for (int way = 0; way < DEM_WAYS; way++) begin
        if (write_at_f && upd_bkt_we[way]) begin
          bucket_word[way][upd_bkt_addr[way*DEM_BUCKET_BITS+:DEM_BUCKET_BITS]] <=
              upd_bkt_wdata[way*DEM_BW_BITS+:DEM_BW_BITS];
        end
        if (write_at_d && upd_key_we[way]) begin
          bank_key[way][upd_kb_addr[way*DEM_KB_ADDR_BITS+:DEM_KB_ADDR_BITS]] <=
              upd_key_wdata[way*DEM_KEY_BITS+:DEM_KEY_BITS];
        end
      end
      if (write_at_m && upd_stash_we) begin
        stash_valid[upd_stash_index] <= upd_stash_valid;
        stash_key[upd_stash_index]   <= upd_stash_key;
      end
    end
  end

  // Capture the touched slots at _f, before any of the WRITE lands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_open <= 1'b0;
    end else if (write_at_f) begin
      write_open <= 1'b1;
      for (int way = 0; way < DEM_WAYS; way++) begin
        logic [ DEM_BUCKET_BITS-1:0] bucket;
        logic [DEM_KB_ADDR_BITS-1:0] address;
        bucket  = upd_bkt_addr[way*DEM_BUCKET_BITS+:DEM_BUCKET_BITS];
        address = upd_kb_addr[way*DEM_KB_ADDR_BITS+:DEM_KB_ADDR_BITS];
        touched_slots[way]  <= '0;
        touched_bucket[way] <= bucket;
        if (upd_bkt_we[way]) begin
          touched_slots[way] <= '1;
        end else if (upd_key_we[way]) begin
          bucket = address[DEM_KB_ADDR_BITS-1:DEM_SLOT_BITS];
          touched_bucket[way] <= bucket;
          touched_slots[way]  <= DEM_SLOTS'(1) << address[DEM_SLOT_BITS-1:0];
        end
        old_valid[way] <= bucket_word[way][bucket][DEM_BW_VALID_LSB+:DEM_SLOTS];
        for (int slot = 0; slot < DEM_SLOTS; slot++) begin
          old_key[way][slot] <= bank_key[way][bucket*DEM_SLOTS+slot];
        end
      end
      stash_touched <= upd_stash_we;
      stash_touched_index <= upd_stash_index;
      old_stash_valid <= stash_valid[upd_stash_index];
      old_stash_key <= stash_key[upd_stash_index];
    end else if (write_at_k) begin
      write_open <= 1'b0;
    end
  end

  // Commit at _k: take the old copies out of the count, put the new ones in,
  // and flag a key that is now held twice
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_copies.delete();
      commit_done <= 1'b0;
      commit_duplicate <= 1'b0;
      commit_bad_word <= 1'b0;
    end else begin
      commit_done <= 1'b0;
      if (write_at_k && write_open) begin
        logic duplicate;
        logic bad_word;
        logic [DEM_SLOTS-1:0] new_valid;
        key_t new_key;
        duplicate = 1'b0;
        bad_word  = 1'b0;
        for (int way = 0; way < DEM_WAYS; way++) begin
          if (touched_slots[way] != '0) begin
            bad_word = bad_word || !word_consistent(bucket_word[way][touched_bucket[way]]);
          end
          for (int slot = 0; slot < DEM_SLOTS; slot++) begin
            if (touched_slots[way][slot] && old_valid[way][slot]) begin
              count_copy(old_key[way][slot], -1);
            end
          end
        end
        if (stash_touched && old_stash_valid) begin
          count_copy(old_stash_key, -1);
        end
        for (int way = 0; way < DEM_WAYS; way++) begin
          new_valid = bucket_word[way][touched_bucket[way]][DEM_BW_VALID_LSB+:DEM_SLOTS];
          for (int slot = 0; slot < DEM_SLOTS; slot++) begin
            if (touched_slots[way][slot] && new_valid[slot]) begin
              new_key = bank_key[way][touched_bucket[way]*DEM_SLOTS+slot];
              count_copy(new_key, 1);
            end
          end
        end
        if (stash_touched && stash_valid[stash_touched_index]) begin
          count_copy(stash_key[stash_touched_index], 1);
        end
        for (int way = 0; way < DEM_WAYS; way++) begin
          new_valid = bucket_word[way][touched_bucket[way]][DEM_BW_VALID_LSB+:DEM_SLOTS];
          for (int slot = 0; slot < DEM_SLOTS; slot++) begin
            if (touched_slots[way][slot] && new_valid[slot]) begin
              new_key   = bank_key[way][touched_bucket[way]*DEM_SLOTS+slot];
              duplicate = duplicate || (copies_of(new_key) > 1);
            end
          end
        end
        if (stash_touched && stash_valid[stash_touched_index]) begin
          duplicate = duplicate || (copies_of(stash_key[stash_touched_index]) > 1);
        end
        commit_done <= 1'b1;
        commit_duplicate <= duplicate;
        commit_bad_word <= bad_word;
      end
    end
  end

  // Digests unique within a bucket and occupancy equal to the valid slots, in
  // every word written; nothing else changes a bucket word after the sweep
  for (genvar way = 0; way < DEM_WAYS; way++) begin : g_way
    logic word_ok_f;

    assign word_ok_f = word_consistent(upd_bkt_wdata[way*DEM_BW_BITS+:DEM_BW_BITS]);

    a_bucket_word_written :
    assert property (@(posedge clk) disable iff (!rst_n || !bkt_init_done)
        write_at_f && upd_bkt_we[way] |-> word_ok_f)
    else $error("way %0d: bucket word written with a repeated digest or a wrong occupancy", way);
  end

  a_bucket_words_committed :
  assert property (@(posedge clk) disable iff (!rst_n || !bkt_init_done)
      commit_done |-> !commit_bad_word)
  else $error("bucket word breaks digest uniqueness or occupancy after a WRITE");

  // A WRITE is planned from the bucket words its PROBE read, and no other
  // write lands in between, so it changes at most one slot of each bucket
  // (the slot it fills, empties or hands to a relocated entry)
  function automatic int changed_slots(input logic [DEM_BW_BITS-1:0] old_word,
                                       input logic [DEM_BW_BITS-1:0] new_word);
    changed_slots = 0;
    for (int slot = 0; slot < DEM_SLOTS; slot++) begin
      if (old_word[DEM_BW_VALID_LSB+slot] != new_word[DEM_BW_VALID_LSB+slot] ||
          (old_word[DEM_BW_VALID_LSB+slot] &&
           old_word[DEM_BW_DIGEST_LSB+slot*DEM_DIGEST_BITS+:DEM_DIGEST_BITS] !=
           new_word[DEM_BW_DIGEST_LSB+slot*DEM_DIGEST_BITS+:DEM_DIGEST_BITS])) begin
        changed_slots++;
      end
    end
  endfunction

  for (genvar way = 0; way < DEM_WAYS; way++) begin : g_plan
    logic plan_ok_f;

    assign plan_ok_f = changed_slots(
        bucket_word[way][upd_bkt_addr[way*DEM_BUCKET_BITS+:DEM_BUCKET_BITS]],
        upd_bkt_wdata[way*DEM_BW_BITS+:DEM_BW_BITS]
    ) <= 1;

    a_write_plan_current :
    assert property (@(posedge clk) disable iff (!rst_n || !bkt_init_done)
        write_at_f && upd_bkt_we[way] |-> plan_ok_f)
    else $error("way %0d: bucket write changes more than one slot of the word in memory", way);
  end

  // The spare holds nothing outside a migration, and a walk leaves the old
  // way's buckets empty behind it (the bucket number is stale in the cycle
  // in which a new walk starts)
  logic [DEM_WAYS-1:0] spare_empty;
  logic [DEM_WAYS-1:0] walked_empty;

  always_comb begin
    for (int way = 0; way < DEM_WAYS; way++) begin
      spare_empty[way]  = 1'b1;
      walked_empty[way] = 1'b1;
      for (int bucket = 0; bucket < DEM_BUCKETS; bucket++) begin
        if (bucket_word[way][bucket][DEM_BW_VALID_LSB+:DEM_SLOTS] != '0) begin
          spare_empty[way] = 1'b0;
          if (bucket < mig_bucket) begin
            walked_empty[way] = 1'b0;
          end
        end
      end
    end
  end

  a_spare_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !bkt_init_done)
      upd_mig_state == DEM_MIG_IDLE |-> spare_empty[upd_spare])
  else $error("spare way %0d holds an entry outside a migration", $sampled(upd_spare));

  a_walked_buckets_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !bkt_init_done)
      upd_mig_state != DEM_MIG_IDLE && !(upd_mig_start && !upd_mig_resume) |->
      walked_empty[upd_mig_from])
  else $error("old way %0d holds an entry below the walk's bucket %0d", $sampled(upd_mig_from),
              $sampled(mig_bucket));

  // No key held twice across the ways and the stash, counted at every WRITE,
  // so a move that left its old copy for a later slot would show here
  a_key_once :
  assert property (@(posedge clk) disable iff (!rst_n || !bkt_init_done)
      commit_done |-> !commit_duplicate)
  else $error("a key is held twice in the table after a WRITE");

  // Lookups in flight: a key present from acceptance to result must hit once
  logic lookup_due[RES_DELAY];
  logic present_due[RES_DELAY];
  key_t lookup_key[RES_DELAY];
  logic stash_hit_s;
  logic [DEM_WAYS:0] hits_s;
  logic present_at_select;
  logic present_at_result;

  function automatic logic key_present(input key_t key);
    key_present = (copies_of(key) != 0);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < RES_DELAY; stage++) begin
        lookup_due[stage]  <= 1'b0;
        present_due[stage] <= 1'b0;
      end
      stash_hit_s <= 1'b0;
    end else begin
      lookup_due[0]  <= lkp_valid && lkp_ready;
      present_due[0] <= lkp_valid && lkp_ready && key_present(lkp_key);
      lookup_key[0]  <= lkp_key;
      for (int stage = 1; stage < RES_DELAY; stage++) begin
        lookup_due[stage]  <= lookup_due[stage-1];
        present_due[stage] <= present_due[stage-1] && key_present(lookup_key[stage-1]);
        lookup_key[stage]  <= lookup_key[stage-1];
      end
      stash_hit_s <= key_stash_hit_c;
    end
  end

  assign hits_s = {stash_hit_s, key_way_hit_s};

  // A lookup's select stage is DEM_STAGE_S edges after its accept edge, and
  // its result DEM_LATENCY edges after
  always_comb begin
    present_at_select = present_due[DEM_STAGE_S] && key_present(lookup_key[DEM_STAGE_S]);
    present_at_result = present_due[RES_DELAY-1] && key_present(lookup_key[RES_DELAY-1]);
  end

  a_one_hit_at_most :
  assert property (@(posedge clk) disable iff (!rst_n) top_kind_s == DEM_KIND_LOOKUP |-> $onehot0(
      hits_s
  ))
  else $error("lookup hit %0d times at the select stage", $countones($sampled(hits_s)));

  a_present_key_hits_once :
  assert property (@(posedge clk) disable iff (!rst_n) present_at_select |-> $onehot(hits_s))
  else $error("lookup of a present key hit %0d times", $countones($sampled(hits_s)));

  a_present_key_result :
  assert property (@(posedge clk) disable iff (!rst_n) present_at_result |-> res_valid && res_hit)
  else $error("lookup of a present key missed");

  // Progress
  int unsigned busy_cycles;
  int unsigned walk_cycles;
  logic builder_busy;
  logic walk_step;

  assign builder_busy = hash_ready && !hash_load_ready;
  assign walk_step = upd_move_done && (upd_move_result == DEM_MOVE_DONE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_cycles <= 0;
      walk_cycles <= 0;
    end else begin
      if (!upd_busy) begin
        busy_cycles <= 0;
      end else if (!builder_busy) begin
        busy_cycles <= busy_cycles + 1;
      end
      if (upd_mig_state != DEM_MIG_RUNNING || walk_step) begin
        walk_cycles <= 0;
      end else if (!builder_busy) begin
        walk_cycles <= walk_cycles + 1;
      end
    end
  end

  a_operation_ends :
  assert property (@(posedge clk) disable iff (!rst_n) busy_cycles <= DEM_OP_CYCLES_MAX)
  else $error("update engine busy for more than %0d cycles", DEM_OP_CYCLES_MAX);

  a_walk_moves :
  assert property (@(posedge clk) disable iff (!rst_n) walk_cycles <= DEM_WALK_CYCLES_MAX)
  else $error("running walk made no move and did not end in %0d cycles", DEM_WALK_CYCLES_MAX);

  // Cover points
  c_relocation_commit :
  cover property (@(posedge clk) disable iff (!rst_n) commit_done && ($countones(
      upd_bkt_we
  ) > 1) && !upd_stash_we);

  c_present_key_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) present_at_result);

endmodule

bind dem_top dem_table_sva u_dem_table_sva (
    .clk(clk),
    .rst_n(top_rst_n),
    .lkp_valid(lkp_valid),
    .lkp_ready(lkp_ready),
    .lkp_key(lkp_key),
    .res_valid(res_valid),
    .res_hit(res_hit),
    .top_kind_f(top_kind_f),
    .top_kind_m(top_kind_m),
    .top_kind_d(top_kind_d),
    .top_kind_s(top_kind_s),
    .bkt_init_done(bkt_init_done),
    .hash_ready(hash_ready),
    .hash_load_ready(hash_load_ready),
    .upd_bkt_we(upd_bkt_we),
    .upd_bkt_addr(upd_bkt_addr),
    .upd_bkt_wdata(upd_bkt_wdata),
    .upd_key_we(upd_key_we),
    .upd_kb_addr(upd_kb_addr),
    .upd_key_wdata(upd_key_wdata),
    .upd_stash_we(upd_stash_we),
    .upd_stash_index(upd_stash_index),
    .upd_stash_valid(upd_stash_valid),
    .upd_stash_key(upd_stash_key),
    .key_way_hit_s(key_way_hit_s),
    .key_stash_hit_c(u_key.key_stash_hit_c),
    .upd_busy(upd_busy),
    .upd_mig_state(upd_mig_state),
    .upd_move_done(upd_move_done),
    .upd_move_result(upd_move_result),
    .upd_spare(upd_spare),
    .upd_mig_from(upd_mig_from),
    .upd_mig_start(upd_mig_start),
    .upd_mig_resume(upd_mig_resume),
    .mig_bucket(mig_bucket)
);
