// Checker for the AXI4-Lite slave: held responses, one response per request
module dem_cmd_axil_sva (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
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
    cmd_wr_error,
    cmd_rd_en,
    cmd_rd_reply,
    cmd_rd_data,
    cmd_rd_error,
    cmd_ar_take,
    cmd_ar_word
);
  `include "dem_axil.vh"

  localparam integer WORD_BITS = DEM_AXI_ADDR_BITS - 2;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  input logic clk;
  input logic rst_n;
  input logic [DEM_AXI_ADDR_BITS-1:0] s_axil_awaddr;
  input logic s_axil_awvalid;
  input logic s_axil_awready;
  input logic [DEM_AXI_DATA_BITS-1:0] s_axil_wdata;
  input logic s_axil_wvalid;
  input logic s_axil_wready;
  input logic [1:0] s_axil_bresp;
  input logic s_axil_bvalid;
  input logic s_axil_bready;
  input logic [DEM_AXI_ADDR_BITS-1:0] s_axil_araddr;
  input logic s_axil_arvalid;
  input logic s_axil_arready;
  input logic [DEM_AXI_DATA_BITS-1:0] s_axil_rdata;
  input logic [1:0] s_axil_rresp;
  input logic s_axil_rvalid;
  input logic s_axil_rready;
  input logic cmd_wr_en;
  input logic [WORD_BITS-1:0] cmd_wr_word;
  input logic [DEM_AXI_DATA_BITS-1:0] cmd_wr_data;
  input logic cmd_wr_error;
  input logic cmd_rd_en;
  input logic cmd_rd_reply;
  input logic [DEM_AXI_DATA_BITS-1:0] cmd_rd_data;
  input logic cmd_rd_error;
  input logic cmd_ar_take;
  input logic [WORD_BITS-1:0] cmd_ar_word;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  // Requests taken and not yet answered
  logic aw_taken;
  logic w_taken;
  logic write_done;
  logic write_error;
  logic [WORD_BITS-1:0] taken_word;
  logic [DEM_AXI_DATA_BITS-1:0] taken_data;
  logic read_taken;
  logic read_performed;
  logic read_done;
  logic read_error;
  logic [DEM_AXI_DATA_BITS-1:0] read_data;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign b_fire = s_axil_bvalid && s_axil_bready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign r_fire = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_taken <= 1'b0;
      w_taken <= 1'b0;
      write_done <= 1'b0;
      write_error <= 1'b0;
      taken_word <= '0;
      taken_data <= '0;
      read_taken <= 1'b0;
      read_performed <= 1'b0;
      read_done <= 1'b0;
      read_error <= 1'b0;
      read_data <= '0;
    end else begin
      if (aw_fire) begin
        aw_taken <= 1'b1;
        taken_word <= s_axil_awaddr[DEM_AXI_ADDR_BITS-1:2];
      end
      if (w_fire) begin
        w_taken <= 1'b1;
        taken_data <= s_axil_wdata;
      end
      if (cmd_wr_en) begin
        write_done <= 1'b1;
        write_error <= cmd_wr_error;
      end
      if (b_fire) begin
        aw_taken <= 1'b0;
        w_taken <= 1'b0;
        write_done <= 1'b0;
      end
      if (ar_fire) begin
        read_taken <= 1'b1;
      end
      if (cmd_rd_en) begin
        read_performed <= 1'b1;
      end
      if (cmd_rd_reply) begin
        read_done <= 1'b1;
        read_error <= cmd_rd_error;
        read_data <= cmd_rd_data;
      end
      if (r_fire) begin
        read_taken <= 1'b0;
        read_performed <= 1'b0;
        read_done <= 1'b0;
      end
    end
  end

  // Responses held until taken
  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));

  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rresp) &&
      $stable(s_axil_rdata));

  // One write at a time, performed once, answered once
  a_aw_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) aw_taken |-> !s_axil_awready);

  a_w_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) w_taken |-> !s_axil_wready);

  a_write_performed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_wr_en == (aw_taken && w_taken && !write_done));

  a_write_as_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_wr_en |-> cmd_wr_word == taken_word && cmd_wr_data == taken_data);

  a_b_for_write :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid == write_done);

  a_b_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> s_axil_bresp == (write_error ? RESP_SLVERR : RESP_OKAY));

  // One read at a time, performed once, answered once with its data
  a_ar_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) read_taken |-> !s_axil_arready);

  a_read_performed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_rd_en == (read_taken && !read_performed));

  a_read_replied_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_rd_reply == (read_performed && !read_done));

  a_read_as_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_ar_take == ar_fire && (!ar_fire || cmd_ar_word == s_axil_araddr[DEM_AXI_ADDR_BITS-1:2]));

  a_r_for_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid == read_done);

  a_r_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid |-> s_axil_rdata == read_data &&
      s_axil_rresp == (read_error ? RESP_SLVERR : RESP_OKAY));

  c_write_waits_for_bready :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready);

  c_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) r_fire && s_axil_rresp == RESP_SLVERR);

endmodule

bind dem_cmd_axil dem_cmd_axil_sva u_axil_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .cmd_wr_en(cmd_wr_en),
    .cmd_wr_word(cmd_wr_word),
    .cmd_wr_data(cmd_wr_data),
    .cmd_wr_error(cmd_wr_error),
    .cmd_rd_en(cmd_rd_en),
    .cmd_rd_reply(cmd_rd_reply),
    .cmd_rd_data(cmd_rd_data),
    .cmd_rd_error(cmd_rd_error),
    .cmd_ar_take(cmd_ar_take),
    .cmd_ar_word(cmd_ar_word)
);
