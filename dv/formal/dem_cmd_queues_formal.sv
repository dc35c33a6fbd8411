// Formal harness of the command unit's queues against a free update engine
module dem_cmd_queues_formal (
    input logic clk,
    input logic rst_n,
    input logic [11:0] s_axil_awaddr,
    input logic s_axil_awvalid,
    input logic [31:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    input logic s_axil_bready,
    input logic [11:0] s_axil_araddr,
    input logic s_axil_arvalid,
    input logic s_axil_rready,
    input logic engine_take,
    input logic [1:0] engine_answer,
    input logic [3:0] upd_cpl_status,
    input logic [15:0] upd_cpl_seq,
    input logic [2:0] upd_cpl_way,
    input logic [1:0] upd_cpl_bucket,
    input logic [1:0] upd_cpl_slot,
    input logic upd_cpl_stash,
    input logic [1:0] upd_cpl_stash_index,
    input logic [3:0] upd_cpl_action,
    input logic [31:0] upd_cpl_moves,
    input logic [15:0] upd_cpl_walk_seq,
    input logic bkt_init_done,
    input logic hash_ready,
    input logic [2:0] upd_spare,
    input logic [1:0] upd_mig_state,
    input logic [2:0] upd_mig_from,
    input logic upd_busy,
    input logic [15:0] upd_seq,
    input logic [2:0] key_stash_count,
    input logic top_res_valid_o,
    input logic top_res_hit_o,
    input logic [31:0] lrn_rd_data
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  localparam logic [1:0] ANSWER_NONE = 2'd0;
  localparam logic [1:0] ANSWER_PLAIN = 2'd1;
  localparam logic [1:0] ANSWER_WALK_END = 2'd2;

  logic s_axil_awready;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic cmd_irq;
  logic cmd_op_valid;
  logic upd_op_ready;
  logic [DEM_OPCODE_BITS-1:0] cmd_op_opcode;
  logic [DEM_KEY_BITS-1:0] cmd_op_key;
  logic [DEM_ACTION_BITS-1:0] cmd_op_action;
  logic [DEM_WAY_BITS-1:0] cmd_op_way;
  logic [DEM_WAY_BITS-1:0] cmd_op_to;
  logic [DEM_DEGREE_BITS-1:0] cmd_op_degree;
  logic cmd_op_reflect;
  logic [DEM_CRC_BITS-1:0] cmd_op_poly;
  logic [DEM_CRC_BITS-1:0] cmd_op_init;
  logic [DEM_CRC_BITS-1:0] cmd_op_xorout;
  logic upd_cpl_valid;
  logic upd_cpl_rehash;
  logic cmd_lrn_wr_en;
  logic [9:0] cmd_lrn_wr_word;
  logic [31:0] cmd_lrn_wr_data;
  logic [3:0] cmd_lrn_wr_strb;
  logic cmd_lrn_ar_take;
  logic [9:0] cmd_lrn_ar_word;

  dem_cmd u_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(3'd0),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(3'd0),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .cmd_irq(cmd_irq),
      .cmd_op_valid(cmd_op_valid),
      .upd_op_ready(upd_op_ready),
      .cmd_op_opcode(cmd_op_opcode),
      .cmd_op_key(cmd_op_key),
      .cmd_op_action(cmd_op_action),
      .cmd_op_way(cmd_op_way),
      .cmd_op_to(cmd_op_to),
      .cmd_op_degree(cmd_op_degree),
      .cmd_op_reflect(cmd_op_reflect),
      .cmd_op_poly(cmd_op_poly),
      .cmd_op_init(cmd_op_init),
      .cmd_op_xorout(cmd_op_xorout),
      .upd_cpl_valid(upd_cpl_valid),
      .upd_cpl_rehash(upd_cpl_rehash),
      .upd_cpl_status(upd_cpl_status),
      .upd_cpl_seq(upd_cpl_seq),
      .upd_cpl_way(upd_cpl_way),
      .upd_cpl_bucket(upd_cpl_bucket),
      .upd_cpl_slot(upd_cpl_slot),
      .upd_cpl_stash(upd_cpl_stash),
      .upd_cpl_stash_index(upd_cpl_stash_index),
      .upd_cpl_action(upd_cpl_action),
      .upd_cpl_moves(upd_cpl_moves),
      .upd_cpl_walk_seq(upd_cpl_walk_seq),
      .bkt_init_done(bkt_init_done),
      .hash_ready(hash_ready),
      .upd_spare(upd_spare),
      .upd_mig_state(upd_mig_state),
      .upd_mig_from(upd_mig_from),
      .upd_busy(upd_busy),
      .upd_seq(upd_seq),
      .key_stash_count(key_stash_count),
      .top_res_valid_o(top_res_valid_o),
      .top_res_hit_o(top_res_hit_o),
      .cmd_lrn_wr_en(cmd_lrn_wr_en),
      .cmd_lrn_wr_word(cmd_lrn_wr_word),
      .cmd_lrn_wr_data(cmd_lrn_wr_data),
      .cmd_lrn_wr_strb(cmd_lrn_wr_strb),
      .lrn_wr_error(1'b0),
      .cmd_lrn_ar_take(cmd_lrn_ar_take),
      .cmd_lrn_ar_word(cmd_lrn_ar_word),
      .lrn_rd_data(lrn_rd_data),
      .lrn_rd_error(1'b0),
      .lrn_evt_level(5'd0)
  );

  logic started = 1'b0;

  // The proof starts in reset
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Update engine model. It holds one command at a time and answers each
  // command once, at the earliest in the cycle it takes the next one. A
  // REHASH is answered at once (BUSY or BADARG) or starts a walk, silently,
  // no later than the engine takes the next command, and the walk answers
  // when it ends or pauses. Only one walk runs, so a REHASH taken while one
  // runs is answered at once. When and how each answer comes is left free.
  logic engine_plain;
  logic engine_open;
  logic engine_walk;
  logic [DEM_TAG_BITS-1:0] plain_tag;
  logic [DEM_TAG_BITS-1:0] open_tag;
  logic [DEM_TAG_BITS-1:0] walk_tag;
  logic answer_plain;
  logic answer_walk_end;
  logic transfer;
  logic transfer_rehash;
  logic open_resolved;
  logic [DEM_TAG_BITS-1:0] expected_tag;
  logic [DEM_TAG_BITS-1:0] pushed_tag;
  logic [DEM_OPCODE_BITS-1:0] pushed_opcode;

  assign answer_plain = (engine_answer == ANSWER_PLAIN) && (engine_plain || engine_open);
  assign answer_walk_end = (engine_answer == ANSWER_WALK_END) && (engine_walk || engine_open);
  assign upd_cpl_valid = answer_plain || answer_walk_end;
  assign upd_cpl_rehash = answer_walk_end;
  assign upd_op_ready = engine_take && (!engine_plain || answer_plain) &&
      (!(engine_open && engine_walk) || (answer_plain && !engine_plain));
  assign transfer = cmd_op_valid && upd_op_ready;
  assign transfer_rehash = transfer && (cmd_op_opcode == DEM_OP_REHASH);
  assign open_resolved = engine_open &&
      ((answer_plain && !engine_plain) || (answer_walk_end && !engine_walk));

  always_comb begin
    if (answer_walk_end) begin
      expected_tag = engine_walk ? walk_tag : open_tag;
    end else if (engine_plain) begin
      expected_tag = plain_tag;
    end else begin
      expected_tag = open_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_plain <= 1'b0;
      engine_open <= 1'b0;
      engine_walk <= 1'b0;
      plain_tag <= '0;
      open_tag <= '0;
      walk_tag <= '0;
    end else begin
      if (answer_plain && engine_plain) begin
        engine_plain <= 1'b0;
      end
      if (answer_walk_end && engine_walk) begin
        engine_walk <= 1'b0;
      end
      if (open_resolved) begin
        engine_open <= 1'b0;
      end
      // The open REHASH started its walk before the next command was taken
      if (transfer && engine_open && !open_resolved) begin
        engine_open <= 1'b0;
        engine_walk <= 1'b1;
        walk_tag <= open_tag;
      end
      if (transfer && !transfer_rehash) begin
        engine_plain <= 1'b1;
        plain_tag <= u_cmd.cmd_next_tag;
      end
      if (transfer_rehash) begin
        engine_open <= 1'b1;
        open_tag <= u_cmd.cmd_next_tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign pushed_tag = u_cmd.cmd_cplq_push_data[0+:DEM_TAG_BITS];
  assign pushed_opcode = u_cmd.cmd_cplq_push_data[DEM_TAG_BITS+:DEM_OPCODE_BITS];

  always_comb begin
    if (rst_n && started) begin
      // No doorbell is queued into a full command queue, and no command is
      // offered from an empty one
      assert (!(u_cmd.cmd_doorbell && u_cmd.cmd_cmdq_full));
      assert (!(cmd_op_valid && !u_cmd.cmd_slice_valid));

      // The completion queue always has room for the answer
      assert (!(u_cmd.cmd_cplq_push && u_cmd.cmd_cplq_full && !u_cmd.cmd_cpl_pop));

      // Every answer of the engine is queued once, for the command it
      // answers, and the unit's own answers never meet one
      assert (u_cmd.cmd_upd_push == upd_cpl_valid);
      assert (!(u_cmd.cmd_local_done && upd_cpl_valid));
      if (upd_cpl_valid) begin
        assert (pushed_tag == expected_tag);
      end
      if (answer_walk_end) begin
        assert (pushed_opcode == DEM_OP_REHASH);
      end

      // The unit's record of owed answers matches the model
      assert (u_cmd.cmd_wait_op == engine_plain);
      if (engine_plain) begin
        assert (u_cmd.cmd_wait_tag == plain_tag);
      end
      if (u_cmd.cmd_rehash_walk) begin
        assert (engine_walk && (u_cmd.cmd_rehash_walk_tag == walk_tag));
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_n && started) begin
      cover (answer_walk_end && engine_plain);
      cover (answer_plain && engine_open && transfer);
      cover (u_cmd.cmd_local_done);
    end
  end

endmodule
