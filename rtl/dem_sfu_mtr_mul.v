// Refill of one bucket: rate times elapsed cycles in token units, and its
// differences with the packet's need and the burst, as if clamped. _m1 forms the chunk
// products of 8 by 8 bits, and _m2 folds them through carry-save rows into a
// sum and a carry word and decides the clamp from their top bits. _m3 adds the
// pair three ways at once (alone, less the need, less the burst), and the
// clamp picks.
module dem_sfu_mtr_mul (
    clk,
    mul_rate_m1,
    mul_elapsed_m1,
    mul_need_m3,
    mul_burst_m3,
    mul_gain_m3,
    mul_gain_less_need_m3,
    mul_gain_less_burst_m3
);
  `include "dem_sfu_defs.vh"

  input wire clk;
  input wire [SFU_RATE_BITS-1:0] mul_rate_m1;
  input wire [SFU_TS_BITS-1:0] mul_elapsed_m1;
  input wire [SFU_TOKEN_BITS-1:0] mul_need_m3;
  input wire [SFU_TOKEN_BITS-1:0] mul_burst_m3;
  output wire [SFU_TOKEN_BITS-1:0] mul_gain_m3;
  output wire [SFU_TOKEN_BITS:0] mul_gain_less_need_m3;
  output wire [SFU_TOKEN_BITS:0] mul_gain_less_burst_m3;

  localparam integer RATE_CHUNK_BITS = 8;
  localparam integer TIME_CHUNK_BITS = 8;
  localparam integer PART_BITS = RATE_CHUNK_BITS + TIME_CHUNK_BITS;
  localparam integer RATE_CHUNKS = (SFU_RATE_BITS + RATE_CHUNK_BITS - 1) / RATE_CHUNK_BITS;
  localparam integer TIME_CHUNKS = (SFU_TS_BITS + TIME_CHUNK_BITS - 1) / TIME_CHUNK_BITS;
  localparam integer PARTS = RATE_CHUNKS * TIME_CHUNKS;
  localparam integer RATE_PAD_BITS = RATE_CHUNKS * RATE_CHUNK_BITS;
  localparam integer TIME_PAD_BITS = TIME_CHUNKS * TIME_CHUNK_BITS;
  localparam integer TOKEN_BITS = SFU_TOKEN_BITS;
  localparam integer DIFF_BITS = TOKEN_BITS + 1;

  // The product, and at least a token count
  localparam integer SUM_BITS = (SFU_PRODUCT_BITS > TOKEN_BITS) ? SFU_PRODUCT_BITS : TOKEN_BITS;

  wire [RATE_PAD_BITS-1:0] mul_rate_wide_m1;
  wire [TIME_PAD_BITS-1:0] mul_time_wide_m1;

  reg [PARTS*PART_BITS-1:0] mul_parts_m2;
  reg [SUM_BITS-1:0] mul_term_m2;
  reg [SUM_BITS-1:0] mul_save_m2;
  reg [SUM_BITS-1:0] mul_carry_m2;
  reg [SUM_BITS-1:0] mul_save_next_m2;
  reg [SUM_BITS-1:0] mul_carry_next_m2;

  wire mul_large_m2;

  reg [TOKEN_BITS-1:0] mul_save_m3;
  reg [TOKEN_BITS-1:0] mul_carry_m3;
  reg mul_large_m3;
  wire [TOKEN_BITS-1:0] mul_product_m3;
  wire [DIFF_BITS-1:0] mul_product_less_need_m3;
  wire [DIFF_BITS-1:0] mul_product_less_burst_m3;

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

  // Product at its weight, cut to the sum width
  // The bits cut off are zero, as the whole product fits the sum width.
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

  // first + second - third through one row of full adders and one add. The
  // third word enters complemented, and the carry word's empty low bit takes
  // the 1 of the two's complement.
  function [DIFF_BITS-1:0] add_less;
    input [DIFF_BITS-1:0] first;
    input [DIFF_BITS-1:0] second;
    input [DIFF_BITS-1:0] third;
    reg [DIFF_BITS-1:0] negated;
    reg [DIFF_BITS-1:0] save;
    reg [DIFF_BITS-1:0] carry;
    begin
      negated = ~third;
      save = first ^ second ^ negated;
      carry = ((first & second) | (first & negated) | (second & negated)) << 1;
      carry[0] = 1'b1;
      add_less = save + carry;
    end
  endfunction

  assign mul_rate_wide_m1 = pad_rate(mul_rate_m1);
  assign mul_time_wide_m1 = pad_time(mul_elapsed_m1);

  // Chunk products
  always @(posedge clk) begin
    for (rate_chunk = 0; rate_chunk < RATE_CHUNKS; rate_chunk = rate_chunk + 1) begin
      for (time_chunk = 0; time_chunk < TIME_CHUNKS; time_chunk = time_chunk + 1) begin
        mul_parts_m2[(rate_chunk*TIME_CHUNKS+time_chunk)*PART_BITS+:PART_BITS] <=
            mul_rate_wide_m1[rate_chunk*RATE_CHUNK_BITS+:RATE_CHUNK_BITS] *
            mul_time_wide_m1[time_chunk*TIME_CHUNK_BITS+:TIME_CHUNK_BITS];
      end
    end
  end

  // Carry-save rows
  always @(*) begin
    mul_save_m2  = {SUM_BITS{1'b0}};
    mul_carry_m2 = {SUM_BITS{1'b0}};
    for (rate_chunk = 0; rate_chunk < RATE_CHUNKS; rate_chunk = rate_chunk + 1) begin
      for (time_chunk = 0; time_chunk < TIME_CHUNKS; time_chunk = time_chunk + 1) begin
        part = rate_chunk * TIME_CHUNKS + time_chunk;
        mul_term_m2 = place_part(
          mul_parts_m2[part*PART_BITS+:PART_BITS],
          rate_chunk * RATE_CHUNK_BITS + time_chunk * TIME_CHUNK_BITS
        );
        mul_save_next_m2 = mul_save_m2 ^ mul_carry_m2 ^ mul_term_m2;
        mul_carry_next_m2 = ((mul_save_m2 & mul_carry_m2) | (mul_save_m2 & mul_term_m2) |
                             (mul_carry_m2 & mul_term_m2)) << 1;
        mul_save_m2 = mul_save_next_m2;
        mul_carry_m2 = mul_carry_next_m2;
      end
    end
  end

  // Clamp
  // The largest burst is half the token range. Once the sum or the carry word
  // reaches it, so does the product, which then fills any bucket, and we take
  // the largest token count instead. Otherwise both words are below half the
  // range and the product fits a token count, so only their low bits go on.
  assign mul_large_m2 = (|mul_save_m2[SUM_BITS-1:TOKEN_BITS-1]) ||
      (|mul_carry_m2[SUM_BITS-1:TOKEN_BITS-1]);

  always @(posedge clk) begin
    mul_save_m3  <= mul_save_m2[TOKEN_BITS-1:0];
    mul_carry_m3 <= mul_carry_m2[TOKEN_BITS-1:0];
    mul_large_m3 <= mul_large_m2;
  end

  // Three adds of the pair
  assign mul_product_m3 = mul_save_m3 + mul_carry_m3;
  assign mul_product_less_need_m3 = add_less(
      {1'b0, mul_save_m3}, {1'b0, mul_carry_m3}, {1'b0, mul_need_m3}
  );
  assign mul_product_less_burst_m3 = add_less(
      {1'b0, mul_save_m3}, {1'b0, mul_carry_m3}, {1'b0, mul_burst_m3}
  );

  // The clamped refill less the need or the burst is just their complement.
  // The refill itself needs no clamp, since with these differences the loop
  // always takes the burst.
  assign mul_gain_m3 = mul_product_m3;
  assign mul_gain_less_need_m3 = mul_large_m3 ? {1'b0, ~mul_need_m3} : mul_product_less_need_m3;
  assign mul_gain_less_burst_m3 = mul_large_m3 ? {1'b0, ~mul_burst_m3} : mul_product_less_burst_m3;

endmodule
