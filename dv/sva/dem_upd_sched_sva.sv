// Checker for the slot scheduler: lookup ready after initialisation
module dem_upd_sched_sva (
    clk,
    rst_n,
    upd_table_ready,
    upd_req_valid,
    upd_grant,
    upd_lkp_ready
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic upd_table_ready;
  input logic upd_req_valid;
  input logic upd_grant;
  input logic upd_lkp_ready;

  logic initialised;

  // Initialisation ends when lookup ready first rises
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      initialised <= 1'b0;
    end else if (upd_lkp_ready) begin
      initialised <= 1'b1;
    end
  end

  // The formal proof takes this as given
  a_table_ready_holds :
  assert property (@(posedge clk) disable iff (!rst_n) upd_table_ready |=> upd_table_ready);

  a_grant_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_grant |-> upd_req_valid && upd_table_ready);

  a_low_only_for_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    initialised && !upd_lkp_ready |-> $past(upd_grant && upd_req_valid));

  a_low_once_in_16 :
  assert property (@(posedge clk) disable iff (!rst_n)
    initialised && !upd_lkp_ready |=> upd_lkp_ready [* DEM_SLOT_GAP]);

  a_high_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    initialised && !upd_req_valid |=> upd_lkp_ready);

  c_slot_taken :
  cover property (@(posedge clk) disable iff (!rst_n) initialised && !upd_lkp_ready);

endmodule

bind dem_upd_sched dem_upd_sched_sva u_sched_sva (
    .clk(clk),
    .rst_n(rst_n),
    .upd_table_ready(upd_table_ready),
    .upd_req_valid(upd_req_valid),
    .upd_grant(upd_grant),
    .upd_lkp_ready(upd_lkp_ready)
);
