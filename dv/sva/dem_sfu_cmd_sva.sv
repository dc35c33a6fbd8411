// Checker for the stateful stage's command unit: slot requests, reservations, the issue register, the refresh walk, queues and registers
module dem_sfu_cmd_sva (
    clk,
    rst_n,
    s_axil_awready,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    cmd_irq,
    cmd_wr_en,
    cmd_wr_word,
    cmd_wr_data,
    cmd_wr_strb,
    cmd_ar_take,
    cmd_ar_word,
    cmd_rd_perform,
    cmd_init_done,
    cmd_stamp,
    cmd_in_idle,
    cmd_slot_req,
    cmd_op_valid,
    cmd_op_kind,
    cmd_op_tag,
    cmd_op_index,
    cmd_op_clear,
    cmd_op_fill,
    cmd_op_cfg,
    cmd_op_take,
    cmd_cpl_valid,
    cmd_cpl_kind,
    cmd_cpl_tag,
    cmd_cpl_stamp,
    cmd_out_valid,
    cmd_out_color,
    cmd_out_metered,
    cmd_out_init,
    cmd_desc_opcode,
    cmd_desc_index,
    cmd_desc_cir,
    cmd_desc_pir,
    cmd_desc_cbs,
    cmd_desc_pbs,
    cmd_push_bad,
    cmd_push_badarg,
    cmd_doorbell,
    cmd_cmdq_pop,
    cmd_cmdq_empty,
    cmd_cmdq_full,
    cmd_cmdq_level,
    cmd_next_bad,
    cmd_next_status,
    cmd_issue_valid,
    cmd_issue_take,
    cmd_issue_kind,
    cmd_issue_tag,
    cmd_issue_index,
    cmd_issue_clear,
    cmd_issue_fill,
    cmd_issue_data,
    cmd_move,
    cmd_answer,
    cmd_owed,
    cmd_refresh_tick,
    cmd_refresh_wait,
    cmd_refresh_due,
    cmd_refresh_run,
    cmd_refresh_drop,
    cmd_refresh_meter,
    cmd_ansq_push,
    cmd_ansq_pop,
    cmd_ansq_empty,
    cmd_ansq_full,
    cmd_ansq_level,
    cmd_cplq_push,
    cmd_cplq_push_tag,
    cmd_cplq_push_opcode,
    cmd_cplq_push_status,
    cmd_cplq_push_stamp,
    cmd_cpl_pop,
    cmd_cplq_empty,
    cmd_cplq_full,
    cmd_cplq_level,
    cmd_head_tag,
    cmd_head_opcode,
    cmd_head_status,
    cmd_head_stamp,
    cmd_head_packets,
    cmd_head_bytes,
    cmd_head_cfg,
    cmd_head_tc,
    cmd_head_tp,
    cmd_cnt_refused,
    cmd_cnt_refresh_drop,
    cmd_irq_error,
    cmd_irq_enable,
    cmd_count_inc,
    cmd_count_low,
    cmd_count_high,
    cmd_count_held
);
  `include "dem_axil.vh"
  `include "dem_sfu_defs.vh"

  localparam integer WORD_BITS = DEM_AXI_WORD_BITS;
  localparam integer STRB_BITS = DEM_AXI_STRB_BITS;
  localparam integer DATA_BITS = DEM_AXI_DATA_BITS;
  localparam integer CMDQ_LEVEL_BITS = $clog2(SFU_CMDQ_DEPTH + 1);
  localparam integer CPLQ_LEVEL_BITS = $clog2(SFU_CPLQ_DEPTH + 1);
  localparam integer INDEX_BITS =
      (SFU_CTR_INDEX_BITS > SFU_MTR_INDEX_BITS) ? SFU_CTR_INDEX_BITS : SFU_MTR_INDEX_BITS;
  localparam integer OP_DATA_BITS =
      (SFU_CTR_WORD_BITS > SFU_CFG_BITS) ? SFU_CTR_WORD_BITS : SFU_CFG_BITS;
  localparam integer COUNTS = 4;
  localparam integer HALF_BITS = SFU_GLOBAL_CNT_BITS / 2;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_IRQ_STATUS = 12'h018;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_CNT_FIRST = 12'h040;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_DESC_CIR = 12'h118;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_DOORBELL = 12'h180;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_CPL_INFO = 12'h200;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_CPL_TP_HI = 12'h238;
  localparam integer IRQ_ERROR_BIT = 1;
  localparam integer QUIET_CYCLES = SFU_SLOT_GAP - 1;
  // From the cycle an operation is taken to its write cycle
  localparam integer CPL_CYCLES = SFU_STAGE_W + 1;

  input logic clk;
  input logic rst_n;
  input logic s_axil_awready;
  input logic s_axil_wready;
  input logic [DEM_AXI_RESP_BITS-1:0] s_axil_bresp;
  input logic s_axil_bvalid;
  input logic s_axil_arready;
  input logic [DATA_BITS-1:0] s_axil_rdata;
  input logic [DEM_AXI_RESP_BITS-1:0] s_axil_rresp;
  input logic s_axil_rvalid;
  input logic cmd_irq;
  input logic cmd_wr_en;
  input logic [WORD_BITS-1:0] cmd_wr_word;
  input logic [DATA_BITS-1:0] cmd_wr_data;
  input logic [STRB_BITS-1:0] cmd_wr_strb;
  input logic cmd_ar_take;
  input logic [WORD_BITS-1:0] cmd_ar_word;
  input logic cmd_rd_perform;
  input logic cmd_init_done;
  input logic [SFU_STAMP_BITS-1:0] cmd_stamp;
  input logic cmd_in_idle;
  input logic cmd_slot_req;
  input logic cmd_op_valid;
  input logic [SFU_KIND_BITS-1:0] cmd_op_kind;
  input logic [SFU_TAG_BITS-1:0] cmd_op_tag;
  input logic [SFU_DESC_INDEX_BITS-1:0] cmd_op_index;
  input logic cmd_op_clear;
  input logic cmd_op_fill;
  // The enable and color-aware bits of an offered configuration have no
  // rule to check.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [SFU_CFG_BITS-1:0] cmd_op_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic cmd_op_take;
  input logic cmd_cpl_valid;
  input logic [SFU_KIND_BITS-1:0] cmd_cpl_kind;
  input logic [SFU_TAG_BITS-1:0] cmd_cpl_tag;
  input logic [SFU_STAMP_BITS-1:0] cmd_cpl_stamp;
  input logic cmd_out_valid;
  input logic [SFU_COLOR_BITS-1:0] cmd_out_color;
  input logic cmd_out_metered;
  input logic cmd_out_init;
  input logic [SFU_OPCODE_BITS-1:0] cmd_desc_opcode;
  input logic [SFU_DESC_INDEX_BITS-1:0] cmd_desc_index;
  input logic [DATA_BITS-1:0] cmd_desc_cir;
  input logic [DATA_BITS-1:0] cmd_desc_pir;
  input logic [DATA_BITS-1:0] cmd_desc_cbs;
  input logic [DATA_BITS-1:0] cmd_desc_pbs;
  input logic cmd_push_bad;
  input logic cmd_push_badarg;
  input logic cmd_doorbell;
  input logic cmd_cmdq_pop;
  input logic cmd_cmdq_empty;
  input logic cmd_cmdq_full;
  input logic [CMDQ_LEVEL_BITS-1:0] cmd_cmdq_level;
  input logic cmd_next_bad;
  input logic [SFU_STATUS_BITS-1:0] cmd_next_status;
  input logic cmd_issue_valid;
  input logic cmd_issue_take;
  input logic [SFU_KIND_BITS-1:0] cmd_issue_kind;
  input logic [SFU_TAG_BITS-1:0] cmd_issue_tag;
  input logic [INDEX_BITS-1:0] cmd_issue_index;
  input logic cmd_issue_clear;
  input logic cmd_issue_fill;
  input logic [OP_DATA_BITS-1:0] cmd_issue_data;
  input logic cmd_move;
  input logic cmd_answer;
  input logic [CPLQ_LEVEL_BITS-1:0] cmd_owed;
  input logic cmd_refresh_tick;
  input logic cmd_refresh_wait;
  input logic cmd_refresh_due;
  input logic cmd_refresh_run;
  input logic cmd_refresh_drop;
  input logic [SFU_MTR_INDEX_BITS-1:0] cmd_refresh_meter;
  input logic cmd_ansq_push;
  input logic cmd_ansq_pop;
  input logic cmd_ansq_empty;
  input logic cmd_ansq_full;
  input logic [CPLQ_LEVEL_BITS-1:0] cmd_ansq_level;
  input logic cmd_cplq_push;
  input logic [SFU_TAG_BITS-1:0] cmd_cplq_push_tag;
  input logic [SFU_OPCODE_BITS-1:0] cmd_cplq_push_opcode;
  input logic [SFU_STATUS_BITS-1:0] cmd_cplq_push_status;
  input logic [SFU_STAMP_BITS-1:0] cmd_cplq_push_stamp;
  input logic cmd_cpl_pop;
  input logic cmd_cplq_empty;
  input logic cmd_cplq_full;
  input logic [CPLQ_LEVEL_BITS-1:0] cmd_cplq_level;
  input logic [SFU_TAG_BITS-1:0] cmd_head_tag;
  input logic [SFU_OPCODE_BITS-1:0] cmd_head_opcode;
  input logic [SFU_STATUS_BITS-1:0] cmd_head_status;
  input logic [SFU_STAMP_BITS-1:0] cmd_head_stamp;
  input logic [SFU_PKT_BITS-1:0] cmd_head_packets;
  input logic [SFU_BYTE_BITS-1:0] cmd_head_bytes;
  input logic [SFU_CFG_BITS-1:0] cmd_head_cfg;
  input logic [SFU_TOKEN_BITS-1:0] cmd_head_tc;
  input logic [SFU_TOKEN_BITS-1:0] cmd_head_tp;
  input logic [31:0] cmd_cnt_refused;
  input logic [31:0] cmd_cnt_refresh_drop;
  input logic cmd_irq_error;
  input logic [1:0] cmd_irq_enable;
  input logic [COUNTS-1:0] cmd_count_inc;
  input logic [COUNTS*HALF_BITS-1:0] cmd_count_low;
  input logic [COUNTS*HALF_BITS-1:0] cmd_count_high;
  input logic [COUNTS*HALF_BITS-1:0] cmd_count_held;

  // Meeting cases, read by the testbench at the end of a test. A reset does
  // not clear them, and neither does it clear the first-edge flag of the
  // reset check.
  /* verilator lint_off PROCASSINIT */
  int unsigned meet_doorbell_full_hits = 0;
  int unsigned meet_cpl_read_pop_hits = 0;
  int unsigned meet_refresh_drop_hits = 0;
  int unsigned meet_refresh_and_op_hits = 0;
  int unsigned meet_cnt_lo_change_hits = 0;
  int unsigned meet_w1c_error_hits = 0;
  logic reset_clocked = 1'b0;
  /* verilator lint_on PROCASSINIT */

  logic [DEM_AXI_ADDR_BITS-1:0] wr_offset;
  logic [WORD_BITS-1:0] rd_word;
  logic [DEM_AXI_ADDR_BITS-1:0] rd_offset;
  logic [QUIET_CYCLES-2:0] quiet_history;
  logic quiet;
  logic slot_expected;
  int unsigned event_age;
  int unsigned in_flight;
  logic [COUNTS-1:0] inc_expected;
  logic [SFU_GLOBAL_CNT_BITS-1:0] count_model[COUNTS];
  logic [COUNTS-1:0] lo_read;
  logic tick_expected;
  logic desc_known;
  logic desc_counter;
  logic desc_meter;
  logic desc_badarg;
  logic [SFU_STATUS_BITS-1:0] desc_status;
  logic doorbell_full;
  logic error_write;
  logic error_new;
  logic both_waiting;
  logic rd_head;
  logic [DATA_BITS-1:0] head_word;
  logic [2*DATA_BITS-1:0] packets_wide;
  logic [2*DATA_BITS-1:0] bytes_wide;
  logic [2*DATA_BITS-1:0] tc_wide;
  logic [2*DATA_BITS-1:0] tp_wide;

  function automatic logic [DATA_BITS-1:0] strobe_merge(
      logic [DATA_BITS-1:0] old_word, logic [DATA_BITS-1:0] data, logic [STRB_BITS-1:0] strobes);
    for (int lane = 0; lane < STRB_BITS; lane++) begin
      if (strobes[lane]) begin
        old_word[lane*8+:8] = data[lane*8+:8];
      end
    end
    return old_word;
  endfunction

  assign wr_offset = {cmd_wr_word, 2'b00};
  assign rd_offset = {rd_word, 2'b00};

  // Read word of the access being performed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_word <= '0;
    end else if (cmd_ar_take) begin
      rd_word <= cmd_ar_word;
    end
  end

  // Slot request rule, kept as a history of quiet cycles: a request in cycle
  // t needs work waiting in t-1 and cycles t-15 to t-1 free of requests and
  // idle input cycles
  assign quiet = !cmd_slot_req && !cmd_in_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_history <= '0;
      slot_expected <= 1'b0;
    end else begin
      quiet_history <= {quiet_history[QUIET_CYCLES-3:0], quiet};
      slot_expected <= cmd_op_valid && quiet && (&quiet_history);
    end
  end

  // Cycles since the last request or idle input cycle, the reset counting as
  // one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_age <= 0;
    end else if (cmd_slot_req || cmd_in_idle) begin
      event_age <= 0;
    end else if (event_age < SFU_SLOT_GAP) begin
      event_age <= event_age + 1;
    end
  end

  // Software operations taken and not yet completed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= 0;
    end else begin
      in_flight <= in_flight + int'(cmd_issue_take) - int'(cmd_cpl_valid);
    end
  end

  // Global counts, from the result port
  assign inc_expected[0] = cmd_out_valid && cmd_out_metered && cmd_out_color == SFU_GREEN;
  assign inc_expected[1] = cmd_out_valid && cmd_out_metered && cmd_out_color == SFU_YELLOW;
  assign inc_expected[2] = cmd_out_valid && cmd_out_metered && cmd_out_color == SFU_RED;
  assign inc_expected[3] = cmd_out_valid && cmd_out_init;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int count = 0; count < COUNTS; count++) begin
        count_model[count] <= '0;
      end
    end else begin
      for (int count = 0; count < COUNTS; count++) begin
        count_model[count] <= count_model[count] + SFU_GLOBAL_CNT_BITS'(inc_expected[count]);
      end
    end
  end

  always_comb begin
    for (int count = 0; count < COUNTS; count++) begin
      lo_read[count] = cmd_rd_perform && rd_offset == OFS_CNT_FIRST + DEM_AXI_ADDR_BITS'(8 * count);
    end
  end

  // Refresh tick and argument checks, from the specification's rules
  assign tick_expected = cmd_init_done && (longint'(cmd_stamp) % longint'(SFU_REFRESH_PERIOD)) == 0;

  always_comb begin
    desc_counter = cmd_desc_opcode == SFU_OP_CTR_READ || cmd_desc_opcode == SFU_OP_CTR_WRITE;
    desc_meter   = cmd_desc_opcode == SFU_OP_MTR_SET || cmd_desc_opcode == SFU_OP_MTR_READ;
    desc_known   = desc_counter || desc_meter;
    desc_badarg  = 1'b0;
    if (desc_counter && int'(cmd_desc_index) >= SFU_CTR_ENTRIES) begin
      desc_badarg = 1'b1;
    end
    if (desc_meter && int'(cmd_desc_index) >= SFU_MTR_ENTRIES) begin
      desc_badarg = 1'b1;
    end
    if (cmd_desc_opcode == SFU_OP_MTR_SET) begin
      if (longint'(cmd_desc_cir) >= (64'd1 << SFU_RATE_BITS) ||
          longint'(cmd_desc_pir) >= (64'd1 << SFU_RATE_BITS)) begin
        desc_badarg = 1'b1;
      end
      if (longint'(cmd_desc_cbs) > longint'(SFU_BURST_MAX) ||
          longint'(cmd_desc_pbs) > longint'(SFU_BURST_MAX)) begin
        desc_badarg = 1'b1;
      end
      if (cmd_desc_pir < cmd_desc_cir) begin
        desc_badarg = 1'b1;
      end
    end
    desc_status = !desc_known ? SFU_ST_BADCMD : desc_badarg ? SFU_ST_BADARG : SFU_ST_OK;
  end

  // Meeting requests
  assign doorbell_full = cmd_wr_en && wr_offset == OFS_DOORBELL && cmd_cmdq_full && cmd_cmdq_pop;
  assign error_write = cmd_wr_en && wr_offset == OFS_IRQ_STATUS && cmd_wr_strb[0] &&
      cmd_wr_data[IRQ_ERROR_BIT];
  assign error_new = cmd_answer || (cmd_wr_en && wr_offset == OFS_DOORBELL && cmd_cmdq_full);
  assign both_waiting = cmd_refresh_due && cmd_issue_valid && cmd_op_take;

  // Completion head words in the layout of the register map
  always_comb begin
    packets_wide = '0;
    packets_wide[SFU_PKT_BITS-1:0] = cmd_head_packets;
    bytes_wide = '0;
    bytes_wide[SFU_BYTE_BITS-1:0] = cmd_head_bytes;
    tc_wide = '0;
    tc_wide[SFU_TOKEN_BITS-1:0] = cmd_head_tc;
    tp_wide = '0;
    tp_wide[SFU_TOKEN_BITS-1:0] = cmd_head_tp;
  end

  always_comb begin
    rd_head   = cmd_rd_perform && rd_offset >= OFS_CPL_INFO && rd_offset <= OFS_CPL_TP_HI;
    head_word = '0;
    case (rd_offset)
      12'h200: begin
        head_word[15:0] = cmd_head_tag;
        head_word[19:16] = cmd_head_opcode;
        head_word[27:24] = cmd_head_status;
        head_word[31] = !cmd_cplq_empty;
      end
      12'h204: head_word = cmd_head_stamp;
      12'h208: head_word = packets_wide[31:0];
      12'h20C: head_word = packets_wide[63:32];
      12'h210: head_word = bytes_wide[31:0];
      12'h214: head_word = bytes_wide[63:32];
      12'h218: head_word = DATA_BITS'(cmd_head_cfg[SFU_CFG_CIR_LSB+:SFU_RATE_BITS]);
      12'h21C: head_word = DATA_BITS'(cmd_head_cfg[SFU_CFG_PIR_LSB+:SFU_RATE_BITS]);
      12'h220: head_word = DATA_BITS'(cmd_head_cfg[SFU_CFG_CBS_LSB+:SFU_BURST_BITS]);
      12'h224: head_word = DATA_BITS'(cmd_head_cfg[SFU_CFG_PBS_LSB+:SFU_BURST_BITS]);
      12'h228: head_word[1:0] = {cmd_head_cfg[SFU_CFG_AWARE_BIT], cmd_head_cfg[SFU_CFG_ENABLE_BIT]};
      12'h22C: head_word = tc_wide[31:0];
      12'h230: head_word = tc_wide[63:32];
      12'h234: head_word = tp_wide[31:0];
      12'h238: head_word = tp_wide[63:32];
      default: ;
    endcase
  end

  // Reset: quiet outputs at every clock edge in reset but the first, because
  // a random start state is only cleared by the first edge. The check sits in
  // a process reset like the design's flops, so the reset is never sampled as
  // a synchronous input.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (reset_clocked) begin
        a_reset_quiet :
        assert (!cmd_slot_req && !cmd_op_valid && !cmd_irq && !s_axil_awready &&
                !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);
      end
      reset_clocked <= 1'b1;
    end else begin
      reset_clocked <= 1'b0;
    end
  end

  // No unknown control output out of reset
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        cmd_slot_req,
        cmd_op_valid,
        cmd_irq,
        s_axil_awready,
        s_axil_wready,
        s_axil_arready,
        s_axil_bvalid,
        s_axil_rvalid
      }
  ));

  a_offer_known :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_op_valid |-> !$isunknown(
      {cmd_op_kind, cmd_op_index, cmd_op_tag, cmd_op_clear, cmd_op_fill}
  ));

  // Slot requests: pacing, work, and the exact rule
  a_slot_pacing :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_slot_req |-> event_age >= QUIET_CYCLES);

  a_slot_needs_work :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd_op_valid |=> !cmd_slot_req);

  a_slot_rule :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_slot_req == slot_expected);

  // Reservations: never more than the completion queue holds, never below
  // zero, and exactly the issue register, the operations in flight and the
  // answers waiting
  a_owed_limit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(cmd_owed) <= SFU_CPLQ_DEPTH);

  a_owed_total :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(cmd_owed) + int'(cmd_cplq_level) <= SFU_CPLQ_DEPTH);

  a_owed_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_cplq_push |-> cmd_owed != '0 || cmd_move);

  a_owed_parts :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(cmd_owed) == int'(cmd_issue_valid) + int'(in_flight) + int'(cmd_ansq_level));

  a_in_flight_limit :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= SFU_CPLQ_DEPTH);

  a_move_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_move |-> int'(cmd_owed) + int'(cmd_cplq_level) < SFU_CPLQ_DEPTH && cmd_init_done);

  // Every taken software operation gets exactly one completion push, in its
  // write cycle, and every answer exactly one
  a_take_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_issue_take |-> ##CPL_CYCLES cmd_cpl_valid && cmd_cpl_tag == $past(
      cmd_op_tag, CPL_CYCLES
  ) && cmd_cpl_kind == $past(
      cmd_op_kind, CPL_CYCLES
  ));

  a_completion_taken :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_cpl_valid |-> $past(
      cmd_issue_take, CPL_CYCLES
  ));

  a_completion_pushed :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_cpl_valid |-> cmd_cplq_push && !cmd_ansq_pop && cmd_cplq_push_tag == cmd_cpl_tag &&
      cmd_cplq_push_opcode == SFU_OPCODE_BITS'(cmd_cpl_kind) && cmd_cplq_push_status == SFU_ST_OK &&
      cmd_cplq_push_stamp == cmd_cpl_stamp);

  a_answer_direct :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_answer && !cmd_cpl_valid && cmd_ansq_empty |-> cmd_cplq_push && !cmd_ansq_push &&
      cmd_cplq_push_status == cmd_next_status && cmd_cplq_push_stamp == '0);

  a_answer_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_answer && (cmd_cpl_valid || !cmd_ansq_empty) |-> cmd_ansq_push);

  a_answer_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cmd_ansq_empty && !cmd_cpl_valid |-> cmd_ansq_pop && cmd_cplq_push &&
      cmd_cplq_push_stamp == '0);

  a_answer_bad :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_answer == (cmd_move && cmd_next_bad));

  a_answer_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_answer |-> cmd_next_status == SFU_ST_BADCMD || cmd_next_status == SFU_ST_BADARG);

  a_push_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_cplq_push |-> cmd_cpl_valid || !cmd_ansq_empty || cmd_answer);

  // Descriptor checks made at the doorbell
  a_desc_checks :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_doorbell |-> cmd_push_bad == (desc_status != SFU_ST_OK) &&
      cmd_push_badarg == (desc_status == SFU_ST_BADARG));

  // Issue register and offer. A software operation is offered unchanged
  // until it is taken or reset, and only valid operations are offered.
  a_issue_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_issue_valid && !cmd_issue_take |=> cmd_issue_valid && $stable(
      {
        cmd_issue_kind,
        cmd_issue_tag,
        cmd_issue_index,
        cmd_issue_clear,
        cmd_issue_fill,
        cmd_issue_data
      }
  ));

  a_issue_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_issue_valid && !cmd_refresh_due |-> cmd_op_valid && cmd_op_kind == cmd_issue_kind &&
      cmd_op_tag == cmd_issue_tag && cmd_op_index == SFU_DESC_INDEX_BITS'(cmd_issue_index) &&
      cmd_op_clear == cmd_issue_clear && cmd_op_fill == cmd_issue_fill);

  a_issue_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_issue_valid |-> cmd_issue_kind >= SFU_KIND_CTR_READ && cmd_issue_kind <= SFU_KIND_MTR_READ);

  a_issue_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_issue_valid |-> int'(cmd_issue_index) < ((cmd_issue_kind <= SFU_KIND_CTR_WRITE) ?
      SFU_CTR_ENTRIES : SFU_MTR_ENTRIES));

  a_issue_set_rates :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_op_valid && cmd_op_kind == SFU_KIND_MTR_SET |-> cmd_op_cfg[SFU_CFG_PIR_LSB+:SFU_RATE_BITS] >=
      cmd_op_cfg[SFU_CFG_CIR_LSB+:SFU_RATE_BITS]);

  a_issue_set_bursts :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_op_valid && cmd_op_kind == SFU_KIND_MTR_SET |->
      int'(cmd_op_cfg[SFU_CFG_CBS_LSB+:SFU_BURST_BITS]) <= SFU_BURST_MAX &&
      int'(cmd_op_cfg[SFU_CFG_PBS_LSB+:SFU_BURST_BITS]) <= SFU_BURST_MAX);

  a_issue_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_issue_take == (cmd_issue_valid && !cmd_refresh_due && cmd_op_take));

  a_issue_free_move :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_move |-> !cmd_issue_valid || cmd_issue_take);

  a_no_offer_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd_init_done |-> !cmd_op_valid);

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_op_take |-> cmd_op_valid);

  // Refresh walk
  a_tick_rule :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_refresh_tick == tick_expected);

  a_refresh_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_refresh_due == (cmd_refresh_tick || cmd_refresh_wait));

  a_refresh_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_refresh_due |-> cmd_op_valid && cmd_op_kind == SFU_KIND_REFRESH &&
      cmd_op_index == SFU_DESC_INDEX_BITS'(cmd_refresh_meter));

  a_refresh_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_refresh_due && !cmd_op_take |=> cmd_refresh_wait);

  a_refresh_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(cmd_refresh_due && !cmd_op_take) |=> !cmd_refresh_wait);

  a_refresh_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_refresh_run == (cmd_refresh_due && cmd_op_take));

  a_refresh_meter :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 cmd_refresh_meter == $past(
      cmd_refresh_meter
  ) + SFU_MTR_INDEX_BITS'($past(
      cmd_refresh_run
  )));

  a_refresh_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_refresh_drop == (cmd_refresh_tick && cmd_refresh_wait));

  a_refresh_drop_count :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 cmd_cnt_refresh_drop == $past(
      cmd_cnt_refresh_drop
  ) + 32'($past(
      cmd_refresh_drop
  )));

  // Queues: push and pop only where legal
  a_cmdq_push :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_doorbell |-> !cmd_cmdq_full);

  a_cmdq_pop :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_cmdq_pop |-> !cmd_cmdq_empty);

  a_ansq_push :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ansq_push |-> !cmd_ansq_full);

  a_ansq_pop :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ansq_pop |-> !cmd_ansq_empty);

  a_cplq_push :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_cplq_push |-> !cmd_cplq_full);

  a_cplq_pop :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_cpl_pop |-> !cmd_cplq_empty);

  a_doorbell_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_wr_en && wr_offset == OFS_DOORBELL && cmd_cmdq_full |-> !cmd_doorbell ##1
      s_axil_bvalid && s_axil_bresp == RESP_SLVERR && cmd_cnt_refused == $past(
      cmd_cnt_refused
  ) + 32'd1 && cmd_irq_error);

  // Byte strobes on a read-write register
  a_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_wr_en && wr_offset == OFS_DESC_CIR |=> cmd_desc_cir == strobe_merge(
      $past(cmd_desc_cir), $past(cmd_wr_data), $past(cmd_wr_strb)
  ));

  // Head registers read 0 while the queue is empty
  a_head_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_cplq_empty |-> {
      cmd_head_tag,
      cmd_head_opcode,
      cmd_head_status,
      cmd_head_stamp,
      cmd_head_packets,
      cmd_head_bytes,
      cmd_head_cfg,
      cmd_head_tc,
      cmd_head_tp
    } == '0);

  a_head_counts_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_head_opcode != SFU_OP_CTR_READ |-> {cmd_head_packets, cmd_head_bytes} == '0);

  a_head_meter_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_head_opcode != SFU_OP_MTR_READ |-> {cmd_head_cfg, cmd_head_tc, cmd_head_tp} == '0);

  // Global counts: each one a 64-bit count of its results, in step with the
  // model in every cycle despite the split carry
  for (genvar count = 0; count < COUNTS; count++) begin : g_count
    a_count_inc :
    assert property (@(posedge clk) disable iff (!rst_n)
      cmd_count_inc[count] == inc_expected[count]);

    a_count_model :
    assert property (@(posedge clk) disable iff (!rst_n)
      {cmd_count_high[count*HALF_BITS+:HALF_BITS], cmd_count_low[count*HALF_BITS+:HALF_BITS]} ==
        count_model[count]);

    // Meeting: a LO read in the cycle the count changes returns LO before the
    // change and latches HI before the change
    a_meet_cnt_lo_change :
    assert property (@(posedge clk) disable iff (!rst_n)
      lo_read[count] && cmd_count_inc[count] |=>
        cmd_count_held[count*HALF_BITS+:HALF_BITS] == $past(
        cmd_count_high[count*HALF_BITS+:HALF_BITS]
    ) ##1 s_axil_rdata == $past(
        cmd_count_low[count*HALF_BITS+:HALF_BITS], 2
    ));
  end

  // Interrupt
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 cmd_irq == $past(
      (!cmd_cplq_empty && cmd_irq_enable[0]) || (cmd_irq_error && cmd_irq_enable[1])
  ));

  // Meeting: a doorbell in the cycle an operation leaves a full queue is
  // refused, and the queue is left with 7 entries
  c_meet_doorbell_full :
  cover property (@(posedge clk) disable iff (!rst_n) doorbell_full) meet_doorbell_full_hits++;

  a_meet_doorbell_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    doorbell_full |-> !cmd_doorbell ##1 cmd_cmdq_level == CMDQ_LEVEL_BITS'(SFU_CMDQ_DEPTH - 1));

  // Meeting: a head register read in the cycle of a pop returns the old head
  c_meet_cpl_read_pop :
  cover property (@(posedge clk) disable iff (!rst_n) rd_head && cmd_cpl_pop)
    meet_cpl_read_pop_hits++;

  a_meet_cpl_read_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_head && cmd_cpl_pop |=> ##1 s_axil_rdata == $past(
      head_word, 2
  ) && s_axil_rresp == RESP_OKAY);

  // Meeting: a tick while a REFRESH waits is dropped and counted, and the
  // waiting one keeps its meter
  c_meet_refresh_drop :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_refresh_drop) meet_refresh_drop_hits++;

  a_meet_refresh_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_refresh_drop && !cmd_op_take |=> cmd_refresh_wait && $stable(
      cmd_refresh_meter
  ));

  // Meeting: a REFRESH and a software operation waiting in one idle cycle.
  // The REFRESH takes the slot and the operation waits for the next.
  c_meet_refresh_and_op :
  cover property (@(posedge clk) disable iff (!rst_n) both_waiting) meet_refresh_and_op_hits++;

  a_meet_refresh_and_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    both_waiting |-> cmd_op_kind == SFU_KIND_REFRESH && !cmd_issue_take ##1 cmd_issue_valid &&
      $stable(
      cmd_issue_tag
  ));

  // Meeting: a CNT_x_LO read in a cycle the count changes (checked above)
  c_meet_cnt_lo_change :
  cover property (@(posedge clk) disable iff (!rst_n) |(lo_read & cmd_count_inc))
    meet_cnt_lo_change_hits++;

  // Meeting: a write of 1 to the error bit in the cycle a new error sets it
  c_meet_w1c_error :
  cover property (@(posedge clk) disable iff (!rst_n) error_write && error_new)
    meet_w1c_error_hits++;

  a_meet_w1c_error :
  assert property (@(posedge clk) disable iff (!rst_n) error_write && error_new |=> cmd_irq_error);

