// Formal harness of dem_fifo: one tagged entry leaves once, in order, intact
module dem_fifo_formal #(
    parameter integer WIDTH = 4,
    parameter integer DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic fifo_push,
    input logic [WIDTH-2:0] push_payload,
    input logic fifo_pop,
    input logic watch
);
  localparam integer LEVEL_BITS = $clog2(DEPTH + 1);
  localparam integer MARK = WIDTH - 1;
  localparam integer PTR_BITS = $clog2(DEPTH);
  localparam logic [LEVEL_BITS-1:0] LEVEL_FULL = DEPTH[LEVEL_BITS-1:0];

  logic [WIDTH-1:0] fifo_push_data;
  logic [WIDTH-1:0] fifo_head;
  logic fifo_empty;
  logic fifo_full;
  logic [LEVEL_BITS-1:0] fifo_level;

  dem_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .LEVEL_BITS(LEVEL_BITS)
  ) u_fifo (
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

  logic started = 1'b0;
  logic tracking;
  logic tracked_gone;
  logic [WIDTH-1:0] tracked_data;
  logic [LEVEL_BITS-1:0] tracked_ahead;
  logic [LEVEL_BITS+1:0] shadow_count;
  logic tag_push;

  // The proof starts in reset
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Every user of the queue pushes only with room and pops only a present
  // entry; the users' own proofs and the bound checker hold them to that.
  always_comb begin
    if (rst_n) begin
      assume (!fifo_push || !fifo_full || fifo_pop);
      assume (!fifo_pop || !fifo_empty);
    end
  end

  // The tag bit marks exactly one push, chosen freely. The queue never looks
  // at its data, so one tagged entry stands for every entry.
  assign tag_push = fifo_push && watch && !tracking && !tracked_gone;
  assign fifo_push_data = {tag_push, push_payload};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      tracked_gone <= 1'b0;
      tracked_data <= '0;
      tracked_ahead <= '0;
      shadow_count <= '0;
    end else begin
      shadow_count <= shadow_count + fifo_push - fifo_pop;
      if (tag_push) begin
        tracking <= 1'b1;
        tracked_data <= fifo_push_data;
        tracked_ahead <= fifo_level - fifo_pop;
      end else if (tracking && fifo_pop) begin
        if (tracked_ahead == '0) begin
          tracking <= 1'b0;
          tracked_gone <= 1'b1;
        end else begin
          tracked_ahead <= tracked_ahead - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (rst_n && started) begin
      // Level, flags and the shadow count of pushes less pops
      assert (fifo_level == shadow_count);
      assert (fifo_level <= LEVEL_FULL);
      assert (fifo_empty == (fifo_level == '0));
      assert (fifo_full == (fifo_level == LEVEL_FULL));

      // The tagged entry stays inside the queue behind the entries pushed
      // before it and reaches the head intact
      if (tracking) begin
        assert (tracked_ahead < fifo_level);
      end
      if (tracking && (tracked_ahead == '0)) begin
        assert (fifo_head == tracked_data);
      end

      // No other entry shows the tag, before or after the tagged one leaves
      if (!fifo_empty && fifo_head[MARK]) begin
        assert (tracking && (tracked_ahead == '0));
      end
    end
  end

  // Induction lemmas on the storage, written for a power-of-two depth: the
  // pointers are level apart, the tagged entry sits tracked_ahead places
  // behind the read pointer, and no other held entry carries the tag.
  logic [PTR_BITS-1:0] entry_offset[DEPTH];
  logic [WIDTH-1:0] entry_data[DEPTH];

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      entry_offset[entry] = PTR_BITS'(entry) - u_fifo.fifo_read_ptr;
      entry_data[entry] = u_fifo.fifo_store[entry*WIDTH+:WIDTH];
    end
  end

  always_comb begin
    if (rst_n && started) begin
      assert (u_fifo.fifo_write_ptr == u_fifo.fifo_read_ptr + PTR_BITS'(fifo_level));
      for (int entry = 0; entry < DEPTH; entry++) begin
        if ((LEVEL_BITS'(entry_offset[entry]) < fifo_level) && entry_data[entry][MARK]) begin
          assert (tracking && (LEVEL_BITS'(entry_offset[entry]) == tracked_ahead));
        end
        if (tracking && (LEVEL_BITS'(entry_offset[entry]) == tracked_ahead)) begin
          assert (entry_data[entry] == tracked_data);
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_n && started) begin
      cover (tracked_gone && fifo_full);
      cover (tracking && (tracked_ahead == LEVEL_FULL - 1'b1) && fifo_push && fifo_pop);
    end
  end

endmodule
