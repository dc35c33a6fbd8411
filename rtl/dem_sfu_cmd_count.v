// Global 64-bit count with a held high half
module dem_sfu_cmd_count (
    clk,
    rst_n,
    count_inc,
    count_latch,
    count_low,
    count_held
);
  `include "dem_sfu_defs.vh"

  localparam integer HALF_BITS = SFU_GLOBAL_CNT_BITS / 2;
  localparam [HALF_BITS-1:0] HALF_ONE = {{(HALF_BITS - 1) {1'b0}}, 1'b1};
  localparam [HALF_BITS-1:0] LOW_BEFORE_FULL = {{(HALF_BITS - 1) {1'b1}}, 1'b0};

  input wire clk;
  input wire rst_n;
  input wire count_inc;
  // Low half read in this cycle
  input wire count_latch;
  output reg [HALF_BITS-1:0] count_low;
  output reg [HALF_BITS-1:0] count_held;

  reg [HALF_BITS-1:0] count_high;
  reg count_low_full;

  // Split count
  // The high half steps on a flag, set a cycle ahead, that says the low half
  // is all ones, so neither half waits on the other's carry.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_low      <= {HALF_BITS{1'b0}};
      count_high     <= {HALF_BITS{1'b0}};
      count_low_full <= 1'b0;
      count_held     <= {HALF_BITS{1'b0}};
    end else begin
      if (count_inc) begin
        count_low      <= count_low + HALF_ONE;
        count_low_full <= (count_low == LOW_BEFORE_FULL);
        if (count_low_full) begin
          count_high <= count_high + HALF_ONE;
        end
      end
      if (count_latch) begin
        count_held <= count_high;
      end
    end
  end

endmodule
