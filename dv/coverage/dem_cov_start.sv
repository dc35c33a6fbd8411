// Coverage starts at the power-on reset
module dem_cov_start (
    input logic rst_n
);
  import "DPI-C" function void dem_cov_zero();

  // The logic evaluates its random start state once before rst_n first
  // falls, which would count branches that no test reaches. The counts are
  // cleared once reset has settled, ahead of the first clock edge.
  initial begin
    @(negedge rst_n);
    #1;
    dem_cov_zero();
  end
endmodule

bind tb dem_cov_start u_cov_start (.rst_n(sys_if.rst_n));
