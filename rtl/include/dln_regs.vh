// Register map of dln_ (byte addresses on the APB bus)

// Every unit includes the whole file and reads only its own fields.
/* verilator lint_off UNUSEDPARAM */

// CONTROL
localparam [15:0] DLN_REG_ID = 16'h0000;
localparam [15:0] DLN_REG_CTRL = 16'h0004;
localparam [15:0] DLN_REG_IRQ_STATUS = 16'h0008;
localparam [15:0] DLN_REG_IRQ_ENABLE = 16'h000C;
localparam [15:0] DLN_REG_CFG_ERR = 16'h0010;

localparam [31:0] DLN_ID_VALUE = 32'h444C_4E00;  // "DLN", low byte is the build's FFT_MAX_LOG2
localparam integer DLN_CTRL_ENABLE = 0;
localparam integer DLN_CTRL_SOFT_RESET = 1;

// interrupt and status bits
localparam integer DLN_IRQ_W = 10;
localparam integer DLN_IRQ_IN_OVF = 0;
localparam integer DLN_IRQ_DECODED = 1;
localparam integer DLN_IRQ_DECODE_ERR = 2;
localparam integer DLN_IRQ_LOCK = 3;
localparam integer DLN_IRQ_LOCK_LOST = 4;
localparam integer DLN_IRQ_CFG_ERR = 5;
localparam integer DLN_IRQ_MISMATCH = 6;
localparam integer DLN_IRQ_OUT_DROP = 7;
localparam integer DLN_IRQ_PRE_BUSY = 8;
localparam integer DLN_IRQ_WEAK = 9;

// configuration error causes (DLN_REG_CFG_ERR, sticky, cleared with IRQ bit 5)
localparam integer DLN_CFGERR_CELLS = 0;  // cell count above C_max, a count of 0 or C of 0
localparam integer DLN_CFGERR_GRID = 1;  // Dx grid above its store
localparam integer DLN_CFGERR_TABLE = 2;  // CP or TR count above the build's list
localparam integer DLN_CFGERR_PILOT = 3;  // Dx or Dy out of range
// bit 4 reserved
localparam integer DLN_CFGERR_FDI = 5;  // Nr or permutation out of range
localparam integer DLN_CFGERR_CP_PAIR = 6;  // no two continual pilots within N/32 carriers

// ACQUISITION REGISTERS (live, word w at DLN_ACQ_BASE + 4w)
localparam [15:0] DLN_ACQ_BASE = 16'h0040;
localparam integer DLN_ACQ_WORDS = 16;
localparam integer DLN_ACQ_W = 32 * DLN_ACQ_WORDS;

localparam integer DLN_A_INIT = 0;
localparam integer DLN_A_INIT_LOG2_LSB = 0;  // [3:0] initial FFT size, reset 11
localparam integer DLN_A_INIT_GI_LSB = 4;  // [6:4] initial guard list entry, reset 0
localparam integer DLN_A_INIT_GICNT_LSB = 8;  // [11:8] guard list length 1..8, reset 1
localparam integer DLN_A_GI01 = 1;  // [10:0] fraction 0, [26:16] fraction 1, x 4096
localparam integer DLN_A_GI23 = 2;
localparam integer DLN_A_GI45 = 3;
localparam integer DLN_A_GI67 = 4;
localparam integer DLN_A_PRE_LEN = 5;  // [10:0] C length, reset 542; [26:16] B length, reset 482
localparam integer DLN_A_PRE_THR = 6;  // [4:0] forgetting shift, reset 10; [15:8] factor x 16, reset 48; [31:16] floor, reset 64
localparam integer DLN_A_SIG = 7;  // [5:0] search range, reset 32; [14:8] S1 threshold, reset 40; [24:16] S2 threshold, reset 80; [30:26] narrow range, reset 3
localparam integer DLN_A_SIG_SCR = 8;  // [15:0] scrambler taps, [31:16] init; reset 0 (no scrambling)
localparam integer DLN_A_SIZE_MAP0 = 9;  // S2 0..7, 4 bits each, log2 size or 0 unmapped
localparam integer DLN_A_SIZE_MAP1 = 10;  // S2 8..15
localparam integer DLN_A_NP2 = 11;  // P2 symbols per frame, 4 bits per size, 1K in [3:0] to 32K in [23:20]
localparam integer DLN_A_SYNC = 12;  // [7:0] lock count, reset 4; [15:8] tolerance in samples, reset 8; [31:16] window backoff, reset 0
localparam integer DLN_A_TRACK = 13;  // [15:0] preamble tolerance, reset 64; [19:16] averaging shift, reset 2; [23:20] warm frames, reset 1
localparam integer DLN_A_TRACK_WARM_LSB = 20;  // [23:20] whole warm frames before the output
localparam integer DLN_A_TRK = 14;  // [5:0] integer search range; [8] search enable; [9] loop enable; loop shifts in [31:12]
localparam integer DLN_A_MER_CTRL = 15;  // [3:0] averaging, 2^x symbols; [23:8] loss threshold; [31:24] loss count, 0 off