`ifdef VERILATOR
  // In Verilator the action block of a cover property never runs, so there
  // the meeting counters are kept here from the same conditions.
  always @(posedge clk) begin
    if (rst_n && doorbell_full) begin
      meet_doorbell_full_hits <= meet_doorbell_full_hits + 1;
    end
    if (rst_n && rd_head && cmd_cpl_pop) begin
      meet_cpl_read_pop_hits <= meet_cpl_read_pop_hits + 1;
    end
    if (rst_n && cmd_refresh_drop) begin
      meet_refresh_drop_hits <= meet_refresh_drop_hits + 1;
    end
    if (rst_n && both_waiting) begin
      meet_refresh_and_op_hits <= meet_refresh_and_op_hits + 1;
    end
    if (rst_n && |(lo_read & cmd_count_inc)) begin
      meet_cnt_lo_change_hits <= meet_cnt_lo_change_hits + 1;
    end
    if (rst_n && error_write && error_new) begin
      meet_w1c_error_hits <= meet_w1c_error_hits + 1;
    end
  end
`endif

  // Other cover points
  c_answer_queued :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_ansq_push);

  c_owed_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    int'(cmd_owed) + int'(cmd_cplq_level) == SFU_CPLQ_DEPTH && cmd_issue_valid);

  c_slot_request :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_slot_req);

