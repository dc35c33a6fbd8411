// Two-port RAM, one read and one write port: behavioural model, or register
// file macros in synthesis
module dem_ram_tp #(
    parameter integer DEPTH = 1024,
    parameter integer WIDTH = 128,
    parameter integer ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 ram_rd_en,
    input  wire [ADDR_BITS-1:0] ram_rd_addr,
    output wire [    WIDTH-1:0] ram_rd_data,
    input  wire                 ram_wr_en,
    input  wire [ADDR_BITS-1:0] ram_wr_addr,
    input  wire [    WIDTH-1:0] ram_wr_data
);

  // Arrays over 4,096 bits are tiled from PDK macros in synthesis
`ifdef SYNTHESIS
  localparam integer MACRO_MIN_BITS = 4096;
  localparam integer USE_MACRO = (DEPTH * WIDTH > MACRO_MIN_BITS) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO != 0) begin : g_macro
      dem_ram_tp_macro #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH),
          .ADDR_BITS(ADDR_BITS)
      ) u_macro (
          .clk(clk),
          .rst_n(rst_n),
          .ram_rd_en(ram_rd_en),
          .ram_rd_addr(ram_rd_addr),
          .ram_rd_data(ram_rd_data),
          .ram_wr_en(ram_wr_en),
          .ram_wr_addr(ram_wr_addr),
          .ram_wr_data(ram_wr_data)
      );
    end else begin : g_model
      reg [WIDTH-1:0] ram_array[0:DEPTH-1];
      reg [WIDTH-1:0] ram_read_word;

      // A read of the word being written takes the old word, as both sample
      // the array before the edge.
      always @(posedge clk) begin
        if (ram_wr_en) begin
          ram_array[ram_wr_addr] <= ram_wr_data;
        end
      end

      // The read word is cleared by a reset, as the macro view's read select
      // is, so that both views read zero until the first read.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ram_read_word <= {WIDTH{1'b0}};
        end else if (ram_rd_en) begin
          ram_read_word <= ram_array[ram_rd_addr];
        end
      end

      assign ram_rd_data = ram_read_word;
    end
  endgenerate

endmodule
