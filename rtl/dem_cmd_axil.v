// AXI4-Lite slave channels of the command unit. Each channel takes one
// transfer and then waits until its response has been accepted. A write is
// performed in the cycle after both its address and its data are held, and a
// read in the cycle after its address is taken. The register file captures
// the read word in the perform cycle and hands it over in the next, where the
// response is registered and held until the master takes it.
module dem_cmd_axil (
    clk,
    rst_n,
    s_axil_awaddr,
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
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    cmd_wr_en,
    cmd_wr_word,
    cmd_wr_data,
    cmd_wr_strb,
    cmd_wr_error,
    cmd_rd_data,
    cmd_rd_error,
    cmd_ar_take,
    cmd_ar_word,
    cmd_aw_take,
    cmd_aw_word
);
  `include "dem_axil.vh"

  localparam integer WORD_BITS = DEM_AXI_WORD_BITS;
  localparam integer STRB_BITS = DEM_AXI_STRB_BITS;
  localparam [DEM_AXI_RESP_BITS-1:0] RESP_OKAY = 2'b00;
  localparam [DEM_AXI_RESP_BITS-1:0] RESP_SLVERR = 2'b10;

  input wire clk;
  input wire rst_n;
  // AXI4-Lite slave. The byte offset bits of the addresses are ignored,
  // because every register is a whole word.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DEM_AXI_ADDR_BITS-1:0] s_axil_awaddr;
  input wire [DEM_AXI_ADDR_BITS-1:0] s_axil_araddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [DEM_AXI_DATA_BITS-1:0] s_axil_wdata;
  input wire [STRB_BITS-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output reg [DEM_AXI_RESP_BITS-1:0] s_axil_bresp;
  output reg s_axil_bvalid;
  input wire s_axil_bready;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output reg [DEM_AXI_DATA_BITS-1:0] s_axil_rdata;
  output reg [DEM_AXI_RESP_BITS-1:0] s_axil_rresp;
  output reg s_axil_rvalid;
  input wire s_axil_rready;
  // register file
  output reg cmd_wr_en;
  output reg [WORD_BITS-1:0] cmd_wr_word;
  output reg [DEM_AXI_DATA_BITS-1:0] cmd_wr_data;
  output reg [STRB_BITS-1:0] cmd_wr_strb;
  input wire cmd_wr_error;
  // read word and error, given in the cycle after the perform cycle
  input wire [DEM_AXI_DATA_BITS-1:0] cmd_rd_data;
  input wire cmd_rd_error;
  // addresses as they are accepted, for decoding ahead of the access
  output wire cmd_ar_take;
  output wire [WORD_BITS-1:0] cmd_ar_word;
  output wire cmd_aw_take;
  output wire [WORD_BITS-1:0] cmd_aw_word;

  reg  cmd_aw_held;
  reg  cmd_rd_en;
  reg  cmd_rd_reply;
  reg  cmd_w_held;

  wire cmd_aw_fire;
  wire cmd_w_fire;
  wire cmd_b_fire;
  wire cmd_ar_fire;
  wire cmd_r_fire;
  wire cmd_wr_start;

  // The readies are gated with the reset so that nothing is accepted while
  // it is asserted, and the slave answers in the first cycle after release.
  assign s_axil_awready = rst_n && !cmd_aw_held;
  assign s_axil_wready = rst_n && !cmd_w_held;
  assign s_axil_arready = rst_n && !cmd_rd_en && !cmd_rd_reply && !s_axil_rvalid;

  assign cmd_aw_fire = s_axil_awvalid && s_axil_awready;
  assign cmd_w_fire = s_axil_wvalid && s_axil_wready;
  assign cmd_b_fire = s_axil_bvalid && s_axil_bready;
  assign cmd_ar_fire = s_axil_arvalid && s_axil_arready;
  assign cmd_r_fire = s_axil_rvalid && s_axil_rready;

  assign cmd_ar_take = cmd_ar_fire;
  assign cmd_ar_word = s_axil_araddr[DEM_AXI_ADDR_BITS-1:DEM_AXI_OFFSET_BITS];
  assign cmd_aw_take = cmd_aw_fire;
  assign cmd_aw_word = s_axil_awaddr[DEM_AXI_ADDR_BITS-1:DEM_AXI_OFFSET_BITS];

  assign cmd_wr_start = (cmd_aw_fire || cmd_aw_held) && (cmd_w_fire || cmd_w_held) &&
      (cmd_aw_fire || cmd_w_fire);

  // Write address and data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_aw_held <= 1'b0;
      cmd_w_held  <= 1'b0;
      cmd_wr_word <= {WORD_BITS{1'b0}};
      cmd_wr_data <= {DEM_AXI_DATA_BITS{1'b0}};
      cmd_wr_strb <= {STRB_BITS{1'b0}};
    end else begin
      if (cmd_aw_fire) begin
        cmd_aw_held <= 1'b1;
        cmd_wr_word <= s_axil_awaddr[DEM_AXI_ADDR_BITS-1:DEM_AXI_OFFSET_BITS];
      end else if (cmd_b_fire) begin
        cmd_aw_held <= 1'b0;
      end
      if (cmd_w_fire) begin
        cmd_w_held  <= 1'b1;
        cmd_wr_data <= s_axil_wdata;
        cmd_wr_strb <= s_axil_wstrb;
      end else if (cmd_b_fire) begin
        cmd_w_held <= 1'b0;
      end
    end
  end

  // Write perform and response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_wr_en     <= 1'b0;
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RESP_OKAY;
    end else begin
      cmd_wr_en <= cmd_wr_start;
      if (cmd_wr_en) begin
        s_axil_bvalid <= 1'b1;
        s_axil_bresp  <= cmd_wr_error ? RESP_SLVERR : RESP_OKAY;
      end else if (cmd_b_fire) begin
        s_axil_bvalid <= 1'b0;
      end
    end
  end

  // Read perform, reply and response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_rd_en     <= 1'b0;
      cmd_rd_reply  <= 1'b0;
      s_axil_rvalid <= 1'b0;
      s_axil_rdata  <= {DEM_AXI_DATA_BITS{1'b0}};
      s_axil_rresp  <= RESP_OKAY;
    end else begin
      cmd_rd_en <= cmd_ar_fire;
      cmd_rd_reply <= cmd_rd_en;
      if (cmd_rd_reply) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rdata  <= cmd_rd_data;
        s_axil_rresp  <= cmd_rd_error ? RESP_SLVERR : RESP_OKAY;
      end else if (cmd_r_fire) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

endmodule
