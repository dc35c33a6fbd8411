// Environment and tests of the top-level testbench
package dem_env_pkg;

  import dem_tb_pkg::*;

  // Clock period in simulation time units
  localparam int DEM_CLOCK_HALF = 5;
  localparam int DEM_CLOCK_PERIOD = 2 * DEM_CLOCK_HALF;

  // Register map
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_BUILD = 12'h004;
  localparam bit [11:0] REG_GEOMETRY = 12'h008;
  localparam bit [11:0] REG_STATUS = 12'h010;
  localparam bit [11:0] REG_LEVELS = 12'h014;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h018;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h01C;
  localparam bit [11:0] REG_CNT_LOOKUP = 12'h020;
  localparam bit [11:0] REG_CNT_HIT = 12'h024;
  localparam bit [11:0] REG_CNT_MISS = 12'h028;
  localparam bit [11:0] REG_CNT_REFUSED = 12'h02C;
  localparam bit [11:0] REG_SEQ = 12'h030;
  localparam bit [11:0] REG_DESC_OP = 12'h100;
  localparam bit [11:0] REG_DESC_ARG = 12'h104;
  localparam bit [11:0] REG_DESC_POLY = 12'h108;
  localparam bit [11:0] REG_DESC_INIT = 12'h10C;
  localparam bit [11:0] REG_DESC_XOROUT = 12'h110;
  localparam bit [11:0] REG_DESC_ACTION = 12'h120;
  localparam bit [11:0] REG_DESC_KEY = 12'h140;
  localparam bit [11:0] REG_DOORBELL = 12'h180;
  localparam bit [11:0] REG_CPL_INFO = 12'h200;
  localparam bit [11:0] REG_CPL_SEQ = 12'h204;
  localparam bit [11:0] REG_CPL_LOC = 12'h208;
  localparam bit [11:0] REG_CPL_MOVES = 12'h20C;
  localparam bit [11:0] REG_CPL_ACTION = 12'h210;
  localparam bit [11:0] REG_CPL_WALK_SEQ = 12'h218;
  localparam bit [11:0] REG_CPL_POP = 12'h21C;
  localparam bit [11:0] REG_LRN_PROFILE = 12'h300;
  localparam bit [11:0] REG_EVT_INFO = 12'h400;
  localparam bit [11:0] REG_EVT_SEQ = 12'h404;
  localparam bit [11:0] REG_EVT_LOC = 12'h408;
  localparam bit [11:0] REG_CNT_LRN_CAM_DROP = 12'h40C;
  localparam bit [11:0] REG_CNT_LRN_EVT_DROP = 12'h410;
  localparam bit [11:0] REG_EVT_POP = 12'h41C;
  localparam bit [11:0] REG_EVT_KEY = 12'h440;

  // Register fields
  localparam bit [31:0] STATUS_TABLE_READY = 32'h0000_0001;
  localparam bit [31:0] STATUS_RESET_VALUE = 32'h0000_0040;
  localparam bit [31:0] IRQ_CPL = 32'h0000_0001;
  localparam bit [31:0] IRQ_EVT = 32'h0000_0002;
  localparam bit [31:0] IRQ_ERROR = 32'h0000_0004;
  localparam bit [31:0] CPL_INFO_VALID = 32'h8000_0000;
  localparam bit [31:0] CPL_INFO_UNUSED = 32'h70F0_0000;
  localparam bit [31:0] CPL_SEQ_UNUSED = 32'hFFFF_0000;
  localparam bit [31:0] CPL_LOC_UNUSED = 32'h60C8_F000;
  localparam bit [31:0] EVT_INFO_VALID = 32'h8000_0000;
  localparam bit [31:0] EVT_INFO_UNUSED = 32'h7FFF_F0F0;
  localparam bit [31:0] DESC_OP_MASK = 32'hFFFF_000F;
  localparam bit [31:0] DESC_ARG_MASK = 32'h0001_3F77;

  localparam int BUILD_VALUE = DEM_KEY_BITS | (DEM_ACTION_BITS << 10) | (DEM_BUCKET_BITS << 18) |
      (DEM_WAYS << 22) | (DEM_LEARN << 25) | (DEM_STASH_ENTRIES << 26);
  // Upper bound on the lookup latency
  localparam int LATENCY_LIMIT = 20;

  // Queue depths of the interface specification, not of the RTL's include files
  localparam int SPEC_CMDQ_DEPTH = 8;
  localparam int SPEC_CPLQ_DEPTH = 8;
  localparam int SPEC_EVTQ_DEPTH = 16;

  localparam int GEOMETRY_VALUE = SPEC_LATENCY | (SPEC_CMDQ_DEPTH << 8) | (SPEC_CPLQ_DEPTH << 12) |
      ((DEM_LEARN != 0 ? SPEC_EVTQ_DEPTH : 0) << 20);

  // Commands the block holds with no completion read: both queues full
  localparam longint unsigned QUEUE_ENTRIES = 64'(SPEC_CMDQ_DEPTH) + 64'(SPEC_CPLQ_DEPTH);

  // AXI responses
  localparam bit [1:0] AXI_OKAY = 2'b00;
  localparam bit [1:0] AXI_SLVERR = 2'b10;

  typedef enum int {
    REG_UNMAPPED,
    REG_RO,
    REG_RW,
    REG_WO,
    REG_W1C
  } dem_reg_kind_e;

  function automatic bit in_block(bit [11:0] word, bit [11:0] first, int words);
    return int'(word) >= int'(first) && int'(word) < int'(first) + 4 * words;
  endfunction

  // Access kind of a word address
  function automatic dem_reg_kind_e reg_kind(bit [11:0] addr);
    bit [11:0] word;
    word = {addr[11:2], 2'b00};
    case (word)
      REG_ID, REG_BUILD, REG_GEOMETRY, REG_STATUS, REG_LEVELS, REG_CNT_LOOKUP, REG_CNT_HIT,
      REG_CNT_MISS, REG_CNT_REFUSED, REG_SEQ, REG_CPL_INFO, REG_CPL_SEQ, REG_CPL_LOC,
      REG_CPL_MOVES, REG_CPL_WALK_SEQ:
      return REG_RO;
      REG_IRQ_STATUS: return REG_W1C;
      REG_IRQ_ENABLE, REG_DESC_OP, REG_DESC_ARG, REG_DESC_POLY, REG_DESC_INIT, REG_DESC_XOROUT:
      return REG_RW;
      REG_DOORBELL, REG_CPL_POP: return REG_WO;
      default: ;
    endcase
    if (in_block(word, REG_DESC_ACTION, DEM_ACTION_WORDS)) return REG_RW;
    if (in_block(word, REG_DESC_KEY, DEM_KEY_WORDS)) return REG_RW;
    if (in_block(word, REG_CPL_ACTION, DEM_ACTION_WORDS)) return REG_RO;

    // Learn unit
    if (DEM_LEARN == 0) return REG_UNMAPPED;
    case (word)
      REG_EVT_INFO, REG_EVT_SEQ, REG_EVT_LOC, REG_CNT_LRN_CAM_DROP, REG_CNT_LRN_EVT_DROP:
      return REG_RO;
      REG_EVT_POP: return REG_WO;
      default: ;
    endcase
    if (in_block(word, REG_EVT_KEY, DEM_KEY_WORDS)) return REG_RO;
    if (in_block(word, REG_LRN_PROFILE, 4 * DEM_PROFILES)) begin
      if (word[3:2] == 2'd0 || int'(word[3:2]) <= DEM_ACTION_WORDS) return REG_RW;
    end
    return REG_UNMAPPED;
  endfunction

  // Bits of a read-write register that hold a value
  function automatic bit [31:0] reg_mask(bit [11:0] addr);
    bit [11:0] word;
    word = {addr[11:2], 2'b00};
    if (DEM_LEARN != 0 && in_block(word, REG_LRN_PROFILE, 4 * DEM_PROFILES) && word[3:2] == 0) begin
      return 32'h0000_0001;
    end
    case (word)
      REG_IRQ_ENABLE: return 32'h0000_0007;
      REG_DESC_OP: return DESC_OP_MASK;
      REG_DESC_ARG: return DESC_ARG_MASK;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic bit [31:0] strobe_mask(bit [3:0] strb);
    bit [31:0] mask;
    for (int i = 0; i < 4; i++) mask[8*i+:8] = {8{strb[i]}};
    return mask;
  endfunction

  function automatic string status_name(bit [DEM_STATUS_BITS-1:0] status);
    case (status)
      DEM_ST_OK: return "OK";
      DEM_ST_EXISTS: return "EXISTS";
      DEM_ST_STASHED: return "STASHED";
      DEM_ST_FULL: return "FULL";
      DEM_ST_NOTFOUND: return "NOTFOUND";
      DEM_ST_HIT: return "HIT";
      DEM_ST_MISS: return "MISS";
      DEM_ST_BUSY: return "BUSY";
      DEM_ST_STASHFULL: return "STASHFULL";
      DEM_ST_BADCMD: return "BADCMD";
      DEM_ST_BADARG: return "BADARG";
      default: return $sformatf("status%0d", status);
    endcase
  endfunction

  // Error count of the environment and tests; the scoreboard keeps its own
  class dem_log;
    static int unsigned errors = 0;

    static function void error(string message);
      errors++;
      $error("%s", message);
    endfunction

    static function void check(bit condition, string message);
      if (!condition) error(message);
    endfunction
  endclass

  // Seeded generator for bulk traffic (splitmix64), the same in every simulator
  class dem_rng;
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

    function dem_key_t key();
      dem_key_t value;
      value = '0;
      for (int i = 0; i < DEM_CHUNKS; i++) value = (value << 64) | dem_key_t'(next());
      return value;
    endfunction

    function dem_action_t action();
      dem_action_t value;
      value = '0;
      for (int i = 0; i < (DEM_ACTION_BITS + 63) / 64; i++) begin
        value = (value << 64) | dem_action_t'(next());
      end
      return value;
    endfunction

    function dem_rng split(bit [63:0] stream);
      dem_rng child;
      child = new(next() ^ (stream * 64'hD6E8_FEB8_6659_FD93));
      return child;
    endfunction
  endclass

  `include "dem_txn.svh"
  `include "dem_cov.svh"

  // AXI4-Lite master, one write and one read in flight
  class dem_axil_master;
    virtual dem_axil_if vif;
    virtual dem_sys_if sys;
    dem_rng rng;

    // Pacing: cycles before a valid rises, chance of bready and rready, longest stall
    int unsigned max_delay;
    int unsigned ready_percent;
    int unsigned max_stall;

    longint unsigned writes;
    longint unsigned reads;

    // Random pacing patterns replace the fixed pace while use_patterns is set
    bit use_patterns;
    dem_axi_pattern pattern;
    local int unsigned pattern_left;

    local std::semaphore write_lock;
    local std::semaphore read_lock;

    function new(virtual dem_axil_if vif, virtual dem_sys_if sys, dem_rng rng);
      this.vif = vif;
      this.sys = sys;
      this.rng = rng;
      max_delay = 2;
      ready_percent = 70;
      max_stall = 4;
      writes = 0;
      reads = 0;
      use_patterns = 1'b0;
      pattern = new();
      pattern_left = 0;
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

    // Response ready for the coming edge, never low for more than stall_limit edges
    local function bit draw_ready(ref int unsigned stalled, input int unsigned percent,
                                  input int unsigned stall_limit);
      bit ready;
      ready   = rng.percent(percent) || stalled >= stall_limit;
      stalled = ready ? 0 : stalled + 1;
      return ready;
    endfunction

    // A new pattern once the current one has served its transactions
    local function void next_pattern();
      if (pattern_left == 0) begin
        if (pattern.randomize() == 0) dem_log::error("AXI: cannot draw a pacing pattern");
        pattern_left = pattern.life;
      end
      pattern_left--;
    endfunction

    // AW and W in random order (AW first, W first or together). The cycle
    // returned is that of the edge where the later of the two was accepted.
    task automatic write(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb,
                         output bit [1:0] resp, output longint unsigned cycle, output bit aborted);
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
      if (use_patterns) begin
        next_pattern();
        order = (pattern.write_order == ORDER_ANY) ? rng.below(3) : int'(pattern.write_order);
        aw_delay = rng.below(pattern.aw_delay_max + 1);
        w_delay = rng.below(pattern.w_delay_max + 1);
      end else begin
        order = rng.below(3);
        aw_delay = rng.below(max_delay + 1);
        w_delay = rng.below(max_delay + 1);
      end
      aw_wait = int'(aw_delay);
      w_wait = int'(w_delay);
      if (order == ORDER_AW_FIRST) w_wait = -1;
      else if (order == ORDER_W_FIRST) aw_wait = -1;
      else w_wait = aw_wait;
      aw_on = 1'b0;
      w_on = 1'b0;
      aw_pending = 1'b1;
      w_pending = 1'b1;
      aborted = 1'b0;
      resp = AXI_OKAY;
      cycle = 0;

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
        if (!sys.rst_n) begin
          aborted = 1'b1;
          break;
        end
        if (vif.bvalid)
          dem_log::error($sformatf("AXI: bvalid before the write to %h was taken", addr));
        if (aw_on && vif.awready) begin
          aw_on = 1'b0;
          aw_pending = 1'b0;
          vif.awvalid <= 1'b0;
          cycle = sys.cycle;
          if (w_wait < 0) w_wait = int'(w_delay);
        end else if (!aw_on && aw_wait > 0) begin
          aw_wait--;
        end
        if (w_on && vif.wready) begin
          w_on = 1'b0;
          w_pending = 1'b0;
          vif.wvalid <= 1'b0;
          cycle = sys.cycle;
          if (aw_wait < 0) aw_wait = int'(aw_delay);
        end else if (!w_on && w_wait > 0) begin
          w_wait--;
        end
      end

      // Response
      stalled = 0;
      while (!aborted) begin
        vif.bready <= use_patterns ? draw_ready(stalled, pattern.b_ready_percent,
            pattern.b_stall_max) : draw_ready(stalled, ready_percent, max_stall);
        @(posedge vif.clk);
        if (!sys.rst_n) begin
          aborted = 1'b1;
        end else if (vif.bvalid && vif.bready) begin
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

    // A write and a read offered together at one edge, for same-cycle cases.
    // The cycles returned are those of the edges that accepted the later of AW
    // and W, and AR; each access is performed in the cycle after.
    task automatic write_read(input bit [11:0] waddr, input bit [31:0] wdata, input bit [3:0] wstrb,
                              input bit [11:0] raddr, output bit [1:0] bresp,
                              output bit [31:0] rdata, output bit [1:0] rresp,
                              output longint unsigned write_cycle,
                              output longint unsigned read_cycle);
      bit aw_on;
      bit w_on;
      bit ar_on;
      bit b_done;
      bit r_done;

      write_lock.get();
      read_lock.get();
      vif.awaddr  <= waddr;
      vif.awprot  <= '0;
      vif.awvalid <= 1'b1;
      vif.wdata   <= wdata;
      vif.wstrb   <= wstrb;
      vif.wvalid  <= 1'b1;
      vif.araddr  <= raddr;
      vif.arprot  <= '0;
      vif.arvalid <= 1'b1;
      vif.bready  <= 1'b1;
      vif.rready  <= 1'b1;
      aw_on = 1'b1;
      w_on = 1'b1;
      ar_on = 1'b1;
      b_done = 1'b0;
      r_done = 1'b0;
      bresp = AXI_OKAY;
      rresp = AXI_OKAY;
      rdata = '0;
      write_cycle = 0;
      read_cycle = 0;
      while (!(b_done && r_done) && sys.rst_n) begin
        @(posedge vif.clk);
        if (aw_on && vif.awready) begin
          aw_on = 1'b0;
          vif.awvalid <= 1'b0;
          write_cycle = sys.cycle;
        end
        if (w_on && vif.wready) begin
          w_on = 1'b0;
          vif.wvalid <= 1'b0;
          write_cycle = sys.cycle;
        end
        if (ar_on && vif.arready) begin
          ar_on = 1'b0;
          vif.arvalid <= 1'b0;
          read_cycle = sys.cycle;
        end
        if (!b_done && vif.bvalid) begin
          b_done = 1'b1;
          bresp = vif.bresp;
          vif.bready <= 1'b0;
        end
        if (!r_done && vif.rvalid) begin
          r_done = 1'b1;
          rdata = vif.rdata;
          rresp = vif.rresp;
          vif.rready <= 1'b0;
        end
      end
      vif.awvalid <= 1'b0;
      vif.wvalid  <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.bready  <= 1'b0;
      vif.rready  <= 1'b0;
      writes++;
      reads++;
      read_lock.put();
      write_lock.put();
    endtask

    task automatic read(input bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp,
                        output longint unsigned cycle, output bit aborted);
      int unsigned delay;
      int unsigned stalled;

      read_lock.get();
      aborted = 1'b0;
      data = '0;
      resp = AXI_OKAY;
      cycle = 0;
      if (use_patterns) begin
        next_pattern();
        delay = rng.below(pattern.ar_delay_max + 1);
      end else begin
        delay = rng.below(max_delay + 1);
      end
      repeat (delay) begin
        @(posedge vif.clk);
        if (!sys.rst_n) aborted = 1'b1;
      end

      // Address
      if (!aborted) begin
        vif.araddr  <= addr;
        vif.arprot  <= 3'(rng.below(8));
        vif.arvalid <= 1'b1;
        forever begin
          @(posedge vif.clk);
          if (!sys.rst_n) begin
            aborted = 1'b1;
            break;
          end
          if (vif.rvalid)
            dem_log::error($sformatf("AXI: rvalid before the read of %h was taken", addr));
          if (vif.arready) break;
        end
        vif.arvalid <= 1'b0;
      end

      // Data
      stalled = 0;
      while (!aborted) begin
        vif.rready <= use_patterns ? draw_ready(stalled, pattern.r_ready_percent,
            pattern.r_stall_max) : draw_ready(stalled, ready_percent, max_stall);
        @(posedge vif.clk);
        if (!sys.rst_n) begin
          aborted = 1'b1;
        end else if (vif.rvalid && vif.rready) begin
          data  = vif.rdata;
          resp  = vif.rresp;
          cycle = sys.cycle;
          break;
        end
      end
      vif.rready <= 1'b0;
      if (!aborted) reads++;
      read_lock.put();
    endtask
  endclass

  // Software layer: register access, descriptor staging and the doorbell
  class dem_sw;
    dem_axil_master axi;
    dem_scoreboard sb;
    dem_rng rng;
    virtual dem_sys_if sys;

    // Refused doorbells are retried after a short back-off
    bit retry_refused;
    int unsigned backoff_max;

    // Strobes of the doorbell write, random while negative
    int doorbell_strobe;

    longint unsigned doorbells;
    longint unsigned refused;
    longint unsigned aborted;
    bit [15:0] next_tag;
    int unsigned epoch;

    // Staged register values, as written since the last reset
    local bit [31:0] shadow[bit [11:0]];

    // Default actions as committed by a write of a profile's top action word
    local dem_action_t profile_action[DEM_PROFILES];

    // One descriptor is staged and rung at a time
    local std::semaphore desc_lock;

    function new(dem_axil_master axi, dem_scoreboard sb, dem_rng rng, virtual dem_sys_if sys);
      this.axi = axi;
      this.sb = sb;
      this.rng = rng;
      this.sys = sys;
      desc_lock = new(1);
      retry_refused = 1'b1;
      backoff_max = 8;
      doorbell_strobe = -1;
      next_tag = 16'h0001;
      epoch = 0;
      clear_counts();
      reset();
    endfunction

    function void clear_counts();
      doorbells = 0;
      refused   = 0;
      aborted   = 0;
    endfunction

    // The staging registers read 0 after reset
    function void reset();
      shadow.delete();
      shadow[REG_DESC_OP] = '0;
      shadow[REG_DESC_ARG] = '0;
      shadow[REG_DESC_POLY] = '0;
      shadow[REG_DESC_INIT] = '0;
      shadow[REG_DESC_XOROUT] = '0;
      for (int n = 0; n < DEM_ACTION_WORDS; n++) shadow[REG_DESC_ACTION+12'(4*n)] = '0;
      for (int n = 0; n < DEM_KEY_WORDS; n++) shadow[REG_DESC_KEY+12'(4*n)] = '0;
      if (DEM_LEARN != 0) begin
        for (int p = 0; p < DEM_PROFILES; p++) begin
          for (int n = 0; n <= DEM_ACTION_WORDS; n++) shadow[REG_LRN_PROFILE+12'(16*p+4*n)] = '0;
          profile_action[p] = '0;
        end
      end
      epoch++;
    endfunction

    task automatic write(input bit [11:0] addr, input bit [31:0] data, output bit [1:0] resp);
      write_strobed(addr, data, 4'hF, resp);
    endtask

    task automatic write_strobed(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb,
                                 output bit [1:0] resp);
      longint unsigned cycle;
      bit lost;
      bit [31:0] mask;
      bit [11:0] word;
      int profile;
      word = {addr[11:2], 2'b00};
      profile = learn_profile(word);
      if (profile >= 0 && word[3:2] == 2'd0 && data[0] && strb[0]) sb.profile_enabling(profile);
      axi.write(addr, data, strb, resp, cycle, lost);
      mask = strobe_mask(strb) & reg_mask(word);
      if (lost) aborted++;
      else if (shadow.exists(word) && resp == AXI_OKAY) begin
        shadow[word] = (shadow[word] & ~mask) | (data & mask);
        if (profile >= 0 && int'(word[3:2]) == DEM_ACTION_WORDS) commit_profile(profile);
        if (profile >= 0 && (word[3:2] == 2'd0 || int'(word[3:2]) == DEM_ACTION_WORDS)) begin
          tell_profile(profile);
        end
      end
    endtask

    // Profile of a learn register, or -1
    local function int learn_profile(bit [11:0] word);
      if (DEM_LEARN == 0 || !in_block(word, REG_LRN_PROFILE, 4 * DEM_PROFILES)) return -1;
      if (int'(word[3:2]) > DEM_ACTION_WORDS) return -1;
      return int'(word[11:4]) - int'(REG_LRN_PROFILE[11:4]);
    endfunction

    // A write of the top action word commits the staged lower words with it
    local function void commit_profile(int profile);
      dem_action_t action;
      action = '0;
      for (int n = DEM_ACTION_WORDS - 1; n >= 0; n--) begin
        action = (action << 32) | dem_action_t'(shadow[REG_LRN_PROFILE+12'(16*profile+4+4*n)]);
      end
      profile_action[profile] = action;
    endfunction

    local function void tell_profile(int profile);
      sb.profile_written(profile, shadow[REG_LRN_PROFILE+12'(16*profile)][0],
                         profile_action[profile]);
    endfunction

    // Learn profile p on or off with its default action
    task automatic set_profile(input int profile, input bit enable, input dem_action_t action);
      for (int n = 0; n < DEM_ACTION_WORDS; n++) begin
        write_ok(REG_LRN_PROFILE + 12'(16 * profile + 4 + 4 * n), 32'(action >> (32 * n)));
      end
      write_ok(REG_LRN_PROFILE + 12'(16 * profile), 32'(enable));
    endtask

    task automatic read(input bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
      longint unsigned cycle;
      bit lost;
      axi.read(addr, data, resp, cycle, lost);
      if (lost) aborted++;
    endtask

    // Read that must answer OKAY
    task automatic read_ok(input bit [11:0] addr, output bit [31:0] data);
      bit [1:0] resp;
      read(addr, data, resp);
      dem_log::check(resp == AXI_OKAY, $sformatf("read of %h answered %0d", addr, resp));
    endtask

    task automatic write_ok(input bit [11:0] addr, input bit [31:0] data);
      bit [1:0] resp;
      write(addr, data, resp);
      dem_log::check(resp == AXI_OKAY, $sformatf("write of %h answered %0d", addr, resp));
    endtask

    // Staging writes for a descriptor, skipping registers that already hold the value
    local function void staging(dem_cmd_t c, ref bit [11:0] addrs[$], ref bit [31:0] values[$]);
      bit [31:0] word;
      addrs  = {};
      values = {};
      add_write(REG_DESC_OP, {c.tag, 12'h000, c.opcode}, addrs, values);
      case (c.opcode)
        DEM_OP_SEARCH, DEM_OP_DELETE, DEM_OP_INSERT, DEM_OP_MODIFY: begin
          for (int n = 0; n < DEM_KEY_WORDS; n++) begin
            word = 32'(c.key >> (32 * n));
            add_write(REG_DESC_KEY + 12'(4 * n), word, addrs, values);
          end
          if (c.opcode == DEM_OP_INSERT || c.opcode == DEM_OP_MODIFY) begin
            for (int n = 0; n < DEM_ACTION_WORDS; n++) begin
              word = 32'(c.action >> (32 * n));
              add_write(REG_DESC_ACTION + 12'(4 * n), word, addrs, values);
            end
          end
        end
        DEM_OP_LOADPOLY, DEM_OP_REHASH: begin
          add_write(REG_DESC_ARG,
                    32'(c.way) | (32'(c.to) << 4) | (32'(c.degree) << 8) | (32'(c.reflect) << 16),
                    addrs, values);
          if (c.opcode == DEM_OP_LOADPOLY) begin
            add_write(REG_DESC_POLY, c.poly, addrs, values);
            add_write(REG_DESC_INIT, c.init, addrs, values);
            add_write(REG_DESC_XOROUT, c.xorout, addrs, values);
          end
        end
        default: ;
      endcase
    endfunction

    local function void add_write(bit [11:0] addr, bit [31:0] value, ref bit [11:0] addrs[$],
                                  ref bit [31:0] values[$]);
      if (shadow[addr] != value) begin
        addrs.push_back(addr);
        values.push_back(value);
      end
    endfunction

    // Descriptor as the staging registers hold it
    function dem_cmd_t staged();
      dem_cmd_t c;
      bit [31:0] arg;
      c = '{default: '0};
      c.opcode = shadow[REG_DESC_OP][3:0];
      c.tag = shadow[REG_DESC_OP][31:16];
      arg = shadow[REG_DESC_ARG];
      c.way = arg[2:0];
      c.to = arg[6:4];
      c.degree = arg[13:8];
      c.reflect = arg[16];
      c.poly = shadow[REG_DESC_POLY];
      c.init = shadow[REG_DESC_INIT];
      c.xorout = shadow[REG_DESC_XOROUT];
      for (int n = DEM_KEY_WORDS - 1; n >= 0; n--) begin
        c.key = (c.key << 32) | dem_key_t'(shadow[REG_DESC_KEY+12'(4*n)]);
      end
      for (int n = DEM_ACTION_WORDS - 1; n >= 0; n--) begin
        c.action = (c.action << 32) | dem_action_t'(shadow[REG_DESC_ACTION+12'(4*n)]);
      end
      return c;
    endfunction

    // Writes the descriptor's registers in a random order
    task automatic stage(input dem_cmd_t c, output bit ok);
      bit [11:0] addrs[$];
      bit [31:0] values[$];
      bit [1:0] resp;
      int unsigned pick;
      staging(c, addrs, values);
      ok = 1'b1;
      while (addrs.size() > 0) begin
        pick = rng.below(addrs.size());
        write(addrs[pick], values[pick], resp);
        if (resp != AXI_OKAY) begin
          dem_log::error($sformatf("staging write of %h answered %0d", addrs[pick], resp));
        end
        addrs.delete(pick);
        values.delete(pick);
        if (!sys.rst_n) begin
          ok = 1'b0;
          return;
        end
      end
    endtask

    function bit [15:0] new_tag();
      new_tag = next_tag;
      next_tag++;
    endfunction

    // Stages a command under a fresh tag and rings the doorbell
    task automatic submit(inout dem_cmd_t c, output bit [1:0] resp);
      c.tag = new_tag();
      submit_as(c, resp);
    endtask

    // Answers OKAY go to the scoreboard. With retry_refused clear, resp gives
    // the first answer.
    task automatic submit_as(inout dem_cmd_t c, output bit [1:0] resp);
      longint unsigned cycle;
      bit ok;
      bit lost;
      int unsigned start_epoch;

      desc_lock.get();
      start_epoch = epoch;
      stage(c, ok);
      resp = AXI_SLVERR;
      if (ok && epoch == start_epoch) begin
        c = staged();
        forever begin
          axi.write(REG_DOORBELL, 32'(rng.next()), doorbell_strobe < 0 ? 4'(rng.below(16)) :
                    4'(doorbell_strobe), resp, cycle, lost);
          if (lost || epoch != start_epoch) begin
            aborted++;
            resp = AXI_SLVERR;
            break;
          end
          if (resp == AXI_OKAY) begin
            doorbells++;
            if ($test$plusargs("TRACE")) $display("TRACE %0d doorbell %s", cycle, dem_scoreboard::cmd_text(c));
            sb.doorbell(c, longint'(cycle));
            break;
          end
          refused++;
          if (!retry_refused) break;
          repeat (rng.range(1, backoff_max)) @(posedge sys.clk);
        end
      end
      desc_lock.put();
    endtask
  endclass

  // Polls the head of one queue and pops what it finds
  virtual class dem_head_poller;
    dem_sw sw;
    dem_scoreboard sb;
    dem_rng rng;
    virtual dem_sys_if sys;
    dem_coverage cov;

    bit enabled;
    bit busy;
    int unsigned max_gap;

    // Strobes of the pop write, random while negative
    int pop_strobe;

    function new(dem_sw sw, dem_scoreboard sb, dem_rng rng, virtual dem_sys_if sys);
      this.sw = sw;
      this.sb = sb;
      this.rng = rng;
      this.sys = sys;
      busy = 1'b0;
      max_gap = 4;
      pop_strobe = -1;
    endfunction

    // Stops popping once the poll in progress has ended
    task pause();
      enabled = 1'b0;
      while (busy) @(posedge sys.clk);
    endtask

    task run();
      bit found;
      forever begin
        if (!enabled || !sys.rst_n) begin
          @(posedge sys.clk);
        end else begin
          busy = 1'b1;
          poll(found);
          busy = 1'b0;
          if (!found) repeat (rng.below(max_gap + 1) + 1) @(posedge sys.clk);
        end
      end
    endtask

    pure virtual task poll(output bit found);
  endclass

  // Reads the completion queue head and pops it
  class dem_poller extends dem_head_poller;

    // Head registers that do not apply read 0. With read_all clear only the
    // action of a HIT and the move count of a REHASH are read besides them.
    bit read_all;

    dem_cpl_t received[$];
    longint unsigned count;
    longint unsigned status_count[16];
    local bit wanted[bit [15:0]];
    local dem_cpl_t by_tag[bit [15:0]];

    function new(dem_sw sw, dem_scoreboard sb, dem_rng rng, virtual dem_sys_if sys);
      super.new(sw, sb, rng, sys);
      enabled = 1'b1;
      read_all = 1'b1;
      clear();
    endfunction

    function void clear();
      received.delete();
      wanted.delete();
      by_tag.delete();
      count = 0;
      foreach (status_count[i]) status_count[i] = 0;
    endfunction

    function void want(bit [15:0] tag);
      wanted[tag] = 1'b1;
    endfunction

    // One completion if the queue holds one
    virtual task poll(output bit found);
      dem_cpl_t cpl;
      longint unsigned info_cycle;
      bit [1:0] resp;
      longint unsigned unused;
      bit lost;
      bit ok;
      int unsigned start_epoch;

      start_epoch = sw.epoch;
      read_head(found, cpl, info_cycle, ok);
      if (!found || !ok) return;

      // Pop
      sw.axi.write(REG_CPL_POP, 32'(rng.next()), pop_strobe < 0 ? 4'(rng.below(16)) :
                   4'(pop_strobe), resp, unused, lost);
      if (lost || sw.epoch != start_epoch) return;
      dem_log::check(resp == AXI_OKAY, "CPL_POP write not OKAY");
      deliver(cpl, info_cycle);
    endtask

    // Reads the head registers; ok is clear if a reset came in between
    task automatic read_head(output bit found, output dem_cpl_t cpl,
                             output longint unsigned info_cycle, output bit ok);
      bit [31:0] info;
      bit [31:0] value;
      bit [1:0] resp;
      longint unsigned unused;
      bit lost;
      int unsigned start_epoch;
      bit [11:0] order[$];
      int unsigned pick;

      found = 1'b0;
      ok = 1'b0;
      cpl = '{default: '0};
      start_epoch = sw.epoch;
      sw.axi.read(REG_CPL_INFO, info, resp, info_cycle, lost);
      if (lost || sw.epoch != start_epoch) return;
      dem_log::check(resp == AXI_OKAY, "CPL_INFO read not OKAY");
      if ((info & CPL_INFO_VALID) == 0) begin
        dem_log::check(info == 0, $sformatf("CPL_INFO reads %h with the queue empty", info));
        ok = 1'b1;
        return;
      end
      found = 1'b1;
      dem_log::check((info & CPL_INFO_UNUSED) == 0, $sformatf("CPL_INFO reads %h", info));
      cpl.tag = info[15:0];
      cpl.opcode = info[19:16];
      cpl.status = info[27:24];

      // Other head registers in random order
      order.push_back(REG_CPL_SEQ);
      order.push_back(REG_CPL_LOC);
      if (read_all || cpl.opcode == DEM_OP_REHASH) order.push_back(REG_CPL_MOVES);
      if (read_all || cpl.opcode == DEM_OP_REHASH) order.push_back(REG_CPL_WALK_SEQ);
      if (read_all || cpl.status == DEM_ST_HIT) begin
        for (int n = 0; n < DEM_ACTION_WORDS; n++) order.push_back(REG_CPL_ACTION + 12'(4 * n));
      end
      while (order.size() > 0) begin
        pick = rng.below(order.size());
        sw.axi.read(order[pick], value, resp, unused, lost);
        if (lost || sw.epoch != start_epoch) return;
        dem_log::check(resp == AXI_OKAY, $sformatf("read of %h not OKAY", order[pick]));
        case (order[pick])
          REG_CPL_SEQ: begin
            dem_log::check((value & CPL_SEQ_UNUSED) == 0, $sformatf("CPL_SEQ reads %h", value));
            cpl.seq = value[15:0];
          end
          REG_CPL_LOC: begin
            dem_log::check((value & CPL_LOC_UNUSED) == 0, $sformatf("CPL_LOC reads %h", value));
            cpl.bucket = value[11:0];
            cpl.way = value[18:16];
            cpl.slot = value[21:20];
            cpl.stash_index = value[28:24];
            cpl.stash = value[31];
          end
          REG_CPL_MOVES: cpl.moves = value;
          REG_CPL_WALK_SEQ: begin
            dem_log::check((value & CPL_SEQ_UNUSED) == 0, $sformatf("CPL_WALK_SEQ reads %h", value));
            cpl.walk_seq = value[15:0];
          end
          default: begin
            for (int n = 0; n < DEM_ACTION_WORDS; n++) begin
              if (order[pick] == REG_CPL_ACTION + 12'(4 * n)) begin
                cpl.action = cpl.action | (dem_action_t'(value) << (32 * n));
              end
            end
          end
        endcase
        order.delete(pick);
      end
      ok = 1'b1;
    endtask

    // A completion read and popped goes to the scoreboard and the counts
    function void deliver(dem_cpl_t cpl, longint unsigned info_cycle);
      if ($test$plusargs("TRACE")) $display("TRACE %0d completion %s", info_cycle, dem_scoreboard::cpl_text(cpl));
      if (cov != null) cov.completion(cpl);
      sb.completion(cpl, longint'(info_cycle));
      if (cov != null) cov.applied();
      received.push_back(cpl);
      count++;
      status_count[cpl.status]++;
      if (wanted.exists(cpl.tag)) begin
        by_tag[cpl.tag] = cpl;
        wanted.delete(cpl.tag);
      end
    endfunction

    // Waits for the completion of a wanted tag; ok is clear if a reset came first
    task automatic wait_tag(input bit [15:0] tag, output dem_cpl_t cpl, output bit ok);
      int unsigned start_epoch;
      start_epoch = sw.epoch;
      ok = 1'b0;
      cpl = '{default: '0};
      forever begin
        if (by_tag.exists(tag)) break;
        @(posedge sys.clk);
        if (sw.epoch != start_epoch) return;
      end
      cpl = by_tag[tag];
      by_tag.delete(tag);
      ok = 1'b1;
    endtask
  endclass

  // Reads the event queue head and pops it, and reads SEQ for the scoreboard's lookup windows
  class dem_evt_poller extends dem_head_poller;
    bit read_seq;

    dem_evt_t received[$];
    longint unsigned count;
    longint unsigned empty_reads;
    longint unsigned status_count[16];
    int unsigned key_count[dem_key_t];

    function new(dem_sw sw, dem_scoreboard sb, dem_rng rng, virtual dem_sys_if sys);
      super.new(sw, sb, rng, sys);
      enabled = 1'b0;
      read_seq = 1'b1;
      clear();
    endfunction

    function void clear();
      received.delete();
      key_count.delete();
      count = 0;
      empty_reads = 0;
      foreach (status_count[i]) status_count[i] = 0;
    endfunction

    function int unsigned events_of(dem_key_t key);
      return key_count.exists(key) ? key_count[key] : 0;
    endfunction

    // One event if the queue holds one
    virtual task poll(output bit found);
      dem_evt_t evt;
      longint unsigned info_cycle;
      bit [1:0] resp;
      longint unsigned unused;
      bit lost;
      bit ok;
      int unsigned start_epoch;

      start_epoch = sw.epoch;
      read_head(found, evt, info_cycle, ok);
      if (!found || !ok) return;

      // Pop
      sw.axi.write(REG_EVT_POP, 32'(rng.next()), pop_strobe < 0 ? 4'(rng.below(16)) :
                   4'(pop_strobe), resp, unused, lost);
      if (lost || sw.epoch != start_epoch) return;
      dem_log::check(resp == AXI_OKAY, "EVT_POP write not OKAY");
      deliver(evt, info_cycle);
    endtask

    // Reads SEQ and the head registers; ok is clear if a reset came in between.
    // SEQ and an empty EVT_INFO go to the scoreboard with the cycle their read
    // was begun in, which is before the block performs it.
    task automatic read_head(output bit found, output dem_evt_t evt,
                             output longint unsigned info_cycle, output bit ok);
      bit [31:0] info;
      bit [31:0] value;
      bit [1:0] resp;
      longint unsigned start;
      longint unsigned unused;
      bit lost;
      int unsigned start_epoch;
      bit [11:0] order[$];
      int unsigned pick;

      found = 1'b0;
      ok = 1'b0;
      evt = '{default: '0};
      start_epoch = sw.epoch;
      if (read_seq) begin
        start = sys.cycle;
        sw.axi.read(REG_SEQ, value, resp, unused, lost);
        if (lost || sw.epoch != start_epoch) return;
        dem_log::check(resp == AXI_OKAY && value[31:16] == 0,
            $sformatf("SEQ read answered %0d with %h", resp, value));
        sb.seq_read(value[15:0], longint'(start));
      end

      start = sys.cycle;
      sw.axi.read(REG_EVT_INFO, info, resp, info_cycle, lost);
      if (lost || sw.epoch != start_epoch) return;
      dem_log::check(resp == AXI_OKAY, "EVT_INFO read not OKAY");
      if ((info & EVT_INFO_VALID) == 0) begin
        dem_log::check(info == 0, $sformatf("EVT_INFO reads %h with the queue empty", info));
        empty_reads++;
        sb.events_empty(longint'(start));
        ok = 1'b1;
        return;
      end
      found = 1'b1;
      dem_log::check((info & EVT_INFO_UNUSED) == 0, $sformatf("EVT_INFO reads %h", info));
      evt.status = info[3:0];
      evt.profile = info[11:8];

      // Other head registers in random order
      order.push_back(REG_EVT_SEQ);
      order.push_back(REG_EVT_LOC);
      for (int n = 0; n < DEM_KEY_WORDS; n++) order.push_back(REG_EVT_KEY + 12'(4 * n));
      while (order.size() > 0) begin
        pick = rng.below(order.size());
        sw.axi.read(order[pick], value, resp, unused, lost);
        if (lost || sw.epoch != start_epoch) return;
        dem_log::check(resp == AXI_OKAY, $sformatf("read of %h not OKAY", order[pick]));
        case (order[pick])
          REG_EVT_SEQ: begin
            dem_log::check((value & CPL_SEQ_UNUSED) == 0, $sformatf("EVT_SEQ reads %h", value));
            evt.seq = value[15:0];
          end
          REG_EVT_LOC: begin
            dem_log::check((value & CPL_LOC_UNUSED) == 0, $sformatf("EVT_LOC reads %h", value));
            evt.bucket = value[11:0];
            evt.way = value[18:16];
            evt.slot = value[21:20];
            evt.stash_index = value[28:24];
            evt.stash = value[31];
          end
          default: begin
            for (int n = 0; n < DEM_KEY_WORDS; n++) begin
              if (order[pick] == REG_EVT_KEY + 12'(4 * n)) begin
                evt.key = evt.key | (dem_key_t'(value) << (32 * n));
              end
            end
          end
        endcase
        order.delete(pick);
      end
      ok = 1'b1;
    endtask

    // An event read and popped goes to the scoreboard and the counts
    function void deliver(dem_evt_t evt, longint unsigned info_cycle);
      if (cov != null) cov.learn_event(evt);
      sb.event_read(evt, longint'(info_cycle));
      if (cov != null) cov.applied();
      received.push_back(evt);
      count++;
      status_count[evt.status]++;
      key_count[evt.key] = events_of(evt.key) + 1;
    endfunction
  endclass

  // One lookup of a script
  typedef struct {
    dem_key_t key;
    bit [15:0] tag;
  } dem_lkp_item_t;

  // Offers a new lookup in every cycle it is enabled; nothing is held for the port.
  // Script items go first, each offered until it is accepted, so a script
  // of one key gives lookups in consecutive accepting cycles.
  class dem_lkp_driver;
    virtual dem_lkp_if vif;
    dem_rng rng;
    dem_key_pool pool;
    bit enabled;
    int unsigned valid_percent;
    bit [15:0] tag;

    // Learn profiles placed in tag bits [15:12]; empty leaves the whole tag a count
    bit [3:0] profiles[$];
    dem_lkp_item_t script[$];
    local bit scripted;

    // Random bursts replace valid_percent and the pool's absent share while
    // use_bursts is set. False digest keys are rebuilt at the start of a
    // burst that asks for them.
    bit use_bursts;
    dem_lkp_burst burst;
    longint unsigned bursts;
    local int unsigned burst_left;
    local int unsigned idle_left;

    function new(virtual dem_lkp_if vif, dem_rng rng, dem_key_pool pool);
      this.vif = vif;
      this.rng = rng;
      this.pool = pool;
      enabled = 1'b0;
      valid_percent = 100;
      tag = '0;
      use_bursts = 1'b0;
      burst = new();
      burst.gaps = 1'b1;
      bursts = 0;
      burst_left = 0;
      idle_left = 0;
      vif.valid <= 1'b0;
      vif.key   <= '0;
      vif.tag   <= '0;
    endfunction

    function bit [15:0] tag_for(bit [3:0] profile);
      return {profile, tag[11:0]};
    endfunction

    function void add_script(dem_key_t key, bit [3:0] profile, int unsigned copies = 1);
      repeat (copies) begin
        script.push_back('{key: key, tag: tag_for(profile)});
        tag++;
      end
    endfunction

    local function void next_burst();
      if (burst.randomize() == 0) dem_log::error("lookup driver: cannot draw a burst");
      bursts++;
      burst_left = burst.length;
      idle_left  = burst.idle;
      if (burst.false_percent > 0) pool.refresh_false(rng, 4, 32);
    endfunction

    // Key of a burst lookup: focus keys first, then the burst's mix
    local function dem_key_t burst_key();
      int unsigned roll;
      roll = rng.below(100);
      if (roll < pool.focus_percent && pool.focus.size() > 0) begin
        return pool.focus[rng.below(pool.focus.size())];
      end
      roll = rng.below(100);
      if (roll < burst.hit_percent && pool.keys.size() > 0) return pool.keys[rng.below(pool.keys.size())];
      if (roll < burst.hit_percent + burst.false_percent && pool.false_keys.size() > 0) begin
        return pool.false_keys[rng.below(pool.false_keys.size())];
      end
      if (pool.absent.size() > 0) return pool.absent[rng.below(pool.absent.size())];
      return rng.key();
    endfunction

    // Whether a burst lookup is offered in the coming cycle
    local function bit burst_valid();
      if (burst_left == 0 && idle_left == 0) next_burst();
      if (burst_left == 0) begin
        idle_left--;
        return 1'b0;
      end
      burst_left--;
      return rng.percent(burst.valid_percent);
    endfunction

    // Drives the lookup for the coming edge
    function void offer();
      bit valid;
      scripted = 1'b0;
      if (enabled && script.size() > 0) begin
        valid = 1'b1;
        vif.valid <= 1'b1;
        vif.key   <= script[0].key;
        vif.tag   <= script[0].tag;
        scripted = 1'b1;
      end else if (enabled && use_bursts) begin
        valid = burst_valid();
        if (valid) begin
          vif.valid <= 1'b1;
          vif.key   <= burst_key();
          vif.tag   <= (profiles.size() > 0) ? tag_for(profiles[rng.below(profiles.size())]) : tag;
          tag++;
        end
      end else begin
        valid = enabled && rng.percent(valid_percent);
        if (valid) begin
          vif.valid <= 1'b1;
          vif.key   <= pool.draw(rng);
          vif.tag   <= (profiles.size() > 0) ? tag_for(profiles[rng.below(profiles.size())]) : tag;
          tag++;
        end
      end
      if (!valid) begin
        vif.valid <= 1'b0;
        vif.key   <= rng.key();
        vif.tag   <= 16'(rng.next());
      end
    endfunction

    task run();
      forever begin
        offer();
        @(posedge vif.clk);
        if (scripted && vif.ready === 1'b1 && vif.rst_n === 1'b1) void'(script.pop_front());
      end
    endtask

    // Waits until every script item has been accepted
    task wait_script();
      while (script.size() > 0) @(posedge vif.clk);
    endtask
  endclass

  // Watches the lookup and result ports
  class dem_lkp_monitor;
    virtual dem_lkp_if vif;
    virtual dem_sys_if sys;
    dem_scoreboard sb;
    dem_coverage cov;

    longint unsigned accepted;
    longint unsigned results;
    longint unsigned way_hits;
    longint unsigned stash_hits;
    longint unsigned misses;
    int latency_min;
    int latency_max;

    // Rate measurement over sliding windows of 16 cycles
    bit measuring;
    longint unsigned measure_limit;
    longint unsigned measure_accepts;
    longint unsigned measure_cycles;
    longint unsigned measure_stalls;
    int window_min;
    local bit window_bits[16];
    local int window_sum;
    local int window_fill;
    local int window_index;

    // Outcomes of watched keys: way 0 to 4, then stash, then miss
    localparam int OUTCOMES = DEM_WAYS + 2;
    localparam int OUTCOME_STASH = DEM_WAYS;
    localparam int OUTCOME_MISS = DEM_WAYS + 1;
    local int watch_index[dem_key_t];
    local int unsigned watch_counts[$];

    local longint unsigned accept_cycle[$];
    local bit [15:0] accept_tag[$];
    local dem_key_t accept_key[$];

    function new(virtual dem_lkp_if vif, virtual dem_sys_if sys, dem_scoreboard sb);
      this.vif = vif;
      this.sys = sys;
      this.sb  = sb;
      clear();
    endfunction

    function void clear();
      accepted = 0;
      results = 0;
      way_hits = 0;
      stash_hits = 0;
      misses = 0;
      latency_min = 1 << 30;
      latency_max = -1;
      measuring = 1'b0;
      flush();
    endfunction

    // Lookups in flight die with a reset
    function void flush();
      accept_cycle.delete();
      accept_tag.delete();
      accept_key.delete();
    endfunction

    function void add_watch(dem_key_t key);
      if (watch_index.exists(key)) return;
      watch_index[key] = watch_counts.size() / OUTCOMES;
      repeat (OUTCOMES) watch_counts.push_back(0);
    endfunction

    function int unsigned watched(dem_key_t key, int outcome);
      if (!watch_index.exists(key)) return 0;
      return watch_counts[watch_index[key]*OUTCOMES+outcome];
    endfunction

    function void start_measure(longint unsigned limit);
      measure_limit = limit;
      measure_accepts = 0;
      measure_cycles = 0;
      measure_stalls = 0;
      window_min = 1 << 30;
      window_sum = 0;
      window_fill = 0;
      window_index = 0;
      foreach (window_bits[i]) window_bits[i] = 1'b0;
      measuring = 1'b1;
    endfunction

    task run();
      dem_res_t res;
      int latency;
      int outcome;
      bit take;
      forever begin
        @(posedge vif.clk);
        if (!sys.rst_n) begin
          flush();
          continue;
        end

        // Result
        if (accept_cycle.size() > 0 && sys.cycle - accept_cycle[0] > 64'(SPEC_LATENCY + 1)) begin
          dem_log::error($sformatf("no result for the lookup accepted at cycle %0d",
              accept_cycle[0]));
          void'(accept_cycle.pop_front());
          void'(accept_tag.pop_front());
          void'(accept_key.pop_front());
        end
        if (vif.res_valid === 1'b1) begin
          res = '{default: '0};
          res.hit = vif.res_hit;
          res.action = vif.res_action;
          res.way = 3'(vif.res_way);
          res.bucket = 12'(vif.res_bucket);
          res.slot = vif.res_slot;
          res.stash = vif.res_stash;
          res.stash_index = 5'(vif.res_stash_index);
          res.tag = vif.res_tag;
          results++;
          if (!res.hit) misses++;
          else if (res.stash) stash_hits++;
          else way_hits++;
          if (accept_cycle.size() == 0) begin
            dem_log::error($sformatf("result with tag %h and no lookup in flight", res.tag));
          end else begin
            latency = int'(sys.cycle - accept_cycle[0]) - 1;
            if (latency < latency_min) latency_min = latency;
            if (latency > latency_max) latency_max = latency;
            if (latency != SPEC_LATENCY || res.tag != accept_tag[0]) begin
              dem_log::error($sformatf("result tag %h after %0d cycles, lookup tag %h", res.tag,
                  latency, accept_tag[0]));
            end
            if (watch_index.exists(accept_key[0])) begin
              outcome = !res.hit ? OUTCOME_MISS : res.stash ? OUTCOME_STASH : int'(res.way);
              watch_counts[watch_index[accept_key[0]]*OUTCOMES+outcome]++;
            end
            if (cov != null) cov.lookup(accept_key[0], res);
            void'(accept_cycle.pop_front());
            void'(accept_tag.pop_front());
            void'(accept_key.pop_front());
          end
          sb.lookup_result(res, longint'(sys.cycle));
        end

        // Acceptance
        take = vif.valid === 1'b1 && vif.ready === 1'b1;
        if (take) begin
          accepted++;
          accept_cycle.push_back(sys.cycle);
          accept_tag.push_back(vif.tag);
          accept_key.push_back(vif.key);
          sb.lookup_accepted(vif.key, vif.tag, longint'(sys.cycle));
        end

        // Rate
        if (measuring) begin
          measure_cycles++;
          if (vif.ready !== 1'b1) measure_stalls++;
          if (take) measure_accepts++;
          window_sum += int'(take) - int'(window_bits[window_index]);
          window_bits[window_index] = take;
          window_index = (window_index + 1) % 16;
          if (window_fill < 16) window_fill++;
          if (window_fill == 16 && window_sum < window_min) window_min = window_sum;
          if (measure_accepts >= measure_limit) measuring = 1'b0;
        end
      end
    endtask

  endclass

  // One line of a crafted keys file
  typedef struct {
    string scenario;
    string op;
    dem_key_t key;
    int way;
    int bucket;
    int slot;
  } dem_crafted_t;

  // Reads the lines of one scenario, in file order
  function automatic void read_crafted(string path, string scenario, ref dem_crafted_t lines[$]);
    int fd;
    string text;
    dem_crafted_t entry;
    int fields;
    lines = {};
    fd = $fopen(path, "r");
    if (fd == 0) begin
      dem_log::error($sformatf("cannot open %s", path));
      return;
    end
    forever begin
      if ($fgets(text, fd) == 0) break;
      if (text.len() == 0 || text[0] == "#" || text[0] == "\n") continue;
      entry = '{scenario: "", op: "", key: '0, way: 0, bucket: 0, slot: 0};
      fields = $sscanf(text, "%s %s %h %d %h %d", entry.scenario, entry.op, entry.key, entry.way,
                       entry.bucket, entry.slot);
      if (fields != 6) begin
        dem_log::error($sformatf("%s: cannot read line: %s", path, text));
        continue;
      end
      if (entry.scenario == scenario) lines.push_back(entry);
    end
    $fclose(fd);
    if (lines.size() == 0) dem_log::error($sformatf("%s holds no %s scenario", path, scenario));
  endfunction

  // Keys that share bucket and digest with a base key in a set of ways. The
  // CRC is affine in the key, so such keys differ from the base by an element
  // of the kernel of the selected ways' bucket and digest bits.
  class dem_collider;
    localparam int ROW_BITS = DEM_BUCKET_BITS + DEM_DIGEST_BITS;
    localparam int IMAGE_BITS = DEM_WAYS * ROW_BITS;
    typedef bit [IMAGE_BITS-1:0] image_t;

    dem_key_t basis[$];

    function new(dem_model model, bit [DEM_WAYS-1:0] ways);
      image_t rows[$];
      dem_key_t combos[$];
      int pivots[$];
      image_t image;
      dem_key_t combo;
      bit [31:0] zero_crc[DEM_WAYS];
      bit [31:0] crc;

      for (int w = 0; w < DEM_WAYS; w++) zero_crc[w] = model.crc(w, '0);
      for (int i = 0; i < DEM_KEY_BITS; i++) begin
        combo = '0;
        combo[i] = 1'b1;
        image = '0;
        for (int w = 0; w < DEM_WAYS; w++) begin
          if (ways[w]) begin
            crc   = model.crc(w, combo) ^ zero_crc[w];
            image = image | (image_t'(crc[ROW_BITS-1:0]) << (w * ROW_BITS));
          end
        end

        // Eliminate against the rows found so far
        foreach (rows[r]) begin
          if (image[pivots[r]]) begin
            image = image ^ rows[r];
            combo = combo ^ combos[r];
          end
        end
        if (image == '0) begin
          basis.push_back(combo);
        end else begin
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

    // A key colliding with base, never base itself
    function dem_key_t key(dem_key_t base, dem_rng rng);
      dem_key_t offset;
      do begin
        offset = '0;
        foreach (basis[i]) if ((rng.next() & 64'h1) != 0) offset = offset ^ basis[i];
      end while (offset == '0);
      return base ^ offset;
    endfunction
  endclass

  // Everything a test drives and watches
  class dem_env;
    virtual dem_sys_if sys;
    dem_rng rng;
    dem_model model;
    dem_scoreboard sb;
    dem_axil_master axi;
    dem_sw sw;
    dem_poller poller;
    dem_evt_poller evt_poller;
    dem_key_pool pool;
    dem_lkp_driver lkp_drv;
    dem_lkp_monitor lkp_mon;
    dem_key_maker maker;
    dem_coverage cov;
    dem_axil_monitor axi_mon;

    function new(virtual dem_sys_if sys, virtual dem_axil_if axil, virtual dem_lkp_if lkp,
                 bit [63:0] seed);
      dem_rng evt_rng;
      dem_rng maker_rng;
      this.sys = sys;
      rng = new(seed);
      model = new();
      sb = new(model);
      axi = new(axil, sys, rng.split(1));
      sw = new(axi, sb, rng.split(2), sys);
      poller = new(sw, sb, rng.split(3), sys);
      pool = new();
      pool.add_absent(rng.split(4), 64);
      lkp_drv = new(lkp, rng.split(5), pool);
      lkp_mon = new(lkp, sys, sb);

      // Seeded apart from rng, so the other streams stay as they were
      evt_rng = new(seed ^ 64'h5EED_0F0E_7E47_0001);
      evt_poller = new(sw, sb, evt_rng, sys);
      maker_rng = new(seed ^ 64'h5EED_0F0E_7E47_0002);
      maker = new(model, maker_rng);
      pool.maker = maker;
      axi.pattern.srandom(32'(maker_rng.next()));
      lkp_drv.burst.srandom(32'(maker_rng.next()));

      // Coverage, sampled by the pollers and monitors
      cov = new(model, sb, maker);
      poller.cov = cov;
      evt_poller.cov = cov;
      lkp_mon.cov = cov;
      axi_mon = new(axil, sys, cov);
      axi.idle();
    endfunction

    task start();
      fork
        poller.run();
        evt_poller.run();
        lkp_drv.run();
        lkp_mon.run();
        axi_mon.run();
      join_none
    endtask

    // rst_n changes at a random point between clock edges. The delays are
    // never 0, which Verilator cannot see.
    // verilator lint_off ZERODLY
    task reset_assert();
      @(posedge sys.clk);
      #(rng.range(1, DEM_CLOCK_PERIOD - 1));
      sys.rst_n = 1'b0;
      sb.reset();
      sw.reset();
      sw.clear_counts();
      poller.clear();
      evt_poller.clear();
      lkp_mon.flush();
      cov.reset();
      maker.reset();
      pool.false_keys.delete();
    endtask

    task reset_release();
      @(posedge sys.clk);
      #(rng.range(1, DEM_CLOCK_PERIOD - 1));
      sys.rst_n = 1'b1;
    endtask
    // verilator lint_on ZERODLY

    task reset(int unsigned cycles);
      reset_assert();
      repeat (cycles) @(posedge sys.clk);
      reset_release();
    endtask

    task wait_cycles(int unsigned cycles);
      repeat (cycles) @(posedge sys.clk);
    endtask

    // STATUS bit 0 rises when the table is initialised
    task wait_ready();
      bit [31:0] status;
      do begin
        sw.read_ok(REG_STATUS, status);
        if (!status[0]) wait_cycles(16);
      end while (!status[0]);
    endtask

    // Runs one command and waits for its completion
    task automatic run_cmd(inout dem_cmd_t c, output dem_cpl_t cpl);
      bit [1:0] resp;
      bit ok;
      c.tag = sw.new_tag();
      poller.want(c.tag);
      sw.submit_as(c, resp);
      cpl = '{default: '0};
      if (resp != AXI_OKAY) begin
        dem_log::error($sformatf("doorbell answered %0d: %s", resp, dem_scoreboard::cmd_text(c)));
        return;
      end
      poller.wait_tag(c.tag, cpl, ok);
      if (!ok) dem_log::error("reset while waiting for a completion");
    endtask

    // Every doorbell answered OKAY since reset has its completion
    task drain();
      while (poller.count < sw.doorbells) @(posedge sys.clk);
    endtask

    // Waits until the scoreboard has applied every report read, and with
    // lookups set, closed every lookup window, which needs lookups stopped.
    // With learning armed this takes the event poller, whose empty reads place
    // the moves and whose SEQ reads close the windows.
    task settle(bit lookups = 1'b1, int unsigned limit = 100_000);
      longint unsigned start;
      bit polling;
      start = sys.cycle;
      polling = evt_poller.enabled;
      if (sb.learning_armed) evt_poller.enabled = 1'b1;
      while (!settled(lookups) && sys.cycle - start < 64'(limit)) @(posedge sys.clk);
      evt_poller.enabled = polling;
      if (!settled(lookups)) begin
        dem_log::error($sformatf("scoreboard not settled after %0d cycles: %0d reports waiting",
            limit, sb.backlog()));
      end
    endtask

    function bit settled(bit lookups);
      return sb.backlog() == 0 && (!lookups || sb.settled());
    endfunction

    task finish();
      lkp_drv.enabled = 1'b0;
      wait_cycles(SPEC_LATENCY + 5);
      drain();
      if (sb.learning_armed) settle();
      wait_cycles(4);
      sb.final_check();
    endtask
  endclass

  function automatic dem_cmd_t make_cmd(bit [DEM_OPCODE_BITS-1:0] opcode, dem_key_t key = '0,
                                        dem_action_t action = '0);
    dem_cmd_t c;
    c = '{default: '0};
    c.opcode = opcode;
    c.key = key;
    c.action = action;
    return c;
  endfunction

  function automatic dem_cmd_t make_loadpoly(int way, int degree, bit [31:0] poly, bit [31:0] init,
                                             bit [31:0] xorout, bit reflect);
    dem_cmd_t c;
    c = '{default: '0};
    c.opcode = DEM_OP_LOADPOLY;
    c.way = 3'(way);
    c.degree = 6'(degree);
    c.poly = poly;
    c.init = init;
    c.xorout = xorout;
    c.reflect = reflect;
    return c;
  endfunction

  function automatic dem_cmd_t make_rehash(int from, int to);
    dem_cmd_t c;
    c = '{default: '0};
    c.opcode = DEM_OP_REHASH;
    c.way = 3'(from);
    c.to = 3'(to);
    return c;
  endfunction

  // Tests

  class dem_test;
    string name;
    dem_env env;
    bit [63:0] seed;
    longint unsigned max_cycles;
    longint unsigned start_cycle;

    // Background command traffic, with up to traffic_gap idle cycles between commands
    bit traffic_stop;
    bit traffic_busy;
    longint unsigned traffic_sent;
    int unsigned traffic_gap;

    function new(string name);
      this.name   = name;
      max_cycles  = 2_000_000;
      traffic_gap = 0;
    endfunction

    function int unsigned arg(string key, int unsigned fallback);
      int unsigned value;
      if ($value$plusargs({key, "=%d"}, value)) return value;
      return fallback;
    endfunction

    function string crafted_path();
      string path;
      if ($value$plusargs("CRAFTED=%s", path)) return path;
      return (DEM_BUILD_ID == 1) ? "dv/tests/cases/false_digest_flow.txt" :
          "dv/tests/cases/false_digest_host.txt";
    endfunction

    // Power-up reset, then the table is waited for
    virtual task setup();
      env.start();
      env.wait_cycles(env.rng.range(4, 12));
      env.reset_release();
      env.wait_ready();
    endtask

    virtual task run();
    endtask

    task run_test();
      start_cycle = env.sys.cycle;
      $display("TEST %s seed %0d: %0d-bit keys, %0d buckets per way, latency %0d", name, seed,
          DEM_KEY_BITS, DEM_BUCKETS, SPEC_LATENCY);
      setup();
      run();
      env.finish();
      $display("TEST %s: %0d cycles, %0d completions and %0d lookups checked", name,
          env.sys.cycle - start_cycle, env.sb.completions_checked, env.sb.lookups_checked);
      if (dem_log::errors == 0 && env.sb.errors == 0) begin
        $display("TEST %s PASSED", name);
      end else begin
        $error("TEST %s FAILED: %0d environment errors, %0d scoreboard errors", name,
               dem_log::errors, env.sb.errors);
      end
    endtask

    // Runs a command and checks its status
    task automatic expect_status(inout dem_cmd_t c, input bit [DEM_STATUS_BITS-1:0] status,
                                 output dem_cpl_t cpl);
      env.run_cmd(c, cpl);
      dem_log::check(cpl.status == status, $sformatf("%s: %s answered %s, expected %s", name,
          dem_scoreboard::cmd_text(c), status_name(cpl.status), status_name(status)));
    endtask

    // Sends commands from gen until traffic_stop is set or count are sent
    task automatic traffic(dem_cmd_gen gen, longint unsigned count);
      dem_cmd_t c;
      bit [1:0] resp;
      traffic_busy = 1'b1;
      traffic_sent = 0;
      while (!traffic_stop && traffic_sent < count) begin
        c = gen.next();
        env.sw.submit(c, resp);
        if (resp == AXI_OKAY) traffic_sent++;
        else if (!env.sys.rst_n) break;
        env.wait_cycles(env.rng.below(traffic_gap + 1));
      end
      traffic_busy = 1'b0;
    endtask

    task stop_traffic();
      traffic_stop = 1'b1;
      while (traffic_busy) @(posedge env.sys.clk);
      traffic_stop = 1'b0;
    endtask

    // Applies a crafted scenario, checking every status and location from the file
    task automatic apply_crafted(dem_crafted_t lines[$], int unsigned max_gap);
      dem_cmd_t c;
      dem_cpl_t cpl;
      bit [DEM_STATUS_BITS-1:0] status;
      foreach (lines[i]) begin
        case (lines[i].op)
          "insert": begin
            c = make_cmd(DEM_OP_INSERT, lines[i].key, env.rng.action());
            status = DEM_ST_OK;
          end
          "delete": begin
            c = make_cmd(DEM_OP_DELETE, lines[i].key);
            status = DEM_ST_OK;
          end
          "hit": begin
            c = make_cmd(DEM_OP_SEARCH, lines[i].key);
            status = DEM_ST_HIT;
          end
          default: begin
            c = make_cmd(DEM_OP_SEARCH, lines[i].key);
            status = DEM_ST_MISS;
          end
        endcase
        env.pool.add(lines[i].key);
        expect_status(c, status, cpl);
        dem_log::check(cpl.way == 3'(lines[i].way) && cpl.bucket == 12'(lines[i].bucket) &&
            cpl.slot == 2'(lines[i].slot) && !cpl.stash,
            $sformatf("%s: %s %s line %0d: way %0d bucket %h slot %0d, file way %0d bucket %h slot %0d",
            name, lines[i].scenario, lines[i].op, i, cpl.way, cpl.bucket, cpl.slot, lines[i].way,
            lines[i].bucket, lines[i].slot));
        env.wait_cycles(env.rng.below(max_gap + 1));
      end
    endtask
  endclass

  // Each command once, with lookups running
  class dem_test_smoke extends dem_test;
    function new();
      super.new("smoke");
      max_cycles = 100_000;
    endfunction

    task run();
      dem_key_t keys[6];
      dem_action_t actions[6];
      dem_action_t changed;
      dem_cmd_t c;
      dem_cpl_t cpl;

      env.pool.absent_percent = 30;
      env.lkp_drv.enabled = 1'b1;
      foreach (keys[i]) begin
        keys[i] = env.rng.key();
        actions[i] = env.rng.action();
        env.pool.add(keys[i]);
      end
      env.wait_cycles(50);

      // An empty table takes the first key in way 0, slot 0
      foreach (keys[i]) begin
        c = make_cmd(DEM_OP_INSERT, keys[i], actions[i]);
        expect_status(c, DEM_ST_OK, cpl);
        if (i == 0) begin
          dem_log::check(cpl.way == 0 && cpl.slot == 0 && !cpl.stash &&
              int'(cpl.bucket) == env.model.candidate_bucket(0, keys[0]),
              $sformatf("smoke: first INSERT placed at way %0d bucket %h slot %0d", cpl.way,
              cpl.bucket, cpl.slot));
        end
      end
      c = make_cmd(DEM_OP_INSERT, keys[0], actions[1]);
      expect_status(c, DEM_ST_EXISTS, cpl);
      c = make_cmd(DEM_OP_SEARCH, keys[1]);
      expect_status(c, DEM_ST_HIT, cpl);
      dem_log::check(cpl.action == actions[1], "smoke: SEARCH returned the wrong action");
      c = make_cmd(DEM_OP_SEARCH, env.pool.absent[0]);
      expect_status(c, DEM_ST_MISS, cpl);

      changed = ~actions[2];
      c = make_cmd(DEM_OP_MODIFY, keys[2], changed);
      expect_status(c, DEM_ST_OK, cpl);
      c = make_cmd(DEM_OP_SEARCH, keys[2]);
      expect_status(c, DEM_ST_HIT, cpl);
      dem_log::check(cpl.action == changed, "smoke: SEARCH after MODIFY returned the old action");

      c = make_cmd(DEM_OP_DELETE, keys[3]);
      expect_status(c, DEM_ST_OK, cpl);
      c = make_cmd(DEM_OP_SEARCH, keys[3]);
      expect_status(c, DEM_ST_MISS, cpl);
      c = make_cmd(DEM_OP_DELETE, keys[3]);
      expect_status(c, DEM_ST_NOTFOUND, cpl);
      c = make_cmd(DEM_OP_MODIFY, keys[3], changed);
      expect_status(c, DEM_ST_NOTFOUND, cpl);
      env.wait_cycles(200);

      dem_log::check(env.lkp_mon.way_hits > 0 && env.lkp_mon.misses > 0,
          "smoke: lookups saw no hit or no miss");
      $display("smoke: %0d lookups, %0d hits, %0d misses", env.lkp_mon.results,
          env.lkp_mon.way_hits, env.lkp_mon.misses);
    endtask
  endclass

  // Constrained-random phases of commands, lookup bursts and AXI pacing,
  // with LOADPOLY and REHASH, colliding keys, full queues, learning in the
  // flow build and resets at random points. Unless queue_rehash is set, a
  // REHASH is rung only once every command before it has completed.
  class dem_test_random extends dem_test;
    bit queue_rehash;
    dem_cmd_gen gen;
    dem_phase_item phase;
    dem_reset_point reset_point;

    // Completion counts over every phase, resets included
    longint unsigned status_total[16];
    longint unsigned completions_total;
    longint unsigned doorbells_total;
    int unsigned resets;

    local int learn_profiles[$];

    function new(string name = "random", bit queue_rehash = 1'b0);
      super.new(name);
      this.queue_rehash = queue_rehash;
      max_cycles = 4_000_000;
    endfunction

    // Command mix and key sources of a phase
    function void set_mix(dem_phase_mix_e mix);
      gen.insert_weight = 40;
      gen.delete_weight = 20;
      gen.modify_weight = 15;
      gen.search_weight = 25;
      gen.loadpoly_weight = 0;
      gen.rehash_weight = 0;
      gen.badcmd_weight = 1;
      gen.fresh_percent = 25;
      gen.absent_percent = 10;
      gen.colliding_percent = 5;
      env.maker.anchor_count = 2;
      env.maker.share_percent = 70;
      case (mix)
        PHASE_INSERTS: begin
          gen.insert_weight = 70;
          gen.fresh_percent = 60;
        end
        PHASE_CROWD: begin
          gen.insert_weight = 60;
          gen.delete_weight = 10;
          gen.colliding_percent = 70;
          env.maker.anchor_count = 1;
          env.maker.share_percent = 85;
        end
        PHASE_REHASH: begin
          gen.rehash_weight = 8;
          gen.colliding_percent = 40;
          gen.badcmd_weight = 4;
          env.maker.anchor_count = 1;
          env.maker.share_percent = 85;
        end
        PHASE_CONTROL: begin
          gen.loadpoly_weight = 8;
          gen.rehash_weight = 5;
          gen.badcmd_weight = 4;
        end
        default: ;
      endcase
    endfunction

    // Counts of the epoch a reset is about to end
    function void tally();
      foreach (env.poller.status_count[i]) status_total[i] += env.poller.status_count[i];
      completions_total += env.poller.count;
      doorbells_total += env.sw.doorbells;
    endfunction

    // A read or write of an unmapped offset answers SLVERR, a read with 0
    task automatic stray_access();
      bit [11:0] addr;
      bit [31:0] value;
      bit [1:0] resp;
      do addr = 12'(env.rng.next()); while (reg_kind(addr) != REG_UNMAPPED);
      if (env.rng.percent(50)) begin
        env.sw.read(addr, value, resp);
        dem_log::check(!env.sys.rst_n || (resp == AXI_SLVERR && value == 0), $sformatf(
            "random: unmapped read of %h answered %0d with %h", addr, resp, value));
      end else begin
        env.sw.write(addr, 32'(env.rng.next()), resp);
        dem_log::check(!env.sys.rst_n || resp == AXI_SLVERR, $sformatf(
            "random: unmapped write of %h answered %0d", addr, resp));
      end
    endtask

    // Commands from gen until count are sent or traffic_stop is set
    task automatic phase_traffic(longint unsigned count);
      dem_cmd_t c;
      bit [1:0] resp;
      traffic_busy = 1'b1;
      traffic_sent = 0;
      while (!traffic_stop && traffic_sent < count) begin
        if (env.rng.percent(2)) stray_access();
        c = gen.next();
        if (c.opcode == DEM_OP_REHASH && !queue_rehash) begin
          while (env.poller.count < env.sw.doorbells && !traffic_stop) @(posedge env.sys.clk);
        end
        env.sw.submit(c, resp);
        if (resp == AXI_OKAY) traffic_sent++;
        else if (!env.sys.rst_n) break;
      end
      traffic_busy = 1'b0;
    endtask

    task automatic wait_walk_idle();
      bit [31:0] value;
      forever begin
        env.sw.read_ok(REG_STATUS, value);
        if (value[9:8] != DEM_MIG_RUNNING || !env.sys.rst_n) break;
        env.wait_cycles(200);
      end
    endtask

    // Learning under one to three profiles; lookups also come under profiles that are off
    task automatic learning_on();
      int profile;
      learn_profiles.delete();
      repeat (env.rng.range(1, 3)) begin
        profile = int'(env.rng.below(DEM_PROFILES));
        if (!(profile inside {learn_profiles})) learn_profiles.push_back(profile);
      end
      foreach (learn_profiles[i]) env.sw.set_profile(learn_profiles[i], 1'b1, env.rng.action());
      env.lkp_drv.profiles.delete();
      foreach (learn_profiles[i]) env.lkp_drv.profiles.push_back(4'(learn_profiles[i]));
      env.lkp_drv.profiles.push_back(4'(env.rng.below(DEM_PROFILES)));
      env.evt_poller.enabled = 1'b1;
    endtask

    // Learning off and its inserts settled, so a later walk start meets none
    task automatic learning_off();
      foreach (learn_profiles[i]) env.sw.write_ok(REG_LRN_PROFILE + 12'(16 * learn_profiles[i]), 32'h0);
      learn_profiles.delete();
      env.wait_cycles(SPEC_LATENCY + 64);
      env.settle(1'b0);
    endtask

    // Software stops popping completions for a while, so both queues fill,
    // and reads LEVELS meanwhile
    task automatic stall_completions(int unsigned after, int unsigned cycles);
      bit [31:0] value;
      longint unsigned start;
      env.wait_cycles(after);
      if (!traffic_busy) return;
      env.poller.pause();
      start = env.sys.cycle;
      while (env.sys.cycle - start < 64'(cycles) && env.sys.rst_n) begin
        env.sw.read_ok(REG_LEVELS, value);
        env.wait_cycles(env.rng.range(50, 200));
      end
      env.poller.enabled = 1'b1;
    endtask

    task automatic reset_at(dem_reset_point point);
      bit [31:0] value;
      int unsigned waited;
      if (point.moment == RESET_IN_WALK) begin
        waited = 0;
        do begin
          env.sw.read_ok(REG_STATUS, value);
          waited += 100;
          if (value[9:8] == DEM_MIG_IDLE) env.wait_cycles(100);
        end while (value[9:8] == DEM_MIG_IDLE && waited < 20_000 && traffic_busy);
      end
      env.wait_cycles(point.delay);
      tally();
      traffic_stop = 1'b1;
      env.reset_assert();
      env.wait_cycles(point.hold);
      while (traffic_busy) @(posedge env.sys.clk);
      traffic_stop = 1'b0;
      env.reset_release();
      if (point.moment == RESET_IN_INIT) begin
        env.wait_cycles(point.delay);
        env.reset(point.hold);
      end
      env.wait_ready();
      gen.restart();
      learn_profiles.delete();
      env.lkp_drv.profiles.delete();
      resets++;
      $display("random: reset %0d %s, held %0d cycles", resets, point.moment.name(), point.hold);
    endtask

    task run();
      int unsigned phases;
      int unsigned sent;
      longint unsigned lookups;

      phases = arg("PHASES", 6);
      gen = new(env.rng.split(10), env.pool);
      phase = new();
      phase.srandom(32'(env.rng.next()));
      phase.learn_allowed = (DEM_LEARN != 0);
      reset_point = new();
      reset_point.srandom(32'(env.rng.next()));
      reset_point.chance = arg("RESET_PERCENT", 35);
      foreach (status_total[i]) status_total[i] = 0;
      completions_total = 0;
      doorbells_total = 0;
      resets = 0;

      env.axi.use_patterns = 1'b1;
      env.poller.max_gap = 8;
      env.lkp_drv.use_bursts = 1'b1;
      env.lkp_drv.enabled = 1'b1;

      for (int index = 0; index < int'(phases); index++) begin
        if (phase.randomize() == 0) dem_log::error("random: cannot draw a phase");
        if (reset_point.randomize() == 0) dem_log::error("random: cannot draw a reset point");
        if (index == int'(phases) - 1) reset_point.enabled = 1'b0;
        set_mix(phase.mix);
        $display("random: phase %0d %s, %0d commands, learning %0d, completions held %0d cycles, reset %s",
            index, phase.mix.name(), phase.commands, phase.learning, phase.stall_cycles,
            reset_point.enabled ? reset_point.moment.name() : "none");
        if (phase.learning) begin
          gen.rehash_weight = 0;
          wait_walk_idle();
          learning_on();
        end

        // Busy from here, as the forked traffic starts only once this thread waits
        traffic_busy = 1'b1;
        fork
          phase_traffic(64'(phase.commands));
        join_none
        if (phase.stall_cycles > 0) stall_completions(phase.stall_after, phase.stall_cycles);
        if (reset_point.enabled) begin
          reset_at(reset_point);
        end else begin
          while (traffic_busy) @(posedge env.sys.clk);
          if (phase.learning) learning_off();
          env.drain();
        end
      end
      env.drain();
      env.wait_cycles(100);
      tally();

      lookups = env.lkp_mon.results;
      $display("random: %0d phases, %0d resets, %0d commands, %0d refused doorbells, %0d lookups in %0d bursts",
          phases, resets, doorbells_total, env.sw.refused, lookups, env.lkp_drv.bursts);
      $display("random: OK %0d, EXISTS %0d, STASHED %0d, FULL %0d, NOTFOUND %0d, HIT %0d, MISS %0d",
          status_total[DEM_ST_OK], status_total[DEM_ST_EXISTS], status_total[DEM_ST_STASHED],
          status_total[DEM_ST_FULL], status_total[DEM_ST_NOTFOUND], status_total[DEM_ST_HIT],
          status_total[DEM_ST_MISS]);
      $display("random: BUSY %0d, STASHFULL %0d, BADCMD %0d, BADARG %0d; %0d learn events",
          status_total[DEM_ST_BUSY], status_total[DEM_ST_STASHFULL], status_total[DEM_ST_BADCMD],
          status_total[DEM_ST_BADARG], env.evt_poller.count);
      $display("random: %0d AXI responses, %0d held back; %0d coverage samples",
          env.axi_mon.write_responses + env.axi_mon.read_responses,
          env.axi_mon.stalled_responses, env.cov.samples);
      dem_log::check(env.poller.count == env.sw.doorbells, $sformatf(
          "random: %0d completions for %0d doorbells since the last reset", env.poller.count,
          env.sw.doorbells));
      dem_log::check(gen.failures == 0, "random: the generator failed to draw");
      dem_log::check(status_total[DEM_ST_OK] > 0 && status_total[DEM_ST_EXISTS] > 0 &&
          status_total[DEM_ST_NOTFOUND] > 0 && status_total[DEM_ST_HIT] > 0 &&
          status_total[DEM_ST_MISS] > 0, "random: some status never came up");
      dem_log::check(env.axi_mon.stalled_responses > 0 && env.lkp_drv.bursts > 1,
          "random: no AXI back-pressure or a single lookup burst");
    endtask
  endclass

  // Descriptor with a bad argument
  class dem_bad_arg;
    rand bit rehash;
    rand int way;
    rand int to;
    rand int degree;

    constraint c_fields {
      way inside {[0 : 7]};
      to inside {[0 : 7]};
      degree inside {[0 : 63]};
    }

    constraint c_bad {
      if (rehash) {
        way >= DEM_WAYS || to >= DEM_WAYS || way == to || way == DEM_WAYS - 1 || to != DEM_WAYS - 1;
      } else {
        way >= DEM_WAYS || degree < DEM_MIN_DEGREE || degree > DEM_CRC_BITS;
      }
    }
  endclass

  // Refused commands, unmapped addresses, a full command queue and the interrupt
  class dem_test_errors extends dem_test;
    function new();
      super.new("errors");
      max_cycles = 200_000;
    endfunction

    task check_irq(bit expected, string what);
      env.wait_cycles(2);
      dem_log::check(env.sys.irq === expected, $sformatf("errors: irq is %b %s", env.sys.irq,
          what));
    endtask

    task run();
      bit [31:0] value;
      bit [31:0] data;
      bit [3:0] strb;
      bit [1:0] resp;
      bit [11:0] addr;
      bit [11:0] unmapped[$];
      bit [11:0] writable[$];
      bit [31:0] rw_value[bit [11:0]];
      longint unsigned accepted;
      longint unsigned refusals;
      int unsigned waits;
      longint unsigned count_start;
      dem_cmd_t c;
      dem_cpl_t cpl;
      dem_bad_arg bad;

      env.axi.set_pace(2, 70);

      // Every word address: unmapped ones answer SLVERR and read 0
      for (int word = 0; word < 1024; word++) begin
        addr = 12'(4 * word);
        env.sw.read(addr, value, resp);
        if (reg_kind(addr) == REG_UNMAPPED) begin
          unmapped.push_back(addr);
          dem_log::check(resp == AXI_SLVERR && value == 0,
              $sformatf("errors: unmapped read of %h answered %0d with %h", addr, resp, value));
        end else begin
          dem_log::check(resp == AXI_OKAY, $sformatf("errors: read of %h answered %0d", addr,
              resp));
          if (reg_kind(addr) == REG_WO) begin
            dem_log::check(value == 0, $sformatf("errors: write-only %h read %h", addr, value));
          end
          if (reg_kind(addr) == REG_RW && addr != REG_IRQ_ENABLE) writable.push_back(addr);
        end
      end
      // Address bits [1:0] are ignored
      env.sw.read(REG_ID | 12'h3, value, resp);
      dem_log::check(resp == AXI_OKAY && value == TB_ID_VALUE, "errors: ID at offset 3 differs");

      // Byte strobes on read-write registers, all 0 after reset
      foreach (writable[i]) begin
        data = 32'(env.rng.next());
        strb = 4'(env.rng.below(16));
        env.sw.write_strobed(writable[i], data, strb, resp);
        dem_log::check(resp == AXI_OKAY, $sformatf("errors: write of %h answered %0d", writable[i],
            resp));
        rw_value[writable[i]] = data & strobe_mask(strb) & reg_mask(writable[i]);
      end

      // Unmapped writes answer SLVERR and change nothing
      for (int i = 0; i < 40; i++) begin
        addr = unmapped[env.rng.below(unmapped.size())];
        env.sw.write(addr, 32'(env.rng.next()), resp);
        dem_log::check(resp == AXI_SLVERR, $sformatf("errors: unmapped write of %h answered %0d",
            addr, resp));
      end

      // Read-only registers ignore writes
      env.sw.write_ok(REG_ID, 32'h1234_5678);
      env.sw.write_ok(REG_BUILD, 32'hFFFF_FFFF);
      env.sw.write_ok(REG_SEQ, 32'h0000_FFFF);
      env.sw.read_ok(REG_ID, value);
      dem_log::check(value == TB_ID_VALUE, $sformatf("errors: ID reads %h", value));
      env.sw.read_ok(REG_BUILD, value);
      dem_log::check(value == BUILD_VALUE, $sformatf("errors: BUILD reads %h, expected %h", value,
          BUILD_VALUE));
      env.sw.read_ok(REG_GEOMETRY, value);
      dem_log::check(value == GEOMETRY_VALUE, $sformatf("errors: GEOMETRY reads %h, expected %h",
          value, GEOMETRY_VALUE));
      env.sw.read_ok(REG_SEQ, value);
      dem_log::check(value == 0, $sformatf("errors: SEQ reads %h", value));

      foreach (writable[i]) begin
        env.sw.read_ok(writable[i], value);
        dem_log::check(value == rw_value[writable[i]], $sformatf("errors: %h reads %h, expected %h",
            writable[i], value, rw_value[writable[i]]));
      end

      // Learning stays off
      for (int p = 0; p < DEM_PROFILES; p++) begin
        if (DEM_LEARN != 0) env.sw.write_ok(REG_LRN_PROFILE + 12'(16 * p), 32'h0);
      end

      // No error yet, and nothing raised without enables
      env.sw.read_ok(REG_IRQ_STATUS, value);
      dem_log::check(value == 0, $sformatf("errors: IRQ_STATUS reads %h before any error", value));

      // Unknown opcodes
      for (int op = 0; op < 16; op++) begin
        if (op >= DEM_OP_SEARCH && op <= DEM_OP_REHASH) continue;
        c = make_cmd(4'(op), env.rng.key(), env.rng.action());
        expect_status(c, DEM_ST_BADCMD, cpl);
        dem_log::check(cpl.seq == 0, "errors: BADCMD took a sequence number");
      end

      // Bad arguments
      bad = new();
      for (int i = 0; i < 16; i++) begin
        if (bad.randomize() == 0) dem_log::error("errors: cannot draw a bad argument");
        if (bad.rehash) begin
          c = make_rehash(bad.way, bad.to);
        end else begin
          c = make_loadpoly(bad.way, bad.degree, 32'(env.rng.next()), 32'(env.rng.next()),
                            32'(env.rng.next()), env.rng.percent(50));
        end
        expect_status(c, DEM_ST_BADARG, cpl);
      end
      c = make_loadpoly(DEM_WAYS - 1, DEM_MIN_DEGREE - 1, 32'h04C1_1DB7, 0, 0, 1'b0);
      expect_status(c, DEM_ST_BADARG, cpl);
      c = make_loadpoly(DEM_WAYS - 1, DEM_CRC_BITS + 1, 32'h04C1_1DB7, 0, 0, 1'b0);
      expect_status(c, DEM_ST_BADARG, cpl);
      c = make_rehash(1, 1);
      expect_status(c, DEM_ST_BADARG, cpl);
      c = make_rehash(DEM_WAYS - 1, 0);
      expect_status(c, DEM_ST_BADARG, cpl);
      c = make_rehash(0, 1);
      expect_status(c, DEM_ST_BADARG, cpl);
      c = make_loadpoly(0, 32, 32'h04C1_1DB7, 0, 0, 1'b0);
      expect_status(c, DEM_ST_BUSY, cpl);
      env.sw.read_ok(REG_SEQ, value);
      dem_log::check(value == 1, $sformatf("errors: SEQ reads %h after one BUSY", value));

      // Error bit: sticky, W1C, and irq only with its enable
      env.sw.read_ok(REG_IRQ_STATUS, value);
      dem_log::check(value == IRQ_ERROR, $sformatf("errors: IRQ_STATUS reads %h", value));
      check_irq(1'b0, "with no enable");
      env.sw.write_ok(REG_IRQ_STATUS, ~IRQ_ERROR);
      env.sw.read_ok(REG_IRQ_STATUS, value);
      dem_log::check(value == IRQ_ERROR, "errors: error bit cleared by a write of 0");
      env.sw.write_ok(REG_IRQ_ENABLE, IRQ_ERROR);
      check_irq(1'b1, "with the error bit and its enable set");
      env.sw.write_strobed(REG_IRQ_STATUS, IRQ_ERROR, 4'b1110, resp);
      env.sw.read_ok(REG_IRQ_STATUS, value);
      dem_log::check(value == IRQ_ERROR, "errors: error bit cleared with its byte strobe low");
      env.sw.write_ok(REG_IRQ_STATUS, IRQ_ERROR);
      env.sw.read_ok(REG_IRQ_STATUS, value);
      dem_log::check(value == 0, $sformatf("errors: IRQ_STATUS reads %h after W1C", value));
      check_irq(1'b0, "after the error bit was cleared");

      // Completion interrupt
      env.poller.enabled = 1'b0;
      while (env.poller.busy) @(posedge env.sys.clk);
      env.sw.write_ok(REG_IRQ_ENABLE, IRQ_CPL);
      check_irq(1'b0, "with the completion queue empty");
      c = make_cmd(DEM_OP_SEARCH, env.rng.key());
      c.tag = env.sw.new_tag();
      env.sw.submit_as(c, resp);
      env.wait_cycles(64);
      env.sw.read_ok(REG_IRQ_STATUS, value);
      dem_log::check(value == IRQ_CPL, $sformatf("errors: IRQ_STATUS reads %h with a completion",
          value));
      check_irq(1'b1, "with a completion waiting");
      env.sw.write_ok(REG_IRQ_STATUS, IRQ_CPL);
      env.sw.read_ok(REG_IRQ_STATUS, value);
      dem_log::check(value == IRQ_CPL, "errors: completion bit cleared by a write");
      env.poller.enabled = 1'b1;
      env.drain();
      check_irq(1'b0, "after the completion queue emptied");

      // Fill both queues with polling off. The queues hold DEM_CPLQ_DEPTH
      // completions and DEM_CMDQ_DEPTH commands, and the next doorbell is
      // refused once the update engine has run all it can.
      env.poller.enabled = 1'b0;
      while (env.poller.busy) @(posedge env.sys.clk);
      env.sw.write_ok(REG_IRQ_ENABLE, IRQ_ERROR);
      env.sw.retry_refused = 1'b0;
      count_start = env.poller.count;
      accepted = 0;
      refusals = 0;
      waits = 0;
      c = make_cmd(DEM_OP_SEARCH, env.rng.key());
      while (waits < 2) begin
        env.sw.submit(c, resp);
        if (resp == AXI_OKAY) begin
          accepted++;
          waits = 0;
        end else begin
          refusals++;
          waits++;
          env.wait_cycles(400);
        end
      end
      env.sw.retry_refused = 1'b1;
      dem_log::check(accepted == QUEUE_ENTRIES,
          $sformatf("errors: %0d doorbells taken before the queues were full", accepted));
      env.sw.read_ok(REG_LEVELS, value);
      dem_log::check(value[3:0] == 4'(DEM_CMDQ_DEPTH) && value[11:8] == 4'(DEM_CPLQ_DEPTH),
          $sformatf("errors: LEVELS reads %h with both queues full", value));
      env.sw.read_ok(REG_CNT_REFUSED, value);
      dem_log::check(64'(value) == refusals,
          $sformatf("errors: CNT_REFUSED reads %0d after %0d refusals", value, refusals));
      env.sw.read_ok(REG_IRQ_STATUS, value);
      dem_log::check(value == (IRQ_ERROR | IRQ_CPL),
          $sformatf("errors: IRQ_STATUS reads %h after a refused doorbell", value));
      check_irq(1'b1, "after a refused doorbell");
      env.poller.enabled = 1'b1;
      env.drain();
      dem_log::check(env.poller.count - count_start == accepted,
          $sformatf("errors: %0d completions for %0d doorbells taken", env.poller.count -
          count_start, accepted));
      $display("errors: %0d unmapped words, queues took %0d commands, %0d doorbells refused",
          unmapped.size(), accepted, refusals);
    endtask
  endclass

  // Reset under traffic and during a walk, then accesses in the first cycle after it
  class dem_test_reset extends dem_test;
    function new();
      super.new("reset");
      max_cycles = 400_000;
    endfunction

    // Edges after rst_n rose at which each ready was first seen high
    int aw_edge;
    int ar_edge;
    int lkp_edge;
    bit watching;

    // Samples the ports on the edges after rst_n rises: nothing accepted while
    // the internal reset holds, AXI answering from the first cycle after it
    task watch_release();
      int edge_count;
      aw_edge = -1;
      ar_edge = -1;
      lkp_edge = -1;
      edge_count = 0;
      watching = 1'b1;
      while (lkp_edge < 0 && edge_count < DEM_BUCKETS + 4096) begin
        @(posedge env.sys.clk);
        edge_count++;
        if (env.axi.vif.awready === 1'b1 && aw_edge < 0) aw_edge = edge_count;
        if (env.axi.vif.arready === 1'b1 && ar_edge < 0) ar_edge = edge_count;
        if (env.lkp_drv.vif.ready === 1'b1) lkp_edge = edge_count;
      end
      watching = 1'b0;
    endtask

    task run();
      dem_cmd_gen gen;
      dem_key_t old_keys[$];
      dem_cmd_t c;
      dem_cpl_t cpl;
      bit [31:0] value;
      bit [31:0] poly_value;
      bit [1:0] read_resp;
      bit [1:0] write_resp;
      bit [31:0] id_value;
      longint unsigned hits_before;

      gen = new(env.rng.split(11), env.pool);
      env.pool.absent_percent = 20;
      env.lkp_drv.enabled = 1'b1;
      env.axi.set_pace(2, 70);

      for (int round = 0; round < 2; round++) begin
        // Traffic with a walk running
        for (int i = 0; i < 40; i++) gen.add(env.rng.key());
        for (int i = 0; i < 40; i++) begin
          c = make_cmd(DEM_OP_INSERT, gen.universe[i], env.rng.action());
          env.sw.submit(c, write_resp);
        end
        c = make_loadpoly(DEM_WAYS - 1, 32, 32'h04C1_1DB7, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1'b0);
        expect_status(c, DEM_ST_OK, cpl);
        c = make_rehash(0, DEM_WAYS - 1);
        env.sw.submit(c, write_resp);
        fork
          traffic(gen, 1_000_000);
        join_none
        do begin
          env.sw.read_ok(REG_STATUS, value);
        end while (value[9:8] != DEM_MIG_RUNNING);
        env.wait_cycles(env.rng.range(100, 2000));
        foreach (gen.universe[i]) old_keys.push_back(gen.universe[i]);

        // Reset in mid-traffic
        traffic_stop = 1'b1;
        env.reset_assert();
        env.wait_cycles(env.rng.range(1, 20));
        while (traffic_busy) @(posedge env.sys.clk);
        traffic_stop = 1'b0;
        env.axi.set_pace(0, 100);
        env.reset_release();

        // Accesses offered in the first cycle after rst_n rises
        poly_value = 32'(env.rng.next());
        fork
          watch_release();
        join_none
        fork
          env.sw.read(REG_ID, id_value, read_resp);
          env.sw.write(REG_DESC_POLY, poly_value, write_resp);
        join
        dem_log::check(aw_edge == 3 && ar_edge == 3,
            $sformatf("reset: AXI ready first at edge %0d (AW) and %0d (AR) after rst_n rose",
            aw_edge, ar_edge));
        dem_log::check(read_resp == AXI_OKAY && id_value == TB_ID_VALUE,
            $sformatf("reset: first read of ID answered %0d with %h", read_resp, id_value));
        dem_log::check(write_resp == AXI_OKAY, "reset: first write not OKAY");

        // Reset values while the table initialises
        check_reset_values(poly_value);
        while (watching) @(posedge env.sys.clk);
        dem_log::check(lkp_edge == DEM_BUCKETS + 5,
            $sformatf("reset: lkp_ready first high at edge %0d after rst_n rose, expected edge 2^B + 5 (%0d)",
            lkp_edge, DEM_BUCKETS + 5));
        $display("reset: round %0d, AXI ready at edge %0d, lkp_ready at edge %0d after rst_n rose",
            round, aw_edge, lkp_edge);
        env.sw.read_ok(REG_STATUS, value);
        dem_log::check(value == (STATUS_RESET_VALUE | STATUS_TABLE_READY),
            $sformatf("reset: STATUS reads %h once the table is ready", value));

        // The table is empty
        hits_before = env.lkp_mon.way_hits + env.lkp_mon.stash_hits;
        env.wait_cycles(500);
        for (int i = 0; i < 4; i++) begin
          c = make_cmd(DEM_OP_SEARCH, old_keys[env.rng.below(old_keys.size())]);
          expect_status(c, DEM_ST_MISS, cpl);
        end
        dem_log::check(env.lkp_mon.way_hits + env.lkp_mon.stash_hits == hits_before,
            "reset: a lookup hit after reset before any insert");

        // Default roles and configurations: the first key lands in way 0
        gen.universe.delete();
        c = make_cmd(DEM_OP_INSERT, env.rng.key(), env.rng.action());
        expect_status(c, DEM_ST_OK, cpl);
        dem_log::check(cpl.way == 0 && int'(cpl.bucket) == env.model.candidate_bucket(0, c.key),
            "reset: first INSERT after reset not in its way 0 bucket");
        gen.add(c.key);
        env.axi.set_pace(2, 70);
      end

      // Reset during table initialisation
      env.reset(3);
      env.wait_cycles(DEM_BUCKETS / 2);
      env.reset(5);
      env.wait_ready();
      c = make_cmd(DEM_OP_SEARCH, old_keys[0]);
      expect_status(c, DEM_ST_MISS, cpl);
      env.wait_cycles(200);
    endtask

    task check_reset_values(bit [31:0] poly_value);
      bit [31:0] value;
      bit [31:0] expected;
      bit [11:0] addrs[$];
      addrs = '{
          REG_ID,
          REG_BUILD,
          REG_GEOMETRY,
          REG_STATUS,
          REG_LEVELS,
          REG_IRQ_STATUS,
          REG_IRQ_ENABLE,
          REG_CNT_LOOKUP,
          REG_CNT_HIT,
          REG_CNT_MISS,
          REG_CNT_REFUSED,
          REG_SEQ,
          REG_DESC_OP,
          REG_DESC_ARG,
          REG_DESC_POLY,
          REG_DESC_INIT,
          REG_DESC_XOROUT,
          REG_CPL_INFO,
          REG_CPL_SEQ,
          REG_CPL_LOC,
          REG_CPL_MOVES
      };
      for (int n = 0; n < DEM_ACTION_WORDS; n++) begin
        addrs.push_back(REG_DESC_ACTION + 12'(4 * n));
        addrs.push_back(REG_CPL_ACTION + 12'(4 * n));
      end
      for (int n = 0; n < DEM_KEY_WORDS; n++) addrs.push_back(REG_DESC_KEY + 12'(4 * n));
      if (DEM_LEARN != 0) begin
        for (int p = 0; p < DEM_PROFILES; p++) begin
          for (int n = 0; n <= DEM_ACTION_WORDS; n++)
          addrs.push_back(REG_LRN_PROFILE + 12'(16 * p + 4 * n));
        end
        addrs.push_back(REG_EVT_INFO);
        addrs.push_back(REG_EVT_SEQ);
        addrs.push_back(REG_EVT_LOC);
        addrs.push_back(REG_CNT_LRN_CAM_DROP);
        addrs.push_back(REG_CNT_LRN_EVT_DROP);
        for (int n = 0; n < DEM_KEY_WORDS; n++) addrs.push_back(REG_EVT_KEY + 12'(4 * n));
      end
      foreach (addrs[i]) begin
        env.sw.read_ok(addrs[i], value);
        case (addrs[i])
          REG_ID: expected = TB_ID_VALUE;
          REG_BUILD: expected = BUILD_VALUE;
          REG_GEOMETRY: expected = GEOMETRY_VALUE;
          REG_STATUS: expected = STATUS_RESET_VALUE;
          REG_DESC_POLY: expected = poly_value;
          default: expected = 0;
        endcase
        dem_log::check(value == expected,
            $sformatf("reset: register %h reads %h during table init, expected %h", addrs[i], value,
            expected));
      end
    endtask
  endclass

  // Lookup rate with commands pending continuously, then with none
  class dem_test_rate extends dem_test;
    function new();
      super.new("rate");
      max_cycles = 1_500_000;
    endfunction

    // INSERT, MODIFY and DELETE of each key in turn. Each takes two slots and
    // stages in a few writes, so the command queue stays full.
    task automatic cycle_keys(dem_key_t keys[$]);
      dem_cmd_t c;
      bit [1:0] resp;
      bit [DEM_OPCODE_BITS-1:0] ops[3];
      int unsigned index;
      ops = '{DEM_OP_INSERT, DEM_OP_MODIFY, DEM_OP_DELETE};
      traffic_busy = 1'b1;
      traffic_sent = 0;
      index = 0;
      while (!traffic_stop) begin
        c = make_cmd(ops[index%3], keys[(index/3)%keys.size()],
                     dem_action_t'(env.rng.next() & 64'hFFFF_FFFF));
        env.sw.submit(c, resp);
        if (resp == AXI_OKAY) traffic_sent++;
        index++;
      end
      traffic_busy = 1'b0;
    endtask

    task run();
      dem_key_t keys[$];
      dem_key_t base;
      bit [63:0] low_word;
      longint unsigned lookups;
      int unsigned samples;
      int unsigned empty_samples;
      longint unsigned busy_cycles;
      longint unsigned busy_stalls;
      int busy_min;
      bit [31:0] value;

      lookups = 64'(arg("LOOKUPS", 200_000));
      env.axi.set_pace(0, 100);
      env.poller.max_gap = 0;
      env.poller.read_all = 1'b0;
      env.sw.backoff_max = 2;
      env.pool.absent_percent = 30;
      env.lkp_drv.valid_percent = 100;
      env.lkp_drv.enabled = 1'b1;

      // Keys that differ in their low word keep staging to a few writes
      base = env.rng.key();
      for (int i = 0; i < 16; i++) begin
        low_word = env.rng.next() & 64'hFFFF_FFFF;
        keys.push_back(base ^ dem_key_t'(low_word));
        env.pool.add(keys[i]);
      end

      // Commands pending: the queue is filled before measuring
      fork
        cycle_keys(keys);
      join_none
      do begin
        env.sw.read_ok(REG_LEVELS, value);
      end while (value[3:0] < 4);
      env.lkp_mon.start_measure(lookups);
      samples = 0;
      empty_samples = 0;
      while (env.lkp_mon.measuring) begin
        env.sw.read_ok(REG_LEVELS, value);
        if (env.lkp_mon.measuring) begin
          samples++;
          if (value[3:0] == 0) empty_samples++;
        end
        env.wait_cycles(env.rng.range(16, 64));
      end
      busy_min = env.lkp_mon.window_min;
      busy_cycles = env.lkp_mon.measure_cycles;
      busy_stalls = env.lkp_mon.measure_stalls;
      stop_traffic();
      env.drain();

      $display("rate: commands pending: %0d lookups, %0d cycles, %0d slots taken, min %0d per 16 cycles",
          lookups, busy_cycles, busy_stalls, busy_min);
      dem_log::check(busy_min >= 15,
          $sformatf("rate: a 16-cycle window accepted %0d lookups with commands pending",
          busy_min));
      dem_log::check(empty_samples == 0,
          $sformatf("rate: the command queue was empty in %0d of %0d samples", empty_samples,
          samples));
      dem_log::check(busy_stalls > 0, "rate: no slot was taken with commands pending");

      // Nothing pending
      env.wait_cycles(64);
      env.sw.read_ok(REG_LEVELS, value);
      dem_log::check(value[3:0] == 0, "rate: commands left in the queue");
      env.lkp_mon.start_measure(lookups);
      while (env.lkp_mon.measuring) env.wait_cycles(1000);
      $display("rate: no commands: %0d lookups, %0d cycles, min %0d per 16 cycles", lookups,
          env.lkp_mon.measure_cycles, env.lkp_mon.window_min);
      dem_log::check(env.lkp_mon.measure_cycles == lookups,
          $sformatf("rate: %0d lookups took %0d cycles with no commands", lookups,
          env.lkp_mon.measure_cycles));
    endtask
  endclass

  // Fixed latency for way hits, stash hits, misses and false digest matches
  class dem_test_latency extends dem_test;
    function new();
      super.new("latency");
      max_cycles = 300_000;
    endfunction

    task run();
      dem_crafted_t lines[$];
      dem_key_t missing;
      dem_key_t base;
      dem_key_t key;
      dem_key_t stash_keys[$];
      dem_collider collider;
      dem_cmd_gen gen;
      dem_cmd_t c;
      dem_cpl_t cpl;
      int unsigned cycles;
      int unsigned false_misses;
      bit [1:0] resp;

      cycles = arg("CYCLES", 20_000);
      env.pool.absent_percent = 20;
      env.lkp_drv.enabled = 1'b1;

      // Missing key whose digest sits in all four candidate buckets
      read_crafted(crafted_path(), "collide", lines);
      foreach (lines[i]) if (lines[i].op == "miss") missing = lines[i].key;
      env.lkp_mon.add_watch(missing);
      env.pool.focus.push_back(missing);
      env.pool.focus_percent = 20;
      apply_crafted(lines, 20);

      // Keys equal in bucket and digest in every active way: four fill the
      // candidate buckets and the rest go to the stash
      collider = new(env.model, (1 << (DEM_WAYS - 1)) - 1);
      base = env.rng.key();
      stash_keys.push_back(base);
      while (stash_keys.size() < 10) begin
        key = collider.key(base, env.rng);
        if (!(key inside {stash_keys})) stash_keys.push_back(key);
      end
      foreach (stash_keys[i]) begin
        env.pool.add(stash_keys[i]);
        c = make_cmd(DEM_OP_INSERT, stash_keys[i], env.rng.action());
        expect_status(c, (i < DEM_WAYS - 1) ? DEM_ST_OK : DEM_ST_STASHED, cpl);
        if (i < DEM_WAYS - 1) begin
          dem_log::check(cpl.way == 3'(i), $sformatf("latency: colliding key %0d placed in way %0d",
              i, cpl.way));
        end
      end

      // Ordinary keys, then lookups with commands running
      gen = new(env.rng.split(13), env.pool);
      gen.fresh_percent = 50;
      for (int i = 0; i < 40; i++) begin
        c = make_cmd(DEM_OP_INSERT, env.rng.key(), env.rng.action());
        gen.add(c.key);
        env.sw.submit(c, resp);
      end
      fork
        traffic(gen, 200);
      join_none
      env.wait_cycles(cycles);
      stop_traffic();

      $display("latency: %0d results, latency %0d to %0d cycles (specified %0d)",
          env.lkp_mon.results, env.lkp_mon.latency_min, env.lkp_mon.latency_max, SPEC_LATENCY);
      false_misses = env.lkp_mon.watched(missing, dem_lkp_monitor::OUTCOME_MISS);
      $display("latency: %0d way hits, %0d stash hits, %0d misses (%0d false digest)",
          env.lkp_mon.way_hits, env.lkp_mon.stash_hits, env.lkp_mon.misses, false_misses);
      dem_log::check(env.lkp_mon.latency_min == SPEC_LATENCY &&
          env.lkp_mon.latency_max == SPEC_LATENCY, "latency: latency differs from the specified one");
      dem_log::check(env.lkp_mon.latency_max <= LATENCY_LIMIT, "latency: above the limit");
      dem_log::check(env.lkp_mon.way_hits > 0 && env.lkp_mon.stash_hits > 0 &&
          env.lkp_mon.misses > 0, "latency: a kind of result never came up");
      dem_log::check(false_misses > 0, "latency: the missing key was never looked up");
      for (int outcome = 0; outcome < dem_lkp_monitor::OUTCOME_MISS; outcome++) begin
        dem_log::check(env.lkp_mon.watched(missing, outcome) == 0, "latency: the missing key hit");
      end
    endtask
  endclass

  // Random distinct keys until the first FULL
  class dem_test_occupancy extends dem_test;
    function new();
      super.new("occupancy_dr4");
      max_cycles = 8_000_000;
    endfunction

    task run();
      dem_cmd_t c;
      bit [1:0] resp;
      bit seen[dem_key_t];
      int unsigned placed;
      int unsigned stashed;
      int unsigned first_full;
      int unsigned capacity;
      int unsigned used;
      real fraction;

      env.axi.set_pace(0, 100);
      env.poller.max_gap  = 0;
      env.poller.read_all = 1'b0;
      env.lkp_drv.enabled = 1'b0;

      // Keep the queues busy without refusals
      while (env.poller.status_count[DEM_ST_FULL] == 0) begin
        while (env.sw.doorbells - env.poller.count >= QUEUE_ENTRIES - 2 &&
               env.poller.status_count[DEM_ST_FULL] == 0) begin
          @(posedge env.sys.clk);
        end
        if (env.poller.status_count[DEM_ST_FULL] != 0) break;
        c = make_cmd(DEM_OP_INSERT, env.rng.key(), env.rng.action());
        if (seen.exists(c.key)) continue;
        seen[c.key] = 1'b1;
        env.sw.submit(c, resp);
      end
      env.drain();

      // Placements before the first FULL, in completion order
      placed = 0;
      stashed = 0;
      first_full = 0;
      foreach (env.poller.received[i]) begin
        if (env.poller.received[i].status == DEM_ST_FULL) begin
          first_full = i + 1;
          break;
        end
        if (env.poller.received[i].status == DEM_ST_OK) placed++;
        else if (env.poller.received[i].status == DEM_ST_STASHED) stashed++;
      end
      env.model.occupancy(used, capacity);
      fraction = real'(placed) / real'(capacity);
      $display("occupancy_dr4: first FULL at INSERT %0d, %0d of %0d slots (%.2f%%), %0d stashed",
          first_full, placed, capacity, 100.0 * fraction, stashed);
      dem_log::check(fraction >= 0.90, $sformatf("occupancy_dr4: %.2f%% filled, below 90%%",
          100.0 * fraction));
      dem_log::check(stashed == DEM_STASH_ENTRIES,
          $sformatf("occupancy_dr4: %0d keys stashed before the first FULL", stashed));
    endtask
  endclass

  // Delete and reinsert into another way with lookups of the key every cycle
  class dem_test_delete_reinsert extends dem_test;
    function new();
      super.new("delete_reinsert");
      max_cycles = 200_000;
    endfunction

    task run();
      dem_crafted_t lines[$];
      dem_key_t moved;
      int first_way;
      int last_way;
      int unsigned first_hits;
      int unsigned last_hits;
      int unsigned misses;
      int unsigned rounds;
      dem_cmd_t c;
      dem_cpl_t cpl;

      rounds = arg("ROUNDS", 3);
      read_crafted(crafted_path(), "reinsert", lines);
      foreach (lines[i]) if (lines[i].op == "delete") moved = lines[i].key;
      first_way = -1;
      last_way  = -1;
      foreach (lines[i]) begin
        if (lines[i].key == moved && lines[i].op == "insert") begin
          if (first_way < 0) first_way = lines[i].way;
          last_way = lines[i].way;
        end
      end
      dem_log::check(first_way >= 0 && last_way != first_way,
          "delete_reinsert: the file moves no key");
      env.lkp_mon.add_watch(moved);
      env.pool.absent_percent = 10;
      env.pool.focus.push_back(moved);
      env.pool.focus_percent = 60;
      env.lkp_drv.enabled = 1'b1;

      for (int round = 0; round < int'(rounds); round++) begin
        if (round > 0) begin
          env.reset(env.rng.range(2, 10));
          env.wait_ready();
        end
        env.wait_cycles(env.rng.range(0, 40));
        apply_crafted(lines, 40);

        // Out and back in again at the same place
        c = make_cmd(DEM_OP_DELETE, moved);
        expect_status(c, DEM_ST_OK, cpl);
        c = make_cmd(DEM_OP_INSERT, moved, env.rng.action());
        expect_status(c, DEM_ST_OK, cpl);
        dem_log::check(cpl.way == 3'(last_way), "delete_reinsert: second reinsert moved the key");
        env.wait_cycles(100);
      end

      first_hits = env.lkp_mon.watched(moved, first_way);
      misses = env.lkp_mon.watched(moved, dem_lkp_monitor::OUTCOME_MISS);
      last_hits = env.lkp_mon.watched(moved, last_way);
      $display("delete_reinsert: moved key: %0d hits in way %0d, %0d misses, %0d hits in way %0d",
          first_hits, first_way, misses, last_hits, last_way);
      dem_log::check(first_hits > 0 && misses > 0 && last_hits > 0,
          "delete_reinsert: the moved key was not seen in each state");
    endtask
  endclass

  // Commands, moves and lookups ordered by sequence number during a REHASH
  class dem_test_seq_order extends dem_test;
    function new();
      super.new("seq_order_dr7");
      max_cycles = 3_000_000;
    endfunction

    task run();
      dem_cmd_gen gen;
      dem_cmd_t c;
      dem_cmd_t rehash;
      dem_cpl_t cpl;
      bit [1:0] resp;
      bit [31:0] value;
      bit ok;
      int unsigned fill;
      int unsigned config_pick;
      int unsigned moves_before;

      fill = arg("FILL", (DEM_WAYS - 1) * DEM_BUCKETS * DEM_SLOTS / 4);
      gen = new(env.rng.split(14), env.pool);
      gen.fresh_percent = 40;
      env.axi.set_pace(1, 80);
      env.pool.absent_percent = 15;
      env.lkp_drv.enabled = 1'b1;

      // A quarter of the active slots by default
      for (int i = 0; i < int'(fill); i++) begin
        c = make_cmd(DEM_OP_INSERT, env.rng.key(), env.rng.action());
        gen.add(c.key);
        env.sw.submit(c, resp);
      end
      env.drain();
      $display("seq_order_dr7: %0d keys in the table, %0d in way 0", env.model.entries(),
          env.model.way_count(0));

      // New configuration in the spare
      config_pick = env.rng.below(3);
      case (config_pick)
        0: c = make_loadpoly(DEM_WAYS - 1, 32, 32'h04C1_1DB7, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1'b0);
        1: c = make_loadpoly(DEM_WAYS - 1, 30, 32'h2030_B9C7, 32'h3FFF_FFFF, 32'h3FFF_FFFF, 1'b0);
        default:
        c = make_loadpoly(DEM_WAYS - 1, 32, 32'h741B_8CD7, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1'b1);
      endcase
      expect_status(c, DEM_ST_OK, cpl);

      // Walk with traffic, about one command for every two moves
      moves_before = env.sb.moves_replayed;
      traffic_gap  = 160;
      fork
        traffic(gen, 64'hFFFF_FFFF_FFFF);
      join_none
      rehash = make_rehash(0, DEM_WAYS - 1);
      rehash.tag = env.sw.new_tag();
      env.poller.want(rehash.tag);
      env.sw.submit_as(rehash, resp);
      dem_log::check(resp == AXI_OKAY, "seq_order_dr7: REHASH doorbell refused");
      do begin
        env.sw.read_ok(REG_STATUS, value);
      end while (value[9:8] != DEM_MIG_RUNNING);
      env.wait_cycles(env.rng.range(200, 2000));

      // Refused while the walk runs
      c = make_rehash(0, DEM_WAYS - 1);
      expect_status(c, DEM_ST_BUSY, cpl);
      c = make_loadpoly(DEM_WAYS - 1, 32, 32'h04C1_1DB7, 0, 0, 1'b0);
      expect_status(c, DEM_ST_BUSY, cpl);
      c = make_rehash(1, DEM_WAYS - 1);
      expect_status(c, DEM_ST_BUSY, cpl);

      env.poller.wait_tag(rehash.tag, cpl, ok);
      stop_traffic();
      env.drain();
      $display("seq_order_dr7: configuration %0d, REHASH %s, %0d moves, %0d commands in the walk",
          config_pick, status_name(cpl.status), cpl.moves, traffic_sent);
      dem_log::check(ok && cpl.status == DEM_ST_OK, "seq_order_dr7: REHASH did not finish with OK");
      dem_log::check(cpl.moves > 0 && env.sb.moves_replayed - moves_before == cpl.moves,
          $sformatf("seq_order_dr7: %0d moves reported, %0d replayed", cpl.moves,
          env.sb.moves_replayed - moves_before));
      env.sw.read_ok(REG_STATUS, value);
      dem_log::check(value[6:4] == 0 && value[9:8] == DEM_MIG_IDLE,
          $sformatf("seq_order_dr7: STATUS reads %h after the walk", value));

      // Traffic under the new roles
      fork
        traffic(gen, 200);
      join_none
      env.wait_cycles(3000);
      stop_traffic();
    endtask
  endclass

  // Migration and learning tests
  `include "dem_tests_mig.svh"
  `include "dem_tests_learn.svh"
  `include "dem_tests_meet.svh"
  `include "dem_tests_cov.svh"

  function automatic dem_test make_test(string name);
    dem_test_smoke smoke;
    dem_test_random random_test;
    dem_test_errors errors;
    dem_test_reset reset;
    dem_test_rate rate;
    dem_test_latency latency;
    dem_test_occupancy occupancy;
    dem_test_delete_reinsert delete_reinsert;
    dem_test_seq_order seq_order;
    case (name)
      "smoke": begin
        smoke = new();
        return smoke;
      end
      "random": begin
        random_test = new();
        return random_test;
      end
      "random_queued_rehash": begin
        random_test = new("random_queued_rehash", 1'b1);
        return random_test;
      end
      "errors": begin
        errors = new();
        return errors;
      end
      "reset": begin
        reset = new();
        return reset;
      end
      "rate": begin
        rate = new();
        return rate;
      end
      "latency": begin
        latency = new();
        return latency;
      end
      "occupancy_dr4": begin
        occupancy = new();
        return occupancy;
      end
      "delete_reinsert": begin
        delete_reinsert = new();
        return delete_reinsert;
      end
      "seq_order_dr7": begin
        seq_order = new();
        return seq_order;
      end
      default: begin
        dem_test other;
        other = make_mig_test(name);
        if (other == null) other = make_learn_test(name);
        if (other == null) other = make_meet_test(name);
        if (other == null) other = make_cov_test(name);
        return other;
      end
    endcase
  endfunction

endpackage
