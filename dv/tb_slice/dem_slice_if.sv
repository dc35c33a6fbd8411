// Parser fields that travel beside a lookup: packet length and pre-color
interface dem_slice_if (
    input logic clk
);
  logic [13:0] length;
  logic [ 1:0] color;
endinterface
