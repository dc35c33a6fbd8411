// Top-level testbench of dem_top
module tb;
  import dem_tb_pkg::*;
  import dem_env_pkg::*;

  // Clock and cycle count
  logic clk = 1'b0;
  always #(DEM_CLOCK_HALF) clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Port bundles
  dem_sys_if sys_if (.clk(clk));
  dem_axil_if axil_if (
      .clk  (clk),
      .rst_n(sys_if.rst_n)
  );
  dem_lkp_if lkp_if (
      .clk  (clk),
      .rst_n(sys_if.rst_n)
  );

  assign sys_if.cycle = cycle;

  // Power-on reset: rst_n falls just after time 0, so the asynchronous reset
  // sees an edge even where the start state already holds it low, and stays
  // low until the test releases it
  initial begin
    sys_if.rst_n = 1'b1;
    #1 sys_if.rst_n = 1'b0;
  end

  // From a random start state the synchronised reset may already be low, so
  // it has no falling edge and the logic behind it resets only at the first
  // clock edge. Checkers sampling that edge would see the start state, so
  // they are held off until it has passed.
  initial begin
    $assertoff;
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  dem_top u_dem_top (
      .clk(clk),
      .rst_n(sys_if.rst_n),
      .s_axil_awaddr(axil_if.awaddr),
      .s_axil_awprot(axil_if.awprot),
      .s_axil_awvalid(axil_if.awvalid),
      .s_axil_awready(axil_if.awready),
      .s_axil_wdata(axil_if.wdata),
      .s_axil_wstrb(axil_if.wstrb),
      .s_axil_wvalid(axil_if.wvalid),
      .s_axil_wready(axil_if.wready),
      .s_axil_bresp(axil_if.bresp),
      .s_axil_bvalid(axil_if.bvalid),
      .s_axil_bready(axil_if.bready),
      .s_axil_araddr(axil_if.araddr),
      .s_axil_arprot(axil_if.arprot),
      .s_axil_arvalid(axil_if.arvalid),
      .s_axil_arready(axil_if.arready),
      .s_axil_rdata(axil_if.rdata),
      .s_axil_rresp(axil_if.rresp),
      .s_axil_rvalid(axil_if.rvalid),
      .s_axil_rready(axil_if.rready),
      .lkp_valid(lkp_if.valid),
      .lkp_ready(lkp_if.ready),
      .lkp_key(lkp_if.key),
      .lkp_tag(lkp_if.tag),
      .res_valid(lkp_if.res_valid),
      .res_hit(lkp_if.res_hit),
      .res_action(lkp_if.res_action),
      .res_way(lkp_if.res_way),
      .res_bucket(lkp_if.res_bucket),
      .res_slot(lkp_if.res_slot),
      .res_stash(lkp_if.res_stash),
      .res_stash_index(lkp_if.res_stash_index),
      .res_tag(lkp_if.res_tag),
      .irq(sys_if.irq)
  );

  // Watchdog, bounded by the test or by +MAX_CYCLES=n
  longint unsigned cycle_limit = 64'd2_000_000;
  always @(posedge clk) begin
    if (cycle >= cycle_limit) begin
      $fatal(1, "tb: watchdog ended the run at cycle %0d", cycle);
    end
  end

  initial begin
    string name;
    bit [63:0] seed;
    longint unsigned limit;
    dem_test test;
    dem_env env;

    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 64'd1;
    test = make_test(name);
    if (test == null) $fatal(1, "tb: no test named %s", name);
    if ($value$plusargs("MAX_CYCLES=%d", limit)) cycle_limit = limit;
    else cycle_limit = test.max_cycles;

    env = new(sys_if, axil_if, lkp_if, seed);
    test.env = env;
    test.seed = seed;
    test.run_test();
    check_meeting(name);
    $finish;
  end

  // A meeting test passes only if its checker saw the meeting at least once
  function automatic void check_meeting(string name);
    longint unsigned hits;
    case (name)
      // A netlist has no bound checkers, so its file list leaves these out
`ifndef DEM_TB_NETLIST
      "meet_doorbell_full": hits = longint'(u_dem_top.u_cmd.u_cmd_sva.meet_doorbell_full_hits);
      "meet_w1c_error": hits = longint'(u_dem_top.u_cmd.u_cmd_sva.meet_w1c_error_hits);
      "meet_cpl_read_pop": hits = longint'(u_dem_top.u_cmd.u_cmd_sva.meet_cpl_read_pop_hits);
`endif
      "meet_evt_push_pop", "meet_profile_rewrite", "meet_reset_learning": begin
        if (DEM_LEARN == 0) return;
        hits = g_learn_meetings.hits(name);
      end
      default: return;
    endcase
    $display("tb: %s: the checker counted %0d meetings", name, hits);
    if (hits == 0) $error("TEST %s FAILED: its checker never saw the meeting", name);
  endfunction

  // The learn unit and its checker exist in the flow build only
  if (DEM_LEARN != 0) begin : g_learn_meetings
    function automatic longint unsigned hits(string name);
      // Some tools resolve these paths even where this branch is not built,
      // so the host build's file list hides them
`ifndef DEM_TB_NO_LEARN
      case (name)
        "meet_evt_push_pop": return longint'(u_dem_top.g_learn.u_lrn.u_lrn_sva.meet_evt_push_pop_hits);
        "meet_profile_rewrite":
        return longint'(u_dem_top.g_learn.u_lrn.u_lrn_sva.meet_profile_rewrite_pending_hits);
        default: return longint'(u_dem_top.g_learn.u_lrn.u_lrn_sva.meet_reset_learning_hits);
      endcase
`else
      return 0;
`endif
    endfunction
  end else begin : g_learn_meetings
    function automatic longint unsigned hits(string name);
      return 0;
    endfunction
  end
endmodule
