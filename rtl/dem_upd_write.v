// Update engine write registers: the bucket, bank and stash writes of one WRITE slot.
// We register the sequencer's plan in every decide cycle and spread it over
// the ways in the cycle after a WRITE was decided, which is still before the
// WRITE slot can be granted. Neither load waits for the decision itself.
module dem_upd_write (
    clk,
    rst_n,
    upd_write_plan,
    upd_write_load,
    upd_write_start,
    upd_write_end,
    upd_plan_target,
    upd_plan_target_way,
    upd_plan_target_bucket,
    upd_plan_target_slot,
    upd_plan_target_word,
    upd_plan_target_bkt,
    upd_plan_target_key,
    upd_plan_target_act,
    upd_plan_target_victim,
    upd_plan_evict,
    upd_plan_evict_way,
    upd_plan_evict_bucket,
    upd_plan_evict_slot,
    upd_plan_evict_word,
    upd_plan_vacate,
    upd_plan_vacate_way,
    upd_plan_vacate_bucket,
    upd_plan_vacate_word,
    upd_plan_stash,
    upd_plan_stash_index,
    upd_plan_stash_valid,
    upd_op_key,
    upd_op_action,
    upd_victim_key,
    upd_victim_action,
    upd_bkt_we,
    upd_bkt_addr,
    upd_bkt_wdata,
    upd_key_we,
    upd_act_we,
    upd_kb_addr,
    upd_key_wdata,
    upd_act_wdata,
    upd_stash_we,
    upd_stash_index,
    upd_stash_valid,
    upd_stash_key,
    upd_stash_action
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  input wire clk;
  input wire rst_n;
  // take the plan, spread it once a WRITE is decided, then hold it from the
  // WRITE slot's offer until it leaves _d
  input wire upd_write_plan;
  input wire upd_write_load;
  input wire upd_write_start;
  input wire upd_write_end;
  // entry placed: a new key, a moved entry or a relocated victim
  input wire upd_plan_target;
  input wire [DEM_WAY_BITS-1:0] upd_plan_target_way;
  input wire [DEM_BUCKET_BITS-1:0] upd_plan_target_bucket;
  input wire [DEM_SLOT_BITS-1:0] upd_plan_target_slot;
  input wire [DEM_BW_BITS-1:0] upd_plan_target_word;
  input wire upd_plan_target_bkt;
  input wire upd_plan_target_key;
  input wire upd_plan_target_act;
  input wire upd_plan_target_victim;
  // victim's old slot, taken by the new key
  input wire upd_plan_evict;
  input wire [DEM_WAY_BITS-1:0] upd_plan_evict_way;
  input wire [DEM_BUCKET_BITS-1:0] upd_plan_evict_bucket;
  input wire [DEM_SLOT_BITS-1:0] upd_plan_evict_slot;
  input wire [DEM_BW_BITS-1:0] upd_plan_evict_word;
  // entry leaving the migration's from way
  input wire upd_plan_vacate;
  input wire [DEM_WAY_BITS-1:0] upd_plan_vacate_way;
  input wire [DEM_BUCKET_BITS-1:0] upd_plan_vacate_bucket;
  input wire [DEM_BW_BITS-1:0] upd_plan_vacate_word;
  // stash entry
  input wire upd_plan_stash;
  input wire [DEM_STASH_BITS-1:0] upd_plan_stash_index;
  input wire upd_plan_stash_valid;
  // write data, stable while the plan is held
  input wire [DEM_KEY_BITS-1:0] upd_op_key;
  input wire [DEM_ACTION_BITS-1:0] upd_op_action;
  input wire [DEM_KEY_BITS-1:0] upd_victim_key;
  input wire [DEM_ACTION_BITS-1:0] upd_victim_action;
  // memory writes
  output wire [DEM_WAYS-1:0] upd_bkt_we;
  output reg [DEM_WAYS*DEM_BUCKET_BITS-1:0] upd_bkt_addr;
  output reg [DEM_WAYS*DEM_BW_BITS-1:0] upd_bkt_wdata;
  output wire [DEM_WAYS-1:0] upd_key_we;
  output wire [DEM_WAYS-1:0] upd_act_we;
  output reg [DEM_WAYS*DEM_KB_ADDR_BITS-1:0] upd_kb_addr;
  output reg [DEM_WAYS*DEM_KEY_BITS-1:0] upd_key_wdata;
  output reg [DEM_WAYS*DEM_ACTION_BITS-1:0] upd_act_wdata;
  output wire upd_stash_we;
  output reg [DEM_STASH_BITS-1:0] upd_stash_index;
  output reg upd_stash_valid;
  output wire [DEM_KEY_BITS-1:0] upd_stash_key;
  output wire [DEM_ACTION_BITS-1:0] upd_stash_action;

  reg upd_write_active;
  reg [DEM_WAYS-1:0] upd_bkt_enable;
  reg [DEM_WAYS-1:0] upd_key_enable;
  reg [DEM_WAYS-1:0] upd_act_enable;
  reg [DEM_WAYS-1:0] upd_kb_victim;
  reg upd_stash_enable;

  // Plan as loaded
  reg upd_write_spread;
  reg upd_target_valid;
  reg [DEM_WAY_BITS-1:0] upd_target_way;
  reg [DEM_BUCKET_BITS-1:0] upd_target_bucket;
  reg [DEM_SLOT_BITS-1:0] upd_target_slot;
  reg [DEM_BW_BITS-1:0] upd_target_word;
  reg upd_target_bkt;
  reg upd_target_key;
  reg upd_target_act;
  reg upd_target_victim;
  reg upd_evict_valid;
  reg [DEM_WAY_BITS-1:0] upd_evict_way;
  reg [DEM_BUCKET_BITS-1:0] upd_evict_bucket;
  reg [DEM_SLOT_BITS-1:0] upd_evict_slot;
  reg [DEM_BW_BITS-1:0] upd_evict_word;
  reg upd_vacate_valid;
  reg [DEM_WAY_BITS-1:0] upd_vacate_way;
  reg [DEM_BUCKET_BITS-1:0] upd_vacate_bucket;
  reg [DEM_BW_BITS-1:0] upd_vacate_word;
  reg upd_stash_plan;
  reg [DEM_STASH_BITS-1:0] upd_stash_plan_index;
  reg upd_stash_plan_valid;

  reg [DEM_WAYS-1:0] upd_target_here;
  reg [DEM_WAYS-1:0] upd_evict_here;
  reg [DEM_WAYS-1:0] upd_vacate_here;

  integer way;

  // Plan registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_write_spread <= 1'b0;
      upd_target_valid <= 1'b0;
      upd_target_bkt <= 1'b0;
      upd_target_key <= 1'b0;
      upd_target_act <= 1'b0;
      upd_target_victim <= 1'b0;
      upd_evict_valid <= 1'b0;
      upd_vacate_valid <= 1'b0;
      upd_stash_plan <= 1'b0;
      upd_stash_plan_index <= {DEM_STASH_BITS{1'b0}};
      upd_stash_plan_valid <= 1'b0;
    end else begin
      upd_write_spread <= upd_write_load;
      if (upd_write_plan) begin
        upd_target_valid <= upd_plan_target;
        upd_target_bkt <= upd_plan_target_bkt;
        upd_target_key <= upd_plan_target_key;
        upd_target_act <= upd_plan_target_act;
        upd_target_victim <= upd_plan_target_victim;
        upd_evict_valid <= upd_plan_evict;
        upd_vacate_valid <= upd_plan_vacate;
        upd_stash_plan <= upd_plan_stash;
        upd_stash_plan_index <= upd_plan_stash_index;
        upd_stash_plan_valid <= upd_plan_stash_valid;
      end
    end
  end

  always @(posedge clk) begin
    if (upd_write_plan) begin
      upd_target_way <= upd_plan_target_way;
      upd_target_bucket <= upd_plan_target_bucket;
      upd_target_slot <= upd_plan_target_slot;
      upd_target_word <= upd_plan_target_word;
      upd_evict_way <= upd_plan_evict_way;
      upd_evict_bucket <= upd_plan_evict_bucket;
      upd_evict_slot <= upd_plan_evict_slot;
      upd_evict_word <= upd_plan_evict_word;
      upd_vacate_way <= upd_plan_vacate_way;
      upd_vacate_bucket <= upd_plan_vacate_bucket;
      upd_vacate_word <= upd_plan_vacate_word;
    end
  end

  // Plan per way
  always @(*) begin
    for (way = 0; way < DEM_WAYS; way = way + 1) begin
      upd_target_here[way] = upd_target_valid && (upd_target_way == way[DEM_WAY_BITS-1:0]);
      upd_evict_here[way]  = upd_evict_valid && (upd_evict_way == way[DEM_WAY_BITS-1:0]);
      upd_vacate_here[way] = upd_vacate_valid && (upd_vacate_way == way[DEM_WAY_BITS-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_write_active <= 1'b0;
      upd_bkt_enable <= {DEM_WAYS{1'b0}};
      upd_key_enable <= {DEM_WAYS{1'b0}};
      upd_act_enable <= {DEM_WAYS{1'b0}};
      upd_kb_victim <= {DEM_WAYS{1'b0}};
      upd_stash_enable <= 1'b0;
      upd_stash_index <= {DEM_STASH_BITS{1'b0}};
      upd_stash_valid <= 1'b0;
    end else begin
      if (upd_write_start) begin
        upd_write_active <= 1'b1;
      end else if (upd_write_end) begin
        upd_write_active <= 1'b0;
      end
      if (upd_write_spread) begin
        upd_bkt_enable <= (upd_target_here & {DEM_WAYS{upd_target_bkt}}) |
            upd_evict_here | upd_vacate_here;
        upd_key_enable <= (upd_target_here & {DEM_WAYS{upd_target_key}}) | upd_evict_here;
        upd_act_enable <= (upd_target_here & {DEM_WAYS{upd_target_act}}) | upd_evict_here;
        upd_kb_victim <= upd_target_here & {DEM_WAYS{upd_target_victim}};
        upd_stash_enable <= upd_stash_plan;
        upd_stash_index <= upd_stash_plan_index;
        upd_stash_valid <= upd_stash_plan_valid;
      end
    end
  end

  always @(posedge clk) begin
    if (upd_write_spread) begin
      for (way = 0; way < DEM_WAYS; way = way + 1) begin
        if (upd_target_here[way]) begin
          upd_bkt_addr[way*DEM_BUCKET_BITS+:DEM_BUCKET_BITS] <= upd_target_bucket;
          upd_bkt_wdata[way*DEM_BW_BITS+:DEM_BW_BITS] <= upd_target_word;
          upd_kb_addr[way*DEM_KB_ADDR_BITS+:DEM_KB_ADDR_BITS] <= {
            upd_target_bucket, upd_target_slot
          };
        end else if (upd_evict_here[way]) begin
          upd_bkt_addr[way*DEM_BUCKET_BITS+:DEM_BUCKET_BITS] <= upd_evict_bucket;
          upd_bkt_wdata[way*DEM_BW_BITS+:DEM_BW_BITS] <= upd_evict_word;
          upd_kb_addr[way*DEM_KB_ADDR_BITS+:DEM_KB_ADDR_BITS] <= {upd_evict_bucket, upd_evict_slot};
        end else begin
          upd_bkt_addr[way*DEM_BUCKET_BITS+:DEM_BUCKET_BITS] <= upd_vacate_bucket;
          upd_bkt_wdata[way*DEM_BW_BITS+:DEM_BW_BITS] <= upd_vacate_word;
          upd_kb_addr[way*DEM_KB_ADDR_BITS+:DEM_KB_ADDR_BITS] <= {
            upd_vacate_bucket, {DEM_SLOT_BITS{1'b0}}
          };
        end
      end
    end
  end

  // Write data
  always @(*) begin
    for (way = 0; way < DEM_WAYS; way = way + 1) begin
      upd_key_wdata[way*DEM_KEY_BITS+:DEM_KEY_BITS] =
          upd_kb_victim[way] ? upd_victim_key : upd_op_key;
      upd_act_wdata[way*DEM_ACTION_BITS+:DEM_ACTION_BITS] =
          upd_kb_victim[way] ? upd_victim_action : upd_op_action;
    end
  end

  // Enables only while the WRITE slot is between its offer and _d
  assign upd_bkt_we = upd_bkt_enable & {DEM_WAYS{upd_write_active}};
  assign upd_key_we = upd_key_enable & {DEM_WAYS{upd_write_active}};
  assign upd_act_we = upd_act_enable & {DEM_WAYS{upd_write_active}};
  assign upd_stash_we = upd_stash_enable && upd_write_active;
  assign upd_stash_key = upd_op_key;
  assign upd_stash_action = upd_op_action;

endmodule
