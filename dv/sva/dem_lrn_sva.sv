// Checker for the learn unit: pending-key CAM, insert handshake, event reservation and drop counts
module dem_lrn_sva (
    clk,
    rst_n,
    lrn_tap_s,
    lrn_tap_profile,
    top_key_s,
    lrn_tap_o,
    lrn_key_o,
    lrn_bypass_o,
    lrn_alloc_o,
    lrn_drop_o,
    lrn_cam_full,
    lrn_cam_free_index,
    lrn_cam_valid,
    lrn_cam_key,
    lrn_order_empty,
    lrn_order_entry,
    lrn_order_level,
    lrn_load,
    lrn_fetch,
    lrn_ins_valid,
    upd_ins_ready,
    lrn_ins_key,
    lrn_ins_action,
    lrn_ins_entry,
    lrn_wait_done,
    lrn_wait_release,
    upd_lrn_done,
    upd_lrn_release,
    lrn_evt_level,
    lrn_evt_full,
    lrn_cnt_cam_drop,
    lrn_cnt_evt_drop,
    lrn_alloc_profile,
    lrn_order_profile,
    lrn_ins_profile,
    lrn_profile_action,
    cmd_lrn_wr_en,
    cmd_lrn_wr_word,
    cmd_lrn_wr_data,
    cmd_lrn_wr_strb,
    lrn_evtq_push,
    lrn_evtq_push_data,
    lrn_evtq_pop,
    lrn_evtq_head,
    lrn_evtq_empty
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  localparam integer ENTRIES = DEM_LEARN_CAM_ENTRIES;
  localparam integer INDEX_BITS = $clog2(DEM_LEARN_CAM_ENTRIES);
  localparam integer ORDER_LEVEL_BITS = $clog2(DEM_LEARN_CAM_ENTRIES + 1);
  localparam integer EVT_LEVEL_BITS = $clog2(DEM_EVTQ_DEPTH + 1);
  localparam logic [EVT_LEVEL_BITS:0] EVT_LIMIT = (EVT_LEVEL_BITS + 1)'(DEM_EVTQ_DEPTH);
  localparam integer PROFILE_BITS = $clog2(DEM_PROFILES);
  localparam integer WORD_BITS = DEM_AXI_ADDR_BITS - 2;
  localparam integer DATA_BITS = DEM_AXI_DATA_BITS;
  localparam integer STRB_BITS = DATA_BITS / 8;
  localparam integer ACTION_SPAN = DEM_ACTION_WORDS * DATA_BITS;
  localparam integer LAST_WORD = DEM_ACTION_WORDS - 1;
  localparam integer EV_BITS = DEM_STATUS_BITS + PROFILE_BITS + DEM_SEQ_BITS + DEM_WAY_BITS +
      DEM_BUCKET_BITS + DEM_SLOT_BITS + 1 + DEM_STASH_BITS + DEM_KEY_BITS;
  // LRN_ACTIONp_n sits at 0x304 + 16p + 4n
  localparam logic [3:0] PAGE_PROFILES = 4'h3;
  localparam integer FIELD_ACTION = 1;

  input logic clk;
  input logic rst_n;
  input logic lrn_tap_s;
  input logic [PROFILE_BITS-1:0] lrn_tap_profile;
  input logic [DEM_KEY_BITS-1:0] top_key_s;
  input logic lrn_tap_o;
  input logic [DEM_KEY_BITS-1:0] lrn_key_o;
  input logic lrn_bypass_o;
  input logic lrn_alloc_o;
  input logic lrn_drop_o;
  input logic lrn_cam_full;
  input logic [INDEX_BITS-1:0] lrn_cam_free_index;
  input logic [ENTRIES-1:0] lrn_cam_valid;
  input logic [ENTRIES*DEM_KEY_BITS-1:0] lrn_cam_key;
  input logic lrn_order_empty;
  input logic [INDEX_BITS-1:0] lrn_order_entry;
  input logic [ORDER_LEVEL_BITS-1:0] lrn_order_level;
  input logic lrn_load;
  input logic lrn_fetch;
  input logic lrn_ins_valid;
  input logic upd_ins_ready;
  input logic [DEM_KEY_BITS-1:0] lrn_ins_key;
  input logic [DEM_ACTION_BITS-1:0] lrn_ins_action;
  input logic [INDEX_BITS-1:0] lrn_ins_entry;
  input logic lrn_wait_done;
  input logic lrn_wait_release;
  input logic upd_lrn_done;
  input logic upd_lrn_release;
  input logic [EVT_LEVEL_BITS-1:0] lrn_evt_level;
  input logic lrn_evt_full;
  input logic [31:0] lrn_cnt_cam_drop;
  input logic [31:0] lrn_cnt_evt_drop;
  input logic [PROFILE_BITS-1:0] lrn_alloc_profile;
  input logic [PROFILE_BITS-1:0] lrn_order_profile;
  input logic [PROFILE_BITS-1:0] lrn_ins_profile;
  input logic [DEM_PROFILES*DEM_ACTION_BITS-1:0] lrn_profile_action;
  input logic cmd_lrn_wr_en;
  input logic [WORD_BITS-1:0] cmd_lrn_wr_word;
  input logic [DATA_BITS-1:0] cmd_lrn_wr_data;
  input logic [STRB_BITS-1:0] cmd_lrn_wr_strb;
  input logic lrn_evtq_push;
  input logic [EV_BITS-1:0] lrn_evtq_push_data;
  input logic lrn_evtq_pop;
  input logic [EV_BITS-1:0] lrn_evtq_head;
  input logic lrn_evtq_empty;

  // Meeting cases, read by the testbench at the end of a test
  int unsigned meet_evt_push_pop_hits = 0;
  int unsigned meet_profile_rewrite_pending_hits = 0;
  int unsigned meet_profile_rewrite_queued_hits = 0;
  int unsigned meet_profile_rewrite_inflight_hits = 0;
  int unsigned meet_profile_commit_tap_hits = 0;
  int unsigned meet_reset_learning_hits = 0;

  logic cam_twice;
  logic key_o_pending;
  logic [DEM_KEY_BITS-1:0] entry_key;
  logic [EVT_LEVEL_BITS:0] claimed;
  logic [ORDER_LEVEL_BITS:0] held;
  logic [ORDER_LEVEL_BITS-1:0] queued[DEM_PROFILES];
  logic [DEM_PROFILES*ACTION_SPAN-1:0] shadow_words;
  logic [DEM_PROFILES*ACTION_SPAN-1:0] shadow_words_next;
  logic [DEM_PROFILES*DEM_ACTION_BITS-1:0] shadow_action;
  logic [DEM_ACTION_BITS-1:0] issue_action;
  logic [DEM_ACTION_BITS-1:0] commit_action;
  logic [DEM_AXI_ADDR_BITS-1:0] wr_offset;
  logic [PROFILE_BITS-1:0] wr_profile;
  int wr_word;
  logic wr_action;
  logic wr_commit;
  logic rewrite_queued;
  logic rewrite_inflight;
  logic commit_at_tap;
  logic learning_busy;

  // CAM contents
  always_comb begin
    cam_twice = 1'b0;
    key_o_pending = 1'b0;
    for (int first = 0; first < ENTRIES; first++) begin
      if (lrn_cam_valid[first] && lrn_cam_key[first*DEM_KEY_BITS+:DEM_KEY_BITS] == lrn_key_o) begin
        key_o_pending = 1'b1;
      end
      for (int second = first + 1; second < ENTRIES; second++) begin
        if (lrn_cam_valid[first] && lrn_cam_valid[second] &&
            lrn_cam_key[first*DEM_KEY_BITS+:DEM_KEY_BITS] ==
            lrn_cam_key[second*DEM_KEY_BITS+:DEM_KEY_BITS]) begin
          cam_twice = 1'b1;
        end
      end
    end
  end

  assign entry_key = lrn_cam_key[lrn_ins_entry*DEM_KEY_BITS+:DEM_KEY_BITS];
  assign claimed = (EVT_LEVEL_BITS + 1)'(lrn_evt_level) + (EVT_LEVEL_BITS + 1)'(lrn_wait_done);
  assign held = (ORDER_LEVEL_BITS + 1)'(lrn_order_level) +
      (ORDER_LEVEL_BITS + 1)'(lrn_wait_release);

  // Default actions as software wrote them, and the keys of each profile
  // that are pending but not yet taken for an insert. shadow_words holds every
  // action word as last written, and shadow_action takes all of them at once
  // when the last word is written.
  assign wr_offset = {cmd_lrn_wr_word, 2'b00};
  assign wr_profile = wr_offset[4+:PROFILE_BITS];
  assign wr_word = int'(wr_offset[3:2]) - FIELD_ACTION;
  assign wr_action = cmd_lrn_wr_en && wr_offset[11:8] == PAGE_PROFILES && wr_word >= 0 &&
      wr_word < DEM_ACTION_WORDS;
  assign wr_commit = wr_action && wr_word == LAST_WORD;

  always_comb begin
    shadow_words_next = shadow_words;
    if (wr_action) begin
      for (int lane = 0; lane < STRB_BITS; lane++) begin
        if (cmd_lrn_wr_strb[lane]) begin
          shadow_words_next[int'(wr_profile)*ACTION_SPAN+wr_word*DATA_BITS+lane*8+:8] =
              cmd_lrn_wr_data[lane*8+:8];
        end
      end
    end
  end

  assign commit_action = shadow_words_next[int'(wr_profile)*ACTION_SPAN+:DEM_ACTION_BITS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_words  <= '0;
      shadow_action <= '0;
      for (int profile = 0; profile < DEM_PROFILES; profile++) begin
        queued[profile] <= '0;
      end
    end else begin
      shadow_words <= shadow_words_next;
      if (wr_commit) begin
        shadow_action[int'(wr_profile)*DEM_ACTION_BITS+:DEM_ACTION_BITS] <= commit_action;
      end
      for (int profile = 0; profile < DEM_PROFILES; profile++) begin
        queued[profile] <= queued[profile] +
            ORDER_LEVEL_BITS'(lrn_alloc_o && int'(lrn_alloc_profile) == profile) -
            ORDER_LEVEL_BITS'(lrn_load && int'(lrn_order_profile) == profile);
      end
    end
  end

  assign issue_action = shadow_action[int'(lrn_ins_profile)*DEM_ACTION_BITS+:DEM_ACTION_BITS];

  // A key is queued until the cycle it is taken, and an insert is in flight
  // from the cycle its action is read until its event is posted
  assign rewrite_queued = wr_commit && queued[wr_profile] != '0;
  assign rewrite_inflight = wr_commit && lrn_wait_done && lrn_ins_profile == wr_profile;
  assign commit_at_tap = wr_commit && lrn_tap_s && lrn_tap_profile == wr_profile;

  assign learning_busy = lrn_cam_valid != '0 && !lrn_evtq_empty && (lrn_ins_valid || lrn_wait_done);

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !lrn_ins_valid && lrn_cam_valid == '0);

  // Pending keys: each at most once, and every entry owned by the order queue
  // or by the insert in flight
  a_cam_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !cam_twice);

  a_cam_count :
  assert property (@(posedge clk) disable iff (!rst_n) (ORDER_LEVEL_BITS + 1)'($countones(
      lrn_cam_valid
  )) == held);

  a_order_head_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    !lrn_order_empty |-> lrn_cam_valid[lrn_order_entry]);

  // Allocation
  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    lrn_alloc_o |-> !lrn_cam_valid[lrn_cam_free_index]);

  a_alloc_new_key :
  assert property (@(posedge clk) disable iff (!rst_n) lrn_alloc_o |-> !key_o_pending);

  a_pending_not_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    lrn_tap_o && key_o_pending |-> !lrn_alloc_o && !lrn_drop_o);

  a_back_to_back_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    lrn_alloc_o && lrn_tap_s && top_key_s == lrn_key_o |=> !lrn_alloc_o && !lrn_drop_o);

  a_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) lrn_drop_o |-> lrn_cam_full);

  // Drop counters
  a_cam_drop_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    lrn_drop_o && !lrn_evt_full |=> lrn_cnt_cam_drop == $past(
      lrn_cnt_cam_drop
  ) + 32'd1 && $stable(
      lrn_cnt_evt_drop
  ));

  a_evt_drop_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    lrn_drop_o && lrn_evt_full |=> lrn_cnt_evt_drop == $past(
      lrn_cnt_evt_drop
  ) + 32'd1 && $stable(
      lrn_cnt_cam_drop
  ));

  a_counts_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !lrn_drop_o |=> $stable(
      lrn_cnt_cam_drop
  ) && $stable(
      lrn_cnt_evt_drop
  ));

  // Insert handshake: one at a time, with an event entry reserved
  a_ins_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    lrn_ins_valid && !upd_ins_ready |=> lrn_ins_valid && $stable(
      {lrn_ins_key, lrn_ins_action}
  ));

  a_ins_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    lrn_ins_valid |-> lrn_wait_done && lrn_wait_release);

  a_ins_key_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    lrn_ins_valid |-> lrn_cam_valid[lrn_ins_entry] && entry_key == lrn_ins_key);

  a_load_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    lrn_load |-> !lrn_wait_done && !lrn_wait_release && !lrn_ins_valid && !lrn_fetch);

  a_fetch_offers :
  assert property (@(posedge clk) disable iff (!rst_n) lrn_fetch |=> lrn_ins_valid);

  // Results of the insert in flight
  a_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_lrn_done |-> lrn_wait_done && !lrn_ins_valid && !lrn_fetch);

  a_release_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_lrn_release |-> lrn_wait_release && !lrn_ins_valid && !lrn_fetch);

  a_release_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_lrn_release |-> lrn_cam_valid[lrn_ins_entry]);

  a_release_frees :
  assert property (@(posedge clk) disable iff (!rst_n) upd_lrn_release |=> !lrn_cam_valid[$past(
      lrn_ins_entry
  )]);

  // Event queue: a reserved entry is always there for the result
  a_claim_bound :
  assert property (@(posedge clk) disable iff (!rst_n) claimed <= EVT_LIMIT);

  a_done_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_lrn_done |-> (EVT_LEVEL_BITS + 1)'(lrn_evt_level) < EVT_LIMIT);

  // Default actions: the committed value is the shadow's, and it changes
  // only in a commit cycle, with every word at once
  a_profile_action_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) lrn_profile_action == shadow_action);

  for (genvar profile = 0; profile < DEM_PROFILES; profile++) begin : g_profile
    a_action_commit_only :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(wr_commit && wr_profile == PROFILE_BITS'(profile)) |=> $stable(
        lrn_profile_action[profile*DEM_ACTION_BITS+:DEM_ACTION_BITS]
    ));

    a_action_commit_whole :
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_commit && wr_profile == PROFILE_BITS'(profile) |=>
        lrn_profile_action[profile*DEM_ACTION_BITS+:DEM_ACTION_BITS] == $past(
        commit_action
    ));
  end

  // Meeting: an event push and an EVT_POP in one cycle both take effect
  c_meet_evt_push_pop :
  cover property (@(posedge clk) disable iff (!rst_n) lrn_evtq_push && lrn_evtq_pop)
    meet_evt_push_pop_hits++;

  a_meet_evt_push_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    lrn_evtq_push && lrn_evtq_pop |=> lrn_evt_level == $past(
      lrn_evt_level
  ) && ($past(
      lrn_evt_level
  ) != EVT_LEVEL_BITS'(1) || lrn_evtq_head == $past(
      lrn_evtq_push_data
  )));

  // Meeting: a default action committed while a key of that profile is
  // pending. The insert takes the committed action of the cycle after its key
  // is taken, so a key still queued is learned with the new action and an
  // insert in flight keeps the old one.
  c_meet_profile_rewrite_queued :
  cover property (@(posedge clk) disable iff (!rst_n) rewrite_queued) begin
    meet_profile_rewrite_pending_hits++;
    meet_profile_rewrite_queued_hits++;
  end

  c_meet_profile_rewrite_inflight :
  cover property (@(posedge clk) disable iff (!rst_n) rewrite_inflight) begin
    meet_profile_rewrite_pending_hits++;
    meet_profile_rewrite_inflight_hits++;
  end

  a_meet_profile_issue_action :
  assert property (@(posedge clk) disable iff (!rst_n) lrn_fetch |=> lrn_ins_action == $past(
      issue_action
  ));

  a_meet_profile_inflight_kept :
  assert property (@(posedge clk) disable iff (!rst_n) lrn_wait_done && !lrn_fetch |=> $stable(
      lrn_ins_action
  ));

  // Meeting: a commit in the cycle a miss of that profile is at the select
  // stage. Its key is taken two cycles later at the earliest, so it gets the
  // new action through the checks above.
  c_meet_profile_commit_tap :
  cover property (@(posedge clk) disable iff (!rst_n) commit_at_tap)
    meet_profile_commit_tap_hits++;

  // Meeting: reset while keys are pending, events wait and an insert is in
  // flight. Sampled at the first edge of the reset, whose values are the
  // ones before it, so it runs without the disable.
  c_meet_reset_learning :
  cover property (@(posedge clk) !rst_n && $past(
      rst_n
  ) && $past(
      learning_busy
  ))
    meet_reset_learning_hits++;

  a_meet_reset_learning :
  assert property (@(posedge clk) !rst_n && $past(
      rst_n
  ) && $past(
      learning_busy
  ) |-> lrn_cam_valid == '0 && lrn_evtq_empty && lrn_evt_level == '0 && lrn_order_empty &&
      !lrn_ins_valid && !lrn_wait_done && !lrn_wait_release && !lrn_fetch);

