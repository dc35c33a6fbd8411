// Command unit checker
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
    cmd_op_packets,
    cmd_op_bytes,
    cmd_op_cfg,
    cmd_op_take,
    cmd_cpl_valid,
    cmd_cpl_kind,
    cmd_cpl_tag,
    cmd_cpl_stamp,
    cmd_cpl_packets,
    cmd_cpl_bytes,
    cmd_cpl_cfg,
    cmd_cpl_tc,
    cmd_cpl_tp,
    cmd_out_valid,
    cmd_out_color,
    cmd_out_metered,
    cmd_out_init,
    cmd_desc_opcode,
    cmd_desc_tag,
    cmd_desc_index,
    cmd_desc_clear,
    cmd_desc_fill,
    cmd_desc_enable,
    cmd_desc_aware,
    cmd_desc_pkts_wide,
    cmd_desc_bytes_wide,
    cmd_desc_cir,
    cmd_desc_pir,
    cmd_desc_cbs,
    cmd_desc_pbs,
    cmd_push_bad,
    cmd_push_badarg,
    cmd_doorbell,
    cmd_cmdq_level,
    cmd_issue_valid,
    cmd_issue_take,
    cmd_issue_kind,
    cmd_issue_tag,
    cmd_issue_index,
    cmd_issue_clear,
    cmd_issue_fill,
    cmd_issue_data,
    cmd_move,
    cmd_owed,
    cmd_refresh_tick,
    cmd_ansq_push,
    cmd_ansq_full,
    cmd_ansq_level,
    cmd_cplq_push,
    cmd_cplq_push_tag,
    cmd_cplq_push_opcode,
    cmd_cplq_push_status,
    cmd_cplq_push_stamp,
    cmd_cplq_push_packets,
    cmd_cplq_push_bytes,
    cmd_cplq_push_cfg,
    cmd_cplq_push_tc,
    cmd_cplq_push_tp,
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
  localparam integer WIDE_BITS = 2 * DATA_BITS;
  localparam integer COUNTS = 4;
  localparam integer HALF_BITS = SFU_GLOBAL_CNT_BITS / 2;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_STATUS = 12'h010;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_IRQ_STATUS = 12'h018;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_IRQ_ENABLE = 12'h01C;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_CNT_FIRST = 12'h040;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_DESC_OP = 12'h100;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_DESC_INDEX = 12'h104;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_DESC_PKTS_LO = 12'h108;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_DESC_PKTS_HI = 12'h10C;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_DESC_BYTES_LO = 12'h110;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_DESC_BYTES_HI = 12'h114;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_DESC_CIR = 12'h118;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_DESC_PIR = 12'h11C;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_DESC_CBS = 12'h120;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_DESC_PBS = 12'h124;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_DOORBELL = 12'h180;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_CPL_INFO = 12'h200;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_CPL_TP_HI = 12'h238;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_CPL_POP = 12'h23C;
  localparam integer IRQ_ERROR_BIT = 1;
  localparam integer QUIET_CYCLES = SFU_SLOT_GAP - 1;

  // Longest gap between two REFRESHes of one meter, and from the end of init
  // to a meter's first, with an idle input cycle in every P cycles
  localparam longint VISIT_MAX =
      (longint'(SFU_MTR_ENTRIES) + 64'd1) * longint'(SFU_REFRESH_PERIOD) - 64'd1;

  // From the cycle an operation is taken to its write cycle
  localparam integer CPL_CYCLES = SFU_STAGE_W + 1;

  // Read-write registers with byte strobes: IRQ_ENABLE, then the ten
  // descriptor words in address order
  localparam integer RW_REGS = 11;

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
  input logic [SFU_PKT_BITS-1:0] cmd_op_packets;
  input logic [SFU_BYTE_BITS-1:0] cmd_op_bytes;
  input logic [SFU_CFG_BITS-1:0] cmd_op_cfg;
  input logic cmd_op_take;
  input logic cmd_cpl_valid;
  input logic [SFU_KIND_BITS-1:0] cmd_cpl_kind;
  input logic [SFU_TAG_BITS-1:0] cmd_cpl_tag;
  input logic [SFU_STAMP_BITS-1:0] cmd_cpl_stamp;
  input logic [SFU_PKT_BITS-1:0] cmd_cpl_packets;
  input logic [SFU_BYTE_BITS-1:0] cmd_cpl_bytes;
  input logic [SFU_CFG_BITS-1:0] cmd_cpl_cfg;
  input logic [SFU_TOKEN_BITS-1:0] cmd_cpl_tc;
  input logic [SFU_TOKEN_BITS-1:0] cmd_cpl_tp;
  input logic cmd_out_valid;
  input logic [SFU_COLOR_BITS-1:0] cmd_out_color;
  input logic cmd_out_metered;
  input logic cmd_out_init;
  input logic [SFU_OPCODE_BITS-1:0] cmd_desc_opcode;
  input logic [SFU_TAG_BITS-1:0] cmd_desc_tag;
  input logic [SFU_DESC_INDEX_BITS-1:0] cmd_desc_index;
  input logic cmd_desc_clear;
  input logic cmd_desc_fill;
  input logic cmd_desc_enable;
  input logic cmd_desc_aware;
  input logic [WIDE_BITS-1:0] cmd_desc_pkts_wide;
  input logic [WIDE_BITS-1:0] cmd_desc_bytes_wide;
  input logic [DATA_BITS-1:0] cmd_desc_cir;
  input logic [DATA_BITS-1:0] cmd_desc_pir;
  input logic [DATA_BITS-1:0] cmd_desc_cbs;
  input logic [DATA_BITS-1:0] cmd_desc_pbs;
  input logic cmd_push_bad;
  input logic cmd_push_badarg;
  input logic cmd_doorbell;
  input logic [CMDQ_LEVEL_BITS-1:0] cmd_cmdq_level;
  input logic cmd_issue_valid;
  input logic cmd_issue_take;
  input logic [SFU_KIND_BITS-1:0] cmd_issue_kind;
  input logic [SFU_TAG_BITS-1:0] cmd_issue_tag;
  input logic [INDEX_BITS-1:0] cmd_issue_index;
  input logic cmd_issue_clear;
  input logic cmd_issue_fill;
  input logic [OP_DATA_BITS-1:0] cmd_issue_data;
  input logic cmd_move;
  input logic [CPLQ_LEVEL_BITS-1:0] cmd_owed;
  input logic cmd_refresh_tick;
  input logic cmd_ansq_push;
  input logic cmd_ansq_full;
  input logic [CPLQ_LEVEL_BITS-1:0] cmd_ansq_level;
  input logic cmd_cplq_push;
  input logic [SFU_TAG_BITS-1:0] cmd_cplq_push_tag;
  input logic [SFU_OPCODE_BITS-1:0] cmd_cplq_push_opcode;
  input logic [SFU_STATUS_BITS-1:0] cmd_cplq_push_status;
  input logic [SFU_STAMP_BITS-1:0] cmd_cplq_push_stamp;
  input logic [SFU_PKT_BITS-1:0] cmd_cplq_push_packets;
  input logic [SFU_BYTE_BITS-1:0] cmd_cplq_push_bytes;
  input logic [SFU_CFG_BITS-1:0] cmd_cplq_push_cfg;
  input logic [SFU_TOKEN_BITS-1:0] cmd_cplq_push_tc;
  input logic [SFU_TOKEN_BITS-1:0] cmd_cplq_push_tp;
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

  // An operation as queued by a doorbell, with the status its checks give
  typedef struct packed {
    logic [SFU_OPCODE_BITS-1:0] opcode;
    logic [SFU_TAG_BITS-1:0] tag;
    logic [SFU_DESC_INDEX_BITS-1:0] index;
    logic clear;
    logic fill;
    logic [SFU_PKT_BITS-1:0] packets;
    logic [SFU_BYTE_BITS-1:0] bytes;
    logic [SFU_CFG_BITS-1:0] cfg;
    logic [SFU_STATUS_BITS-1:0] status;
  } op_t;

  // A completion, with zero in every field that does not apply
  typedef struct packed {
    logic [SFU_TAG_BITS-1:0] tag;
    logic [SFU_OPCODE_BITS-1:0] opcode;
    logic [SFU_STATUS_BITS-1:0] status;
    logic [SFU_STAMP_BITS-1:0] stamp;
    logic [SFU_PKT_BITS-1:0] packets;
    logic [SFU_BYTE_BITS-1:0] bytes;
    logic [SFU_CFG_BITS-1:0] cfg;
    logic [SFU_TOKEN_BITS-1:0] tc;
    logic [SFU_TOKEN_BITS-1:0] tp;
  } cpl_t;

  // A software operation on its way from its slot to its write cycle
  typedef struct packed {
    logic valid;
    logic [SFU_TAG_BITS-1:0] tag;
    logic [SFU_KIND_BITS-1:0] kind;
    logic [SFU_STAMP_BITS-1:0] stamp;
  } taken_t;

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
  logic [SFU_CFG_BITS-1:0] desc_cfg;
  op_t desc_op;
  logic doorbell_full;
  logic error_write;
  logic error_new;
  logic both_waiting;
  logic rd_head;
  logic [DATA_BITS-1:0] head_word;
  logic [DATA_BITS-1:0] status_word;
  logic [2*DATA_BITS-1:0] packets_wide;
  logic [2*DATA_BITS-1:0] bytes_wide;
  logic [2*DATA_BITS-1:0] tc_wide;
  logic [2*DATA_BITS-1:0] tp_wide;
  logic [RW_REGS-1:0][DATA_BITS-1:0] rw_words;
  logic [RW_REGS-1:0][DATA_BITS-1:0] rw_model;
  logic [RW_REGS-1:0] rw_written;

  // Operations accepted by a doorbell and not yet popped from the completion
  // queue, packets in a row, cycles the waiting REFRESH has waited, and the
  // idle-cycle supply that the refresh bound needs
  int unsigned outstanding;
  int unsigned starved;
  int unsigned wait_age;
  logic supply_held;
  logic [SFU_STAMP_BITS-1:0] init_stamp;
  logic [SFU_STAMP_BITS-1:0] init_stamp_now;
  logic [SFU_STAMP_BITS-1:0] visit_stamp[SFU_MTR_ENTRIES];
  logic [SFU_STAMP_BITS-1:0] visit_gap;
  logic init_done_past;

  // Model of the queues, the issue register and the refresh walk
  op_t model_cmdq[SFU_CMDQ_DEPTH];
  op_t model_cmdq_next[SFU_CMDQ_DEPTH];
  int unsigned model_cmdq_count;
  int unsigned model_cmdq_count_next;
  logic model_issue_valid;
  // Only operations that passed their checks enter the issue register, so
  // its status field is never read.
  /* verilator lint_off UNUSEDSIGNAL */
  op_t model_issue;
  /* verilator lint_on UNUSEDSIGNAL */
  taken_t model_taken[CPL_CYCLES];
  cpl_t model_ansq[SFU_CPLQ_DEPTH];
  cpl_t model_ansq_next[SFU_CPLQ_DEPTH];
  int unsigned model_ansq_count;
  int unsigned model_ansq_count_next;
  cpl_t model_cplq[SFU_CPLQ_DEPTH];
  cpl_t model_cplq_next[SFU_CPLQ_DEPTH];
  int unsigned model_cplq_count;
  int unsigned model_cplq_count_next;
  logic model_wait;
  int unsigned model_refreshes;
  int unsigned model_dropped;
  int unsigned model_refused;
  logic model_error;

  // Model events of this cycle
  logic doorbell_write;
  logic pop_write;
  logic model_full;
  logic model_refuse;
  logic refresh_due;
  logic refresh_drop;
  logic refresh_run;
  logic [SFU_MTR_INDEX_BITS-1:0] refresh_meter;
  logic issue_take;
  int unsigned model_in_flight;
  logic model_room;
  logic model_move;
  op_t model_head;
  logic model_answer;
  cpl_t answer_cpl;
  taken_t slot_done;
  cpl_t slot_cpl;
  logic model_push;
  cpl_t push_cpl;
  logic answer_waits;
  cpl_t head_cpl;

  function automatic logic [DATA_BITS-1:0] strobe_merge(
      logic [DATA_BITS-1:0] old_word, logic [DATA_BITS-1:0] data, logic [STRB_BITS-1:0] strobes);
    for (int lane = 0; lane < STRB_BITS; lane++) begin
      if (strobes[lane]) begin
        old_word[lane*8+:8] = data[lane*8+:8];
      end
    end
    return old_word;
  endfunction

  function automatic logic [DEM_AXI_ADDR_BITS-1:0] rw_offset(int register);
    case (register)
      0: rw_offset = OFS_IRQ_ENABLE;
      1: rw_offset = OFS_DESC_OP;
      2: rw_offset = OFS_DESC_INDEX;
      3: rw_offset = OFS_DESC_PKTS_LO;
      4: rw_offset = OFS_DESC_PKTS_HI;
      5: rw_offset = OFS_DESC_BYTES_LO;
      6: rw_offset = OFS_DESC_BYTES_HI;
      7: rw_offset = OFS_DESC_CIR;
      8: rw_offset = OFS_DESC_PIR;
      9: rw_offset = OFS_DESC_CBS;
      default: rw_offset = OFS_DESC_PBS;
    endcase
  endfunction

  // Bits that a read-write register holds
  function automatic logic [DATA_BITS-1:0] rw_mask(int register);
    case (register)
      0: rw_mask = 32'h0000_0003;
      1: rw_mask = 32'hFFFF_000F;
      2: rw_mask = 32'h000F_FFFF;
      default: rw_mask = 32'hFFFF_FFFF;
    endcase
  endfunction

  // Completion of an operation with the fields that apply to its opcode
  function automatic cpl_t applied(cpl_t entry);
    if (entry.opcode != SFU_OP_CTR_READ) begin
      entry.packets = '0;
      entry.bytes   = '0;
    end
    if (entry.opcode != SFU_OP_MTR_READ) begin
      entry.cfg = '0;
      entry.tc  = '0;
      entry.tp  = '0;
    end
    return entry;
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

  // Software operations taken by the unit and not yet completed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= 0;
    end else begin
      in_flight <= in_flight + int'(cmd_issue_take) - int'(cmd_cpl_valid);
    end
  end

  // Refresh supply. The supply holds until a run of P packets, which may
  // delay a REFRESH past the next tick.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starved <= 0;
      wait_age <= 0;
      supply_held <= 1'b1;
      init_done_past <= 1'b0;
    end else begin
      starved <= cmd_in_idle ? 0 : starved + 1;
      if (!model_wait && tick_expected) begin
        wait_age <= 1;
      end else if (model_wait) begin
        wait_age <= wait_age + 1;
      end
      if (!cmd_in_idle && starved + 1 >= SFU_REFRESH_PERIOD) begin
        supply_held <= 1'b0;
      end
      init_done_past <= cmd_init_done;
    end
  end

  // Stamp of each meter's last REFRESH. The walk starts at meter 0 after
  // every reset, so a meter has had one since the reset once the walk has
  // passed it, and the first gap counts from the end of init.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_stamp <= '0;
    end else if (cmd_init_done && !init_done_past) begin
      init_stamp <= cmd_stamp;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && refresh_run) begin
      visit_stamp[refresh_meter] <= cmd_stamp;
    end
  end

  assign init_stamp_now = (cmd_init_done && !init_done_past) ? cmd_stamp : init_stamp;
  assign visit_gap = cmd_stamp -
      ((model_refreshes >= SFU_MTR_ENTRIES) ? visit_stamp[refresh_meter] : init_stamp_now);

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

  // Read-write registers as the register map lays them out
  always_comb begin
    rw_words[0] = DATA_BITS'(cmd_irq_enable);
    rw_words[1] = {cmd_desc_tag, 12'h000, cmd_desc_opcode};
    rw_words[2] = {
      12'h000, cmd_desc_aware, cmd_desc_enable, cmd_desc_fill, cmd_desc_clear, cmd_desc_index
    };
    rw_words[3] = cmd_desc_pkts_wide[DATA_BITS-1:0];
    rw_words[4] = cmd_desc_pkts_wide[WIDE_BITS-1:DATA_BITS];
    rw_words[5] = cmd_desc_bytes_wide[DATA_BITS-1:0];
    rw_words[6] = cmd_desc_bytes_wide[WIDE_BITS-1:DATA_BITS];
    rw_words[7] = cmd_desc_cir;
    rw_words[8] = cmd_desc_pir;
    rw_words[9] = cmd_desc_cbs;
    rw_words[10] = cmd_desc_pbs;
  end

  // Read-write registers as the writes leave them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rw_model   <= '0;
      rw_written <= '0;
    end else begin
      for (int register = 0; register < RW_REGS; register++) begin
        rw_written[register] <= cmd_wr_en && wr_offset == rw_offset(register);
        if (cmd_wr_en && wr_offset == rw_offset(register)) begin
          rw_model[register] <= strobe_merge(rw_model[register], cmd_wr_data, cmd_wr_strb) &
              rw_mask(register);
        end
      end
    end
  end

  // Refresh tick and argument checks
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

    desc_cfg = '0;
    desc_cfg[SFU_CFG_CIR_LSB+:SFU_RATE_BITS] = cmd_desc_cir[SFU_RATE_BITS-1:0];
    desc_cfg[SFU_CFG_PIR_LSB+:SFU_RATE_BITS] = cmd_desc_pir[SFU_RATE_BITS-1:0];
    desc_cfg[SFU_CFG_CBS_LSB+:SFU_BURST_BITS] = cmd_desc_cbs[SFU_BURST_BITS-1:0];
    desc_cfg[SFU_CFG_PBS_LSB+:SFU_BURST_BITS] = cmd_desc_pbs[SFU_BURST_BITS-1:0];
    desc_cfg[SFU_CFG_ENABLE_BIT] = cmd_desc_enable;
    desc_cfg[SFU_CFG_AWARE_BIT] = cmd_desc_aware;

    desc_op.opcode = cmd_desc_opcode;
    desc_op.tag = cmd_desc_tag;
    desc_op.index = cmd_desc_index;
    desc_op.clear = cmd_desc_clear;
    desc_op.fill = cmd_desc_fill;
    desc_op.packets = cmd_desc_pkts_wide[SFU_PKT_BITS-1:0];
    desc_op.bytes = cmd_desc_bytes_wide[SFU_BYTE_BITS-1:0];
    desc_op.cfg = desc_cfg;
    desc_op.status = desc_status;
  end

  // Model events. A doorbell is refused on a queue that is full at the start
  // of the cycle. A REFRESH takes the first idle input cycle once due, and a
  // software operation the first one with no REFRESH due. The queue head
  // leaves once init is done, the issue register is free or emptied in this
  // cycle and the completion queue has room for every completion owed.
  always_comb begin
    doorbell_write = cmd_wr_en && wr_offset == OFS_DOORBELL;
    pop_write = cmd_wr_en && wr_offset == OFS_CPL_POP;
    model_full = model_cmdq_count == SFU_CMDQ_DEPTH;
    model_refuse = doorbell_write && model_full;

    refresh_due = tick_expected || model_wait;
    refresh_drop = tick_expected && model_wait;
    refresh_run = refresh_due && cmd_in_idle;
    refresh_meter = SFU_MTR_INDEX_BITS'(model_refreshes % SFU_MTR_ENTRIES);
    issue_take = model_issue_valid && !refresh_due && cmd_in_idle;

    model_in_flight = 0;
    for (int stage = 0; stage < CPL_CYCLES; stage++) begin
      model_in_flight += int'(model_taken[stage].valid);
    end
    model_room = model_cplq_count + int'(model_issue_valid) + model_in_flight + model_ansq_count <
        SFU_CPLQ_DEPTH;
    model_move = model_cmdq_count != 0 && cmd_init_done && model_room &&
        (!model_issue_valid || issue_take);
    model_head = model_cmdq[0];
    model_answer = model_move && model_head.status != SFU_ST_OK;

    answer_cpl = '0;
    answer_cpl.tag = model_head.tag;
    answer_cpl.opcode = model_head.opcode;
    answer_cpl.status = model_head.status;

    slot_done = model_taken[CPL_CYCLES-1];
    slot_cpl = '0;
    slot_cpl.tag = slot_done.tag;
    slot_cpl.opcode = SFU_OPCODE_BITS'(slot_done.kind);
    slot_cpl.status = SFU_ST_OK;
    slot_cpl.stamp = slot_done.stamp;
    slot_cpl.packets = cmd_cpl_packets;
    slot_cpl.bytes = cmd_cpl_bytes;
    slot_cpl.cfg = cmd_cpl_cfg;
    slot_cpl.tc = cmd_cpl_tc;
    slot_cpl.tp = cmd_cpl_tp;
    slot_cpl = applied(slot_cpl);

    // A slot's completion enters at once, and answers in order at the edges
    // that have none
    model_push = slot_done.valid || model_ansq_count != 0 || model_answer;
    answer_waits = model_answer && (slot_done.valid || model_ansq_count != 0);
    push_cpl = slot_done.valid ? slot_cpl : (model_ansq_count != 0) ? model_ansq[0] : answer_cpl;

    model_ansq_next = model_ansq;
    model_ansq_count_next = model_ansq_count;
    if (!slot_done.valid && model_ansq_count != 0) begin
      for (int entry = 0; entry < SFU_CPLQ_DEPTH - 1; entry++) begin
        model_ansq_next[entry] = model_ansq_next[entry+1];
      end
      model_ansq_count_next--;
    end
    if (answer_waits && model_ansq_count_next < SFU_CPLQ_DEPTH) begin
      model_ansq_next[model_ansq_count_next] = answer_cpl;
      model_ansq_count_next++;
    end

    model_cplq_next = model_cplq;
    model_cplq_count_next = model_cplq_count;
    if (pop_write && model_cplq_count != 0) begin
      for (int entry = 0; entry < SFU_CPLQ_DEPTH - 1; entry++) begin
        model_cplq_next[entry] = model_cplq_next[entry+1];
      end
      model_cplq_count_next--;
    end
    if (model_push && model_cplq_count_next < SFU_CPLQ_DEPTH) begin
      model_cplq_next[model_cplq_count_next] = push_cpl;
      model_cplq_count_next++;
    end

    model_cmdq_next = model_cmdq;
    model_cmdq_count_next = model_cmdq_count;
    if (model_move) begin
      for (int entry = 0; entry < SFU_CMDQ_DEPTH - 1; entry++) begin
        model_cmdq_next[entry] = model_cmdq_next[entry+1];
      end
      model_cmdq_count_next--;
    end
    if (doorbell_write && !model_full) begin
      model_cmdq_next[model_cmdq_count_next] = desc_op;
      model_cmdq_count_next++;
    end

    head_cpl = (model_cplq_count != 0) ? model_cplq[0] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_cmdq_count  <= 0;
      model_issue_valid <= 1'b0;
      model_ansq_count  <= 0;
      model_cplq_count  <= 0;
      for (int stage = 0; stage < CPL_CYCLES; stage++) begin
        model_taken[stage] <= '0;
      end
      model_wait <= 1'b0;
      model_refreshes <= 0;
      model_dropped <= 0;
      model_refused <= 0;
      model_error <= 1'b0;
    end else begin
      model_cmdq <= model_cmdq_next;
      model_cmdq_count <= model_cmdq_count_next;
      model_ansq <= model_ansq_next;
      model_ansq_count <= model_ansq_count_next;
      model_cplq <= model_cplq_next;
      model_cplq_count <= model_cplq_count_next;

      if (model_move) begin
        model_issue_valid <= model_head.status == SFU_ST_OK;
        model_issue <= model_head;
      end else if (issue_take) begin
        model_issue_valid <= 1'b0;
      end

      model_taken[0].valid <= issue_take;
      model_taken[0].tag   <= model_issue.tag;
      model_taken[0].kind  <= SFU_KIND_BITS'(model_issue.opcode);
      model_taken[0].stamp <= cmd_stamp;
      for (int stage = 1; stage < CPL_CYCLES; stage++) begin
        model_taken[stage] <= model_taken[stage-1];
      end

      model_wait <= refresh_due && !cmd_in_idle;
      model_refreshes <= model_refreshes + int'(refresh_run);
      model_dropped <= model_dropped + int'(refresh_drop);
      model_refused <= model_refused + int'(model_refuse);
      if (model_refuse || model_answer) begin
        model_error <= 1'b1;
      end else if (error_write) begin
        model_error <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(doorbell_write && !model_full) -
          int'(pop_write && model_cplq_count != 0);
    end
  end

  // Meeting requests
  assign doorbell_full = doorbell_write && model_full && model_move;
  assign error_write = cmd_wr_en && wr_offset == OFS_IRQ_STATUS && cmd_wr_strb[0] &&
      cmd_wr_data[IRQ_ERROR_BIT];
  assign error_new = model_answer || model_refuse;
  assign both_waiting = refresh_due && model_issue_valid && cmd_in_idle;

  // Completion head and STATUS words in the layout of the register map
  always_comb begin
    packets_wide = '0;
    packets_wide[SFU_PKT_BITS-1:0] = cmd_head_packets;
    bytes_wide = '0;
    bytes_wide[SFU_BYTE_BITS-1:0] = cmd_head_bytes;
    tc_wide = '0;
    tc_wide[SFU_TOKEN_BITS-1:0] = cmd_head_tc;
    tp_wide = '0;
    tp_wide[SFU_TOKEN_BITS-1:0] = cmd_head_tp;

    status_word = '0;
    status_word[0] = cmd_init_done;
    status_word[1] = refresh_due;
    status_word[31:16] = 16'(refresh_meter);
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
                !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid)
        else $error("command unit output active in reset");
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
  ))
  else $error("command unit control output unknown");

  a_offer_known :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_op_valid |-> !$isunknown(
      {cmd_op_kind, cmd_op_index, cmd_op_tag, cmd_op_clear, cmd_op_fill}
  ))
  else $error("offered operation unknown");

  // Slot requests: pacing, work, and the exact rule
  a_slot_pacing :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_slot_req |-> event_age >= QUIET_CYCLES)
  else $error("slot request %0d cycles after the last request or idle cycle", $sampled(event_age));

  a_slot_needs_work :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd_op_valid |=> !cmd_slot_req)
  else $error("slot request with no operation offered in the cycle before");

  a_slot_rule :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_slot_req == slot_expected)
  else
    $error(
        "slot request %0d where the rule gives %0d", $sampled(cmd_slot_req), $sampled(slot_expected)
    );

  a_slot_injectable :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_slot_req |-> $past(
      refresh_due || (model_issue_valid && cmd_init_done &&
      model_cplq_count + model_in_flight + model_ansq_count + 1 <= SFU_CPLQ_DEPTH)
  ))
  else $error("slot request without a due REFRESH or an issued operation with its entry reserved");

  // Nothing lost or repeated: every accepted doorbell is queued, issued, in
  // flight, answered or completed until its completion is popped
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    outstanding == model_cmdq_count + int'(cmd_owed) + int'(cmd_cplq_level))
  else
    $error(
        "%0d operations outstanding, %0d queued, %0d owed and %0d completed",
        $sampled(
            outstanding
        ),
        $sampled(
            model_cmdq_count
        ),
        $sampled(
            cmd_owed
        ),
        $sampled(
            cmd_cplq_level
        )
    );

  // Reservations: never more than the completion queue holds, never below
  // zero, and exactly the issue register, the operations in flight and the
  // answers waiting
  a_owed_limit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(cmd_owed) <= SFU_CPLQ_DEPTH)
  else $error("%0d completions owed", $sampled(cmd_owed));

  a_owed_total :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(cmd_owed) + int'(cmd_cplq_level) <= SFU_CPLQ_DEPTH)
  else $error("%0d completions owed with %0d queued", $sampled(cmd_owed), $sampled(cmd_cplq_level));

  a_owed_floor :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_cplq_push |-> cmd_owed != '0 || cmd_move)
  else $error("completion pushed with none owed");

  a_owed_parts :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(cmd_owed) == int'(cmd_issue_valid) + int'(in_flight) + int'(cmd_ansq_level))
  else
    $error(
        "%0d completions owed, %0d issued, %0d in flight and %0d answers waiting",
        $sampled(
            cmd_owed
        ),
        $sampled(
            cmd_issue_valid
        ),
        $sampled(
            in_flight
        ),
        $sampled(
            cmd_ansq_level
        )
    );

  a_in_flight_limit :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= SFU_CPLQ_DEPTH)
  else $error("%0d operations in flight", $sampled(in_flight));

  a_move_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_move |-> int'(cmd_owed) + int'(cmd_cplq_level) < SFU_CPLQ_DEPTH && cmd_init_done)
  else $error("queue head left without a free completion entry or before init");

  // Descriptor checks made at the doorbell
  a_desc_checks :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_doorbell |-> cmd_push_bad == (desc_status != SFU_ST_OK) &&
      cmd_push_badarg == (desc_status == SFU_ST_BADARG))
  else
    $error(
        "doorbell of opcode %0d queued with bad %0d, badarg %0d where status %0d is due",
        $sampled(
            cmd_desc_opcode
        ),
        $sampled(
            cmd_push_bad
        ),
        $sampled(
            cmd_push_badarg
        ),
        $sampled(
            desc_status
        )
    );

  // Command queue: a doorbell queues the staged descriptor unless the queue
  // is full, and the head leaves by the placement rule
  a_cmdq_level :
  assert property (@(posedge clk) disable iff (!rst_n) int'(cmd_cmdq_level) == model_cmdq_count)
  else
    $error(
        "command queue holds %0d operations, %0d due",
        $sampled(
            cmd_cmdq_level
        ),
        $sampled(
            model_cmdq_count
        )
    );

  a_doorbell_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    doorbell_write && model_full |=> s_axil_bvalid && s_axil_bresp == RESP_SLVERR &&
      int'(cmd_cmdq_level) == $past(
      model_cmdq_count
  ) - int'($past(
      model_move
  )) && cmd_cnt_refused == $past(
      cmd_cnt_refused
  ) + 32'd1 && cmd_irq_error)
  else $error("doorbell on a full command queue not refused");

  // Issue register: its operation is offered whenever no REFRESH is due, in
  // doorbell order, and takes the first idle input cycle with none due
  a_issue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    model_issue_valid && !refresh_due |-> cmd_op_valid &&
      cmd_op_kind == SFU_KIND_BITS'(model_issue.opcode) && cmd_op_tag == model_issue.tag &&
      cmd_op_index == model_issue.index &&
      (cmd_op_kind != SFU_KIND_CTR_READ || cmd_op_clear == model_issue.clear) &&
      (cmd_op_kind != SFU_KIND_CTR_WRITE ||
       (cmd_op_packets == model_issue.packets && cmd_op_bytes == model_issue.bytes)) &&
      (cmd_op_kind != SFU_KIND_MTR_SET ||
       (cmd_op_fill == model_issue.fill && cmd_op_cfg == model_issue.cfg)))
  else
    $error(
        "offer of kind %0d tag %0h where the next operation is opcode %0d tag %0h",
        $sampled(
            cmd_op_kind
        ),
        $sampled(
            cmd_op_tag
        ),
        $sampled(
            model_issue.opcode
        ),
        $sampled(
            model_issue.tag
        )
    );

  a_issue_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cmd_op_take && cmd_op_kind != SFU_KIND_REFRESH) == issue_take)
  else
    $error(
        "software operation taken %0d where the placement rule gives %0d",
        $sampled(
            cmd_op_take && cmd_op_kind != SFU_KIND_REFRESH
        ),
        $sampled(
            issue_take
        )
    );

  a_no_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
    !refresh_due && !model_issue_valid |-> !cmd_op_valid)
  else $error("operation offered with no REFRESH due and none issued");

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
  ))
  else $error("issue register changed before its operation was taken");

  a_issue_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_issue_valid |-> cmd_issue_kind >= SFU_KIND_CTR_READ && cmd_issue_kind <= SFU_KIND_MTR_READ)
  else $error("issue register holds kind %0d", $sampled(cmd_issue_kind));

  a_issue_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_issue_valid |-> int'(cmd_issue_index) < ((cmd_issue_kind <= SFU_KIND_CTR_WRITE) ?
      SFU_CTR_ENTRIES : SFU_MTR_ENTRIES))
  else $error("issue register holds index %0d out of range", $sampled(cmd_issue_index));

  a_issue_set_rates :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_op_valid && cmd_op_kind == SFU_KIND_MTR_SET |-> cmd_op_cfg[SFU_CFG_PIR_LSB+:SFU_RATE_BITS] >=
      cmd_op_cfg[SFU_CFG_CIR_LSB+:SFU_RATE_BITS])
  else $error("MTR_SET offered with PIR below CIR");

  a_issue_set_bursts :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_op_valid && cmd_op_kind == SFU_KIND_MTR_SET |->
      int'(cmd_op_cfg[SFU_CFG_CBS_LSB+:SFU_BURST_BITS]) <= SFU_BURST_MAX &&
      int'(cmd_op_cfg[SFU_CFG_PBS_LSB+:SFU_BURST_BITS]) <= SFU_BURST_MAX)
  else $error("MTR_SET offered with a burst above the largest");

  a_issue_free_move :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_move |-> !cmd_issue_valid || cmd_issue_take)
  else $error("queue head moved onto an operation still in the issue register");

  a_no_offer_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd_init_done |-> !cmd_op_valid)
  else $error("operation offered before init is done");

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_op_take |-> cmd_op_valid)
  else $error("slot taken with no operation offered");

  // Refresh walk: the k-th REFRESH touches meter k mod M, takes the first
  // idle input cycle once due, and one falling due while another waits is
  // dropped and never runs
  a_tick_rule :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_refresh_tick == tick_expected)
  else $error("refresh tick %0d at stamp %0d", $sampled(cmd_refresh_tick), $sampled(cmd_stamp));

  a_refresh_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cmd_op_valid && cmd_op_kind == SFU_KIND_REFRESH) == refresh_due &&
      (!refresh_due || cmd_op_index == SFU_DESC_INDEX_BITS'(refresh_meter)))
  else
    $error(
        "REFRESH offer %0d of meter %0d where due %0d of meter %0d",
        $sampled(
            cmd_op_valid && cmd_op_kind == SFU_KIND_REFRESH
        ),
        $sampled(
            cmd_op_index
        ),
        $sampled(
            refresh_due
        ),
        $sampled(
            refresh_meter
        )
    );

  a_refresh_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    refresh_due && cmd_in_idle |-> cmd_op_take && cmd_op_kind == SFU_KIND_REFRESH)
  else
    $error("idle input cycle not taken by the due REFRESH of meter %0d", $sampled(refresh_meter));

  // A REFRESH waits only through packets, so it is dropped only after P
  // cycles without an idle input cycle
  a_refresh_wait_starved :
  assert property (@(posedge clk) disable iff (!rst_n) model_wait |-> wait_age <= starved)
  else
    $error(
        "REFRESH waited %0d cycles across an idle input cycle %0d cycles ago",
        $sampled(
            wait_age
        ),
        $sampled(
            starved
        )
    );

  a_refresh_drop_starved :
  assert property (@(posedge clk) disable iff (!rst_n)
    refresh_drop |-> starved >= SFU_REFRESH_PERIOD)
  else $error("REFRESH dropped after an idle input cycle %0d cycles ago", $sampled(starved));

  // With an idle input cycle in every P cycles nothing is dropped and every
  // meter is refreshed within (M + 1) x P - 1 cycles
  a_refresh_supplied :
  assert property (@(posedge clk) disable iff (!rst_n)
    supply_held |-> !refresh_drop && (!model_wait || wait_age < SFU_REFRESH_PERIOD))
  else $error("REFRESH dropped or late with an idle input cycle in every period");

  a_refresh_visit :
  assert property (@(posedge clk) disable iff (!rst_n)
    supply_held && refresh_run |-> longint'(visit_gap) <= VISIT_MAX)
  else
    $error(
        "meter %0d refreshed %0d cycles after its last REFRESH",
        $sampled(
            refresh_meter
        ),
        $sampled(
            visit_gap
        )
    );

  a_refresh_drop_count :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_cnt_refresh_drop == model_dropped)
  else
    $error(
        "CNT_REFRESH_DROP %0d, %0d REFRESHes dropped",
        $sampled(
            cmd_cnt_refresh_drop
        ),
        $sampled(
            model_dropped
        )
    );

  a_refresh_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_rd_perform && rd_offset == OFS_STATUS |-> ##2 s_axil_rdata == $past(
      status_word, 2
  ))
  else $error("STATUS read %h against the refresh walk", $sampled(s_axil_rdata));

  // Completions: one per taken operation in its write cycle, as the pipeline
  // hands it over, and one per failed descriptor
  a_cpl_handover :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_cpl_valid == slot_done.valid && (!slot_done.valid || (cmd_cpl_tag == slot_done.tag &&
      cmd_cpl_kind == slot_done.kind && cmd_cpl_stamp == slot_done.stamp)))
  else
    $error(
        "completion %0d of tag %0h stamp %0d where %0d of tag %0h stamp %0d is due",
        $sampled(
            cmd_cpl_valid
        ),
        $sampled(
            cmd_cpl_tag
        ),
        $sampled(
            cmd_cpl_stamp
        ),
        $sampled(
            slot_done.valid
        ),
        $sampled(
            slot_done.tag
        ),
        $sampled(
            slot_done.stamp
        )
    );

  a_cpl_push :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_cplq_push == model_push)
  else
    $error("completion push %0d where %0d is due", $sampled(cmd_cplq_push), $sampled(model_push));

  a_cpl_push_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_done.valid |-> cmd_cplq_push_tag == slot_cpl.tag &&
      cmd_cplq_push_opcode == slot_cpl.opcode && cmd_cplq_push_status == SFU_ST_OK &&
      cmd_cplq_push_stamp == slot_cpl.stamp &&
      (slot_cpl.opcode != SFU_OP_CTR_READ ||
       (cmd_cplq_push_packets == slot_cpl.packets && cmd_cplq_push_bytes == slot_cpl.bytes)) &&
      (slot_cpl.opcode != SFU_OP_MTR_READ || (cmd_cplq_push_cfg == slot_cpl.cfg &&
       cmd_cplq_push_tc == slot_cpl.tc && cmd_cplq_push_tp == slot_cpl.tp)))
  else
    $error(
        "completion of tag %0h opcode %0d pushed other than handed over",
        $sampled(
            slot_cpl.tag
        ),
        $sampled(
            slot_cpl.opcode
        )
    );

  a_cpl_push_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    model_push && !slot_done.valid |-> cmd_cplq_push_tag == push_cpl.tag &&
      cmd_cplq_push_opcode == push_cpl.opcode && cmd_cplq_push_status == push_cpl.status &&
      cmd_cplq_push_stamp == '0)
  else
    $error(
        "answer pushed as tag %0h opcode %0d status %0d stamp %0d, due tag %0h opcode %0d status %0d",
        $sampled(
            cmd_cplq_push_tag
        ),
        $sampled(
            cmd_cplq_push_opcode
        ),
        $sampled(
            cmd_cplq_push_status
        ),
        $sampled(
            cmd_cplq_push_stamp
        ),
        $sampled(
            push_cpl.tag
        ),
        $sampled(
            push_cpl.opcode
        ),
        $sampled(
            push_cpl.status
        )
    );

  a_cplq_level :
  assert property (@(posedge clk) disable iff (!rst_n) int'(cmd_cplq_level) == model_cplq_count)
  else
    $error(
        "completion queue holds %0d, %0d due", $sampled(cmd_cplq_level), $sampled(model_cplq_count)
    );

  a_cpl_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    {
      cmd_head_tag,
      cmd_head_opcode,
      cmd_head_status,
      cmd_head_stamp,
      cmd_head_packets,
      cmd_head_bytes,
      cmd_head_cfg,
      cmd_head_tc,
      cmd_head_tp
    } == applied(
      head_cpl
  ))
  else
    $error(
        "completion head tag %0h opcode %0d status %0d, due tag %0h opcode %0d status %0d",
        $sampled(
            cmd_head_tag
        ),
        $sampled(
            cmd_head_opcode
        ),
        $sampled(
            cmd_head_status
        ),
        $sampled(
            head_cpl.tag
        ),
        $sampled(
            head_cpl.opcode
        ),
        $sampled(
            head_cpl.status
        )
    );

  // Queues that reservations keep from filling
  a_ansq_push :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ansq_push |-> !cmd_ansq_full)
  else $error("answer pushed onto a full answer queue");

  a_cplq_push :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_cplq_push |-> !cmd_cplq_full)
  else $error("completion pushed onto a full completion queue");

  // Byte strobes on every read-write register, and no other change
  for (genvar register = 0; register < RW_REGS; register++) begin : g_rw
    a_strobes :
    assert property (@(posedge clk) disable iff (!rst_n)
      rw_written[register] |-> rw_words[register] == rw_model[register])
    else
      $error(
          "register %h is %h after a write, %h due",
          rw_offset(
              register
          ),
          $sampled(
              rw_words[register]
          ),
          $sampled(
              rw_model[register]
          )
      );

    a_rw_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      !rw_written[register] |-> rw_words[register] == rw_model[register])
    else
      $error(
          "register %h changed to %h without a write",
          rw_offset(
              register
          ),
          $sampled(
              rw_words[register]
          )
      );
  end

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
    } == '0)
  else $error("completion head not zero on an empty queue");

  a_head_counts_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_head_opcode != SFU_OP_CTR_READ |-> {cmd_head_packets, cmd_head_bytes} == '0)
  else $error("counts shown for a head of opcode %0d", $sampled(cmd_head_opcode));

  a_head_meter_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_head_opcode != SFU_OP_MTR_READ |-> {cmd_head_cfg, cmd_head_tc, cmd_head_tp} == '0)
  else $error("meter fields shown for a head of opcode %0d", $sampled(cmd_head_opcode));

  // Global counts: each one a 64-bit count of its results, in step with the
  // model in every cycle despite the split carry
  for (genvar count = 0; count < COUNTS; count++) begin : g_count
    a_count_inc :
    assert property (@(posedge clk) disable iff (!rst_n)
      cmd_count_inc[count] == inc_expected[count])
    else
      $error(
          "global count %0d stepped %0d where %0d is due",
          count,
          $sampled(
              cmd_count_inc[count]
          ),
          $sampled(
              inc_expected[count]
          )
      );

    a_count_model :
    assert property (@(posedge clk) disable iff (!rst_n)
      {cmd_count_high[count*HALF_BITS+:HALF_BITS], cmd_count_low[count*HALF_BITS+:HALF_BITS]} ==
        count_model[count])
    else
      $error(
          "global count %0d is %0d, %0d due",
          count,
          $sampled(
              {
                cmd_count_high[count*HALF_BITS+:HALF_BITS],
                cmd_count_low[count*HALF_BITS+:HALF_BITS]
              }
          ),
          $sampled(
              count_model[count]
          )
      );

    // Meeting: a LO read in the cycle the count changes returns LO before the
    // change and latches HI before the change
    a_meet_cnt_lo_change :
    assert property (@(posedge clk) disable iff (!rst_n)
      lo_read[count] && cmd_count_inc[count] |=>
        cmd_count_held[count*HALF_BITS+:HALF_BITS] == $past(
        cmd_count_high[count*HALF_BITS+:HALF_BITS]
    ) ##1 s_axil_rdata == $past(
        cmd_count_low[count*HALF_BITS+:HALF_BITS], 2
    ))
    else $error("global count %0d LO read in the cycle it changed returned the new count", count);
  end

  // Interrupt
  a_error_bit :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_irq_error == model_error)
  else $error("IRQ_STATUS error bit %0d, %0d due", $sampled(cmd_irq_error), $sampled(model_error));

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 cmd_irq == $past(
      (!cmd_cplq_empty && cmd_irq_enable[0]) || (cmd_irq_error && cmd_irq_enable[1])
  ))
  else $error("irq %0d against its status and enables", $sampled(cmd_irq));

  // Meeting: a doorbell in the cycle an operation leaves a full queue is
  // refused, and the queue is left with 7 entries
  c_meet_doorbell_full :
  cover property (@(posedge clk) disable iff (!rst_n) doorbell_full) meet_doorbell_full_hits++;

  a_meet_doorbell_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    doorbell_full |-> !cmd_doorbell ##1 cmd_cmdq_level == CMDQ_LEVEL_BITS'(SFU_CMDQ_DEPTH - 1))
  else $error("doorbell queued as an operation left a full queue");

  // Meeting: a head register read in the cycle of a pop returns the old head
  c_meet_cpl_read_pop :
  cover property (@(posedge clk) disable iff (!rst_n) rd_head && pop_write && !cmd_cplq_empty)
    meet_cpl_read_pop_hits++;

  a_meet_cpl_read_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_head && pop_write && !cmd_cplq_empty |=> ##1 s_axil_rdata == $past(
      head_word, 2
  ) && s_axil_rresp == RESP_OKAY)
  else $error("head register read in the cycle of its pop returned the new head");

  // Meeting: a tick while a REFRESH waits is dropped and counted, and the
  // waiting one keeps its meter
  c_meet_refresh_drop :
  cover property (@(posedge clk) disable iff (!rst_n) refresh_drop) meet_refresh_drop_hits++;

  a_meet_refresh_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
    refresh_drop && !cmd_in_idle |=> cmd_op_valid && cmd_op_kind == SFU_KIND_REFRESH &&
      cmd_op_index == $past(
      cmd_op_index
  ))
  else $error("waiting REFRESH lost or moved to another meter by a dropped tick");

  // Meeting: a REFRESH and a software operation waiting in one idle cycle.
  // The REFRESH takes the slot and the operation waits for the next.
  c_meet_refresh_and_op :
  cover property (@(posedge clk) disable iff (!rst_n) both_waiting) meet_refresh_and_op_hits++;

  a_meet_refresh_and_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    both_waiting |-> cmd_op_kind == SFU_KIND_REFRESH ##1 cmd_op_valid &&
      (cmd_op_kind == SFU_KIND_REFRESH || cmd_op_tag == $past(
      model_issue.tag
  )))
  else $error("software operation took the slot of a due REFRESH or was dropped");

  // Meeting: a CNT_x_LO read in a cycle the count changes (checked above)
  c_meet_cnt_lo_change :
  cover property (@(posedge clk) disable iff (!rst_n) |(lo_read & cmd_count_inc))
    meet_cnt_lo_change_hits++;

  // Meeting: a write of 1 to the error bit in the cycle a new error sets it
  c_meet_w1c_error :
  cover property (@(posedge clk) disable iff (!rst_n) error_write && error_new)
    meet_w1c_error_hits++;

  a_meet_w1c_error :
  assert property (@(posedge clk) disable iff (!rst_n) error_write && error_new |=> cmd_irq_error)
  else $error("error bit cleared in the cycle a new error set it");

