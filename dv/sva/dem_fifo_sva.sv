// Checker for dem_fifo: legal requests, level and head
module dem_fifo_sva #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 8,
    parameter integer LEVEL_BITS = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  fifo_push,
    input logic [     WIDTH-1:0] fifo_push_data,
    input logic                  fifo_pop,
    input logic [     WIDTH-1:0] fifo_head,
    input logic                  fifo_empty,
    input logic                  fifo_full,
    input logic [LEVEL_BITS-1:0] fifo_level
);

  localparam logic [LEVEL_BITS-1:0] LEVEL_FULL = DEPTH[LEVEL_BITS-1:0];
  localparam logic [LEVEL_BITS-1:0] LEVEL_ONE = 1;

  // Requests
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push && fifo_full |-> fifo_pop);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> !fifo_empty);

  // Level and flags
  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_level <= LEVEL_FULL);

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_empty == (fifo_level == '0));

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_full == (fifo_level == LEVEL_FULL));

  a_level_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_push && !fifo_pop |=> fifo_level == $past(
      fifo_level
  ) + LEVEL_ONE);

  a_level_down :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_pop && !fifo_push |=> fifo_level == $past(
      fifo_level
  ) - LEVEL_ONE);

  a_level_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_push == fifo_pop |=> fifo_level == $past(
      fifo_level
  ));

  // Head
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    !fifo_empty && !fifo_pop |=> fifo_head == $past(
      fifo_head
  ));

  a_head_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_empty && fifo_push |=> fifo_head == $past(
      fifo_push_data
  ));

  // Reference queue of the entries pushed and not yet popped. It takes the
  // same requests as the FIFO, so an entry that is lost, repeated or changed
  // shows at the head or in the level.
  logic [WIDTH-1:0] model_entries[$];
  int model_level;
  logic [WIDTH-1:0] model_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_entries.delete();
    end else begin
      if (fifo_pop && (model_entries.size() != 0)) begin
        void'(model_entries.pop_front());
      end
      if (fifo_push && ((model_entries.size() < DEPTH) || fifo_pop)) begin
        model_entries.push_back(fifo_push_data);
      end
    end
    model_level = model_entries.size();
    model_head = (model_level != 0) ? model_entries[0] : '0;
  end

  a_level_model :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fifo_level) == model_level);

  a_head_model :
  assert property (@(posedge clk) disable iff (!rst_n) !fifo_empty |-> fifo_head == model_head);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_full);

  c_push_pop_full :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_full && fifo_push && fifo_pop);

endmodule

bind dem_fifo dem_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .LEVEL_BITS(LEVEL_BITS)
) u_fifo_sva (
    .clk(clk),
    .rst_n(rst_n),
    .fifo_push(fifo_push),
    .fifo_push_data(fifo_push_data),
    .fifo_pop(fifo_pop),
    .fifo_head(fifo_head),
    .fifo_empty(fifo_empty),
    .fifo_full(fifo_full),
    .fifo_level(fifo_level)
);
