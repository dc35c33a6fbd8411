// Checker for the command unit: AXI4-Lite slave, commands, completions and the learn window
module dem_cmd_sva (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    cmd_irq,
    cmd_wr_en,
    cmd_wr_word,
    cmd_rd_en,
    cmd_ar_word,
    cmd_lrn_wr_en,
    lrn_wr_error,
    lrn_rd_data,
    lrn_rd_error,
    cmd_op_valid,
    upd_op_ready,
    cmd_op_opcode,
    cmd_op_key,
    cmd_op_action,
    cmd_op_way,
    cmd_op_to,
    cmd_op_degree,
    cmd_op_reflect,
    cmd_op_poly,
    cmd_op_init,
    cmd_op_xorout,
    upd_cpl_valid,
    upd_cpl_rehash,
    bkt_init_done,
    hash_ready,
    cmd_cplq_push,
    cmd_cpl_pop,
    cmd_cplq_full,
    cmd_cplq_level,
    cmd_local_done,
    cmd_wait_op,
    cmd_rehash_open,
    cmd_rehash_walk,
    cmd_open_started,
    cmd_cpl_for_walk,
    cmd_wr_data,
    cmd_wr_strb,
    cmd_doorbell,
    cmd_cmdq_pop,
    cmd_cmdq_full,
    cmd_cmdq_level,
    cmd_cnt_refused,
    cmd_irq_error,
    cmd_cplq_push_status,
    cmd_cplq_empty,
    cmd_head_tag,
    cmd_head_opcode,
    cmd_head_status,
    cmd_head_seq,
    cmd_head_way,
    cmd_head_bucket,
    cmd_head_slot,
    cmd_head_stash,
    cmd_head_stash_index,
    cmd_head_action,
    cmd_head_moves,
    cmd_head_walk_seq
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  localparam integer CPLQ_LEVEL_BITS = $clog2(DEM_CPLQ_DEPTH + 1);
  localparam logic [DEM_WAY_BITS-1:0] WAY_LIMIT = DEM_WAY_BITS'(DEM_WAYS);
  localparam logic [DEM_DEGREE_BITS-1:0] DEGREE_MIN = DEM_DEGREE_BITS'(DEM_MIN_DEGREE);
  localparam logic [DEM_DEGREE_BITS-1:0] DEGREE_MAX = DEM_DEGREE_BITS'(DEM_CRC_BITS);
  localparam logic [CPLQ_LEVEL_BITS+1:0] CLAIM_LIMIT = (CPLQ_LEVEL_BITS + 2)'(DEM_CPLQ_DEPTH);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam integer WORD_BITS = DEM_AXI_ADDR_BITS - 2;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] LEARN_FIRST = 12'h300;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] LEARN_LAST = 12'h4FF;
  localparam integer CMDQ_LEVEL_BITS = $clog2(DEM_CMDQ_DEPTH + 1);
  localparam integer STRB_BITS = DEM_AXI_DATA_BITS / 8;
  localparam integer ACTION_SPAN = DEM_ACTION_WORDS * DEM_AXI_DATA_BITS;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_IRQ_STATUS = 12'h018;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_DOORBELL = 12'h180;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_CPL_INFO = 12'h200;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_CPL_SEQ = 12'h204;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_CPL_LOC = 12'h208;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_CPL_MOVES = 12'h20C;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_CPL_ACTION = 12'h210;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_CPL_WALK_SEQ = 12'h218;
  localparam logic [DEM_AXI_ADDR_BITS-1:0] OFS_CPL_POP = 12'h21C;
  localparam integer IRQ_ERROR_BIT = 2;

  input logic clk;
  input logic rst_n;
  input logic s_axil_awvalid;
  input logic s_axil_awready;
  input logic s_axil_wvalid;
  input logic s_axil_wready;
  input logic [1:0] s_axil_bresp;
  input logic s_axil_bvalid;
  input logic s_axil_bready;
  input logic s_axil_arvalid;
  input logic s_axil_arready;
  input logic [DEM_AXI_DATA_BITS-1:0] s_axil_rdata;
  input logic [1:0] s_axil_rresp;
  input logic s_axil_rvalid;
  input logic s_axil_rready;
  input logic cmd_irq;
  input logic cmd_wr_en;
  input logic [WORD_BITS-1:0] cmd_wr_word;
  input logic cmd_rd_en;
  input logic [WORD_BITS-1:0] cmd_ar_word;
  input logic cmd_lrn_wr_en;
  input logic lrn_wr_error;
  input logic [DEM_AXI_DATA_BITS-1:0] lrn_rd_data;
  input logic lrn_rd_error;
  input logic cmd_op_valid;
  input logic upd_op_ready;
  input logic [DEM_OPCODE_BITS-1:0] cmd_op_opcode;
  input logic [DEM_KEY_BITS-1:0] cmd_op_key;
  input logic [DEM_ACTION_BITS-1:0] cmd_op_action;
  input logic [DEM_WAY_BITS-1:0] cmd_op_way;
  input logic [DEM_WAY_BITS-1:0] cmd_op_to;
  input logic [DEM_DEGREE_BITS-1:0] cmd_op_degree;
  input logic cmd_op_reflect;
  input logic [DEM_CRC_BITS-1:0] cmd_op_poly;
  input logic [DEM_CRC_BITS-1:0] cmd_op_init;
  input logic [DEM_CRC_BITS-1:0] cmd_op_xorout;
  input logic upd_cpl_valid;
  input logic upd_cpl_rehash;
  input logic bkt_init_done;
  input logic hash_ready;
  input logic cmd_cplq_push;
  input logic cmd_cpl_pop;
  input logic cmd_cplq_full;
  input logic [CPLQ_LEVEL_BITS-1:0] cmd_cplq_level;
  input logic cmd_local_done;
  input logic cmd_wait_op;
  input logic cmd_rehash_open;
  input logic cmd_rehash_walk;
  input logic cmd_open_started;
  input logic cmd_cpl_for_walk;
  input logic [DEM_AXI_DATA_BITS-1:0] cmd_wr_data;
  input logic [STRB_BITS-1:0] cmd_wr_strb;
  input logic cmd_doorbell;
  input logic cmd_cmdq_pop;
  input logic cmd_cmdq_full;
  input logic [CMDQ_LEVEL_BITS-1:0] cmd_cmdq_level;
  input logic [31:0] cmd_cnt_refused;
  input logic cmd_irq_error;
  input logic [DEM_STATUS_BITS-1:0] cmd_cplq_push_status;
  input logic cmd_cplq_empty;
  input logic [DEM_TAG_BITS-1:0] cmd_head_tag;
  input logic [DEM_OPCODE_BITS-1:0] cmd_head_opcode;
  input logic [DEM_STATUS_BITS-1:0] cmd_head_status;
  input logic [DEM_SEQ_BITS-1:0] cmd_head_seq;
  input logic [DEM_WAY_BITS-1:0] cmd_head_way;
  input logic [DEM_BUCKET_BITS-1:0] cmd_head_bucket;
  input logic [DEM_SLOT_BITS-1:0] cmd_head_slot;
  input logic cmd_head_stash;
  input logic [DEM_STASH_BITS-1:0] cmd_head_stash_index;
  input logic [DEM_ACTION_BITS-1:0] cmd_head_action;
  input logic [31:0] cmd_head_moves;
  input logic [DEM_SEQ_BITS-1:0] cmd_head_walk_seq;

  // Meeting cases, read by the testbench at the end of a test
  int unsigned meet_doorbell_full_hits = 0;
  int unsigned meet_w1c_error_hits = 0;
  int unsigned meet_cpl_read_pop_hits = 0;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic aw_open;
  logic w_open;
  logic r_open;
  logic [CPLQ_LEVEL_BITS+1:0] claimed;
  logic wr_learn;
  logic [WORD_BITS-1:0] rd_word;
  logic rd_learn;
  logic [DEM_AXI_ADDR_BITS-1:0] wr_offset;
  logic [DEM_AXI_ADDR_BITS-1:0] rd_offset;
  logic doorbell_full;
  logic error_write;
  logic error_new;
  logic rd_head;
  logic [DEM_AXI_DATA_BITS-1:0] head_word;
  logic [ACTION_SPAN-1:0] head_action_span;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign b_fire = s_axil_bvalid && s_axil_bready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign r_fire = s_axil_rvalid && s_axil_rready;
  assign wr_learn = {cmd_wr_word, 2'b00} >= LEARN_FIRST && {cmd_wr_word, 2'b00} <= LEARN_LAST;
  assign rd_learn = {rd_word, 2'b00} >= LEARN_FIRST && {rd_word, 2'b00} <= LEARN_LAST;

  assign claimed = (CPLQ_LEVEL_BITS + 2)'(cmd_cplq_level) + (CPLQ_LEVEL_BITS + 2)'(cmd_wait_op) +
      (CPLQ_LEVEL_BITS + 2)'(cmd_rehash_open) + (CPLQ_LEVEL_BITS + 2)'(cmd_rehash_walk);

  // Meeting requests
  assign wr_offset = {cmd_wr_word, 2'b00};
  assign rd_offset = {rd_word, 2'b00};
  assign doorbell_full = cmd_wr_en && wr_offset == OFS_DOORBELL && cmd_cmdq_full && cmd_cmdq_pop;
  assign error_write = cmd_wr_en && wr_offset == OFS_IRQ_STATUS && cmd_wr_strb[0] &&
      cmd_wr_data[IRQ_ERROR_BIT];
  assign error_new = cmd_cplq_push &&
      (cmd_cplq_push_status == DEM_ST_BADCMD || cmd_cplq_push_status == DEM_ST_BADARG);

  // Head register words in the layout of the register map
  always_comb begin
    rd_head = cmd_rd_en && (rd_offset == OFS_CPL_INFO || rd_offset == OFS_CPL_SEQ ||
        rd_offset == OFS_CPL_LOC || rd_offset == OFS_CPL_MOVES || rd_offset == OFS_CPL_WALK_SEQ);
    for (int word = 0; word < DEM_ACTION_WORDS; word++) begin
      if (cmd_rd_en && rd_offset == OFS_CPL_ACTION + DEM_AXI_ADDR_BITS'(4 * word)) begin
        rd_head = 1'b1;
      end
    end
    head_action_span = '0;
    head_action_span[DEM_ACTION_BITS-1:0] = cmd_head_action;
    head_word = '0;
    case (rd_offset)
      OFS_CPL_INFO: begin
        head_word[15:0] = 16'(cmd_head_tag);
        head_word[19:16] = 4'(cmd_head_opcode);
        head_word[27:24] = 4'(cmd_head_status);
        head_word[31] = !cmd_cplq_empty;
      end
      OFS_CPL_SEQ: head_word[15:0] = 16'(cmd_head_seq);
      OFS_CPL_LOC: begin
        head_word[11:0] = 12'(cmd_head_bucket);
        head_word[18:16] = 3'(cmd_head_way);
        head_word[21:20] = 2'(cmd_head_slot);
        head_word[28:24] = 5'(cmd_head_stash_index);
        head_word[31] = cmd_head_stash;
      end
      OFS_CPL_MOVES: head_word = cmd_head_moves;
      OFS_CPL_WALK_SEQ: head_word[15:0] = 16'(cmd_head_walk_seq);
      default: begin
        for (int word = 0; word < DEM_ACTION_WORDS; word++) begin
          if (rd_offset == OFS_CPL_ACTION + DEM_AXI_ADDR_BITS'(4 * word)) begin
            head_word = head_action_span[word*DEM_AXI_DATA_BITS+:DEM_AXI_DATA_BITS];
          end
        end
      end
    endcase
  end

  // Transfers accepted and not yet answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
      w_open  <= 1'b0;
      r_open  <= 1'b0;
      rd_word <= '0;
    end else begin
      if (aw_fire) begin
        aw_open <= 1'b1;
      end else if (b_fire) begin
        aw_open <= 1'b0;
      end
      if (w_fire) begin
        w_open <= 1'b1;
      end else if (b_fire) begin
        w_open <= 1'b0;
      end
      if (ar_fire) begin
        r_open  <= 1'b1;
        rd_word <= cmd_ar_word;
      end else if (r_fire) begin
        r_open <= 1'b0;
      end
    end
  end

  // Reset, from its second sampled cycle, because a random start state is only
  // cleared by the first clock edge when reset is low from time zero
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
      !s_axil_rvalid && !cmd_irq && !cmd_op_valid);

  // AXI4-Lite: one write and one read at a time
  a_aw_one :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !aw_open);

  a_w_one :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> !w_open);

  a_ar_one :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !r_open);

  a_b_owed :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_open && w_open);

  a_r_owed :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> r_open);

  // AXI4-Lite: perform and answer timing
  a_write_perform :
  assert property (@(posedge clk) disable iff (!rst_n)
    (aw_fire || aw_open) && (w_fire || w_open) && (aw_fire || w_fire) |=> cmd_wr_en);

  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_wr_en |-> aw_open && w_open && !s_axil_bvalid);

  a_write_answer :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_wr_en |=> s_axil_bvalid);

  a_read_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_fire |=> !s_axil_rvalid ##1 !s_axil_rvalid ##1 s_axil_rvalid);

  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  a_b_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid |-> s_axil_bresp == RESP_OKAY || s_axil_bresp == RESP_SLVERR);

  a_r_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid |-> s_axil_rresp == RESP_OKAY || s_axil_rresp == RESP_SLVERR);

  a_r_error_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && s_axil_rresp == RESP_SLVERR |-> s_axil_rdata == '0);

  // Command handshake
  a_op_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_op_valid && !upd_op_ready |=> cmd_op_valid);

  a_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_op_valid && !upd_op_ready |=> $stable(
      {
        cmd_op_opcode,
        cmd_op_key,
        cmd_op_action,
        cmd_op_way,
        cmd_op_to,
        cmd_op_degree,
        cmd_op_reflect,
        cmd_op_poly,
        cmd_op_init,
        cmd_op_xorout
      }
  ));

  a_op_table_ready :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_op_valid |-> bkt_init_done && hash_ready);

  a_op_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_op_valid |-> !cmd_wait_op || (upd_cpl_valid && !upd_cpl_rehash));

  a_op_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_op_valid |-> cmd_op_opcode >= DEM_OP_SEARCH && cmd_op_opcode <= DEM_OP_REHASH);

  a_op_loadpoly_args :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_op_valid && cmd_op_opcode == DEM_OP_LOADPOLY |-> cmd_op_way < WAY_LIMIT &&
      cmd_op_degree >= DEGREE_MIN && cmd_op_degree <= DEGREE_MAX);

  a_op_rehash_args :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_op_valid && cmd_op_opcode == DEM_OP_REHASH |-> cmd_op_way < WAY_LIMIT &&
      cmd_op_to < WAY_LIMIT && cmd_op_way != cmd_op_to);

  // Completions: every one has an owner and finds room
  a_cpl_plain_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_cpl_valid && !upd_cpl_rehash |-> cmd_wait_op || cmd_rehash_open);

  a_cpl_walk_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_cpl_valid && upd_cpl_rehash |-> cmd_rehash_walk || cmd_rehash_open);

  a_cpl_room :
  assert property (@(posedge clk) disable iff (!rst_n) upd_cpl_valid |-> !cmd_cplq_full);

  a_cpl_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_cplq_push |-> !cmd_cplq_full || cmd_cpl_pop);

  a_claim_bound :
  assert property (@(posedge clk) disable iff (!rst_n) claimed <= CLAIM_LIMIT);

  a_local_alone :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_local_done |-> !upd_cpl_valid);

  a_owner_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(cmd_wait_op && cmd_rehash_open));

  // A REHASH found to have started its walk needs the previous walk answered
  a_one_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_open_started |-> !cmd_rehash_walk || cmd_cpl_for_walk);

  // Learn window: forwarded in the flow build and answered by the learn
  // unit in the cycle of the access; refused in the host build
  a_learn_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_lrn_wr_en == (cmd_wr_en && wr_learn && DEM_LEARN != 0));

  a_learn_write_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_wr_en && wr_learn |=> s_axil_bresp == ((DEM_LEARN != 0 && !$past(
      lrn_wr_error
  )) ? RESP_OKAY : RESP_SLVERR));

  a_learn_read_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_rd_en && rd_learn && DEM_LEARN != 0 |=> ##1 s_axil_rdata == $past(
      lrn_rd_data
  ) && s_axil_rresp == ($past(
      lrn_rd_error
  ) ? RESP_SLVERR : RESP_OKAY));

  a_learn_read_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_rd_en && rd_learn && DEM_LEARN == 0 |=> ##1 s_axil_rresp == RESP_SLVERR && s_axil_rdata == '0);

  // Meeting: a doorbell in the cycle a command leaves a full queue is refused,
  // answered with SLVERR, counted and flagged as an error
  c_meet_doorbell_full :
  cover property (@(posedge clk) disable iff (!rst_n) doorbell_full) meet_doorbell_full_hits++;

  a_meet_doorbell_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    doorbell_full |-> !cmd_doorbell ##1 s_axil_bvalid && s_axil_bresp == RESP_SLVERR &&
      cmd_cnt_refused == $past(
      cmd_cnt_refused
  ) + 32'd1 && cmd_irq_error && cmd_cmdq_level == CMDQ_LEVEL_BITS'(DEM_CMDQ_DEPTH - 1));

  // Meeting: a write of 1 to the error bit in the cycle a new error sets it
  c_meet_w1c_error :
  cover property (@(posedge clk) disable iff (!rst_n) error_write && error_new)
    meet_w1c_error_hits++;

  a_meet_w1c_error :
  assert property (@(posedge clk) disable iff (!rst_n) error_write && error_new |=> cmd_irq_error);

  // Meeting: a head register read in the cycle of a completion pop returns
  // the old head
  c_meet_cpl_read_pop :
  cover property (@(posedge clk) disable iff (!rst_n) rd_head && cmd_cpl_pop)
    meet_cpl_read_pop_hits++;

  a_meet_cpl_read_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_head && cmd_cpl_pop |=> ##1 s_axil_rdata == $past(
      head_word, 2
  ) && s_axil_rresp == RESP_OKAY);

  // CPL_WALK_SEQ is 0 for every completion but REHASH
  a_walk_seq_rehash_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_head_opcode != DEM_OP_REHASH |-> cmd_head_walk_seq == '0);

