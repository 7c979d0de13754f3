// Shared widths, build limits, stream and descriptor fields for dln_

// Every unit includes the whole file and reads only its own fields.
/* verilator lint_off UNUSEDPARAM */

// BUILD
// The largest FFT is a top-level parameter. The file lists set the default
// through DLN_FFT_MAX_LOG2 so that one source serves both builds.
`ifndef DLN_FFT_MAX_LOG2
`define DLN_FFT_MAX_LOG2 15
`endif

localparam integer DLN_FFT_MIN_LOG2 = 10;
localparam integer DLN_PRE_LOG2 = 10;  // preamble part A is a 1K symbol
localparam integer DLN_PRE_LEN = 2048;  // C + A + B samples

// SAMPLES AND WORDS
localparam integer DLN_SAMPLE_W = 12;
localparam integer DLN_CPLX_W = 24;  // {Q, I}
localparam integer DLN_INDEX_W = 32;  // free-running sample index
localparam integer DLN_FREQ_W = 32;  // cycles per sample x 2^32
localparam integer DLN_PHASE_W = 16;  // turns x 2^16
localparam integer DLN_RATE_W = 24;  // rate offset x 2^32
localparam integer DLN_EXP_W = 5;  // block floating point exponent
localparam integer DLN_CARRIER_W = 15;
localparam integer DLN_SYMIDX_W = 12;
localparam integer DLN_CSI_W = 8;
localparam integer DLN_GI_LIST = 8;
localparam integer DLN_GI_FRAC_W = 11;  // guard fraction x 4096

// read latencies in cycles, from enable to data
localparam integer DLN_RAM_LAT = 1;
localparam integer DLN_RD_LAT = 3;  // fft work-buffer readout port
localparam integer DLN_DL_LAT = 3;  // fft delay-line port
localparam integer DLN_CAP_LAT = 1;  // capture banks
localparam integer DLN_TBL_LAT = 2;  // pmap continual-pilot port for trk

// CAPTURE BANKS
localparam integer DLN_CAP_BANKS = 4;
localparam integer DLN_CAP_ADDR_W = 8;

// SYMBOL DESCRIPTOR
localparam integer DLN_DESC_W = 48;
localparam integer DLN_DESC_STREAM_W = 33;  // the fields that pass the readout
localparam integer DLN_DESC_SYM_LSB = 0;  // symbol index in frame, 0 is the first P2
localparam integer DLN_DESC_P2 = 12;
localparam integer DLN_DESC_FIRST = 13;  // first symbol of a frame
localparam integer DLN_DESC_LAST = 14;  // last symbol of a frame
localparam integer DLN_DESC_BANK = 15;  // shadow bank tag
localparam integer DLN_DESC_LOG2_LSB = 16;  // FFT size, log2
localparam integer DLN_DESC_LOG2_W = 4;
localparam integer DLN_DESC_EXP_LSB = 20;  // set by dln_fft
localparam integer DLN_DESC_DISCARD = 25;  // transform but output nothing
localparam integer DLN_DESC_CPPAIR = 26;  // previous symbol of this frame carried pilots
localparam integer DLN_DESC_HOLD = 27;  // readout waits for the verdict on its frame
localparam integer DLN_DESC_REINIT = 28;  // a P2 symbol was dropped unread before this one
localparam integer DLN_DESC_WARM = 29;  // discarded, but read out for the loops
localparam integer DLN_DESC_SLOT_LSB = 30;  // slot in the table of symbols in flight
localparam integer DLN_DESC_SLOT_W = 3;
localparam integer DLN_DESC_SHIFT_LSB = 33;  // window offset b, samples ahead of the timing
localparam integer DLN_DESC_SHIFT_W = 15;

// SYMBOLS IN FLIGHT
// Six symbols can hold a slot at once, and one more covers a fill completing
// in the cycles before the swap's drop is released.
localparam integer DLN_SLOTS = 7;

// CARRIER STREAM (dln_pmap to dln_chest)
localparam integer DLN_CT_W = 3;
localparam [2:0] DLN_CT_DATA = 3'd0;
localparam [2:0] DLN_CT_SP = 3'd1;  // scattered
localparam [2:0] DLN_CT_CP = 3'd2;  // continual
localparam [2:0] DLN_CT_EDGE = 3'd3;
localparam [2:0] DLN_CT_P2 = 3'd4;
localparam [2:0] DLN_CT_TR = 3'd5;  // reserved tone
localparam integer DLN_BOOST_SP = 0;
localparam integer DLN_BOOST_CP = 1;
localparam integer DLN_BOOST_EDGE = 2;
localparam integer DLN_BOOST_P2 = 3;

// ACQUISITION STATE
localparam integer DLN_ST_W = 3;
localparam [2:0] DLN_ST_IDLE = 3'd0;
localparam [2:0] DLN_ST_SEARCH = 3'd1;  // no preamble decoded yet
localparam [2:0] DLN_ST_GUARD = 3'd2;  // size known, guard measured
localparam [2:0] DLN_ST_FRAME = 3'd3;  // guard known, symbols counted
localparam [2:0] DLN_ST_SYNC = 3'd4;  // timing FSM locking
localparam [2:0] DLN_ST_OFFSET = 3'd5;  // integer carrier search
localparam [2:0] DLN_ST_TRACK = 3'd6;

// APB
localparam integer DLN_PADDR_W = 16;

/* verilator lint_on UNUSEDPARAM */
