  // Functional coverage of the test plan, sampled by the monitors and pollers

  // Outcome codes passed to the covergroups
  localparam int COV_PLACE_RELOCATED = 8;
  localparam int COV_PLACE_STASHED = 16;
  localparam int COV_PLACE_FULL = 17;

  localparam int COV_LOOKUP_STASH = 5;
  localparam int COV_LOOKUP_MISS = 6;

  localparam int COV_CTRL_OK = 0;
  localparam int COV_CTRL_BUSY = 1;
  localparam int COV_CTRL_BADARG = 2;
  localparam int COV_CTRL_STASHFULL = 3;
  localparam int COV_CTRL_RESUMED_OK = 4;
  localparam int COV_CTRL_RESUMED_STASHFULL = 5;

  localparam int COV_LEARN_OK = 0;
  localparam int COV_LEARN_EXISTS = 1;
  localparam int COV_LEARN_STASHED = 2;
  localparam int COV_LEARN_FULL = 3;
  localparam int COV_LEARN_CAM_DROP = 4;
  localparam int COV_LEARN_EVENT_DROP = 5;
  localparam int COV_LEARN_TWO_PROFILES = 6;

  localparam int COV_AXI_READ_OKAY = 0;
  localparam int COV_AXI_WRITE_OKAY = 1;
  localparam int COV_AXI_READ_UNMAPPED = 2;
  localparam int COV_AXI_WRITE_UNMAPPED = 3;
  localparam int COV_AXI_DOORBELL_REFUSED = 4;

  covergroup cg_command with function sample (bit [DEM_OPCODE_BITS-1:0] opcode,
                                              bit [DEM_STATUS_BITS-1:0] status);
    cp_opcode: coverpoint opcode {
      bins search = {DEM_OP_SEARCH};
      bins insert = {DEM_OP_INSERT};
      bins delete = {DEM_OP_DELETE};
      bins modify = {DEM_OP_MODIFY};
      bins loadpoly = {DEM_OP_LOADPOLY};
      bins rehash = {DEM_OP_REHASH};
      bins unknown = {0, [7 : 15]};
    }
    cp_status: coverpoint status {
      bins ok = {DEM_ST_OK};
      bins exists = {DEM_ST_EXISTS};
      bins stashed = {DEM_ST_STASHED};
      bins full = {DEM_ST_FULL};
      bins notfound = {DEM_ST_NOTFOUND};
      bins hit = {DEM_ST_HIT};
      bins miss = {DEM_ST_MISS};
      bins busy = {DEM_ST_BUSY};
      bins stashfull = {DEM_ST_STASHFULL};
      bins badcmd = {DEM_ST_BADCMD};
      bins badarg = {DEM_ST_BADARG};
    }
    opcode_x_status: cross cp_opcode, cp_status;
  endgroup

  // Way of a first-choice placement, way a victim was relocated from, stash or FULL
  covergroup cg_insert with function sample (int place);
    cp_place: coverpoint place {
      bins first[] = {[0 : DEM_WAYS - 1]};
      bins relocated[] = {[COV_PLACE_RELOCATED : COV_PLACE_RELOCATED + DEM_WAYS - 1]};
      bins stashed = {COV_PLACE_STASHED};
      bins full = {COV_PLACE_FULL};
    }
  endgroup

  // Hit way, stash hit, miss, or a miss with a false digest match in one to
  // four probed ways, against the migration state
  covergroup cg_lookup with function sample (int outcome, int migration);
    cp_outcome: coverpoint outcome {
      bins hit_way[] = {[0 : DEM_WAYS - 1]};
      bins stash_hit = {COV_LOOKUP_STASH};
      bins miss = {COV_LOOKUP_MISS};
      bins false_digest[] = {[COV_LOOKUP_MISS + 1 : COV_LOOKUP_MISS + 4]};
    }
    cp_migration: coverpoint migration {
      bins idle = {DEM_MIG_IDLE};
      bins running = {DEM_MIG_RUNNING};
      bins paused = {DEM_MIG_PAUSED};
    }
    outcome_x_migration: cross cp_outcome, cp_migration;
  endgroup

  covergroup cg_control with function sample (bit [DEM_OPCODE_BITS-1:0] opcode, int result);
    cp_opcode: coverpoint opcode {
      bins loadpoly = {DEM_OP_LOADPOLY};
      bins rehash = {DEM_OP_REHASH};
    }
    cp_result: coverpoint result {
      bins ok = {COV_CTRL_OK};
      bins busy = {COV_CTRL_BUSY};
      bins badarg = {COV_CTRL_BADARG};
      bins stashfull = {COV_CTRL_STASHFULL};
      bins resumed_ok = {COV_CTRL_RESUMED_OK};
      bins resumed_stashfull = {COV_CTRL_RESUMED_STASHFULL};
    }
    opcode_x_result: cross cp_opcode, cp_result;
  endgroup

  covergroup cg_learn with function sample (int outcome);
    cp_outcome: coverpoint outcome {
      bins ok = {COV_LEARN_OK};
      bins exists = {COV_LEARN_EXISTS};
      bins stashed = {COV_LEARN_STASHED};
      bins full = {COV_LEARN_FULL};
      bins cam_drop = {COV_LEARN_CAM_DROP};
      bins event_drop = {COV_LEARN_EVENT_DROP};
      bins two_profiles = {COV_LEARN_TWO_PROFILES};
    }
  endgroup

  // Response kind, and whether bready or rready held the response back
  covergroup cg_axi with function sample (int response, bit stalled);
    cp_response: coverpoint response {
      bins read_okay = {COV_AXI_READ_OKAY};
      bins write_okay = {COV_AXI_WRITE_OKAY};
      bins read_unmapped = {COV_AXI_READ_UNMAPPED};
      bins write_unmapped = {COV_AXI_WRITE_UNMAPPED};
      bins doorbell_refused = {COV_AXI_DOORBELL_REFUSED};
    }
    cp_backpressure: coverpoint stalled {
      bins none = {1'b0};
      bins stalled = {1'b1};
    }
    response_x_backpressure: cross cp_response, cp_backpressure;
  endgroup

  // Queue levels as LEVELS shows them; -1 where a level is not known
  covergroup cg_queue with function sample (int command_level, int completion_level,
                                            int event_level);
    cp_command: coverpoint command_level {
      bins empty = {0};
      bins partial = {[1 : DEM_CMDQ_DEPTH - 1]};
      bins full = {DEM_CMDQ_DEPTH};
    }
    cp_completion: coverpoint completion_level {
      bins empty = {0};
      bins partial = {[1 : DEM_CPLQ_DEPTH - 1]};
      bins full = {DEM_CPLQ_DEPTH};
    }
    cp_event: coverpoint event_level {
      bins empty = {0};
      bins partial = {[1 : DEM_EVTQ_DEPTH - 1]};
      bins full = {DEM_EVTQ_DEPTH};
    }
  endgroup

  // Works out each outcome from the reports, the model and the monitors, and samples it
  class dem_coverage;
    dem_model model;
    dem_scoreboard sb;
    dem_key_maker maker;

    cg_command command_cg;
    cg_insert insert_cg;
    cg_lookup lookup_cg;
    cg_control control_cg;
    cg_learn learn_cg;
    cg_axi axi_cg;
    cg_queue queue_cg;

    // Samples taken, for the run summary
    longint unsigned samples;

    // An INSERT placed in a way, waiting for the model to apply it. Its
    // bucket's occupancy stays the same when the key took a relocated
    // victim's slot, and grows by one otherwise.
    typedef struct {
      longint number;
      int way;
      int bucket;
      int occupancy;
    } pending_insert_t;
    local pending_insert_t pending[$];

    // A walk paused and not yet ended, so the next walk completion is a resume
    local bit walk_paused;

    // Learn-enabled profiles under which each key missed since its last event
    local bit [DEM_PROFILES-1:0] missed_under[dem_key_t];

    function new(dem_model model, dem_scoreboard sb, dem_key_maker maker);
      this.model = model;
      this.sb = sb;
      this.maker = maker;
      command_cg = new();
      insert_cg = new();
      lookup_cg = new();
      control_cg = new();
      learn_cg = new();
      axi_cg = new();
      queue_cg = new();
      samples = 0;
      reset();
    endfunction

    function void reset();
      pending.delete();
      walk_paused = 1'b0;
      missed_under.delete();
    endfunction

    // A completion as read, before the scoreboard applies it
    function void completion(dem_cpl_t cpl);
      bit [15:0] diff;
      pending_insert_t entry;
      int result;

      command_cg.sample(cpl.opcode, cpl.status);
      samples++;

      if (cpl.opcode == DEM_OP_INSERT) begin
        if (cpl.status == DEM_ST_STASHED) insert_cg.sample(COV_PLACE_STASHED);
        else if (cpl.status == DEM_ST_FULL) insert_cg.sample(COV_PLACE_FULL);
        else if (cpl.status == DEM_ST_OK && !cpl.stash) begin
          diff = cpl.seq - 16'(model.applied());
          entry.number = longint'(model.applied()) + longint'($signed(diff));
          entry.way = int'(cpl.way);
          entry.bucket = int'(cpl.bucket);
          entry.occupancy = model.bucket_count(entry.way, entry.bucket);
          if (entry.number > longint'(model.applied())) pending.push_back(entry);
        end
      end

      if (cpl.opcode == DEM_OP_LOADPOLY || cpl.opcode == DEM_OP_REHASH) begin
        case (cpl.status)
          DEM_ST_OK: result = walk_paused ? COV_CTRL_RESUMED_OK : COV_CTRL_OK;
          DEM_ST_STASHFULL: result = walk_paused ? COV_CTRL_RESUMED_STASHFULL : COV_CTRL_STASHFULL;
          DEM_ST_BUSY: result = COV_CTRL_BUSY;
          DEM_ST_BADARG: result = COV_CTRL_BADARG;
          default: result = -1;
        endcase
        control_cg.sample(cpl.opcode, result);
        if (cpl.opcode == DEM_OP_REHASH && cpl.status == DEM_ST_OK) walk_paused = 1'b0;
        if (cpl.opcode == DEM_OP_REHASH && cpl.status == DEM_ST_STASHFULL) walk_paused = 1'b1;
      end
    endfunction

    // After the scoreboard has taken a report: INSERTs the model has now applied
    function void applied();
      pending_insert_t entry;
      while (pending.size() > 0 && pending[0].number <= longint'(model.applied())) begin
        entry = pending.pop_front();
        if (model.bucket_count(entry.way, entry.bucket) > entry.occupancy) insert_cg.sample(entry.way);
        else insert_cg.sample(COV_PLACE_RELOCATED + entry.way);
      end
    endfunction

    function void lookup(dem_key_t key, dem_res_t res);
      int outcome;
      int profile;
      int false_ways;
      if (res.hit) begin
        outcome = res.stash ? COV_LOOKUP_STASH : int'(res.way);
      end else begin
        false_ways = (maker != null) ? maker.false_ways(key) : 0;
        outcome = COV_LOOKUP_MISS + ((false_ways > 4) ? 4 : false_ways);
        profile = int'(res.tag[15:12]);
        if (DEM_LEARN != 0 && sb.profile_enabled[profile]) begin
          if (!missed_under.exists(key)) missed_under[key] = '0;
          missed_under[key][profile] = 1'b1;
        end
      end
      lookup_cg.sample(outcome, model.migration_state());
      samples++;
    endfunction

    function void learn_event(dem_evt_t evt);
      case (evt.status)
        DEM_ST_OK: learn_cg.sample(COV_LEARN_OK);
        DEM_ST_EXISTS: learn_cg.sample(COV_LEARN_EXISTS);
        DEM_ST_STASHED: learn_cg.sample(COV_LEARN_STASHED);
        DEM_ST_FULL: learn_cg.sample(COV_LEARN_FULL);
        default: ;
      endcase
      if (missed_under.exists(evt.key)) begin
        if ($countones(missed_under[evt.key]) > 1) learn_cg.sample(COV_LEARN_TWO_PROFILES);
        missed_under.delete(evt.key);
      end
      samples++;
    endfunction

    function void learn_drop(bit event_full);
      learn_cg.sample(event_full ? COV_LEARN_EVENT_DROP : COV_LEARN_CAM_DROP);
    endfunction

    function void axi_response(bit write, bit [11:0] addr, bit [1:0] resp, bit stalled);
      int response;
      if (resp == AXI_OKAY) response = write ? COV_AXI_WRITE_OKAY : COV_AXI_READ_OKAY;
      else if (!write) response = COV_AXI_READ_UNMAPPED;
      else if ({addr[11:2], 2'b00} == REG_DOORBELL) response = COV_AXI_DOORBELL_REFUSED;
      else response = COV_AXI_WRITE_UNMAPPED;
      axi_cg.sample(response, stalled);
      if (response == COV_AXI_DOORBELL_REFUSED) queue_cg.sample(DEM_CMDQ_DEPTH, -1, -1);
      samples++;
    endfunction

    function void levels(bit [31:0] value);
      queue_cg.sample(int'(value[3:0]), int'(value[11:8]),
                      (DEM_LEARN != 0) ? int'(value[20:16]) : -1);
    endfunction
  endclass

  // Watches the AXI4-Lite port: every response with its cause and
  // back-pressure, queue levels and learn drop counters read by software
  class dem_axil_monitor;
    virtual dem_axil_if vif;
    virtual dem_sys_if sys;
    dem_coverage cov;

    longint unsigned write_responses;
    longint unsigned read_responses;
    longint unsigned stalled_responses;

    local bit [11:0] write_addr[$];
    local bit [11:0] read_addr[$];
    local int unsigned write_stall;
    local int unsigned read_stall;
    local bit [31:0] cam_drops;
    local bit [31:0] event_drops;

    function new(virtual dem_axil_if vif, virtual dem_sys_if sys, dem_coverage cov);
      this.vif = vif;
      this.sys = sys;
      this.cov = cov;
      write_responses = 0;
      read_responses = 0;
      stalled_responses = 0;
      clear();
    endfunction

    local function void clear();
      write_addr.delete();
      read_addr.delete();
      write_stall = 0;
      read_stall = 0;
      cam_drops = 0;
      event_drops = 0;
    endfunction

    local function void read_done(bit [11:0] addr, bit [31:0] data, bit [1:0] resp);
      bit [11:0] word;
      word = {addr[11:2], 2'b00};
      if (resp != AXI_OKAY) return;
      if (word == REG_LEVELS) cov.levels(data);
      if (DEM_LEARN != 0 && word == REG_CNT_LRN_CAM_DROP) begin
        if (data != cam_drops) cov.learn_drop(1'b0);
        cam_drops = data;
      end
      if (DEM_LEARN != 0 && word == REG_CNT_LRN_EVT_DROP) begin
        if (data != event_drops) cov.learn_drop(1'b1);
        event_drops = data;
      end
    endfunction

    task run();
      bit [11:0] addr;
      forever begin
        @(posedge vif.clk);
        if (sys.rst_n !== 1'b1) begin
          clear();
          continue;
        end

        // Responses
        if (vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
          addr = (write_addr.size() > 0) ? write_addr.pop_front() : '0;
          cov.axi_response(1'b1, addr, vif.bresp, write_stall > 0);
          write_responses++;
          if (write_stall > 0) stalled_responses++;
          write_stall = 0;
        end else if (vif.bvalid === 1'b1) begin
          write_stall++;
        end
        if (vif.rvalid === 1'b1 && vif.rready === 1'b1) begin
          addr = (read_addr.size() > 0) ? read_addr.pop_front() : '0;
          cov.axi_response(1'b0, addr, vif.rresp, read_stall > 0);
          read_done(addr, vif.rdata, vif.rresp);
          read_responses++;
          if (read_stall > 0) stalled_responses++;
          read_stall = 0;
        end else if (vif.rvalid === 1'b1) begin
          read_stall++;
        end

        // Addresses
        if (vif.awvalid === 1'b1 && vif.awready === 1'b1) write_addr.push_back(vif.awaddr);
        if (vif.arvalid === 1'b1 && vif.arready === 1'b1) read_addr.push_back(vif.araddr);
      end
    endtask
  endclass
