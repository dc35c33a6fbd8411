// Stateful stage top level. It synchronizes the reset, counts the cycle stamp,
// runs the init sweep and owns the spine that carries each slot's kind, tag,
// pre-color, init flag and stamp from accept to write. A slot is a packet from
// the port or, in an idle input cycle, the operation offered by the command
// unit, and the result port and the completion are taken from the write stage.
module dem_sfu_top (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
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
    irq
);
  `include "dem_axil.vh"
  `include "dem_sfu_defs.vh"

  input wire clk;
  input wire rst_n;
  // AXI4-Lite slave
  input wire [DEM_AXI_ADDR_BITS-1:0] s_axil_awaddr;
  input wire [DEM_AXI_PROT_BITS-1:0] s_axil_awprot;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [DEM_AXI_DATA_BITS-1:0] s_axil_wdata;
  input wire [DEM_AXI_STRB_BITS-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [DEM_AXI_RESP_BITS-1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [DEM_AXI_ADDR_BITS-1:0] s_axil_araddr;
  input wire [DEM_AXI_PROT_BITS-1:0] s_axil_arprot;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [DEM_AXI_DATA_BITS-1:0] s_axil_rdata;
  output wire [DEM_AXI_RESP_BITS-1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  // packet port
  input wire sfu_in_valid;
  input wire sfu_in_ctr_en;
  input wire [SFU_CTR_INDEX_BITS-1:0] sfu_in_ctr_index;
  input wire sfu_in_mtr_en;
  input wire [SFU_MTR_INDEX_BITS-1:0] sfu_in_mtr_index;
  input wire [SFU_LEN_BITS-1:0] sfu_in_length;
  input wire [SFU_COLOR_BITS-1:0] sfu_in_color;
  input wire [SFU_TAG_BITS-1:0] sfu_in_tag;
  // result port
  output wire sfu_out_valid;
  output wire [SFU_COLOR_BITS-1:0] sfu_out_color;
  output wire [SFU_TAG_BITS-1:0] sfu_out_tag;
  output wire sfu_out_counted;
  output wire sfu_out_metered;
  // slot request and interrupt
  output wire sfu_slot_req;
  output wire irq;

  // Last stamps of the init sweep
  localparam [SFU_STAMP_BITS-1:0] TOP_CTR_INIT_LAST = SFU_CTR_ENTRIES - 1;
  localparam [SFU_STAMP_BITS-1:0] TOP_MTR_INIT_LAST = SFU_MTR_ENTRIES - 1;
  localparam [SFU_STAMP_BITS-1:0] TOP_INIT_LAST = SFU_INIT_CYCLES - 1;

  integer stage;

  // Internal reset
  wire top_rst_n;

  // Counter pipeline
  wire [SFU_PKT_BITS-1:0] ctr_packets_w;
  wire [SFU_BYTE_BITS-1:0] ctr_bytes_w;

  // Meter pipeline
  wire mtr_metered_w;
  wire [SFU_COLOR_BITS-1:0] mtr_color_w;
  wire [SFU_CFG_BITS-1:0] mtr_cfg_w;
  wire [SFU_TOKEN_BITS-1:0] mtr_tc_w;
  wire [SFU_TOKEN_BITS-1:0] mtr_tp_w;

  // Command unit
  wire cmd_irq;
  wire cmd_slot_req;
  wire cmd_op_valid;
  wire [SFU_KIND_BITS-1:0] cmd_op_kind;
  wire [SFU_TAG_BITS-1:0] cmd_op_tag;
  // The descriptor index is wider than either index, and the command unit
  // has checked its range before it offers the operation.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SFU_DESC_INDEX_BITS-1:0] cmd_op_index;
  /* verilator lint_on UNUSEDSIGNAL */
  wire cmd_op_clear;
  wire cmd_op_fill;
  wire [SFU_PKT_BITS-1:0] cmd_op_packets;
  wire [SFU_BYTE_BITS-1:0] cmd_op_bytes;
  wire [SFU_CFG_BITS-1:0] cmd_op_cfg;

  // Stamp and init sweep
  reg [SFU_STAMP_BITS-1:0] top_stamp;
  reg top_ctr_init_run;
  reg top_mtr_init_run;
  reg top_init_done;
  wire ctr_init_en;
  wire [SFU_CTR_INDEX_BITS-1:0] ctr_init_index;
  wire mtr_init_en;
  wire [SFU_MTR_INDEX_BITS-1:0] mtr_init_index;

  // Input registers
  reg [SFU_CTR_OP_BITS-1:0] ctr_op_a;
  reg [SFU_CTR_INDEX_BITS-1:0] ctr_index_a;
  reg [SFU_PKT_BITS-1:0] ctr_packets_a;
  reg [SFU_BYTE_BITS-1:0] ctr_bytes_a;
  reg [SFU_MTR_OP_BITS-1:0] mtr_op_a;
  reg [SFU_MTR_INDEX_BITS-1:0] mtr_index_a;
  reg mtr_fill_a;
  reg [SFU_CFG_BITS-1:0] mtr_cfg_a;
  reg [SFU_LEN_BITS-1:0] top_length_a;

  // Spine registers, indexed by stage
  reg [SFU_KIND_BITS-1:0] top_kind_stage[SFU_STAGE_A:SFU_STAGE_W];
  reg top_count_stage[SFU_STAGE_A:SFU_STAGE_W];
  reg top_init_stage[SFU_STAGE_A:SFU_STAGE_W];
  reg [SFU_TAG_BITS-1:0] top_tag_stage[SFU_STAGE_A:SFU_STAGE_W];
  reg [SFU_COLOR_BITS-1:0] top_color_stage[SFU_STAGE_A:SFU_STAGE_W];
  reg [SFU_STAMP_BITS-1:0] top_stamp_stage[SFU_STAGE_A:SFU_STAGE_W];

  // Output registers
  reg top_out_valid_o;
  reg [SFU_COLOR_BITS-1:0] top_out_color_o;
  reg [SFU_TAG_BITS-1:0] top_out_tag_o;
  reg top_out_counted_o;
  reg top_out_metered_o;
  reg top_out_init_o;

  // Reset synchronizer
  dem_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_sync(top_rst_n)
  );

  // Cycle stamp. It reads 0 in the cycle before the first accept edge, so
  // that edge has stamp 0, and it wraps freely.
  always @(posedge clk or negedge top_rst_n) begin
    if (!top_rst_n) begin
      top_stamp <= {SFU_STAMP_BITS{1'b0}};
    end else begin
      top_stamp <= top_stamp + 1'b1;
    end
  end

  // Init sweep. The run and done bits are sticky flops rather than compares
  // with the stamp, which would come true again once the stamp wraps. The run
  // bits reset high so that index 0 is written in the first cycle after
  // reset, which also writes it harmlessly while reset is asserted.
  always @(posedge clk or negedge top_rst_n) begin
    if (!top_rst_n) begin
      top_ctr_init_run <= 1'b1;
      top_mtr_init_run <= 1'b1;
      top_init_done <= 1'b0;
    end else begin
      if (top_stamp == TOP_CTR_INIT_LAST) begin
        top_ctr_init_run <= 1'b0;
      end
      if (top_stamp == TOP_MTR_INIT_LAST) begin
        top_mtr_init_run <= 1'b0;
      end
      if (top_stamp == TOP_INIT_LAST) begin
        top_init_done <= 1'b1;
      end
    end
  end

  assign ctr_init_en = top_ctr_init_run;
  assign ctr_init_index = top_stamp[SFU_CTR_INDEX_BITS-1:0];
  assign mtr_init_en = top_mtr_init_run;
  assign mtr_init_index = top_stamp[SFU_MTR_INDEX_BITS-1:0];

  // Accept mux. An idle input cycle takes the offered operation, if any, and
  // nothing is taken while the internal reset is asserted.
  wire top_in_idle;
  wire top_op_take;
  reg [SFU_KIND_BITS-1:0] top_kind_in;
  reg top_count_in;
  reg [SFU_CTR_OP_BITS-1:0] top_ctr_op_in;
  reg [SFU_MTR_OP_BITS-1:0] top_mtr_op_in;

  assign top_in_idle = top_rst_n & ~sfu_in_valid;
  assign top_op_take = top_in_idle & cmd_op_valid;

  always @(*) begin
    top_kind_in   = SFU_KIND_NONE;
    top_count_in  = 1'b0;
    top_ctr_op_in = SFU_CTR_OP_NONE;
    top_mtr_op_in = SFU_MTR_OP_NONE;
    if (sfu_in_valid) begin
      top_kind_in  = SFU_KIND_PACKET;
      top_count_in = sfu_in_ctr_en & top_init_done;
      if (sfu_in_ctr_en && top_init_done) begin
        top_ctr_op_in = SFU_CTR_OP_ADD;
      end
      if (sfu_in_mtr_en && top_init_done) begin
        top_mtr_op_in = SFU_MTR_OP_PACKET;
      end
    end else if (cmd_op_valid) begin
      top_kind_in = cmd_op_kind;
      case (cmd_op_kind)
        SFU_KIND_CTR_READ: begin
          top_ctr_op_in = cmd_op_clear ? SFU_CTR_OP_CLEAR : SFU_CTR_OP_READ;
        end
        SFU_KIND_CTR_WRITE: begin
          top_ctr_op_in = SFU_CTR_OP_WRITE;
        end
        SFU_KIND_MTR_SET: begin
          top_mtr_op_in = SFU_MTR_OP_SET;
        end
        SFU_KIND_MTR_READ: begin
          top_mtr_op_in = SFU_MTR_OP_READ;
        end
        SFU_KIND_REFRESH: begin
          top_mtr_op_in = SFU_MTR_OP_REFRESH;
        end
        default: begin
          top_kind_in = SFU_KIND_NONE;
        end
      endcase
    end
  end

  // Input registers: control
  always @(posedge clk or negedge top_rst_n) begin
    if (!top_rst_n) begin
      ctr_op_a <= SFU_CTR_OP_NONE;
      mtr_op_a <= SFU_MTR_OP_NONE;
    end else begin
      ctr_op_a <= top_ctr_op_in;
      mtr_op_a <= top_mtr_op_in;
    end
  end

  // Input registers: data. The wide operation data is loaded only when an
  // operation takes the slot.
  always @(posedge clk) begin
    top_length_a <= sfu_in_valid ? sfu_in_length : {SFU_LEN_BITS{1'b0}};
    ctr_index_a  <= sfu_in_valid ? sfu_in_ctr_index : cmd_op_index[SFU_CTR_INDEX_BITS-1:0];
    mtr_index_a  <= sfu_in_valid ? sfu_in_mtr_index : cmd_op_index[SFU_MTR_INDEX_BITS-1:0];
    if (top_op_take) begin
      ctr_packets_a <= cmd_op_packets;
      ctr_bytes_a <= cmd_op_bytes;
      mtr_fill_a <= cmd_op_fill;
      mtr_cfg_a <= cmd_op_cfg;
    end
  end

  // Spine control
  always @(posedge clk or negedge top_rst_n) begin
    if (!top_rst_n) begin
      for (stage = SFU_STAGE_A; stage <= SFU_STAGE_W; stage = stage + 1) begin
        top_kind_stage[stage]  <= SFU_KIND_NONE;
        top_count_stage[stage] <= 1'b0;
        top_init_stage[stage]  <= 1'b0;
      end
    end else begin
      top_kind_stage[SFU_STAGE_A]  <= top_kind_in;
      top_count_stage[SFU_STAGE_A] <= top_count_in;
      top_init_stage[SFU_STAGE_A]  <= sfu_in_valid & ~top_init_done;
      for (stage = SFU_STAGE_A + 1; stage <= SFU_STAGE_W; stage = stage + 1) begin
        top_kind_stage[stage]  <= top_kind_stage[stage-1];
        top_count_stage[stage] <= top_count_stage[stage-1];
        top_init_stage[stage]  <= top_init_stage[stage-1];
      end
    end
  end

  // Spine data
  always @(posedge clk) begin
    top_tag_stage[SFU_STAGE_A]   <= sfu_in_valid ? sfu_in_tag : cmd_op_tag;
    top_color_stage[SFU_STAGE_A] <= sfu_in_color;
    top_stamp_stage[SFU_STAGE_A] <= top_stamp;
    for (stage = SFU_STAGE_A + 1; stage <= SFU_STAGE_W; stage = stage + 1) begin
      top_tag_stage[stage]   <= top_tag_stage[stage-1];
      top_color_stage[stage] <= top_color_stage[stage-1];
      top_stamp_stage[stage] <= top_stamp_stage[stage-1];
    end
  end

  // Stage taps
  wire [SFU_COLOR_BITS-1:0] mtr_color_a;
  wire [SFU_TS_BITS-1:0] mtr_now_a;
  wire [SFU_KIND_BITS-1:0] top_kind_w;
  wire top_packet_w;
  wire top_count_w;
  wire top_init_w;
  wire [SFU_TAG_BITS-1:0] top_tag_w;
  wire [SFU_COLOR_BITS-1:0] top_color_w;
  wire [SFU_STAMP_BITS-1:0] top_stamp_w;

  assign mtr_color_a = top_color_stage[SFU_STAGE_A];
  assign mtr_now_a = top_stamp_stage[SFU_STAGE_A][SFU_TS_BITS-1:0];
  assign top_kind_w = top_kind_stage[SFU_STAGE_W];
  assign top_packet_w = (top_kind_w == SFU_KIND_PACKET);
  assign top_count_w = top_count_stage[SFU_STAGE_W];
  assign top_init_w = top_init_stage[SFU_STAGE_W];
  assign top_tag_w = top_tag_stage[SFU_STAGE_W];
  assign top_color_w = top_color_stage[SFU_STAGE_W];
  assign top_stamp_w = top_stamp_stage[SFU_STAGE_W];

  // Completion hand-over
  wire cmd_cpl_valid;

  assign cmd_cpl_valid = (top_kind_w == SFU_KIND_CTR_READ) | (top_kind_w == SFU_KIND_CTR_WRITE) |
      (top_kind_w == SFU_KIND_MTR_SET) | (top_kind_w == SFU_KIND_MTR_READ);

  // Output registers
  always @(posedge clk or negedge top_rst_n) begin
    if (!top_rst_n) begin
      top_out_valid_o   <= 1'b0;
      top_out_counted_o <= 1'b0;
      top_out_metered_o <= 1'b0;
      top_out_init_o    <= 1'b0;
    end else begin
      top_out_valid_o   <= top_packet_w;
      top_out_counted_o <= top_packet_w & top_count_w;
      top_out_metered_o <= top_packet_w & mtr_metered_w;
      top_out_init_o    <= top_packet_w & top_init_w;
    end
  end

  always @(posedge clk) begin
    top_out_color_o <= mtr_metered_w ? mtr_color_w : top_color_w;
    top_out_tag_o   <= top_tag_w;
  end

  assign sfu_out_valid = top_out_valid_o;
  assign sfu_out_color = top_out_color_o;
  assign sfu_out_tag = top_out_tag_o;
  assign sfu_out_counted = top_out_counted_o;
  assign sfu_out_metered = top_out_metered_o;
  assign sfu_slot_req = cmd_slot_req;
  assign irq = cmd_irq;

  // Counter pipeline
  dem_sfu_ctr u_ctr (
      .clk(clk),
      .rst_n(top_rst_n),
      .ctr_init_en(ctr_init_en),
      .ctr_init_index(ctr_init_index),
      .ctr_op_a(ctr_op_a),
      .ctr_index_a(ctr_index_a),
      .ctr_length_a(top_length_a),
      .ctr_packets_a(ctr_packets_a),
      .ctr_bytes_a(ctr_bytes_a),
      .ctr_packets_w(ctr_packets_w),
      .ctr_bytes_w(ctr_bytes_w)
  );

  // Meter pipeline
  dem_sfu_mtr u_mtr (
      .clk(clk),
      .rst_n(top_rst_n),
      .mtr_init_en(mtr_init_en),
      .mtr_init_index(mtr_init_index),
      .mtr_op_a(mtr_op_a),
      .mtr_index_a(mtr_index_a),
      .mtr_length_a(top_length_a),
      .mtr_color_a(mtr_color_a),
      .mtr_now_a(mtr_now_a),
      .mtr_fill_a(mtr_fill_a),
      .mtr_cfg_a(mtr_cfg_a),
      .mtr_metered_w(mtr_metered_w),
      .mtr_color_w(mtr_color_w),
      .mtr_cfg_w(mtr_cfg_w),
      .mtr_tc_w(mtr_tc_w),
      .mtr_tp_w(mtr_tp_w)
  );

  // Command unit
  dem_sfu_cmd u_cmd (
      .clk(clk),
      .rst_n(top_rst_n),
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
      .cmd_irq(cmd_irq),
      .cmd_init_done(top_init_done),
      .cmd_stamp(top_stamp),
      .cmd_in_idle(top_in_idle),
      .cmd_slot_req(cmd_slot_req),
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
      .cmd_cpl_valid(cmd_cpl_valid),
      .cmd_cpl_kind(top_kind_w),
      .cmd_cpl_tag(top_tag_w),
      .cmd_cpl_stamp(top_stamp_w),
      .cmd_cpl_packets(ctr_packets_w),
      .cmd_cpl_bytes(ctr_bytes_w),
      .cmd_cpl_cfg(mtr_cfg_w),
      .cmd_cpl_tc(mtr_tc_w),
      .cmd_cpl_tp(mtr_tp_w),
      .cmd_out_valid(top_out_valid_o),
      .cmd_out_color(top_out_color_o),
      .cmd_out_metered(top_out_metered_o),
      .cmd_out_init(top_out_init_o)
  );

endmodule
