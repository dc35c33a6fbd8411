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
  // the set can match any choice of their keys. The unbounded proof has no
  // such bound on its runs and takes any key (DEM_FORMAL_ANY_KEY).
  reg [SET_KEYS-1:0] command_key_match;
  integer index;

  always @(*) begin
    for (index = 0; index < SET_KEYS; index = index + 1) begin
      command_key_match[index] =
          (dut.u_hash.hash_key_set[index*DEM_KEY_BITS+:DEM_KEY_BITS] == dut.u_upd.cmd_op_key);
    end
`ifndef DEM_FORMAL_ANY_KEY
    if (dut.u_upd.cmd_op_valid) begin
      assume (|command_key_match);
    end
`endif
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

`ifdef DEM_FORMAL_LEMMAS
  // Strengthening lemmas for the unbounded table proof. Each is asserted and
  // never assumed, so the induction has to prove it along with the table
  // properties.
  localparam integer AGE_BITS = 5;
  localparam [AGE_BITS-1:0] AGE_NONE = {AGE_BITS{1'b1}};
  localparam integer AGE_GAP = DEM_SLOT_GAP + 1;
  localparam integer AGE_F = DEM_STAGE_F + 2;
  localparam integer AGE_D = DEM_STAGE_D + 2;
  localparam integer AGE_R = DEM_STAGE_R + 2;
  localparam integer AGE_S = DEM_STAGE_S + 2;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CONTROL = 3'd1;
  localparam [2:0] ST_HASH_LOAD = 3'd2;
  localparam [2:0] ST_HASH_WAIT = 3'd3;
  localparam [2:0] ST_SLOT = 3'd4;
  localparam [2:0] ST_DECIDE = 3'd5;
  localparam [2:0] ST_WRITE = 3'd6;
  localparam [1:0] PH_SCAN = 2'd0;
  localparam [1:0] PH_FIRST = 2'd1;
  localparam [1:0] PH_VICTIM = 2'd2;

  // Bucket word helpers
  function automatic [DEM_OCC_BITS-1:0] valid_count_of(input [DEM_BW_BITS-1:0] word);
    integer index;
    begin
      valid_count_of = {DEM_OCC_BITS{1'b0}};
      for (index = 0; index < DEM_SLOTS; index = index + 1) begin
        valid_count_of = valid_count_of + word[DEM_BW_VALID_LSB+index];
      end
    end
  endfunction

  function automatic [DEM_DIGEST_BITS-1:0] digest_of(input [DEM_BW_BITS-1:0] word,
                                                     input [DEM_SLOT_BITS-1:0] slot_index);
    digest_of = word[DEM_BW_DIGEST_LSB+slot_index*DEM_DIGEST_BITS+:DEM_DIGEST_BITS];
  endfunction

  function automatic well_formed(input [DEM_BW_BITS-1:0] word);
    integer index;
    integer other_index;
    begin
      well_formed = (word[DEM_BW_OCC_LSB+:DEM_OCC_BITS] == valid_count_of(word));
      for (index = 0; index < DEM_SLOTS; index = index + 1) begin
        for (other_index = index + 1; other_index < DEM_SLOTS; other_index = other_index + 1) begin
          if (word[DEM_BW_VALID_LSB+index] && word[DEM_BW_VALID_LSB+other_index] &&
              digest_of(word, index) == digest_of(word, other_index)) begin
            well_formed = 1'b0;
          end
        end
      end
    end
  endfunction

  function automatic digest_present(input [DEM_BW_BITS-1:0] word,
                                    input [DEM_DIGEST_BITS-1:0] digest);
    integer index;
    begin
      digest_present = 1'b0;
      for (index = 0; index < DEM_SLOTS; index = index + 1) begin
        if (word[DEM_BW_VALID_LSB+index] && digest_of(word, index) == digest) begin
          digest_present = 1'b1;
        end
      end
    end
  endfunction

  function automatic [DEM_SLOT_BITS-1:0] first_valid_slot(input [DEM_BW_BITS-1:0] word);
    integer index;
    begin
      first_valid_slot = {DEM_SLOT_BITS{1'b0}};
      for (index = DEM_SLOTS - 1; index >= 0; index = index - 1) begin
        if (word[DEM_BW_VALID_LSB+index]) begin
          first_valid_slot = index[DEM_SLOT_BITS-1:0];
        end
      end
    end
  endfunction

  function automatic [DEM_BW_BITS-1:0] cleared(input [DEM_BW_BITS-1:0] word,
                                               input [DEM_SLOT_BITS-1:0] slot_index);
    begin
      cleared = word;
      cleared[DEM_BW_VALID_LSB+slot_index] = 1'b0;
      cleared[DEM_BW_DIGEST_LSB+slot_index*DEM_DIGEST_BITS+:DEM_DIGEST_BITS] = {DEM_DIGEST_BITS{1'b0}};
      cleared[DEM_BW_OCC_LSB+:DEM_OCC_BITS] = word[DEM_BW_OCC_LSB+:DEM_OCC_BITS] - 1'b1;
    end
  endfunction

  function automatic [DEM_BW_BITS-1:0] with_digest(input [DEM_BW_BITS-1:0] word,
                                                   input [DEM_SLOT_BITS-1:0] slot_index,
                                                   input [DEM_DIGEST_BITS-1:0] digest);
    begin
      with_digest = word;
      with_digest[DEM_BW_DIGEST_LSB+slot_index*DEM_DIGEST_BITS+:DEM_DIGEST_BITS] = digest;
    end
  endfunction

  // Hash of the stand-in: the entry of the lowest matching key of the set,
  // or the shared entry
  function automatic [ENTRY_BITS-1:0] hash_of(input [SET_KEYS*DEM_KEY_BITS-1:0] keys,
                                              input [SET_KEYS*ENTRY_BITS-1:0] entries,
                                              input [ENTRY_BITS-1:0] other_entry,
                                              input [DEM_KEY_BITS-1:0] key);
    integer index;
    begin
      hash_of = other_entry;
      for (index = SET_KEYS - 1; index >= 0; index = index - 1) begin
        if (keys[index*DEM_KEY_BITS+:DEM_KEY_BITS] == key) begin
          hash_of = entries[index*ENTRY_BITS+:ENTRY_BITS];
        end
      end
    end
  endfunction

  // Flat views of the table and the engine's registers
  wire [DEM_BUCKETS*DEM_BW_BITS-1:0] way_words[0:DEM_WAYS-1];
  wire [BANK_DEPTH*DEM_KEY_BITS-1:0] way_keys[0:DEM_WAYS-1];
  wire [SET_KEYS*ENTRY_BITS-1:0] way_hash_entries[0:DEM_WAYS-1];
  wire [ENTRY_BITS-1:0] way_hash_other[0:DEM_WAYS-1];
  wire [SET_KEYS*DEM_KEY_BITS-1:0] set_keys = dut.u_hash.hash_key_set;

  generate
    for (way = 0; way < DEM_WAYS; way = way + 1) begin : g_flat
      for (bucket = 0; bucket < DEM_BUCKETS; bucket = bucket + 1) begin : g_bucket
        assign way_words[way][bucket*DEM_BW_BITS+:DEM_BW_BITS] = bucket_word[way][bucket];
      end
      for (entry = 0; entry < BANK_DEPTH; entry = entry + 1) begin : g_entry
        assign way_keys[way][entry*DEM_KEY_BITS+:DEM_KEY_BITS] = bank_key[way][entry];
      end
      assign way_hash_entries[way] = dut.u_hash.g_way[way].hash_set_entries;
      assign way_hash_other[way] = dut.u_hash.g_way[way].hash_other_entry;
    end
  endgenerate

  function automatic [DEM_BW_BITS-1:0] word_at(input [DEM_BUCKETS*DEM_BW_BITS-1:0] words,
                                               input [DEM_BUCKET_BITS-1:0] bucket_index);
    word_at = words[bucket_index*DEM_BW_BITS+:DEM_BW_BITS];
  endfunction

  function automatic [DEM_KEY_BITS-1:0] key_at(input [BANK_DEPTH*DEM_KEY_BITS-1:0] keys,
                                               input [DEM_BUCKET_BITS-1:0] bucket_index,
                                               input [DEM_SLOT_BITS-1:0] slot_index);
    key_at = keys[{bucket_index, slot_index}*DEM_KEY_BITS+:DEM_KEY_BITS];
  endfunction

  // Engine state
  wire [2:0] seq_state = dut.u_upd.u_seq.upd_state;
  wire [1:0] seq_phase = dut.u_upd.u_seq.upd_phase;
  wire req_valid = dut.u_upd.u_seq.upd_req_valid;
  wire req_sent = dut.u_upd.u_seq.upd_req_sent;
  wire [DEM_KIND_BITS-1:0] req_kind = dut.u_upd.u_seq.upd_req_kind;
  wire [DEM_WAYS-1:0] req_mask = dut.u_upd.u_seq.upd_req_mask;
  wire [DEM_WAYS-1:0] req_cand = dut.u_upd.u_seq.upd_req_cand;
  wire op_move = dut.u_upd.u_seq.upd_op_move;
  wire op_delete = dut.u_upd.u_seq.upd_op_delete;
  wire op_modify = dut.u_upd.u_seq.upd_op_modify;
  wire [DEM_OPCODE_BITS-1:0] op_code = dut.u_upd.u_seq.upd_op_code;
  wire [DEM_KEY_BITS-1:0] op_key = dut.u_upd.upd_op_key;
  wire [DEM_WAY_BITS-1:0] spare = dut.u_upd.upd_spare;
  wire [DEM_MIG_BITS-1:0] mig_state = dut.u_upd.upd_mig_state;
  wire [DEM_WAY_BITS-1:0] mig_from = dut.u_upd.upd_mig_from;
  wire [DEM_WAYS-1:0] cand_mask = dut.u_upd.upd_cand_mask;
  wire [DEM_WAYS-1:0] lookup_mask = dut.u_upd.upd_lookup_mask;
  wire [DEM_BUCKET_BITS-1:0] walk_bucket = dut.u_mig.mig_bucket_q;
  wire [1:0] walk_state = dut.u_mig.mig_walk_state;

  // Age and kind of the engine's last granted slot. The slot is at stage j
  // when its age is j + 2.
  reg [AGE_BITS-1:0] grant_age;
  reg [DEM_KIND_BITS-1:0] grant_kind;

  always @(posedge clk or negedge engine_rst_n) begin
    if (!engine_rst_n) begin
      grant_age  <= AGE_NONE;
      grant_kind <= DEM_KIND_NONE;
    end else if (dut.u_upd.upd_grant) begin
      grant_age  <= 1;
      grant_kind <= req_kind;
    end else if (grant_age != AGE_NONE) begin
      grant_age <= grant_age + 1'b1;
    end
  end

  // Ways read by the last PROBE and the key it probed, taken where the
  // placement block captures the PROBE's bucket words
  reg [DEM_WAYS-1:0] probe_mask;
  reg [DEM_KEY_BITS-1:0] probe_key;

  always @(posedge clk) begin
    if (dut.u_upd.upd_probe_at_d) begin
      probe_mask <= dut.top_mask_stage[DEM_STAGE_D];
      probe_key  <= dut.top_key_stage[DEM_STAGE_D];
    end
  end

  // The operation's own WRITE has reached the table as lookups see it (the
  // bucket words after _f, and the banks and the stash through the write
  // port from _m)
  wire write_visible = seq_state == ST_WRITE && req_sent && grant_age >= AGE_F + 1;
  wire table_op = seq_state == ST_SLOT || seq_state == ST_DECIDE || seq_state == ST_WRITE;
  wire first_done = (seq_phase == PH_FIRST && seq_state == ST_SLOT && req_kind == DEM_KIND_PROBE &&
                     req_sent && grant_age >= AGE_D + 1) || seq_phase == PH_VICTIM ||
      seq_state == ST_DECIDE || seq_state == ST_WRITE;
  wire probe_held = table_op && seq_phase != PH_SCAN && first_done && !write_visible;
  wire del_mod = op_delete || op_modify;
  wire spine_stage_ok = grant_age >= 2 && grant_age <= DEM_STAGE_S + 2;
  wire [3:0] spine_stage = grant_age - 2;

  reg spine_consistent;
  integer spine_index;

  always @(*) begin
    spine_consistent = 1'b1;
    for (spine_index = DEM_STAGE_A; spine_index <= DEM_STAGE_S; spine_index = spine_index + 1) begin
      if ((dut.top_kind_stage[spine_index] == DEM_KIND_PROBE ||
           dut.top_kind_stage[spine_index] == DEM_KIND_SCAN ||
           dut.top_kind_stage[spine_index] == DEM_KIND_WRITE) != (grant_age == spine_index + 2)) begin
        spine_consistent = 1'b0;
      end
      if (grant_age == spine_index + 2 && dut.top_kind_stage[spine_index] != grant_kind) begin
        spine_consistent = 1'b0;
      end
    end
  end

  always @(*) begin
    if (engine_rst_n && !first_cycle) begin
      // Roles and walk
      assert (spare < DEM_WAYS);
      assert (mig_state != 2'd3);
      if (mig_state != DEM_MIG_IDLE) begin
        assert (mig_from < DEM_WAYS && mig_from != spare);
      end
      assert ((mig_state == DEM_MIG_RUNNING) == (walk_state != 2'd0 || dut.u_upd.upd_mig_start ||
              dut.u_mig.mig_end_valid_q || dut.u_upd.u_seq.upd_end_pending));
      assert (walk_state != 2'd3);
      assert ((walk_state != 2'd0) + dut.u_upd.upd_mig_start + dut.u_mig.mig_end_valid_q +
              dut.u_upd.u_seq.upd_end_pending <= 1);

      // Scheduler and spine, both set by the last grant
      assert (dut.u_upd.u_sched.upd_gap_count <= DEM_SLOT_GAP);
      if (grant_age >= 1 && grant_age <= AGE_GAP) begin
        assert (dut.u_upd.u_sched.upd_gap_count == AGE_GAP - grant_age);
      end
      assert (dut.u_upd.u_sched.upd_slot_kind == ((grant_age == 1) ? grant_kind : DEM_KIND_NONE));
      assert (spine_consistent);
      assert (!(dut.u_bkt.bkt_sweep_run && dut.u_bkt.bkt_init_done));
      if (table_op || grant_age <= AGE_GAP) begin
        assert (dut.u_bkt.bkt_init_done && dut.u_hash.hash_ready);
      end

      // Request flags
      if (!table_op) begin
        assert (!req_valid && !req_sent && !dut.u_upd.u_seq.upd_scan_ready &&
                !dut.u_upd.u_seq.upd_scan_empty);
      end
      assert (!(req_valid && req_sent));
      if (seq_state == ST_SLOT) begin
        assert (req_valid || req_sent);
        assert (req_kind == DEM_KIND_PROBE || req_kind == DEM_KIND_SCAN);
        assert ((req_kind == DEM_KIND_SCAN) == (seq_phase == PH_SCAN));
      end
      if (!table_op) begin
        assert (grant_age >= AGE_D + 1);
        if (grant_kind == DEM_KIND_PROBE) assert (grant_age >= AGE_S + 1);
        if (grant_kind == DEM_KIND_SCAN) assert (grant_age >= AGE_D + 2);
      end
      if (req_valid && seq_state == ST_SLOT && seq_phase == PH_SCAN) begin
        assert (grant_age >= AGE_D + 1);
      end
      if (req_valid && seq_state == ST_SLOT && seq_phase == PH_FIRST) begin
        if (op_move) begin
          assert (grant_kind == DEM_KIND_SCAN && grant_age >= AGE_R + 2);
        end else begin
          assert (grant_age >= AGE_D + 1);
        end
      end
      if (req_valid && (seq_state == ST_WRITE || seq_phase == PH_VICTIM)) begin
        assert (grant_kind == DEM_KIND_PROBE && grant_age >= AGE_S + 2);
      end
      if (seq_state == ST_WRITE) begin
        assert (req_kind == DEM_KIND_WRITE && (req_valid || req_sent));
        assert (seq_phase == PH_FIRST || seq_phase == PH_VICTIM);
        assert (dut.u_upd.u_write.upd_write_active == req_sent);
        assert (dut.u_upd.u_write.upd_write_spread == (req_valid && grant_kind != DEM_KIND_WRITE &&
                grant_age == AGE_S + 2));
      end else begin
        assert (!dut.u_upd.u_write.upd_write_active && !dut.u_upd.u_write.upd_write_spread);
      end
      if (seq_state == ST_DECIDE) begin
        assert (!req_valid && !req_sent && grant_kind == DEM_KIND_PROBE && grant_age == AGE_S + 1);
        assert (seq_phase == PH_FIRST || seq_phase == PH_VICTIM);
      end
      if (seq_phase == PH_SCAN && seq_state == ST_SLOT) begin
        assert (op_move);
      end
      assert (seq_phase != 2'd3);
      assert (seq_state != 3'd7);
      if (req_sent) begin
        assert (grant_kind == req_kind && grant_age >= 1);
        if (req_kind == DEM_KIND_WRITE) assert (grant_age <= AGE_D);
        if (req_kind == DEM_KIND_SCAN) assert (grant_age <= AGE_R + 1);
        if (req_kind == DEM_KIND_PROBE) assert (grant_age <= AGE_S);
        if (spine_stage_ok) begin
          assert (dut.top_mask_stage[spine_stage] == req_mask);
          if (req_kind == DEM_KIND_SCAN && spine_stage <= DEM_STAGE_F) begin
            assert (dut.top_scan_way_stage[spine_stage] == dut.u_upd.upd_req_scan_way);
            assert (dut.top_scan_bucket_stage[spine_stage] == dut.u_upd.upd_req_scan_bucket);
          end
          if (req_kind == DEM_KIND_PROBE) begin
            assert (dut.top_key_stage[spine_stage] == (seq_phase == PH_VICTIM ?
                    dut.u_upd.upd_req_victim_key : op_key));
          end
        end
      end
      if (dut.u_upd.u_seq.upd_scan_empty) begin
        assert (seq_state == ST_SLOT && req_sent && req_kind == DEM_KIND_SCAN &&
                grant_age == AGE_D + 1);
      end
      if (dut.u_upd.u_seq.upd_scan_ready) begin
        assert (seq_state == ST_SLOT && req_sent && req_kind == DEM_KIND_SCAN &&
                grant_age == AGE_R + 1);
      end

      // Operation kind
      if (seq_state == ST_CONTROL || seq_state == ST_HASH_LOAD || seq_state == ST_HASH_WAIT) begin
        assert (!op_move && !dut.u_upd.upd_op_learn);
      end
      if (table_op) begin
        assert (op_code == DEM_OP_SEARCH || op_code == DEM_OP_INSERT ||
                op_code == DEM_OP_DELETE || op_code == DEM_OP_MODIFY);
        if (op_move) begin
          assert (op_code == DEM_OP_INSERT && mig_state == DEM_MIG_RUNNING &&
                  walk_state == 2'd2);
          assert (dut.u_upd.upd_scan_select == (1 << mig_from));
          assert (dut.u_upd.upd_req_scan_way == mig_from &&
                  dut.u_upd.upd_req_scan_bucket == walk_bucket);
        end
        if (seq_state != ST_SLOT || req_sent) begin
          assert (op_delete == (op_code == DEM_OP_DELETE));
          assert (op_modify == (op_code == DEM_OP_MODIFY));
        end
        if (seq_state == ST_DECIDE || seq_state == ST_WRITE) begin
          assert (op_code != DEM_OP_SEARCH);
          if (del_mod) begin
            assert (seq_phase == PH_FIRST && !op_move);
          end
        end
        if (seq_phase == PH_VICTIM) begin
          assert (op_code == DEM_OP_INSERT);
        end
        if (req_kind == DEM_KIND_SCAN) begin
          assert (req_mask == dut.u_upd.upd_from_mask);
        end
        if (req_kind == DEM_KIND_PROBE && seq_phase == PH_FIRST) begin
          assert (req_mask == (op_move ? cand_mask : lookup_mask) && req_cand == cand_mask);
        end
        if (req_kind == DEM_KIND_PROBE && seq_phase == PH_VICTIM) begin
          assert (req_mask == cand_mask && (req_cand & ~cand_mask) == 0);
          assert (req_cand == (cand_mask & ~(1 << dut.u_upd.upd_victim_way)));
          assert (dut.u_upd.upd_req_victim_key ==
                  dut.u_upd.upd_victim_keys[dut.u_upd.upd_victim_way*DEM_KEY_BITS+:DEM_KEY_BITS]);
        end
        if (seq_phase == PH_VICTIM) begin
          assert (dut.u_upd.upd_victim_way < DEM_WAYS);
          assert (cand_mask[dut.u_upd.upd_victim_way] && dut.u_upd.upd_first_read[dut.u_upd.upd_victim_way]);
          assert ((dut.u_upd.u_seq.upd_victims_left & ~(cand_mask & dut.u_upd.upd_first_read)) == 0);
        end
      end

      // Bucket words held by the engine are well formed
      for (int w = 0; w < DEM_WAYS; w++) begin
        if (dut.u_upd.u_place.upd_cap_cand[w]) begin
          assert (well_formed(dut.u_upd.upd_probe_word[w*DEM_BW_BITS+:DEM_BW_BITS]));
          if (!dut.u_upd.u_place.upd_cap_match[w]) begin
            assert (!digest_present(dut.u_upd.upd_probe_word[w*DEM_BW_BITS+:DEM_BW_BITS],
                                    dut.u_upd.u_place.upd_cap_digest[w*DEM_DIGEST_BITS+:DEM_DIGEST_BITS]));
          end
        end
        if (dut.u_upd.u_place.upd_eligible[w]) begin
          assert (well_formed(dut.u_upd.u_place.upd_insert_word[w*DEM_BW_BITS+:DEM_BW_BITS]));
        end
        if (dut.u_upd.upd_first_read[w]) begin
          assert (well_formed(dut.u_upd.upd_first_word[w*DEM_BW_BITS+:DEM_BW_BITS]));
        end
        if (dut.u_upd.u_write.upd_bkt_enable[w] && seq_state == ST_WRITE &&
            !dut.u_upd.u_write.upd_write_spread) begin
          assert (well_formed(dut.u_upd.upd_bkt_wdata[w*DEM_BW_BITS+:DEM_BW_BITS]));
        end
      end
      if (dut.u_upd.upd_place_valid) begin
        assert (well_formed(dut.u_upd.upd_place_word));
      end
      if ((seq_state == ST_DECIDE || seq_state == ST_WRITE) && op_delete &&
          !dut.u_upd.u_seq.upd_hit_stash) begin
        assert (well_formed(dut.u_upd.upd_hit_clear_word));
      end
      if (table_op && op_move && seq_phase != PH_SCAN) begin
        assert (well_formed(dut.u_upd.upd_vacate_word));
      end
      if (seq_state == ST_WRITE) begin
        if (dut.u_upd.u_write.upd_target_valid && dut.u_upd.u_write.upd_target_bkt) begin
          assert (well_formed(dut.u_upd.u_write.upd_target_word));
        end
        if (dut.u_upd.u_write.upd_evict_valid) begin
          assert (well_formed(dut.u_upd.u_write.upd_evict_word));
        end
        if (dut.u_upd.u_write.upd_vacate_valid) begin
          assert (well_formed(dut.u_upd.u_write.upd_vacate_word));
        end
      end
    end
  end

  // The walk leaves the old way's buckets empty behind it
  generate
    for (bucket = 0; bucket < DEM_BUCKETS; bucket = bucket + 1) begin : g_walk_check
      wire [DEM_BW_BITS-1:0] from_word = word_at(way_words[mig_from], bucket);

      always @(*) begin
        if (engine_rst_n && !first_cycle && checks_on) begin
          if (mig_state != DEM_MIG_IDLE && bucket < walk_bucket &&
              !(dut.u_upd.upd_mig_start && !dut.u_upd.upd_mig_resume)) begin
            assert (from_word[DEM_BW_VALID_LSB+:DEM_SLOTS] == 0);
          end
          if ((dut.u_mig.mig_end_valid_q && !dut.u_mig.mig_end_paused_q) ||
              (dut.u_upd.u_seq.upd_end_pending && !dut.u_upd.u_seq.upd_end_paused)) begin
            assert (from_word[DEM_BW_VALID_LSB+:DEM_SLOTS] == 0);
          end
          if ((dut.u_upd.u_seq.upd_scan_empty || (dut.u_upd.upd_move_done &&
              dut.u_upd.upd_move_result == DEM_MOVE_EMPTY)) && bucket == walk_bucket) begin
            assert (from_word[DEM_BW_VALID_LSB+:DEM_SLOTS] == 0);
          end
        end
      end
    end
  endgenerate

  // The init sweep leaves every bucket behind it empty
  generate
    for (way = 0; way < DEM_WAYS; way = way + 1) begin : g_sweep_check
      for (bucket = 0; bucket < DEM_BUCKETS; bucket = bucket + 1) begin : g_bucket
        always @(*) begin
          if (engine_rst_n && !first_cycle && dut.u_bkt.bkt_sweep_run &&
              bucket < dut.u_bkt.bkt_sweep_bucket) begin
            assert (bucket_word[way][bucket] == {DEM_BW_BITS{1'b0}});
          end
        end
      end
    end
  endgenerate

  always @(*) begin
    if (engine_rst_n && !first_cycle) begin
      if (seq_state != ST_IDLE) begin
        assert (dut.u_bkt.bkt_init_done);
      end
      if (!dut.u_bkt.bkt_init_done) begin
        assert (dut.u_key.u_stash.key_stash_valid == {DEM_STASH_ENTRIES{1'b0}});
      end
      if (dut.u_upd.upd_move_done) begin
        assert (walk_state == 2'd2 && mig_state == DEM_MIG_RUNNING);
      end
    end
  end

  // The write plan agrees with the results it was planned from, and the
  // write registers with the plan, while the WRITE is pending
  wire [DEM_WAY_BITS-1:0] victim_way = dut.u_upd.upd_victim_way;
  wire [DEM_WAY_BITS-1:0] place_way = dut.u_upd.upd_place_way;
  wire [DEM_WAY_BITS-1:0] hit_way = dut.u_upd.u_seq.upd_hit_way;
  wire hit_stash = dut.u_upd.u_seq.upd_hit_stash;

  always @(*) begin
    if (engine_rst_n && !first_cycle) begin
      if (seq_state == ST_DECIDE || seq_state == ST_WRITE) begin
        assert ((dut.u_upd.u_place.upd_cap_cand & ~cand_mask) == 0);
        if (dut.u_upd.upd_place_valid) begin
          assert (place_way < DEM_WAYS && dut.u_upd.u_place.upd_cap_cand[place_way]);
        end
        if (del_mod && !hit_stash) begin
          assert (hit_way < DEM_WAYS && lookup_mask[hit_way]);
        end
      end
      if (seq_state == ST_WRITE) begin
        if (del_mod) begin
          assert (dut.u_upd.u_write.upd_target_valid == !hit_stash);
          assert (dut.u_upd.u_write.upd_target_way == hit_way);
          assert (dut.u_upd.u_write.upd_target_bucket == dut.u_upd.u_seq.upd_hit_bucket);
          assert (dut.u_upd.u_write.upd_target_slot == dut.u_upd.u_seq.upd_hit_slot);
          assert (dut.u_upd.u_write.upd_target_word == dut.u_upd.upd_hit_clear_word);
          assert (dut.u_upd.u_write.upd_target_bkt == op_delete);
          assert (!dut.u_upd.u_write.upd_target_key && !dut.u_upd.u_write.upd_target_victim);
          assert (!dut.u_upd.u_write.upd_evict_valid && !dut.u_upd.u_write.upd_vacate_valid);
          assert (dut.u_upd.u_write.upd_stash_plan == hit_stash);
          assert (dut.u_upd.u_write.upd_stash_plan_index == dut.u_upd.u_seq.upd_hit_stash_index);
          assert (dut.u_upd.u_write.upd_stash_plan_valid == op_modify);
        end else begin
          assert (dut.u_upd.u_write.upd_vacate_valid == op_move);
          if (op_move) begin
            assert (dut.u_upd.u_write.upd_vacate_way == mig_from);
            assert (dut.u_upd.u_write.upd_vacate_bucket == dut.u_upd.upd_req_scan_bucket);
            assert (dut.u_upd.u_write.upd_vacate_word == dut.u_upd.upd_vacate_word);
          end
          assert (dut.u_upd.u_write.upd_target_valid == dut.u_upd.upd_place_valid);
          if (dut.u_upd.upd_place_valid) begin
            assert (dut.u_upd.u_write.upd_target_way == place_way);
            assert (dut.u_upd.u_write.upd_target_bucket == dut.u_upd.upd_place_bucket);
            assert (dut.u_upd.u_write.upd_target_slot == dut.u_upd.upd_place_slot);
            assert (dut.u_upd.u_write.upd_target_word == dut.u_upd.upd_place_word);
            assert (dut.u_upd.u_write.upd_target_bkt && dut.u_upd.u_write.upd_target_key &&
                    dut.u_upd.u_write.upd_target_act);
            assert (dut.u_upd.u_write.upd_target_victim == (seq_phase == PH_VICTIM));
            assert (dut.u_upd.u_write.upd_evict_valid == (seq_phase == PH_VICTIM));
            assert (!dut.u_upd.u_write.upd_stash_plan);
          end else begin
            assert (!dut.u_upd.u_write.upd_evict_valid);
            assert (dut.u_upd.u_write.upd_stash_plan && dut.u_upd.u_write.upd_stash_plan_valid);
            assert (dut.u_upd.u_seq.upd_stash_free);
            assert (dut.u_upd.u_write.upd_stash_plan_index == dut.u_upd.u_seq.upd_stash_free_index);
          end
          if (seq_phase == PH_VICTIM) begin
            assert (dut.u_upd.u_write.upd_evict_way == victim_way);
            assert (dut.u_upd.u_write.upd_evict_bucket ==
                    dut.u_upd.upd_first_bucket[victim_way*DEM_BUCKET_BITS+:DEM_BUCKET_BITS]);
            assert (dut.u_upd.u_write.upd_evict_slot ==
                    dut.u_upd.upd_first_slot[victim_way*DEM_SLOT_BITS+:DEM_SLOT_BITS]);
            assert (dut.u_upd.u_write.upd_evict_word ==
                    dut.u_upd.upd_first_word[victim_way*DEM_BW_BITS+:DEM_BW_BITS]);
          end
        end
        if (!dut.u_upd.u_write.upd_write_spread) begin
          assert (dut.u_upd.u_write.upd_bkt_enable ==
                  ((dut.u_upd.u_write.upd_target_here & {DEM_WAYS{dut.u_upd.u_write.upd_target_bkt}}) |
                   dut.u_upd.u_write.upd_evict_here | dut.u_upd.u_write.upd_vacate_here));
          assert (dut.u_upd.u_write.upd_key_enable ==
                  ((dut.u_upd.u_write.upd_target_here & {DEM_WAYS{dut.u_upd.u_write.upd_target_key}}) |
                   dut.u_upd.u_write.upd_evict_here));
          assert (dut.u_upd.u_write.upd_kb_victim ==
                  (dut.u_upd.u_write.upd_target_here & {DEM_WAYS{dut.u_upd.u_write.upd_target_victim}}));
          assert (dut.u_upd.u_write.upd_stash_enable == dut.u_upd.u_write.upd_stash_plan);
          assert (dut.u_upd.u_write.upd_stash_index == dut.u_upd.u_write.upd_stash_plan_index);
          assert (dut.u_upd.u_write.upd_stash_valid == dut.u_upd.u_write.upd_stash_plan_valid);
          for (int w = 0; w < DEM_WAYS; w++) begin
            if (dut.u_upd.u_write.upd_target_here[w]) begin
              assert (dut.u_upd.upd_bkt_addr[w*DEM_BUCKET_BITS+:DEM_BUCKET_BITS] ==
                      dut.u_upd.u_write.upd_target_bucket);
              assert (dut.u_upd.upd_bkt_wdata[w*DEM_BW_BITS+:DEM_BW_BITS] ==
                      dut.u_upd.u_write.upd_target_word);
              assert (dut.u_upd.upd_kb_addr[w*DEM_KB_ADDR_BITS+:DEM_KB_ADDR_BITS] ==
                      {dut.u_upd.u_write.upd_target_bucket, dut.u_upd.u_write.upd_target_slot});
            end else if (dut.u_upd.u_write.upd_evict_here[w]) begin
              assert (dut.u_upd.upd_bkt_addr[w*DEM_BUCKET_BITS+:DEM_BUCKET_BITS] ==
                      dut.u_upd.u_write.upd_evict_bucket);
              assert (dut.u_upd.upd_bkt_wdata[w*DEM_BW_BITS+:DEM_BW_BITS] ==
                      dut.u_upd.u_write.upd_evict_word);
              assert (dut.u_upd.upd_kb_addr[w*DEM_KB_ADDR_BITS+:DEM_KB_ADDR_BITS] ==
                      {dut.u_upd.u_write.upd_evict_bucket, dut.u_upd.u_write.upd_evict_slot});
            end else begin
              assert (dut.u_upd.upd_bkt_addr[w*DEM_BUCKET_BITS+:DEM_BUCKET_BITS] ==
                      dut.u_upd.u_write.upd_vacate_bucket);
              assert (dut.u_upd.upd_bkt_wdata[w*DEM_BW_BITS+:DEM_BW_BITS] ==
                      dut.u_upd.u_write.upd_vacate_word);
            end
          end
        end
      end
    end
  end
  // No table write lands between an operation's PROBE and its own WRITE, so
  // the bucket words it captured still match the memory
  wire [DEM_BUCKET_BITS-1:0] hit_bucket = dut.u_upd.u_seq.upd_hit_bucket;
  wire [DEM_SLOT_BITS-1:0] hit_slot = dut.u_upd.u_seq.upd_hit_slot;
  wire [DEM_BW_BITS-1:0] hit_word = dut.u_upd.upd_probe_word[hit_way*DEM_BW_BITS+:DEM_BW_BITS];

  always @(*) begin
    if (engine_rst_n && !first_cycle) begin
      if (probe_held) begin
        for (int w = 0; w < DEM_WAYS; w++) begin
          if (probe_mask[w]) begin
            assert (word_at(way_words[w], dut.u_upd.u_place.upd_cap_bucket[w*DEM_BUCKET_BITS+:DEM_BUCKET_BITS]) ==
                    dut.u_upd.upd_probe_word[w*DEM_BW_BITS+:DEM_BW_BITS]);
          end
        end
        assert ((dut.u_upd.u_place.upd_cap_cand & ~probe_mask) == 0);
      end
      if (seq_phase == PH_VICTIM && ((seq_state == ST_SLOT && req_sent && grant_age >= AGE_D + 1) ||
          seq_state == ST_DECIDE || (seq_state == ST_WRITE && !write_visible))) begin
        assert (probe_mask == cand_mask);
        assert (dut.u_upd.u_place.upd_cap_cand == (cand_mask & ~(1 << victim_way)));
        assert (probe_key == dut.u_upd.upd_victim_keys[victim_way*DEM_KEY_BITS+:DEM_KEY_BITS]);
      end
      if (seq_state == ST_SLOT && req_sent && req_kind == DEM_KIND_PROBE && grant_age >= AGE_D + 1) begin
        assert (probe_mask == req_mask);
        assert (dut.u_upd.u_place.upd_cap_cand == req_cand);
        assert (probe_key == (seq_phase == PH_VICTIM ? dut.u_upd.upd_req_victim_key : op_key));
      end
      if (probe_held && seq_phase == PH_FIRST) begin
        assert (probe_key == op_key);
        assert (probe_mask == dut.u_upd.upd_first_read);
        assert (dut.u_upd.u_place.upd_cap_cand == cand_mask);
      end
      if ((seq_state == ST_DECIDE || seq_state == ST_WRITE) && del_mod && !hit_stash) begin
        assert (hit_way < DEM_WAYS && probe_mask[hit_way]);
        assert (hit_bucket == dut.u_upd.u_place.upd_cap_bucket[hit_way*DEM_BUCKET_BITS+:DEM_BUCKET_BITS]);
        assert (hit_word[DEM_BW_VALID_LSB+hit_slot]);
        assert (dut.u_upd.upd_hit_clear_word == cleared(hit_word, hit_slot));
      end
    end
  end
  // Keys: none is held twice, every valid slot's key hashes to its bucket
  // and digest, and what an operation found at its PROBE still holds at its
  // WRITE
  function automatic [ENTRY_BITS-1:0] way_hash(input integer way_index,
                                               input [DEM_KEY_BITS-1:0] key);
    way_hash = hash_of(set_keys, way_hash_entries[way_index], way_hash_other[way_index], key);
  endfunction

  // Hash and bucket stage registers agree with the key and the memory. They
  // have no reset, so each lemma holds through a reset, but only once the
  // run is as many cycles old as its stage is deep.
  reg [2:0] run_cycles = 3'd0;

  always @(posedge clk) begin
    if (run_cycles != 3'd7) begin
      run_cycles <= run_cycles + 1'b1;
    end
  end

  // The reset synchronizer holds the units in reset for the first three
  // cycles, and the spine is empty while they are
  integer stage_index;

  always @(*) begin
    assert ((run_cycles == 3'd0) == first_cycle);
    if (run_cycles <= 3'd1) begin
      assert (!dut.u_reset_sync.sync_first);
    end
    if (run_cycles <= 3'd2) begin
      assert (!dut.u_reset_sync.sync_second);
    end
    if (!engine_rst_n) begin
      for (stage_index = DEM_STAGE_A; stage_index <= DEM_STAGE_S; stage_index = stage_index + 1) begin
        assert (dut.top_kind_stage[stage_index] == DEM_KIND_NONE);
      end
    end
  end

  wire [DEM_KEY_BITS-1:0] key_f = dut.top_key_stage[DEM_STAGE_F];
  wire [DEM_KEY_BITS-1:0] key_m = dut.top_key_stage[DEM_STAGE_M];
  wire [DEM_KEY_BITS-1:0] key_d = dut.top_key_stage[DEM_STAGE_D];
  wire [DEM_KIND_BITS-1:0] kind_m = dut.top_kind_stage[DEM_STAGE_M];
  wire [DEM_KIND_BITS-1:0] kind_d = dut.top_kind_stage[DEM_STAGE_D];

  generate
    for (way = 0; way < DEM_WAYS; way = way + 1) begin : g_stage_check
      wire [ENTRY_BITS-1:0] hash_f = way_hash(way, key_f);
      wire [ENTRY_BITS-1:0] hash_m = way_hash(way, key_m);
      wire [ENTRY_BITS-1:0] hash_d = way_hash(way, key_d);
      wire [DEM_BUCKET_BITS-1:0] bucket_m = dut.u_bkt.bkt_bucket_m[way*DEM_BUCKET_BITS+:DEM_BUCKET_BITS];
      wire [DEM_BUCKET_BITS-1:0] bucket_d = dut.u_bkt.bkt_bucket_d[way*DEM_BUCKET_BITS+:DEM_BUCKET_BITS];

      always @(*) begin
        if (run_cycles >= 1) begin
          assert (dut.u_hash.hash_key_h0 == dut.top_key_stage[DEM_STAGE_H0]);
        end
        if (run_cycles >= 2) begin
          assert (dut.u_hash.hash_bucket_f[way*DEM_BUCKET_BITS+:DEM_BUCKET_BITS] == hash_f[DEM_BUCKET_BITS-1:0]);
          assert (dut.u_hash.hash_digest_f[way*DEM_DIGEST_BITS+:DEM_DIGEST_BITS] ==
                  hash_f[ENTRY_BITS-1:DEM_BUCKET_BITS]);
        end
        if (run_cycles >= 3) begin
          assert (dut.u_bkt.bkt_digest_m[way*DEM_DIGEST_BITS+:DEM_DIGEST_BITS] ==
                  hash_m[ENTRY_BITS-1:DEM_BUCKET_BITS]);
          if (kind_m == DEM_KIND_PROBE || kind_m == DEM_KIND_LOOKUP) begin
            assert (bucket_m == hash_m[DEM_BUCKET_BITS-1:0]);
          end
        end
        if (run_cycles >= 4) begin
          assert (dut.u_bkt.bkt_digest_d[way*DEM_DIGEST_BITS+:DEM_DIGEST_BITS] ==
                  hash_d[ENTRY_BITS-1:DEM_BUCKET_BITS]);
          if (kind_d == DEM_KIND_PROBE || kind_d == DEM_KIND_LOOKUP) begin
            assert (bucket_d == hash_d[DEM_BUCKET_BITS-1:0]);
          end
        end
        if (engine_rst_n && !first_cycle) begin
          if ((kind_m == DEM_KIND_PROBE && dut.top_mask_stage[DEM_STAGE_M][way]) ||
              (kind_m == DEM_KIND_SCAN && dut.u_bkt.bkt_scan_select_m[way])) begin
            assert (dut.u_bkt.g_way[way].u_ram.g_model.ram_read_word == word_at(way_words[way], bucket_m));
          end
          if ((kind_d == DEM_KIND_PROBE && dut.top_mask_stage[DEM_STAGE_D][way]) ||
              (kind_d == DEM_KIND_SCAN && dut.u_upd.upd_scan_select[way])) begin
            assert (dut.u_bkt.bkt_word_d[way*DEM_BW_BITS+:DEM_BW_BITS] == word_at(way_words[way], bucket_d));
          end
        end
      end
    end
  endgenerate

  // A PROBE of a key that the table holds finds it at every stage from the
  // digest compare to the select
  wire [DEM_KEY_BITS-1:0] key_read_word[0:DEM_WAYS-1];

  generate
    for (way = 0; way < DEM_WAYS; way = way + 1) begin : g_key_read
      assign key_read_word[way] = dut.u_key.g_way[way].u_key_ram.g_model.ram_read_word;
    end
  endgenerate

  function automatic way_holds(input integer way_index, input [DEM_KEY_BITS-1:0] key);
    integer index;
    begin
      way_holds = 1'b0;
      for (index = 0; index < BANK_DEPTH; index = index + 1) begin
        if (entry_valid[way_index*BANK_DEPTH+index] && entry_key[way_index*BANK_DEPTH+index] == key) begin
          way_holds = 1'b1;
        end
      end
    end
  endfunction

  function automatic stash_holds(input [DEM_KEY_BITS-1:0] key);
    integer index;
    begin
      stash_holds = 1'b0;
      for (index = 0; index < DEM_STASH_ENTRIES; index = index + 1) begin
        if (entry_valid[DEM_WAYS*BANK_DEPTH+index] && entry_key[DEM_WAYS*BANK_DEPTH+index] == key) begin
          stash_holds = 1'b1;
        end
      end
    end
  endfunction

  always @(*) begin
    if (engine_rst_n && !first_cycle && checks_on) begin
      for (int stage = DEM_STAGE_D; stage <= DEM_STAGE_S; stage++) begin
        if (dut.top_kind_stage[stage] == DEM_KIND_PROBE) begin
          for (int w = 0; w < DEM_WAYS; w++) begin
            if (dut.top_mask_stage[stage][w] && way_holds(w, dut.top_key_stage[stage])) begin
              if (stage == DEM_STAGE_D) assert (dut.u_bkt.bkt_match_d[w] && dut.u_bkt.bkt_kb_read_d[w]);
              if (stage == DEM_STAGE_K) assert (dut.u_key.key_match_k[w] && dut.u_key.key_read_k[w] &&
                                                key_read_word[w] ==
                                                dut.top_key_stage[stage]);
              if (stage == DEM_STAGE_R) assert (dut.u_key.key_way_hit_r[w]);
              if (stage == DEM_STAGE_C) assert (dut.u_key.key_way_hit_c[w]);
              if (stage == DEM_STAGE_S) assert (dut.u_key.key_way_hit_s[w]);
            end
          end
          if (stash_holds(dut.top_key_stage[stage])) begin
            if (stage == DEM_STAGE_D) assert (|dut.u_key.u_stash.key_stash_match_d);
            if (stage == DEM_STAGE_K) assert (dut.u_key.key_stash_hit_k);
            if (stage == DEM_STAGE_R) assert (dut.u_key.key_stash_hit_r);
            if (stage == DEM_STAGE_C) assert (dut.u_key.key_stash_hit_c);
            if (stage == DEM_STAGE_S) assert (dut.u_key.key_hit_s);
          end
        end
      end
    end
  end

  // A PROBE's hits name valid slots that hold its key, so there is at most
  // one, and the one reported at _s is where the key is
  wire [DEM_KEY_BITS-1:0] key_c = dut.top_key_stage[DEM_STAGE_C];
  wire [DEM_KEY_BITS-1:0] key_s = dut.top_key_stage[DEM_STAGE_S];
  wire [DEM_WAY_BITS-1:0] hit_way_s = dut.u_key.key_way_s;
  wire [DEM_BUCKET_BITS-1:0] hit_bucket_s = dut.u_key.key_bucket_s;
  wire [DEM_SLOT_BITS-1:0] hit_slot_s = dut.u_key.key_slot_s;
  wire [DEM_STASH_BITS-1:0] hit_stash_index_s = dut.u_key.key_stash_index_s;

  always @(*) begin
    if (engine_rst_n && !first_cycle && checks_on) begin
      for (int w = 0; w < DEM_WAYS; w++) begin
        if (dut.top_kind_stage[DEM_STAGE_D] == DEM_KIND_PROBE && dut.u_bkt.bkt_match_d[w]) begin
          assert (dut.u_bkt.bkt_kb_read_d[w]);
          assert (dut.u_bkt.bkt_kb_addr_d[w*DEM_KB_ADDR_BITS+DEM_SLOT_BITS+:DEM_BUCKET_BITS] ==
                  dut.u_bkt.bkt_bucket_d[w*DEM_BUCKET_BITS+:DEM_BUCKET_BITS]);
          assert (entry_valid[w*BANK_DEPTH+dut.u_bkt.bkt_kb_addr_d[w*DEM_KB_ADDR_BITS+:DEM_KB_ADDR_BITS]]);
        end
        if (dut.top_kind_stage[DEM_STAGE_K] == DEM_KIND_PROBE ||
            dut.top_kind_stage[DEM_STAGE_K] == DEM_KIND_SCAN) begin
          if (dut.u_key.key_read_k[w]) begin
            assert (key_read_word[w] == entry_key[w*BANK_DEPTH+{dut.u_key.key_bucket_k[w*DEM_BUCKET_BITS+:DEM_BUCKET_BITS],
                                                               dut.u_key.key_slot_k[w*DEM_SLOT_BITS+:DEM_SLOT_BITS]}]);
          end
          if (dut.u_key.key_match_k[w]) begin
            assert (dut.u_key.key_read_k[w]);
            assert (entry_valid[w*BANK_DEPTH+{dut.u_key.key_bucket_k[w*DEM_BUCKET_BITS+:DEM_BUCKET_BITS],
                                                dut.u_key.key_slot_k[w*DEM_SLOT_BITS+:DEM_SLOT_BITS]}]);
          end
        end
        if (dut.top_kind_stage[DEM_STAGE_R] == DEM_KIND_PROBE ||
            dut.top_kind_stage[DEM_STAGE_R] == DEM_KIND_SCAN) begin
          if (dut.u_key.key_read_r[w]) begin
            assert (dut.u_key.key_key_r[w*DEM_KEY_BITS+:DEM_KEY_BITS] ==
                    entry_key[w*BANK_DEPTH+{dut.u_key.key_bucket_r[w*DEM_BUCKET_BITS+:DEM_BUCKET_BITS],
                                            dut.u_key.key_slot_r[w*DEM_SLOT_BITS+:DEM_SLOT_BITS]}]);
          end
          if (dut.u_key.key_match_r[w]) begin
            assert (dut.u_key.key_read_r[w]);
            assert (entry_valid[w*BANK_DEPTH+{dut.u_key.key_bucket_r[w*DEM_BUCKET_BITS+:DEM_BUCKET_BITS],
                                                dut.u_key.key_slot_r[w*DEM_SLOT_BITS+:DEM_SLOT_BITS]}]);
          end
        end
      end
      if (dut.top_kind_stage[DEM_STAGE_K] == DEM_KIND_PROBE && dut.u_key.key_stash_hit_k) begin
        assert (entry_valid[DEM_WAYS*BANK_DEPTH+dut.u_key.key_stash_index_k]);
        assert (entry_key[DEM_WAYS*BANK_DEPTH+dut.u_key.key_stash_index_k] == dut.top_key_stage[DEM_STAGE_K]);
      end
      if (dut.top_kind_stage[DEM_STAGE_R] == DEM_KIND_PROBE && dut.u_key.key_stash_hit_r) begin
        assert (entry_valid[DEM_WAYS*BANK_DEPTH+dut.u_key.key_stash_entry_r]);
        assert (entry_key[DEM_WAYS*BANK_DEPTH+dut.u_key.key_stash_entry_r] == dut.top_key_stage[DEM_STAGE_R]);
      end
      if (dut.top_kind_stage[DEM_STAGE_C] == DEM_KIND_PROBE && dut.u_key.key_stash_hit_c) begin
        assert (entry_valid[DEM_WAYS*BANK_DEPTH+dut.u_key.key_stash_entry_c]);
        assert (entry_key[DEM_WAYS*BANK_DEPTH+dut.u_key.key_stash_entry_c] == key_c);
      end
      if (dut.top_kind_stage[DEM_STAGE_C] == DEM_KIND_PROBE) begin
        for (int w = 0; w < DEM_WAYS; w++) begin
          if (dut.u_key.key_way_hit_c[w]) begin
            assert (dut.top_mask_stage[DEM_STAGE_C][w]);
            assert (entry_valid[w*BANK_DEPTH+{dut.u_key.key_way_bucket_c[w*DEM_BUCKET_BITS+:DEM_BUCKET_BITS],
                                                dut.u_key.key_way_slot_c[w*DEM_SLOT_BITS+:DEM_SLOT_BITS]}]);
            assert (entry_key[w*BANK_DEPTH+{dut.u_key.key_way_bucket_c[w*DEM_BUCKET_BITS+:DEM_BUCKET_BITS],
                                              dut.u_key.key_way_slot_c[w*DEM_SLOT_BITS+:DEM_SLOT_BITS]}] == key_c);
          end
        end
      end
      if (dut.top_kind_stage[DEM_STAGE_S] == DEM_KIND_PROBE) begin
        assert ((dut.u_key.key_way_hit_s & (dut.u_key.key_way_hit_s - 1'b1)) == 0);
        if (dut.u_key.key_hit_s && !dut.u_key.key_stash_s) begin
          assert (hit_way_s < DEM_WAYS && dut.u_key.key_way_hit_s == (1 << hit_way_s));
          assert (dut.top_mask_stage[DEM_STAGE_S][hit_way_s]);
          assert (entry_valid[hit_way_s*BANK_DEPTH+{hit_bucket_s, hit_slot_s}]);
          assert (entry_key[hit_way_s*BANK_DEPTH+{hit_bucket_s, hit_slot_s}] == key_s);
        end
        if (dut.u_key.key_hit_s && dut.u_key.key_stash_s) begin
          assert (dut.u_key.key_way_hit_s == 0);
          assert (entry_valid[DEM_WAYS*BANK_DEPTH+hit_stash_index_s]);
          assert (entry_key[DEM_WAYS*BANK_DEPTH+hit_stash_index_s] == key_s);
        end
      end
    end
  end

  wire [DEM_KEY_BITS-1:0] victim_key = dut.u_upd.upd_victim_keys[victim_way*DEM_KEY_BITS+:DEM_KEY_BITS];
  wire [DEM_BUCKET_BITS-1:0] scan_bucket = dut.u_upd.upd_req_scan_bucket;
  wire [DEM_BW_BITS-1:0] scan_word = word_at(way_words[mig_from], scan_bucket);
  wire [DEM_SLOT_BITS-1:0] scan_slot = first_valid_slot(scan_word);
  wire insert_held = op_code == DEM_OP_INSERT && !op_move && !write_visible &&
      (seq_state == ST_DECIDE || seq_state == ST_WRITE ||
       (seq_state == ST_SLOT && seq_phase == PH_VICTIM));
  wire first_held = probe_held;
  wire victim_held = first_held && (seq_phase == PH_VICTIM ||
                                    (seq_state == ST_DECIDE && !dut.u_upd.upd_place_valid && !del_mod));
  wire move_held = op_move && table_op && seq_phase != PH_SCAN && !write_visible;
  wire stash_hit_held = (seq_state == ST_DECIDE || seq_state == ST_WRITE) && del_mod && hit_stash &&
      !write_visible;

  generate
    for (entry = 0; entry < TABLE_ENTRIES; entry = entry + 1) begin : g_unique
      for (other = entry + 1; other < TABLE_ENTRIES; other = other + 1) begin : g_other
        always @(*) begin
          if (engine_rst_n && !first_cycle && checks_on && entry_valid[entry] && entry_valid[other]) begin
            assert (entry_key[entry] != entry_key[other]);
          end
        end
      end
      always @(*) begin
        if (engine_rst_n && !first_cycle && checks_on && entry_valid[entry]) begin
          if (insert_held) begin
            assert (entry_key[entry] != op_key);
          end
        end
      end
    end

    for (way = 0; way < DEM_WAYS; way = way + 1) begin : g_home
      for (entry = 0; entry < BANK_DEPTH; entry = entry + 1) begin : g_entry
        wire [ENTRY_BITS-1:0] home = way_hash(way, bank_key[way][entry]);

        always @(*) begin
          if (engine_rst_n && !first_cycle && checks_on && entry_valid[way*BANK_DEPTH+entry]) begin
            assert (home[DEM_BUCKET_BITS-1:0] == entry / DEM_SLOTS);
            assert (home[ENTRY_BITS-1:DEM_BUCKET_BITS] ==
                    digest_of(bucket_word[way][entry/DEM_SLOTS], entry % DEM_SLOTS));
          end
        end
      end
    end
  endgenerate

  always @(*) begin
    if (engine_rst_n && !first_cycle && checks_on) begin
      if (probe_held) begin
        for (int w = 0; w < DEM_WAYS; w++) begin
          if (probe_mask[w]) begin
            assert (dut.u_upd.u_place.upd_cap_bucket[w*DEM_BUCKET_BITS+:DEM_BUCKET_BITS] ==
                    way_hash(w, probe_key) [DEM_BUCKET_BITS-1:0]);
            assert (dut.u_upd.u_place.upd_cap_digest[w*DEM_DIGEST_BITS+:DEM_DIGEST_BITS] ==
                    way_hash(w, probe_key) [ENTRY_BITS-1:DEM_BUCKET_BITS]);
          end
        end
      end
      if ((seq_state == ST_DECIDE || seq_state == ST_WRITE) && seq_phase == PH_VICTIM) begin
        assert (probe_key == victim_key);
      end
      if (first_held) begin
        for (int w = 0; w < DEM_WAYS; w++) begin
          if (dut.u_upd.upd_first_read[w]) begin
            assert (dut.u_upd.upd_first_bucket[w*DEM_BUCKET_BITS+:DEM_BUCKET_BITS] ==
                    way_hash(w, op_key) [DEM_BUCKET_BITS-1:0]);
            assert (digest_of(dut.u_upd.upd_first_word[w*DEM_BW_BITS+:DEM_BW_BITS],
                              dut.u_upd.upd_first_slot[w*DEM_SLOT_BITS+:DEM_SLOT_BITS]) ==
                    way_hash(w, op_key) [ENTRY_BITS-1:DEM_BUCKET_BITS]);
            assert (with_digest(word_at(way_words[w], dut.u_upd.upd_first_bucket[w*DEM_BUCKET_BITS+:DEM_BUCKET_BITS]),
                                dut.u_upd.upd_first_slot[w*DEM_SLOT_BITS+:DEM_SLOT_BITS],
                                way_hash(w, op_key) [ENTRY_BITS-1:DEM_BUCKET_BITS]) ==
                    dut.u_upd.upd_first_word[w*DEM_BW_BITS+:DEM_BW_BITS]);
            if (victim_held && cand_mask[w]) begin
              assert (dut.u_upd.upd_first_word[w*DEM_BW_BITS+DEM_BW_VALID_LSB+
                                               dut.u_upd.upd_first_slot[w*DEM_SLOT_BITS+:DEM_SLOT_BITS]]);
              assert (key_at(way_keys[w], dut.u_upd.upd_first_bucket[w*DEM_BUCKET_BITS+:DEM_BUCKET_BITS],
                             dut.u_upd.upd_first_slot[w*DEM_SLOT_BITS+:DEM_SLOT_BITS]) ==
                      dut.u_upd.upd_victim_keys[w*DEM_KEY_BITS+:DEM_KEY_BITS]);
            end
          end
        end
      end
      // A move's SCAN reads the lowest valid slot of its bucket
      if (op_move && seq_state == ST_SLOT && seq_phase == PH_SCAN && req_sent) begin
        for (int stage = DEM_STAGE_D; stage <= DEM_STAGE_R; stage++) begin
          if (dut.top_kind_stage[stage] == DEM_KIND_SCAN && scan_word[DEM_BW_VALID_LSB+:DEM_SLOTS] != 0) begin
            if (stage == DEM_STAGE_D) begin
              assert (dut.u_bkt.bkt_kb_read_d[mig_from]);
              assert (dut.u_bkt.bkt_kb_addr_d[mig_from*DEM_KB_ADDR_BITS+:DEM_KB_ADDR_BITS] == {scan_bucket, scan_slot});
            end
            if (stage == DEM_STAGE_K) begin
              assert (dut.u_key.key_read_k[mig_from]);
              assert ({dut.u_key.key_bucket_k[mig_from*DEM_BUCKET_BITS+:DEM_BUCKET_BITS],
                       dut.u_key.key_slot_k[mig_from*DEM_SLOT_BITS+:DEM_SLOT_BITS]} == {scan_bucket, scan_slot});
            end
            if (stage == DEM_STAGE_R) begin
              assert (dut.u_key.key_read_r[mig_from]);
              assert ({dut.u_key.key_bucket_r[mig_from*DEM_BUCKET_BITS+:DEM_BUCKET_BITS],
                       dut.u_key.key_slot_r[mig_from*DEM_SLOT_BITS+:DEM_SLOT_BITS]} == {scan_bucket, scan_slot});
            end
          end
        end
        if (grant_age >= AGE_D + 1) begin
          assert (dut.u_upd.upd_vacate_word == cleared(scan_word, scan_slot));
        end
        if (dut.u_upd.u_seq.upd_scan_ready) begin
          assert (dut.u_upd.upd_scan_key == key_at(way_keys[mig_from], scan_bucket, scan_slot));
        end
      end
      if (move_held) begin
        assert (scan_word[DEM_BW_VALID_LSB+:DEM_SLOTS] != 0);
        assert (key_at(way_keys[mig_from], scan_bucket, scan_slot) == op_key);
        assert (dut.u_upd.upd_vacate_word == cleared(scan_word, scan_slot));
      end
      if (stash_hit_held) begin
        assert (dut.u_key.u_stash.key_stash_valid[dut.u_upd.u_seq.upd_hit_stash_index]);
        assert (entry_key[DEM_WAYS*BANK_DEPTH+dut.u_upd.u_seq.upd_hit_stash_index] == op_key);
      end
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
