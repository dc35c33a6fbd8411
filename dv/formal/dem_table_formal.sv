// Formal harness of the table invariants on the whole top level
module dem_table_formal (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_rready,
    lkp_valid,
    lkp_key,
    lkp_tag
);
  `include "dem_build.vh"
  `include "dem_defs.vh"
  `include "dem_formal.vh"

  localparam integer BANK_DEPTH = DEM_BUCKETS * DEM_SLOTS;
  localparam integer ENTRY_BITS = DEM_BUCKET_BITS + DEM_DIGEST_BITS;
  localparam integer TABLE_ENTRIES = DEM_WAYS * BANK_DEPTH + DEM_STASH_ENTRIES;
  localparam integer RES_DELAY = DEM_LATENCY + 1;
  localparam integer SELECT_DELAY = DEM_STAGE_S + 1;

  input wire clk;
  input wire rst_n;
  input wire [DEM_AXI_ADDR_BITS-1:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_awvalid;
  input wire [DEM_AXI_DATA_BITS-1:0] s_axil_wdata;
  input wire [DEM_AXI_DATA_BITS/8-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  input wire s_axil_bready;
  input wire [DEM_AXI_ADDR_BITS-1:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  input wire s_axil_arvalid;
  input wire s_axil_rready;
  input wire lkp_valid;
  input wire [DEM_KEY_BITS-1:0] lkp_key;
  input wire [DEM_TAG_BITS-1:0] lkp_tag;

  wire s_axil_awready;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire [DEM_AXI_DATA_BITS-1:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  wire lkp_ready;
  wire res_valid;
  wire res_hit;
  wire [DEM_ACTION_BITS-1:0] res_action;
  wire [DEM_WAY_BITS-1:0] res_way;
  wire [DEM_BUCKET_BITS-1:0] res_bucket;
  wire [DEM_SLOT_BITS-1:0] res_slot;
  wire res_stash;
  wire [DEM_STASH_BITS-1:0] res_stash_index;
  wire [DEM_TAG_BITS-1:0] res_tag;
  wire irq;

  dem_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .lkp_valid(lkp_valid),
      .lkp_ready(lkp_ready),
      .lkp_key(lkp_key),
      .lkp_tag(lkp_tag),
      .res_valid(res_valid),
      .res_hit(res_hit),
      .res_action(res_action),
      .res_way(res_way),
      .res_bucket(res_bucket),
      .res_slot(res_slot),
      .res_stash(res_stash),
      .res_stash_index(res_stash_index),
      .res_tag(res_tag),
      .irq(irq)
  );

  // Start in reset
  reg first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always @(*) begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // Tracked key: the first key of the hash stand-in's set, so free but fixed
  // for the whole run
  localparam integer SET_KEYS = DEM_FORMAL_SET_KEYS;

  wire [DEM_KEY_BITS-1:0] tracked_key = dut.u_hash.hash_key_set[DEM_KEY_BITS-1:0];

  // Commands use keys of the set. A command that uses its key takes at least
  // one update slot, and slots are 16 cycles apart, so a run of at most
  // SET_KEYS slots sees no more such commands than there are free keys, and
  // the set can match any choice of their keys.
  reg [SET_KEYS-1:0] command_key_match;
  integer index;

  always @(*) begin
    for (index = 0; index < SET_KEYS; index = index + 1) begin
      command_key_match[index] =
          (dut.u_hash.hash_key_set[index*DEM_KEY_BITS+:DEM_KEY_BITS] == dut.u_upd.cmd_op_key);
    end
    if (dut.u_upd.cmd_op_valid) begin
      assume (|command_key_match);
    end
  end

`ifdef DEM_FORMAL_SCENARIO_PLACE
  `define DEM_FORMAL_SCENARIO
`endif
`ifdef DEM_FORMAL_SCENARIO_MOVE
  `define DEM_FORMAL_SCENARIO
`endif
`ifdef DEM_FORMAL_SCENARIO_SWAP
  `define DEM_FORMAL_SCENARIO
`endif
`ifdef DEM_FORMAL_SCENARIO_SPARE
  `define DEM_FORMAL_SCENARIO
