// Formal stand-in for the stateful stage's command unit, with the real one's
// ports. It offers any operation in any cycle once the init sweep is done,
// with any index, tag and data, so the pipelines see every sequence of
// software operations and REFRESHes that the real unit can inject and more:
// no queue, pacing or refresh walk orders them, and an offer need not be held
// until it is taken. The AXI4-Lite port, slot request and interrupt are idle.
module dem_sfu_cmd (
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
    cmd_irq,
    cmd_init_done,
    cmd_stamp,
    cmd_in_idle,
    cmd_slot_req,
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
    cmd_cpl_valid,
    cmd_cpl_kind,
    cmd_cpl_tag,
    cmd_cpl_stamp,
    cmd_cpl_packets,
    cmd_cpl_bytes,
    cmd_cpl_cfg,
    cmd_cpl_tc,
    cmd_cpl_tp,
    cmd_out_valid,
    cmd_out_color,
    cmd_out_metered,
    cmd_out_init
);
  `include "dem_axil.vh"
  `include "dem_sfu_defs.vh"

  input wire clk;
  input wire rst_n;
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
  output wire cmd_irq;
  input wire cmd_init_done;
  input wire [SFU_STAMP_BITS-1:0] cmd_stamp;
  input wire cmd_in_idle;
  output wire cmd_slot_req;
  output wire cmd_op_valid;
  output wire [SFU_KIND_BITS-1:0] cmd_op_kind;
  output wire [SFU_TAG_BITS-1:0] cmd_op_tag;
  output wire [SFU_DESC_INDEX_BITS-1:0] cmd_op_index;
  output wire cmd_op_clear;
  output wire cmd_op_fill;
  output wire [SFU_PKT_BITS-1:0] cmd_op_packets;
  output wire [SFU_BYTE_BITS-1:0] cmd_op_bytes;
  output wire [SFU_CFG_BITS-1:0] cmd_op_cfg;
  input wire cmd_op_take;
  input wire cmd_cpl_valid;
  input wire [SFU_KIND_BITS-1:0] cmd_cpl_kind;
  input wire [SFU_TAG_BITS-1:0] cmd_cpl_tag;
  input wire [SFU_STAMP_BITS-1:0] cmd_cpl_stamp;
  input wire [SFU_PKT_BITS-1:0] cmd_cpl_packets;
  input wire [SFU_BYTE_BITS-1:0] cmd_cpl_bytes;
  input wire [SFU_CFG_BITS-1:0] cmd_cpl_cfg;
  input wire [SFU_TOKEN_BITS-1:0] cmd_cpl_tc;
  input wire [SFU_TOKEN_BITS-1:0] cmd_cpl_tp;
  input wire cmd_out_valid;
  input wire [SFU_COLOR_BITS-1:0] cmd_out_color;
  input wire cmd_out_metered;
  input wire cmd_out_init;

  // Offer, free in every cycle (left undriven for the proof)
  wire free_valid;
  wire [SFU_KIND_BITS-1:0] free_kind;
  wire [SFU_TAG_BITS-1:0] free_tag;
  wire [SFU_DESC_INDEX_BITS-1:0] free_index;
  wire free_clear;
  wire free_fill;
  wire [SFU_PKT_BITS-1:0] free_packets;
  wire [SFU_BYTE_BITS-1:0] free_bytes;
  wire [SFU_CFG_BITS-1:0] free_cfg;

  // The real unit moves a command to its issue register and ticks the
  // refresh walk only once the init sweep is done.
  always @(*) begin
    if (!cmd_init_done) begin
      assume (!free_valid);
    end
  end

  // The real unit answers an MTR_SET with a burst above the largest one
  // itself (BADARG), so no such configuration reaches the pipeline. Rates
  // are in range by their width. PIR below CIR is refused too, but the
  // pipelines do not depend on it, so it stays free.
  always @(*) begin
    if (free_valid && (free_kind == SFU_KIND_MTR_SET)) begin
      assume (free_cfg[SFU_CFG_CBS_LSB+:SFU_BURST_BITS] <= SFU_BURST_MAX);
      assume (free_cfg[SFU_CFG_PBS_LSB+:SFU_BURST_BITS] <= SFU_BURST_MAX);
    end
  end

  assign cmd_op_valid = free_valid;
  assign cmd_op_kind = free_kind;
  assign cmd_op_tag = free_tag;
  assign cmd_op_index = free_index;
  assign cmd_op_clear = free_clear;
  assign cmd_op_fill = free_fill;
  assign cmd_op_packets = free_packets;
  assign cmd_op_bytes = free_bytes;
  assign cmd_op_cfg = free_cfg;

  // Idle register port
  assign s_axil_awready = 1'b0;
  assign s_axil_wready = 1'b0;
  assign s_axil_bresp = {DEM_AXI_RESP_BITS{1'b0}};
  assign s_axil_bvalid = 1'b0;
  assign s_axil_arready = 1'b0;
  assign s_axil_rdata = {DEM_AXI_DATA_BITS{1'b0}};
  assign s_axil_rresp = {DEM_AXI_RESP_BITS{1'b0}};
  assign s_axil_rvalid = 1'b0;
  assign cmd_irq = 1'b0;
  assign cmd_slot_req = 1'b0;

endmodule
