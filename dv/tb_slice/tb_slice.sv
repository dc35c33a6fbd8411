// Pipeline slice testbench: dem_top in the flow build feeding dem_sfu_top
module tb_slice;
  import dem_slice_pkg::*;

  // Clock
  logic clk = 1'b0;
  always #(dem_env_pkg::DEM_CLOCK_HALF) clk = ~clk;

  // Port bundles of the exact-match unit
  dem_sys_if sys_if (.clk(clk));
  dem_axil_if axil_if (
      .clk  (clk),
      .rst_n(sys_if.rst_n)
  );
  dem_lkp_if lkp_if (
      .clk  (clk),
      .rst_n(sys_if.rst_n)
  );

  // Port bundles of the stage, which shares the reset
  dem_sfu_sys_if sfu_sys_if (.clk(clk));
  dem_sfu_axil_if sfu_axil_if (
      .clk  (clk),
      .rst_n(sys_if.rst_n)
  );
  dem_sfu_pkt_if stage_if (
      .clk  (clk),
      .rst_n(sys_if.rst_n)
  );

  // The environments build their own drivers on these, and they are never
  // started: the head drives the lookup port and the results drive the stage
  dem_lkp_if lkp_spare_if (
      .clk  (clk),
      .rst_n(sys_if.rst_n)
  );
  dem_sfu_pkt_if stage_spare_if (
      .clk  (clk),
      .rst_n(sys_if.rst_n)
  );

  dem_slice_if parser_if (.clk(clk));

  // Edges since time 0, and edges since rst_n was last sampled low
  longint unsigned cycle = 0;
  longint unsigned edges = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    edges <= (sys_if.rst_n === 1'b1) ? edges + 1 : 0;
  end

  assign sys_if.cycle = cycle;
  assign sfu_sys_if.cycle = cycle;
  assign sfu_sys_if.edges = edges;
  assign sfu_sys_if.rst_n = sys_if.rst_n;

  // Power-on reset: rst_n falls just after time 0 and stays low until the
  // test releases it
  initial begin
    sys_if.rst_n = 1'b1;
    #1 sys_if.rst_n = 1'b0;
  end

  // Checkers wait for the first clock edge, as in the block testbenches
  initial begin
    $assertoff;
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  // Parser fields: registered at the accept edge and delayed by the lookup
  // latency, so they line up with the result
  localparam int PARSER_STAGES = dem_tb_pkg::SPEC_LATENCY + 1;

  logic [13:0] parser_length_q[PARSER_STAGES];
  logic [ 1:0] parser_color_q [PARSER_STAGES];

  always @(posedge clk) begin
    parser_length_q[0] <= parser_if.length;
    parser_color_q[0]  <= parser_if.color;
    for (int stage = 1; stage < PARSER_STAGES; stage++) begin
      parser_length_q[stage] <= parser_length_q[stage-1];
      parser_color_q[stage]  <= parser_color_q[stage-1];
    end
  end

  // Stage input from the result port, indices and enables from the action
  assign stage_if.in_valid = lkp_if.res_valid;
  assign stage_if.in_ctr_en = lkp_if.res_action[SLICE_CTR_EN_BIT];
  assign stage_if.in_ctr_index = lkp_if.res_action[SLICE_CTR_INDEX_LSB+:SLICE_INDEX_BITS];
  assign stage_if.in_mtr_en = lkp_if.res_action[SLICE_MTR_EN_BIT];
  assign stage_if.in_mtr_index = lkp_if.res_action[SLICE_MTR_INDEX_LSB+:SLICE_INDEX_BITS];
  assign stage_if.in_length = parser_length_q[PARSER_STAGES-1];
  assign stage_if.in_color = parser_color_q[PARSER_STAGES-1];
  assign stage_if.in_tag = lkp_if.res_tag;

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

  dem_sfu_top u_dem_sfu_top (
      .clk(clk),
      .rst_n(sys_if.rst_n),
      .s_axil_awaddr(sfu_axil_if.awaddr),
      .s_axil_awprot(sfu_axil_if.awprot),
      .s_axil_awvalid(sfu_axil_if.awvalid),
      .s_axil_awready(sfu_axil_if.awready),
      .s_axil_wdata(sfu_axil_if.wdata),
      .s_axil_wstrb(sfu_axil_if.wstrb),
      .s_axil_wvalid(sfu_axil_if.wvalid),
      .s_axil_wready(sfu_axil_if.wready),
      .s_axil_bresp(sfu_axil_if.bresp),
      .s_axil_bvalid(sfu_axil_if.bvalid),
      .s_axil_bready(sfu_axil_if.bready),
      .s_axil_araddr(sfu_axil_if.araddr),
      .s_axil_arprot(sfu_axil_if.arprot),
      .s_axil_arvalid(sfu_axil_if.arvalid),
      .s_axil_arready(sfu_axil_if.arready),
      .s_axil_rdata(sfu_axil_if.rdata),
      .s_axil_rresp(sfu_axil_if.rresp),
      .s_axil_rvalid(sfu_axil_if.rvalid),
      .s_axil_rready(sfu_axil_if.rready),
      .sfu_in_valid(stage_if.in_valid),
      .sfu_in_ctr_en(stage_if.in_ctr_en),
      .sfu_in_ctr_index(stage_if.in_ctr_index),
      .sfu_in_mtr_en(stage_if.in_mtr_en),
      .sfu_in_mtr_index(stage_if.in_mtr_index),
      .sfu_in_length(stage_if.in_length),
      .sfu_in_color(stage_if.in_color),
      .sfu_in_tag(stage_if.in_tag),
      .sfu_out_valid(stage_if.out_valid),
      .sfu_out_color(stage_if.out_color),
      .sfu_out_tag(stage_if.out_tag),
      .sfu_out_counted(stage_if.out_counted),
      .sfu_out_metered(stage_if.out_metered),
      .sfu_slot_req(stage_if.slot_req),
      .irq(sfu_sys_if.irq)
  );

  // Watchdog, bounded by the test or by +MAX_CYCLES=n
  longint unsigned cycle_limit = 64'd2_000_000;
  always @(posedge clk) begin
    if (cycle >= cycle_limit) begin
      $fatal(1, "tb_slice: watchdog ended the run at cycle %0d", cycle);
    end
  end

  initial begin
    string name;
    bit [63:0] seed;
    longint unsigned limit;
    dem_slice_test test;

    if (!$value$plusargs("TEST=%s", name)) name = "rate";
    if (!$value$plusargs("SEED=%d", seed)) seed = 64'd1;
    test = slice_make_test(name);
    if (test == null) $fatal(1, "tb_slice: no test named %s", name);
    if ($value$plusargs("MAX_CYCLES=%d", limit)) cycle_limit = limit;
    else cycle_limit = test.max_cycles;

    test.build(sys_if, axil_if, lkp_if, lkp_spare_if, parser_if, sfu_sys_if, sfu_axil_if, stage_if,
               stage_spare_if, seed);
    test.run_test();
    $finish;
  end
endmodule
