// Build limits, derived from the FFT_MAX_LOG2 parameter in scope

// Every unit includes the whole file and reads only its own fields.
/* verilator lint_off UNUSEDPARAM */

localparam integer DLN_N_MAX = 1 << FFT_MAX_LOG2;
localparam integer DLN_LARGE = (FFT_MAX_LOG2 > 13) ? 1 : 0;
localparam integer DLN_CMAX = (DLN_LARGE != 0) ? 28672 : 6912;  // data cells per symbol
localparam integer DLN_GRID_MAX = (DLN_LARGE != 0) ? 4864 : 2560;  // Dx-grid carriers
localparam integer DLN_CP_MAX = (DLN_LARGE != 0) ? 2048 : 512;
localparam integer DLN_TR_MAX = (DLN_LARGE != 0) ? 512 : 256;
localparam integer DLN_ELASTIC_DEPTH = (DLN_LARGE != 0) ? 1024 : 512;
localparam integer DLN_CP_ADDR_W = (DLN_LARGE != 0) ? 11 : 9;
localparam integer DLN_TR_ADDR_W = (DLN_LARGE != 0) ? 9 : 8;

/* verilator lint_on UNUSEDPARAM */
