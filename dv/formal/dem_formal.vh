// Formal harness sizes

// Free command keys in a run, at least the operations of the deepest run
localparam integer DEM_FORMAL_SET_KEYS = 6;