`ifdef VERILATOR
  // In Verilator the action block of a cover property never runs, so there
  // the meeting counters are kept here from the same conditions.
  logic rst_n_before = 1'b0;
  logic learning_busy_before = 1'b0;

  always @(posedge clk) begin
    if (rst_n && lrn_evtq_push && lrn_evtq_pop) begin
      meet_evt_push_pop_hits++;
    end
    if (rst_n && rewrite_queued) begin
      meet_profile_rewrite_pending_hits++;
      meet_profile_rewrite_queued_hits++;
    end
    if (rst_n && rewrite_inflight) begin
      meet_profile_rewrite_pending_hits++;
      meet_profile_rewrite_inflight_hits++;
    end
    if (rst_n && commit_at_tap) begin
      meet_profile_commit_tap_hits++;
    end
    if (!rst_n && rst_n_before && learning_busy_before) begin
      meet_reset_learning_hits++;
    end
    rst_n_before <= rst_n;
    learning_busy_before <= learning_busy;
  end
`endif

  c_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) lrn_tap_o && lrn_bypass_o);

  c_cam_full :
  cover property (@(posedge clk) disable iff (!rst_n) lrn_cam_full);

  c_cam_drop :
  cover property (@(posedge clk) disable iff (!rst_n) lrn_drop_o && !lrn_evt_full);

  c_evt_drop :
  cover property (@(posedge clk) disable iff (!rst_n) lrn_drop_o && lrn_evt_full);

  c_release_first :
  cover property (@(posedge clk) disable iff (!rst_n) upd_lrn_release && lrn_wait_done);

  c_done_first :
  cover property (@(posedge clk) disable iff (!rst_n) upd_lrn_done && lrn_wait_release);

  c_miss_at_release :
  cover property (@(posedge clk) disable iff (!rst_n)
    upd_lrn_release && lrn_tap_s && top_key_s == entry_key);

