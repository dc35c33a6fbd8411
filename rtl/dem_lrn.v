// Learn unit of the flow build. A lookup that misses under a learn-enabled tag
// profile is compared with the pending keys at _s, and in the _o cycle a new
// key takes the lowest free CAM entry. The entry allocated in the cycle before
// is covered by a bypass compare. Pending keys go to the update engine as
// INSERTs in allocation order, one at a time and each only with an event entry
// reserved, and the outcome of every insert is posted to the event queue.
module dem_lrn (
    clk,
    rst_n,
    top_kind_s,
    top_key_s,
    top_tag_s,
    key_hit_s,
    lrn_ins_valid,
    upd_ins_ready,
    lrn_ins_key,
    lrn_ins_action,
    upd_lrn_done,
    upd_lrn_release,
    upd_cpl_status,
    upd_cpl_seq,
    upd_cpl_way,
    upd_cpl_bucket,
    upd_cpl_slot,
    upd_cpl_stash,
    upd_cpl_stash_index,
    cmd_lrn_wr_en,
    cmd_lrn_wr_word,
    cmd_lrn_wr_data,
    cmd_lrn_wr_strb,
    lrn_wr_error,
    cmd_lrn_ar_take,
    cmd_lrn_ar_word,
    lrn_rd_data,
    lrn_rd_error,
    lrn_evt_level
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  localparam integer WORD_BITS = DEM_AXI_WORD_BITS;
  localparam integer DATA_BITS = DEM_AXI_DATA_BITS;
  localparam integer STRB_BITS = DEM_AXI_STRB_BITS;
  localparam integer LANE_BITS = DEM_AXI_LANE_BITS;
  localparam integer COUNT_BITS = 32;
  localparam integer INDEX_BITS = $clog2(DEM_LEARN_CAM_ENTRIES);
  localparam integer ORDER_LEVEL_BITS = $clog2(DEM_LEARN_CAM_ENTRIES + 1);
  localparam integer PROFILE_BITS = $clog2(DEM_PROFILES);
  localparam integer PROFILE_LSB = DEM_TAG_BITS - PROFILE_BITS;
  localparam integer EVT_LEVEL_BITS = $clog2(DEM_EVTQ_DEPTH + 1);
  localparam integer KEY_SPAN = DEM_KEY_WORDS * DATA_BITS;
  localparam integer ACTION_SPAN = DEM_ACTION_WORDS * DATA_BITS;
  // A one-word action commits on its only write, so nothing is staged. The
  // staging register stays one word wide there to avoid a zero-width vector.
  localparam integer STAGE_WORDS = DEM_ACTION_WORDS - 1;
  localparam integer STAGE_SPAN = ((STAGE_WORDS > 0) ? STAGE_WORDS : 1) * DATA_BITS;

  // Allocation order entry
  localparam integer ORDER_INDEX_LSB = 0;
  localparam integer ORDER_PROFILE_LSB = ORDER_INDEX_LSB + INDEX_BITS;
  localparam integer ORDER_BITS = ORDER_PROFILE_LSB + PROFILE_BITS;

  // Event queue entry
  localparam integer EV_STATUS_LSB = 0;
  localparam integer EV_PROFILE_LSB = EV_STATUS_LSB + DEM_STATUS_BITS;
  localparam integer EV_SEQ_LSB = EV_PROFILE_LSB + PROFILE_BITS;
  localparam integer EV_WAY_LSB = EV_SEQ_LSB + DEM_SEQ_BITS;
  localparam integer EV_BUCKET_LSB = EV_WAY_LSB + DEM_WAY_BITS;
  localparam integer EV_SLOT_LSB = EV_BUCKET_LSB + DEM_BUCKET_BITS;
  localparam integer EV_STASH_BIT = EV_SLOT_LSB + DEM_SLOT_BITS;
  localparam integer EV_STASH_INDEX_LSB = EV_STASH_BIT + 1;
  localparam integer EV_KEY_LSB = EV_STASH_INDEX_LSB + DEM_STASH_BITS;
  localparam integer EV_BITS = EV_KEY_LSB + DEM_KEY_BITS;

  // Register offsets
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_LRN_PROFILE = 12'h300;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_EVT_INFO = 12'h400;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_EVT_SEQ = 12'h404;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_EVT_LOC = 12'h408;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_CNT_LRN_CAM_DROP = 12'h40C;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_CNT_LRN_EVT_DROP = 12'h410;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_EVT_POP = 12'h41C;
  localparam [DEM_AXI_ADDR_BITS-1:0] OFS_EVT_KEY = 12'h440;
  localparam [WORD_BITS-1:0] WORD_EVT_KEY = OFS_EVT_KEY[DEM_AXI_ADDR_BITS-1:DEM_AXI_OFFSET_BITS];

  // Profile page: offset bits [7:4] give the profile and [3:2] the field,
  // its enable and then its default action words
  localparam integer OFS_FIELD_LSB = 2;
  localparam integer OFS_FIELD_BITS = 2;
  localparam integer OFS_PROFILE_LSB = 4;
  localparam integer OFS_PAGE_LSB = 8;
  localparam integer OFS_PAGE_BITS = DEM_AXI_ADDR_BITS - OFS_PAGE_LSB;
  localparam [OFS_PAGE_BITS-1:0] PAGE_PROFILES = OFS_LRN_PROFILE[DEM_AXI_ADDR_BITS-1:OFS_PAGE_LSB];
  localparam [OFS_FIELD_BITS-1:0] FIELD_ENABLE = 2'd0;
  localparam [OFS_FIELD_BITS-1:0] FIELD_ACTION = 2'd1;
  localparam [OFS_FIELD_BITS-1:0] FIELD_LAST =
      FIELD_ACTION + DEM_ACTION_WORDS[OFS_FIELD_BITS-1:0] - 2'd1;

  // Field positions
  localparam integer PROFILE_ENABLE_BIT = 0;
  localparam integer PROFILE_ENABLE_LANE = 0;
  localparam integer INFO_STATUS_LSB = 0;
  localparam integer INFO_PROFILE_LSB = 8;
  localparam integer INFO_VALID_BIT = 31;
  localparam integer LOC_BUCKET_LSB = 0;
  localparam integer LOC_WAY_LSB = 16;
  localparam integer LOC_SLOT_LSB = 20;
  localparam integer LOC_STASH_INDEX_LSB = 24;
  localparam integer LOC_STASH_BIT = 31;

  localparam [COUNT_BITS-1:0] COUNT_ONE = {{(COUNT_BITS - 1) {1'b0}}, 1'b1};
  localparam [EVT_LEVEL_BITS:0] EVT_LIMIT = DEM_EVTQ_DEPTH[EVT_LEVEL_BITS:0];

  input wire clk;
  input wire rst_n;
  // select stage
  input wire [DEM_KIND_BITS-1:0] top_kind_s;
  input wire [DEM_KEY_BITS-1:0] top_key_s;
  // only the profile field of the tag is used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DEM_TAG_BITS-1:0] top_tag_s;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire key_hit_s;
  // inserts to the update engine
  output reg lrn_ins_valid;
  input wire upd_ins_ready;
  output reg [DEM_KEY_BITS-1:0] lrn_ins_key;
  output reg [DEM_ACTION_BITS-1:0] lrn_ins_action;
  // insert results: event on done, entry freed on release
  input wire upd_lrn_done;
  input wire upd_lrn_release;
  input wire [DEM_STATUS_BITS-1:0] upd_cpl_status;
  input wire [DEM_SEQ_BITS-1:0] upd_cpl_seq;
  input wire [DEM_WAY_BITS-1:0] upd_cpl_way;
  input wire [DEM_BUCKET_BITS-1:0] upd_cpl_bucket;
  input wire [DEM_SLOT_BITS-1:0] upd_cpl_slot;
  input wire upd_cpl_stash;
  input wire [DEM_STASH_BITS-1:0] upd_cpl_stash_index;
  // register port. A write is answered in the cycle the command unit performs
  // it. A read address is taken as it is accepted, and the read is answered
  // in the cycle after it is performed.
  input wire cmd_lrn_wr_en;
  input wire [WORD_BITS-1:0] cmd_lrn_wr_word;
  input wire [DATA_BITS-1:0] cmd_lrn_wr_data;
  input wire [STRB_BITS-1:0] cmd_lrn_wr_strb;
  output wire lrn_wr_error;
  input wire cmd_lrn_ar_take;
  input wire [WORD_BITS-1:0] cmd_lrn_ar_word;
  output reg [DATA_BITS-1:0] lrn_rd_data;
  output reg lrn_rd_error;
  // event queue entries, for LEVELS and the interrupt
  output wire [EVT_LEVEL_BITS-1:0] lrn_evt_level;

  // Profiles
  reg [DEM_PROFILES-1:0] lrn_profile_enable;
  reg [DEM_PROFILES*DEM_ACTION_BITS-1:0] lrn_profile_action;
  reg [DEM_PROFILES*DEM_ACTION_BITS-1:0] lrn_profile_action_next;
  reg [DEM_PROFILES*STAGE_SPAN-1:0] lrn_action_stage;
  reg [DEM_PROFILES*STAGE_SPAN-1:0] lrn_action_stage_next;
  reg [DEM_PROFILES*ACTION_SPAN-1:0] lrn_action_words;
  reg [DEM_PROFILES*ACTION_SPAN-1:0] lrn_action_words_next;
  reg [DEM_PROFILES-1:0] lrn_profile_write;
  reg [DEM_PROFILES-1:0] lrn_action_commit;

  // Tap and compare (_s)
  wire [PROFILE_BITS-1:0] lrn_profile_s;
  wire lrn_tap_s;
  wire [DEM_LEARN_CAM_ENTRIES-1:0] lrn_match_s;
  wire lrn_same_s;

  // Decision (_o)
  reg lrn_tap_o;
  reg [DEM_KEY_BITS-1:0] lrn_key_o;
  reg [PROFILE_BITS-1:0] lrn_profile_o;
  reg [DEM_LEARN_CAM_ENTRIES-1:0] lrn_match_o;
  reg lrn_bypass_o;
  wire lrn_new_o;
  wire lrn_alloc_o;
  wire lrn_drop_o;

  // CAM
  wire [INDEX_BITS-1:0] lrn_cam_free_index;
  wire lrn_cam_full;
  wire [DEM_KEY_BITS-1:0] lrn_cam_read_key;

  // Allocation order
  wire [ORDER_BITS-1:0] lrn_order_push_data;
  wire [ORDER_BITS-1:0] lrn_order_head;
  wire lrn_order_empty;
  // The order queue can never fill, since the CAM holds one entry per key in it
  /* verilator lint_off UNUSEDSIGNAL */
  wire lrn_order_full;
  wire [ORDER_LEVEL_BITS-1:0] lrn_order_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Insert in flight
  reg lrn_fetch;
  reg lrn_wait_done;
  reg lrn_wait_release;
  reg [INDEX_BITS-1:0] lrn_ins_entry;
  reg [PROFILE_BITS-1:0] lrn_ins_profile;
  wire lrn_busy;
  wire lrn_load;

  // Event queue
  wire [EV_BITS-1:0] lrn_evtq_push_data;
  wire lrn_evt_pop;
  wire [EV_BITS-1:0] lrn_evtq_head;
  wire [EV_BITS-1:0] lrn_evtq_shown;
  wire lrn_evtq_empty;
  // Room is counted from the level and the reservation
  /* verilator lint_off UNUSEDSIGNAL */
  wire lrn_evtq_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EVT_LEVEL_BITS:0] lrn_evt_claimed;
  wire lrn_evt_full;

  // Counters
  reg [COUNT_BITS-1:0] lrn_cnt_cam_drop;
  reg [COUNT_BITS-1:0] lrn_cnt_evt_drop;

  // Register words
  reg [KEY_SPAN-1:0] lrn_evt_key_span;
  reg [DATA_BITS-1:0] lrn_info_word;
  reg [DATA_BITS-1:0] lrn_seq_word;
  reg [DATA_BITS-1:0] lrn_loc_word;
  wire [DEM_AXI_ADDR_BITS-1:0] lrn_ar_offset;
  wire [DEM_AXI_ADDR_BITS-1:0] lrn_wr_offset;
  wire lrn_wr_profiles;
  wire [PROFILE_BITS-1:0] lrn_wr_profile;
  wire [OFS_FIELD_BITS-1:0] lrn_wr_field;
  wire lrn_ar_profiles;
  wire [OFS_FIELD_BITS-1:0] lrn_ar_field;
  reg lrn_rd_info;
  reg lrn_rd_seq;
  reg lrn_rd_loc;
  reg lrn_rd_cam_drop;
  reg lrn_rd_evt_drop;
  reg lrn_rd_enable;
  reg [DEM_ACTION_WORDS-1:0] lrn_rd_action;
  reg [DEM_KEY_WORDS-1:0] lrn_rd_key;
  reg [PROFILE_BITS-1:0] lrn_rd_profile;
  reg [DATA_BITS-1:0] lrn_rd_mux;

  integer profile;
  integer word;
  integer lane;

  // Offsets in the learn window's map
  function automatic lrn_mapped;
    input [WORD_BITS-1:0] word_index;
    reg [DEM_AXI_ADDR_BITS-1:0] offset;
    integer index;
    begin
      offset = dem_axi_offset(word_index);
      case (offset)
        OFS_EVT_INFO, OFS_EVT_SEQ, OFS_EVT_LOC, OFS_CNT_LRN_CAM_DROP, OFS_CNT_LRN_EVT_DROP,
        OFS_EVT_POP:
        lrn_mapped = 1'b1;
        default: lrn_mapped = 1'b0;
      endcase
      if ((offset[OFS_PAGE_LSB+:OFS_PAGE_BITS] == PAGE_PROFILES) &&
          (offset[OFS_FIELD_LSB+:OFS_FIELD_BITS] <= FIELD_LAST)) begin
        lrn_mapped = 1'b1;
      end
      for (index = 0; index < DEM_KEY_WORDS; index = index + 1) begin
        if (word_index == WORD_EVT_KEY + index[WORD_BITS-1:0]) begin
          lrn_mapped = 1'b1;
        end
      end
    end
  endfunction

  // Tap at select
  assign lrn_profile_s = top_tag_s[PROFILE_LSB+:PROFILE_BITS];
  assign lrn_tap_s = (top_kind_s == DEM_KIND_LOOKUP) && !key_hit_s &&
      lrn_profile_enable[lrn_profile_s];

  // The key in the decision stage is written into the CAM on the edge that
  // ends this cycle, too late for the compare, so it is compared here too.
  assign lrn_same_s = (top_key_s == lrn_key_o);

  dem_lrn_cam u_cam (
      .clk(clk),
      .rst_n(rst_n),
      .top_key_s(top_key_s),
      .lrn_cam_match_s(lrn_match_s),
      .lrn_alloc_o(lrn_alloc_o),
      .lrn_key_o(lrn_key_o),
      .lrn_cam_free_index(lrn_cam_free_index),
      .lrn_cam_full(lrn_cam_full),
      .lrn_release(upd_lrn_release),
      .lrn_release_index(lrn_ins_entry),
      .lrn_cam_read_index(lrn_ins_entry),
      .lrn_cam_read_key(lrn_cam_read_key)
  );

  // Decision register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrn_tap_o <= 1'b0;
      lrn_bypass_o <= 1'b0;
    end else begin
      lrn_tap_o <= lrn_tap_s;
      lrn_bypass_o <= lrn_same_s && lrn_alloc_o;
    end
  end

  always @(posedge clk) begin
    lrn_key_o <= top_key_s;
    lrn_profile_o <= lrn_profile_s;
    lrn_match_o <= lrn_match_s;
  end

  // A key that matched at _s stays a duplicate even if its entry has been
  // freed since, because that lookup was accepted before the insert's write.
  assign lrn_new_o = lrn_tap_o && !(|lrn_match_o) && !lrn_bypass_o;
  assign lrn_alloc_o = lrn_new_o && !lrn_cam_full;
  assign lrn_drop_o = lrn_new_o && lrn_cam_full;

  // Allocation order, with each key's profile
  assign lrn_order_push_data[ORDER_INDEX_LSB+:INDEX_BITS] = lrn_cam_free_index;
  assign lrn_order_push_data[ORDER_PROFILE_LSB+:PROFILE_BITS] = lrn_profile_o;

  dem_fifo #(
      .WIDTH(ORDER_BITS),
      .DEPTH(DEM_LEARN_CAM_ENTRIES),
      .LEVEL_BITS(ORDER_LEVEL_BITS)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(lrn_alloc_o),
      .fifo_push_data(lrn_order_push_data),
      .fifo_pop(lrn_load),
      .fifo_head(lrn_order_head),
      .fifo_empty(lrn_order_empty),
      .fifo_full(lrn_order_full),
      .fifo_level(lrn_order_level)
  );

  // Insert issue. The next pending key is taken only when the previous
  // insert has both posted its event and freed its entry, and with an event
  // entry free, which it then holds in reserve. The key and action are read
  // in the cycle after, to keep the two muxes off one path.
  assign lrn_busy = lrn_wait_done || lrn_wait_release;
  assign lrn_load = !lrn_busy && !lrn_order_empty && !lrn_evt_full;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrn_fetch <= 1'b0;
      lrn_ins_valid <= 1'b0;
      lrn_wait_done <= 1'b0;
      lrn_wait_release <= 1'b0;
      lrn_ins_entry <= {INDEX_BITS{1'b0}};
      lrn_ins_profile <= {PROFILE_BITS{1'b0}};
    end else begin
      lrn_fetch <= lrn_load;
      if (lrn_load) begin
        lrn_ins_entry   <= lrn_order_head[ORDER_INDEX_LSB+:INDEX_BITS];
        lrn_ins_profile <= lrn_order_head[ORDER_PROFILE_LSB+:PROFILE_BITS];
      end

      if (lrn_fetch) begin
        lrn_ins_valid <= 1'b1;
      end else if (upd_ins_ready) begin
        lrn_ins_valid <= 1'b0;
      end

      if (lrn_load) begin
        lrn_wait_done <= 1'b1;
      end else if (upd_lrn_done) begin
        lrn_wait_done <= 1'b0;
      end

      if (lrn_load) begin
        lrn_wait_release <= 1'b1;
      end else if (upd_lrn_release) begin
        lrn_wait_release <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (lrn_fetch) begin
      lrn_ins_key <= lrn_cam_read_key;
      lrn_ins_action <= lrn_profile_action[lrn_ins_profile*DEM_ACTION_BITS+:DEM_ACTION_BITS];
    end
  end

  // Event queue, written by a done insert into the entry it reserved
  assign lrn_evtq_push_data[EV_STATUS_LSB+:DEM_STATUS_BITS] = upd_cpl_status;
  assign lrn_evtq_push_data[EV_PROFILE_LSB+:PROFILE_BITS] = lrn_ins_profile;
  assign lrn_evtq_push_data[EV_SEQ_LSB+:DEM_SEQ_BITS] = upd_cpl_seq;
  assign lrn_evtq_push_data[EV_WAY_LSB+:DEM_WAY_BITS] = upd_cpl_way;
  assign lrn_evtq_push_data[EV_BUCKET_LSB+:DEM_BUCKET_BITS] = upd_cpl_bucket;
  assign lrn_evtq_push_data[EV_SLOT_LSB+:DEM_SLOT_BITS] = upd_cpl_slot;
  assign lrn_evtq_push_data[EV_STASH_BIT] = upd_cpl_stash;
  assign lrn_evtq_push_data[EV_STASH_INDEX_LSB+:DEM_STASH_BITS] = upd_cpl_stash_index;
  assign lrn_evtq_push_data[EV_KEY_LSB+:DEM_KEY_BITS] = lrn_ins_key;

  dem_fifo #(
      .WIDTH(EV_BITS),
      .DEPTH(DEM_EVTQ_DEPTH),
      .LEVEL_BITS(EVT_LEVEL_BITS)
  ) u_evtq (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_push(upd_lrn_done),
      .fifo_push_data(lrn_evtq_push_data),
      .fifo_pop(lrn_evt_pop),
      .fifo_head(lrn_evtq_head),
      .fifo_empty(lrn_evtq_empty),
      .fifo_full(lrn_evtq_full),
      .fifo_level(lrn_evt_level)
  );

  // The queue counts as full when every entry holds an event or is reserved
  assign lrn_evt_claimed = {1'b0, lrn_evt_level} + {{EVT_LEVEL_BITS{1'b0}}, lrn_wait_done};
  assign lrn_evt_full = (lrn_evt_claimed >= EVT_LIMIT);

  // Drop counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrn_cnt_cam_drop <= {COUNT_BITS{1'b0}};
      lrn_cnt_evt_drop <= {COUNT_BITS{1'b0}};
    end else begin
      if (lrn_drop_o && !lrn_evt_full) begin
        lrn_cnt_cam_drop <= lrn_cnt_cam_drop + COUNT_ONE;
      end
      if (lrn_drop_o && lrn_evt_full) begin
        lrn_cnt_evt_drop <= lrn_cnt_evt_drop + COUNT_ONE;
      end
    end
  end

  // Profile writes
  assign lrn_wr_offset = dem_axi_offset(cmd_lrn_wr_word);
  assign lrn_wr_profiles = (lrn_wr_offset[OFS_PAGE_LSB+:OFS_PAGE_BITS] == PAGE_PROFILES);
  assign lrn_wr_profile = lrn_wr_offset[OFS_PROFILE_LSB+:PROFILE_BITS];
  assign lrn_wr_field = lrn_wr_offset[OFS_FIELD_LSB+:OFS_FIELD_BITS];

  // Action words as registers show them, right-aligned and zero-padded: the
  // staged words below the last, and the committed last word
  always @(*) begin
    lrn_action_words = {(DEM_PROFILES * ACTION_SPAN) {1'b0}};
    for (profile = 0; profile < DEM_PROFILES; profile = profile + 1) begin
      lrn_action_words[profile*ACTION_SPAN+:DEM_ACTION_BITS] =
          lrn_profile_action[profile*DEM_ACTION_BITS+:DEM_ACTION_BITS];
      for (word = 0; word < STAGE_WORDS; word = word + 1) begin
        lrn_action_words[profile*ACTION_SPAN+word*DATA_BITS+:DATA_BITS] =
            lrn_action_stage[profile*STAGE_SPAN+word*DATA_BITS+:DATA_BITS];
      end
    end
  end

  // A write of the last action word commits the whole action in one cycle,
  // whatever its strobes, so an insert never reads a half-written action
  always @(*) begin
    lrn_action_words_next   = lrn_action_words;
    lrn_action_stage_next   = lrn_action_stage;
    lrn_profile_action_next = lrn_profile_action;
    for (profile = 0; profile < DEM_PROFILES; profile = profile + 1) begin
      lrn_profile_write[profile] = cmd_lrn_wr_en && lrn_wr_profiles &&
          (lrn_wr_profile == profile[PROFILE_BITS-1:0]);
      lrn_action_commit[profile] = lrn_profile_write[profile] && (lrn_wr_field == FIELD_LAST);
      for (word = 0; word < DEM_ACTION_WORDS; word = word + 1) begin
        if (lrn_profile_write[profile] &&
            (lrn_wr_field == FIELD_ACTION + word[OFS_FIELD_BITS-1:0])) begin
          for (lane = 0; lane < STRB_BITS; lane = lane + 1) begin
            if (cmd_lrn_wr_strb[lane]) begin
              lrn_action_words_next[profile*ACTION_SPAN+word*DATA_BITS+lane*LANE_BITS+:LANE_BITS] =
                  cmd_lrn_wr_data[lane*LANE_BITS+:LANE_BITS];
            end
          end
        end
      end
      for (word = 0; word < STAGE_WORDS; word = word + 1) begin
        lrn_action_stage_next[profile*STAGE_SPAN+word*DATA_BITS+:DATA_BITS] =
            lrn_action_words_next[profile*ACTION_SPAN+word*DATA_BITS+:DATA_BITS];
      end
      if (lrn_action_commit[profile]) begin
        lrn_profile_action_next[profile*DEM_ACTION_BITS+:DEM_ACTION_BITS] =
            lrn_action_words_next[profile*ACTION_SPAN+:DEM_ACTION_BITS];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrn_profile_enable <= {DEM_PROFILES{1'b0}};
      lrn_profile_action <= {(DEM_PROFILES * DEM_ACTION_BITS) {1'b0}};
      lrn_action_stage   <= {(DEM_PROFILES * STAGE_SPAN) {1'b0}};
    end else begin
      for (profile = 0; profile < DEM_PROFILES; profile = profile + 1) begin
        if (lrn_profile_write[profile] && (lrn_wr_field == FIELD_ENABLE) &&
            cmd_lrn_wr_strb[PROFILE_ENABLE_LANE]) begin
          lrn_profile_enable[profile] <= cmd_lrn_wr_data[PROFILE_ENABLE_BIT];
        end
      end
      lrn_profile_action <= lrn_profile_action_next;
      lrn_action_stage   <= lrn_action_stage_next;
    end
  end

  // Event pop, ignored while the queue is empty
  assign lrn_evt_pop = cmd_lrn_wr_en && (lrn_wr_offset == OFS_EVT_POP) && !lrn_evtq_empty;

  // Head words, zero while the queue is empty
  assign lrn_evtq_shown = lrn_evtq_head & {EV_BITS{!lrn_evtq_empty}};

  always @(*) begin
    lrn_evt_key_span = {KEY_SPAN{1'b0}};
    lrn_evt_key_span[DEM_KEY_BITS-1:0] = lrn_evtq_shown[EV_KEY_LSB+:DEM_KEY_BITS];

    lrn_info_word = {DATA_BITS{1'b0}};
    lrn_info_word[INFO_STATUS_LSB+:DEM_STATUS_BITS] =
        lrn_evtq_shown[EV_STATUS_LSB+:DEM_STATUS_BITS];
    lrn_info_word[INFO_PROFILE_LSB+:PROFILE_BITS] = lrn_evtq_shown[EV_PROFILE_LSB+:PROFILE_BITS];
    lrn_info_word[INFO_VALID_BIT] = !lrn_evtq_empty;

    lrn_seq_word = {DATA_BITS{1'b0}};
    lrn_seq_word[DEM_SEQ_BITS-1:0] = lrn_evtq_shown[EV_SEQ_LSB+:DEM_SEQ_BITS];

    lrn_loc_word = {DATA_BITS{1'b0}};
    lrn_loc_word[LOC_BUCKET_LSB+:DEM_BUCKET_BITS] = lrn_evtq_shown[EV_BUCKET_LSB+:DEM_BUCKET_BITS];
    lrn_loc_word[LOC_WAY_LSB+:DEM_WAY_BITS] = lrn_evtq_shown[EV_WAY_LSB+:DEM_WAY_BITS];
    lrn_loc_word[LOC_SLOT_LSB+:DEM_SLOT_BITS] = lrn_evtq_shown[EV_SLOT_LSB+:DEM_SLOT_BITS];
    lrn_loc_word[LOC_STASH_INDEX_LSB+:DEM_STASH_BITS] =
        lrn_evtq_shown[EV_STASH_INDEX_LSB+:DEM_STASH_BITS];
    lrn_loc_word[LOC_STASH_BIT] = lrn_evtq_shown[EV_STASH_BIT];
  end

  // Read decode. The address is decoded as it is accepted, a cycle ahead of
  // the read, so that the read mux is a flat AND-OR of registered selects.
  assign lrn_ar_offset = dem_axi_offset(cmd_lrn_ar_word);
  assign lrn_ar_profiles = (lrn_ar_offset[OFS_PAGE_LSB+:OFS_PAGE_BITS] == PAGE_PROFILES);
  assign lrn_ar_field = lrn_ar_offset[OFS_FIELD_LSB+:OFS_FIELD_BITS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrn_rd_info     <= 1'b0;
      lrn_rd_seq      <= 1'b0;
      lrn_rd_loc      <= 1'b0;
      lrn_rd_cam_drop <= 1'b0;
      lrn_rd_evt_drop <= 1'b0;
      lrn_rd_enable   <= 1'b0;
      lrn_rd_action   <= {DEM_ACTION_WORDS{1'b0}};
      lrn_rd_key      <= {DEM_KEY_WORDS{1'b0}};
      lrn_rd_profile  <= {PROFILE_BITS{1'b0}};
      lrn_rd_error    <= 1'b0;
    end else if (cmd_lrn_ar_take) begin
      lrn_rd_info     <= (lrn_ar_offset == OFS_EVT_INFO);
      lrn_rd_seq      <= (lrn_ar_offset == OFS_EVT_SEQ);
      lrn_rd_loc      <= (lrn_ar_offset == OFS_EVT_LOC);
      lrn_rd_cam_drop <= (lrn_ar_offset == OFS_CNT_LRN_CAM_DROP);
      lrn_rd_evt_drop <= (lrn_ar_offset == OFS_CNT_LRN_EVT_DROP);
      lrn_rd_enable   <= lrn_ar_profiles && (lrn_ar_field == FIELD_ENABLE);
      for (word = 0; word < DEM_ACTION_WORDS; word = word + 1) begin
        lrn_rd_action[word] <= lrn_ar_profiles &&
            (lrn_ar_field == FIELD_ACTION + word[OFS_FIELD_BITS-1:0]);
      end
      for (word = 0; word < DEM_KEY_WORDS; word = word + 1) begin
        lrn_rd_key[word] <= (cmd_lrn_ar_word == WORD_EVT_KEY + word[WORD_BITS-1:0]);
      end
      lrn_rd_profile <= lrn_ar_offset[OFS_PROFILE_LSB+:PROFILE_BITS];
      lrn_rd_error   <= !lrn_mapped(cmd_lrn_ar_word);
    end
  end

  // Read mux
  always @(*) begin
    lrn_rd_mux = {DATA_BITS{1'b0}};
    lrn_rd_mux = lrn_rd_mux | (lrn_info_word & {DATA_BITS{lrn_rd_info}});
    lrn_rd_mux = lrn_rd_mux | (lrn_seq_word & {DATA_BITS{lrn_rd_seq}});
    lrn_rd_mux = lrn_rd_mux | (lrn_loc_word & {DATA_BITS{lrn_rd_loc}});
    lrn_rd_mux = lrn_rd_mux | (lrn_cnt_cam_drop & {DATA_BITS{lrn_rd_cam_drop}});
    lrn_rd_mux = lrn_rd_mux | (lrn_cnt_evt_drop & {DATA_BITS{lrn_rd_evt_drop}});
    lrn_rd_mux[PROFILE_ENABLE_BIT] = lrn_rd_mux[PROFILE_ENABLE_BIT] |
        (lrn_profile_enable[lrn_rd_profile] & lrn_rd_enable);
    for (word = 0; word < DEM_ACTION_WORDS; word = word + 1) begin
      lrn_rd_mux = lrn_rd_mux |
          (lrn_action_words[lrn_rd_profile*ACTION_SPAN+word*DATA_BITS+:DATA_BITS] &
          {DATA_BITS{lrn_rd_action[word]}});
    end
    for (word = 0; word < DEM_KEY_WORDS; word = word + 1) begin
      lrn_rd_mux = lrn_rd_mux | (lrn_evt_key_span[word*DATA_BITS+:DATA_BITS] &
          {DATA_BITS{lrn_rd_key[word]}});
    end
  end

  // The word is registered every cycle, and the command unit takes it in the
  // cycle after the perform cycle. The selects hold until the response is
  // taken, since no read address is accepted before then.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrn_rd_data <= {DATA_BITS{1'b0}};
    end else begin
      lrn_rd_data <= lrn_rd_mux;
    end
  end

  assign lrn_wr_error = !lrn_mapped(cmd_lrn_wr_word);

endmodule
