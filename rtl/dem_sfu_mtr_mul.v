// Refill multiplier of one bucket: rate times elapsed cycles, in token units.
// Both operands are cut into 16-bit chunks. _m1 forms every chunk product,
// _m2 folds the products through carry-save rows into one carry-propagate
// add, and _m3 clamps the sum to the largest token count. The clamp lies above
// every burst, so a clamped refill still fills any bucket to its burst.
module dem_sfu_mtr_mul (
    clk,
    mul_rate_m1,
    mul_elapsed_m1,
    mul_refill_m3
);
  `include "dem_sfu_defs.vh"

  input wire clk;
  input wire [SFU_RATE_BITS-1:0] mul_rate_m1;
  input wire [SFU_TS_BITS-1:0] mul_elapsed_m1;
  output wire [SFU_TOKEN_BITS-1:0] mul_refill_m3;

  localparam integer CHUNK_BITS = 16;
  localparam integer PART_BITS = 2 * CHUNK_BITS;
  localparam integer RATE_CHUNKS = (SFU_RATE_BITS + CHUNK_BITS - 1) / CHUNK_BITS;
  localparam integer TIME_CHUNKS = (SFU_TS_BITS + CHUNK_BITS - 1) / CHUNK_BITS;
  localparam integer PARTS = RATE_CHUNKS * TIME_CHUNKS;
  localparam integer RATE_PAD_BITS = RATE_CHUNKS * CHUNK_BITS;
  localparam integer TIME_PAD_BITS = TIME_CHUNKS * CHUNK_BITS;
  localparam integer SUM_BITS = SFU_PRODUCT_BITS;

  wire [RATE_PAD_BITS-1:0] mul_rate_wide_m1;
  wire [TIME_PAD_BITS-1:0] mul_time_wide_m1;

  reg [PARTS*PART_BITS-1:0] mul_parts_m2;
  reg [SUM_BITS-1:0] mul_term_m2;
  reg [SUM_BITS-1:0] mul_save_m2;
  reg [SUM_BITS-1:0] mul_carry_m2;
  reg [SUM_BITS-1:0] mul_save_next_m2;
  reg [SUM_BITS-1:0] mul_carry_next_m2;

  reg [SUM_BITS-1:0] mul_sum_m3;

  integer rate_chunk;
  integer time_chunk;
  integer part;

  // Operands padded to whole chunks
  // Only the low bits of each function's wide value are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  function [RATE_PAD_BITS-1:0] pad_rate;
    input [SFU_RATE_BITS-1:0] value;
    reg [RATE_PAD_BITS+SFU_RATE_BITS-1:0] wide;
    begin
      wide = {{RATE_PAD_BITS{1'b0}}, value};
      pad_rate = wide[RATE_PAD_BITS-1:0];
    end
  endfunction

  function [TIME_PAD_BITS-1:0] pad_time;
    input [SFU_TS_BITS-1:0] value;
    reg [TIME_PAD_BITS+SFU_TS_BITS-1:0] wide;
    begin
      wide = {{TIME_PAD_BITS{1'b0}}, value};
      pad_time = wide[TIME_PAD_BITS-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign mul_rate_wide_m1 = pad_rate(mul_rate_m1);
  assign mul_time_wide_m1 = pad_time(mul_elapsed_m1);

  // Chunk products
  always @(posedge clk) begin
    for (rate_chunk = 0; rate_chunk < RATE_CHUNKS; rate_chunk = rate_chunk + 1) begin
      for (time_chunk = 0; time_chunk < TIME_CHUNKS; time_chunk = time_chunk + 1) begin
        mul_parts_m2[(rate_chunk*TIME_CHUNKS+time_chunk)*PART_BITS+:PART_BITS] <=
            mul_rate_wide_m1[rate_chunk*CHUNK_BITS+:CHUNK_BITS] *
            mul_time_wide_m1[time_chunk*CHUNK_BITS+:CHUNK_BITS];
      end
    end
  end

  // Carry-save rows
  // Each product is placed at its weight and folded in with a row of full
  // adders.
  always @(*) begin
    mul_save_m2  = {SUM_BITS{1'b0}};
    mul_carry_m2 = {SUM_BITS{1'b0}};
    for (rate_chunk = 0; rate_chunk < RATE_CHUNKS; rate_chunk = rate_chunk + 1) begin
      for (time_chunk = 0; time_chunk < TIME_CHUNKS; time_chunk = time_chunk + 1) begin
        part = rate_chunk * TIME_CHUNKS + time_chunk;
        mul_term_m2 = place_part(mul_parts_m2[part*PART_BITS+:PART_BITS],
                                 (rate_chunk + time_chunk) * CHUNK_BITS);
        mul_save_next_m2 = mul_save_m2 ^ mul_carry_m2 ^ mul_term_m2;
        mul_carry_next_m2 = ((mul_save_m2 & mul_carry_m2) | (mul_save_m2 & mul_term_m2) |
                             (mul_carry_m2 & mul_term_m2)) << 1;
        mul_save_m2 = mul_save_next_m2;
        mul_carry_m2 = mul_carry_next_m2;
      end
    end
  end

  // Product at its weight, cut to the sum width
  // The bits cut off are zero, as the whole product fits the sum width.
  /* verilator lint_off UNUSEDSIGNAL */
  function [SUM_BITS-1:0] place_part;
    input [PART_BITS-1:0] value;
    input integer shift;
    reg [SUM_BITS+PART_BITS-1:0] wide;
    begin
      wide = {{SUM_BITS{1'b0}}, value} << shift;
      place_part = wide[SUM_BITS-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Carry-propagate add
  always @(posedge clk) begin
    mul_sum_m3 <= mul_save_m2 + mul_carry_m2;
  end

  // Clamp to the token width
  generate
    if (SUM_BITS > SFU_TOKEN_BITS) begin : g_clamp
      wire mul_over_m3;

      assign mul_over_m3   = |mul_sum_m3[SUM_BITS-1:SFU_TOKEN_BITS];
      assign mul_refill_m3 = mul_over_m3 ? {SFU_TOKEN_BITS{1'b1}} : mul_sum_m3[SFU_TOKEN_BITS-1:0];
    end else begin : g_pad
      assign mul_refill_m3 = {{(SFU_TOKEN_BITS - SUM_BITS) {1'b0}}, mul_sum_m3};
    end
  endgenerate

endmodule
