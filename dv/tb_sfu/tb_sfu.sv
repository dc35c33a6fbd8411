// Top-level testbench of dem_sfu_top
module tb;
  import dem_sfu_tb_pkg::*;
  import dem_sfu_env_pkg::*;

  // Clock and edge counts
  logic clk = 1'b0;
  always #(SFU_CLOCK_HALF) clk = ~clk;

  dem_sfu_sys_if sys_if (.clk(clk));
  dem_sfu_axil_if axil_if (
      .clk  (clk),
      .rst_n(sys_if.rst_n)
  );
  dem_sfu_pkt_if pkt_if (
      .clk  (clk),
      .rst_n(sys_if.rst_n)
  );

  longint unsigned cycle = 0;
  longint unsigned edges = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    edges <= (sys_if.rst_n === 1'b1) ? edges + 1 : 0;
  end
  assign sys_if.cycle = cycle;
  assign sys_if.edges = edges;

  // Power-on reset: rst_n falls just after time 0, so the asynchronous reset
  // sees an edge even where the start state already holds it low
  initial begin
    sys_if.rst_n = 1'b1;
    #1 sys_if.rst_n = 1'b0;
  end

  // From a random start state the synchronised reset may already be low and
  // see no falling edge, so the checkers wait for the first clock edge
  initial begin
    $assertoff;
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  dem_sfu_top u_dem_sfu_top (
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
      .sfu_in_valid(pkt_if.in_valid),
      .sfu_in_ctr_en(pkt_if.in_ctr_en),
      .sfu_in_ctr_index(pkt_if.in_ctr_index[SFU_INDEX_BITS-1:0]),
      .sfu_in_mtr_en(pkt_if.in_mtr_en),
      .sfu_in_mtr_index(pkt_if.in_mtr_index[SFU_INDEX_BITS-1:0]),
      .sfu_in_length(pkt_if.in_length[SFU_LENGTH_BITS-1:0]),
      .sfu_in_color(pkt_if.in_color),
      .sfu_in_tag(pkt_if.in_tag),
      .sfu_out_valid(pkt_if.out_valid),
      .sfu_out_color(pkt_if.out_color),
      .sfu_out_tag(pkt_if.out_tag),
      .sfu_out_counted(pkt_if.out_counted),
      .sfu_out_metered(pkt_if.out_metered),
      .sfu_slot_req(pkt_if.slot_req),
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
    dem_sfu_test test;
    dem_sfu_env env;

    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 64'd1;
    test = make_test(name);
    if (test == null) $fatal(1, "tb: no test named %s", name);
    if ($value$plusargs("MAX_CYCLES=%d", limit)) cycle_limit = limit;
    else cycle_limit = test.max_cycles;

    env = new(sys_if, axil_if, pkt_if, seed);
    test.env = env;
    test.seed = seed;
    test.run_test();
    $finish;
  end
endmodule
