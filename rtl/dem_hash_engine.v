// One physical way of the hash generator. Each chunk stage folds its 64-bit
// chunk into the CRC register with state' = M x [state ; chunk], where M is
// the way's 32-by-96 matrix, so a stage is 32 AND-XOR trees of 96 inputs. The
// finish stage applies xorout and splits bucket index and digest. The last
// chunk stage only computes the rows the finish stage uses.
module dem_hash_engine (
    clk,
    top_chunks,
    hash_init,
    hash_xorout,
    hash_write_select,
    hash_write_columns,
    hash_write_value,
    hash_bucket_f,
    hash_digest_f
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  input wire clk;
  input wire [DEM_CHUNKS*DEM_CHUNK_BITS-1:0] top_chunks;
  input wire [DEM_CRC_BITS-1:0] hash_init;
  input wire [DEM_MIN_DEGREE-1:0] hash_xorout;
  input wire hash_write_select;
  input wire [DEM_MATRIX_COLS-1:0] hash_write_columns;
  input wire [DEM_CRC_BITS-1:0] hash_write_value;
  output reg [DEM_BUCKET_BITS-1:0] hash_bucket_f;
  output reg [DEM_DIGEST_BITS-1:0] hash_digest_f;

  localparam integer ROWS_USED = (DEM_CHUNKS > 1) ? DEM_CRC_BITS : DEM_MIN_DEGREE;

  // Matrix held by rows, so each tree reads its row directly and the builder
  // writes one column at a time
  reg [ROWS_USED*DEM_MATRIX_COLS-1:0] hash_rows;
  wire [DEM_MIN_DEGREE-1:0] hash_crc;

  integer col;
  integer row;

  // Matrix columns
  always @(posedge clk) begin
    if (hash_write_select) begin
      for (col = 0; col < DEM_MATRIX_COLS; col = col + 1) begin
        if (hash_write_columns[col]) begin
          for (row = 0; row < ROWS_USED; row = row + 1) begin
            hash_rows[row*DEM_MATRIX_COLS+col] <= hash_write_value[row];
          end
        end
      end
    end
  end

  // Chunk stages
  genvar stage;
  genvar bit_row;
  generate
    for (stage = 0; stage < DEM_CHUNKS; stage = stage + 1) begin : g_stage
      localparam integer ROWS = (stage == DEM_CHUNKS - 1) ? DEM_MIN_DEGREE : DEM_CRC_BITS;

      wire [DEM_CRC_BITS-1:0] hash_state_in;
      wire [DEM_MATRIX_COLS-1:0] hash_operand;
      wire [ROWS-1:0] hash_state_next;
      reg [ROWS-1:0] hash_state_h;

      if (stage == 0) begin : g_first
        assign hash_state_in = hash_init;
      end else begin : g_next
        assign hash_state_in = g_stage[stage-1].hash_state_h;
      end

      assign hash_operand = {top_chunks[stage*DEM_CHUNK_BITS+:DEM_CHUNK_BITS], hash_state_in};

      for (bit_row = 0; bit_row < ROWS; bit_row = bit_row + 1) begin : g_row
        assign hash_state_next[bit_row] =
            ^(hash_rows[bit_row*DEM_MATRIX_COLS+:DEM_MATRIX_COLS] & hash_operand);
      end

      always @(posedge clk) begin
        hash_state_h <= hash_state_next;
      end
    end
  endgenerate

  // Finish stage
  assign hash_crc = g_stage[DEM_CHUNKS-1].hash_state_h ^ hash_xorout;

  always @(posedge clk) begin
    hash_bucket_f <= hash_crc[DEM_BUCKET_BITS-1:0];
    hash_digest_f <= hash_crc[DEM_MIN_DEGREE-1:DEM_BUCKET_BITS];
  end

endmodule
