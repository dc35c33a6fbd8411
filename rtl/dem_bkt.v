// Bucket stage: one bucket memory per physical way and the digest compare.
// A slot accesses its ways' bucket memories while it is at _f, so the words
// come out in the _m cycle, where we compare every valid digest with the key's
// digest in that way and pick the key bank slot to read. WRITE slots write
// their bucket words at the same stage. After reset a sweep clears every bucket
// of every way, and only empty slots may pass until it is done.
module dem_bkt (
    clk,
    rst_n,
    top_kind_f,
    top_mask_f,
    top_scan_way_f,
    top_scan_bucket_f,
    top_kind_m,
    top_mask_m,
    hash_bucket_f,
    hash_digest_f,
    upd_bkt_we,
    upd_bkt_addr,
    upd_bkt_wdata,
    bkt_word_d,
    bkt_match_d,
    bkt_match_slot_d,
    bkt_bucket_d,
    bkt_digest_d,
    bkt_kb_read_d,
    bkt_kb_addr_d,
    bkt_init_done
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  input wire clk;
  input wire rst_n;
  // slot at _f and _m (spine)
  input wire [DEM_KIND_BITS-1:0] top_kind_f;
  input wire [DEM_WAYS-1:0] top_mask_f;
  input wire [DEM_WAY_BITS-1:0] top_scan_way_f;
  input wire [DEM_BUCKET_BITS-1:0] top_scan_bucket_f;
  input wire [DEM_KIND_BITS-1:0] top_kind_m;
  input wire [DEM_WAYS-1:0] top_mask_m;
  input wire [DEM_WAYS*DEM_BUCKET_BITS-1:0] hash_bucket_f;
  input wire [DEM_WAYS*DEM_DIGEST_BITS-1:0] hash_digest_f;
  // bucket writes of a WRITE slot, applied while it is at _f
  input wire [DEM_WAYS-1:0] upd_bkt_we;
  input wire [DEM_WAYS*DEM_BUCKET_BITS-1:0] upd_bkt_addr;
  input wire [DEM_WAYS*DEM_BW_BITS-1:0] upd_bkt_wdata;
  // digest compare results (_d)
  output reg [DEM_WAYS*DEM_BW_BITS-1:0] bkt_word_d;
  output reg [DEM_WAYS-1:0] bkt_match_d;
  output reg [DEM_WAYS*DEM_SLOT_BITS-1:0] bkt_match_slot_d;
  output reg [DEM_WAYS*DEM_BUCKET_BITS-1:0] bkt_bucket_d;
  output reg [DEM_WAYS*DEM_DIGEST_BITS-1:0] bkt_digest_d;
  output reg [DEM_WAYS-1:0] bkt_kb_read_d;
  output reg [DEM_WAYS*DEM_KB_ADDR_BITS-1:0] bkt_kb_addr_d;
  // init sweep finished
  output reg bkt_init_done;

  localparam [DEM_BUCKET_BITS-1:0] LAST_BUCKET = {DEM_BUCKET_BITS{1'b1}};
  localparam [DEM_WAYS-1:0] FIRST_WAY = {{(DEM_WAYS - 1) {1'b0}}, 1'b1};

  // Lowest set bit of a slot vector
  function [DEM_SLOT_BITS-1:0] lowest_slot;
    input [DEM_SLOTS-1:0] slots;
    integer index;
    begin
      lowest_slot = {DEM_SLOT_BITS{1'b0}};
      for (index = DEM_SLOTS - 1; index >= 0; index = index - 1) begin
        if (slots[index]) begin
          lowest_slot = index[DEM_SLOT_BITS-1:0];
        end
      end
    end
  endfunction

  reg bkt_sweep_run;
  reg [DEM_BUCKET_BITS-1:0] bkt_sweep_bucket;

  wire bkt_digest_kind_f;
  wire bkt_scan_kind_f;
  wire bkt_write_kind_f;
  wire [DEM_WAYS-1:0] bkt_scan_select_f;
  wire [DEM_WAYS-1:0] bkt_read_f;
  wire [DEM_WAYS-1:0] bkt_write_f;
  wire [DEM_WAYS*DEM_BUCKET_BITS-1:0] bkt_read_bucket_f;
  wire [DEM_WAYS-1:0] bkt_ram_en;
  wire [DEM_WAYS-1:0] bkt_ram_we;

  reg [DEM_WAYS-1:0] bkt_scan_select_m;
  reg [DEM_WAYS*DEM_BUCKET_BITS-1:0] bkt_bucket_m;
  reg [DEM_WAYS*DEM_DIGEST_BITS-1:0] bkt_digest_m;

  wire bkt_lookup_kind_m;
  wire bkt_probe_kind_m;
  wire bkt_scan_kind_m;
  wire [DEM_WAYS*DEM_BW_BITS-1:0] bkt_word_m;
  wire [DEM_WAYS*DEM_SLOTS-1:0] bkt_slot_hit_m;
  wire [DEM_WAYS-1:0] bkt_match_m;
  wire [DEM_WAYS*DEM_SLOT_BITS-1:0] bkt_match_slot_m;
  wire [DEM_WAYS-1:0] bkt_kb_read_m;
  wire [DEM_WAYS*DEM_KB_ADDR_BITS-1:0] bkt_kb_addr_m;

  // Init sweep
  // We start the sweep on the first edge after reset releases, to keep every
  // memory idle while reset is asserted.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bkt_sweep_run <= 1'b0;
      bkt_sweep_bucket <= {DEM_BUCKET_BITS{1'b0}};
      bkt_init_done <= 1'b0;
    end else if (bkt_sweep_run) begin
      bkt_sweep_bucket <= bkt_sweep_bucket + 1'b1;
      if (bkt_sweep_bucket == LAST_BUCKET) begin
        bkt_sweep_run <= 1'b0;
        bkt_init_done <= 1'b1;
      end
    end else if (!bkt_init_done) begin
      bkt_sweep_run <= 1'b1;
    end
  end

  // Slot decode at _f
  assign bkt_digest_kind_f = (top_kind_f == DEM_KIND_LOOKUP) || (top_kind_f == DEM_KIND_PROBE);
  assign bkt_scan_kind_f = (top_kind_f == DEM_KIND_SCAN);
  assign bkt_write_kind_f = (top_kind_f == DEM_KIND_WRITE);
  assign bkt_scan_select_f = FIRST_WAY << top_scan_way_f;
  assign bkt_read_f = ({DEM_WAYS{bkt_digest_kind_f}} & top_mask_f) |
      ({DEM_WAYS{bkt_scan_kind_f}} & bkt_scan_select_f);
  assign bkt_write_f = {DEM_WAYS{bkt_write_kind_f}} & upd_bkt_we;

  // Slot decode at _m
  assign bkt_lookup_kind_m = (top_kind_m == DEM_KIND_LOOKUP);
  assign bkt_probe_kind_m = (top_kind_m == DEM_KIND_PROBE);
  assign bkt_scan_kind_m = (top_kind_m == DEM_KIND_SCAN);

  genvar way;
  genvar slot;
  generate
    for (way = 0; way < DEM_WAYS; way = way + 1) begin : g_way
      wire [DEM_BUCKET_BITS-1:0] bkt_ram_addr;
      wire [DEM_BW_BITS-1:0] bkt_ram_wdata;
      wire [DEM_BW_BITS-1:0] bkt_way_word_m;
      wire [DEM_DIGEST_BITS-1:0] bkt_way_digest_m;
      wire [DEM_SLOTS-1:0] bkt_way_valid_m;
      wire [DEM_SLOTS-1:0] bkt_way_hit_m;
      wire [DEM_SLOT_BITS-1:0] bkt_way_first_hit_m;
      wire [DEM_SLOT_BITS-1:0] bkt_way_first_valid_m;
      wire [DEM_SLOT_BITS-1:0] bkt_way_slot_m;

      // Memory port
      assign bkt_read_bucket_f[way*DEM_BUCKET_BITS+:DEM_BUCKET_BITS] = bkt_scan_kind_f ?
          top_scan_bucket_f : hash_bucket_f[way*DEM_BUCKET_BITS+:DEM_BUCKET_BITS];
      assign bkt_ram_en[way] = bkt_sweep_run | bkt_read_f[way] | bkt_write_f[way];
      assign bkt_ram_we[way] = bkt_sweep_run | bkt_write_f[way];
      assign bkt_ram_addr = bkt_sweep_run ? bkt_sweep_bucket :
          bkt_write_f[way] ? upd_bkt_addr[way*DEM_BUCKET_BITS+:DEM_BUCKET_BITS] :
          bkt_read_bucket_f[way*DEM_BUCKET_BITS+:DEM_BUCKET_BITS];
      assign bkt_ram_wdata = {DEM_BW_BITS{!bkt_sweep_run}} &
          upd_bkt_wdata[way*DEM_BW_BITS+:DEM_BW_BITS];

      dem_ram_sp #(
          .DEPTH(DEM_BUCKETS),
          .WIDTH(DEM_BW_BITS),
          .OUT_REG(0),
          .ADDR_BITS(DEM_BUCKET_BITS)
      ) u_ram (
          .clk(clk),
          .ram_en(bkt_ram_en[way]),
          .ram_we(bkt_ram_we[way]),
          .ram_addr(bkt_ram_addr),
          .ram_wdata(bkt_ram_wdata),
          .ram_rdata(bkt_way_word_m)
      );

      // Digest compare
      assign bkt_word_m[way*DEM_BW_BITS+:DEM_BW_BITS] = bkt_way_word_m;
      assign bkt_way_digest_m = bkt_digest_m[way*DEM_DIGEST_BITS+:DEM_DIGEST_BITS];
      assign bkt_way_valid_m = bkt_way_word_m[DEM_BW_VALID_LSB+:DEM_SLOTS];

      for (slot = 0; slot < DEM_SLOTS; slot = slot + 1) begin : g_slot
        assign bkt_slot_hit_m[way*DEM_SLOTS+slot] = bkt_way_valid_m[slot] &&
            (bkt_way_word_m[DEM_BW_DIGEST_LSB+slot*DEM_DIGEST_BITS+:DEM_DIGEST_BITS] ==
             bkt_way_digest_m);
      end

      assign bkt_way_hit_m = bkt_slot_hit_m[way*DEM_SLOTS+:DEM_SLOTS];
      assign bkt_match_m[way] = (bkt_lookup_kind_m || bkt_probe_kind_m) && top_mask_m[way] &&
          (|bkt_way_hit_m);
      assign bkt_way_first_hit_m = lowest_slot(bkt_way_hit_m);
      assign bkt_way_first_valid_m = lowest_slot(bkt_way_valid_m);
      assign bkt_match_slot_m[way*DEM_SLOT_BITS+:DEM_SLOT_BITS] =
          bkt_match_m[way] ? bkt_way_first_hit_m : {DEM_SLOT_BITS{1'b0}};

      // Key bank request
      // A PROBE reads every way it probes. Where no digest matched it reads
      // slot digest[1:0], the victim that placement may relocate.
      assign bkt_kb_read_m[way] = (bkt_lookup_kind_m && bkt_match_m[way]) ||
          (bkt_probe_kind_m && top_mask_m[way]) ||
          (bkt_scan_kind_m && bkt_scan_select_m[way] && (|bkt_way_valid_m));
      assign bkt_way_slot_m = bkt_scan_kind_m ? bkt_way_first_valid_m :
          bkt_match_m[way] ? bkt_way_first_hit_m : bkt_way_digest_m[DEM_SLOT_BITS-1:0];
      assign bkt_kb_addr_m[way*DEM_KB_ADDR_BITS+:DEM_KB_ADDR_BITS] = {
        bkt_bucket_m[way*DEM_BUCKET_BITS+:DEM_BUCKET_BITS], bkt_way_slot_m
      };
    end
  endgenerate

  // Carry to _m
  always @(posedge clk) begin
    bkt_scan_select_m <= bkt_scan_select_f;
    bkt_bucket_m <= bkt_read_bucket_f;
    bkt_digest_m <= hash_digest_f;
  end

  // Results at _d
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bkt_match_d <= {DEM_WAYS{1'b0}};
      bkt_match_slot_d <= {(DEM_WAYS * DEM_SLOT_BITS) {1'b0}};
      bkt_kb_read_d <= {DEM_WAYS{1'b0}};
    end else begin
      bkt_match_d <= bkt_match_m;
      bkt_match_slot_d <= bkt_match_slot_m;
      bkt_kb_read_d <= bkt_kb_read_m;
    end
  end

  always @(posedge clk) begin
    bkt_word_d <= bkt_word_m;
    bkt_bucket_d <= bkt_bucket_m;
    bkt_digest_d <= bkt_digest_m;
    bkt_kb_addr_d <= bkt_kb_addr_m;
  end

endmodule
