// Flop FIFO with the head visible while the FIFO is not empty
module dem_fifo #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 8,
    parameter integer LEVEL_BITS = $clog2(DEPTH + 1)
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  fifo_push,
    input  wire [     WIDTH-1:0] fifo_push_data,
    input  wire                  fifo_pop,
    output wire [     WIDTH-1:0] fifo_head,
    output wire                  fifo_empty,
    output wire                  fifo_full,
    output wire [LEVEL_BITS-1:0] fifo_level
);

  localparam integer PTR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer PTR_LAST_INDEX = DEPTH - 1;
  localparam [PTR_BITS-1:0] PTR_LAST = PTR_LAST_INDEX[PTR_BITS-1:0];
  localparam [LEVEL_BITS-1:0] LEVEL_FULL = DEPTH[LEVEL_BITS-1:0];
  localparam [LEVEL_BITS-1:0] LEVEL_ONE = {{(LEVEL_BITS - 1) {1'b0}}, 1'b1};

  // Entries are kept in one flat vector rather than an array so that
  // synthesis builds them from flops and never infers a memory.
  reg [DEPTH*WIDTH-1:0] fifo_store;
  reg [WIDTH-1:0] fifo_head_mux;
  reg [PTR_BITS-1:0] fifo_write_ptr;
  reg [PTR_BITS-1:0] fifo_read_ptr;
  reg [LEVEL_BITS-1:0] fifo_count;

  wire fifo_do_pop;
  wire fifo_do_push;

  integer write_entry;
  integer read_entry;

  // A push to a full FIFO or a pop from an empty one is dropped to keep the
  // pointers consistent. The bound checker reports both.
  assign fifo_do_pop  = fifo_pop && !fifo_empty;
  assign fifo_do_push = fifo_push && (!fifo_full || fifo_do_pop);

  // Storage
  always @(posedge clk) begin
    for (write_entry = 0; write_entry < DEPTH; write_entry = write_entry + 1) begin
      if (fifo_do_push && (fifo_write_ptr == write_entry[PTR_BITS-1:0])) begin
        fifo_store[write_entry*WIDTH+:WIDTH] <= fifo_push_data;
      end
    end
  end

  // Head select
  always @(*) begin
    fifo_head_mux = {WIDTH{1'b0}};
    for (read_entry = 0; read_entry < DEPTH; read_entry = read_entry + 1) begin
      fifo_head_mux = fifo_head_mux |
          (fifo_store[read_entry*WIDTH+:WIDTH] &
           {WIDTH{fifo_read_ptr == read_entry[PTR_BITS-1:0]}});
    end
  end

  // Pointers and level
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_write_ptr <= {PTR_BITS{1'b0}};
      fifo_read_ptr  <= {PTR_BITS{1'b0}};
      fifo_count     <= {LEVEL_BITS{1'b0}};
    end else begin
      if (fifo_do_push) begin
        fifo_write_ptr <= (fifo_write_ptr == PTR_LAST) ? {PTR_BITS{1'b0}} : fifo_write_ptr + 1'b1;
      end
      if (fifo_do_pop) begin
        fifo_read_ptr <= (fifo_read_ptr == PTR_LAST) ? {PTR_BITS{1'b0}} : fifo_read_ptr + 1'b1;
      end
      if (fifo_do_push && !fifo_do_pop) begin
        fifo_count <= fifo_count + LEVEL_ONE;
      end else if (fifo_do_pop && !fifo_do_push) begin
        fifo_count <= fifo_count - LEVEL_ONE;
      end
    end
  end

  assign fifo_head  = fifo_head_mux;
  assign fifo_empty = (fifo_count == {LEVEL_BITS{1'b0}});
  assign fifo_full  = (fifo_count == LEVEL_FULL);
  assign fifo_level = fifo_count;

endmodule