endmodule

bind dem_lrn dem_lrn_sva u_lrn_sva (
    .clk(clk),
    .rst_n(rst_n),
    .lrn_tap_s(lrn_tap_s),
    .lrn_tap_profile(lrn_profile_s),
    .top_key_s(top_key_s),
    .lrn_tap_o(lrn_tap_o),
    .lrn_key_o(lrn_key_o),
    .lrn_bypass_o(lrn_bypass_o),
    .lrn_alloc_o(lrn_alloc_o),
    .lrn_drop_o(lrn_drop_o),
    .lrn_cam_full(lrn_cam_full),
    .lrn_cam_free_index(lrn_cam_free_index),
    .lrn_cam_valid(u_cam.lrn_cam_valid),
    .lrn_cam_key(u_cam.lrn_cam_key),
    .lrn_order_empty(lrn_order_empty),
    .lrn_order_entry(lrn_order_head[ORDER_INDEX_LSB+:INDEX_BITS]),
    .lrn_order_level(lrn_order_level),
    .lrn_load(lrn_load),
    .lrn_fetch(lrn_fetch),
    .lrn_ins_valid(lrn_ins_valid),
    .upd_ins_ready(upd_ins_ready),
    .lrn_ins_key(lrn_ins_key),
    .lrn_ins_action(lrn_ins_action),
    .lrn_ins_entry(lrn_ins_entry),
    .lrn_wait_done(lrn_wait_done),
    .lrn_wait_release(lrn_wait_release),
    .upd_lrn_done(upd_lrn_done),
    .upd_lrn_release(upd_lrn_release),
    .lrn_evt_level(lrn_evt_level),
    .lrn_evt_full(lrn_evt_full),
    .lrn_cnt_cam_drop(lrn_cnt_cam_drop),
    .lrn_cnt_evt_drop(lrn_cnt_evt_drop),
    .lrn_alloc_profile(lrn_profile_o),
    .lrn_order_profile(lrn_order_head[ORDER_PROFILE_LSB+:PROFILE_BITS]),
    .lrn_ins_profile(lrn_ins_profile),
    .lrn_profile_action(lrn_profile_action),
    .cmd_lrn_wr_en(cmd_lrn_wr_en),
    .cmd_lrn_wr_word(cmd_lrn_wr_word),
    .cmd_lrn_wr_data(cmd_lrn_wr_data),
    .cmd_lrn_wr_strb(cmd_lrn_wr_strb),
    .lrn_evtq_push(upd_lrn_done),
    .lrn_evtq_push_data(lrn_evtq_push_data),
    .lrn_evtq_pop(lrn_evt_pop),
    .lrn_evtq_head(lrn_evtq_head),
    .lrn_evtq_empty(lrn_evtq_empty)
);
