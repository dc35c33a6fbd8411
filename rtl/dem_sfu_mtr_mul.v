// Refill of one bucket: rate times elapsed cycles in token units, and its
// differences with the packet's need and the burst, as if clamped. The
// operands are registered at _m1 in one copy per chunk product, _m1 forms the
// chunk products of 8 by 8 bits, _m2 adds them up, and _m3 decides the clamp
// and forms the two differences, so each stage holds one add at most.
module dem_sfu_mtr_mul (
    clk,
    mul_rate_q,
    mul_elapsed_q,
    mul_need_m3,
    mul_burst_m3,
    mul_gain_m3,
    mul_gain_less_need_m3,
    mul_gain_less_burst_m3
);
  `include "dem_sfu_defs.vh"

  input wire clk;
  input wire [SFU_RATE_BITS-1:0] mul_rate_q;
  input wire [SFU_TS_BITS-1:0] mul_elapsed_q;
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

  reg [TIME_CHUNKS*SFU_RATE_BITS-1:0] mul_rate_m1;
  reg [RATE_CHUNKS*SFU_TS_BITS-1:0] mul_time_m1;
  reg [RATE_PAD_BITS-1:0] mul_rate_wide_m1;
  reg [TIME_PAD_BITS-1:0] mul_time_wide_m1;

  reg [PARTS*PART_BITS-1:0] mul_parts_m1;
  reg [PARTS*PART_BITS-1:0] mul_parts_m2;
  reg [SUM_BITS-1:0] mul_sum_m2;

  reg [TOKEN_BITS-1:0] mul_product_m3;
  reg [SUM_BITS-TOKEN_BITS:0] mul_high_m3;
  wire mul_large_m3;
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

  // Operand copies
  // The rate is held once for each time chunk and the elapsed time once for
  // each rate chunk, so that every operand flop drives one chunk product.
  always @(posedge clk) begin
    for (time_chunk = 0; time_chunk < TIME_CHUNKS; time_chunk = time_chunk + 1) begin
      mul_rate_m1[time_chunk*SFU_RATE_BITS+:SFU_RATE_BITS] <= mul_rate_q;
    end
    for (rate_chunk = 0; rate_chunk < RATE_CHUNKS; rate_chunk = rate_chunk + 1) begin
      mul_time_m1[rate_chunk*SFU_TS_BITS+:SFU_TS_BITS] <= mul_elapsed_q;
    end
  end

  // Chunk products
  always @(*) begin
    for (rate_chunk = 0; rate_chunk < RATE_CHUNKS; rate_chunk = rate_chunk + 1) begin
      for (time_chunk = 0; time_chunk < TIME_CHUNKS; time_chunk = time_chunk + 1) begin
        mul_rate_wide_m1 = pad_rate(mul_rate_m1[time_chunk*SFU_RATE_BITS+:SFU_RATE_BITS]);
        mul_time_wide_m1 = pad_time(mul_time_m1[rate_chunk*SFU_TS_BITS+:SFU_TS_BITS]);
        mul_parts_m1[(rate_chunk*TIME_CHUNKS+time_chunk)*PART_BITS+:PART_BITS] =
            mul_rate_wide_m1[rate_chunk*RATE_CHUNK_BITS+:RATE_CHUNK_BITS] *
            mul_time_wide_m1[time_chunk*TIME_CHUNK_BITS+:TIME_CHUNK_BITS];
      end
    end
  end

  always @(posedge clk) begin
    mul_parts_m2 <= mul_parts_m1;
  end

  // Sum of the chunk products
  always @(*) begin
    mul_sum_m2 = {SUM_BITS{1'b0}};
    for (part = 0; part < PARTS; part = part + 1) begin
      mul_sum_m2 = mul_sum_m2 + place_part(
        mul_parts_m2[part*PART_BITS+:PART_BITS],
        (part / TIME_CHUNKS) * RATE_CHUNK_BITS + (part % TIME_CHUNKS) * TIME_CHUNK_BITS
      );
    end
  end

  always @(posedge clk) begin
    mul_product_m3 <= mul_sum_m2[TOKEN_BITS-1:0];
    mul_high_m3 <= mul_sum_m2[SUM_BITS-1:TOKEN_BITS-1];
  end

  // Clamp
  // The largest burst is half the token range. A product that reaches it
  // fills any bucket, and we take the largest token count instead. Any other
  // product fits a token count, so only its low bits go on.
  assign mul_large_m3 = |mul_high_m3;

  // Differences with the need and the burst
  assign mul_product_less_need_m3 = {1'b0, mul_product_m3} - {1'b0, mul_need_m3};
  assign mul_product_less_burst_m3 = {1'b0, mul_product_m3} - {1'b0, mul_burst_m3};

  // The clamped refill less the need or the burst is just their complement.
  // The refill itself needs no clamp, since with these differences the loop
  // always takes the burst.
  assign mul_gain_m3 = mul_product_m3;
  assign mul_gain_less_need_m3 = mul_large_m3 ? {1'b0, ~mul_need_m3} : mul_product_less_need_m3;
  assign mul_gain_less_burst_m3 = mul_large_m3 ? {1'b0, ~mul_burst_m3} : mul_product_less_burst_m3;

endmodule
