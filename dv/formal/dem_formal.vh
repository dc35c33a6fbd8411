// Formal harness sizes

// Free command keys in a run, at least the operations of the deepest run. A
// scenario job that needs fewer sets DEM_FORMAL_KEY_COUNT.
`ifdef DEM_FORMAL_KEY_COUNT
localparam integer DEM_FORMAL_SET_KEYS = `DEM_FORMAL_KEY_COUNT;
`else
localparam integer DEM_FORMAL_SET_KEYS = 6;
`endif
