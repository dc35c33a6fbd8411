// Formal harness of the stateful stage's slot requests and injection at its ports
module dem_sfu_top_formal (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_rready,
    sfu_in_valid,
    sfu_in_ctr_en,
    sfu_in_ctr_index,
    sfu_in_mtr_en,
    sfu_in_mtr_index,
    sfu_in_length,
    sfu_in_color,
    sfu_in_tag
);
  `include "dem_axil.vh"
  `include "dem_sfu_defs.vh"

  localparam integer QUIET_CYCLES = SFU_SLOT_GAP - 1;
  localparam [SFU_STAMP_BITS-1:0] INIT_LAST = SFU_INIT_CYCLES - 1;
  localparam integer PTR_BITS = $clog2(SFU_CMDQ_DEPTH);
  // From the cycle an operation is taken to its write cycle
  localparam integer CPL_CYCLES = SFU_STAGE_W + 1;
  localparam integer INDEX_BITS =
      (SFU_CTR_INDEX_BITS > SFU_MTR_INDEX_BITS) ? SFU_CTR_INDEX_BITS : SFU_MTR_INDEX_BITS;
  localparam integer OP_DATA_BITS =
      (SFU_CTR_WORD_BITS > SFU_CFG_BITS) ? SFU_CTR_WORD_BITS : SFU_CFG_BITS;

  // Command queue entry, as the command unit packs it
  localparam integer CQ_OPCODE_LSB = 0;
  localparam integer CQ_BAD_BIT = SFU_OPCODE_BITS + SFU_TAG_BITS + INDEX_BITS + 2 + OP_DATA_BITS;
  localparam integer CQ_BITS = CQ_BAD_BIT + 2;

  input logic clk;
  input logic rst_n;
  input logic [DEM_AXI_ADDR_BITS-1:0] s_axil_awaddr;
  input logic s_axil_awvalid;
  input logic [DEM_AXI_DATA_BITS-1:0] s_axil_wdata;
  input logic [DEM_AXI_STRB_BITS-1:0] s_axil_wstrb;
  input logic s_axil_wvalid;
  input logic s_axil_bready;
  input logic [DEM_AXI_ADDR_BITS-1:0] s_axil_araddr;
  input logic s_axil_arvalid;
  input logic s_axil_rready;
  input logic sfu_in_valid;
  input logic sfu_in_ctr_en;
  input logic [SFU_CTR_INDEX_BITS-1:0] sfu_in_ctr_index;
  input logic sfu_in_mtr_en;
  input logic [SFU_MTR_INDEX_BITS-1:0] sfu_in_mtr_index;
  input logic [SFU_LEN_BITS-1:0] sfu_in_length;
  input logic [SFU_COLOR_BITS-1:0] sfu_in_color;
  input logic [SFU_TAG_BITS-1:0] sfu_in_tag;

  logic s_axil_awready;
  logic s_axil_wready;
  logic [DEM_AXI_RESP_BITS-1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic [DEM_AXI_DATA_BITS-1:0] s_axil_rdata;
  logic [DEM_AXI_RESP_BITS-1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic sfu_out_valid;
  logic [SFU_COLOR_BITS-1:0] sfu_out_color;
  logic [SFU_TAG_BITS-1:0] sfu_out_tag;
  logic sfu_out_counted;
  logic sfu_out_metered;
  logic sfu_slot_req;
  logic irq;

  dem_sfu_top u_top (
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
      .sfu_in_valid(sfu_in_valid),
      .sfu_in_ctr_en(sfu_in_ctr_en),
      .sfu_in_ctr_index(sfu_in_ctr_index),
      .sfu_in_mtr_en(sfu_in_mtr_en),
      .sfu_in_mtr_index(sfu_in_mtr_index),
      .sfu_in_length(sfu_in_length),
      .sfu_in_color(sfu_in_color),
      .sfu_in_tag(sfu_in_tag),
      .sfu_out_valid(sfu_out_valid),
      .sfu_out_color(sfu_out_color),
      .sfu_out_tag(sfu_out_tag),
      .sfu_out_counted(sfu_out_counted),
      .sfu_out_metered(sfu_out_metered),
      .sfu_slot_req(sfu_slot_req),
      .irq(irq)
  );

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // The proof starts in reset, and reset may come again in any cycle
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Edges as the specification counts them: the internal reset releases
  // after edge 2, and accept edge e has stamp e - 3
  logic release_first;
  logic accepting;
  logic [SFU_STAMP_BITS-1:0] edge_stamp;
  logic init_over;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_first <= 1'b0;
      accepting <= 1'b0;
    end else begin
      release_first <= 1'b1;
      accepting <= release_first;
    end
  end

  always_ff @(posedge clk or negedge accepting) begin
    if (!accepting) begin
      edge_stamp <= '0;
      init_over  <= 1'b0;
    end else begin
      edge_stamp <= edge_stamp + 1'b1;
      if (edge_stamp == INIT_LAST) begin
        init_over <= 1'b1;
      end
    end
  end

  // Refresh walk from the ports: a REFRESH falls due at every accept edge
  // after init whose stamp is a multiple of P, and waits for the first idle
  // input cycle
  logic idle;
  logic refresh_tick;
  logic refresh_wait;
  logic refresh_due;
  logic [SFU_MTR_INDEX_BITS-1:0] refresh_meter;

  assign idle = accepting && !sfu_in_valid;
  assign refresh_tick = init_over && ((edge_stamp % SFU_REFRESH_PERIOD) == 0);
  assign refresh_due = refresh_tick || refresh_wait;

  always_ff @(posedge clk or negedge accepting) begin
    if (!accepting) begin
      refresh_wait  <= 1'b0;
      refresh_meter <= '0;
    end else begin
      refresh_wait <= refresh_due && !idle;
      if (refresh_due && idle) begin
        refresh_meter <= refresh_meter + 1'b1;
      end
    end
  end

  // Slot request history from the ports. Cycles before edge 3 count as
  // idle input cycles.
  logic quiet;
  logic [4:0] quiet_run;
  logic injectable;
  logic slot_expected;

  assign quiet = accepting && !sfu_slot_req && sfu_in_valid;
  assign injectable = refresh_due || u_top.u_cmd.cmd_issue_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_run <= '0;
      slot_expected <= 1'b0;
    end else begin
      if (!quiet) begin
        quiet_run <= '0;
      end else if (int'(quiet_run) < QUIET_CYCLES) begin
        quiet_run <= quiet_run + 1'b1;
      end
      slot_expected <= accepting && injectable && quiet && (int'(quiet_run) >= QUIET_CYCLES - 1);
    end
  end

  // What the next accept cycle should hold
  logic refresh_taken;
  logic software_taken;
  logic [SFU_MTR_INDEX_BITS-1:0] taken_meter;
  logic [SFU_KIND_BITS-1:0] taken_kind;
  logic packet_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_taken  <= 1'b0;
      software_taken <= 1'b0;
      packet_taken   <= 1'b0;
    end else begin
      refresh_taken  <= refresh_due && idle;
      software_taken <= u_top.u_cmd.cmd_issue_valid && !refresh_due && idle;
      packet_taken   <= accepting && sfu_in_valid;
    end
  end

  always_ff @(posedge clk) begin
    taken_meter <= refresh_meter;
    taken_kind  <= u_top.u_cmd.cmd_issue_kind;
  end

  // Software operations on the spine, from their slot to their write cycle
  logic [CPL_CYCLES-1:0] flight_valid;
  logic [SFU_KIND_BITS-1:0] flight_kind[CPL_CYCLES];
  logic [SFU_TAG_BITS-1:0] flight_tag[CPL_CYCLES];
  logic [SFU_STAMP_BITS-1:0] flight_stamp[CPL_CYCLES];

  always_ff @(posedge clk or negedge accepting) begin
    if (!accepting) begin
      flight_valid <= '0;
    end else begin
      flight_valid <= {
        flight_valid[CPL_CYCLES-2:0], u_top.u_cmd.cmd_issue_valid && !refresh_due && idle
      };
    end
  end

  always_ff @(posedge clk) begin
    flight_kind[0]  <= u_top.u_cmd.cmd_issue_kind;
    flight_tag[0]   <= u_top.u_cmd.cmd_issue_tag;
    flight_stamp[0] <= edge_stamp;
    for (int stage = 1; stage < CPL_CYCLES; stage++) begin
      flight_kind[stage]  <= flight_kind[stage-1];
      flight_tag[stage]   <= flight_tag[stage-1];
      flight_stamp[stage] <= flight_stamp[stage-1];
    end
  end

  logic [SFU_KIND_BITS-1:0] kind_a;
  logic [CQ_BITS-1:0] cmdq_held[SFU_CMDQ_DEPTH];

  assign kind_a = u_top.top_kind_stage[SFU_STAGE_A];

  always_comb begin
    for (int entry = 0; entry < SFU_CMDQ_DEPTH; entry++) begin
      cmdq_held[entry] = u_top.u_cmd.u_cmdq.fifo_store[
          PTR_BITS'(u_top.u_cmd.u_cmdq.fifo_read_ptr + PTR_BITS'(entry))*CQ_BITS+:CQ_BITS];
    end
  end

  always_comb begin
    if (rst_n && started) begin
      // Slot requests at the port: exactly the specification's rule
      assert (sfu_slot_req == slot_expected);
      if (sfu_slot_req) begin
        assert (int'(quiet_run) >= QUIET_CYCLES);
      end

      // A due REFRESH is injected at the first idle input cycle, ahead of
      // software, on the next meter of the walk; an issued operation at the
      // first idle input cycle with no REFRESH due; a packet whenever valid
      if (refresh_taken) begin
        assert (kind_a == SFU_KIND_REFRESH);
        assert (u_top.mtr_op_a == SFU_MTR_OP_REFRESH);
        assert (u_top.mtr_index_a == taken_meter);
      end
      if (software_taken) begin
        assert (kind_a == taken_kind);
      end
      if (packet_taken) begin
        assert (kind_a == SFU_KIND_PACKET);
      end
      if (!refresh_taken && !software_taken && !packet_taken) begin
        assert (kind_a == SFU_KIND_NONE);
      end

      // A software operation is handed to the command unit as a completion
      // in its write cycle, with its kind, tag and slot stamp, and nothing
      // else is
      assert (u_top.cmd_cpl_valid == flight_valid[CPL_CYCLES-1]);
      if (flight_valid[CPL_CYCLES-1]) begin
        assert (u_top.top_kind_w == flight_kind[CPL_CYCLES-1]);
        assert (u_top.top_tag_w == flight_tag[CPL_CYCLES-1]);
        assert (u_top.top_stamp_w == flight_stamp[CPL_CYCLES-1]);
      end

      // Induction lemmas: the spine carries the operations in flight
      for (int stage = 0; stage < CPL_CYCLES; stage++) begin
        if (accepting) begin
          assert (flight_valid[stage] ==
                  ((u_top.top_kind_stage[stage] >= SFU_KIND_CTR_READ) &&
                   (u_top.top_kind_stage[stage] <= SFU_KIND_MTR_READ)));
        end
        if (flight_valid[stage]) begin
          assert (u_top.top_kind_stage[stage] == flight_kind[stage]);
          assert (u_top.top_tag_stage[stage] == flight_tag[stage]);
          assert (u_top.top_stamp_stage[stage] == flight_stamp[stage]);
        end
      end

      // Induction lemmas: the design's reset, stamp, init, refresh walk and
      // request gap follow the port history
      assert (u_top.top_rst_n == accepting);
      assert (u_top.u_reset_sync.rst_n_sync == accepting);
      if (accepting) begin
        assert (u_top.top_stamp == edge_stamp);
        assert (u_top.top_init_done == init_over);
        assert (u_top.u_cmd.cmd_refresh_wait == refresh_wait);
        assert (u_top.u_cmd.cmd_refresh_meter == refresh_meter);
      end
      assert (int'(u_top.u_cmd.cmd_slot_gap) == ((int'(quiet_run) < QUIET_CYCLES - 1) ?
              int'(quiet_run) : QUIET_CYCLES - 1));
      assert (int'(quiet_run) <= QUIET_CYCLES);
      if (!init_over) begin
        assert (edge_stamp <= INIT_LAST);
      end
      if (!init_over) begin
        assert (!refresh_wait && !u_top.u_cmd.cmd_issue_valid);
      end

      // Only operations of a software kind pass the checks, so only those
      // reach the issue register
      if (u_top.u_cmd.cmd_issue_valid) begin
        assert ((u_top.u_cmd.cmd_issue_kind >= SFU_KIND_CTR_READ) &&
                (u_top.u_cmd.cmd_issue_kind <= SFU_KIND_MTR_READ));
      end
      assert (u_top.u_cmd.u_cmdq.fifo_write_ptr ==
              u_top.u_cmd.u_cmdq.fifo_read_ptr + PTR_BITS'(u_top.u_cmd.cmd_cmdq_level));
      assert (int'(u_top.u_cmd.cmd_cmdq_level) <= SFU_CMDQ_DEPTH);
      for (int entry = 0; entry < SFU_CMDQ_DEPTH; entry++) begin
        if ((entry < int'(u_top.u_cmd.cmd_cmdq_level)) && !cmdq_held[entry][CQ_BAD_BIT]) begin
          assert ((cmdq_held[entry][CQ_OPCODE_LSB+:SFU_OPCODE_BITS] >= SFU_OP_CTR_READ) &&
                  (cmdq_held[entry][CQ_OPCODE_LSB+:SFU_OPCODE_BITS] <= SFU_OP_MTR_READ));
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_n && started) begin
      cover (sfu_slot_req);
      cover (refresh_due && idle && u_top.u_cmd.cmd_issue_valid);
      cover (software_taken);
    end
  end

endmodule
