// Formal harness of the slot scheduler: lookup ready after initialisation
module dem_upd_sched_formal (
    input logic clk,
    input logic rst_n,
    input logic upd_table_ready,
    input logic upd_req_valid,
    input logic [2:0] upd_req_kind
);
  `include "dem_build.vh"
  `include "dem_defs.vh"

  logic upd_grant;
  logic upd_lkp_ready;
  logic [DEM_KIND_BITS-1:0] upd_slot_kind;

  dem_upd_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .upd_table_ready(upd_table_ready),
      .upd_req_valid(upd_req_valid),
      .upd_req_kind(upd_req_kind),
      .upd_grant(upd_grant),
      .upd_lkp_ready(upd_lkp_ready),
      .upd_slot_kind(upd_slot_kind)
  );

  localparam integer RUN_BITS = 5;
  localparam logic [RUN_BITS-1:0] RUN_FULL = DEM_SLOT_GAP[RUN_BITS-1:0];

  logic started = 1'b0;
  logic initialised;
  logic table_ready_past;
  logic req_valid_past;
  logic grant_past;
  logic [DEM_KIND_BITS-1:0] req_kind_past;
  logic [RUN_BITS-1:0] ready_run;

  // The proof starts in reset
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Table ready is made of the bucket sweep's done flag and the hash boot
  // state, and both hold once set until the next reset, so we let it rise at
  // any time but never fall.
  always_ff @(posedge clk) begin
    if (rst_n && table_ready_past) begin
      assume (upd_table_ready);
    end
  end

  // Initialisation ends when lookup ready first rises
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      initialised <= 1'b0;
      table_ready_past <= 1'b0;
      req_valid_past <= 1'b0;
      grant_past <= 1'b0;
      req_kind_past <= DEM_KIND_NONE;
      ready_run <= '0;
    end else begin
      if (upd_lkp_ready) begin
        initialised <= 1'b1;
      end
      table_ready_past <= upd_table_ready;
      req_valid_past <= upd_req_valid;
      grant_past <= upd_grant;
      req_kind_past <= upd_req_kind;
      if (!upd_lkp_ready) begin
        ready_run <= '0;
      end else if (ready_run != RUN_FULL) begin
        ready_run <= ready_run + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (rst_n && started) begin
      // A grant needs a request and a ready table
      assert (!upd_grant || (upd_req_valid && upd_table_ready));

      // Ready is low until the table is ready
      assert (table_ready_past || !upd_lkp_ready);

      if (initialised) begin
        // Low only for a slot granted to a pending request
        assert (upd_lkp_ready || (grant_past && req_valid_past));

        // At least 15 ready cycles before every low one
        assert (upd_lkp_ready || (ready_run == RUN_FULL));

        // With nothing pending, ready stays high
        assert (req_valid_past || upd_lkp_ready);

        // The slot carries the granted request's kind
        assert (upd_slot_kind == (grant_past ? req_kind_past : DEM_KIND_NONE));
      end

      // Induction lemmas: the gap count runs down in step with the ready run
      assert (ready_run <= RUN_FULL);
      if (initialised && upd_lkp_ready && (u_sched.upd_gap_count != 0)) begin
        assert (ready_run + u_sched.upd_gap_count == RUN_FULL - 1'b1);
      end
      if (initialised && (u_sched.upd_gap_count == 0)) begin
        assert (ready_run >= RUN_FULL - 1'b1);
      end
      if (!upd_lkp_ready) begin
        assert (u_sched.upd_gap_count == RUN_FULL);
      end

      // The first slot after initialisation also follows 15 ready cycles
      if (!initialised && table_ready_past) begin
        assert (upd_lkp_ready);
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_n && started) begin
      cover (initialised && !upd_lkp_ready);
      cover (initialised && upd_lkp_ready && req_valid_past && !grant_past);
    end
  end

endmodule