`endif
`ifdef DEM_FORMAL_SCENARIO_PAUSE
  `define DEM_FORMAL_SCENARIO
`endif

  wire engine_rst_n = dut.u_upd.rst_n;
  wire op_taken = dut.u_upd.cmd_op_valid && dut.u_upd.upd_op_ready;

  // A scenario offers its next command as soon as the engine is free. The
  // table changes only in update slots and a command that comes later only
  // moves its slots later, while lookups stay free in every cycle, so every
  // offset between a slot and a lookup is still seen.
  wire command_wanted = engine_rst_n && dut.u_upd.upd_table_ready && !dut.u_upd.upd_busy;

`ifdef DEM_FORMAL_SCENARIO
  // Scenario jobs: reset only in the first cycle. A later reset leaves the
  // reset registers as the first one does and every other register and
  // memory with a value it could also have started with, so a run with a
  // later reset continues like a shorter run from the start, which the same
  // job already checks.
  always @(*) begin
    if (!first_cycle) begin
      assume (rst_n);
    end
  end

  // Lookups of the tracked key only, with tag 0. At the formal size there is
  // no learn unit, and every memory is read by the slot at one stage and
  // written only by a WRITE slot, so lookups cannot change the table. The
  // tag is only carried to the result.
  always @(*) begin
    if (lkp_valid) begin
      assume (lkp_key == tracked_key);
    end
    assume (lkp_tag == {DEM_TAG_BITS{1'b0}});
  end

  // The scenarios run past SET_KEYS slots, but an INSERT of a key that is
  // not present takes a PROBE and a WRITE at least, because FULL without a
  // WRITE needs a full stash. The eight slots of the placement jobs thus
  // use at most four keys, the migration jobs one and the spare jobs two.
  // The pause jobs fix their keys.
`endif

`ifdef DEM_FORMAL_NO_LOOKUPS
  // No lookups, for the jobs that check only the table, which lookups
  // cannot change (see above)
  always @(*) begin
    assume (!lkp_valid);
  end
`endif

`ifdef DEM_FORMAL_SCENARIO_PLACE
  // Placement scenario: INSERTs only, with free keys of the set and free
  // actions. The free hash can give set keys the same buckets and digests, so
  // the third INSERT can find no eligible candidate, relocate a victim or go
  // to the stash.
  always @(*) begin
    if (dut.u_upd.cmd_op_valid) begin
      assume (dut.u_upd.cmd_op_opcode == DEM_OP_INSERT);
    end
    if (command_wanted) begin
      assume (dut.u_upd.cmd_op_valid);
    end
  end
`endif

`ifdef DEM_FORMAL_SCENARIO_MOVE
  // Migration scenario: one INSERT, then a LOADPOLY of the spare or not, then
  // a REHASH of an active way into the spare, and no command after it, so
  // the walk has the engine to itself and moves the key and swaps the roles
  // within the depth. A second INSERT would add five slots and put the swap
  // past the depth. The key, its action, the from way and the hash of every
  // way (the spare's included) stay free.
  reg insert_taken;
  reg loadpoly_taken;
  reg rehash_taken;

  always @(posedge clk) begin
    if (!engine_rst_n) begin
      insert_taken   <= 1'b0;
      loadpoly_taken <= 1'b0;
      rehash_taken   <= 1'b0;
    end else if (op_taken) begin
      insert_taken <= 1'b1;
      if (dut.u_upd.cmd_op_opcode == DEM_OP_LOADPOLY) begin
        loadpoly_taken <= 1'b1;
      end
      if (dut.u_upd.cmd_op_opcode == DEM_OP_REHASH) begin
        rehash_taken <= 1'b1;
      end
    end
  end

  always @(*) begin
    if (dut.u_upd.cmd_op_valid) begin
      assume (!rehash_taken);
      if (!insert_taken) begin
        assume (dut.u_upd.cmd_op_opcode == DEM_OP_INSERT);
      end else if (!loadpoly_taken) begin
        assume (dut.u_upd.cmd_op_opcode == DEM_OP_LOADPOLY ||
                dut.u_upd.cmd_op_opcode == DEM_OP_REHASH);
      end else begin
        assume (dut.u_upd.cmd_op_opcode == DEM_OP_REHASH);
      end
      if (dut.u_upd.cmd_op_opcode == DEM_OP_LOADPOLY) begin
        assume (dut.u_upd.cmd_op_way == dut.u_upd.upd_spare);
      end
      if (dut.u_upd.cmd_op_opcode == DEM_OP_REHASH) begin
        assume (dut.u_upd.cmd_op_way < DEM_WAYS && dut.u_upd.cmd_op_way != dut.u_upd.upd_spare);
        assume (dut.u_upd.cmd_op_to == dut.u_upd.upd_spare);
      end
    end
    if (command_wanted && !rehash_taken) begin
      assume (dut.u_upd.cmd_op_valid);
    end
  end
`endif

