// Formal harness of the AXI4-Lite slave: held responses, one response per request
module dem_cmd_axil_formal (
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
    input logic cmd_wr_error,
    input logic [31:0] cmd_rd_data,
    input logic cmd_rd_error
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  localparam integer WORD_BITS = DEM_AXI_ADDR_BITS - 2;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic s_axil_awready;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic cmd_wr_en;
  logic [WORD_BITS-1:0] cmd_wr_word;
  logic [31:0] cmd_wr_data;
  logic [3:0] cmd_wr_strb;
  logic cmd_ar_take;
  logic [WORD_BITS-1:0] cmd_ar_word;
  logic cmd_aw_take;
  logic [WORD_BITS-1:0] cmd_aw_word;

  dem_cmd_axil u_axil (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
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
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .cmd_wr_en(cmd_wr_en),
      .cmd_wr_word(cmd_wr_word),
      .cmd_wr_data(cmd_wr_data),
      .cmd_wr_strb(cmd_wr_strb),
      .cmd_wr_error(cmd_wr_error),
      .cmd_rd_data(cmd_rd_data),
      .cmd_rd_error(cmd_rd_error),
      .cmd_ar_take(cmd_ar_take),
      .cmd_ar_word(cmd_ar_word),
      .cmd_aw_take(cmd_aw_take),
      .cmd_aw_word(cmd_aw_word)
  );

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign b_fire = s_axil_bvalid && s_axil_bready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign r_fire = s_axil_rvalid && s_axil_rready;

  logic started = 1'b0;
  logic in_reset_past;

  // Master side as last seen
  logic aw_wait;
  logic w_wait;
  logic ar_wait;
  logic [11:0] awaddr_past;
  logic [31:0] wdata_past;
  logic [3:0] wstrb_past;
  logic [11:0] araddr_past;

  // Slave side as last seen
  logic bvalid_wait;
  logic rvalid_wait;
  logic [1:0] bresp_past;
  logic [1:0] rresp_past;
  logic [31:0] rdata_past;

  // Requests owed a response
  logic aw_taken;
  logic w_taken;
  logic [WORD_BITS-1:0] taken_word;
  logic [31:0] taken_data;
  logic [3:0] taken_strb;
  logic write_done;
  logic write_error;
  logic read_taken;
  logic read_performed;
  logic read_done;
  logic [31:0] read_data;
  logic read_error;

  // The proof starts in reset
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // The master keeps each valid, with its address or data, until it is
  // taken, as AXI requires of every master. A reset may drop it.
  always_comb begin
    if (rst_n && !in_reset_past) begin
      if (aw_wait) begin
        assume (s_axil_awvalid && (s_axil_awaddr == awaddr_past));
      end
      if (w_wait) begin
        assume (s_axil_wvalid && (s_axil_wdata == wdata_past) && (s_axil_wstrb == wstrb_past));
      end
      if (ar_wait) begin
        assume (s_axil_arvalid && (s_axil_araddr == araddr_past));
      end
    end
  end

  always_ff @(posedge clk) begin
    started <= 1'b1;
    in_reset_past <= !rst_n;
    aw_wait <= s_axil_awvalid && !s_axil_awready;
    w_wait <= s_axil_wvalid && !s_axil_wready;
    ar_wait <= s_axil_arvalid && !s_axil_arready;
    awaddr_past <= s_axil_awaddr;
    wdata_past <= s_axil_wdata;
    wstrb_past <= s_axil_wstrb;
    araddr_past <= s_axil_araddr;
    bvalid_wait <= s_axil_bvalid && !s_axil_bready;
    rvalid_wait <= s_axil_rvalid && !s_axil_rready;
    bresp_past <= s_axil_bresp;
    rresp_past <= s_axil_rresp;
    rdata_past <= s_axil_rdata;
  end

  // Shadow of the requests taken and the work done for them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_taken <= 1'b0;
      w_taken <= 1'b0;
      taken_word <= '0;
      taken_data <= '0;
      taken_strb <= '0;
      write_done <= 1'b0;
      write_error <= 1'b0;
      read_taken <= 1'b0;
      read_performed <= 1'b0;
      read_done <= 1'b0;
      read_data <= '0;
      read_error <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_taken <= 1'b1;
        taken_word <= s_axil_awaddr[11:2];
      end
      if (w_fire) begin
        w_taken <= 1'b1;
        taken_data <= s_axil_wdata;
        taken_strb <= s_axil_wstrb;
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
      if (u_axil.cmd_rd_en) begin
        read_performed <= 1'b1;
      end
      if (u_axil.cmd_rd_reply) begin
        read_done <= 1'b1;
        read_data <= cmd_rd_data;
        read_error <= cmd_rd_error;
      end
      if (r_fire) begin
        read_taken <= 1'b0;
        read_performed <= 1'b0;
        read_done <= 1'b0;
      end
    end
  end

  always_comb begin
    if (!rst_n) begin
      // Nothing is accepted in reset
      assert (!s_axil_awready && !s_axil_wready && !s_axil_arready);
    end else if (started) begin
      // Responses are held, unchanged, until taken
      if (!in_reset_past && bvalid_wait) begin
        assert (s_axil_bvalid && (s_axil_bresp == bresp_past));
      end
      if (!in_reset_past && rvalid_wait) begin
        assert (s_axil_rvalid && (s_axil_rresp == rresp_past) && (s_axil_rdata == rdata_past));
      end

      // One write at a time: no second address or data before the response
      assert (!(aw_taken && s_axil_awready));
      assert (!(w_taken && s_axil_wready));

      // Each write is performed exactly once, in the cycle after both halves
      // are taken, with the address and data taken, and answered in the
      // next cycle with its own status
      assert (cmd_wr_en == (aw_taken && w_taken && !write_done));
      assert (u_axil.cmd_aw_held == aw_taken);
      assert (u_axil.cmd_w_held == w_taken);
      if (aw_taken) begin
        assert (cmd_wr_word == taken_word);
      end
      if (w_taken) begin
        assert ((cmd_wr_data == taken_data) && (cmd_wr_strb == taken_strb));
      end
      assert (s_axil_bvalid == write_done);
      if (s_axil_bvalid) begin
        assert (aw_taken && w_taken);
        assert (s_axil_bresp == (write_error ? RESP_SLVERR : RESP_OKAY));
      end

      // One read at a time, performed once, answered with the data given in
      // the cycle after the perform cycle
      assert (!(read_taken && s_axil_arready));
      assert (u_axil.cmd_rd_en == (read_taken && !read_performed));
      assert (u_axil.cmd_rd_reply == (read_performed && !read_done));
      assert (cmd_ar_take == ar_fire);
      if (ar_fire) begin
        assert (cmd_ar_word == s_axil_araddr[11:2]);
      end
      assert (s_axil_rvalid == read_done);
      if (s_axil_rvalid) begin
        assert (read_taken && (s_axil_rdata == read_data));
        assert (s_axil_rresp == (read_error ? RESP_SLVERR : RESP_OKAY));
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_n && started) begin
      cover (b_fire && s_axil_bresp == RESP_SLVERR);
      cover (r_fire && (s_axil_rresp == RESP_SLVERR));
      cover (w_fire && aw_taken);
    end
  end

endmodule
