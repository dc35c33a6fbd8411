// Formal stand-in for the hash generator, with the real one's ports and stage
// timing. A set of free keys is fixed at the start of a run, and each way's
// bucket index and digest are free, fixed values for each key of the set and
// one more shared by every other key, so the hash is a fixed but
// unconstrained function of the key wherever the table can tell. There is no
// matrix to build after reset. LOADPOLY completes without changing the
// function. That loses nothing, because only the spare takes a new
// configuration, the spare is empty whenever it does, and its function is
// unconstrained from the start.
module dem_hash (
    clk,
    rst_n,
    top_chunks,
    hash_bucket_f,
    hash_digest_f,
    upd_hash_valid,
    hash_load_ready,
    upd_hash_way,
    upd_hash_degree,
    upd_hash_poly,
    upd_hash_init,
    upd_hash_xorout,
    upd_hash_reflect,
    hash_load_done,
    hash_ready
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  `include "dem_formal.vh"

  localparam integer ENTRY_BITS = DEM_BUCKET_BITS + DEM_DIGEST_BITS;
  localparam integer SET_KEYS = DEM_FORMAL_SET_KEYS;

  input wire clk;
  input wire rst_n;
  input wire [DEM_CHUNKS*DEM_CHUNK_BITS-1:0] top_chunks;
  output reg [DEM_WAYS*DEM_BUCKET_BITS-1:0] hash_bucket_f;
  output reg [DEM_WAYS*DEM_DIGEST_BITS-1:0] hash_digest_f;
  input wire upd_hash_valid;
  output wire hash_load_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DEM_WAY_BITS-1:0] upd_hash_way;
  input wire [DEM_DEGREE_BITS-1:0] upd_hash_degree;
  input wire [DEM_CRC_BITS-1:0] upd_hash_poly;
  input wire [DEM_CRC_BITS-1:0] upd_hash_init;
  input wire [DEM_CRC_BITS-1:0] upd_hash_xorout;
  input wire upd_hash_reflect;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg hash_load_done;
  output reg hash_ready;

  reg [DEM_KEY_BITS-1:0] hash_key_h0;
  reg hash_load_busy;

  // Ready one cycle after reset, since there is no matrix to build
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_ready <= 1'b0;
      hash_load_busy <= 1'b0;
      hash_load_done <= 1'b0;
    end else begin
      hash_ready <= 1'b1;
      hash_load_busy <= upd_hash_valid && hash_load_ready;
      hash_load_done <= hash_load_busy;
    end
  end

  assign hash_load_ready = hash_ready && !hash_load_busy && !hash_load_done;

  // Same stage timing as the real engines: chunk stage, then finish
  always @(posedge clk) begin
    hash_key_h0 <= top_chunks[DEM_KEY_BITS-1:0];
  end

  // Key set: the command keys of a run are drawn from these free values
  reg [SET_KEYS*DEM_KEY_BITS-1:0] hash_key_set;
  reg [SET_KEYS-1:0] hash_key_match;
  integer index;

  always @(posedge clk) begin
    hash_key_set <= hash_key_set;
  end

  always @(*) begin
    for (index = 0; index < SET_KEYS; index = index + 1) begin
      hash_key_match[index] = (hash_key_set[index*DEM_KEY_BITS+:DEM_KEY_BITS] == hash_key_h0);
    end
  end

  genvar way;
  generate
    for (way = 0; way < DEM_WAYS; way = way + 1) begin : g_way
      reg [SET_KEYS*ENTRY_BITS-1:0] hash_set_entries;
      reg [ENTRY_BITS-1:0] hash_other_entry;
      reg [ENTRY_BITS-1:0] hash_entry;
      integer set_index;

      // Never written, so the entries keep their free initial values
      always @(posedge clk) begin
        hash_set_entries <= hash_set_entries;
        hash_other_entry <= hash_other_entry;
      end

      // Keys outside the set all share one entry
      always @(*) begin
        hash_entry = hash_other_entry;
        for (set_index = SET_KEYS - 1; set_index >= 0; set_index = set_index - 1) begin
          if (hash_key_match[set_index]) begin
            hash_entry = hash_set_entries[set_index*ENTRY_BITS+:ENTRY_BITS];
          end
        end
      end

      always @(posedge clk) begin
        hash_bucket_f[way*DEM_BUCKET_BITS+:DEM_BUCKET_BITS] <= hash_entry[DEM_BUCKET_BITS-1:0];
        hash_digest_f[way*DEM_DIGEST_BITS+:DEM_DIGEST_BITS] <= hash_entry[ENTRY_BITS-1:DEM_BUCKET_BITS];
      end
    end
  endgenerate

endmodule