// RECEIVING-MODE RESET VALUES
localparam [31:0] DLN_TRACK_RESET = 32'h0012_0040;  // one warm frame
localparam [31:0] DLN_TRK_RESET = 32'h3016_2200;  // loops on, Kpf 2, Kif 6, Kpr 1, Kir 0, Kc 3, search off
localparam [31:0] DLN_MER_CTRL_RESET = 32'h0408_1801;  // 2 pairs averaged, loss at 2072 (15 dB) for 4 pairs

// SYMBOL-PATH REGISTERS (live copy at DLN_SYM_BASE + 4w, adopted into a shadow bank at a frame start)
localparam [15:0] DLN_SYM_BASE = 16'h0100;
localparam integer DLN_SYM_WORDS = 18;
localparam integer DLN_SYM_W = 32 * DLN_SYM_WORDS;

localparam integer DLN_S_PILOT = 0;  // [5:0] Dx, [12:8] Dy, [21:16] P2 spacing, [24] TR enable
localparam integer DLN_S_CARRIERS = 1;  // [14:0] bin of carrier 0, [30:16] active carriers
localparam integer DLN_S_SPOFF = 2;  // [14:0] scattered-pilot offset (extended carriers)
localparam integer DLN_S_CELLS = 3;  // [14:0] data cells, data symbol; [30:16] data cells, P2 symbol
localparam integer DLN_S_TABLES = 4;  // [11:0] CP count, [25:16] TR count
localparam integer DLN_S_PRBS = 5;  // [15:0] taps, [31:16] init
localparam integer DLN_S_PN = 6;  // [15:0] taps, [31:16] init
localparam integer DLN_S_LFSR_LEN = 7;  // [4:0] PRBS length, [12:8] PN length
localparam integer DLN_S_BOOST01 = 8;  // [15:0] 1/A scattered, [31:16] 1/A continual, x 2^16
localparam integer DLN_S_BOOST23 = 9;  // [15:0] 1/A edge, [31:16] 1/A P2
localparam integer DLN_S_CHEST = 10;  // [0] cubic, [2:1] time filter, [6:4] filter shift, [13:8] CSI shift
localparam integer DLN_S_FDI = 11;  // [3:0] Nr, [4] independent sequences
localparam integer DLN_S_FDI_TAPS = 12;  // [13:0] even taps, [29:16] odd taps
localparam integer DLN_S_PERM_E0 = 13;  // even permutation, entries 0..7, 4 bits each
localparam integer DLN_S_PERM_E1 = 14;  // entries 8..13
localparam integer DLN_S_PERM_O0 = 15;
localparam integer DLN_S_PERM_O1 = 16;
localparam integer DLN_S_SPARE = 17;

