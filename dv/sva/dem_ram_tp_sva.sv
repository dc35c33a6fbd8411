// Checks for the two-port RAM wrapper
module dem_ram_tp_sva #(
    parameter integer DEPTH = 1024,
    parameter integer WIDTH = 128,
    parameter integer ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ram_rd_en,
    input logic [ADDR_BITS-1:0] ram_rd_addr,
    input logic [    WIDTH-1:0] ram_rd_data,
    input logic                 ram_wr_en,
    input logic [ADDR_BITS-1:0] ram_wr_addr,
    input logic [    WIDTH-1:0] ram_wr_data
);

  // Access
  a_enables_known :
  assert property (@(posedge clk) !$isunknown({ram_rd_en, ram_wr_en}))
  else $error("RAM enables unknown");

  a_read_known :
  assert property (@(posedge clk) ram_rd_en |-> !$isunknown(ram_rd_addr))
  else $error("RAM read with an unknown address");

  a_write_known :
  assert property (@(posedge clk) ram_wr_en |-> !$isunknown(ram_wr_addr))
  else $error("RAM write with an unknown address");

  a_read_range :
  assert property (@(posedge clk) ram_rd_en |-> (int'(ram_rd_addr) < DEPTH))
  else $error("RAM read at address %0d of %0d", $sampled(ram_rd_addr), DEPTH);

  a_write_range :
  assert property (@(posedge clk) ram_wr_en |-> (int'(ram_wr_addr) < DEPTH))
  else $error("RAM write at address %0d of %0d", $sampled(ram_wr_addr), DEPTH);

  // Read data holds until the next read
  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !ram_rd_en |=> ram_rd_data === $past(
      ram_rd_data
  ))
  else $error("RAM read data changed without a read");

  // Shadow of every word written. The read takes the shadow before this
  // edge's write is applied, so a read of the word being written expects the
  // old word. Words never written are not checked. The macro view drops the
  // write of the edge before a reset and writes made during it, so those
  // words are not checked either until they are written again.
  logic [WIDTH-1:0] shadow_words[DEPTH];
  logic shadow_written[DEPTH];
  logic shadow_read_known;
  logic shadow_read_zero;
  logic [WIDTH-1:0] shadow_read_word;
  logic shadow_last_write;
  logic [ADDR_BITS-1:0] shadow_last_addr;

  initial begin
    foreach (shadow_written[index]) begin
      shadow_written[index] = 1'b0;
    end
    shadow_read_known = 1'b0;
    shadow_read_zero  = 1'b0;
    shadow_read_word  = '0;
    shadow_last_write = 1'b0;
    shadow_last_addr  = '0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_read_known <= 1'b0;
      shadow_read_zero  <= 1'b1;
      shadow_last_write <= 1'b0;
      if (shadow_last_write) begin
        shadow_written[shadow_last_addr] <= 1'b0;
      end
      if ((ram_wr_en === 1'b1) && !$isunknown(ram_wr_addr) && (int'(ram_wr_addr) < DEPTH)) begin
        shadow_written[ram_wr_addr] <= 1'b0;
      end
    end else begin
      if ((ram_rd_en === 1'b1) && !$isunknown(ram_rd_addr) && (int'(ram_rd_addr) < DEPTH)) begin
        shadow_read_known <= shadow_written[ram_rd_addr];
        shadow_read_word  <= shadow_words[ram_rd_addr];
        shadow_read_zero  <= 1'b0;
      end else if (ram_rd_en !== 1'b0) begin
        shadow_read_known <= 1'b0;
        shadow_read_zero  <= 1'b0;
      end
      if ((ram_wr_en === 1'b1) && !$isunknown(ram_wr_addr) && (int'(ram_wr_addr) < DEPTH)) begin
        shadow_written[ram_wr_addr] <= 1'b1;
        shadow_words[ram_wr_addr]   <= ram_wr_data;
      end
      shadow_last_write <= (ram_wr_en === 1'b1);
      shadow_last_addr  <= ram_wr_addr;
    end
  end

  // Reset clears the read data until the next read
  a_read_reset :
  assert property (@(posedge clk) shadow_read_zero |-> ram_rd_data === '0)
  else $error("RAM read data %h after reset, before any read", $sampled(ram_rd_data));

  a_read_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_read_known |-> ram_rd_data === shadow_read_word)
  else
    $error(
        "RAM read data %h, the word last written is %h",
        $sampled(
            ram_rd_data
        ),
        $sampled(
            shadow_read_word
        )
    );

  c_read_during_write :
  cover property (@(posedge clk) ram_rd_en && ram_wr_en && (ram_rd_addr == ram_wr_addr));

  c_read_after_reset :
  cover property (@(posedge clk) shadow_read_zero && rst_n && ram_rd_en);

endmodule

bind dem_ram_tp dem_ram_tp_sva #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .ADDR_BITS(ADDR_BITS)
) u_dem_ram_tp_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ram_rd_en(ram_rd_en),
    .ram_rd_addr(ram_rd_addr),
    .ram_rd_data(ram_rd_data),
    .ram_wr_en(ram_wr_en),
    .ram_wr_addr(ram_wr_addr),
    .ram_wr_data(ram_wr_data)
);
