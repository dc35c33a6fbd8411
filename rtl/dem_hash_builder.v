// Shared builder for the hash matrices. We step an LFSR of G one power per
// cycle (x^k mod G for k = 0 to 95) and write each power into the state and
// chunk columns of the selected way that need it, bit-reversed when the way
// is reflected. Step 0 clears the state columns, and the last two steps write
// the initial register value and xorout, so a build takes 100 cycles.
module dem_hash_builder (
    clk,
    rst_n,
    hash_start,
    hash_start_way,
    hash_start_degree,
    hash_start_poly,
    hash_start_init,
    hash_start_xorout,
    hash_start_reflect,
    hash_build_busy,
    hash_build_done,
    hash_write_ways,
    hash_write_columns,
    hash_write_value,
    hash_write_init,
    hash_write_xorout
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  localparam integer STATE_COLS = DEM_CRC_BITS;
  localparam integer STEP_BITS = 7;
  localparam integer SHIFT_BITS = 5;
  localparam integer CHUNK_INDEX_BITS = 6;
  localparam integer BYTE_BIT_INDEX_BITS = 3;

  // Build steps
  localparam integer LAST_POWER = DEM_MATRIX_COLS - 1;
  localparam integer INIT_STEP = DEM_MATRIX_COLS;
  localparam integer XOROUT_STEP = DEM_MATRIX_COLS + 1;
  localparam [STEP_BITS-1:0] STEP_CLEAR = 7'd0;
  localparam [STEP_BITS-1:0] STEP_FIRST_STATE = DEM_CHUNK_BITS[STEP_BITS-1:0];
  localparam [STEP_BITS-1:0] STEP_LAST_POWER = LAST_POWER[STEP_BITS-1:0];
  localparam [STEP_BITS-1:0] STEP_INIT = INIT_STEP[STEP_BITS-1:0];
  localparam [STEP_BITS-1:0] STEP_XOROUT = XOROUT_STEP[STEP_BITS-1:0];
  localparam [STEP_BITS-1:0] CHUNK_COLS = DEM_CHUNK_BITS[STEP_BITS-1:0];

  localparam integer BUILD_STATE_BITS = 1;
  localparam [BUILD_STATE_BITS-1:0] BUILD_IDLE = 1'b0;
  localparam [BUILD_STATE_BITS-1:0] BUILD_RUN = 1'b1;

  input wire clk;
  input wire rst_n;
  input wire hash_start;
  input wire [DEM_WAY_BITS-1:0] hash_start_way;
  input wire [DEM_DEGREE_BITS-1:0] hash_start_degree;
  input wire [DEM_CRC_BITS-1:0] hash_start_poly;
  input wire [DEM_CRC_BITS-1:0] hash_start_init;
  input wire [DEM_CRC_BITS-1:0] hash_start_xorout;
  input wire hash_start_reflect;
  output wire hash_build_busy;
  output reg hash_build_done;
  output reg [DEM_WAYS-1:0] hash_write_ways;
  output reg [DEM_MATRIX_COLS-1:0] hash_write_columns;
  output reg [DEM_CRC_BITS-1:0] hash_write_value;
  output reg hash_write_init;
  output reg hash_write_xorout;

  reg [BUILD_STATE_BITS-1:0] hash_build_state;
  reg [STEP_BITS-1:0] hash_step;
  reg [DEM_CRC_BITS-1:0] hash_power;

  // Configuration held for the build
  reg [DEM_WAYS-1:0] hash_cfg_ways;
  reg [DEM_DEGREE_BITS-1:0] hash_cfg_degree;
  reg [SHIFT_BITS-1:0] hash_cfg_top;
  reg hash_cfg_reflect;
  reg [DEM_CRC_BITS-1:0] hash_cfg_mask;
  reg [DEM_CRC_BITS-1:0] hash_cfg_poly;
  reg [DEM_CRC_BITS-1:0] hash_cfg_init;
  reg [DEM_CRC_BITS-1:0] hash_cfg_xorout;

  wire [DEM_CRC_BITS-1:0] hash_start_mask;
  wire [DEM_WAYS-1:0] hash_start_ways;
  wire hash_running;
  wire hash_power_top;
  wire [DEM_CRC_BITS-1:0] hash_power_next;

  wire hash_step_power;
  wire [STEP_BITS-1:0] hash_degree;
  wire [STEP_BITS-1:0] hash_step_state;
  wire [STEP_BITS-1:0] hash_offset;
  wire hash_state_hit;
  wire [SHIFT_BITS-1:0] hash_state_plain;
  wire [SHIFT_BITS-1:0] hash_state_index;
  wire hash_chunk_hit;
  wire [CHUNK_INDEX_BITS-1:0] hash_chunk_index;
  wire [DEM_MATRIX_COLS-1:0] hash_columns_next;

  wire [DEM_CRC_BITS-1:0] hash_raw;
  reg [DEM_CRC_BITS-1:0] hash_reversed;
  wire [DEM_CRC_BITS-1:0] hash_reflected;
  wire [DEM_CRC_BITS-1:0] hash_value_next;

  integer bit_index;

  // Start decode
  assign hash_start_mask = ~({DEM_CRC_BITS{1'b1}} << hash_start_degree);

  genvar way;
  generate
    for (way = 0; way < DEM_WAYS; way = way + 1) begin : g_way_select
      assign hash_start_ways[way] = (hash_start_way == way);
    end
  endgenerate

  // Step sequencer
  assign hash_running = (hash_build_state == BUILD_RUN);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_build_state <= BUILD_IDLE;
      hash_step <= STEP_CLEAR;
    end else if (hash_start) begin
      hash_build_state <= BUILD_RUN;
      hash_step <= STEP_CLEAR;
    end else if (hash_running) begin
      if (hash_step == STEP_XOROUT) begin
        hash_build_state <= BUILD_IDLE;
      end
      hash_step <= hash_step + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_cfg_ways <= {DEM_WAYS{1'b0}};
      hash_cfg_degree <= {DEM_DEGREE_BITS{1'b0}};
      hash_cfg_top <= {SHIFT_BITS{1'b0}};
      hash_cfg_reflect <= 1'b0;
      hash_cfg_mask <= {DEM_CRC_BITS{1'b0}};
    end else if (hash_start) begin
      hash_cfg_ways <= hash_start_ways;
      hash_cfg_degree <= hash_start_degree;
      hash_cfg_top <= hash_start_degree[SHIFT_BITS-1:0] - 1'b1;
      hash_cfg_reflect <= hash_start_reflect;
      hash_cfg_mask <= hash_start_mask;
    end
  end

  always @(posedge clk) begin
    if (hash_start) begin
      hash_cfg_poly   <= hash_start_poly & hash_start_mask;
      hash_cfg_init   <= hash_start_init & hash_start_mask;
      hash_cfg_xorout <= hash_start_xorout & hash_start_mask;
    end
  end

  // Powers of x mod G
  assign hash_power_top = hash_power[hash_cfg_top];
  assign hash_power_next = ((hash_power << 1) & hash_cfg_mask) ^
      (hash_cfg_poly & {DEM_CRC_BITS{hash_power_top}});

  always @(posedge clk) begin
    if (hash_start) begin
      hash_power <= {{(DEM_CRC_BITS - 1) {1'b0}}, 1'b1};
    end else if (hash_running) begin
      hash_power <= hash_power_next;
    end
  end

  // Column map
  // x^k feeds state column k-64 for 64 <= k < 64+d, and the chunk bit whose
  // weight x^(d+63-i) equals x^k at processing position i = 63-(k-d).
  assign hash_step_power = (hash_step != STEP_CLEAR) && (hash_step <= STEP_LAST_POWER);
  assign hash_degree = {{(STEP_BITS - DEM_DEGREE_BITS) {1'b0}}, hash_cfg_degree};
  assign hash_step_state = hash_step - STEP_FIRST_STATE;
  assign hash_offset = hash_step - hash_degree;

  assign hash_state_plain = hash_step_state[SHIFT_BITS-1:0];
  assign hash_state_hit = hash_step_power && (hash_step >= STEP_FIRST_STATE) &&
      (hash_step_state < hash_degree);
  assign hash_state_index = hash_cfg_reflect ? (hash_cfg_top - hash_state_plain) : hash_state_plain;

  // Reflected ways take each byte bit 0 first, so position i is chunk bit
  // i. Plain ways take bit 7 first, which reverses the bit within the byte.
  assign hash_chunk_hit = hash_step_power && (hash_step >= hash_degree) &&
      (hash_offset < CHUNK_COLS);
  assign hash_chunk_index = hash_cfg_reflect ? ~hash_offset[CHUNK_INDEX_BITS-1:0] :
      {~hash_offset[CHUNK_INDEX_BITS-1:BYTE_BIT_INDEX_BITS], hash_offset[BYTE_BIT_INDEX_BITS-1:0]};

  genvar col;
  generate
    for (col = 0; col < STATE_COLS; col = col + 1) begin : g_state_column
      assign hash_columns_next[col] = (hash_step == STEP_CLEAR) ||
          (hash_state_hit && (hash_state_index == col));
    end
    for (col = 0; col < DEM_CHUNK_BITS; col = col + 1) begin : g_chunk_column
      assign hash_columns_next[STATE_COLS+col] = hash_chunk_hit && (hash_chunk_index == col);
    end
  endgenerate

  // Column value
  assign hash_raw = (hash_step == STEP_INIT) ? hash_cfg_init : hash_power;

  always @(*) begin
    for (bit_index = 0; bit_index < DEM_CRC_BITS; bit_index = bit_index + 1) begin
      hash_reversed[bit_index] = hash_raw[DEM_CRC_BITS-1-bit_index];
    end
  end

  // Reversing 32 bits and shifting right by 32-d reverses the low d bits
  assign hash_reflected = hash_reversed >> (~hash_cfg_top);

  assign hash_value_next = (hash_step == STEP_CLEAR) ? {DEM_CRC_BITS{1'b0}} :
      (hash_step == STEP_XOROUT) ? hash_cfg_xorout :
      hash_cfg_reflect ? hash_reflected : hash_raw;

  // Write stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_write_ways <= {DEM_WAYS{1'b0}};
      hash_write_columns <= {DEM_MATRIX_COLS{1'b0}};
      hash_write_init <= 1'b0;
      hash_write_xorout <= 1'b0;
      hash_build_done <= 1'b0;
    end else begin
      hash_write_ways <= hash_running ? hash_cfg_ways : {DEM_WAYS{1'b0}};
      hash_write_columns <= hash_running ? hash_columns_next : {DEM_MATRIX_COLS{1'b0}};
      hash_write_init <= hash_running && (hash_step == STEP_INIT);
      hash_write_xorout <= hash_running && (hash_step == STEP_XOROUT);
      hash_build_done <= hash_write_xorout;
    end
  end

  always @(posedge clk) begin
    hash_write_value <= hash_value_next;
  end

  assign hash_build_busy = hash_running || (|hash_write_ways);

endmodule
