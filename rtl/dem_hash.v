// Hash generator: one CRC engine per physical way and the builder they share.
// After reset we build the five default configurations, way 0 first, and
// raise hash_ready once the last one is written. From then on a LOADPOLY
// transfer starts one build for the requested way, and hash_load_done pulses
// when its matrix, initial value and xorout are all in place.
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

  input wire clk;
  input wire rst_n;
  // key chunks: chunk c from the spine's key at stage c (c = 0 is _a, c > 0 is _h{c-1})
  input wire [DEM_CHUNKS*DEM_CHUNK_BITS-1:0] top_chunks;
  // per-way results, registered (_f)
  output wire [DEM_WAYS*DEM_BUCKET_BITS-1:0] hash_bucket_f;
  output wire [DEM_WAYS*DEM_DIGEST_BITS-1:0] hash_digest_f;
  // configuration load (LOADPOLY)
  input wire upd_hash_valid;
  output wire hash_load_ready;
  input wire [DEM_WAY_BITS-1:0] upd_hash_way;
  input wire [DEM_DEGREE_BITS-1:0] upd_hash_degree;
  input wire [DEM_CRC_BITS-1:0] upd_hash_poly;
  input wire [DEM_CRC_BITS-1:0] upd_hash_init;
  input wire [DEM_CRC_BITS-1:0] upd_hash_xorout;
  input wire upd_hash_reflect;
  output wire hash_load_done;
  // defaults loaded after reset
  output wire hash_ready;

  localparam integer BOOT_BITS = 2;
  localparam [BOOT_BITS-1:0] BOOT_ISSUE = 2'd0;
  localparam [BOOT_BITS-1:0] BOOT_WAIT = 2'd1;
  localparam [BOOT_BITS-1:0] BOOT_READY = 2'd2;

  // Ways of the default configurations
  localparam [DEM_WAY_BITS-1:0] BOOT_WAY_ISO_HDLC = 3'd0;
  localparam [DEM_WAY_BITS-1:0] BOOT_WAY_ISCSI = 3'd1;
  localparam [DEM_WAY_BITS-1:0] BOOT_WAY_BASE91_D = 3'd2;
  localparam [DEM_WAY_BITS-1:0] BOOT_WAY_AIXM = 3'd3;

  localparam [DEM_DEGREE_BITS-1:0] DEFAULT_DEGREE = 6'd32;
  localparam integer LAST_WAY_INDEX = DEM_WAYS - 1;
  localparam [DEM_WAY_BITS-1:0] LAST_WAY = LAST_WAY_INDEX[DEM_WAY_BITS-1:0];

  reg [BOOT_BITS-1:0] hash_boot_state;
  reg [DEM_WAY_BITS-1:0] hash_boot_way;
  reg [DEM_CRC_BITS-1:0] hash_boot_poly;
  reg [DEM_CRC_BITS-1:0] hash_boot_init;
  reg [DEM_CRC_BITS-1:0] hash_boot_xorout;
  reg hash_boot_reflect;
  wire hash_boot_issue;
  wire hash_load_transfer;

  wire hash_start;
  wire [DEM_WAY_BITS-1:0] hash_start_way;
  wire [DEM_DEGREE_BITS-1:0] hash_start_degree;
  wire [DEM_CRC_BITS-1:0] hash_start_poly;
  wire [DEM_CRC_BITS-1:0] hash_start_init;
  wire [DEM_CRC_BITS-1:0] hash_start_xorout;
  wire hash_start_reflect;

  wire hash_build_busy;
  wire hash_build_done;
  wire [DEM_WAYS-1:0] hash_write_ways;
  wire [DEM_MATRIX_COLS-1:0] hash_write_columns;
  wire [DEM_CRC_BITS-1:0] hash_write_value;
  wire hash_write_init;
  wire hash_write_xorout;

  // Default configurations
  always @(*) begin
    case (hash_boot_way)
      // CRC-32/ISO-HDLC
      BOOT_WAY_ISO_HDLC: begin
        hash_boot_poly = 32'h04C1_1DB7;
        hash_boot_init = 32'hFFFF_FFFF;
        hash_boot_xorout = 32'hFFFF_FFFF;
        hash_boot_reflect = 1'b1;
      end
      // CRC-32/ISCSI
      BOOT_WAY_ISCSI: begin
        hash_boot_poly = 32'h1EDC_6F41;
        hash_boot_init = 32'hFFFF_FFFF;
        hash_boot_xorout = 32'hFFFF_FFFF;
        hash_boot_reflect = 1'b1;
      end
      // CRC-32/BASE91-D
      BOOT_WAY_BASE91_D: begin
        hash_boot_poly = 32'hA833_982B;
        hash_boot_init = 32'hFFFF_FFFF;
        hash_boot_xorout = 32'hFFFF_FFFF;
        hash_boot_reflect = 1'b1;
      end
      // CRC-32/AIXM
      BOOT_WAY_AIXM: begin
        hash_boot_poly = 32'h8141_41AB;
        hash_boot_init = 32'h0000_0000;
        hash_boot_xorout = 32'h0000_0000;
        hash_boot_reflect = 1'b0;
      end
      // CRC-32/AUTOSAR
      default: begin
        hash_boot_poly = 32'hF4AC_FB13;
        hash_boot_init = 32'hFFFF_FFFF;
        hash_boot_xorout = 32'hFFFF_FFFF;
        hash_boot_reflect = 1'b1;
      end
    endcase
  end

  // Boot sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_boot_state <= BOOT_ISSUE;
      hash_boot_way   <= {DEM_WAY_BITS{1'b0}};
    end else begin
      case (hash_boot_state)
        BOOT_ISSUE: begin
          hash_boot_state <= BOOT_WAIT;
        end
        BOOT_WAIT: begin
          if (hash_build_done) begin
            if (hash_boot_way == LAST_WAY) begin
              hash_boot_state <= BOOT_READY;
            end else begin
              hash_boot_state <= BOOT_ISSUE;
              hash_boot_way   <= hash_boot_way + 1'b1;
            end
          end
        end
        default: begin
          hash_boot_state <= BOOT_READY;
        end
      endcase
    end
  end

  assign hash_ready = (hash_boot_state == BOOT_READY);
  assign hash_boot_issue = (hash_boot_state == BOOT_ISSUE);

  // Load handshake
  assign hash_load_ready = hash_ready && !hash_build_busy;
  assign hash_load_transfer = upd_hash_valid && hash_load_ready;
  assign hash_load_done = hash_ready && hash_build_done;

  // Builder
  assign hash_start = hash_boot_issue || hash_load_transfer;
  assign hash_start_way = hash_boot_issue ? hash_boot_way : upd_hash_way;
  assign hash_start_degree = hash_boot_issue ? DEFAULT_DEGREE : upd_hash_degree;
  assign hash_start_poly = hash_boot_issue ? hash_boot_poly : upd_hash_poly;
  assign hash_start_init = hash_boot_issue ? hash_boot_init : upd_hash_init;
  assign hash_start_xorout = hash_boot_issue ? hash_boot_xorout : upd_hash_xorout;
  assign hash_start_reflect = hash_boot_issue ? hash_boot_reflect : upd_hash_reflect;

  dem_hash_builder u_builder (
      .clk(clk),
      .rst_n(rst_n),
      .hash_start(hash_start),
      .hash_start_way(hash_start_way),
      .hash_start_degree(hash_start_degree),
      .hash_start_poly(hash_start_poly),
      .hash_start_init(hash_start_init),
      .hash_start_xorout(hash_start_xorout),
      .hash_start_reflect(hash_start_reflect),
      .hash_build_busy(hash_build_busy),
      .hash_build_done(hash_build_done),
      .hash_write_ways(hash_write_ways),
      .hash_write_columns(hash_write_columns),
      .hash_write_value(hash_write_value),
      .hash_write_init(hash_write_init),
      .hash_write_xorout(hash_write_xorout)
  );

  // Ways
  genvar way;
  generate
    for (way = 0; way < DEM_WAYS; way = way + 1) begin : g_way
      reg [  DEM_CRC_BITS-1:0] hash_init_cfg;
      reg [DEM_MIN_DEGREE-1:0] hash_xorout_cfg;

      always @(posedge clk) begin
        if (hash_write_ways[way] && hash_write_init) begin
          hash_init_cfg <= hash_write_value;
        end
        if (hash_write_ways[way] && hash_write_xorout) begin
          hash_xorout_cfg <= hash_write_value[DEM_MIN_DEGREE-1:0];
        end
      end

      dem_hash_engine u_engine (
          .clk(clk),
          .top_chunks(top_chunks),
          .hash_init(hash_init_cfg),
          .hash_xorout(hash_xorout_cfg),
          .hash_write_select(hash_write_ways[way]),
          .hash_write_columns(hash_write_columns),
          .hash_write_value(hash_write_value),
          .hash_bucket_f(hash_bucket_f[way*DEM_BUCKET_BITS+:DEM_BUCKET_BITS]),
          .hash_digest_f(hash_digest_f[way*DEM_DIGEST_BITS+:DEM_DIGEST_BITS])
      );
    end
  endgenerate

endmodule
