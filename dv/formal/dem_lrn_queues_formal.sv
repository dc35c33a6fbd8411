// Formal harness of the learn unit's queues against a free update engine
module dem_lrn_queues_formal (
    input logic clk,
    input logic rst_n,
    input logic [2:0] top_kind_s,
    input logic [7:0] top_key_s,
    input logic [15:0] top_tag_s,
    input logic key_hit_s,
    input logic upd_ins_ready,
    input logic upd_lrn_done,
    input logic upd_lrn_release,
    input logic [3:0] upd_cpl_status,
    input logic [15:0] upd_cpl_seq,
    input logic [2:0] upd_cpl_way,
    input logic [1:0] upd_cpl_bucket,
    input logic [1:0] upd_cpl_slot,
    input logic upd_cpl_stash,
    input logic [1:0] upd_cpl_stash_index,
    input logic cmd_lrn_wr_en,
    input logic [9:0] cmd_lrn_wr_word,
    input logic [31:0] cmd_lrn_wr_data,
    input logic [3:0] cmd_lrn_wr_strb,
    input logic cmd_lrn_ar_take,
    input logic [9:0] cmd_lrn_ar_word
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  localparam integer EVT_LEVEL_BITS = $clog2(DEM_EVTQ_DEPTH + 1);
  localparam integer CAM_COUNT_BITS = $clog2(DEM_LEARN_CAM_ENTRIES + 1);

  logic lrn_ins_valid;
  logic [DEM_KEY_BITS-1:0] lrn_ins_key;
  logic [DEM_ACTION_BITS-1:0] lrn_ins_action;
  logic lrn_wr_error;
  logic [31:0] lrn_rd_data;
  logic lrn_rd_error;
  logic [EVT_LEVEL_BITS-1:0] lrn_evt_level;

  dem_lrn u_lrn (
      .clk(clk),
      .rst_n(rst_n),
      .top_kind_s(top_kind_s),
      .top_key_s(top_key_s),
      .top_tag_s(top_tag_s),
      .key_hit_s(key_hit_s),
      .lrn_ins_valid(lrn_ins_valid),
      .upd_ins_ready(upd_ins_ready),
      .lrn_ins_key(lrn_ins_key),
      .lrn_ins_action(lrn_ins_action),
      .upd_lrn_done(upd_lrn_done),
      .upd_lrn_release(upd_lrn_release),
      .upd_cpl_status(upd_cpl_status),
      .upd_cpl_seq(upd_cpl_seq),
      .upd_cpl_way(upd_cpl_way),
      .upd_cpl_bucket(upd_cpl_bucket),
      .upd_cpl_slot(upd_cpl_slot),
      .upd_cpl_stash(upd_cpl_stash),
      .upd_cpl_stash_index(upd_cpl_stash_index),
      .cmd_lrn_wr_en(cmd_lrn_wr_en),
      .cmd_lrn_wr_word(cmd_lrn_wr_word),
      .cmd_lrn_wr_data(cmd_lrn_wr_data),
      .cmd_lrn_wr_strb(cmd_lrn_wr_strb),
      .lrn_wr_error(lrn_wr_error),
      .cmd_lrn_ar_take(cmd_lrn_ar_take),
      .cmd_lrn_ar_word(cmd_lrn_ar_word),
      .lrn_rd_data(lrn_rd_data),
      .lrn_rd_error(lrn_rd_error),
      .lrn_evt_level(lrn_evt_level)
  );

  logic started = 1'b0;
  logic owed_done;
  logic owed_release;
  logic ins_accept;
  logic [CAM_COUNT_BITS-1:0] cam_count;

  // The proof starts in reset
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // Update engine model: an insert it has taken is answered once with its
  // outcome (done) and once when its last slot passes select (release), in
  // either order and at any later time, as the engine's own checker holds it.
  assign ins_accept = lrn_ins_valid && upd_ins_ready;

  always_comb begin
    if (rst_n) begin
      assume (!upd_lrn_done || owed_done);
      assume (!upd_lrn_release || owed_release);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_done <= 1'b0;
      owed_release <= 1'b0;
    end else begin
      if (ins_accept) begin
        owed_done <= 1'b1;
      end else if (upd_lrn_done) begin
        owed_done <= 1'b0;
      end
      if (ins_accept) begin
        owed_release <= 1'b1;
      end else if (upd_lrn_release) begin
        owed_release <= 1'b0;
      end
    end
  end

  always_comb begin
    cam_count = '0;
    for (int entry = 0; entry < DEM_LEARN_CAM_ENTRIES; entry++) begin
      cam_count = cam_count + CAM_COUNT_BITS'(u_lrn.u_cam.lrn_cam_valid[entry]);
    end
  end

  always_comb begin
    if (rst_n && started) begin
      // Every outcome finds its reserved event entry
      assert (!(upd_lrn_done && u_lrn.u_evtq.fifo_full && !u_lrn.lrn_evt_pop));

      // The allocation order never overflows
      assert (!(u_lrn.lrn_alloc_o && u_lrn.lrn_order_full && !u_lrn.lrn_load));

      // One insert at a time
      assert (!(lrn_ins_valid && (owed_done || owed_release)));

      // Every pending key is either waiting in the allocation order or is
      // the one insert in flight, so none is lost or issued twice
      assert (cam_count == u_lrn.lrn_order_level + u_lrn.lrn_wait_release);
    end
  end

  // Induction lemmas. The issue pipeline and the model's owed answers
  // agree, the event queue's level and reservation stay within its depth,
  // and the allocation order holds distinct valid CAM entries, none of them
  // the insert in flight, which itself is valid.
  localparam integer INDEX_BITS = $clog2(DEM_LEARN_CAM_ENTRIES);
  localparam integer ORDER_BITS = INDEX_BITS + 4;
  localparam integer ORDER_LEVEL_BITS = $clog2(DEM_LEARN_CAM_ENTRIES + 1);

  logic [INDEX_BITS-1:0] order_offset[DEM_LEARN_CAM_ENTRIES];
  logic order_held[DEM_LEARN_CAM_ENTRIES];
  logic [INDEX_BITS-1:0] order_index[DEM_LEARN_CAM_ENTRIES];

  always_comb begin
    for (int entry = 0; entry < DEM_LEARN_CAM_ENTRIES; entry++) begin
      order_offset[entry] = INDEX_BITS'(entry) - u_lrn.u_order.fifo_read_ptr;
      order_held[entry] = ORDER_LEVEL_BITS'(order_offset[entry]) < u_lrn.lrn_order_level;
      order_index[entry] = u_lrn.u_order.fifo_store[entry*ORDER_BITS+:INDEX_BITS];
    end
  end

  always_comb begin
    if (rst_n && started) begin
      if (u_lrn.lrn_fetch) begin
        assert (u_lrn.lrn_wait_done && u_lrn.lrn_wait_release && !lrn_ins_valid);
      end
      if (lrn_ins_valid || u_lrn.lrn_fetch) begin
        assert (u_lrn.lrn_wait_done && u_lrn.lrn_wait_release);
      end
      if (owed_done) begin
        assert (u_lrn.lrn_wait_done && !u_lrn.lrn_fetch);
      end
      if (owed_release) begin
        assert (u_lrn.lrn_wait_release && !u_lrn.lrn_fetch);
      end
      if (u_lrn.lrn_wait_done && !owed_done) begin
        assert (u_lrn.lrn_fetch || lrn_ins_valid);
      end
      if (u_lrn.lrn_wait_release && !owed_release) begin
        assert (u_lrn.lrn_fetch || lrn_ins_valid);
      end
      assert ({1'b0, lrn_evt_level} + u_lrn.lrn_wait_done <= DEM_EVTQ_DEPTH);
      assert (u_lrn.u_order.fifo_write_ptr ==
              u_lrn.u_order.fifo_read_ptr + INDEX_BITS'(u_lrn.lrn_order_level));
      assert (u_lrn.lrn_order_level <= DEM_LEARN_CAM_ENTRIES);
      if (u_lrn.lrn_wait_release) begin
        assert (u_lrn.u_cam.lrn_cam_valid[u_lrn.lrn_ins_entry]);
      end
      for (int entry = 0; entry < DEM_LEARN_CAM_ENTRIES; entry++) begin
        if (order_held[entry]) begin
          assert (u_lrn.u_cam.lrn_cam_valid[order_index[entry]]);
          assert (!(u_lrn.lrn_wait_release && (order_index[entry] == u_lrn.lrn_ins_entry)));
          for (int other = entry + 1; other < DEM_LEARN_CAM_ENTRIES; other++) begin
            if (order_held[other]) begin
              assert (order_index[entry] != order_index[other]);
            end
          end
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_n && started) begin
      cover (upd_lrn_done && u_lrn.lrn_evt_pop);
      cover (upd_lrn_release && !owed_done);
    end
  end

endmodule