`ifdef DEM_FORMAL_SCENARIO_SWAP
  // Swap scenario: a REHASH of an active way into the spare, then one INSERT
  // while the walk runs, and no command after it. The old way is empty, so
  // the walk only scans it and swaps the roles about 50 cycles sooner than
  // after a move, while the key, placed in the other active way, is looked
  // up across the swap. The key, its action and the from way stay free.
  reg swap_rehash_taken;
  reg swap_insert_taken;

  always @(posedge clk) begin
    if (!engine_rst_n) begin
      swap_rehash_taken <= 1'b0;
      swap_insert_taken <= 1'b0;
    end else if (op_taken) begin
      swap_rehash_taken <= 1'b1;
      swap_insert_taken <= swap_rehash_taken;
    end
  end

  always @(*) begin
    if (dut.u_upd.cmd_op_valid) begin
      assume (!swap_insert_taken);
      if (!swap_rehash_taken) begin
        assume (dut.u_upd.cmd_op_opcode == DEM_OP_REHASH);
        assume (dut.u_upd.cmd_op_way < DEM_WAYS && dut.u_upd.cmd_op_way != dut.u_upd.upd_spare);
        assume (dut.u_upd.cmd_op_to == dut.u_upd.upd_spare);
      end else begin
        assume (dut.u_upd.cmd_op_opcode == DEM_OP_INSERT);
      end
    end
    if (command_wanted && !swap_insert_taken) begin
      assume (dut.u_upd.cmd_op_valid);
    end
  end
`endif

`ifdef DEM_FORMAL_SCENARIO_SPARE
  // Spare scenario: two INSERTs, then a REHASH of an active way into the
  // spare, and no command after it. The second key can make the other active
  // way's candidate bucket fuller than the spare's, or hold the moving key's
  // digest there, so the walk can place its entry in the spare. LOADPOLY is
  // left out, because the stand-in's LOADPOLY changes nothing and the
  // spare's hash is free from the start.
  reg [1:0] spare_taken;

  always @(posedge clk) begin
    if (!engine_rst_n) begin
      spare_taken <= 2'd0;
    end else if (op_taken && spare_taken != 2'd3) begin
      spare_taken <= spare_taken + 2'd1;
    end
  end

  always @(*) begin
    if (dut.u_upd.cmd_op_valid) begin
      assume (spare_taken != 2'd3);
      if (spare_taken != 2'd2) begin
        assume (dut.u_upd.cmd_op_opcode == DEM_OP_INSERT);
      end else begin
        assume (dut.u_upd.cmd_op_opcode == DEM_OP_REHASH);
        assume (dut.u_upd.cmd_op_way < DEM_WAYS && dut.u_upd.cmd_op_way != dut.u_upd.upd_spare);
        assume (dut.u_upd.cmd_op_to == dut.u_upd.upd_spare);
      end
    end
    if (command_wanted && spare_taken != 2'd3) begin
      assume (dut.u_upd.cmd_op_valid);
    end
  end
`endif

