// Placement decision. We capture one PROBE's bucket words at _d and, two
// cycles later, register the least-loaded eligible candidate bucket (ties to
// the lowest way) with its lowest free slot and the bucket word to write. The
// first PROBE of an operation also keeps each way's victim: its location, key
// and action, and its bucket word with the new key's digest in the victim slot.
module dem_upd_place (
    clk,
    rst_n,
    upd_probe_d,
    upd_probe_first,
    upd_probe_r,
    upd_probe_cand,
    bkt_word_d,
    bkt_match_d,
    bkt_bucket_d,
    bkt_digest_d,
    bkt_kb_read_d,
    bkt_kb_addr_d,
    key_key_r,
    key_action_r,
    upd_probe_word,
    upd_place_valid,
    upd_place_way,
    upd_place_bucket,
    upd_place_slot,
    upd_place_word,
    upd_first_read,
    upd_first_bucket,
    upd_first_slot,
    upd_first_word,
    upd_victim_key,
    upd_victim_action
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  localparam [DEM_OCC_BITS-1:0] OCC_FULL = DEM_SLOTS[DEM_OCC_BITS-1:0];

  input wire clk;
  input wire rst_n;
  // probe at _d and _r, and its candidate ways
  input wire upd_probe_d;
  input wire upd_probe_first;
  input wire upd_probe_r;
  input wire [DEM_WAYS-1:0] upd_probe_cand;
  // bucket stage
  input wire [DEM_WAYS*DEM_BW_BITS-1:0] bkt_word_d;
  input wire [DEM_WAYS-1:0] bkt_match_d;
  input wire [DEM_WAYS*DEM_BUCKET_BITS-1:0] bkt_bucket_d;
  input wire [DEM_WAYS*DEM_DIGEST_BITS-1:0] bkt_digest_d;
  input wire [DEM_WAYS-1:0] bkt_kb_read_d;
  input wire [DEM_WAYS*DEM_KB_ADDR_BITS-1:0] bkt_kb_addr_d;
  // bank words
  input wire [DEM_WAYS*DEM_KEY_BITS-1:0] key_key_r;
  input wire [DEM_WAYS*DEM_ACTION_BITS-1:0] key_action_r;
  // captured bucket words
  output reg [DEM_WAYS*DEM_BW_BITS-1:0] upd_probe_word;
  // placement
  output reg upd_place_valid;
  output reg [DEM_WAY_BITS-1:0] upd_place_way;
  output reg [DEM_BUCKET_BITS-1:0] upd_place_bucket;
  output reg [DEM_SLOT_BITS-1:0] upd_place_slot;
  output reg [DEM_BW_BITS-1:0] upd_place_word;
  // victims of the first PROBE
  output reg [DEM_WAYS-1:0] upd_first_read;
  output reg [DEM_WAYS*DEM_BUCKET_BITS-1:0] upd_first_bucket;
  output reg [DEM_WAYS*DEM_SLOT_BITS-1:0] upd_first_slot;
  output reg [DEM_WAYS*DEM_BW_BITS-1:0] upd_first_word;
  output reg [DEM_WAYS*DEM_KEY_BITS-1:0] upd_victim_key;
  output reg [DEM_WAYS*DEM_ACTION_BITS-1:0] upd_victim_action;

  // Capture
  reg [DEM_WAYS-1:0] upd_cap_match;
  reg [DEM_WAYS-1:0] upd_cap_cand;
  reg [DEM_WAYS*DEM_BUCKET_BITS-1:0] upd_cap_bucket;
  reg [DEM_WAYS*DEM_DIGEST_BITS-1:0] upd_cap_digest;
  reg [DEM_WAYS*DEM_BW_BITS-1:0] upd_replace_word;

  // Per-way candidates
  reg [DEM_WAYS-1:0] upd_eligible_next;
  reg [DEM_WAYS*DEM_SLOT_BITS-1:0] upd_free_slot_next;
  reg [DEM_WAYS*DEM_BW_BITS-1:0] upd_insert_word_next;
  reg [DEM_WAYS-1:0] upd_eligible;
  reg [DEM_WAYS*DEM_OCC_BITS-1:0] upd_occ;
  reg [DEM_WAYS*DEM_SLOT_BITS-1:0] upd_free_slot;
  reg [DEM_WAYS*DEM_BUCKET_BITS-1:0] upd_insert_bucket;
  reg [DEM_WAYS*DEM_BW_BITS-1:0] upd_insert_word;

  // Choice
  reg [DEM_WAYS-1:0] upd_best;
  reg [DEM_WAY_BITS-1:0] upd_best_way;
  reg [DEM_BUCKET_BITS-1:0] upd_best_bucket;
  reg [DEM_SLOT_BITS-1:0] upd_best_slot;
  reg [DEM_BW_BITS-1:0] upd_best_word;

  reg [DEM_BW_BITS-1:0] upd_way_word;
  reg [DEM_SLOTS-1:0] upd_way_valid;
  reg [DEM_OCC_BITS-1:0] upd_way_occ;
  reg [DEM_SLOT_BITS-1:0] upd_way_free_slot;
  reg [DEM_SLOT_BITS-1:0] upd_victim_slot;
  reg [DEM_OCC_BITS-1:0] upd_occ_way;
  reg [DEM_OCC_BITS-1:0] upd_occ_other;

  integer way;
  integer other;
  integer slot;

  // Capture at _d
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_cap_match  <= {DEM_WAYS{1'b0}};
      upd_cap_cand   <= {DEM_WAYS{1'b0}};
      upd_first_read <= {DEM_WAYS{1'b0}};
    end else if (upd_probe_d) begin
      upd_cap_match <= bkt_match_d;
      upd_cap_cand  <= upd_probe_cand;
      if (upd_probe_first) begin
        upd_first_read <= bkt_kb_read_d;
      end
    end
  end

  always @(posedge clk) begin
    if (upd_probe_d) begin
      upd_probe_word <= bkt_word_d;
      upd_cap_bucket <= bkt_bucket_d;
      upd_cap_digest <= bkt_digest_d;
    end
    if (upd_probe_d && upd_probe_first) begin
      for (way = 0; way < DEM_WAYS; way = way + 1) begin
        upd_first_bucket[way*DEM_BUCKET_BITS+:DEM_BUCKET_BITS] <=
            bkt_kb_addr_d[way*DEM_KB_ADDR_BITS+DEM_SLOT_BITS+:DEM_BUCKET_BITS];
        upd_first_slot[way*DEM_SLOT_BITS+:DEM_SLOT_BITS] <=
            bkt_kb_addr_d[way*DEM_KB_ADDR_BITS+:DEM_SLOT_BITS];
      end
      upd_first_word <= upd_replace_word;
    end
    if (upd_probe_r) begin
      upd_victim_key <= key_key_r;
      upd_victim_action <= key_action_r;
    end
  end

  // The victim is the slot the key bank was read at, so the key we keep for
  // it is the one stored there.
  always @(*) begin
    upd_replace_word = bkt_word_d;
    for (way = 0; way < DEM_WAYS; way = way + 1) begin
      upd_victim_slot = bkt_kb_addr_d[way*DEM_KB_ADDR_BITS+:DEM_SLOT_BITS];
      for (slot = 0; slot < DEM_SLOTS; slot = slot + 1) begin
        if (upd_victim_slot == slot[DEM_SLOT_BITS-1:0]) begin
          upd_replace_word[way*DEM_BW_BITS+DEM_BW_DIGEST_LSB+slot*DEM_DIGEST_BITS+:DEM_DIGEST_BITS]
              = bkt_digest_d[way*DEM_DIGEST_BITS+:DEM_DIGEST_BITS];
        end
      end
    end
  end

  // Eligibility, free slot and insert word per way
  always @(*) begin
    for (way = 0; way < DEM_WAYS; way = way + 1) begin
      upd_way_word = upd_probe_word[way*DEM_BW_BITS+:DEM_BW_BITS];
      upd_way_valid = upd_way_word[DEM_BW_VALID_LSB+:DEM_SLOTS];
      upd_way_occ = upd_way_word[DEM_BW_OCC_LSB+:DEM_OCC_BITS];

      upd_way_free_slot = {DEM_SLOT_BITS{1'b0}};
      for (slot = DEM_SLOTS - 1; slot >= 0; slot = slot - 1) begin
        if (!upd_way_valid[slot]) begin
          upd_way_free_slot = slot[DEM_SLOT_BITS-1:0];
        end
      end

      for (slot = 0; slot < DEM_SLOTS; slot = slot + 1) begin
        if (upd_way_free_slot == slot[DEM_SLOT_BITS-1:0]) begin
          upd_way_word[DEM_BW_VALID_LSB+slot] = 1'b1;
          upd_way_word[DEM_BW_DIGEST_LSB+slot*DEM_DIGEST_BITS+:DEM_DIGEST_BITS] =
              upd_cap_digest[way*DEM_DIGEST_BITS+:DEM_DIGEST_BITS];
        end
      end
      upd_way_word[DEM_BW_OCC_LSB+:DEM_OCC_BITS] = upd_way_occ + 1'b1;

      upd_eligible_next[way] = upd_cap_cand[way] && !upd_cap_match[way] && (upd_way_occ < OCC_FULL);
      upd_free_slot_next[way*DEM_SLOT_BITS+:DEM_SLOT_BITS] = upd_way_free_slot;
      upd_insert_word_next[way*DEM_BW_BITS+:DEM_BW_BITS] = upd_way_word;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_eligible <= {DEM_WAYS{1'b0}};
    end else begin
      upd_eligible <= upd_eligible_next;
    end
  end

  always @(posedge clk) begin
    for (way = 0; way < DEM_WAYS; way = way + 1) begin
      upd_occ[way*DEM_OCC_BITS+:DEM_OCC_BITS] <=
          upd_probe_word[way*DEM_BW_BITS+DEM_BW_OCC_LSB+:DEM_OCC_BITS];
    end
    upd_free_slot <= upd_free_slot_next;
    upd_insert_bucket <= upd_cap_bucket;
    upd_insert_word <= upd_insert_word_next;
  end

  // Least loaded, ties to the lowest way
  always @(*) begin
    for (way = 0; way < DEM_WAYS; way = way + 1) begin
      upd_best[way] = upd_eligible[way];
      upd_occ_way   = upd_occ[way*DEM_OCC_BITS+:DEM_OCC_BITS];
      for (other = 0; other < DEM_WAYS; other = other + 1) begin
        upd_occ_other = upd_occ[other*DEM_OCC_BITS+:DEM_OCC_BITS];
        if ((other != way) && upd_eligible[other] &&
            ((upd_occ_other < upd_occ_way) ||
             ((upd_occ_other == upd_occ_way) && (other < way)))) begin
          upd_best[way] = 1'b0;
        end
      end
    end
  end

  always @(*) begin
    upd_best_way = {DEM_WAY_BITS{1'b0}};
    upd_best_bucket = {DEM_BUCKET_BITS{1'b0}};
    upd_best_slot = {DEM_SLOT_BITS{1'b0}};
    upd_best_word = {DEM_BW_BITS{1'b0}};
    for (way = 0; way < DEM_WAYS; way = way + 1) begin
      upd_best_way = upd_best_way | ({DEM_WAY_BITS{upd_best[way]}} & way[DEM_WAY_BITS-1:0]);
      upd_best_bucket = upd_best_bucket |
          ({DEM_BUCKET_BITS{upd_best[way]}} &
           upd_insert_bucket[way*DEM_BUCKET_BITS+:DEM_BUCKET_BITS]);
      upd_best_slot = upd_best_slot |
          ({DEM_SLOT_BITS{upd_best[way]}} & upd_free_slot[way*DEM_SLOT_BITS+:DEM_SLOT_BITS]);
      upd_best_word = upd_best_word |
          ({DEM_BW_BITS{upd_best[way]}} & upd_insert_word[way*DEM_BW_BITS+:DEM_BW_BITS]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_place_valid <= 1'b0;
      upd_place_way   <= {DEM_WAY_BITS{1'b0}};
    end else begin
      upd_place_valid <= |upd_eligible;
      upd_place_way   <= upd_best_way;
    end
  end

  always @(posedge clk) begin
    upd_place_bucket <= upd_best_bucket;
    upd_place_slot   <= upd_best_slot;
    upd_place_word   <= upd_best_word;
  end

endmodule
