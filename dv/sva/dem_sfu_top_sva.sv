// Port and spine checks on dem_sfu_top, bound into every instance
module dem_sfu_top_sva (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    sfu_in_valid,
    sfu_in_ctr_en,
    sfu_in_ctr_index,
    sfu_in_mtr_en,
    sfu_in_mtr_index,
    sfu_in_length,
    sfu_in_color,
    sfu_in_tag,
    sfu_out_valid,
    sfu_out_color,
    sfu_out_tag,
    sfu_out_counted,
    sfu_out_metered,
    sfu_slot_req,
    irq,
    top_stamp,
    top_init_done,
    ctr_init_en,
    ctr_init_index,
    mtr_init_en,
    mtr_init_index,
    cmd_in_idle,
    cmd_op_valid,
    cmd_op_kind,
    cmd_op_tag,
    cmd_op_index,
    cmd_op_clear,
    cmd_op_fill,
    cmd_op_packets,
    cmd_op_bytes,
    cmd_op_cfg,
    cmd_op_take,
    ctr_op_a,
    ctr_index_a,
    ctr_length_a,
    ctr_packets_a,
    ctr_bytes_a,
    mtr_op_a,
    mtr_index_a,
    mtr_color_a,
    mtr_now_a,
    mtr_fill_a,
    mtr_cfg_a,
    cmd_cpl_valid,
    cmd_cpl_kind,
    cmd_cpl_tag,
    cmd_cpl_stamp,
    cmd_out_init
);
  `include "dem_axil.vh"
  `include "dem_sfu_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire s_axil_awvalid;
  input wire s_axil_awready;
  input wire s_axil_wvalid;
  input wire s_axil_wready;
  input wire [DEM_AXI_RESP_BITS-1:0] s_axil_bresp;
  input wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire s_axil_arvalid;
  input wire s_axil_arready;
  input wire [DEM_AXI_DATA_BITS-1:0] s_axil_rdata;
  input wire [DEM_AXI_RESP_BITS-1:0] s_axil_rresp;
  input wire s_axil_rvalid;
  input wire s_axil_rready;
  input wire sfu_in_valid;
  input wire sfu_in_ctr_en;
  input wire [SFU_CTR_INDEX_BITS-1:0] sfu_in_ctr_index;
  input wire sfu_in_mtr_en;
  input wire [SFU_MTR_INDEX_BITS-1:0] sfu_in_mtr_index;
  input wire [SFU_LEN_BITS-1:0] sfu_in_length;
  input wire [SFU_COLOR_BITS-1:0] sfu_in_color;
  input wire [SFU_TAG_BITS-1:0] sfu_in_tag;
  input wire sfu_out_valid;
  input wire [SFU_COLOR_BITS-1:0] sfu_out_color;
  input wire [SFU_TAG_BITS-1:0] sfu_out_tag;
  input wire sfu_out_counted;
  input wire sfu_out_metered;
  input wire sfu_slot_req;
  input wire irq;
  input wire [SFU_STAMP_BITS-1:0] top_stamp;
  input wire top_init_done;
  input wire ctr_init_en;
  input wire [SFU_CTR_INDEX_BITS-1:0] ctr_init_index;
  input wire mtr_init_en;
  input wire [SFU_MTR_INDEX_BITS-1:0] mtr_init_index;
  input wire cmd_in_idle;
  input wire cmd_op_valid;
  input wire [SFU_KIND_BITS-1:0] cmd_op_kind;
  input wire [SFU_TAG_BITS-1:0] cmd_op_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SFU_DESC_INDEX_BITS-1:0] cmd_op_index;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire cmd_op_clear;
  input wire cmd_op_fill;
  input wire [SFU_PKT_BITS-1:0] cmd_op_packets;
  input wire [SFU_BYTE_BITS-1:0] cmd_op_bytes;
  input wire [SFU_CFG_BITS-1:0] cmd_op_cfg;
  input wire cmd_op_take;
  input wire [SFU_CTR_OP_BITS-1:0] ctr_op_a;
  input wire [SFU_CTR_INDEX_BITS-1:0] ctr_index_a;
  input wire [SFU_LEN_BITS-1:0] ctr_length_a;
  input wire [SFU_PKT_BITS-1:0] ctr_packets_a;
  input wire [SFU_BYTE_BITS-1:0] ctr_bytes_a;
  input wire [SFU_MTR_OP_BITS-1:0] mtr_op_a;
  input wire [SFU_MTR_INDEX_BITS-1:0] mtr_index_a;
  input wire [SFU_COLOR_BITS-1:0] mtr_color_a;
  input wire [SFU_TS_BITS-1:0] mtr_now_a;
  input wire mtr_fill_a;
  input wire [SFU_CFG_BITS-1:0] mtr_cfg_a;
  input wire cmd_cpl_valid;
  input wire [SFU_KIND_BITS-1:0] cmd_cpl_kind;
  input wire [SFU_TAG_BITS-1:0] cmd_cpl_tag;
  input wire [SFU_STAMP_BITS-1:0] cmd_cpl_stamp;
  input wire cmd_out_init;

  // A property sampled at the accept edge sees the result register one edge
  // after it is loaded, and the completion in the write cycle likewise.
  localparam integer RES_DELAY = SFU_LATENCY + 1;
  localparam integer CPL_DELAY = SFU_STAGE_W + 1;
  localparam integer COUNT_BITS = 5;
  localparam [COUNT_BITS-1:0] QUIET_MAX = COUNT_BITS'(SFU_SLOT_GAP - 1);
  localparam [SFU_STAMP_BITS-1:0] INIT_LAST = SFU_INIT_CYCLES - 1;
  localparam [SFU_STAMP_BITS-1:0] CTR_END = SFU_CTR_ENTRIES;
  localparam [SFU_STAMP_BITS-1:0] MTR_END = SFU_MTR_ENTRIES;
  localparam [SFU_COLOR_BITS-1:0] COLOR_UNUSED = 2'd3;

  integer stage;

  wire checks_off;
  reg reset_seen;
  reg [SFU_STAMP_BITS-1:0] edge_stamp;
  reg init_over;
  reg [COUNT_BITS-1:0] quiet;
  reg accepting;
  reg offered_last;
  reg waiting_last;
  reg [SFU_KIND_BITS-1:0] offer_kind_last;
  reg [SFU_TAG_BITS-1:0] offer_tag_last;
  reg [SFU_DESC_INDEX_BITS-1:0] offer_index_last;

  // Slot classes at the accept edge
  wire packet_accept;
  wire normal_packet;
  wire op_software;
  wire op_known;
  wire op_software_take;

  assign packet_accept = rst_n && sfu_in_valid;
  assign normal_packet = packet_accept && init_over;
  assign op_software = (cmd_op_kind == SFU_KIND_CTR_READ) || (cmd_op_kind == SFU_KIND_CTR_WRITE) ||
      (cmd_op_kind == SFU_KIND_MTR_SET) || (cmd_op_kind == SFU_KIND_MTR_READ);
  assign op_known = op_software || (cmd_op_kind == SFU_KIND_REFRESH);
  assign op_software_take = cmd_op_take && op_software;

  // Unit operations and indices due in the accept cycle
  reg [SFU_CTR_OP_BITS-1:0] slot_ctr_op;
  reg [SFU_MTR_OP_BITS-1:0] slot_mtr_op;
  reg [SFU_CTR_INDEX_BITS-1:0] slot_ctr_index;
  reg [SFU_MTR_INDEX_BITS-1:0] slot_mtr_index;

  always @(*) begin
    slot_ctr_op = SFU_CTR_OP_NONE;
    slot_mtr_op = SFU_MTR_OP_NONE;
    slot_ctr_index = cmd_op_index[SFU_CTR_INDEX_BITS-1:0];
    slot_mtr_index = cmd_op_index[SFU_MTR_INDEX_BITS-1:0];
    if (packet_accept) begin
      slot_ctr_index = sfu_in_ctr_index;
      slot_mtr_index = sfu_in_mtr_index;
      if (normal_packet && sfu_in_ctr_en) begin
        slot_ctr_op = SFU_CTR_OP_ADD;
      end
      if (normal_packet && sfu_in_mtr_en) begin
        slot_mtr_op = SFU_MTR_OP_PACKET;
      end
    end else if (cmd_op_take) begin
      case (cmd_op_kind)
        SFU_KIND_CTR_READ: slot_ctr_op = cmd_op_clear ? SFU_CTR_OP_CLEAR : SFU_CTR_OP_READ;
        SFU_KIND_CTR_WRITE: slot_ctr_op = SFU_CTR_OP_WRITE;
        SFU_KIND_MTR_SET: slot_mtr_op = SFU_MTR_OP_SET;
        SFU_KIND_MTR_READ: slot_mtr_op = SFU_MTR_OP_READ;
        SFU_KIND_REFRESH: slot_mtr_op = SFU_MTR_OP_REFRESH;
        default: ;
      endcase
    end
  end

  // Accept cycle as the checker expects it
  reg due_packet_a;
  reg [SFU_CTR_OP_BITS-1:0] due_ctr_op_a;
  reg [SFU_MTR_OP_BITS-1:0] due_mtr_op_a;
  reg [SFU_CTR_INDEX_BITS-1:0] due_ctr_index_a;
  reg [SFU_MTR_INDEX_BITS-1:0] due_mtr_index_a;
  reg [SFU_LEN_BITS-1:0] due_length_a;
  reg [SFU_COLOR_BITS-1:0] due_color_a;
  reg [SFU_TS_BITS-1:0] due_now_a;
  reg [SFU_PKT_BITS-1:0] due_packets_a;
  reg [SFU_BYTE_BITS-1:0] due_bytes_a;
  reg due_fill_a;
  reg [SFU_CFG_BITS-1:0] due_cfg_a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_packet_a <= 1'b0;
      due_ctr_op_a <= SFU_CTR_OP_NONE;
      due_mtr_op_a <= SFU_MTR_OP_NONE;
    end else begin
      due_packet_a <= packet_accept;
      due_ctr_op_a <= slot_ctr_op;
      due_mtr_op_a <= slot_mtr_op;
    end
  end

  always @(posedge clk) begin
    due_ctr_index_a <= slot_ctr_index;
    due_mtr_index_a <= slot_mtr_index;
    due_length_a <= sfu_in_length;
    due_color_a <= sfu_in_color;
    due_now_a <= edge_stamp[SFU_TS_BITS-1:0];
    due_packets_a <= cmd_op_packets;
    due_bytes_a <= cmd_op_bytes;
    due_fill_a <= cmd_op_fill;
    due_cfg_a <= cmd_op_cfg;
  end

  // Packets and software operations in flight, one entry per edge. Reset
  // drops them, as it drops the slots in the stage.
  reg result_history[0:RES_DELAY-1];
  reg counted_history[0:RES_DELAY-1];
  reg meter_history[0:RES_DELAY-1];
  reg init_history[0:RES_DELAY-1];
  reg [SFU_COLOR_BITS-1:0] color_history[0:RES_DELAY-1];
  reg [SFU_TAG_BITS-1:0] tag_history[0:RES_DELAY-1];
  reg cpl_history[0:CPL_DELAY-1];
  reg [SFU_KIND_BITS-1:0] cpl_kind_history[0:CPL_DELAY-1];
  reg [SFU_TAG_BITS-1:0] cpl_tag_history[0:CPL_DELAY-1];
  reg [SFU_STAMP_BITS-1:0] cpl_stamp_history[0:CPL_DELAY-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < RES_DELAY; stage = stage + 1) begin
        result_history[stage]  <= 1'b0;
        counted_history[stage] <= 1'b0;
        meter_history[stage]   <= 1'b0;
        init_history[stage]    <= 1'b0;
      end
      for (stage = 0; stage < CPL_DELAY; stage = stage + 1) begin
        cpl_history[stage] <= 1'b0;
      end
    end else begin
      result_history[0]  <= packet_accept;
      counted_history[0] <= normal_packet && sfu_in_ctr_en;
      meter_history[0]   <= normal_packet && sfu_in_mtr_en;
      init_history[0]    <= packet_accept && !init_over;
      for (stage = 1; stage < RES_DELAY; stage = stage + 1) begin
        result_history[stage]  <= result_history[stage-1];
        counted_history[stage] <= counted_history[stage-1];
        meter_history[stage]   <= meter_history[stage-1];
        init_history[stage]    <= init_history[stage-1];
      end
      cpl_history[0] <= op_software_take;
      for (stage = 1; stage < CPL_DELAY; stage = stage + 1) begin
        cpl_history[stage] <= cpl_history[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    color_history[0] <= sfu_in_color;
    tag_history[0]   <= sfu_in_tag;
    for (stage = 1; stage < RES_DELAY; stage = stage + 1) begin
      color_history[stage] <= color_history[stage-1];
      tag_history[stage]   <= tag_history[stage-1];
    end
    cpl_kind_history[0]  <= cmd_op_kind;
    cpl_tag_history[0]   <= cmd_op_tag;
    cpl_stamp_history[0] <= edge_stamp;
    for (stage = 1; stage < CPL_DELAY; stage = stage + 1) begin
      cpl_kind_history[stage]  <= cpl_kind_history[stage-1];
      cpl_tag_history[stage]   <= cpl_tag_history[stage-1];
      cpl_stamp_history[stage] <= cpl_stamp_history[stage-1];
    end
  end

  wire result_due;
  wire result_counted;
  wire result_metered;
  wire result_init;
  wire [SFU_COLOR_BITS-1:0] result_color;
  wire [SFU_TAG_BITS-1:0] result_tag;
  wire cpl_due;
  wire [SFU_KIND_BITS-1:0] cpl_kind;
  wire [SFU_TAG_BITS-1:0] cpl_tag;
  wire [SFU_STAMP_BITS-1:0] cpl_stamp;

  assign result_due = result_history[RES_DELAY-1];
  assign result_counted = counted_history[RES_DELAY-1];
  assign result_metered = meter_history[RES_DELAY-1];
  assign result_init = init_history[RES_DELAY-1];
  assign result_color = color_history[RES_DELAY-1];
  assign result_tag = tag_history[RES_DELAY-1];
  assign cpl_due = cpl_history[CPL_DELAY-1];
  assign cpl_kind = cpl_kind_history[CPL_DELAY-1];
  assign cpl_tag = cpl_tag_history[CPL_DELAY-1];
  assign cpl_stamp = cpl_stamp_history[CPL_DELAY-1];

  // A two-state simulator with random start values sees no edge on a reset
  // that is low from time zero, so nothing is checked before the first clock
  // edge in reset.
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // The disable condition takes the current reset, which has already risen
  // when the edge that releases it is checked, so a property that could fail
  // on the values sampled at that edge takes the sampled reset as well.
  assign checks_off = !rst_n || !reset_seen;

  always @(posedge clk) begin
    offer_kind_last  <= cmd_op_kind;
    offer_tag_last   <= cmd_op_tag;
    offer_index_last <= cmd_op_index;
  end

  // Reference stamp and end of init
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_stamp <= {SFU_STAMP_BITS{1'b0}};
      init_over  <= 1'b0;
    end else begin
      edge_stamp <= edge_stamp + 1'b1;
      if (edge_stamp == INIT_LAST) begin
        init_over <= 1'b1;
      end
    end
  end

  // Cycles since the last slot request or idle input cycle up to QUIET_MAX,
  // the first accept edge seen, and the offer of the cycle before
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet <= {COUNT_BITS{1'b0}};
      accepting <= 1'b0;
      offered_last <= 1'b0;
      waiting_last <= 1'b0;
    end else begin
      offered_last <= cmd_op_valid;
      waiting_last <= cmd_op_valid && !cmd_op_take;
      if (sfu_slot_req || !sfu_in_valid) begin
        quiet <= {COUNT_BITS{1'b0}};
      end else if (quiet != QUIET_MAX) begin
        quiet <= quiet + 1'b1;
      end
      accepting <= 1'b1;
    end
  end

  // Refresh walk from the ports: due at every accept edge after init whose
  // stamp is a multiple of P, waiting for the first idle input cycle
  reg refresh_wait;
  reg [SFU_MTR_INDEX_BITS-1:0] refresh_meter;
  wire refresh_tick;
  wire refresh_due;

  assign refresh_tick = init_over && (edge_stamp[SFU_REFRESH_BITS-1:0] == {SFU_REFRESH_BITS{1'b0}});
  assign refresh_due = refresh_tick || refresh_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_wait  <= 1'b0;
      refresh_meter <= {SFU_MTR_INDEX_BITS{1'b0}};
    end else begin
      refresh_wait <= refresh_due && sfu_in_valid;
      if (refresh_due && !sfu_in_valid) begin
        refresh_meter <= refresh_meter + 1'b1;
      end
    end
  end

  // AXI4-Lite requests taken and not yet answered
  reg  aw_taken;
  reg  w_taken;
  reg  ar_taken;
  wire aw_fire;
  wire w_fire;
  wire ar_fire;
  wire write_complete;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign write_complete = (aw_fire || aw_taken) && (w_fire || w_taken) && (aw_fire || w_fire);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_taken <= 1'b0;
      w_taken  <= 1'b0;
      ar_taken <= 1'b0;
    end else begin
      if (s_axil_bvalid && s_axil_bready) begin
        aw_taken <= 1'b0;
        w_taken  <= 1'b0;
      end else begin
        aw_taken <= aw_taken || aw_fire;
        w_taken  <= w_taken || w_fire;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        ar_taken <= 1'b0;
      end else begin
        ar_taken <= ar_taken || ar_fire;
      end
    end
  end

  // Quiet ports in reset
  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n && reset_seen |-> !s_axil_awready && !s_axil_wready && !s_axil_arready
                 && !s_axil_bvalid && !s_axil_rvalid && !sfu_out_valid && !sfu_slot_req && !irq)
  else $error("port active while the internal reset is asserted");

  a_nothing_taken_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |-> !cmd_in_idle && !cmd_op_take)
  else $error("idle cycle or operation taken while the internal reset is asserted");

  // Known control outputs
  a_controls_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown(
      {
        s_axil_awready,
        s_axil_wready,
        s_axil_arready,
        s_axil_bvalid,
        s_axil_rvalid,
        sfu_out_valid,
        sfu_out_counted,
        sfu_out_metered,
        sfu_slot_req,
        irq,
        cmd_op_valid,
        cmd_op_take,
        cmd_cpl_valid
      }
  ))
  else $error("control output unknown");

  a_result_known :
  assert property (@(posedge clk) disable iff (checks_off) sfu_out_valid |-> !$isunknown(
      {sfu_out_color, sfu_out_tag}
  ))
  else $error("result with an unknown color or tag");

  a_write_response_known :
  assert property (@(posedge clk) disable iff (checks_off) s_axil_bvalid |-> !$isunknown(
      s_axil_bresp
  ))
  else $error("write response unknown");

  a_read_response_known :
  assert property (@(posedge clk) disable iff (checks_off) s_axil_rvalid |-> !$isunknown(
      {s_axil_rdata, s_axil_rresp}
  ))
  else $error("read response unknown");

  // Cycle stamp and init sweep
  a_stamp :
  assert property (@(posedge clk) disable iff (checks_off) top_stamp == edge_stamp)
  else $error("stamp %0d where %0d was due", $sampled(top_stamp), $sampled(edge_stamp));

  a_init_done :
  assert property (@(posedge clk) disable iff (checks_off) top_init_done == init_over)
  else $error("init done %0d at stamp %0d", $sampled(top_init_done), $sampled(edge_stamp));

  a_ctr_init_sweep :
  assert property (@(posedge clk) disable iff (checks_off)
      ctr_init_en == (!init_over && edge_stamp < CTR_END)
      && (!ctr_init_en || ctr_init_index == edge_stamp[SFU_CTR_INDEX_BITS-1:0]))
  else $error("counter init write wrong at stamp %0d", $sampled(edge_stamp));

  a_mtr_init_sweep :
  assert property (@(posedge clk) disable iff (checks_off)
      mtr_init_en == (!init_over && edge_stamp < MTR_END)
      && (!mtr_init_en || mtr_init_index == edge_stamp[SFU_MTR_INDEX_BITS-1:0]))
  else $error("meter init write wrong at stamp %0d", $sampled(edge_stamp));

  // Offers and injection
  a_idle_cycle :
  assert property (@(posedge clk) disable iff (checks_off) rst_n |-> cmd_in_idle == !sfu_in_valid)
  else $error("idle input cycle flag wrong");

  a_offer_after_init :
  assert property (@(posedge clk) disable iff (checks_off) cmd_op_valid |-> init_over)
  else $error("operation offered during the init sweep");

  a_offer_kind :
  assert property (@(posedge clk) disable iff (checks_off) cmd_op_valid |-> op_known)
  else $error("operation of kind %0d offered", $sampled(cmd_op_kind));

  a_take_when_idle_and_offered :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd_op_take |-> cmd_op_valid && !sfu_in_valid)
  else $error("operation taken without an offer or an idle input cycle");

  a_take_every_idle :
  assert property (@(posedge clk) disable iff (checks_off)
      cmd_op_valid && !sfu_in_valid |-> cmd_op_take)
  else $error("idle input cycle not used by the offered operation");

  // An offer stays until it is taken. A REFRESH that falls due goes ahead of
  // a waiting software operation, which is offered again after it.
  a_offer_held :
  assert property (@(posedge clk) disable iff (checks_off) waiting_last |-> cmd_op_valid)
  else $error("offer withdrawn before it was taken");

  a_refresh_held :
  assert property (@(posedge clk) disable iff (checks_off)
      waiting_last && offer_kind_last == SFU_KIND_REFRESH |->
      cmd_op_kind == SFU_KIND_REFRESH && cmd_op_index == offer_index_last)
  else $error("waiting REFRESH changed before it was taken");

  a_software_held :
  assert property (@(posedge clk) disable iff (checks_off)
      waiting_last && offer_kind_last != SFU_KIND_REFRESH |->
      cmd_op_kind == SFU_KIND_REFRESH
      || (cmd_op_kind == offer_kind_last && cmd_op_tag == offer_tag_last))
  else $error("waiting operation of tag %0h changed before it was taken", $sampled(offer_tag_last));

  // Accept mux: what the units see in the accept cycle
  a_slot_ops :
  assert property (@(posedge clk) disable iff (checks_off)
      ctr_op_a == due_ctr_op_a && mtr_op_a == due_mtr_op_a)
  else $error("slot with counter op %0d and meter op %0d", $sampled(ctr_op_a), $sampled(mtr_op_a));

  a_slot_ctr_index :
  assert property (@(posedge clk) disable iff (checks_off)
      due_packet_a || ctr_op_a != SFU_CTR_OP_NONE |-> ctr_index_a == due_ctr_index_a)
  else $error("slot with counter index %0d", $sampled(ctr_index_a));

  a_slot_mtr_index :
  assert property (@(posedge clk) disable iff (checks_off)
      due_packet_a || mtr_op_a != SFU_MTR_OP_NONE |-> mtr_index_a == due_mtr_index_a)
  else $error("slot with meter index %0d", $sampled(mtr_index_a));

  a_slot_packet_fields :
  assert property (@(posedge clk) disable iff (checks_off)
      due_packet_a |-> ctr_length_a == due_length_a && mtr_color_a == due_color_a)
  else $error("packet slot with length %0d", $sampled(ctr_length_a));

  a_slot_write_data :
  assert property (@(posedge clk) disable iff (checks_off)
      ctr_op_a == SFU_CTR_OP_WRITE |-> ctr_packets_a == due_packets_a && ctr_bytes_a == due_bytes_a)
  else $error("CTR_WRITE slot with counts other than offered");

  a_slot_set_data :
  assert property (@(posedge clk) disable iff (checks_off)
      mtr_op_a == SFU_MTR_OP_SET |-> mtr_fill_a == due_fill_a && mtr_cfg_a == due_cfg_a)
  else $error("MTR_SET slot with a configuration other than offered");

  a_slot_now :
  assert property (@(posedge clk) disable iff (checks_off) accepting |-> mtr_now_a == due_now_a)
  else $error("slot time %0d, %0d due", $sampled(mtr_now_a), $sampled(due_now_a));

  // Fixed latency, in order, tag returned
  a_latency :
  assert property (@(posedge clk) disable iff (checks_off)
      packet_accept |-> ##RES_DELAY sfu_out_valid)
  else $error("packet without its result at the fixed latency");

  a_result_for_packet :
  assert property (@(posedge clk) disable iff (checks_off)
      result_due |-> sfu_out_valid && sfu_out_tag == result_tag)
  else $error("result tag %0h, %0h due", $sampled(sfu_out_tag), $sampled(result_tag));

  a_no_stray_result :
  assert property (@(posedge clk) disable iff (checks_off) sfu_out_valid |-> result_due)
  else $error("result without a packet at the fixed latency");

  // Result flags
  a_counted :
  assert property (@(posedge clk) disable iff (checks_off)
      sfu_out_valid |-> sfu_out_counted == result_counted)
  else $error("result counted %0d for tag %0h", $sampled(sfu_out_counted), $sampled(sfu_out_tag));

  a_metered_only_if_enabled :
  assert property (@(posedge clk) disable iff (checks_off) sfu_out_metered |-> result_metered)
  else $error("result metered without a meter for tag %0h", $sampled(sfu_out_tag));

  a_flags_with_result :
  assert property (@(posedge clk) disable iff (checks_off)
      sfu_out_counted || sfu_out_metered |-> sfu_out_valid)
  else $error("result flags without a result");

  a_unmetered_precolor :
  assert property (@(posedge clk) disable iff (checks_off)
      sfu_out_valid && !sfu_out_metered |-> sfu_out_color == result_color)
  else $error("unmetered result for tag %0h changed its pre-color", $sampled(sfu_out_tag));

  a_init_flag :
  assert property (@(posedge clk) disable iff (checks_off)
      sfu_out_valid |-> cmd_out_init == result_init)
  else $error("result init flag %0d for tag %0h", $sampled(cmd_out_init), $sampled(sfu_out_tag));

  a_meter_color :
  assert property (@(posedge clk) disable iff (checks_off)
      sfu_out_metered |-> sfu_out_color != COLOR_UNUSED)
  else $error("metered result with color 3");

  a_init_packet :
  assert property (@(posedge clk) disable iff (checks_off)
      result_init |-> !sfu_out_counted && !sfu_out_metered && sfu_out_color == result_color)
  else $error("init-time packet for tag %0h counted, metered or recolored", $sampled(sfu_out_tag));

  // Completion hand-over in the write cycle
  a_completion_for_op :
  assert property (@(posedge clk) disable iff (checks_off)
      cpl_due |-> cmd_cpl_valid && cmd_cpl_kind == cpl_kind && cmd_cpl_tag == cpl_tag
      && cmd_cpl_stamp == cpl_stamp)
  else $error("completion of tag %0h missing or wrong", $sampled(cpl_tag));

  a_no_stray_completion :
  assert property (@(posedge clk) disable iff (checks_off) cmd_cpl_valid |-> cpl_due)
  else $error("completion without a software operation");

  // Slot requests: at most one in SFU_SLOT_GAP cycles, counted from the last
  // request or idle input cycle, and only for an offered operation. The
  // cycles in reset count as idle, so a request is due exactly when both hold.
  a_slot_req_offered :
  assert property (@(posedge clk) disable iff (checks_off) sfu_slot_req |-> offered_last)
  else $error("slot request with nothing offered");

  a_slot_req_gap :
  assert property (@(posedge clk) disable iff (checks_off)
      rst_n && (sfu_slot_req || !sfu_in_valid) |=> !sfu_slot_req [* QUIET_MAX])
  else $error("slot request within %0d cycles of a request or idle cycle", QUIET_MAX);

  a_slot_req_due :
  assert property (@(posedge clk) disable iff (checks_off)
      sfu_slot_req == (offered_last && quiet == QUIET_MAX))
  else $error("slot request %0d after %0d quiet cycles", $sampled(sfu_slot_req), $sampled(quiet));

  // A due REFRESH is injected at the first idle input cycle, on the next
  // meter of the walk
  a_refresh_injected :
  assert property (@(posedge clk) disable iff (checks_off)
      refresh_due && !sfu_in_valid |=> mtr_op_a == SFU_MTR_OP_REFRESH
      && mtr_index_a == $past(
      refresh_meter
  ))
  else
    $error("due REFRESH of meter %0d not injected at an idle input cycle", $sampled(refresh_meter));

  // AXI4-Lite: one response per request, none without one
  a_write_answered :
  assert property (@(posedge clk) disable iff (checks_off) write_complete |-> ##2 s_axil_bvalid)
  else $error("write taken without a response");

  a_write_response_owed :
  assert property (@(posedge clk) disable iff (checks_off) s_axil_bvalid |-> aw_taken && w_taken)
  else $error("write response without a write");

  a_read_answered :
  assert property (@(posedge clk) disable iff (checks_off) ar_fire |-> ##3 s_axil_rvalid)
  else $error("read taken without a response");

  a_read_response_owed :
  assert property (@(posedge clk) disable iff (checks_off) s_axil_rvalid |-> ar_taken)
  else $error("read response without a read");

  a_one_request_at_a_time :
  assert property (@(posedge clk) disable iff (checks_off)
      !(aw_taken && s_axil_awready) && !(w_taken && s_axil_wready) && !(ar_taken && s_axil_arready))
  else $error("second AXI4-Lite request taken before the response of the first");

  // AXI4-Lite responses
  // Verible splits a system call inside a property over three lines, so the
  // formatter leaves this one as written.
  // verilog_format: off
  property p_response_held(valid, ready, payload);
    @(posedge clk) disable iff (checks_off)
      valid && !ready |=> valid && $stable(payload);
  endproperty
  // verilog_format: on

  a_write_response_held :
  assert property (p_response_held(s_axil_bvalid, s_axil_bready, s_axil_bresp))
  else $error("write response dropped or changed before bready");

  a_read_response_held :
  assert property (p_response_held(s_axil_rvalid, s_axil_rready, {s_axil_rdata, s_axil_rresp}))
  else $error("read response dropped or changed before rready");

  // Cover points
  c_packets_back_to_back :
  cover property (@(posedge clk) disable iff (checks_off) sfu_out_valid ##1 sfu_out_valid);

  c_init_packet :
  cover property (@(posedge clk) disable iff (checks_off) packet_accept && !init_over);

  c_op_between_packets :
  cover property (@(posedge clk) disable iff (checks_off)
      packet_accept ##1 cmd_op_take ##1 packet_accept);

  c_refresh_taken :
  cover property (@(posedge clk) disable iff (checks_off)
      cmd_op_take && cmd_op_kind == SFU_KIND_REFRESH);

  c_completion :
  cover property (@(posedge clk) disable iff (checks_off) cmd_cpl_valid);

  c_slot_req :
  cover property (@(posedge clk) disable iff (checks_off) sfu_slot_req);

  c_offer_waits :
  cover property (@(posedge clk) disable iff (checks_off) cmd_op_valid && sfu_in_valid);

  c_green :
  cover property (@(posedge clk) disable iff (checks_off)
      sfu_out_metered && sfu_out_color == SFU_GREEN);

  c_yellow :
  cover property (@(posedge clk) disable iff (checks_off)
      sfu_out_metered && sfu_out_color == SFU_YELLOW);

  c_red :
  cover property (@(posedge clk) disable iff (checks_off)
      sfu_out_metered && sfu_out_color == SFU_RED);

endmodule

bind dem_sfu_top dem_sfu_top_sva u_dem_sfu_top_sva (
    .clk(clk),
    .rst_n(top_rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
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
    .irq(irq),
    .top_stamp(top_stamp),
    .top_init_done(top_init_done),
    .ctr_init_en(ctr_init_en),
    .ctr_init_index(ctr_init_index),
    .mtr_init_en(mtr_init_en),
    .mtr_init_index(mtr_init_index),
    .cmd_in_idle(top_in_idle),
    .cmd_op_valid(cmd_op_valid),
    .cmd_op_kind(cmd_op_kind),
    .cmd_op_tag(cmd_op_tag),
    .cmd_op_index(cmd_op_index),
    .cmd_op_clear(cmd_op_clear),
    .cmd_op_fill(cmd_op_fill),
    .cmd_op_packets(cmd_op_packets),
    .cmd_op_bytes(cmd_op_bytes),
    .cmd_op_cfg(cmd_op_cfg),
    .cmd_op_take(top_op_take),
    .ctr_op_a(ctr_op_a),
    .ctr_index_a(ctr_index_a),
    .ctr_length_a(top_length_a),
    .ctr_packets_a(ctr_packets_a),
    .ctr_bytes_a(ctr_bytes_a),
    .mtr_op_a(mtr_op_a),
    .mtr_index_a(mtr_index_a),
    .mtr_color_a(mtr_color_a),
    .mtr_now_a(mtr_now_a),
    .mtr_fill_a(mtr_fill_a),
    .mtr_cfg_a(mtr_cfg_a),
    .cmd_cpl_valid(cmd_cpl_valid),
    .cmd_cpl_kind(top_kind_w),
    .cmd_cpl_tag(top_tag_w),
    .cmd_cpl_stamp(top_stamp_w),
    .cmd_out_init(top_out_init_o)
);
