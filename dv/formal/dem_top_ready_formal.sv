// Formal harness of lookup ready at the top's port
module dem_top_ready_formal (
    input logic clk,
    input logic rst_n,
    input logic [11:0] s_axil_awaddr,
    input logic s_axil_awvalid,
    input logic [31:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    input logic s_axil_bready,
    input logic [11:0] s_axil_araddr,
    input logic s_axil_arvalid,
    input logic s_axil_rready,
    input logic lkp_valid,
    input logic [7:0] lkp_key,
    input logic [15:0] lkp_tag
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  localparam integer RUN_BITS = 5;
  localparam logic [RUN_BITS-1:0] RUN_FULL = DEM_SLOT_GAP[RUN_BITS-1:0];

  logic s_axil_awready;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic lkp_ready;
  logic res_valid;
  logic res_hit;
  logic [DEM_ACTION_BITS-1:0] res_action;
  logic [DEM_WAY_BITS-1:0] res_way;
  logic [DEM_BUCKET_BITS-1:0] res_bucket;
  logic [DEM_SLOT_BITS-1:0] res_slot;
  logic res_stash;
  logic [DEM_STASH_BITS-1:0] res_stash_index;
  logic [DEM_TAG_BITS-1:0] res_tag;
  logic irq;

  dem_top u_top (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(3'd0),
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
      .s_axil_arprot(3'd0),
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

  logic started = 1'b0;
  logic initialised;
  logic pending_past;
  logic [RUN_BITS-1:0] ready_run;
  logic pending;
  logic table_ready;
  logic [RUN_BITS-1:0] gap_count;

  // Work pending in the update engine: a request waiting for its slot
  assign pending = u_top.u_upd.u_sched.upd_req_valid;
  assign table_ready = u_top.u_upd.u_sched.upd_table_ready;
  assign gap_count = RUN_BITS'(u_top.u_upd.u_sched.upd_gap_count);

  // The proof starts in reset
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Initialisation ends when lookup ready first rises
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      initialised <= 1'b0;
      pending_past <= 1'b0;
      ready_run <= '0;
    end else begin
      if (lkp_ready) begin
        initialised <= 1'b1;
      end
      pending_past <= pending;
      if (!lkp_ready) begin
        ready_run <= '0;
      end else if (ready_run != RUN_FULL) begin
        ready_run <= ready_run + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && started && initialised) begin
      // Low only while a request is pending, and at most once in 16 cycles
      assert (lkp_ready || pending_past);
      assert (lkp_ready || (ready_run == RUN_FULL));

      // Induction lemmas: the internal reset has released, the table stays
      // ready, and the scheduler's gap count runs down in step with the
      // ready run
      assert (u_top.u_reset_sync.sync_first && u_top.u_reset_sync.sync_second);
      assert (table_ready);
      assert (ready_run <= RUN_FULL);
      if (lkp_ready && (gap_count != 0)) begin
        assert (ready_run + gap_count == RUN_FULL - 1'b1);
      end
      if (gap_count == 0) begin
        assert (ready_run >= RUN_FULL - 1'b1);
      end
      if (!lkp_ready) begin
        assert (gap_count == RUN_FULL);
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_n && started) begin
      cover (initialised && !lkp_ready);
    end
  end

endmodule
