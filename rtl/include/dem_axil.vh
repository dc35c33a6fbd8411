// AXI4-Lite slave widths, shared by both blocks

localparam integer DEM_AXI_ADDR_BITS = 12;
localparam integer DEM_AXI_DATA_BITS = 32;
localparam integer DEM_AXI_LANE_BITS = 8;
localparam integer DEM_AXI_STRB_BITS = DEM_AXI_DATA_BITS / DEM_AXI_LANE_BITS;
localparam integer DEM_AXI_OFFSET_BITS = $clog2(DEM_AXI_STRB_BITS);
localparam integer DEM_AXI_WORD_BITS = DEM_AXI_ADDR_BITS - DEM_AXI_OFFSET_BITS;
localparam integer DEM_AXI_PROT_BITS = 3;
localparam integer DEM_AXI_RESP_BITS = 2;

// Byte offset of a register word. Every module that includes this file
// compiles the function, and most never call it, so coverage leaves it out.
/* verilator coverage_off */
function [DEM_AXI_ADDR_BITS-1:0] dem_axi_offset;
  input [DEM_AXI_WORD_BITS-1:0] word_index;
  begin
    dem_axi_offset = {word_index, {DEM_AXI_OFFSET_BITS{1'b0}}};
  end
endfunction
/* verilator coverage_on */