// STATUS AND READBACK (read only)
localparam [15:0] DLN_REG_STATE = 16'h0200;  // [2:0] state, [4] lock, [11:8] FFT log2, [14:12] guard entry, [17:15] known flags, [31:20] symbols per frame
localparam [15:0] DLN_REG_GUARD_LEN = 16'h0204;
localparam [15:0] DLN_REG_FREQ_WORD = 16'h0208;
localparam [15:0] DLN_REG_PHASE_WORD = 16'h020C;
localparam [15:0] DLN_REG_RATE_WORD = 16'h0210;
localparam [15:0] DLN_REG_PRE_FRAC = 16'h0214;
localparam [15:0] DLN_REG_SIG_RESULT = 16'h0218;  // [2:0] S1, [7:4] S2, [14:8] S1 distance, [24:16] S2 distance
localparam [15:0] DLN_REG_SIG_OFFSET = 16'h021C;  // [6:0] integer offset, [19:16] size, [20] strong, [21] size valid
localparam [15:0] DLN_REG_GI_FRAC = 16'h0220;
localparam [15:0] DLN_REG_TRK_OFFSET = 16'h0224;  // [6:0] integer offset found in the symbol search
localparam [15:0] DLN_REG_PRE_INDEX = 16'h0228;
localparam [15:0] DLN_REG_MER = 16'h022C;  // [15:0] pilot error to reference power x 2^16, [16] valid
localparam [15:0] DLN_REG_LOCK_CAUSE = 16'h0230;  // [2:0] cause of the last loss of lock

// loss-of-lock causes (DLN_REG_LOCK_CAUSE)
localparam [2:0] DLN_LOCK_NONE = 3'd0;
localparam [2:0] DLN_LOCK_TIMING = 3'd1;  // timing miss
localparam [2:0] DLN_LOCK_SIZE = 3'd2;  // size change
localparam [2:0] DLN_LOCK_UNMAPPED = 3'd3;  // unmapped size
localparam [2:0] DLN_LOCK_MER = 3'd4;  // low MER
localparam [2:0] DLN_LOCK_CP_PAIR = 3'd5;  // continual-pilot list gives the search no pair

// COUNTERS (read; a write of any value clears; saturate at all ones)
localparam [15:0] DLN_REG_CNT_IN_OVF = 16'h0240;
localparam [15:0] DLN_REG_CNT_PRE_BUSY = 16'h0244;
localparam [15:0] DLN_REG_CNT_WEAK = 16'h0248;
localparam [15:0] DLN_REG_CNT_DECODE_ERR = 16'h024C;
localparam [15:0] DLN_REG_CNT_MISMATCH = 16'h0250;
localparam [15:0] DLN_REG_CNT_DROP_SYM = 16'h0254;
localparam [15:0] DLN_REG_CNT_DROP_CELL = 16'h0258;
localparam [15:0] DLN_REG_CNT_LOCK_LOST = 16'h025C;
localparam [15:0] DLN_REG_CNT_SYM_OUT = 16'h0260;
localparam [15:0] DLN_REG_CNT_FRAMES = 16'h0264;
localparam [15:0] DLN_REG_CNT_PRE_MISS = 16'h0268;

// TABLE APERTURES (one 32-bit word per entry)
localparam [15:0] DLN_TBL_CP_BASE = 16'h2000;  // [14:0] carrier, [15] PRBS bit
localparam [15:0] DLN_TBL_TR_BASE = 16'h4000;  // [14:0] carrier
localparam [15:0] DLN_TBL_SIG_BASE = 16'h5000;  // word k: [7:0] bit k of S1 signatures, [23:8] bit k of S2 signatures
localparam [15:0] DLN_TBL_PMAP_BASE = 16'h5400;  // word w: bit b is preamble bin 32w+b
localparam integer DLN_TBL_PMAP_WORDS = 32;
localparam integer DLN_TBL_SIG_WORDS = 256;

/* verilator lint_on UNUSEDPARAM */