`ifdef VERILATOR
  // In Verilator the action block of a cover property never runs, so there
  // the meeting counters are kept here from the same conditions.
  always @(posedge clk) begin
    if (rst_n && doorbell_full) begin
      meet_doorbell_full_hits++;
    end
    if (rst_n && error_write && error_new) begin
      meet_w1c_error_hits++;
    end
    if (rst_n && rd_head && cmd_cpl_pop) begin
      meet_cpl_read_pop_hits++;
    end
  end
`endif

  c_learn_read :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_rd_en && rd_learn);

  c_learn_write :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_wr_en && wr_learn);

  c_rehash_open_and_walk :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_rehash_open && cmd_rehash_walk);

  c_cplq_claimed_full :
  cover property (@(posedge clk) disable iff (!rst_n) claimed == CLAIM_LIMIT && cmd_rehash_walk);

endmodule

bind dem_cmd dem_cmd_sva u_cmd_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .cmd_irq(cmd_irq),
    .cmd_wr_en(cmd_wr_en),
    .cmd_wr_word(cmd_wr_word),
    .cmd_rd_en(u_axil.cmd_rd_en),
    .cmd_ar_word(cmd_ar_word),
    .cmd_lrn_wr_en(cmd_lrn_wr_en),
    .lrn_wr_error(lrn_wr_error),
    .lrn_rd_data(lrn_rd_data),
    .lrn_rd_error(lrn_rd_error),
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
    .bkt_init_done(bkt_init_done),
    .hash_ready(hash_ready),
    .cmd_cplq_push(cmd_cplq_push),
    .cmd_cpl_pop(cmd_cpl_pop),
    .cmd_cplq_full(cmd_cplq_full),
    .cmd_cplq_level(cmd_cplq_level),
    .cmd_local_done(cmd_local_done),
    .cmd_wait_op(cmd_wait_op),
    .cmd_rehash_open(cmd_rehash_open),
    .cmd_rehash_walk(cmd_rehash_walk),
    .cmd_open_started(cmd_open_started),
    .cmd_cpl_for_walk(cmd_cpl_for_walk),
    .cmd_wr_data(cmd_wr_data),
    .cmd_wr_strb(cmd_wr_strb),
    .cmd_doorbell(cmd_doorbell),
    .cmd_cmdq_pop(cmd_cmdq_pop),
    .cmd_cmdq_full(cmd_cmdq_full),
    .cmd_cmdq_level(cmd_cmdq_level),
    .cmd_cnt_refused(u_regs.cmd_cnt_refused),
    .cmd_irq_error(u_regs.cmd_irq_error),
    .cmd_cplq_push_status(cmd_cplq_push_data[CP_STATUS_LSB+:DEM_STATUS_BITS]),
    .cmd_cplq_empty(cmd_cplq_empty),
    .cmd_head_tag(u_regs.cmd_head_tag),
    .cmd_head_opcode(u_regs.cmd_head_opcode),
    .cmd_head_status(u_regs.cmd_head_status),
    .cmd_head_seq(u_regs.cmd_head_seq),
    .cmd_head_way(u_regs.cmd_head_way),
    .cmd_head_bucket(u_regs.cmd_head_bucket),
    .cmd_head_slot(u_regs.cmd_head_slot),
    .cmd_head_stash(u_regs.cmd_head_stash),
    .cmd_head_stash_index(u_regs.cmd_head_stash_index),
    .cmd_head_action(u_regs.cmd_head_action),
    .cmd_head_moves(u_regs.cmd_head_moves),
    .cmd_head_walk_seq(u_regs.cmd_head_walk_seq)
);