endmodule

bind dem_sfu_cmd dem_sfu_cmd_sva u_cmd_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .cmd_irq(cmd_irq),
    .cmd_wr_en(cmd_wr_en),
    .cmd_wr_word(cmd_wr_word),
    .cmd_wr_data(cmd_wr_data),
    .cmd_wr_strb(cmd_wr_strb),
    .cmd_ar_take(cmd_ar_take),
    .cmd_ar_word(cmd_ar_word),
    .cmd_rd_perform(u_regs.cmd_rd_perform),
    .cmd_init_done(cmd_init_done),
    .cmd_stamp(cmd_stamp),
    .cmd_in_idle(cmd_in_idle),
    .cmd_slot_req(cmd_slot_req),
    .cmd_op_valid(cmd_op_valid),
    .cmd_op_kind(cmd_op_kind),
    .cmd_op_tag(cmd_op_tag),
    .cmd_op_index(cmd_op_index),
    .cmd_op_clear(cmd_op_clear),
    .cmd_op_fill(cmd_op_fill),
    .cmd_op_cfg(cmd_op_cfg),
    .cmd_op_take(cmd_op_take),
    .cmd_cpl_valid(cmd_cpl_valid),
    .cmd_cpl_kind(cmd_cpl_kind),
    .cmd_cpl_tag(cmd_cpl_tag),
    .cmd_cpl_stamp(cmd_cpl_stamp),
    .cmd_out_valid(cmd_out_valid),
    .cmd_out_color(cmd_out_color),
    .cmd_out_metered(cmd_out_metered),
    .cmd_out_init(cmd_out_init),
    .cmd_desc_opcode(cmd_desc_opcode),
    .cmd_desc_index(cmd_desc_index),
    .cmd_desc_cir(cmd_desc_cir),
    .cmd_desc_pir(cmd_desc_pir),
    .cmd_desc_cbs(cmd_desc_cbs),
    .cmd_desc_pbs(cmd_desc_pbs),
    .cmd_push_bad(cmd_cmdq_push_data[CQ_BAD_BIT]),
    .cmd_push_badarg(cmd_cmdq_push_data[CQ_BADARG_BIT]),
    .cmd_doorbell(cmd_doorbell),
    .cmd_cmdq_pop(cmd_cmdq_pop),
    .cmd_cmdq_empty(cmd_cmdq_empty),
    .cmd_cmdq_full(cmd_cmdq_full),
    .cmd_cmdq_level(cmd_cmdq_level),
    .cmd_next_bad(cmd_next_bad),
    .cmd_next_status(cmd_next_status),
    .cmd_issue_valid(cmd_issue_valid),
    .cmd_issue_take(cmd_issue_take),
    .cmd_issue_kind(cmd_issue_kind),
    .cmd_issue_tag(cmd_issue_tag),
    .cmd_issue_index(cmd_issue_index),
    .cmd_issue_clear(cmd_issue_clear),
    .cmd_issue_fill(cmd_issue_fill),
    .cmd_issue_data(cmd_issue_data),
    .cmd_move(cmd_move),
    .cmd_answer(cmd_answer),
    .cmd_owed(cmd_owed),
    .cmd_refresh_tick(cmd_refresh_tick),
    .cmd_refresh_wait(cmd_refresh_wait),
    .cmd_refresh_due(cmd_refresh_due),
    .cmd_refresh_run(cmd_refresh_run),
    .cmd_refresh_drop(cmd_refresh_drop),
    .cmd_refresh_meter(cmd_refresh_meter),
    .cmd_ansq_push(cmd_ansq_push),
    .cmd_ansq_pop(cmd_ansq_pop),
    .cmd_ansq_empty(cmd_ansq_empty),
    .cmd_ansq_full(cmd_ansq_full),
    .cmd_ansq_level(cmd_ansq_level),
    .cmd_cplq_push(cmd_cplq_push),
    .cmd_cplq_push_tag(cmd_cplq_push_data[CP_TAG_LSB+:SFU_TAG_BITS]),
    .cmd_cplq_push_opcode(cmd_cplq_push_data[CP_OPCODE_LSB+:SFU_OPCODE_BITS]),
    .cmd_cplq_push_status(cmd_cplq_push_data[CP_STATUS_LSB+:SFU_STATUS_BITS]),
    .cmd_cplq_push_stamp(cmd_cplq_push_data[CP_STAMP_LSB+:SFU_STAMP_BITS]),
    .cmd_cpl_pop(cmd_cpl_pop),
    .cmd_cplq_empty(cmd_cplq_empty),
    .cmd_cplq_full(cmd_cplq_full),
    .cmd_cplq_level(cmd_cplq_level),
    .cmd_head_tag(u_regs.cmd_head_tag),
    .cmd_head_opcode(u_regs.cmd_head_opcode),
    .cmd_head_status(u_regs.cmd_head_status),
    .cmd_head_stamp(u_regs.cmd_head_stamp),
    .cmd_head_packets(u_regs.cmd_head_packets),
    .cmd_head_bytes(u_regs.cmd_head_bytes),
    .cmd_head_cfg(u_regs.cmd_head_cfg),
    .cmd_head_tc(u_regs.cmd_head_tc),
    .cmd_head_tp(u_regs.cmd_head_tp),
    .cmd_cnt_refused(u_regs.cmd_cnt_refused),
    .cmd_cnt_refresh_drop(u_regs.cmd_cnt_refresh_drop),
    .cmd_irq_error(u_regs.cmd_irq_error),
    .cmd_irq_enable(u_regs.cmd_irq_enable),
    .cmd_count_inc(u_regs.cmd_count_inc),
    .cmd_count_low(u_regs.cmd_count_low),
    .cmd_count_high({
      u_regs.g_count[3].u_count.count_high,
      u_regs.g_count[2].u_count.count_high,
      u_regs.g_count[1].u_count.count_high,
      u_regs.g_count[0].u_count.count_high
    }),
    .cmd_count_held(u_regs.cmd_count_held)
);