`ifdef DEM_FORMAL_SCENARIO_PAUSE
  // Pause scenario: six INSERTs, which can fill both active ways' candidate
  // buckets and the four stash entries, a REHASH of an active way into the
  // spare, one INSERT while the walk runs, which can take the moving key's
  // digest in the spare, then a DELETE and the same REHASH again, and no
  // command after them. Keys, actions, the from way and the hash stay free
  // unless fixed below.
  localparam integer PAUSE_COMMANDS = 10;
  localparam integer PAUSE_REHASH = 6;
  localparam integer PAUSE_DELETE = 8;
  localparam integer PAUSE_RESUME = 9;

  reg [3:0] pause_taken;

  always @(posedge clk) begin
    if (!engine_rst_n) begin
      pause_taken <= 4'd0;
    end else if (op_taken && pause_taken != PAUSE_COMMANDS) begin
      pause_taken <= pause_taken + 4'd1;
    end
  end

  // The DELETE waits until the walk has paused or ended, so that room is
  // made only after the pause. A DELETE while the walk runs is a command
  // between moves, which is another scenario.
  wire pause_walk_running = dut.u_upd.upd_mig_state == DEM_MIG_RUNNING;
  wire pause_held = pause_taken == PAUSE_DELETE && pause_walk_running;

  always @(*) begin
    if (dut.u_upd.cmd_op_valid) begin
      assume (pause_taken != PAUSE_COMMANDS);
      assume (!pause_held);
      if (pause_taken == PAUSE_REHASH) begin
        assume (dut.u_upd.cmd_op_opcode == DEM_OP_REHASH);
        assume (dut.u_upd.cmd_op_way < DEM_WAYS && dut.u_upd.cmd_op_way != dut.u_upd.upd_spare);
        assume (dut.u_upd.cmd_op_to == dut.u_upd.upd_spare);
      end else if (pause_taken == PAUSE_DELETE) begin
        assume (dut.u_upd.cmd_op_opcode == DEM_OP_DELETE);
      end else if (pause_taken == PAUSE_RESUME) begin
        assume (dut.u_upd.cmd_op_opcode == DEM_OP_REHASH);
        assume (dut.u_upd.cmd_op_way == dut.u_upd.upd_mig_from);
        assume (dut.u_upd.cmd_op_to == dut.u_upd.upd_spare);
      end else begin
        assume (dut.u_upd.cmd_op_opcode == DEM_OP_INSERT);
      end
    end
    if (command_wanted && pause_taken != PAUSE_COMMANDS && !pause_held) begin
      assume (dut.u_upd.cmd_op_valid);
    end
  end

`ifdef DEM_FORMAL_PAUSE_FIXED
  // Fixed values for the pause jobs: key n of the set is n + 1, every key
  // has bucket 1 in way 0, 2 in way 1 and 3 in the spare, with one digest
  // per way, the six INSERTs use the first six keys in order and every
  // later command the seventh, the REHASH moves way 0 and actions are 0.
  // Then the first key goes to way 0, the second to way 1, the next four to
  // the stash, and the seventh, taken just after the REHASH, to the spare.
  // The walk's move of the first key finds no room, so the walk pauses. The DELETE then
  // frees the spare slot, and the resumed walk moves the first key there.
  // The pause lies past cycle 450, and with only the hash pattern fixed the
  // cover search already took 13 seconds a step at step 146, so only this
  // one trace of the scenario is checked, with lookups still free in every
  // cycle.
  localparam integer FIXED_KEYS = 7;
  localparam integer FIXED_LAST = FIXED_KEYS - 1;
  localparam [ENTRY_BITS-1:0] FIXED_ENTRY_0 = {16'h1111, 2'd1};
  localparam [ENTRY_BITS-1:0] FIXED_ENTRY_1 = {16'h2222, 2'd2};
  localparam [ENTRY_BITS-1:0] FIXED_ENTRY_2 = {16'h3333, 2'd3};
  integer fixed_index;

  always @(*) begin
    for (fixed_index = 0; fixed_index < FIXED_KEYS; fixed_index = fixed_index + 1) begin
      assume (dut.u_hash.hash_key_set[fixed_index*DEM_KEY_BITS+:DEM_KEY_BITS] == fixed_index + 1);
      assume (dut.u_hash.g_way[0].hash_set_entries[fixed_index*ENTRY_BITS+:ENTRY_BITS] == FIXED_ENTRY_0);
      assume (dut.u_hash.g_way[1].hash_set_entries[fixed_index*ENTRY_BITS+:ENTRY_BITS] == FIXED_ENTRY_1);
      assume (dut.u_hash.g_way[2].hash_set_entries[fixed_index*ENTRY_BITS+:ENTRY_BITS] == FIXED_ENTRY_2);
    end
    if (dut.u_upd.cmd_op_valid) begin
      if (pause_taken < FIXED_LAST) begin
        assume (dut.u_upd.cmd_op_key == pause_taken + 1);
      end else begin
        assume (dut.u_upd.cmd_op_key == FIXED_KEYS);
      end
      if (pause_taken == PAUSE_REHASH) begin
        assume (dut.u_upd.cmd_op_way == 0);
      end
      assume (dut.u_upd.cmd_op_action == {DEM_ACTION_BITS{1'b0}});
    end
  end
`endif
`endif

  // Table as lookups see it. A WRITE slot writes the bucket memories at _f,
  // the stash at _m and the key banks at _d, so in its _m and _d cycles we
  // take the key bank words, and in its _m cycle the stash entry, from the
  // update engine's write port, which holds them until the slot is past _d.
  wire write_at_m = (dut.u_key.top_kind_m == DEM_KIND_WRITE);
  wire write_at_d = (dut.u_key.top_kind_d == DEM_KIND_WRITE);
  wire key_write_pending = write_at_m || write_at_d;
  wire stash_write_pending = write_at_m && dut.u_upd.upd_stash_we;

  wire [DEM_BW_BITS-1:0] bucket_word[0:DEM_WAYS-1][0:DEM_BUCKETS-1];
  wire [DEM_KEY_BITS-1:0] bank_key[0:DEM_WAYS-1][0:BANK_DEPTH-1];
  wire entry_valid[0:TABLE_ENTRIES-1];
  wire [DEM_KEY_BITS-1:0] entry_key[0:TABLE_ENTRIES-1];

  genvar way;
  genvar bucket;
  genvar slot;
  genvar entry;
  genvar other;
  generate
    for (way = 0; way < DEM_WAYS; way = way + 1) begin : g_way
      wire [DEM_KB_ADDR_BITS-1:0] write_addr;

      assign write_addr = dut.u_upd.upd_kb_addr[way*DEM_KB_ADDR_BITS+:DEM_KB_ADDR_BITS];

      for (bucket = 0; bucket < DEM_BUCKETS; bucket = bucket + 1) begin : g_bucket
        assign bucket_word[way][bucket] = dut.u_bkt.g_way[way].u_ram.g_model.ram_array[bucket];
      end

      for (entry = 0; entry < BANK_DEPTH; entry = entry + 1) begin : g_entry
        assign bank_key[way][entry] = (key_write_pending && dut.u_upd.upd_key_we[way] &&
            write_addr == entry) ?
            dut.u_upd.upd_key_wdata[way*DEM_KEY_BITS+:DEM_KEY_BITS] :
            dut.u_key.g_way[way].u_key_ram.g_model.ram_array[entry];
        assign entry_valid[way*BANK_DEPTH+entry] =
            bucket_word[way][entry/DEM_SLOTS][DEM_BW_VALID_LSB+entry%DEM_SLOTS];
        assign entry_key[way*BANK_DEPTH+entry] = bank_key[way][entry];
      end
    end

    for (entry = 0; entry < DEM_STASH_ENTRIES; entry = entry + 1) begin : g_stash
      wire write_here;

      assign write_here = stash_write_pending && dut.u_upd.upd_stash_index == entry;
      assign entry_valid[DEM_WAYS*BANK_DEPTH+entry] = write_here ?
          dut.u_upd.upd_stash_valid : dut.u_key.u_stash.key_stash_valid[entry];
      assign entry_key[DEM_WAYS*BANK_DEPTH+entry] = write_here ?
          dut.u_upd.upd_stash_key : dut.u_key.u_stash.g_entry[entry].key_stash_entry_key;
    end
  endgenerate

  // The memories power up with any contents, and a reset leaves them to the
  // init sweep, so the table is checked only once the sweep is done
  wire checks_on = dut.u_bkt.bkt_init_done;

`ifdef DEM_FORMAL_BUCKETS
  // Digests are unique within a bucket and occupancy counts the valid slots
  generate
    for (way = 0; way < DEM_WAYS; way = way + 1) begin : g_bucket_check
      for (bucket = 0; bucket < DEM_BUCKETS; bucket = bucket + 1) begin : g_bucket
        wire [DEM_BW_BITS-1:0] word = bucket_word[way][bucket];
        wire [DEM_SLOTS-1:0] valid = word[DEM_BW_VALID_LSB+:DEM_SLOTS];
        wire [DEM_OCC_BITS-1:0] occupancy = word[DEM_BW_OCC_LSB+:DEM_OCC_BITS];
        wire [DEM_OCC_BITS-1:0] valid_count = valid[0] + valid[1] + valid[2] + valid[3];

        always @(*) begin
          if (checks_on) begin
            assert (occupancy == valid_count);
          end
        end

        for (slot = 0; slot < DEM_SLOTS; slot = slot + 1) begin : g_slot
          for (other = slot + 1; other < DEM_SLOTS; other = other + 1) begin : g_other
            always @(*) begin
              if (checks_on && valid[slot] && valid[other]) begin
                assert (word[DEM_BW_DIGEST_LSB+slot*DEM_DIGEST_BITS+:DEM_DIGEST_BITS] !=
                        word[DEM_BW_DIGEST_LSB+other*DEM_DIGEST_BITS+:DEM_DIGEST_BITS]);
              end
            end
          end
        end
      end
    end
  endgenerate

  // The spare holds nothing outside a migration
  generate
    for (way = 0; way < DEM_WAYS; way = way + 1) begin : g_spare_check
      for (bucket = 0; bucket < DEM_BUCKETS; bucket = bucket + 1) begin : g_bucket
        always @(*) begin
          if (checks_on && dut.u_upd.upd_mig_state == DEM_MIG_IDLE && dut.u_upd.upd_spare == way) begin
            assert (bucket_word[way][bucket][DEM_BW_VALID_LSB+:DEM_SLOTS] == {DEM_SLOTS{1'b0}});
          end
        end
      end
    end
  endgenerate
`endif

`ifdef DEM_FORMAL_KEYS
  // A slot that holds the tracked key is in its bucket with its digest. The
  // tracked key is free, so this covers every key.
  wire [ENTRY_BITS-1:0] tracked_hash[0:DEM_WAYS-1];

  generate
    for (way = 0; way < DEM_WAYS; way = way + 1) begin : g_key_check
      assign tracked_hash[way] = dut.u_hash.g_way[way].hash_set_entries[ENTRY_BITS-1:0];

      for (entry = 0; entry < BANK_DEPTH; entry = entry + 1) begin : g_entry
        always @(*) begin
          if (checks_on && entry_valid[way*BANK_DEPTH+entry] && bank_key[way][entry] == tracked_key) begin
            assert (tracked_hash[way][DEM_BUCKET_BITS-1:0] == entry / DEM_SLOTS);
            assert (tracked_hash[way][ENTRY_BITS-1:DEM_BUCKET_BITS] ==
                    bucket_word[way][entry/DEM_SLOTS][DEM_BW_DIGEST_LSB+(entry%DEM_SLOTS)*DEM_DIGEST_BITS+:DEM_DIGEST_BITS]);
          end
        end
      end
    end
  endgenerate

  // No key is held twice across the ways and the stash. The tracked key is
  // free, so this covers every pair of entries, and because it is checked in
  // every cycle it also shows that a move never leaves a second copy behind.
  wire [TABLE_ENTRIES-1:0] tracked_copies;

  generate
    for (entry = 0; entry < TABLE_ENTRIES; entry = entry + 1) begin : g_copy
      assign tracked_copies[entry] = entry_valid[entry] && entry_key[entry] == tracked_key;
    end
  endgenerate

  always @(*) begin
    if (checks_on) begin
      assert ((tracked_copies & (tracked_copies - 1'b1)) == {TABLE_ENTRIES{1'b0}});
    end
  end
`endif

  // Present: an INSERT of the tracked key completed with OK, STASHED or
  // EXISTS, and no DELETE of it has been taken since
  wire op_tracked = dut.u_upd.cmd_op_key == tracked_key;
  reg  insert_pending;
  reg  present;

  always @(posedge clk) begin
    if (!engine_rst_n) begin
      insert_pending <= 1'b0;
      present <= 1'b0;
    end else begin
      if (dut.u_upd.upd_cpl_valid && !dut.u_upd.upd_cpl_rehash) begin
        insert_pending <= 1'b0;
        if (insert_pending && (dut.u_upd.upd_cpl_status == DEM_ST_OK ||
            dut.u_upd.upd_cpl_status == DEM_ST_STASHED ||
            dut.u_upd.upd_cpl_status == DEM_ST_EXISTS)) begin
          present <= 1'b1;
        end
      end
      if (op_taken) begin
        insert_pending <= op_tracked && dut.u_upd.cmd_op_opcode == DEM_OP_INSERT;
        if (op_tracked && dut.u_upd.cmd_op_opcode == DEM_OP_DELETE) begin
          present <= 1'b0;
        end
      end
    end
  end

  // Lookups in flight: any lookup, and lookups of the tracked key that was
  // present from acceptance on
  reg lookup_history[1:RES_DELAY];
  reg tracked_history[1:RES_DELAY];
  integer stage;

  always @(posedge clk) begin
    if (!engine_rst_n) begin
      for (stage = 1; stage <= RES_DELAY; stage = stage + 1) begin
        lookup_history[stage]  <= 1'b0;
        tracked_history[stage] <= 1'b0;
      end
    end else begin
      lookup_history[1]  <= lkp_valid && lkp_ready;
      tracked_history[1] <= lkp_valid && lkp_ready && lkp_key == tracked_key && present;
      for (stage = 2; stage <= RES_DELAY; stage = stage + 1) begin
        lookup_history[stage]  <= lookup_history[stage-1];
        tracked_history[stage] <= tracked_history[stage-1] && present;
      end
    end
  end

`ifdef DEM_FORMAL_LOOKUP
  // Hits at the select stage, ways and stash apart
  reg stash_hit_s;
  wire [DEM_WAYS-1:0] way_hit_s = dut.u_key.key_way_hit_s;
  wire [2:0] hit_count_s = way_hit_s[0] + way_hit_s[1] + way_hit_s[2] + stash_hit_s;

  always @(posedge clk) begin
    stash_hit_s <= dut.u_key.key_stash_hit_c;
  end

  always @(*) begin
    if (checks_on && lookup_history[SELECT_DELAY]) begin
      assert (hit_count_s <= 3'd1);
    end
    if (checks_on && tracked_history[SELECT_DELAY]) begin
      assert (hit_count_s == 3'd1);
    end
    if (checks_on && tracked_history[RES_DELAY]) begin
      assert (res_valid && res_hit);
    end
  end

`endif

`ifdef DEM_FORMAL_EVENTS
  // Scenario events, each where its writes land (the key banks at _d) or the
  // roles change, so a proof to the same depth is known to reach them
  wire relocation_lands = write_at_d && dut.u_upd.u_write.upd_evict_valid;
  wire stash_entry_lands = write_at_d && dut.u_upd.u_write.upd_stash_plan &&
      dut.u_upd.u_write.upd_stash_plan_valid && !dut.u_upd.u_write.upd_vacate_valid;
  wire move_lands = write_at_d && dut.u_upd.u_write.upd_vacate_valid;
  wire role_swap = dut.u_upd.upd_fin_end && !dut.u_upd.upd_end_paused;

  // Moves into the spare, and the pause and resume of the walk
  wire spare_move_lands = move_lands && dut.u_upd.u_write.upd_target_valid &&
      dut.u_upd.u_write.upd_target_way == dut.u_upd.upd_spare;
  wire stash_full = dut.key_stash_count == DEM_STASH_ENTRIES;
  wire walk_pauses = dut.u_upd.upd_fin_end && dut.u_upd.upd_end_paused;
  wire walk_resumes = dut.u_upd.upd_role_resume;
  reg walk_resumed;
  wire [5:0] pause_events;

  always @(posedge clk) begin
    if (!engine_rst_n) begin
      walk_resumed <= 1'b0;
    end else if (walk_resumes) begin
      walk_resumed <= 1'b1;
    end
  end

  // The tracked key moved by the walk, and tracked lookups in flight across
  // the role swap or a move into the spare
  reg tracked_moved;
  reg tracked_in_spare;
  reg swap_crossed[1:RES_DELAY];
  reg spare_crossed[1:RES_DELAY];

  always @(posedge clk) begin
    if (!engine_rst_n) begin
      tracked_moved <= 1'b0;
      tracked_in_spare <= 1'b0;
      for (stage = 1; stage <= RES_DELAY; stage = stage + 1) begin
        swap_crossed[stage]  <= 1'b0;
        spare_crossed[stage] <= 1'b0;
      end
    end else begin
      if (move_lands && dut.u_upd.upd_op_key == tracked_key) begin
        tracked_moved <= 1'b1;
      end
      if (spare_move_lands && dut.u_upd.upd_op_key == tracked_key) begin
        tracked_in_spare <= 1'b1;
      end
      swap_crossed[1]  <= role_swap;
      spare_crossed[1] <= spare_move_lands && dut.u_upd.upd_op_key == tracked_key;
      for (stage = 2; stage <= RES_DELAY; stage = stage + 1) begin
        swap_crossed[stage] <= swap_crossed[stage-1] || role_swap;
        spare_crossed[stage] <= spare_crossed[stage-1] ||
            (spare_move_lands && dut.u_upd.upd_op_key == tracked_key);
      end
    end
  end

  // Pause scenario events, one per task of its reach job, because each task
  // searches only a few steps around its own event
  assign pause_events = {
    tracked_history[RES_DELAY] && spare_crossed[RES_DELAY] && walk_resumed && res_valid && res_hit,
    role_swap && walk_resumed,
    move_lands && walk_resumed,
    walk_resumes,
    walk_pauses,
    stash_full
  };

  always @(*) begin
    if (checks_on) begin
`ifdef DEM_FORMAL_SCENARIO_PLACE
      cover (relocation_lands);
      cover (stash_entry_lands);
`endif
`ifdef DEM_FORMAL_SCENARIO_SWAP
      cover (role_swap);
      cover (tracked_history[RES_DELAY] && swap_crossed[RES_DELAY] && res_valid && res_hit);
`endif
`ifdef DEM_FORMAL_SCENARIO_SPARE
`ifndef DEM_FORMAL_EVENTS_SWAP
      cover (spare_move_lands);
      cover (tracked_history[RES_DELAY] && spare_crossed[RES_DELAY] && res_valid && res_hit);
`else
      cover (role_swap && tracked_in_spare);
      cover (tracked_history[RES_DELAY] && swap_crossed[RES_DELAY] && tracked_in_spare &&
             res_valid && res_hit);
`endif
`endif
`ifdef DEM_FORMAL_SCENARIO_PAUSE
      cover (pause_events[`DEM_FORMAL_PAUSE_EVENT]);
`endif
`ifdef DEM_FORMAL_SCENARIO_MOVE
`ifndef DEM_FORMAL_EVENTS_SWAP
      cover (move_lands);
`else
      cover (role_swap);
      cover (tracked_history[RES_DELAY] && swap_crossed[RES_DELAY] && tracked_moved &&
             res_valid && res_hit);
`endif
`endif
    end
  end
`endif

`ifdef DEM_FORMAL_REACH
  // Reach: a lookup of the tracked key, present since an INSERT completed,
  // returns its hit, so the other jobs' depth covers a table write and
  // lookups after it
  always @(*) begin
    if (checks_on) begin
      cover (tracked_history[RES_DELAY] && res_valid && res_hit);
    end
  end
`endif

endmodule