`ifdef VERILATOR
  // In Verilator the action block of a cover property never runs, so there
  // the meeting counters are kept here from the same conditions.
  always @(posedge clk) begin
    if (rst_n && doorbell_full) begin
      meet_doorbell_full_hits <= meet_doorbell_full_hits + 1;
    end
    if (rst_n && rd_head && pop_write && !cmd_cplq_empty) begin
      meet_cpl_read_pop_hits <= meet_cpl_read_pop_hits + 1;
    end
    if (rst_n && refresh_drop) begin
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
    .cmd_op_packets(cmd_op_packets),
    .cmd_op_bytes(cmd_op_bytes),
    .cmd_op_cfg(cmd_op_cfg),
    .cmd_op_take(cmd_op_take),
    .cmd_cpl_valid(cmd_cpl_valid),
    .cmd_cpl_kind(cmd_cpl_kind),
    .cmd_cpl_tag(cmd_cpl_tag),
    .cmd_cpl_stamp(cmd_cpl_stamp),
    .cmd_cpl_packets(cmd_cpl_packets),
    .cmd_cpl_bytes(cmd_cpl_bytes),
    .cmd_cpl_cfg(cmd_cpl_cfg),
    .cmd_cpl_tc(cmd_cpl_tc),
    .cmd_cpl_tp(cmd_cpl_tp),
    .cmd_out_valid(cmd_out_valid),
    .cmd_out_color(cmd_out_color),
    .cmd_out_metered(cmd_out_metered),
    .cmd_out_init(cmd_out_init),
    .cmd_desc_opcode(cmd_desc_opcode),
    .cmd_desc_tag(cmd_desc_tag),
    .cmd_desc_index(cmd_desc_index),
    .cmd_desc_clear(cmd_desc_clear),
    .cmd_desc_fill(cmd_desc_fill),
    .cmd_desc_enable(cmd_desc_enable),
    .cmd_desc_aware(cmd_desc_aware),
    .cmd_desc_pkts_wide(u_regs.cmd_desc_pkts_wide),
    .cmd_desc_bytes_wide(u_regs.cmd_desc_bytes_wide),
    .cmd_desc_cir(cmd_desc_cir),
    .cmd_desc_pir(cmd_desc_pir),
    .cmd_desc_cbs(cmd_desc_cbs),
    .cmd_desc_pbs(cmd_desc_pbs),
    .cmd_push_bad(cmd_cmdq_push_data[CQ_BAD_BIT]),
    .cmd_push_badarg(cmd_cmdq_push_data[CQ_BADARG_BIT]),
    .cmd_doorbell(cmd_doorbell),
    .cmd_cmdq_level(cmd_cmdq_level),
    .cmd_issue_valid(cmd_issue_valid),
    .cmd_issue_take(cmd_issue_take),
    .cmd_issue_kind(cmd_issue_kind),
    .cmd_issue_tag(cmd_issue_tag),
    .cmd_issue_index(cmd_issue_index),
    .cmd_issue_clear(cmd_issue_clear),
    .cmd_issue_fill(cmd_issue_fill),
    .cmd_issue_data(cmd_issue_data),
    .cmd_move(cmd_move),
    .cmd_owed(cmd_owed),
    .cmd_refresh_tick(cmd_refresh_tick),
    .cmd_ansq_push(cmd_ansq_push),
    .cmd_ansq_full(cmd_ansq_full),
    .cmd_ansq_level(cmd_ansq_level),
    .cmd_cplq_push(cmd_cplq_push),
    .cmd_cplq_push_tag(cmd_cplq_push_data[CP_TAG_LSB+:SFU_TAG_BITS]),
    .cmd_cplq_push_opcode(cmd_cplq_push_data[CP_OPCODE_LSB+:SFU_OPCODE_BITS]),
    .cmd_cplq_push_status(cmd_cplq_push_data[CP_STATUS_LSB+:SFU_STATUS_BITS]),
    .cmd_cplq_push_stamp(cmd_cplq_push_data[CP_STAMP_LSB+:SFU_STAMP_BITS]),
    .cmd_cplq_push_packets(cmd_cplq_push_data[CP_DATA_LSB+CD_PACKETS_LSB+:SFU_PKT_BITS]),
    .cmd_cplq_push_bytes(cmd_cplq_push_data[CP_DATA_LSB+CD_BYTES_LSB+:SFU_BYTE_BITS]),
    .cmd_cplq_push_cfg(cmd_cplq_push_data[CP_DATA_LSB+CD_CFG_LSB+:SFU_CFG_BITS]),
    .cmd_cplq_push_tc(cmd_cplq_push_data[CP_DATA_LSB+CD_TC_LSB+:SFU_TOKEN_BITS]),
    .cmd_cplq_push_tp(cmd_cplq_push_data[CP_DATA_LSB+CD_TP_LSB+:SFU_TOKEN_BITS]),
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
