// Two-port RAM built from the ASAP7 1R1W register file macros, used by the
// two-port wrapper in synthesis. We take the macro whose tiling has the
// smallest footprint, read only the row of macros that holds the word, and
// steer the read data with a one-hot row select registered at the read, so
// the read mux is a balanced AND-OR tree that starts from flops and macros.
module dem_ram_tp_macro #(
    parameter integer DEPTH = 32768,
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

  // Macro kinds
  localparam integer KIND_128X64 = 0;
  localparam integer KIND_64X64 = 1;
  localparam integer KIND_32X46 = 2;
  localparam integer KINDS = 3;

  function integer kind_depth;
    input integer kind;
    begin
      case (kind)
        KIND_128X64: kind_depth = 128;
        KIND_64X64: kind_depth = 64;
        default: kind_depth = 32;
      endcase
    end
  endfunction

  function integer kind_width;
    input integer kind;
    begin
      case (kind)
        KIND_32X46: kind_width = 46;
        default: kind_width = 64;
      endcase
    end
  endfunction

  // LEF size grown by the 2 um placement halo on every side, in square
  // microns
  function integer kind_footprint;
    input integer kind;
    begin
      case (kind)
        KIND_128X64: kind_footprint = 465;
        KIND_64X64: kind_footprint = 396;
        default: kind_footprint = 210;
      endcase
    end
  endfunction

  function integer kind_rows;
    input integer kind;
    begin
      kind_rows = (DEPTH + kind_depth(kind) - 1) / kind_depth(kind);
    end
  endfunction

  function integer kind_cost;
    input integer kind;
    begin
      kind_cost = kind_rows(kind) * ((WIDTH + kind_width(kind) - 1) / kind_width(kind)) *
          kind_footprint(kind);
    end
  endfunction

  function integer pick_kind;
    input integer first;
    integer kind;
    integer best;
    begin
      best = first;
      for (kind = first + 1; kind < KINDS; kind = kind + 1) begin
        if (kind_cost(kind) < kind_cost(best)) begin
          best = kind;
        end
      end
      pick_kind = best;
    end
  endfunction

  // Tiling
  localparam integer KIND = pick_kind(0);
  localparam integer MACRO_DEPTH = kind_depth(KIND);
  localparam integer MACRO_WIDTH = kind_width(KIND);
  localparam integer MACRO_ADDR_BITS = $clog2(MACRO_DEPTH);
  localparam integer ROWS = kind_rows(KIND);
  localparam integer COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROW_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam integer ROW_BITS = (ADDR_BITS > MACRO_ADDR_BITS) ? ADDR_BITS - MACRO_ADDR_BITS : 1;

  // Read mux tree: the rows and the bypass word are its leaves
  localparam integer LEAVES = 1 << $clog2(ROWS + 1);
  localparam integer NODES = 2 * LEAVES - 1;

  // Read select copies, one for each slice of the word, so that no select
  // flop drives the AND gates of the whole word
  localparam integer SLICE_BITS = 32;
  localparam integer SLICES = (WIDTH + SLICE_BITS - 1) / SLICE_BITS;

  // The macros leave a read and a write of the same word at the same edge
  // undefined. We hold each write in a register for a cycle and apply it at
  // the next edge, so a read of the word being written still finds the old
  // word in the macro. A read of the word held in the register takes it from
  // there instead, which is the newest value and spares the macro the clash.
  // A reset drops the held write.
  reg ram_write_pending;
  reg [ADDR_BITS-1:0] ram_write_addr;
  reg [WIDTH-1:0] ram_write_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_write_pending <= 1'b0;
    end else begin
      ram_write_pending <= ram_wr_en;
    end
  end

  always @(posedge clk) begin
    if (ram_wr_en) begin
      ram_write_addr <= ram_wr_addr;
      ram_write_word <= ram_wr_data;
    end
  end

  // Bypass of the held write
  wire ram_read_held;
  reg [SLICES-1:0] ram_bypass_hot;
  reg [WIDTH-1:0] ram_bypass_word;

  assign ram_read_held = ram_write_pending && (ram_rd_addr == ram_write_addr);

  // The held word is taken at every read, so that the address compare
  // drives the select flops and not the enable of a whole word.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_bypass_hot <= {SLICES{1'b0}};
    end else if (ram_rd_en) begin
      ram_bypass_hot <= {SLICES{ram_read_held}};
    end
  end

  always @(posedge clk) begin
    if (ram_rd_en) begin
      ram_bypass_word <= ram_write_word;
    end
  end

  // Address split
  wire [ROW_BITS-1:0] ram_read_row;
  wire [ROW_BITS-1:0] ram_write_row;
  wire [MACRO_ADDR_BITS-1:0] ram_read_macro_addr;
  wire [MACRO_ADDR_BITS-1:0] ram_write_macro_addr;
  wire [ROW_WIDTH-1:0] ram_write_row_word;
  wire [ROWS*WIDTH-1:0] ram_row_rdata;
  wire [NODES*WIDTH-1:0] ram_tree;

  genvar row;
  genvar column;
  genvar slice;
  genvar node;
  generate
    if (ADDR_BITS > MACRO_ADDR_BITS) begin : g_split
      assign ram_read_row = ram_rd_addr[ADDR_BITS-1:MACRO_ADDR_BITS];
      assign ram_write_row = ram_write_addr[ADDR_BITS-1:MACRO_ADDR_BITS];
      assign ram_read_macro_addr = ram_rd_addr[MACRO_ADDR_BITS-1:0];
      assign ram_write_macro_addr = ram_write_addr[MACRO_ADDR_BITS-1:0];
    end else if (ADDR_BITS < MACRO_ADDR_BITS) begin : g_extend
      assign ram_read_row = {ROW_BITS{1'b0}};
      assign ram_write_row = {ROW_BITS{1'b0}};
      assign ram_read_macro_addr = {{(MACRO_ADDR_BITS - ADDR_BITS) {1'b0}}, ram_rd_addr};
      assign ram_write_macro_addr = {{(MACRO_ADDR_BITS - ADDR_BITS) {1'b0}}, ram_write_addr};
    end else begin : g_whole
      assign ram_read_row = {ROW_BITS{1'b0}};
      assign ram_write_row = {ROW_BITS{1'b0}};
      assign ram_read_macro_addr = ram_rd_addr;
      assign ram_write_macro_addr = ram_write_addr;
    end

    // Write data, zero-padded to whole macros
    if (ROW_WIDTH > WIDTH) begin : g_pad
      assign ram_write_row_word = {{(ROW_WIDTH - WIDTH) {1'b0}}, ram_write_word};
    end else begin : g_no_pad
      assign ram_write_row_word = ram_write_word;
    end

    // Macro array
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      localparam integer ROW_NUMBER = row;
      localparam [ROW_BITS-1:0] ROW_INDEX = ROW_NUMBER[ROW_BITS-1:0];

      wire ram_row_read;
      wire ram_row_write;
      reg [SLICES-1:0] ram_row_hot;

      assign ram_row_read  = ram_rd_en && (ram_read_row == ROW_INDEX);
      assign ram_row_write = ram_write_pending && (ram_write_row == ROW_INDEX);

      // One-hot row select, cleared when the bypass supplies the word
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ram_row_hot <= {SLICES{1'b0}};
        end else if (ram_rd_en) begin
          ram_row_hot <= {SLICES{(ram_read_row == ROW_INDEX) && !ram_read_held}};
        end
      end

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        localparam integer LOW_BIT = column * MACRO_WIDTH;
        localparam integer USED_BITS = (WIDTH - LOW_BIT < MACRO_WIDTH) ? WIDTH - LOW_BIT :
            MACRO_WIDTH;

        wire [MACRO_WIDTH-1:0] ram_tile_wdata;
        wire [MACRO_WIDTH-1:0] ram_tile_rdata;

        assign ram_tile_wdata = ram_write_row_word[LOW_BIT+:MACRO_WIDTH];

        case (KIND)
          KIND_128X64: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk(clk),
                .ren_in(ram_row_read),
                .raddr_in(ram_read_macro_addr),
                .rdata_out(ram_tile_rdata),
                .wclk(clk),
                .wen_in(ram_row_write),
                .waddr_in(ram_write_macro_addr),
                .wdata_in(ram_tile_wdata),
                .wmask_in({MACRO_WIDTH{1'b1}})
            );
          end
          KIND_64X64: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk(clk),
                .ren_in(ram_row_read),
                .raddr_in(ram_read_macro_addr),
                .rdata_out(ram_tile_rdata),
                .wclk(clk),
                .wen_in(ram_row_write),
                .waddr_in(ram_write_macro_addr),
                .wdata_in(ram_tile_wdata),
                .wmask_in({MACRO_WIDTH{1'b1}})
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk(clk),
                .ren_in(ram_row_read),
                .raddr_in(ram_read_macro_addr),
                .rdata_out(ram_tile_rdata),
                .wclk(clk),
                .wen_in(ram_row_write),
                .waddr_in(ram_write_macro_addr),
                .wdata_in(ram_tile_wdata),
                .wmask_in({MACRO_WIDTH{1'b1}})
            );
          end
        endcase

        assign ram_row_rdata[row*WIDTH+LOW_BIT+:USED_BITS] = ram_tile_rdata[USED_BITS-1:0];

        // The padding bits of the last column are written as zero and never read.
        if (USED_BITS < MACRO_WIDTH) begin : g_pad_out
          wire [MACRO_WIDTH-USED_BITS-1:0] ram_unused_rdata;

          assign ram_unused_rdata = ram_tile_rdata[MACRO_WIDTH-1:USED_BITS];
        end
      end

      // Tree leaf, a slice at a time
      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
        localparam integer SLICE_LOW = slice * SLICE_BITS;
        localparam integer SLICE_USED = (WIDTH - SLICE_LOW < SLICE_BITS) ? WIDTH - SLICE_LOW :
            SLICE_BITS;

        assign ram_tree[(LEAVES-1+row)*WIDTH+SLICE_LOW+:SLICE_USED] =
            ram_row_rdata[row*WIDTH+SLICE_LOW+:SLICE_USED] & {SLICE_USED{ram_row_hot[slice]}};
      end
    end

    // Bypass leaf, then empty leaves
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_bypass
      localparam integer SLICE_LOW = slice * SLICE_BITS;
      localparam integer SLICE_USED = (WIDTH - SLICE_LOW < SLICE_BITS) ? WIDTH - SLICE_LOW :
          SLICE_BITS;

      assign ram_tree[(LEAVES-1+ROWS)*WIDTH+SLICE_LOW+:SLICE_USED] =
          ram_bypass_word[SLICE_LOW+:SLICE_USED] & {SLICE_USED{ram_bypass_hot[slice]}};
    end

    for (node = LEAVES + ROWS; node < NODES; node = node + 1) begin : g_empty
      assign ram_tree[node*WIDTH+:WIDTH] = {WIDTH{1'b0}};
    end

    // Read mux tree
    for (node = 0; node < LEAVES - 1; node = node + 1) begin : g_node
      assign ram_tree[node*WIDTH+:WIDTH] =
          ram_tree[(2*node+1)*WIDTH+:WIDTH] | ram_tree[(2*node+2)*WIDTH+:WIDTH];
    end
  endgenerate

  assign ram_rd_data = ram_tree[WIDTH-1:0];

endmodule
