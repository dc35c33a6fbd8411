// Environment and tests of the stateful stage testbench
package dem_sfu_env_pkg;

  import dem_sfu_tb_pkg::*;

  // Clock period in simulation time units
  localparam int SFU_CLOCK_HALF = 5;
  localparam int SFU_CLOCK_PERIOD = 2 * SFU_CLOCK_HALF;

  // Port widths of the size
  localparam int SFU_INDEX_BITS = SFU_CTR_INDEX_BITS;

  // Edges from a packet's accept edge to the edge that samples its result
  localparam int SFU_RESULT_EDGES = SFU_LATENCY + 1;

  // Register fields
  localparam bit [31:0] SFU_STATUS_INIT_DONE = 32'h0000_0001;
  localparam bit [31:0] SFU_STATUS_REFRESH_DUE = 32'h0000_0002;
  localparam bit [31:0] SFU_IRQ_CPL = 32'h0000_0001;
  localparam bit [31:0] SFU_IRQ_ERROR = 32'h0000_0002;
  localparam bit [31:0] SFU_CPL_INFO_VALID = 32'h8000_0000;
  localparam bit [31:0] SFU_CPL_INFO_UNUSED = 32'h70F0_0000;

  // AXI responses
  localparam bit [1:0] AXI_OKAY = 2'b00;
  localparam bit [1:0] AXI_SLVERR = 2'b10;

  // Rates in rate units at the nominal 450 MHz, from the specification's table
  localparam bit [31:0] SFU_RATE_1M = 32'd1_165;
  localparam bit [31:0] SFU_RATE_10M = 32'd11_651;
  localparam bit [31:0] SFU_RATE_1G = 32'd1_165_084;
  localparam bit [31:0] SFU_RATE_10G = 32'd11_650_844;
  localparam bit [31:0] SFU_RATE_100G = 32'd116_508_444;
  localparam bit [31:0] SFU_RATE_400G = 32'd466_033_778;

  typedef enum int {
    REG_UNMAPPED,
    REG_RO,
    REG_RW,
    REG_WO,
    REG_W1C
  } sfu_reg_kind_e;

  // Access kind of a word address
  function automatic sfu_reg_kind_e sfu_reg_kind(bit [11:0] addr);
    case ({
      addr[11:2], 2'b00
    })
      SFU_REG_ID, SFU_REG_BUILD, SFU_REG_GEOMETRY, SFU_REG_STATUS, SFU_REG_LEVELS,
      SFU_REG_CNT_REFUSED, SFU_REG_CNT_REFRESH_DROP, SFU_REG_CNT_GREEN_LO, SFU_REG_CNT_GREEN_HI,
      SFU_REG_CNT_YELLOW_LO, SFU_REG_CNT_YELLOW_HI, SFU_REG_CNT_RED_LO, SFU_REG_CNT_RED_HI,
      SFU_REG_CNT_INIT_LO, SFU_REG_CNT_INIT_HI, SFU_REG_CPL_INFO, SFU_REG_CPL_STAMP,
      SFU_REG_CPL_PKTS_LO, SFU_REG_CPL_PKTS_HI, SFU_REG_CPL_BYTES_LO, SFU_REG_CPL_BYTES_HI,
      SFU_REG_CPL_CIR, SFU_REG_CPL_PIR, SFU_REG_CPL_CBS, SFU_REG_CPL_PBS, SFU_REG_CPL_MTR_FLAGS,
      SFU_REG_CPL_TC_LO, SFU_REG_CPL_TC_HI, SFU_REG_CPL_TP_LO, SFU_REG_CPL_TP_HI:
      return REG_RO;
      SFU_REG_IRQ_STATUS: return REG_W1C;
      SFU_REG_IRQ_ENABLE, SFU_REG_DESC_OP, SFU_REG_DESC_INDEX, SFU_REG_DESC_PKTS_LO,
      SFU_REG_DESC_PKTS_HI, SFU_REG_DESC_BYTES_LO, SFU_REG_DESC_BYTES_HI, SFU_REG_DESC_CIR,
      SFU_REG_DESC_PIR, SFU_REG_DESC_CBS, SFU_REG_DESC_PBS:
      return REG_RW;
      SFU_REG_DOORBELL, SFU_REG_CPL_POP: return REG_WO;
      default: return REG_UNMAPPED;
    endcase
  endfunction

  // Bits of a read-write register that hold a value
  function automatic bit [31:0] sfu_reg_mask(bit [11:0] addr);
    case ({
      addr[11:2], 2'b00
    })
      SFU_REG_IRQ_ENABLE: return 32'h0000_0003;
      SFU_REG_DESC_OP: return 32'hFFFF_000F;
      SFU_REG_DESC_INDEX: return 32'h000F_FFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic bit [31:0] sfu_strobe_mask(bit [3:0] strb);
    bit [31:0] mask;
    for (int i = 0; i < 4; i++) mask[8*i+:8] = {8{strb[i]}};
    return mask;
  endfunction

  function automatic string sfu_op_name(bit [3:0] opcode);
    case (opcode)
      SFU_OP_CTR_READ: return "CTR_READ";
      SFU_OP_CTR_WRITE: return "CTR_WRITE";
      SFU_OP_MTR_SET: return "MTR_SET";
      SFU_OP_MTR_READ: return "MTR_READ";
      default: return $sformatf("op%0d", opcode);
    endcase
  endfunction

  function automatic string sfu_status_name(bit [3:0] status);
    case (status)
      SFU_STATUS_OK: return "OK";
      SFU_STATUS_BADCMD: return "BADCMD";
      SFU_STATUS_BADARG: return "BADARG";
      default: return $sformatf("status%0d", status);
    endcase
  endfunction

  function automatic string sfu_desc_text(sfu_desc_t d);
    return $sformatf(
        "%s tag %h index %0d clear %0d fill %0d enable %0d aware %0d",
        sfu_op_name(
            d.opcode
        ),
        d.tag,
        d.index,
        d.clear,
        d.fill,
        d.enable,
        d.aware
    );
  endfunction

  function automatic sfu_desc_t sfu_make_desc(bit [3:0] opcode, int index);
    sfu_desc_t d;
    d = '{default: '0};
    d.opcode = opcode;
    d.index = 16'(index);
    return d;
  endfunction

  // Descriptor of an MTR_SET
  function automatic sfu_desc_t sfu_make_mtr_set(int index, bit [31:0] cir, bit [31:0] pir,
                                                 bit [31:0] cbs, bit [31:0] pbs, bit enable,
                                                 bit aware, bit fill);
    sfu_desc_t d;
    d = sfu_make_desc(SFU_OP_MTR_SET, index);
    d.cir = cir;
    d.pir = pir;
    d.cbs = cbs;
    d.pbs = pbs;
    d.enable = enable;
    d.aware = aware;
    d.fill = fill;
    return d;
  endfunction

  // Error and check counts of the environment and tests; the scoreboard keeps its own
  class sfu_log;
    static int unsigned errors = 0;
    static longint unsigned checks = 0;

    static function void error(string message);
      errors++;
      $error("%s", message);
    endfunction

    static function void check(bit condition, string message);
      checks++;
      if (!condition) error(message);
    endfunction
  endclass

  // Seeded generator for bulk traffic (splitmix64), the same in every simulator
  class sfu_rng;
    local bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed;
    endfunction

    function bit [63:0] next();
      bit [63:0] z;
      state = state + 64'h9E37_79B9_7F4A_7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    function int unsigned below(int unsigned bound);
      if (bound == 0) return 0;
      return int'(next() % 64'(bound));
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit percent(int unsigned chance);
      return below(100) < chance;
    endfunction

    // Index of weights[] drawn in proportion to its weight
    function int pick(int unsigned weights[]);
      int unsigned total;
      int unsigned roll;
      total = 0;
      foreach (weights[i]) total += weights[i];
      roll = below(total);
      foreach (weights[i]) begin
        if (roll < weights[i]) return i;
        roll -= weights[i];
      end
      return 0;
    endfunction

    function sfu_rng split(bit [63:0] stream);
      sfu_rng child;
      child = new(next() ^ (stream * 64'hD6E8_FEB8_6659_FD93));
      return child;
    endfunction
  endclass

  // Edges and stamps. After an @(posedge clk) the interface still holds the
  // counts from before that edge, so every class reads one clock.
  class sfu_clock;
    virtual dem_sfu_sys_if sys;

    // Resets seen, so a task can tell that one came while it waited
    int unsigned epoch;

    function new(virtual dem_sfu_sys_if sys);
      this.sys = sys;
      epoch = 0;
    endfunction

    // Number of the edge just passed counted from reset (edge 1 is the first
    // with rst_n high), 0 while rst_n is low
    function longint edge_number();
      return sys.rst_n === 1'b1 ? longint'(sys.edges) + 1 : 0;
    endfunction

    // The edge just passed is an accept edge
    function bit accept_edge();
      return edge_number() >= 3;
    endfunction

    // Stamp of the edge just passed, negative before the first accept edge
    function longint slot();
      return edge_number() - 3;
    endfunction

    task next_edge();
      @(posedge sys.clk);
    endtask
  endclass

  // Functional coverage. Crosses are plain, and the coverage data file is
  // read for the figures, because Verilator ignores binsof and gives 0 from
  // get_coverage.

  localparam int COV_KIND_PACKET = 0;
  localparam int COV_MODE_BLIND = 0;
  localparam int COV_MODE_AWARE = 1;
  localparam int COV_MODE_DISABLED = 2;
  localparam int COV_MODE_UNMETERED = 3;

  // Nearest earlier slot on the same counter or meter, 0 for none within 7
  covergroup cg_distance with function sample (int kind, int distance);
    cp_kind: coverpoint kind {
      bins packet = {COV_KIND_PACKET};
      bins ctr_read = {1};
      bins ctr_write = {2};
      bins mtr_set = {3};
      bins mtr_read = {4};
    }
    cp_distance: coverpoint distance {bins none = {0}; bins near[] = {[1 : 7]};}
    kind_x_distance: cross cp_kind, cp_distance;
  endgroup

  // A meter never gives color 3, so it shares the red bin of the cross and
  // has its own bin for packets that keep it
  covergroup cg_color with function sample (bit [1:0] color, int mode);
    cp_color: coverpoint color {bins green = {0}; bins yellow = {1}; bins red = {2, 3};}
    cp_three: coverpoint color {bins three = {3};}
    cp_mode: coverpoint mode {
      bins blind = {COV_MODE_BLIND};
      bins aware = {COV_MODE_AWARE};
      bins disabled = {COV_MODE_DISABLED};
      bins unmetered = {COV_MODE_UNMETERED};
    }
    color_x_mode: cross cp_color, cp_mode;
  endgroup

  // Known opcodes end OK or BADARG, unknown ones BADCMD
  covergroup cg_op with function sample (bit [3:0] opcode, bit [3:0] status);
    cp_opcode: coverpoint opcode {
      bins ctr_read = {1}; bins ctr_write = {2}; bins mtr_set = {3}; bins mtr_read = {4};
    }
    cp_status: coverpoint status {bins ok = {0}; bins badarg = {10};}
    opcode_x_status: cross cp_opcode, cp_status;
    cp_unknown: coverpoint opcode iff (status == 9) {bins zero = {0}; bins high = {[5 : 15]};}
  endgroup

  // Doorbell refused on a full command queue, completion queue seen full
  covergroup cg_queues with function sample (bit refused, bit completions_full);
    cp_refused: coverpoint refused {bins refused = {1};}
    cp_completions_full: coverpoint completions_full {bins full = {1};}
  endgroup

  // Slot requests by the work waiting: REFRESH due, software operation, both
  covergroup cg_request with function sample (bit refresh, bit software);
    cp_work: coverpoint {
      refresh, software
    } {
      bins software = {2'b01}; bins refresh = {2'b10}; bins both = {2'b11};
    }
  endgroup

  class dem_sfu_coverage;
    dem_sfu_scoreboard sb;
    cg_distance distance_cg;
    cg_color color_cg;
    cg_op op_cg;
    cg_queues queues_cg;
    cg_request request_cg;

    // Counter and meter of recent slots by stamp, -1 for none
    local int slot_ctr[longint];
    local int slot_mtr[longint];
    local longint slot_order[$];
    local int op_index[bit [15:0]];

    function new(dem_sfu_scoreboard sb);
      this.sb = sb;
      foreach (mode_count[i]) mode_count[i] = 0;
      foreach (distance_count[i]) distance_count[i] = 0;
      distance_cg = new();
      color_cg = new();
      op_cg = new();
      queues_cg = new();
      request_cg = new();
    endfunction

    function void reset();
      slot_ctr.delete();
      slot_mtr.delete();
      slot_order.delete();
      op_index.delete();
    endfunction

    local function void remember(longint slot, int ctr, int mtr);
      slot_ctr[slot] = ctr;
      slot_mtr[slot] = mtr;
      slot_order.push_back(slot);
      if (slot_order.size() > 4096) begin
        slot_ctr.delete(slot_order[0]);
        slot_mtr.delete(slot_order[0]);
        void'(slot_order.pop_front());
      end
    endfunction

    local function int distance(longint slot, int index, bit meter);
      if (index < 0) return -1;
      for (int d = 1; d <= 7; d++) begin
        if (meter && slot_mtr.exists(slot - longint'(d)) && slot_mtr[slot-longint'(d)] == index)
          return d;
        if (!meter && slot_ctr.exists(slot - longint'(d)) && slot_ctr[slot-longint'(d)] == index)
          return d;
      end
      return 0;
    endfunction

    function void packet(sfu_pkt_t p, longint slot);
      int ctr;
      int mtr;
      ctr = p.ctr_en ? int'(p.ctr_index) : -1;
      mtr = p.mtr_en ? int'(p.mtr_index) : -1;
      if (ctr >= 0) begin
        distance_count[distance(slot, ctr, 1'b0)]++;
        distance_cg.sample(COV_KIND_PACKET, distance(slot, ctr, 1'b0));
      end
      if (mtr >= 0) distance_cg.sample(COV_KIND_PACKET, distance(slot, mtr, 1'b1));
      remember(slot, ctr, mtr);
    endfunction

    function void refresh(longint slot, int meter);
      remember(slot, -1, meter);
    endfunction

    // Index of each rung operation by tag, since the completion does not carry it
    function void doorbell(sfu_desc_t d);
      op_index[d.tag] = int'(d.index);
    endfunction

    function void op(sfu_cpl_t cpl, longint slot);
      bit meter;
      int index;
      if (!op_index.exists(cpl.tag)) return;
      index = op_index[cpl.tag];
      op_index.delete(cpl.tag);
      meter = cpl.opcode == SFU_OP_MTR_SET || cpl.opcode == SFU_OP_MTR_READ;
      distance_cg.sample(int'(cpl.opcode), distance(slot, index, meter));
      remember(slot, meter ? -1 : index, meter ? index : -1);
    endfunction

    // Results by meter mode and packets by counter distance, for tests
    // that must see every kind
    longint unsigned mode_count[4];
    longint unsigned distance_count[8];

    function void result(sfu_pkt_t p, sfu_result_t r, longint slot);
      sfu_meter_t meter;
      int mode;
      if (!p.mtr_en) mode = COV_MODE_UNMETERED;
      else begin
        meter = sb.model.meter_of(int'(p.mtr_index));
        if (!meter.enabled) mode = COV_MODE_DISABLED;
        else if (meter.aware) mode = COV_MODE_AWARE;
        else mode = COV_MODE_BLIND;
      end
      color_cg.sample(r.color, mode);
      mode_count[mode]++;
    endfunction

    function void completion(sfu_cpl_t cpl);
      op_cg.sample(cpl.opcode, cpl.status);
    endfunction

    function void axi_response(bit write, bit [1:0] resp, bit doorbell);
      if (write && doorbell && resp == AXI_SLVERR) queues_cg.sample(1'b1, 1'b0);
    endfunction

    function void levels(int commands, int completions);
      if (completions >= SFU_CPL_DEPTH) queues_cg.sample(1'b0, 1'b1);
    endfunction

    function void request(bit refresh, bit software);
      request_cg.sample(refresh, software);
    endfunction
  endclass

  // AXI4-Lite master, one write and one read in flight, with random pacing
  class dem_sfu_axil_master;
    virtual dem_sfu_axil_if vif;
    sfu_clock clock;
    sfu_rng rng;

    // Pacing: cycles before a valid rises, chance of bready and rready, longest stall
    int unsigned max_delay;
    int unsigned ready_percent;
    int unsigned max_stall;

    longint unsigned writes;
    longint unsigned reads;

    local std::semaphore write_lock;
    local std::semaphore read_lock;

    function new(virtual dem_sfu_axil_if vif, sfu_clock clock, sfu_rng rng);
      this.vif = vif;
      this.clock = clock;
      this.rng = rng;
      max_delay = 2;
      ready_percent = 70;
      max_stall = 4;
      writes = 0;
      reads = 0;
      write_lock = new(1);
      read_lock = new(1);
    endfunction

    function void set_pace(int unsigned max_delay, int unsigned ready_percent);
      this.max_delay = max_delay;
      this.ready_percent = ready_percent;
    endfunction

    function void idle();
      vif.awvalid <= 1'b0;
      vif.awaddr  <= '0;
      vif.awprot  <= '0;
      vif.wvalid  <= 1'b0;
      vif.wdata   <= '0;
      vif.wstrb   <= '0;
      vif.bready  <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.araddr  <= '0;
      vif.arprot  <= '0;
      vif.rready  <= 1'b0;
    endfunction

    local function bit draw_ready(ref int unsigned stalled);
      bit ready;
      ready   = rng.percent(ready_percent) || stalled >= max_stall;
      stalled = ready ? 0 : stalled + 1;
      return ready;
    endfunction

    // AW and W in random order (AW first, W first or together). slot is the
    // stamp of the edge that took the later of the two, so the write is
    // performed in the cycle after it.
    task automatic write(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb,
                         output bit [1:0] resp, output longint slot, output bit aborted);
      int unsigned order;
      int aw_wait;
      int w_wait;
      int unsigned aw_delay;
      int unsigned w_delay;
      int unsigned stalled;
      bit aw_on;
      bit w_on;
      bit aw_pending;
      bit w_pending;

      write_lock.get();
      order = rng.below(3);
      aw_delay = rng.below(max_delay + 1);
      w_delay = rng.below(max_delay + 1);
      aw_wait = int'(aw_delay);
      w_wait = int'(w_delay);
      if (order == 0) w_wait = -1;
      else if (order == 1) aw_wait = -1;
      else w_wait = aw_wait;
      aw_on = 1'b0;
      w_on = 1'b0;
      aw_pending = 1'b1;
      w_pending = 1'b1;
      aborted = 1'b0;
      resp = AXI_OKAY;
      slot = -1;

      // Address and data
      while (aw_pending || w_pending) begin
        if (aw_pending && !aw_on && aw_wait == 0) begin
          vif.awaddr  <= addr;
          vif.awprot  <= 3'(rng.below(8));
          vif.awvalid <= 1'b1;
          aw_on = 1'b1;
        end
        if (w_pending && !w_on && w_wait == 0) begin
          vif.wdata  <= data;
          vif.wstrb  <= strb;
          vif.wvalid <= 1'b1;
          w_on = 1'b1;
        end
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          aborted = 1'b1;
          break;
        end
        if (vif.bvalid === 1'b1)
          sfu_log::error($sformatf("AXI: bvalid before the write to %h was taken", addr));
        if (aw_on && vif.awready === 1'b1) begin
          aw_on = 1'b0;
          aw_pending = 1'b0;
          vif.awvalid <= 1'b0;
          slot = clock.slot();
          if (w_wait < 0) w_wait = int'(w_delay);
        end else if (!aw_on && aw_wait > 0) begin
          aw_wait--;
        end
        if (w_on && vif.wready === 1'b1) begin
          w_on = 1'b0;
          w_pending = 1'b0;
          vif.wvalid <= 1'b0;
          slot = clock.slot();
          if (aw_wait < 0) aw_wait = int'(aw_delay);
        end else if (!w_on && w_wait > 0) begin
          w_wait--;
        end
      end

      // Response
      stalled = 0;
      while (!aborted) begin
        vif.bready <= draw_ready(stalled);
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          aborted = 1'b1;
        end else if (vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
          if ($isunknown(vif.bresp))
            sfu_log::error($sformatf("AXI: write to %h answered %b", addr, vif.bresp));
          resp = vif.bresp;
          break;
        end
      end
      vif.bready <= 1'b0;
      if (aborted) begin
        vif.awvalid <= 1'b0;
        vif.wvalid  <= 1'b0;
      end else begin
        writes++;
      end
      write_lock.put();
    endtask

    // slot is the stamp of the edge that took the address, so the read is
    // performed in the cycle after it
    task automatic read(input bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp,
                        output longint slot, output bit aborted);
      int unsigned delay;
      int unsigned stalled;

      read_lock.get();
      aborted = 1'b0;
      data = '0;
      resp = AXI_OKAY;
      slot = -1;
      delay = rng.below(max_delay + 1);
      repeat (delay) begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) aborted = 1'b1;
      end

      // Address
      if (!aborted) begin
        vif.araddr  <= addr;
        vif.arprot  <= 3'(rng.below(8));
        vif.arvalid <= 1'b1;
        forever begin
          @(posedge vif.clk);
          if (vif.rst_n !== 1'b1) begin
            aborted = 1'b1;
            break;
          end
          if (vif.rvalid === 1'b1)
            sfu_log::error($sformatf("AXI: rvalid before the read of %h was taken", addr));
          if (vif.arready === 1'b1) break;
        end
        vif.arvalid <= 1'b0;
        slot = clock.slot();
      end

      // Data
      stalled = 0;
      while (!aborted) begin
        vif.rready <= draw_ready(stalled);
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          aborted = 1'b1;
        end else if (vif.rvalid === 1'b1 && vif.rready === 1'b1) begin
          if ($isunknown({vif.rdata, vif.rresp}))
            sfu_log::error($sformatf(
                           "AXI: read of %h returned %h, response %b", addr, vif.rdata, vif.rresp));
          data = vif.rdata;
          resp = vif.rresp;
          break;
        end
      end
      vif.rready <= 1'b0;
      if (!aborted) reads++;
      read_lock.put();
    endtask
  endclass

  // Software layer: register access, descriptor staging and the doorbell
  class dem_sfu_sw;
    dem_sfu_axil_master axi;
    dem_sfu_scoreboard sb;
    sfu_rng rng;
    sfu_clock clock;
    dem_sfu_coverage cov;

    // Refused doorbells are retried after a short back-off while retry_refused is set
    bit retry_refused;
    int unsigned backoff_max;

    longint unsigned doorbells;
    longint unsigned refused;
    longint unsigned aborted;
    bit [15:0] next_tag;

    // Doorbells answered OKAY with a descriptor that passes the argument
    // checks, and the stamps of their perform edges, for the slot checks
    longint unsigned valid_doorbells;
    longint last_doorbell_slot;

    // Perform edges of valid doorbells whose completion has not been read,
    // in order, and of the latest valid doorbells by their count
    longint waiting_edges[$];
    longint recent_edges[longint unsigned];

    // Staged register values, as written since the last reset
    local bit [31:0] shadow[bit [11:0]];

    // One descriptor is staged and rung at a time
    local std::semaphore desc_lock;

    function new(dem_sfu_axil_master axi, dem_sfu_scoreboard sb, sfu_rng rng, sfu_clock clock);
      this.axi = axi;
      this.sb = sb;
      this.rng = rng;
      this.clock = clock;
      desc_lock = new(1);
      retry_refused = 1'b1;
      backoff_max = 8;
      next_tag = 16'h0001;
      reset();
    endfunction

    // Staging registers and counts after a reset
    function void reset();
      shadow.delete();
      for (int offset = 'h100; offset <= 'h124; offset += 4) shadow[12'(offset)] = '0;
      doorbells = 0;
      refused = 0;
      aborted = 0;
      valid_doorbells = 0;
      waiting_edges.delete();
      recent_edges.delete();
    endfunction

    task automatic write(input bit [11:0] addr, input bit [31:0] data, output bit [1:0] resp,
                         input bit [3:0] strb = 4'hF);
      longint slot;
      bit lost;
      bit [31:0] mask;
      bit [11:0] word;
      word = {addr[11:2], 2'b00};
      axi.write(addr, data, strb, resp, slot, lost);
      mask = sfu_strobe_mask(strb) & sfu_reg_mask(word);
      if (lost) aborted++;
      else if (shadow.exists(word) && resp == AXI_OKAY) begin
        shadow[word] = (shadow[word] & ~mask) | (data & mask);
      end
      if (!lost && cov != null) cov.axi_response(1'b1, resp, word == SFU_REG_DOORBELL);
    endtask

    task automatic read(input bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
      longint slot;
      bit lost;
      axi.read(addr, data, resp, slot, lost);
      if (lost) aborted++;
      if (!lost && cov != null) cov.axi_response(1'b0, resp, 1'b0);
      if (!lost && cov != null && {addr[11:2], 2'b00} == SFU_REG_LEVELS) begin
        cov.levels(int'(data[3:0]), int'(data[11:8]));
      end
    endtask

    task automatic read_ok(input bit [11:0] addr, output bit [31:0] data);
      bit [1:0] resp;
      read(addr, data, resp);
      sfu_log::check(resp == AXI_OKAY || clock.sys.rst_n !== 1'b1, $sformatf(
                     "read of %h answered %0d", addr, resp));
    endtask

    task automatic write_ok(input bit [11:0] addr, input bit [31:0] data);
      bit [1:0] resp;
      write(addr, data, resp);
      sfu_log::check(resp == AXI_OKAY || clock.sys.rst_n !== 1'b1, $sformatf(
                     "write of %h answered %0d", addr, resp));
    endtask

    // Register values of a descriptor
    static function void desc_words(sfu_desc_t d, ref bit [11:0] addrs[$],
                                    ref bit [31:0] values[$]);
      addrs = {
        SFU_REG_DESC_OP,
        SFU_REG_DESC_INDEX,
        SFU_REG_DESC_PKTS_LO,
        SFU_REG_DESC_PKTS_HI,
        SFU_REG_DESC_BYTES_LO,
        SFU_REG_DESC_BYTES_HI,
        SFU_REG_DESC_CIR,
        SFU_REG_DESC_PIR,
        SFU_REG_DESC_CBS,
        SFU_REG_DESC_PBS
      };
      values = {
        32'({d.tag, 12'h000, d.opcode}),
        32'({12'h000, d.aware, d.enable, d.fill, d.clear, d.index}),
        d.packets[31:0],
        d.packets[63:32],
        d.bytes[31:0],
        d.bytes[63:32],
        d.cir,
        d.pir,
        d.cbs,
        d.pbs
      };
    endfunction

    // Descriptor as the staging registers hold it
    function sfu_desc_t staged();
      sfu_desc_t d;
      bit [31:0] index;
      d = '{default: '0};
      d.opcode = shadow[SFU_REG_DESC_OP][3:0];
      d.tag = shadow[SFU_REG_DESC_OP][31:16];
      index = shadow[SFU_REG_DESC_INDEX];
      d.index = index[15:0];
      d.clear = index[16];
      d.fill = index[17];
      d.enable = index[18];
      d.aware = index[19];
      d.packets = {shadow[SFU_REG_DESC_PKTS_HI], shadow[SFU_REG_DESC_PKTS_LO]};
      d.bytes = {shadow[SFU_REG_DESC_BYTES_HI], shadow[SFU_REG_DESC_BYTES_LO]};
      d.cir = shadow[SFU_REG_DESC_CIR];
      d.pir = shadow[SFU_REG_DESC_PIR];
      d.cbs = shadow[SFU_REG_DESC_CBS];
      d.pbs = shadow[SFU_REG_DESC_PBS];
      return d;
    endfunction

    // Writes the registers of the descriptor that differ from the staged
    // values, in a random order; ok is clear if a reset came in between
    task automatic stage(input sfu_desc_t d, output bit ok);
      bit [11:0] addrs[$];
      bit [31:0] values[$];
      bit [1:0] resp;
      int unsigned pick;
      int unsigned start_epoch;
      start_epoch = clock.epoch;
      desc_words(d, addrs, values);
      for (int i = addrs.size() - 1; i >= 0; i--) begin
        if (shadow[addrs[i]] == values[i]) begin
          addrs.delete(i);
          values.delete(i);
        end
      end
      ok = 1'b1;
      while (addrs.size() > 0) begin
        pick = rng.below(addrs.size());
        write(addrs[pick], values[pick], resp);
        if (clock.epoch != start_epoch || clock.sys.rst_n !== 1'b1) begin
          ok = 1'b0;
          return;
        end
        sfu_log::check(resp == AXI_OKAY, $sformatf(
                       "staging write of %h answered %0d", addrs[pick], resp));
        addrs.delete(pick);
        values.delete(pick);
      end
    endtask

    function bit [15:0] new_tag();
      new_tag = next_tag;
      next_tag++;
    endfunction

    // Stages the descriptor with its own tag and rings the doorbell. An OKAY
    // goes to the scoreboard with the stamp of the edge ending the perform
    // cycle. With retry_refused clear, resp is the first answer.
    task automatic ring(input sfu_desc_t d, output bit [1:0] resp);
      longint slot;
      bit ok;
      bit lost;
      int unsigned start_epoch;

      desc_lock.get();
      start_epoch = clock.epoch;
      stage(d, ok);
      resp = AXI_SLVERR;
      if (ok) begin
        d = staged();
        forever begin
          axi.write(SFU_REG_DOORBELL, 32'(rng.next()), 4'(rng.below(16)), resp, slot, lost);
          if (lost || clock.epoch != start_epoch) begin
            aborted++;
            resp = AXI_SLVERR;
            break;
          end
          if (cov != null) cov.axi_response(1'b1, resp, 1'b1);
          if (resp == AXI_OKAY) begin
            doorbells++;
            last_doorbell_slot = slot + 1;
            if (dem_sfu_model::check(d) == SFU_STATUS_OK) begin
              valid_doorbells++;
              waiting_edges.push_back(slot + 1);
              recent_edges[valid_doorbells] = slot + 1;
              if (recent_edges.exists(valid_doorbells - 256)) begin
                recent_edges.delete(valid_doorbells - 256);
              end
            end
            if ($test$plusargs("TRACE")) begin
              $display("TRACE %0d doorbell %s", slot + 1, sfu_desc_text(d));
            end
            if (cov != null) cov.doorbell(d);
            sb.doorbell(d, 32'(slot + 1));
            break;
          end
          refused++;
          if (!retry_refused) break;
          repeat (rng.range(1, backoff_max)) @(posedge clock.sys.clk);
        end
      end
      desc_lock.put();
    endtask
  endclass

  typedef class dem_sfu_monitor;

  // Reads the completion queue head and pops it
  class dem_sfu_poller;
    dem_sfu_sw sw;
    dem_sfu_scoreboard sb;
    sfu_rng rng;
    sfu_clock clock;
    dem_sfu_coverage cov;

    bit enabled;
    bit busy;
    int unsigned max_gap;

    // Every head register is read, not only those of the head's operation,
    // and those that do not apply are checked to read 0
    bit read_all;

    longint unsigned count;
    longint unsigned valid_count;
    longint unsigned status_count[16];
    sfu_cpl_t received[$];

    // Slot of the last OK completion, so that slots can be checked to rise
    longint last_slot;

    local bit wanted[bit [15:0]];
    local sfu_cpl_t by_tag[bit [15:0]];

    // Checks of each completion's slot against the input cycles
    dem_sfu_monitor mon;

    function new(dem_sfu_sw sw, dem_sfu_scoreboard sb, sfu_rng rng, sfu_clock clock);
      this.sw = sw;
      this.sb = sb;
      this.rng = rng;
      this.clock = clock;
      enabled = 1'b1;
      busy = 1'b0;
      max_gap = 4;
      read_all = 1'b0;
      clear();
    endfunction

    function void clear();
      received.delete();
      wanted.delete();
      by_tag.delete();
      count = 0;
      valid_count = 0;
      last_slot = -1;
      foreach (status_count[i]) status_count[i] = 0;
    endfunction

    function void want(bit [15:0] tag);
      wanted[tag] = 1'b1;
    endfunction

    // Stops popping once the poll in progress has ended
    task pause();
      enabled = 1'b0;
      while (busy) @(posedge clock.sys.clk);
    endtask

    task run();
      bit found;
      forever begin
        if (!enabled || clock.sys.rst_n !== 1'b1) begin
          @(posedge clock.sys.clk);
        end else begin
          busy = 1'b1;
          poll(found);
          busy = 1'b0;
          if (!found) repeat (rng.below(max_gap + 1) + 1) @(posedge clock.sys.clk);
        end
      end
    endtask

    // One completion if the queue holds one
    task automatic poll(output bit found);
      sfu_cpl_t cpl;
      longint info_slot;
      bit [1:0] resp;
      longint unused;
      bit lost;
      bit ok;
      int unsigned start_epoch;

      start_epoch = clock.epoch;
      read_head(found, cpl, info_slot, ok);
      if (!found || !ok) return;

      sw.axi.write(SFU_REG_CPL_POP, 32'(rng.next()), 4'(rng.below(16)), resp, unused, lost);
      if (lost || clock.epoch != start_epoch) return;
      sfu_log::check(resp == AXI_OKAY, "CPL_POP write not OKAY");
      deliver(cpl, info_slot);
    endtask

    // Reads the head registers; ok is clear if a reset came in between
    task automatic read_head(output bit found, output sfu_cpl_t cpl, output longint info_slot,
                             output bit ok);
      bit [31:0] info;
      bit [31:0] value;
      bit [1:0] resp;
      longint unused;
      bit lost;
      int unsigned start_epoch;
      bit [11:0] order[$];
      bit [11:0] zero[$];
      int unsigned pick;
      bit [11:0] addr;

      found = 1'b0;
      ok = 1'b0;
      cpl = '{default: '0};
      start_epoch = clock.epoch;
      sw.axi.read(SFU_REG_CPL_INFO, info, resp, info_slot, lost);
      if (lost || clock.epoch != start_epoch) return;
      sfu_log::check(resp == AXI_OKAY, "CPL_INFO read not OKAY");
      if ((info & SFU_CPL_INFO_VALID) == 0) begin
        sfu_log::check(info == 0, $sformatf("CPL_INFO reads %h with the queue empty", info));
        ok = 1'b1;
        return;
      end
      found = 1'b1;
      sfu_log::check((info & SFU_CPL_INFO_UNUSED) == 0, $sformatf("CPL_INFO reads %h", info));
      cpl.tag = info[15:0];
      cpl.opcode = info[19:16];
      cpl.status = info[27:24];

      // Registers of the head's operation, then those that must read 0
      order.push_back(SFU_REG_CPL_STAMP);
      if (cpl.status == SFU_STATUS_OK && cpl.opcode == SFU_OP_CTR_READ) begin
        order = {
          order,
          SFU_REG_CPL_PKTS_LO,
          SFU_REG_CPL_PKTS_HI,
          SFU_REG_CPL_BYTES_LO,
          SFU_REG_CPL_BYTES_HI
        };
      end else begin
        zero = {
          zero, SFU_REG_CPL_PKTS_LO, SFU_REG_CPL_PKTS_HI, SFU_REG_CPL_BYTES_LO, SFU_REG_CPL_BYTES_HI
        };
      end
      if (cpl.status == SFU_STATUS_OK && cpl.opcode == SFU_OP_MTR_READ) begin
        order = {
          order,
          SFU_REG_CPL_CIR,
          SFU_REG_CPL_PIR,
          SFU_REG_CPL_CBS,
          SFU_REG_CPL_PBS,
          SFU_REG_CPL_MTR_FLAGS,
          SFU_REG_CPL_TC_LO,
          SFU_REG_CPL_TC_HI,
          SFU_REG_CPL_TP_LO,
          SFU_REG_CPL_TP_HI
        };
      end else begin
        zero = {
          zero,
          SFU_REG_CPL_CIR,
          SFU_REG_CPL_PIR,
          SFU_REG_CPL_CBS,
          SFU_REG_CPL_PBS,
          SFU_REG_CPL_MTR_FLAGS,
          SFU_REG_CPL_TC_LO,
          SFU_REG_CPL_TC_HI,
          SFU_REG_CPL_TP_LO,
          SFU_REG_CPL_TP_HI
        };
      end
      if (read_all) order = {order, zero};

      while (order.size() > 0) begin
        pick = rng.below(order.size());
        addr = order[pick];
        order.delete(pick);
        sw.axi.read(addr, value, resp, unused, lost);
        if (lost || clock.epoch != start_epoch) return;
        sfu_log::check(resp == AXI_OKAY, $sformatf("read of %h not OKAY", addr));
        if (listed(zero, addr)) begin
          sfu_log::check(value == 0, $sformatf(
                         "%s completion: head register %h reads %h, not 0",
                         sfu_op_name(
                             cpl.opcode
                         ),
                         addr,
                         value
                         ));
          continue;
        end
        case (addr)
          SFU_REG_CPL_STAMP: cpl.stamp = value;
          SFU_REG_CPL_PKTS_LO: cpl.packets[31:0] = value;
          SFU_REG_CPL_PKTS_HI: cpl.packets[63:32] = value;
          SFU_REG_CPL_BYTES_LO: cpl.bytes[31:0] = value;
          SFU_REG_CPL_BYTES_HI: cpl.bytes[63:32] = value;
          SFU_REG_CPL_CIR: cpl.cir = value;
          SFU_REG_CPL_PIR: cpl.pir = value;
          SFU_REG_CPL_CBS: cpl.cbs = value;
          SFU_REG_CPL_PBS: cpl.pbs = value;
          SFU_REG_CPL_MTR_FLAGS: begin
            sfu_log::check(value[31:2] == 0, $sformatf("CPL_MTR_FLAGS reads %h", value));
            cpl.enable = value[0];
            cpl.aware  = value[1];
          end
          SFU_REG_CPL_TC_LO: cpl.tc[31:0] = value;
          SFU_REG_CPL_TC_HI: begin
            sfu_log::check(value[31:15] == 0, $sformatf("CPL_TC_HI reads %h", value));
            cpl.tc[46:32] = value[14:0];
          end
          SFU_REG_CPL_TP_LO: cpl.tp[31:0] = value;
          SFU_REG_CPL_TP_HI: begin
            sfu_log::check(value[31:15] == 0, $sformatf("CPL_TP_HI reads %h", value));
            cpl.tp[46:32] = value[14:0];
          end
          default: ;
        endcase
      end
      ok = 1'b1;
    endtask

    static function bit listed(bit [11:0] addrs[$], bit [11:0] addr);
      foreach (addrs[i]) if (addrs[i] == addr) return 1'b1;
      return 1'b0;
    endfunction

    // A completion read and popped: timing checks, then the scoreboard
    function void deliver(sfu_cpl_t cpl, longint info_slot);
      bit valid_op;
      longint doorbell;
      if ($test$plusargs("TRACE")) begin
        $display("TRACE %0d completion %s tag %h %s stamp %0d", info_slot, sfu_op_name(cpl.opcode),
                 cpl.tag, sfu_status_name(cpl.status), cpl.stamp);
      end
      valid_op = cpl.status == SFU_STATUS_OK;
      if (valid_op) begin
        // Slots rise in queue order, come after the doorbell and enter the
        // queue 8 edges after the slot
        sfu_log::check(longint'(cpl.stamp) > last_slot, $sformatf(
                       "completion tag %h: slot %0d not after the previous one %0d",
                       cpl.tag,
                       cpl.stamp,
                       last_slot
                       ));
        sfu_log::check(longint'(cpl.stamp) + longint'(SFU_LATENCY) <= info_slot, $sformatf(
                       "completion tag %h of slot %0d read at the edge with stamp %0d",
                       cpl.tag,
                       cpl.stamp,
                       info_slot
                       ));
        doorbell = sw.waiting_edges.size() > 0 ? sw.waiting_edges.pop_front() : -1;
        if (doorbell >= 0) begin
          sfu_log::check(longint'(cpl.stamp) >= doorbell + 2, $sformatf(
                         "completion tag %h: slot %0d, doorbell performed before edge %0d",
                         cpl.tag,
                         cpl.stamp,
                         doorbell
                         ));
        end
        if (mon != null) mon.op_slot(cpl, doorbell);
        last_slot = longint'(cpl.stamp);
        valid_count++;
      end else begin
        sfu_log::check(
            cpl.stamp == 0, $sformatf(
            "%s completion tag %h has stamp %0d", sfu_status_name(cpl.status), cpl.tag, cpl.stamp));
      end
      if (cov != null) cov.completion(cpl);
      sb.completion(cpl);
      received.push_back(cpl);
      if (received.size() > 1024) void'(received.pop_front());
      count++;
      status_count[cpl.status]++;
      if (wanted.exists(cpl.tag)) begin
        by_tag[cpl.tag] = cpl;
        wanted.delete(cpl.tag);
      end
    endfunction

    // Waits for the completion of a wanted tag; ok is clear if a reset came first
    task automatic wait_tag(input bit [15:0] tag, output sfu_cpl_t cpl, output bit ok);
      int unsigned start_epoch;
      start_epoch = clock.epoch;
      ok = 1'b0;
      cpl = '{default: '0};
      forever begin
        if (by_tag.exists(tag)) break;
        @(posedge clock.sys.clk);
        if (clock.epoch != start_epoch) return;
      end
      cpl = by_tag[tag];
      by_tag.delete(tag);
      ok = 1'b1;
    endtask
  endclass

  // One input cycle offered by a generator or a script
  typedef struct {
    bit valid;
    sfu_pkt_t pkt;
  } sfu_item_t;

  // Index sources of the packet generator
  typedef enum int {
    SRC_HOT,
    SRC_RECENT,
    SRC_RANDOM
  } sfu_source_e;

  // Packet generator: every call gives one input cycle, a packet or an idle
  // cycle. Fields are drawn from a seeded generator, never by randomize(),
  // so that bulk traffic runs at the simulator's speed.
  class dem_sfu_pkt_gen;
    sfu_rng rng;

    // Index source weights, by sfu_source_e
    int unsigned source_weight[3];

    // Hot indices, and the range of random ones
    int unsigned hot_ctr[$];
    int unsigned hot_mtr[$];
    int unsigned index_low;
    int unsigned index_high;

    // Distance of a recent index, fixed while recent_distance is 1 to 7 and
    // drawn from 1 to 7 while it is 0
    int unsigned recent_distance;

    // Enables, lengths and pre-colors
    int unsigned ctr_percent;
    int unsigned mtr_percent;
    int unsigned length_min;
    int unsigned length_max;
    int unsigned small_percent;
    int unsigned color_weight[4];

    // Idle gaps: chance that a gap starts, and its longest length
    int unsigned gap_percent;
    int unsigned gap_max;

    // Indices of the last input cycles, newest first, -1 for none
    int history_ctr[$];
    int history_mtr[$];

    local int unsigned gap_left;
    local bit [15:0] tag;

    function new(sfu_rng rng);
      this.rng = rng;
      source_weight = '{20, 30, 50};
      hot_ctr = {0};
      hot_mtr = {0};
      index_low = 0;
      index_high = SFU_COUNTERS - 1;
      recent_distance = 0;
      ctr_percent = 90;
      mtr_percent = 90;
      length_min = 0;
      length_max = (1 << SFU_LENGTH_BITS) - 1;
      small_percent = 50;
      color_weight = '{60, 20, 15, 5};
      gap_percent = 0;
      gap_max = 0;
      gap_left = 0;
      tag = 16'h0000;
      forget();
    endfunction

    function void forget();
      history_ctr = {-1, -1, -1, -1, -1, -1, -1, -1};
      history_mtr = {-1, -1, -1, -1, -1, -1, -1, -1};
    endfunction

    // Index pattern: the same index (distance 1) or d indices in turn (distance d)
    function void cycle_indices(int unsigned distance, int unsigned base);
      hot_ctr.delete();
      hot_mtr.delete();
      source_weight   = '{0, 100, 0};
      recent_distance = distance;
      for (int i = 0; i < int'(distance); i++) begin
        hot_ctr.push_back((base + i) % SFU_COUNTERS);
        hot_mtr.push_back((base + 3 * i + 1) % SFU_METERS);
      end
    endfunction

    // Records what the driver put on the input, whatever its source
    function void note(sfu_item_t item);
      void'(history_ctr.pop_back());
      void'(history_mtr.pop_back());
      history_ctr.push_front(item.valid && item.pkt.ctr_en ? int'(item.pkt.ctr_index) : -1);
      history_mtr.push_front(item.valid && item.pkt.mtr_en ? int'(item.pkt.mtr_index) : -1);
    endfunction

    local function int draw_index(bit meter);
      int unsigned distance;
      int unsigned count;
      int found;
      count = meter ? SFU_METERS : SFU_COUNTERS;
      case (sfu_source_e'(rng.pick(
          source_weight
      )))
        SRC_HOT: begin
          if (meter) return int'(hot_mtr[rng.below(hot_mtr.size())]);
          return int'(hot_ctr[rng.below(hot_ctr.size())]);
        end
        SRC_RECENT: begin
          distance = recent_distance != 0 ? recent_distance : rng.range(1, 7);
          found = meter ? history_mtr[distance-1] : history_ctr[distance-1];
          if (found >= 0) return found;
          // Nothing there yet: start from a hot index
          if (meter) return int'(hot_mtr[rng.below(hot_mtr.size())]);
          return int'(hot_ctr[rng.below(hot_ctr.size())]);
        end
        default: return int'(rng.range(index_low, index_high < count ? index_high : count - 1));
      endcase
    endfunction

    function sfu_pkt_t draw_packet();
      sfu_pkt_t p;
      p = '{default: '0};
      p.ctr_en = rng.percent(ctr_percent);
      p.mtr_en = rng.percent(mtr_percent);
      p.ctr_index = sfu_ctr_index_t'(draw_index(1'b0));
      p.mtr_index = sfu_mtr_index_t'(draw_index(1'b1));
      if (rng.percent(small_percent))
        p.length = sfu_length_t'(rng.range(
            length_min, length_min + (length_max - length_min) / 16
        ));
      else p.length = sfu_length_t'(rng.range(length_min, length_max));
      p.color = 2'(rng.pick(color_weight));
      p.tag   = tag;
      tag++;
      return p;
    endfunction

    function sfu_item_t next();
      sfu_item_t item;
      item.valid = 1'b0;
      item.pkt   = '{default: '0};
      if (gap_left == 0 && gap_percent > 0 && rng.percent(gap_percent)) begin
        gap_left = rng.range(1, gap_max > 0 ? gap_max : 1);
      end
      if (gap_left > 0) begin
        gap_left--;
        return item;
      end
      item.valid = 1'b1;
      item.pkt   = draw_packet();
      return item;
    endfunction
  endclass

  // Packet driver with the pipeline-head emulator. Every cycle it offers an
  // idle cycle the head owes, else a scripted item, else the generator's.
  class dem_sfu_pkt_driver;
    virtual dem_sfu_pkt_if vif;
    sfu_clock clock;
    sfu_rng rng;
    dem_sfu_pkt_gen gen;

    // Generator traffic on or off; scripted items go out either way. While
    // budget is not negative, the generator stops after that many packets.
    bit enabled;
    longint budget;
    sfu_item_t script[$];

    // Pipeline head: each request is answered with one idle input cycle
    // exactly round_trip cycles later, while head_on and honor are set
    bit head_on;
    bit honor;
    int unsigned round_trip;
    // Idle cycles made upstream for other reasons
    int unsigned upstream_idle_percent;

    longint unsigned requests;
    longint unsigned answered;
    longint unsigned driven_packets;
    longint unsigned driven_idle;

    // Cycle numbers at which an idle input is owed
    local longint unsigned owed[$];
    local bit scripted;

    function new(virtual dem_sfu_pkt_if vif, sfu_clock clock, sfu_rng rng, dem_sfu_pkt_gen gen);
      this.vif = vif;
      this.clock = clock;
      this.rng = rng;
      this.gen = gen;
      enabled = 1'b0;
      budget = -1;
      head_on = 1'b0;
      honor = 1'b1;
      round_trip = 14;
      upstream_idle_percent = 0;
      requests = 0;
      answered = 0;
      driven_packets = 0;
      driven_idle = 0;
      drive_idle();
    endfunction

    local function void drive_idle();
      vif.in_valid <= 1'b0;
      vif.in_ctr_en <= 1'(rng.below(2));
      vif.in_ctr_index <= 15'(rng.next());
      vif.in_mtr_en <= 1'(rng.below(2));
      vif.in_mtr_index <= 15'(rng.next());
      vif.in_length <= 14'(rng.next());
      vif.in_color <= 2'(rng.next());
      vif.in_tag <= 16'(rng.next());
    endfunction

    local function void drive(sfu_pkt_t p);
      vif.in_valid <= 1'b1;
      vif.in_ctr_en <= p.ctr_en;
      vif.in_ctr_index <= 15'(p.ctr_index);
      vif.in_mtr_en <= p.mtr_en;
      vif.in_mtr_index <= 15'(p.mtr_index);
      vif.in_length <= 14'(p.length);
      vif.in_color <= p.color;
      vif.in_tag <= p.tag;
    endfunction

    // Owed idle cycles are dropped by a reset, as a real head would
    function void flush();
      owed.delete();
    endfunction

    // Offers the input for the coming edge
    local function void offer();
      sfu_item_t item;
      longint unsigned coming;
      bit idle;
      coming = clock.sys.cycle + 1;
      idle   = 1'b0;
      while (owed.size() > 0 && owed[0] < coming) void'(owed.pop_front());
      if (owed.size() > 0 && owed[0] == coming) begin
        void'(owed.pop_front());
        answered++;
        idle = 1'b1;
      end else if (upstream_idle_percent > 0 && rng.percent(upstream_idle_percent)) begin
        idle = 1'b1;
      end
      scripted   = 1'b0;
      item.valid = 1'b0;
      item.pkt   = '{default: '0};
      if (!idle) begin
        if (script.size() > 0) begin
          item = script[0];
          scripted = 1'b1;
        end else if (enabled && budget != 0) begin
          item = gen.next();
          if (item.valid && budget > 0) budget--;
        end
      end
      if (item.valid) begin
        drive(item.pkt);
        driven_packets++;
      end else begin
        drive_idle();
        driven_idle++;
      end
      gen.note(item);
    endfunction

    task run();
      forever begin
        offer();
        @(posedge vif.clk);
        // The head sees the request of the cycle before this edge
        if (scripted) void'(script.pop_front());
        if (vif.rst_n === 1'b1 && vif.slot_req === 1'b1) begin
          requests++;
          if (head_on && honor) owed.push_back(clock.sys.cycle + 64'(round_trip));
        end
      end
    endtask

    function void add_packet(sfu_pkt_t p);
      sfu_item_t item;
      item.valid = 1'b1;
      item.pkt   = p;
      script.push_back(item);
    endfunction

    function void add_idle(int unsigned cycles);
      sfu_item_t item;
      item.valid = 1'b0;
      item.pkt   = '{default: '0};
      repeat (cycles) script.push_back(item);
    endfunction

    task wait_script();
      while (script.size() > 0) @(posedge vif.clk);
    endtask

    // Waits until the generator has used its budget
    task wait_budget();
      while (enabled && budget > 0) @(posedge vif.clk);
    endtask
  endclass

  // Kinds of descriptor the operation generator draws
  typedef enum int {
    OPK_CTR_READ,
    OPK_CTR_READ_CLEAR,
    OPK_CTR_WRITE,
    OPK_MTR_SET,
    OPK_MTR_SET_FILL,
    OPK_MTR_READ,
    OPK_BADCMD,
    OPK_BADARG,
    OPK_KINDS
  } sfu_op_kind_e;

  // Kinds of argument that fail the checks
  typedef enum int {
    BAD_CTR_INDEX,
    BAD_MTR_INDEX,
    BAD_CIR,
    BAD_PIR,
    BAD_CBS,
    BAD_PBS,
    BAD_PIR_BELOW_CIR,
    BAD_KINDS
  } sfu_bad_arg_e;

  // Software operation generator: descriptors on a few hot indices, with
  // rates and bursts spread over their whole legal range
  class dem_sfu_op_gen;
    sfu_rng rng;
    int unsigned kind_weight[OPK_KINDS];
    int unsigned hot_ctr[$];
    int unsigned hot_mtr[$];
    int unsigned hot_percent;
    int unsigned noise_percent;

    function new(sfu_rng rng);
      this.rng = rng;
      noise_percent = 25;
      kind_weight = '{10, 8, 6, 8, 4, 10, 2, 4};
      hot_ctr = {0};
      hot_mtr = {0};
      hot_percent = 80;
    endfunction

    function int unsigned draw_rate();
      case (rng.below(
          6
      ))
        0: return rng.below(SFU_RATE_1G);
        1: return rng.range(SFU_RATE_1G, SFU_RATE_100G);
        2: return SFU_RATE_LIMIT - 1 - rng.below(16);
        3: return rng.below(64);
        default: return rng.below(SFU_RATE_LIMIT);
      endcase
    endfunction

    function int unsigned draw_burst();
      case (rng.below(
          6
      ))
        0: return 0;
        1: return rng.range(64, 1600);
        2: return rng.range(1600, 20000);
        3: return SFU_BURST_MAX - rng.below(2);
        default: return rng.below(SFU_BURST_MAX + 1);
      endcase
    endfunction

    function int unsigned draw_index(bit meter);
      if (meter && hot_mtr.size() > 0 && rng.percent(hot_percent))
        return hot_mtr[rng.below(hot_mtr.size())];
      if (!meter && hot_ctr.size() > 0 && rng.percent(hot_percent))
        return hot_ctr[rng.below(hot_ctr.size())];
      return rng.below(meter ? SFU_METERS : SFU_COUNTERS);
    endfunction

    // An MTR_SET that passes the checks
    function sfu_desc_t mtr_set(int index, bit fill);
      int unsigned cir;
      int unsigned pir;
      cir = draw_rate();
      pir = draw_rate();
      if (pir < cir) begin
        int unsigned low;
        low = pir;
        pir = cir;
        cir = low;
      end
      return sfu_make_mtr_set(
          index, cir, pir, draw_burst(), draw_burst(), !rng.percent(15), rng.percent(40), fill
      );
    endfunction

    // A descriptor that fails one argument check
    function sfu_desc_t bad_arg(sfu_bad_arg_e kind);
      sfu_desc_t d;
      case (kind)
        BAD_CTR_INDEX: begin
          d = sfu_make_desc(rng.percent(50) ? SFU_OP_CTR_READ : SFU_OP_CTR_WRITE,
                            rng.range(SFU_COUNTERS, 65535));
        end
        BAD_MTR_INDEX: begin
          if (rng.percent(50)) d = sfu_make_desc(SFU_OP_MTR_READ, rng.range(SFU_METERS, 65535));
          else d = mtr_set(rng.range(SFU_METERS, 65535), rng.percent(50));
        end
        default: begin
          d = mtr_set(draw_index(1'b1), rng.percent(50));
          case (kind)
            BAD_CIR: begin
              d.cir = rng.range(SFU_RATE_LIMIT, 32'hFFFF_FFFF);
              d.pir = d.cir;
            end
            BAD_PIR: d.pir = rng.range(SFU_RATE_LIMIT, 32'hFFFF_FFFF);
            BAD_CBS: d.cbs = rng.range(SFU_BURST_MAX + 1, 32'hFFFF_FFFF);
            BAD_PBS: d.pbs = rng.range(SFU_BURST_MAX + 1, 32'hFFFF_FFFF);
            default: begin
              d.cir = rng.range(1, SFU_RATE_LIMIT - 1);
              d.pir = rng.below(d.cir);
            end
          endcase
        end
      endcase
      return d;
    endfunction

    function sfu_desc_t next();
      sfu_desc_t d;
      bit [63:0] value;
      case (sfu_op_kind_e'(rng.pick(
          kind_weight
      )))
        OPK_CTR_READ: d = sfu_make_desc(SFU_OP_CTR_READ, draw_index(1'b0));
        OPK_CTR_READ_CLEAR: begin
          d = sfu_make_desc(SFU_OP_CTR_READ, draw_index(1'b0));
          d.clear = 1'b1;
        end
        OPK_CTR_WRITE: begin
          d = sfu_make_desc(SFU_OP_CTR_WRITE, draw_index(1'b0));
          value = rng.next();
          d.packets = rng.percent(50) ? value : 64'(value[15:0]);
          d.bytes = rng.percent(20) ? 64'hFFFF_FFFF_FFFF_F000 + 64'(rng.below(4096)) : rng.next();
        end
        OPK_MTR_SET: d = mtr_set(draw_index(1'b1), 1'b0);
        OPK_MTR_SET_FILL: d = mtr_set(draw_index(1'b1), 1'b1);
        OPK_MTR_READ: d = sfu_make_desc(SFU_OP_MTR_READ, draw_index(1'b1));
        OPK_BADCMD: begin
          d = sfu_make_desc(rng.percent(20) ? 4'd0 : 4'(rng.range(5, 15)), draw_index(1'b0));
        end
        default: d = bad_arg(sfu_bad_arg_e'(rng.below(BAD_KINDS)));
      endcase
      // Fields the operation does not use hold noise now and then, which must be ignored
      if (!rng.percent(noise_percent)) return d;
      if (d.opcode != SFU_OP_CTR_READ) d.clear = 1'(rng.below(2));
      if (d.opcode != SFU_OP_MTR_SET) begin
        d.fill = 1'(rng.below(2));
        d.enable = 1'(rng.below(2));
        d.aware = 1'(rng.below(2));
        d.cir = 32'(rng.next());
        d.pir = 32'(rng.next());
        d.cbs = 32'(rng.next());
        d.pbs = 32'(rng.next());
      end
      if (d.opcode != SFU_OP_CTR_WRITE) begin
        d.packets = rng.next();
        d.bytes   = rng.next();
      end
      return d;
    endfunction
  endclass

  // A packet in flight between its accept edge and its result
  typedef struct {
    longint unsigned cycle;
    longint slot;
    sfu_pkt_t pkt;
    bit measured;
  } sfu_flight_t;

  // Watches the ports at every edge: accept edges to the scoreboard, results
  // at the fixed latency, quiet outputs in reset, REFRESH slots and slot requests
  class dem_sfu_monitor;
    virtual dem_sfu_pkt_if vif;
    virtual dem_sfu_axil_if axil;
    sfu_clock clock;
    dem_sfu_scoreboard sb;
    dem_sfu_coverage cov;
    dem_sfu_sw sw;
    dem_sfu_poller poller;

    longint unsigned accepted;
    longint unsigned results;
    longint unsigned dropped;
    longint unsigned idle_slots;
    int latency_min;
    int latency_max;
    longint unsigned colors[4];

    // REFRESH schedule as the specification places it
    bit refresh_due;
    longint unsigned refreshes;
    longint unsigned refresh_drops;
    longint unsigned refresh_slots;

    // Slot requests, and requests that the rules allowed with no op waiting
    longint unsigned requests;
    longint unsigned requests_unexplained;
    longint last_request_slot;
    bit check_requests;

    // Accepts over sliding windows of 16 accept edges while measuring. The
    // measure starts at the first packet and ends at measure_limit packets.
    bit measuring;
    longint unsigned measure_limit;
    longint unsigned measure_cycles;
    longint unsigned measure_accepts;
    longint unsigned measure_first;
    int window_min;
    int window_max;
    local bit window_bits[16];
    local int window_sum;
    local int window_fill;
    local int window_index;

    // Idle slots that no REFRESH took, by stamp, for the checks of op slots
    local bit free_idle[longint];
    local longint free_idle_order[$];

    // Per accept edge: input valid, slot request seen, REFRESH due after it
    local bit hist_valid[$];
    local bit hist_req[$];
    local bit hist_due[$];
    local bit hist_accept[$];

    sfu_flight_t flight[$];

    // Requests not yet explained by a REFRESH or a waiting operation
    typedef struct {
      longint request;
      longint unsigned doorbells;
    } sfu_suspect_t;
    localparam longint SUSPECT_WAIT = 256;
    local sfu_suspect_t suspects[$];
    local bit flushed;

    // Metered colors and init-time packets counted by the edge at which their
    // result is sampled, as the CNT registers count them, by stamp
    localparam int COUNT_HISTORY = 1024;
    sfu_counts_t counted;
    local sfu_counts_t count_history[COUNT_HISTORY];

    // Bytes of metered results by color while measuring
    longint unsigned metered_bytes[4];

    function new(virtual dem_sfu_pkt_if vif, virtual dem_sfu_axil_if axil, sfu_clock clock,
                 dem_sfu_scoreboard sb);
      this.vif = vif;
      this.axil = axil;
      this.clock = clock;
      this.sb = sb;
      check_requests = 1'b1;
      clear();
    endfunction

    function void clear();
      accepted = 0;
      results = 0;
      dropped = 0;
      idle_slots = 0;
      latency_min = 1 << 30;
      latency_max = -1;
      foreach (colors[i]) colors[i] = 0;
      requests = 0;
      requests_unexplained = 0;
      measuring = 1'b0;
      flush();
    endfunction

    // State that a reset ends
    function void flush();
      flight.delete();
      suspects.delete();
      counted = '{default: 0};
      foreach (count_history[i]) count_history[i] = '{default: 0};
      refresh_due = 1'b0;
      refreshes = 0;
      refresh_drops = 0;
      refresh_slots = 0;
      last_request_slot = -1;
      free_idle.delete();
      free_idle_order.delete();
      hist_valid = {};
      hist_req = {};
      hist_due = {};
      hist_accept = {};
      repeat (16) begin
        hist_valid.push_back(1'b0);
        hist_req.push_back(1'b0);
        hist_due.push_back(1'b0);
        hist_accept.push_back(1'b0);
      end
    endfunction

    function void start_measure(longint unsigned limit = 0);
      measure_limit = limit;
      measure_cycles = 0;
      measure_accepts = 0;
      measure_first = 0;
      latency_min = 1 << 30;
      latency_max = -1;
      foreach (metered_bytes[i]) metered_bytes[i] = 0;
      window_min   = 1 << 30;
      window_max   = -1;
      window_sum   = 0;
      window_fill  = 0;
      window_index = 0;
      foreach (window_bits[i]) window_bits[i] = 1'b0;
      measuring = 1'b1;
    endfunction

    function void stop_measure();
      measuring = 1'b0;
    endfunction

    // Outputs that must be low while the internal reset is asserted
    local function void check_quiet(longint edge_number);
      string what;
      what = "";
      if (vif.out_valid !== 1'b0) what = {what, " sfu_out_valid"};
      if (vif.slot_req !== 1'b0) what = {what, " sfu_slot_req"};
      if (clock.sys.irq !== 1'b0) what = {what, " irq"};
      if (axil.awready !== 1'b0) what = {what, " awready"};
      if (axil.wready !== 1'b0) what = {what, " wready"};
      if (axil.arready !== 1'b0) what = {what, " arready"};
      if (axil.bvalid !== 1'b0) what = {what, " bvalid"};
      if (axil.rvalid !== 1'b0) what = {what, " rvalid"};
      sfu_log::check(what == "", $sformatf(
                     "in reset (edge %0d after rst_n):%s not low", edge_number, what));
    endfunction

    task run();
      longint edge_number;
      forever begin
        @(posedge vif.clk);
        edge_number = clock.edge_number();
        if (edge_number <= 2) begin
          if (edge_number == 0 && !flushed) begin
            flush();
            flushed = 1'b1;
          end
          if (edge_number == 1) sb.reset_released();
          // From a random start state the synchronised reset may already be
          // low at time 0, with no falling edge, so the logic behind it only
          // resets at the first clock edge
          if (clock.sys.cycle > 0) check_quiet(edge_number);
          if (vif.in_valid === 1'b1) dropped++;
          continue;
        end
        flushed = 1'b0;
        sfu_log::check(!$isunknown({vif.out_valid, vif.slot_req, clock.sys.irq}), $sformatf(
                       "unknown sfu_out_valid %b, sfu_slot_req %b or irq %b at stamp %0d",
                       vif.out_valid,
                       vif.slot_req,
                       clock.sys.irq,
                       edge_number - 3
                       ));
        result();
        accept(edge_number - 3);
      end
    endtask

    // Result sampled at this edge, due exactly SFU_RESULT_EDGES after its accept edge
    local function void result();
      sfu_result_t r;
      int latency;
      if (flight.size() > 0 && clock.sys.cycle > flight[0].cycle + 64'(SFU_RESULT_EDGES)) begin
        sfu_log::error(
            $sformatf(
            "no result for the packet with tag %h of slot %0d", flight[0].pkt.tag, flight[0].slot));
        void'(flight.pop_front());
      end
      if (vif.out_valid === 1'b1) begin
        if ($isunknown({vif.out_color, vif.out_tag, vif.out_counted, vif.out_metered})) begin
          sfu_log::error($sformatf(
                         "unknown result color %b tag %h counted %b metered %b",
                         vif.out_color,
                         vif.out_tag,
                         vif.out_counted,
                         vif.out_metered
                         ));
        end
        r.color = vif.out_color;
        r.tag = vif.out_tag;
        r.counted = vif.out_counted;
        r.metered = vif.out_metered;
        results++;
        colors[r.color]++;
        if (flight.size() == 0) begin
          sfu_log::error($sformatf("sfu_out_valid high with tag %h and no packet in flight", r.tag
                         ));
        end else begin
          latency = int'(clock.sys.cycle - flight[0].cycle) - 1;
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          sfu_log::check(latency == SFU_LATENCY && r.tag == flight[0].pkt.tag, $sformatf(
                         "result tag %h after %0d cycles, packet tag %h of slot %0d",
                         r.tag,
                         latency,
                         flight[0].pkt.tag,
                         flight[0].slot
                         ));
          if (cov != null) cov.result(flight[0].pkt, r, flight[0].slot);
          if (flight[0].slot < longint'(SFU_INIT_LENGTH)) counted.init++;
          else if (r.metered && r.color == SFU_GREEN) counted.green++;
          else if (r.metered && r.color == SFU_YELLOW) counted.yellow++;
          else if (r.metered) counted.red++;
          if (flight[0].measured && r.metered) begin
            metered_bytes[r.color] += longint'(flight[0].pkt.length);
          end
          void'(flight.pop_front());
        end
        sb.output_seen(r);
      end else if (flight.size() > 0 && clock.sys.cycle == flight[0].cycle + 64'(SFU_RESULT_EDGES)) begin
        sfu_log::error($sformatf(
                       "sfu_out_valid low where the result of tag %h of slot %0d is due",
                       flight[0].pkt.tag,
                       flight[0].slot
                       ));
        void'(flight.pop_front());
      end
    endfunction

    local function void accept(longint slot);
      sfu_pkt_t p;
      bit valid;
      bit request;
      bit refresh_slot;
      bit fell_due;
      bit window_packets;
      bit pending;
      longint unsigned sw_waiting;

      valid = vif.in_valid === 1'b1;
      request = vif.slot_req === 1'b1;
      p = '{default: '0};
      p.stamp = 32'(slot);
      if (valid) begin
        p.ctr_en = vif.in_ctr_en;
        p.ctr_index = sfu_ctr_index_t'(vif.in_ctr_index);
        p.mtr_en = vif.in_mtr_en;
        p.mtr_index = sfu_mtr_index_t'(vif.in_mtr_index);
        p.length = sfu_length_t'(vif.in_length);
        p.color = vif.in_color;
        p.tag = vif.in_tag;
        accepted++;
        flight.push_back('{cycle: clock.sys.cycle, slot: slot, pkt: p, measured: measuring});
        if (cov != null) cov.packet(p, slot);
      end else begin
        idle_slots++;
      end
      sb.input_cycle(32'(slot), valid, p);

      // REFRESH: due at stamps that are multiples of P once initialisation
      // is over, run in the first idle slot at or after that edge. One that
      // falls due while another waits is dropped, even where this edge's
      // idle slot serves the waiting one.
      fell_due = slot >= longint'(SFU_INIT_LENGTH) && (slot % longint'(SFU_REFRESH_PERIOD)) == 0;
      refresh_slot = 1'b0;
      if (fell_due && refresh_due) begin
        refresh_drops++;
        fell_due = 1'b0;
      end
      if (fell_due) refresh_due = 1'b1;
      if (!valid && refresh_due) begin
        refresh_slot = 1'b1;
        refresh_due  = 1'b0;
        refreshes++;
        if (cov != null) cov.refresh(slot, int'(refreshes - 1) % SFU_METERS);
      end
      if (!valid && !refresh_slot && slot >= longint'(SFU_INIT_LENGTH)) begin
        free_idle[slot] = 1'b1;
        free_idle_order.push_back(slot);
        if (free_idle_order.size() > 4096) begin
          free_idle.delete(free_idle_order[0]);
          void'(free_idle_order.pop_front());
        end
      end

      // Slot request: the 15 input cycles before the request's cycle held
      // packets with no request (exact), and a REFRESH was due or a valid
      // operation was rung and not yet answered (allowed). A due REFRESH
      // after 15 such cycles must raise it. A REFRESH that falls due at the
      // edge ending the cycle before the request counts as due in that cycle.
      window_packets = 1'b1;
      for (int i = 0; i < 15; i++) begin
        if (!hist_accept[i] || !hist_valid[i] || hist_req[i]) window_packets = 1'b0;
      end
      sw_waiting = (sw != null && poller != null) ? sw.valid_doorbells - poller.valid_count : 0;
      pending = hist_due[0] || sw_waiting > 0;
      if (request) begin
        requests++;
        if (cov != null) cov.request(hist_due[0], sw_waiting > 0);
        if (check_requests) begin
          sfu_log::check(window_packets, $sformatf(
                         "sfu_slot_req at stamp %0d without 15 packet cycles free of requests before it",
                         slot - 1
                         ));
          sfu_log::check(slot - 1 >= longint'(SFU_INIT_LENGTH), $sformatf(
                         "sfu_slot_req at stamp %0d during initialisation", slot - 1));
          if (!pending && sw != null) begin
            suspects.push_back('{request: slot - 1, doorbells: sw.valid_doorbells});
          end
        end
        if (!hist_due[0]) requests_unexplained++;
        last_request_slot = slot - 1;
      end else if (check_requests && hist_due[0] && window_packets) begin
        sfu_log::error($sformatf("no sfu_slot_req at stamp %0d with a REFRESH due", slot - 1));
      end

      resolve_suspects(slot);

      void'(hist_valid.pop_back());
      void'(hist_req.pop_back());
      void'(hist_due.pop_back());
      void'(hist_accept.pop_back());
      hist_valid.push_front(valid);
      hist_req.push_front(request);
      hist_due.push_front(refresh_due);
      hist_accept.push_front(1'b1);

      if (measuring && (measure_accepts > 0 || valid)) begin
        if (measure_accepts == 0) measure_first = clock.sys.cycle;
        measure_cycles++;
        if (valid) measure_accepts++;
        window_sum += int'(valid) - int'(window_bits[window_index]);
        window_bits[window_index] = valid;
        window_index = (window_index + 1) % 16;
        if (window_fill < 16) window_fill++;
        if (window_fill == 16 && window_sum < window_min) window_min = window_sum;
        if (window_fill == 16 && window_sum > window_max) window_max = window_sum;
        if (measure_limit > 0 && measure_accepts >= measure_limit) measuring = 1'b0;
      end

      // Counts of the CNT registers after this edge
      count_history[int'(slot%longint'(COUNT_HISTORY))] = counted;
    endfunction

    // A request with nothing known to wait is explained by a valid doorbell
    // reported after it whose perform edge was at least 2 edges before the
    // request's cycle, because the B response reaches the testbench late.
    // One still unexplained after SUSPECT_WAIT edges is an error.
    local function void resolve_suspects(longint slot);
      bit explained;
      while (suspects.size() > 0) begin
        explained = 1'b0;
        for (longint unsigned n = suspects[0].doorbells + 1; n <= sw.valid_doorbells; n++) begin
          if (sw.recent_edges.exists(n) && sw.recent_edges[n] <= suspects[0].request - 2) begin
            explained = 1'b1;
          end
        end
        if (explained) begin
          void'(suspects.pop_front());
        end else if (slot > suspects[0].request + SUSPECT_WAIT) begin
          sfu_log::error($sformatf(
                         "sfu_slot_req at stamp %0d with nothing injectable", suspects[0].request));
          void'(suspects.pop_front());
        end else begin
          break;
        end
      end
    endfunction

    // An OK completion's slot was an idle slot that no REFRESH took. With the
    // queue ahead empty, the slot is the first such one at or after the
    // doorbell's edge plus 2; the tests that know this call first_free_slot.
    function void op_slot(sfu_cpl_t cpl, longint doorbell_slot);
      longint slot;
      slot = longint'(cpl.stamp);
      if (free_idle_order.size() > 0 && slot >= free_idle_order[0]) begin
        sfu_log::check(free_idle.exists(slot), $sformatf(
                       "%s tag %h ran in slot %0d, which held a packet or a REFRESH",
                       sfu_op_name(
                           cpl.opcode
                       ),
                       cpl.tag,
                       slot
                       ));
        if (free_idle.exists(slot)) free_idle[slot] = 1'b0;
      end
      if (cov != null) cov.op(cpl, slot);
    endfunction

    // CNT register counts as a read performed in the cycle after the edge
    // with this stamp returns them, for stamps less than COUNT_HISTORY old
    function sfu_counts_t counts_at(longint slot);
      return count_history[int'(slot%longint'(COUNT_HISTORY))];
    endfunction

    // First idle slot at or after first that no REFRESH took, or -1
    function longint first_free_slot(longint first);
      foreach (free_idle_order[i]) begin
        if (free_idle_order[i] >= first) return free_idle_order[i];
      end
      return -1;
    endfunction
  endclass

  // Counts of the metered colors and of init-time packets as the CNT registers hold them
  function automatic bit [11:0] sfu_count_reg(int which);
    case (which)
      0: return SFU_REG_CNT_GREEN_LO;
      1: return SFU_REG_CNT_YELLOW_LO;
      2: return SFU_REG_CNT_RED_LO;
      default: return SFU_REG_CNT_INIT_LO;
    endcase
  endfunction

  class dem_sfu_env;
    virtual dem_sfu_sys_if sys;
    sfu_rng rng;
    sfu_clock clock;
    dem_sfu_scoreboard sb;
    dem_sfu_axil_master axi;
    dem_sfu_sw sw;
    dem_sfu_poller poller;
    dem_sfu_pkt_gen gen;
    dem_sfu_pkt_driver driver;
    dem_sfu_monitor mon;
    dem_sfu_coverage cov;

    function new(virtual dem_sfu_sys_if sys, virtual dem_sfu_axil_if axil,
                 virtual dem_sfu_pkt_if pkt, bit [63:0] seed);
      this.sys = sys;
      rng = new(seed);
      clock = new(sys);
      sb = new();
      axi = new(axil, clock, rng.split(1));
      sw = new(axi, sb, rng.split(2), clock);
      poller = new(sw, sb, rng.split(3), clock);
      gen = new(rng.split(4));
      driver = new(pkt, clock, rng.split(5), gen);
      mon = new(pkt, axil, clock, sb);
      cov = new(sb);
      sw.cov = cov;
      poller.cov = cov;
      mon.cov = cov;
      mon.sw = sw;
      mon.poller = poller;
      poller.mon = mon;
      axi.idle();
    endfunction

    // Starts the poller, the driver and the monitor
    task start();
      fork
        poller.run();
        driver.run();
        mon.run();
      join_none
    endtask

    // Asserts rst_n at a random point between two edges; what was in flight is forgotten
    // verilator lint_off ZERODLY
    task reset_assert();
      @(posedge sys.clk);
      #(rng.range(1, SFU_CLOCK_PERIOD - 1));
      sys.rst_n = 1'b0;
      clock.epoch++;
      sw.reset();
      poller.clear();
      driver.flush();
      gen.forget();
      cov.reset();
    endtask

    // Releases rst_n at a random point between two edges
    task reset_release();
      @(posedge sys.clk);
      #(rng.range(1, SFU_CLOCK_PERIOD - 1));
      sys.rst_n = 1'b1;
    endtask
    // verilator lint_on ZERODLY

    // Reset held for the given number of edges, then released
    task reset(int unsigned cycles);
      reset_assert();
      repeat (cycles) @(posedge sys.clk);
      reset_release();
    endtask

    // Waits for the given number of clock edges
    task wait_cycles(int unsigned cycles);
      repeat (cycles) @(posedge sys.clk);
    endtask

    // Stamp of the last edge, negative before the first accept edge
    function longint stamp();
      return clock.slot();
    endfunction

    // Waits until the edge with the given stamp has passed
    task wait_stamp(longint slot);
      while (clock.slot() < slot) @(posedge sys.clk);
    endtask

    // Waits for the end of initialisation by polling STATUS
    task wait_init();
      bit [31:0] status;
      do begin
        sw.read_ok(SFU_REG_STATUS, status);
        if (!status[0]) wait_cycles(64);
      end while (!status[0] && sys.rst_n === 1'b1);
    endtask

    // Queues one packet with the given fields, sent in the next free input cycle
    function void send(sfu_pkt_t p);
      driver.add_packet(p);
    endfunction

    // Queues idle input cycles behind the queued packets
    function void idle(int unsigned cycles);
      driver.add_idle(cycles);
    endfunction

    // Waits until every queued packet and idle cycle has been driven
    task wait_sent();
      driver.wait_script();
      @(posedge sys.clk);
    endtask

    // Generator traffic on or off
    function void traffic(bit on);
      driver.enabled = on;
    endfunction

    // Pipeline-head emulator on or off, with its round trip in cycles
    function void head(bit on, int unsigned round_trip = 14);
      driver.head_on = on;
      driver.round_trip = round_trip;
    endfunction

    // Requests honored or ignored while the head emulator is on
    function void head_honor(bit honor);
      driver.honor = honor;
    endfunction

    // Chance in percent of an idle input cycle made upstream
    function void upstream_idle(int unsigned percent);
      driver.upstream_idle_percent = percent;
    endfunction

    // Stops reading completions, once the read in progress has ended
    task completions_stop();
      poller.pause();
    endtask

    // Reads completions again
    function void completions_start();
      poller.enabled = 1'b1;
    endfunction

    // Stages the descriptor and rings the doorbell, without waiting
    task automatic ring(input sfu_desc_t d, output bit [1:0] resp);
      sw.ring(d, resp);
    endtask

    // Gives the descriptor a fresh tag, rings it and waits for its completion
    task automatic run_op(inout sfu_desc_t d, output sfu_cpl_t cpl);
      bit [1:0] resp;
      bit ok;
      d.tag = sw.new_tag();
      poller.want(d.tag);
      sw.ring(d, resp);
      cpl = '{default: '0};
      if (resp != AXI_OKAY) begin
        if (sys.rst_n === 1'b1)
          sfu_log::error($sformatf("doorbell answered %0d: %s", resp, sfu_desc_text(d)));
        return;
      end
      poller.wait_tag(d.tag, cpl, ok);
      if (!ok)
        sfu_log::error($sformatf("reset while waiting for the completion of %s", sfu_desc_text(d)));
    endtask

    // Waits for the completion of a tag rung with ring; ok is clear after a reset
    task automatic wait_completion(input bit [15:0] tag, output sfu_cpl_t cpl, output bit ok);
      poller.wait_tag(tag, cpl, ok);
    endtask

    // Register read, with its response
    task automatic read_reg(input bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
      sw.read(addr, data, resp);
    endtask

    // Register write with byte strobes, with its response
    task automatic write_reg(input bit [11:0] addr, input bit [31:0] data, output bit [1:0] resp,
                             input bit [3:0] strb = 4'hF);
      sw.write(addr, data, resp, strb);
    endtask

    // 64-bit count read LO then HI
    task automatic read_count(input bit [11:0] lo_addr, output bit [63:0] value);
      bit [31:0] lo;
      bit [31:0] hi;
      sw.read_ok(lo_addr, lo);
      sw.read_ok(lo_addr + 12'h4, hi);
      value = {hi, lo};
    endtask

    // Waits until every doorbell answered OKAY has had its completion read
    task drain(int unsigned limit = 200_000);
      longint unsigned start;
      start = sys.cycle;
      while (poller.count < sw.doorbells && sys.cycle - start < 64'(limit)) @(posedge sys.clk);
      sfu_log::check(poller.count >= sw.doorbells, $sformatf(
                     "%0d completions read of %0d doorbells after %0d cycles",
                     poller.count,
                     sw.doorbells,
                     limit
                     ));
    endtask

    // Traffic stopped, every completion read, the pipeline empty, then the
    // global counts checked against the model and the scoreboard's final check
    task finish();
      sfu_counts_t expected;
      bit [63:0] value;
      bit [31:0] drops;
      driver.enabled = 1'b0;
      driver.wait_script();
      wait_cycles(SFU_RESULT_EDGES + 2);
      if (sys.rst_n !== 1'b1) return;
      if (!poller.enabled) completions_start();
      drain();
      wait_cycles(4);
      sfu_log::check(mon.flight.size() == 0, $sformatf(
                     "%0d packets still in flight", mon.flight.size()));
      expected = sb.predicted_counts();
      read_count(SFU_REG_CNT_GREEN_LO, value);
      sfu_log::check(value == 64'(expected.green), $sformatf(
                     "CNT_GREEN %0d, model %0d", value, expected.green));
      read_count(SFU_REG_CNT_YELLOW_LO, value);
      sfu_log::check(value == 64'(expected.yellow), $sformatf(
                     "CNT_YELLOW %0d, model %0d", value, expected.yellow));
      read_count(SFU_REG_CNT_RED_LO, value);
      sfu_log::check(value == 64'(expected.red), $sformatf(
                     "CNT_RED %0d, model %0d", value, expected.red));
      read_count(SFU_REG_CNT_INIT_LO, value);
      sfu_log::check(value == 64'(expected.init), $sformatf(
                     "CNT_INIT %0d, model %0d", value, expected.init));
      sw.read_ok(SFU_REG_CNT_REFRESH_DROP, drops);
      sfu_log::check(
          longint'(drops) == longint'(mon.refresh_drops), $sformatf(
          "CNT_REFRESH_DROP %0d, %0d REFRESHes fell due while one waited", drops, mon.refresh_drops
          ));
      sb.check_final();
    endtask
  endclass

  // Tests

  class dem_sfu_test;
    string name;
    dem_sfu_env env;
    bit [63:0] seed;
    longint unsigned max_cycles;
    longint unsigned start_cycle;

    // The power-up reset is released and initialisation waited for before run
    bit wait_for_init;

    function new(string name);
      this.name = name;
      max_cycles = 2_000_000;
      wait_for_init = 1'b1;
      op_gap = 8;
      ops_stop = 1'b0;
      ops_busy = 1'b0;
    endfunction

    // Plusarg +KEY=n, or the fallback
    function int unsigned arg(string key, int unsigned fallback);
      int unsigned value;
      if ($value$plusargs({key, "=%d"}, value)) return value;
      return fallback;
    endfunction

    // Power-up reset released, then initialisation waited for
    virtual task setup();
      env.start();
      env.wait_cycles(env.rng.range(4, 12));
      env.reset_release();
      if (wait_for_init) env.wait_init();
    endtask

    virtual task run();
    endtask

    task run_test();
      longint unsigned checks;
      start_cycle = env.sys.cycle;
      $display("TEST %s seed %0d: %0d counters, %0d meters, %0d-bit timestamp, latency %0d", name,
               seed, SFU_COUNTERS, SFU_METERS, SFU_TS_BITS, SFU_LATENCY);
      setup();
      run();
      env.finish();
      checks = sfu_log::checks + env.sb.packets_checked + env.sb.operations_checked;
      $display("TEST %s: %0d cycles, %0d packets and %0d operations checked, %0d other checks",
               name, env.sys.cycle - start_cycle, env.sb.packets_checked,
               env.sb.operations_checked, sfu_log::checks);
      if (sfu_log::errors == 0 && env.sb.errors == 0 && checks > 0 &&
          env.sb.packets_checked + env.sb.operations_checked > 0) begin
        $display("TEST %s PASSED", name);
      end else begin
        $error("TEST %s FAILED: %0d environment errors, %0d scoreboard errors, %0d checks", name,
               sfu_log::errors, env.sb.errors, checks);
      end
    endtask

    // Rings operations from gen, up to count or until stop_ops, with up to
    // op_gap cycles between doorbells. Refused doorbells are retried.
    bit ops_stop;
    bit ops_busy;
    int unsigned op_gap;
    longint unsigned ops_sent;

    task automatic op_traffic(dem_sfu_op_gen gen, longint unsigned count);
      sfu_desc_t d;
      bit [1:0] resp;
      ops_busy = 1'b1;
      ops_sent = 0;
      while (!ops_stop && ops_sent < count) begin
        d = gen.next();
        d.tag = env.sw.new_tag();
        env.ring(d, resp);
        if (resp == AXI_OKAY) ops_sent++;
        env.wait_cycles(env.rng.below(op_gap + 1));
      end
      ops_busy = 1'b0;
    endtask

    // Ends op_traffic after the doorbell in progress
    task stop_ops();
      ops_stop = 1'b1;
      while (ops_busy) @(posedge env.sys.clk);
      ops_stop = 1'b0;
    endtask

    // Runs an operation and checks its status
    task automatic expect_status(inout sfu_desc_t d, input bit [3:0] status, output sfu_cpl_t cpl);
      env.run_op(d, cpl);
      sfu_log::check(cpl.status == status, $sformatf(
                     "%s: %s answered %s, expected %s",
                     name,
                     sfu_desc_text(
                         d
                     ),
                     sfu_status_name(
                         cpl.status
                     ),
                     sfu_status_name(
                         status
                     )
                     ));
    endtask
  endclass

  `include "dem_sfu_tests.svh"
  `include "dem_sfu_tests_directed.svh"

  // Test registry. Tests of the directed file are made by its
  // make_directed_test, which returns null for a name it does not know.
  function automatic dem_sfu_test make_test(string name);
    dem_sfu_test test;
    test = make_main_test(name);
    if (test == null) test = make_directed_test(name);
    return test;
  endfunction

endpackage
