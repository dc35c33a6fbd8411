// Control outputs of a dem_sfu_top netlist that starts from X, bound into the top
module dem_gls_sfu_known (
    input wire clk,
    input wire rst_n,
    input wire s_axil_awready,
    input wire s_axil_wready,
    input wire s_axil_bvalid,
    input wire s_axil_arready,
    input wire s_axil_rvalid,
    input wire sfu_out_valid,
    input wire sfu_slot_req,
    input wire irq
);

  longint unsigned known_cycles = 0;
  bit reset_seen = 1'b0;

  wire [7:0] known_controls = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    sfu_out_valid,
    sfu_slot_req,
    irq
  };

  always @(negedge rst_n) reset_seen <= 1'b1;

  // From the first edge after rst_n is released, every control output is 0 or 1
  always @(posedge clk) begin
    if (reset_seen && rst_n) begin
      known_cycles <= known_cycles + 1;
      if ($isunknown(known_controls)) begin
        $error(
            "gls: control outputs not known at %0t: awready %b wready %b bvalid %b arready %b rvalid %b sfu_out_valid %b sfu_slot_req %b irq %b",
            $time, s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid,
            sfu_out_valid, sfu_slot_req, irq);
      end
    end
  end

  final begin
    if (known_cycles == 0) begin
      $error("gls: the netlist never left reset, so no control output was checked");
    end else begin
      $display("gls: control outputs checked for X in %0d cycles after reset", known_cycles);
    end
  end

endmodule

bind dem_sfu_top dem_gls_sfu_known u_dem_gls_sfu_known (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready(s_axil_wready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid(s_axil_rvalid),
    .sfu_out_valid(sfu_out_valid),
    .sfu_slot_req(sfu_slot_req),
    .irq(irq)
);
