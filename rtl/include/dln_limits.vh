// Build limits, derived from the FFT_MAX_LOG2 parameter in scope

localparam integer DLN_N_MAX = 1 << FFT_MAX_LOG2;
localparam integer DLN_LARGE = (FFT_MAX_LOG2 > 13) ? 1 : 0;
localparam integer DLN_CMAX = DLN_LARGE ? 28672 : 6912;  // data cells per symbol
localparam integer DLN_GRID_MAX = DLN_LARGE ? 4864 : 2560;  // Dx-grid carriers
localparam integer DLN_CP_MAX = DLN_LARGE ? 2048 : 512;
localparam integer DLN_TR_MAX = DLN_LARGE ? 512 : 256;
localparam integer DLN_ELASTIC_DEPTH = DLN_LARGE ? 1024 : 512;
localparam integer DLN_CP_ADDR_W = DLN_LARGE ? 11 : 9;
localparam integer DLN_TR_ADDR_W = DLN_LARGE ? 9 : 8;
