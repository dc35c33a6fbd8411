// Formal harness of the stateful stage's command unit
module dem_sfu_cmd_unit_formal (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_rready,
    in_valid,
    init_rise,
    track_pick,
    cpl_packets,
    cpl_bytes,
    cpl_cfg,
    cpl_tc,
    cpl_tp,
    out_valid,
    out_color,
    out_metered,
    out_init
);
  `include "dem_axil.vh"
  `include "dem_sfu_defs.vh"

  localparam integer WORD_BITS = DEM_AXI_WORD_BITS;
  localparam integer CMDQ_LEVEL_BITS = $clog2(SFU_CMDQ_DEPTH + 1);
  localparam integer CPLQ_LEVEL_BITS = $clog2(SFU_CPLQ_DEPTH + 1);
  localparam integer PTR_BITS = $clog2(SFU_CMDQ_DEPTH);
  localparam integer INDEX_BITS =
      (SFU_CTR_INDEX_BITS > SFU_MTR_INDEX_BITS) ? SFU_CTR_INDEX_BITS : SFU_MTR_INDEX_BITS;
  localparam integer OP_DATA_BITS =
      (SFU_CTR_WORD_BITS > SFU_CFG_BITS) ? SFU_CTR_WORD_BITS : SFU_CFG_BITS;
  localparam integer CPL_METER_BITS = SFU_CFG_BITS + 2 * SFU_TOKEN_BITS;
  localparam integer CPL_DATA_BITS =
      (SFU_CTR_WORD_BITS > CPL_METER_BITS) ? SFU_CTR_WORD_BITS : CPL_METER_BITS;

  // Entry layouts of the three queues, as the command unit packs them
  localparam integer CQ_OPCODE_LSB = 0;
  localparam integer CQ_TAG_LSB = CQ_OPCODE_LSB + SFU_OPCODE_BITS;
  localparam integer CQ_BAD_BIT = CQ_TAG_LSB + SFU_TAG_BITS + INDEX_BITS + 2 + OP_DATA_BITS;
  localparam integer CQ_BADARG_BIT = CQ_BAD_BIT + 1;
  localparam integer CQ_BITS = CQ_BADARG_BIT + 1;
  localparam integer AQ_TAG_LSB = 0;
  localparam integer AQ_OPCODE_LSB = AQ_TAG_LSB + SFU_TAG_BITS;
  localparam integer AQ_STATUS_LSB = AQ_OPCODE_LSB + SFU_OPCODE_BITS;
  localparam integer AQ_BITS = AQ_STATUS_LSB + SFU_STATUS_BITS;
  localparam integer CP_TAG_LSB = 0;
  localparam integer CP_OPCODE_LSB = CP_TAG_LSB + SFU_TAG_BITS;
  localparam integer CP_STATUS_LSB = CP_OPCODE_LSB + SFU_OPCODE_BITS;
  localparam integer CP_STAMP_LSB = CP_STATUS_LSB + SFU_STATUS_BITS;
  localparam integer CP_BITS = CP_STAMP_LSB + SFU_STAMP_BITS + CPL_DATA_BITS;

  // From the cycle an operation is taken to its write cycle
  localparam integer CPL_CYCLES = SFU_STAGE_W + 1;
  localparam integer QUIET_CYCLES = SFU_SLOT_GAP - 1;
  localparam integer AGE_BITS = 7;
  // Longest gap between two REFRESHes of one meter with an idle input cycle
  // in every P cycles
  localparam integer VISIT_MAX = (SFU_MTR_ENTRIES + 1) * SFU_REFRESH_PERIOD - 1;

  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_DOORBELL = 12'h180;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_CPL_POP = 12'h23C;
  localparam logic [WORD_BITS-1:0] WORD_DOORBELL =
      OFS_DOORBELL[DEM_AXI_ADDR_BITS-1:DEM_AXI_OFFSET_BITS];
  localparam logic [WORD_BITS-1:0] WORD_CPL_POP = OFS_CPL_POP[DEM_AXI_ADDR_BITS-1:DEM_AXI_OFFSET_BITS];
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Where the tracked operation is
  localparam logic [2:0] AT_NONE = 3'd0;
  localparam logic [2:0] AT_CMDQ = 3'd1;
  localparam logic [2:0] AT_ISSUE = 3'd2;
  localparam logic [2:0] AT_FLIGHT = 3'd3;
  localparam logic [2:0] AT_ANSQ = 3'd4;
  localparam logic [2:0] AT_CPLQ = 3'd5;

  input logic clk;
  input logic rst_n;
  input logic [DEM_AXI_ADDR_BITS-1:0] s_axil_awaddr;
  input logic s_axil_awvalid;
  input logic [DEM_AXI_DATA_BITS-1:0] s_axil_wdata;
  input logic [DEM_AXI_STRB_BITS-1:0] s_axil_wstrb;
  input logic s_axil_wvalid;
  input logic s_axil_bready;
  input logic [DEM_AXI_ADDR_BITS-1:0] s_axil_araddr;
  input logic s_axil_arvalid;
  input logic s_axil_rready;
  input logic in_valid;
  input logic init_rise;
  input logic track_pick;
  input logic [SFU_PKT_BITS-1:0] cpl_packets;
  input logic [SFU_BYTE_BITS-1:0] cpl_bytes;
  input logic [SFU_CFG_BITS-1:0] cpl_cfg;
  input logic [SFU_TOKEN_BITS-1:0] cpl_tc;
  input logic [SFU_TOKEN_BITS-1:0] cpl_tp;
  input logic out_valid;
  input logic [SFU_COLOR_BITS-1:0] out_color;
  input logic out_metered;
  input logic out_init;

  logic s_axil_awready;
  logic s_axil_wready;
  logic [DEM_AXI_RESP_BITS-1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic [DEM_AXI_DATA_BITS-1:0] s_axil_rdata;
  logic [DEM_AXI_RESP_BITS-1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic cmd_irq;
  logic cmd_slot_req;
  logic cmd_op_valid;
  logic [SFU_KIND_BITS-1:0] cmd_op_kind;
  logic [SFU_TAG_BITS-1:0] cmd_op_tag;
  logic [SFU_DESC_INDEX_BITS-1:0] cmd_op_index;
  logic cmd_op_clear;
  logic cmd_op_fill;
  logic [SFU_PKT_BITS-1:0] cmd_op_packets;
  logic [SFU_BYTE_BITS-1:0] cmd_op_bytes;
  logic [SFU_CFG_BITS-1:0] cmd_op_cfg;
  logic cmd_op_take;
  logic cmd_in_idle;
  logic [SFU_STAMP_BITS-1:0] stamp;
  logic init_done;

  // Spine stand-in: one entry per edge from the take to the write cycle
  logic [CPL_CYCLES-1:0] spine_valid;
  logic [CPL_CYCLES-1:0] spine_tracked;
  logic [SFU_KIND_BITS-1:0] spine_kind[CPL_CYCLES];
  logic [SFU_TAG_BITS-1:0] spine_tag[CPL_CYCLES];
  logic [SFU_STAMP_BITS-1:0] spine_stamp[CPL_CYCLES];

  // Tracked operation. One doorbell, chosen freely, is followed through the
  // queues. Nothing looks at the operation's data on the way, so it stands
  // for every one.
  logic [2:0] track_at;
  logic [CMDQ_LEVEL_BITS-1:0] track_pos;
  logic [SFU_TAG_BITS-1:0] track_tag;
  logic [SFU_OPCODE_BITS-1:0] track_opcode;
  logic [SFU_STATUS_BITS-1:0] track_status;
  logic [SFU_STAMP_BITS-1:0] track_stamp;
  logic track_new;
  logic track_take;
  logic track_cpl;
  logic track_popped;

  dem_sfu_cmd u_cmd (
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
      .cmd_init_done(init_done),
      .cmd_stamp(stamp),
      .cmd_in_idle(cmd_in_idle),
      .cmd_slot_req(cmd_slot_req),
      .cmd_op_valid(cmd_op_valid),
      .cmd_op_kind(cmd_op_kind),
      .cmd_op_tag(cmd_op_tag),
      .cmd_op_index(cmd_op_index),
      .cmd_op_clear(cmd_op_clear),
      .cmd_op_fill(cmd_op_fill),
      .cmd_op_packets(cmd_op_packets),
      .cmd_op_bytes(cmd_op_bytes),
      .cmd_op_cfg(cmd_op_cfg),
      .cmd_op_take(cmd_op_take),
      .cmd_cpl_valid(spine_valid[CPL_CYCLES-1]),
      .cmd_cpl_kind(spine_kind[CPL_CYCLES-1]),
      .cmd_cpl_tag(spine_tag[CPL_CYCLES-1]),
      .cmd_cpl_stamp(spine_stamp[CPL_CYCLES-1]),
      .cmd_cpl_packets(cpl_packets),
      .cmd_cpl_bytes(cpl_bytes),
      .cmd_cpl_cfg(cpl_cfg),
      .cmd_cpl_tc(cpl_tc),
      .cmd_cpl_tp(cpl_tp),
      .cmd_out_valid(out_valid),
      .cmd_out_color(out_color),
      .cmd_out_metered(out_metered),
      .cmd_out_init(out_init)
  );

  logic started = 1'b0;
  logic in_reset_past;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    in_reset_past <= !rst_n;
  end

  // The proof starts in reset, and reset may come again in any cycle
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Top level stand-in
  // The stamp counts accept edges from the reset, as in the top. Init may
  // end at any edge and stays done until reset, which covers the sweep of
  // every size. An idle input cycle takes the offered operation, and a
  // software operation reaches its write cycle CPL_CYCLES edges later, as
  // sfu_slot_top proves of the top.
  assign cmd_in_idle = rst_n && !in_valid;
  assign cmd_op_take = cmd_in_idle && cmd_op_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp <= '0;
      init_done <= 1'b0;
    end else begin
      stamp <= stamp + 1'b1;
      if (init_rise) begin
        init_done <= 1'b1;
      end
    end
  end

  // AXI4-Lite master
  // The master keeps each valid, with its address or data, until it is
  // taken, as AXI requires of every master. A reset may drop it.
  logic aw_wait;
  logic w_wait;
  logic ar_wait;
  logic [DEM_AXI_ADDR_BITS-1:0] awaddr_past;
  logic [DEM_AXI_DATA_BITS-1:0] wdata_past;
  logic [DEM_AXI_STRB_BITS-1:0] wstrb_past;
  logic [DEM_AXI_ADDR_BITS-1:0] araddr_past;

  always_ff @(posedge clk) begin
    aw_wait <= s_axil_awvalid && !s_axil_awready;
    w_wait <= s_axil_wvalid && !s_axil_wready;
    ar_wait <= s_axil_arvalid && !s_axil_arready;
    awaddr_past <= s_axil_awaddr;
    wdata_past <= s_axil_wdata;
    wstrb_past <= s_axil_wstrb;
    araddr_past <= s_axil_araddr;
  end

  always_comb begin
    if (rst_n && !in_reset_past) begin
      if (aw_wait) begin
        assume (s_axil_awvalid && (s_axil_awaddr == awaddr_past));
      end
      if (w_wait) begin
        assume (s_axil_wvalid && (s_axil_wdata == wdata_past) && (s_axil_wstrb == wstrb_past));
      end
      if (ar_wait) begin
        assume (s_axil_arvalid && (s_axil_araddr == araddr_past));
      end
    end
  end

`ifdef SFU_FORMAL_SUPPLY
  // Idle-cycle supply: no run of P packets, as the refresh bound requires
  logic [AGE_BITS-1:0] packet_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_run <= '0;
    end else if (in_valid) begin
      packet_run <= packet_run + 1'b1;
    end else begin
      packet_run <= '0;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!(in_valid && (int'(packet_run) >= SFU_REFRESH_PERIOD - 1)));
    end
  end
`endif

  // Spine stand-in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spine_valid   <= '0;
      spine_tracked <= '0;
    end else begin
      spine_valid <= {
        spine_valid[CPL_CYCLES-2:0], cmd_op_take && (cmd_op_kind != SFU_KIND_REFRESH)
      };
      spine_tracked <= {spine_tracked[CPL_CYCLES-2:0], track_take};
    end
  end

  always_ff @(posedge clk) begin
    spine_kind[0]  <= cmd_op_kind;
    spine_tag[0]   <= cmd_op_tag;
    spine_stamp[0] <= stamp;
    for (int stage = 1; stage < CPL_CYCLES; stage++) begin
      spine_kind[stage]  <= spine_kind[stage-1];
      spine_tag[stage]   <= spine_tag[stage-1];
      spine_stamp[stage] <= spine_stamp[stage-1];
    end
  end

  // Reference model
  // It follows the specification's placement rules with counts only, plus
  // the checks' verdict for every queued operation.
  logic [CMDQ_LEVEL_BITS-1:0] cmdq_count;
  logic [SFU_CMDQ_DEPTH-1:0] cmdq_bad;
  logic issue_valid;
  logic [CPLQ_LEVEL_BITS-1:0] ansq_count;
  logic [CPLQ_LEVEL_BITS-1:0] cplq_count;
  logic refresh_wait;
  logic [SFU_MTR_INDEX_BITS-1:0] refresh_meter;

  logic doorbell_write;
  logic pop_write;
  logic doorbell_accept;
  logic pop_done;
  logic refresh_tick;
  logic refresh_due;
  logic refresh_drop;
  logic refresh_run;
  logic issue_take;
  logic [CPLQ_LEVEL_BITS:0] in_flight;
  logic [CPLQ_LEVEL_BITS+1:0] owed;
  logic room;
  logic move;
  logic answer;
  logic slot_done;
  logic answer_waits;
  logic push;
  logic ansq_pop;
  logic injectable;
  logic [CMDQ_LEVEL_BITS-1:0] cmdq_after_move;
  logic [CPLQ_LEVEL_BITS-1:0] ansq_after_pop;
  logic [CPLQ_LEVEL_BITS-1:0] cplq_after_pop;

  // Descriptor checks on the staged registers
  logic desc_counter;
  logic desc_meter;
  logic desc_badarg;
  logic desc_bad;
  logic [SFU_STATUS_BITS-1:0] desc_status;

  always_comb begin
    desc_counter = (u_cmd.cmd_desc_opcode == SFU_OP_CTR_READ) ||
        (u_cmd.cmd_desc_opcode == SFU_OP_CTR_WRITE);
    desc_meter = (u_cmd.cmd_desc_opcode == SFU_OP_MTR_SET) ||
        (u_cmd.cmd_desc_opcode == SFU_OP_MTR_READ);
    desc_badarg = (desc_counter && (int'(u_cmd.cmd_desc_index) >= SFU_CTR_ENTRIES)) ||
        (desc_meter && (int'(u_cmd.cmd_desc_index) >= SFU_MTR_ENTRIES));
    if (u_cmd.cmd_desc_opcode == SFU_OP_MTR_SET) begin
      if ((longint'(u_cmd.cmd_desc_cir) >= (64'd1 << SFU_RATE_BITS)) ||
          (longint'(u_cmd.cmd_desc_pir) >= (64'd1 << SFU_RATE_BITS)) ||
          (longint'(u_cmd.cmd_desc_cbs) > longint'(SFU_BURST_MAX)) ||
          (longint'(u_cmd.cmd_desc_pbs) > longint'(SFU_BURST_MAX)) ||
          (u_cmd.cmd_desc_pir < u_cmd.cmd_desc_cir)) begin
        desc_badarg = 1'b1;
      end
    end
    desc_status = !(desc_counter || desc_meter) ? SFU_ST_BADCMD :
        desc_badarg ? SFU_ST_BADARG : SFU_ST_OK;
    desc_bad = desc_status != SFU_ST_OK;
  end

  // Model events of this cycle
  always_comb begin
    doorbell_write = u_cmd.cmd_wr_en && (u_cmd.cmd_wr_word == WORD_DOORBELL);
    pop_write = u_cmd.cmd_wr_en && (u_cmd.cmd_wr_word == WORD_CPL_POP);
    doorbell_accept = doorbell_write && (int'(cmdq_count) < SFU_CMDQ_DEPTH);
    pop_done = pop_write && (cplq_count != '0);

    refresh_tick = init_done && ((stamp % SFU_REFRESH_PERIOD) == 0);
    refresh_due = refresh_tick || refresh_wait;
    refresh_drop = refresh_tick && refresh_wait;
    refresh_run = refresh_due && cmd_in_idle;
    issue_take = issue_valid && !refresh_due && cmd_in_idle;
    injectable = refresh_due || issue_valid;

    in_flight = '0;
    for (int stage = 0; stage < CPL_CYCLES; stage++) begin
      in_flight = in_flight + spine_valid[stage];
    end
    owed = issue_valid + in_flight + ansq_count;
    room = (int'(cplq_count) + int'(owed)) < SFU_CPLQ_DEPTH;
    move = (cmdq_count != '0) && init_done && room && (!issue_valid || issue_take);
    answer = move && cmdq_bad[0];

    slot_done = spine_valid[CPL_CYCLES-1];
    answer_waits = answer && (slot_done || (ansq_count != '0));
    push = slot_done || (ansq_count != '0) || answer;
    ansq_pop = !slot_done && (ansq_count != '0);

    cmdq_after_move = cmdq_count - move;
    ansq_after_pop = ansq_count - ansq_pop;
    cplq_after_pop = cplq_count - pop_done;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmdq_count <= '0;
      cmdq_bad <= '0;
      issue_valid <= 1'b0;
      ansq_count <= '0;
      cplq_count <= '0;
      refresh_wait <= 1'b0;
      refresh_meter <= '0;
    end else begin
      cmdq_count <= cmdq_after_move + doorbell_accept;
      if (move) begin
        cmdq_bad <= cmdq_bad >> 1;
      end
      if (doorbell_accept) begin
        cmdq_bad[cmdq_after_move] <= desc_bad;
      end
      if (move) begin
        issue_valid <= !cmdq_bad[0];
      end else if (issue_take) begin
        issue_valid <= 1'b0;
      end
      ansq_count   <= ansq_after_pop + answer_waits;
      cplq_count   <= cplq_after_pop + push;
      refresh_wait <= refresh_due && !cmd_in_idle;
      if (refresh_run) begin
        refresh_meter <= refresh_meter + 1'b1;
      end
    end
  end

  assign track_new = doorbell_accept && track_pick && (track_at == AT_NONE);
  assign track_take = (track_at == AT_ISSUE) && issue_take;
  assign track_cpl = spine_tracked[CPL_CYCLES-1];
  assign track_popped = (track_at == AT_CPLQ) && pop_done && (track_pos == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_at <= AT_NONE;
      track_pos <= '0;
      track_tag <= '0;
      track_opcode <= '0;
      track_status <= '0;
      track_stamp <= '0;
    end else begin
      case (track_at)
        AT_NONE: begin
          if (track_new) begin
            track_at <= AT_CMDQ;
            track_pos <= cmdq_after_move;
            track_tag <= u_cmd.cmd_desc_tag;
            track_opcode <= u_cmd.cmd_desc_opcode;
            track_status <= desc_status;
            track_stamp <= '0;
          end
        end
        AT_CMDQ: begin
          if (move && (track_pos == '0)) begin
            if (track_status == SFU_ST_OK) begin
              track_at <= AT_ISSUE;
            end else if (answer_waits) begin
              track_at  <= AT_ANSQ;
              track_pos <= ansq_after_pop;
            end else begin
              track_at  <= AT_CPLQ;
              track_pos <= cplq_after_pop;
            end
          end else if (move) begin
            track_pos <= track_pos - 1'b1;
          end
        end
        AT_ISSUE: begin
          if (track_take) begin
            track_at <= AT_FLIGHT;
            track_stamp <= stamp;
          end
        end
        AT_FLIGHT: begin
          if (track_cpl) begin
            track_at  <= AT_CPLQ;
            track_pos <= cplq_after_pop;
          end
        end
        AT_ANSQ: begin
          if (ansq_pop && (track_pos == '0)) begin
            track_at  <= AT_CPLQ;
            track_pos <= cplq_after_pop;
          end else if (ansq_pop) begin
            track_pos <= track_pos - 1'b1;
          end
        end
        AT_CPLQ: begin
          if (pop_done && (track_pos == '0)) begin
            track_at <= AT_NONE;
          end else if (pop_done) begin
            track_pos <= track_pos - 1'b1;
          end
        end
        default: begin
          track_at <= AT_NONE;
        end
      endcase
    end
  end

  // Queue entries of the design at the tracked position
  logic [PTR_BITS-1:0] cmdq_slot;
  logic [PTR_BITS-1:0] ansq_slot;
  logic [PTR_BITS-1:0] cplq_slot;
  logic [ CQ_BITS-1:0] cmdq_entry;
  logic [ AQ_BITS-1:0] ansq_entry;
  logic [ CP_BITS-1:0] cplq_entry;
  logic [ CQ_BITS-1:0] cmdq_held  [SFU_CMDQ_DEPTH];

  always_comb begin
    cmdq_slot  = u_cmd.u_cmdq.fifo_read_ptr + PTR_BITS'(track_pos);
    ansq_slot  = u_cmd.u_ansq.fifo_read_ptr + PTR_BITS'(track_pos);
    cplq_slot  = u_cmd.u_cplq.fifo_read_ptr + PTR_BITS'(track_pos);
    cmdq_entry = u_cmd.u_cmdq.fifo_store[cmdq_slot*CQ_BITS+:CQ_BITS];
    ansq_entry = u_cmd.u_ansq.fifo_store[ansq_slot*AQ_BITS+:AQ_BITS];
    cplq_entry = u_cmd.u_cplq.fifo_store[cplq_slot*CP_BITS+:CP_BITS];
    for (int entry = 0; entry < SFU_CMDQ_DEPTH; entry++) begin
      cmdq_held[entry] = u_cmd.u_cmdq.fifo_store[
          PTR_BITS'(u_cmd.u_cmdq.fifo_read_ptr + PTR_BITS'(entry))*CQ_BITS+:CQ_BITS];
    end
  end

  // Slot request history
  // Cycles since the last request or idle input cycle, the reset counting as
  // one, and the rule's verdict for the next cycle
  logic quiet;
  logic [4:0] quiet_run;
  logic slot_expected;
  logic injectable_past;

  assign quiet = !cmd_slot_req && !cmd_in_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_run <= '0;
      slot_expected <= 1'b0;
      injectable_past <= 1'b0;
    end else begin
      if (!quiet) begin
        quiet_run <= '0;
      end else if (int'(quiet_run) < QUIET_CYCLES) begin
        quiet_run <= quiet_run + 1'b1;
      end
      slot_expected   <= injectable && quiet && (int'(quiet_run) >= QUIET_CYCLES - 1);
      injectable_past <= injectable;
    end
  end

  // Refresh history: cycles since the waiting REFRESH fell due (up to P),
  // packets in a row, and cycles since each meter's last REFRESH while init
  // is done
  logic [AGE_BITS-1:0] wait_age;
  logic [AGE_BITS-1:0] starved;
  logic [AGE_BITS-1:0] visit_age[SFU_MTR_ENTRIES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_age <= '0;
      starved  <= '0;
      for (int meter = 0; meter < SFU_MTR_ENTRIES; meter++) begin
        visit_age[meter] <= '0;
      end
    end else begin
      if (!refresh_wait && refresh_tick) begin
        wait_age <= 1;
      end else if (refresh_wait && (int'(wait_age) < SFU_REFRESH_PERIOD)) begin
        wait_age <= wait_age + 1'b1;
      end
      if (cmd_in_idle) begin
        starved <= '0;
      end else if (starved != '1) begin
        starved <= starved + 1'b1;
      end
      for (int meter = 0; meter < SFU_MTR_ENTRIES; meter++) begin
        if (refresh_run && (int'(refresh_meter) == meter)) begin
          visit_age[meter] <= 1;
        end else if (init_done && (visit_age[meter] != '1)) begin
          visit_age[meter] <= visit_age[meter] + 1'b1;
        end
      end
    end
  end

  // Latest cycles until each meter's next REFRESH can run with an idle input
  // cycle in every P cycles: its place in the walk in periods, plus the wait
  // for the next tick or what is left of the current wait
  int visit_left[SFU_MTR_ENTRIES];
  logic [SFU_MTR_INDEX_BITS-1:0] visit_place[SFU_MTR_ENTRIES];

  always_comb begin
    for (int meter = 0; meter < SFU_MTR_ENTRIES; meter++) begin
      visit_place[meter] = SFU_MTR_INDEX_BITS'(meter) - refresh_meter;
      visit_left[meter]  = int'(visit_place[meter]) * SFU_REFRESH_PERIOD + SFU_REFRESH_PERIOD - 1;
      if (refresh_wait) begin
        visit_left[meter] = visit_left[meter] - int'(wait_age);
      end else begin
        visit_left[meter] = visit_left[meter] +
            int'((SFU_REFRESH_PERIOD - (stamp % SFU_REFRESH_PERIOD)) % SFU_REFRESH_PERIOD);
      end
    end
  end

  // AXI4-Lite port history
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic bvalid_wait;
  logic rvalid_wait;
  logic [DEM_AXI_RESP_BITS-1:0] bresp_past;
  logic [DEM_AXI_RESP_BITS-1:0] rresp_past;
  logic [DEM_AXI_DATA_BITS-1:0] rdata_past;
  logic aw_taken;
  logic w_taken;
  logic [1:0] write_age;
  logic read_taken;
  logic [1:0] read_age;
  logic refuse_owed;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire  = s_axil_wvalid && s_axil_wready;
  assign b_fire  = s_axil_bvalid && s_axil_bready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign r_fire  = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk) begin
    bvalid_wait <= s_axil_bvalid && !s_axil_bready;
    rvalid_wait <= s_axil_rvalid && !s_axil_rready;
    bresp_past  <= s_axil_bresp;
    rresp_past  <= s_axil_rresp;
    rdata_past  <= s_axil_rdata;
  end

  // Requests taken and not yet answered, with the cycles since the request
  // was complete
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_taken <= 1'b0;
      w_taken <= 1'b0;
      write_age <= '0;
      read_taken <= 1'b0;
      read_age <= '0;
      refuse_owed <= 1'b0;
    end else begin
      if (b_fire) begin
        aw_taken <= 1'b0;
        w_taken <= 1'b0;
        write_age <= '0;
        refuse_owed <= 1'b0;
      end else begin
        if (aw_fire) begin
          aw_taken <= 1'b1;
        end
        if (w_fire) begin
          w_taken <= 1'b1;
        end
        if ((aw_taken || aw_fire) && (w_taken || w_fire) && (write_age != 2'd2)) begin
          write_age <= write_age + 1'b1;
        end
        if (doorbell_write && !doorbell_accept) begin
          refuse_owed <= 1'b1;
        end
      end
      if (r_fire) begin
        read_taken <= 1'b0;
        read_age   <= '0;
      end else begin
        if (ar_fire) begin
          read_taken <= 1'b1;
        end
        if ((read_taken || ar_fire) && (read_age != '1)) begin
          read_age <= read_age + 1'b1;
        end
      end
    end
  end

  // Induction lemmas, checked in every job: the design's queues, issue
  // register, refresh walk, request gap and AXI4-Lite slave hold what the
  // model and the port history say
  always_comb begin
    if (rst_n && started) begin
      assert (u_cmd.cmd_cmdq_level == cmdq_count);
      assert (u_cmd.cmd_issue_valid == issue_valid);
      assert (u_cmd.cmd_ansq_level == ansq_count);
      assert (u_cmd.cmd_cplq_level == cplq_count);
      assert (int'(u_cmd.cmd_owed) == int'(owed));
      assert (int'(cplq_count) + int'(owed) <= SFU_CPLQ_DEPTH);

      assert (u_cmd.cmd_cpl_pop == pop_done);
      assert (u_cmd.cmd_doorbell == doorbell_accept);
      assert (u_cmd.cmd_cplq_push == push);
      assert (u_cmd.cmd_refresh_wait == refresh_wait);
      assert (u_cmd.cmd_refresh_meter == refresh_meter);
      assert (cmd_op_valid == injectable);

      assert (int'(u_cmd.cmd_slot_gap) == ((int'(quiet_run) < QUIET_CYCLES - 1) ?
              int'(quiet_run) : QUIET_CYCLES - 1));
      assert (int'(cmdq_count) <= SFU_CMDQ_DEPTH);
      for (int entry = 0; entry < SFU_CMDQ_DEPTH; entry++) begin
        if (entry < int'(cmdq_count)) begin
          assert (cmdq_held[entry][CQ_BAD_BIT] == cmdq_bad[entry]);
          if (!cmdq_bad[entry]) begin
            assert ((cmdq_held[entry][CQ_OPCODE_LSB+:SFU_OPCODE_BITS] >= SFU_OP_CTR_READ) &&
                    (cmdq_held[entry][CQ_OPCODE_LSB+:SFU_OPCODE_BITS] <= SFU_OP_MTR_READ));
          end
        end
      end

      // Issued and in-flight operations are of a software kind
      if (issue_valid) begin
        assert ((u_cmd.cmd_issue_kind >= SFU_KIND_CTR_READ) &&
                (u_cmd.cmd_issue_kind <= SFU_KIND_MTR_READ));
      end
      for (int stage = 0; stage < CPL_CYCLES; stage++) begin
        if (spine_valid[stage]) begin
          assert ((spine_kind[stage] >= SFU_KIND_CTR_READ) &&
                  (spine_kind[stage] <= SFU_KIND_MTR_READ));
        end
      end

      // Pointers of each queue stay level apart
      assert (u_cmd.u_cmdq.fifo_write_ptr ==
              u_cmd.u_cmdq.fifo_read_ptr + PTR_BITS'(u_cmd.cmd_cmdq_level));
      assert (u_cmd.u_ansq.fifo_write_ptr ==
              u_cmd.u_ansq.fifo_read_ptr + PTR_BITS'(u_cmd.cmd_ansq_level));
      assert (u_cmd.u_cplq.fifo_write_ptr ==
              u_cmd.u_cplq.fifo_read_ptr + PTR_BITS'(u_cmd.cmd_cplq_level));

      assert (u_cmd.u_axil.cmd_aw_held == aw_taken);
      assert (u_cmd.u_axil.cmd_w_held == w_taken);
      assert (u_cmd.u_axil.cmd_wr_en == (aw_taken && w_taken && (write_age == 2'd1)));
      assert (u_cmd.u_axil.cmd_rd_en == (read_taken && (read_age == 2'd1)));
      assert (u_cmd.u_axil.cmd_rd_reply == (read_taken && (read_age == 2'd2)));
      assert (s_axil_bvalid == (aw_taken && w_taken && (write_age == 2'd2)));
      assert (s_axil_rvalid == (read_taken && (read_age == 2'd3)));
      if (refuse_owed) begin
        assert (aw_taken && w_taken && (write_age == 2'd2));
      end
      if (!(aw_taken && w_taken)) begin
        assert (write_age == '0);
      end
      if (!read_taken) begin
        assert (read_age == '0);
      end
      assert (int'(quiet_run) <= QUIET_CYCLES);

      // The register file's write select agrees with the write address
      assert (u_cmd.u_regs.cmd_wr_select[u_cmd.u_regs.SEL_DOORBELL] ==
              (u_cmd.u_axil.cmd_wr_word == WORD_DOORBELL));
      assert (u_cmd.u_regs.cmd_wr_select[u_cmd.u_regs.SEL_CPL_POP] ==
              (u_cmd.u_axil.cmd_wr_word == WORD_CPL_POP));
    end
  end

  // Properties
  always_comb begin
    if (rst_n && started) begin
`ifdef SFU_FORMAL_SLOT
      // Slot requests: exactly the specification's rule, so at most one in
      // any 16 cycles counted from the last request or idle input cycle, and
      // only for an injectable operation
      assert (cmd_slot_req == slot_expected);
      if (cmd_slot_req) begin
        assert (int'(quiet_run) >= QUIET_CYCLES);
        assert (injectable_past);
      end

      // An issued operation is injectable: init is done and its completion
      // entry is reserved
      if (issue_valid) begin
        assert (init_done && (int'(cplq_count) + int'(owed) <= SFU_CPLQ_DEPTH));
      end
`endif

`ifdef SFU_FORMAL_QUEUES
      // No push into a full queue and no pop of an empty one
      assert (!(u_cmd.cmd_doorbell && u_cmd.cmd_cmdq_full));
      assert (!(u_cmd.cmd_cmdq_pop && u_cmd.cmd_cmdq_empty));
      assert (!(u_cmd.cmd_ansq_push && u_cmd.cmd_ansq_full));
      assert (!(u_cmd.cmd_ansq_pop && u_cmd.cmd_ansq_empty));
      assert (!(u_cmd.cmd_cplq_push && u_cmd.cmd_cplq_full));
      assert (u_cmd.cmd_cpl_pop == pop_done);
      assert (u_cmd.cmd_doorbell == doorbell_accept);
      assert (u_cmd.cmd_cplq_push == push);

      // The tracked operation sits at its place, intact, and leaves each
      // queue after exactly the entries ahead of it
      case (track_at)
        AT_CMDQ: begin
          assert (track_pos < cmdq_count);
          assert (cmdq_bad[track_pos] == (track_status != SFU_ST_OK));
          assert (cmdq_entry[CQ_TAG_LSB+:SFU_TAG_BITS] == track_tag);
          assert (cmdq_entry[CQ_OPCODE_LSB+:SFU_OPCODE_BITS] == track_opcode);
          assert (cmdq_entry[CQ_BAD_BIT] == (track_status != SFU_ST_OK));
          assert (cmdq_entry[CQ_BADARG_BIT] == (track_status == SFU_ST_BADARG));
        end
        AT_ISSUE: begin
          assert (issue_valid);
          assert (u_cmd.cmd_issue_tag == track_tag);
          assert (u_cmd.cmd_issue_kind == track_opcode[SFU_KIND_BITS-1:0]);
        end
        AT_FLIGHT: begin
          assert ((spine_tracked != '0) && ((spine_tracked & (spine_tracked - 1'b1)) == '0));
          assert ((spine_tracked & ~spine_valid) == '0);
        end
        AT_ANSQ: begin
          assert (track_pos < ansq_count);
          assert (ansq_entry[AQ_TAG_LSB+:SFU_TAG_BITS] == track_tag);
          assert (ansq_entry[AQ_OPCODE_LSB+:SFU_OPCODE_BITS] == track_opcode);
          assert (ansq_entry[AQ_STATUS_LSB+:SFU_STATUS_BITS] == track_status);
        end
        AT_CPLQ: begin
          assert (track_pos < cplq_count);
          assert (cplq_entry[CP_TAG_LSB+:SFU_TAG_BITS] == track_tag);
          assert (cplq_entry[CP_OPCODE_LSB+:SFU_OPCODE_BITS] == track_opcode);
          assert (cplq_entry[CP_STATUS_LSB+:SFU_STATUS_BITS] == track_status);
          assert (cplq_entry[CP_STAMP_LSB+:SFU_STAMP_BITS] == track_stamp);
          if (track_pos == '0) begin
            assert (u_cmd.u_regs.cmd_head_tag == track_tag);
            assert (u_cmd.u_regs.cmd_head_opcode == track_opcode);
            assert (u_cmd.u_regs.cmd_head_status == track_status);
            assert (u_cmd.u_regs.cmd_head_stamp == track_stamp);
          end
        end
        default: begin
          assert (track_at == AT_NONE);
        end
      endcase
      if (track_at != AT_FLIGHT) begin
        assert (spine_tracked == '0);
      end
      if ((track_at == AT_CMDQ) || (track_at == AT_ISSUE) || (track_at == AT_ANSQ)) begin
        assert (track_stamp == '0);
      end
      if ((track_at == AT_ISSUE) || (track_at == AT_FLIGHT)) begin
        assert (track_status == SFU_ST_OK);
      end
      if (track_at == AT_ANSQ) begin
        assert (track_status != SFU_ST_OK);
      end
      if (track_at != AT_NONE) begin
        assert ((track_status == SFU_ST_BADCMD) == !((track_opcode >= SFU_OP_CTR_READ) &&
                                                     (track_opcode <= SFU_OP_MTR_READ)));
        assert ((track_status == SFU_ST_OK) || (track_status == SFU_ST_BADCMD) ||
                (track_status == SFU_ST_BADARG));
      end
      if (track_at == AT_FLIGHT) begin
        for (int stage = 0; stage < CPL_CYCLES; stage++) begin
          if (spine_tracked[stage]) begin
            assert (spine_tag[stage] == track_tag);
            assert (spine_kind[stage] == track_opcode[SFU_KIND_BITS-1:0]);
            assert (spine_stamp[stage] == track_stamp);
          end
        end
      end
      if (track_cpl) begin
        assert (u_cmd.cmd_cplq_push_data[CP_TAG_LSB+:SFU_TAG_BITS] == track_tag);
        assert (u_cmd.cmd_cplq_push_data[CP_OPCODE_LSB+:SFU_OPCODE_BITS] == track_opcode);
        assert (u_cmd.cmd_cplq_push_data[CP_STATUS_LSB+:SFU_STATUS_BITS] == SFU_ST_OK);
        assert (u_cmd.cmd_cplq_push_data[CP_STAMP_LSB+:SFU_STAMP_BITS] == track_stamp);
      end

`endif

`ifdef SFU_FORMAL_AXIL
      // Responses are held, unchanged, until taken
      if (!in_reset_past && bvalid_wait) begin
        assert (s_axil_bvalid && (s_axil_bresp == bresp_past));
      end
      if (!in_reset_past && rvalid_wait) begin
        assert (s_axil_rvalid && (s_axil_rresp == rresp_past) && (s_axil_rdata == rdata_past));
      end

      // One response per request: none without one, and one within two
      // cycles of the write's last half and three of the read address
      assert (!(aw_taken && s_axil_awready));
      assert (!(w_taken && s_axil_wready));
      assert (!(read_taken && s_axil_arready));
      if (s_axil_bvalid) begin
        assert (aw_taken && w_taken && (write_age == 2'd2));
      end
      if (aw_taken && w_taken && (write_age == 2'd2)) begin
        assert (s_axil_bvalid);
      end
      if (s_axil_rvalid) begin
        assert (read_taken && (read_age == 2'd3));
      end
      if (read_taken && (read_age == 2'd3)) begin
        assert (s_axil_rvalid);
      end

      // A doorbell to a full command queue is answered SLVERR
      if (s_axil_bvalid && refuse_owed) begin
        assert (s_axil_bresp == RESP_SLVERR);
      end
`endif

`ifdef SFU_FORMAL_PROGRESS
      // A due REFRESH takes the first idle input cycle, ahead of software,
      // with the next meter of the walk
      if (refresh_due) begin
        assert (cmd_op_valid && (cmd_op_kind == SFU_KIND_REFRESH));
        assert (cmd_op_index == SFU_DESC_INDEX_BITS'(refresh_meter));
      end

      // An issued operation takes the first idle input cycle with no REFRESH
      // due
      if (issue_valid && !refresh_due) begin
        assert (cmd_op_valid && (cmd_op_kind == u_cmd.cmd_issue_kind));
        assert (cmd_op_tag == u_cmd.cmd_issue_tag);
      end
      assert (u_cmd.cmd_refresh_drop == refresh_drop);

      // A REFRESH waits only through packets, so one is dropped only after P
      // cycles without an idle input cycle
      if (refresh_wait) begin
        assert (wait_age <= starved);
      end
      if (refresh_drop) begin
        assert (int'(starved) >= SFU_REFRESH_PERIOD);
      end

      // Lemmas: a waiting REFRESH fell due at a tick after init
      if (refresh_wait) begin
        assert (init_done && (wait_age != '0));
      end
      if (refresh_wait && (int'(wait_age) < SFU_REFRESH_PERIOD)) begin
        assert (((stamp - SFU_STAMP_BITS'(wait_age)) % SFU_REFRESH_PERIOD) == 0);
      end
      assert (int'(wait_age) <= SFU_REFRESH_PERIOD);
`ifdef SFU_FORMAL_SUPPLY
      // With an idle input cycle in every P cycles nothing is dropped, and
      // no meter waits longer than (M + 1) x P - 1 cycles for its REFRESH
      assert (!refresh_drop);
      if (refresh_wait) begin
        assert (int'(wait_age) < SFU_REFRESH_PERIOD);
      end
      for (int meter = 0; meter < SFU_MTR_ENTRIES; meter++) begin
        assert (int'(visit_age[meter]) <= VISIT_MAX);
      end

      // Lemmas: the supply keeps the packet run short, and each meter's age
      // plus the latest time its next REFRESH can run stays within the bound
      assert (int'(packet_run) < SFU_REFRESH_PERIOD);
      assert (starved == packet_run);
      for (int meter = 0; meter < SFU_MTR_ENTRIES; meter++) begin
        if (init_done) begin
          assert (int'(visit_age[meter]) + visit_left[meter] <= VISIT_MAX);
        end else begin
          assert (visit_age[meter] == '0);
        end
      end
`endif
`endif
    end
  end

  // Reachability
  always_comb begin
    if (rst_n && started) begin
`ifdef SFU_FORMAL_SUPPLY
      cover (refresh_wait && (int'(wait_age) == SFU_REFRESH_PERIOD - 1));
      cover (refresh_run && (int'(visit_age[0]) == VISIT_MAX));
`else
      cover (cmd_slot_req && !refresh_due && issue_valid);
      cover (cmd_slot_req && refresh_wait);
      cover (track_popped && (track_status == SFU_ST_OK));
      cover (track_popped && (track_status == SFU_ST_BADARG));
      cover ((track_at == AT_ANSQ) && ansq_pop);
      cover (refresh_drop);
      cover (refresh_run && issue_valid);
`endif
    end
  end

endmodule
