// Port bundles of dem_sfu_top for the class-based testbench. Index and length
// signals have their full-size widths, and the top connects the low bits that
// the size uses.

// Clock, reset, interrupt and edge counts
interface dem_sfu_sys_if (
    input logic clk
);
  logic rst_n;
  logic irq;

  // Edges since time 0, and edges with rst_n sampled high since it was last
  // sampled low, both counted before the current edge
  longint unsigned cycle;
  longint unsigned edges;
endinterface

// AXI4-Lite slave port
interface dem_sfu_axil_if (
    input logic clk,
    input logic rst_n
);
  logic [11:0] awaddr;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [11:0] araddr;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;
endinterface

// Packet input, result output and slot request
interface dem_sfu_pkt_if (
    input logic clk,
    input logic rst_n
);
  logic in_valid;
  logic in_ctr_en;
  logic [14:0] in_ctr_index;
  logic in_mtr_en;
  logic [14:0] in_mtr_index;
  logic [13:0] in_length;
  logic [1:0] in_color;
  logic [15:0] in_tag;

  logic out_valid;
  logic [1:0] out_color;
  logic [15:0] out_tag;
  logic out_counted;
  logic out_metered;

  logic slot_req;
endinterface
