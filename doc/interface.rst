Interface specification
=======================

dln_top is one synchronous block on ``clk`` (64 MHz). It takes 12-bit complex
samples from a down-converter, finds the preamble, decodes its signature,
measures the guard interval and the frame length, locks its symbol timing and
delivers the de-interleaved data cells of every P2 and data symbol, equalized
and with a channel-state weight, on an AXI4-Stream master. Firmware controls it
through APB4 and loads every table it needs. No table of a broadcast standard
is built in.

This document is the reference for the testbench. Where the RTL and this text
disagree, this text decides which one is fixed.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, rising edge
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low; deassertion is synchronized inside
   * - ``in_valid``
     - in
     - 1
     - Sample strobe
   * - ``in_i``, ``in_q``
     - in
     - 12
     - Sample, two's complement, full scale -2048 to 2047
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1
     - AXI4-Stream handshake
   * - ``m_axis_tdata``
     - out
     - 32
     - ``{CSI[7:0], Q[11:0], I[11:0]}``
   * - ``m_axis_tuser``
     - out
     - 14
     - ``{P2 cell, first cell of symbol, symbol index[11:0]}``
   * - ``m_axis_tlast``
     - out
     - 1
     - Last cell of a symbol
   * - ``paddr``
     - in
     - 16
     - APB4 byte address; bits 1:0 are ignored
   * - ``psel``, ``penable``, ``pwrite``, ``pwdata[31:0]``, ``pstrb[3:0]``, ``pprot[2:0]``
     - in
     -
     - APB4 request; ``pprot`` is ignored
   * - ``prdata[31:0]``, ``pready``, ``pslverr``
     - out
     -
     - APB4 response
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled status bit is set

The top-level parameter ``FFT_MAX_LOG2`` selects the build: 15 for the large
build (1K to 32K), 13 for the small build (1K to 8K). ``rtl/dln_large.f`` and
``rtl/dln_small.f`` set it.

Sample input
------------

A sample is taken in every cycle in which ``in_valid`` is high. The long-run
rate must not exceed one sample per 7 cycles, measured over any 64 cycles, and
a burst of up to 4 samples in consecutive cycles is absorbed by a 4-entry FIFO.
A sample that finds the FIFO full is dropped. The drop sets IRQ_STATUS bit
IN_OVF and increments CNT_IN_OVF. Samples are ignored, and neither counted nor
flagged, while ``rst_n`` is low, while the core is disabled (CTRL.ENABLE = 0)
and in the cycle of a software reset.

The core works at the rate of the samples it receives. We call one received
sample period ``T``. All lengths below are in samples of this rate.

Transmitted signal
------------------

The core expects frames of this form. The testbench's transmitter follows it
exactly, with tables that the team makes.

Frame
~~~~~

A frame is a preamble of 2,048 samples followed by ``L`` symbols. The first
``NP2`` symbols are P2 symbols and the rest are data symbols. A symbol is a
guard interval of ``G`` samples followed by ``N`` useful samples, where the
guard repeats the last ``G`` useful samples. ``N = 2^n`` with ``n`` from 10 to
``FFT_MAX_LOG2``. ``G = (f * N) / 4096`` where ``f`` is one entry of the guard
list (GI01 to GI67); the list entries must give a whole ``G``. ``NP2`` is given
per FFT size by register NP2. ``L`` is at most 4,095.

Symbols are numbered ``l = 0 .. L-1`` from the first P2 symbol. This is the
symbol index on ``tuser``.

Preamble
~~~~~~~~

Part A is a 1,024-sample block ``A[m]``, the inverse DFT of a set of
preamble cells. With ``Lc`` and ``Lb = 1024 - Lc`` from register PRE_LEN, the
preamble ``p[n]``, ``n = 0 .. 2047``, is:

- ``p[n] = A[n] * exp(j*2*pi*n/1024)`` for ``0 <= n < Lc`` (part C),
- ``p[Lc + m] = A[m]`` for ``0 <= m < 1024`` (part A),
- ``p[Lc + 1024 + m] = A[Lc + m] * exp(j*2*pi*(Lc + m)/1024)`` for
  ``0 <= m < Lb`` (part B).

The preamble cells sit on the active bins of the preamble carrier map. Bin
``b`` (0 to 1023) is the frequency ``(b - 512)/1024`` cycles per sample. Let
``a_0 < a_1 < ... < a_383`` be the 384 bins whose map bit is set. The bits
``s_0 .. s_383`` are the S1 signature (64 bits), the S2 signature (256 bits)
and the S1 signature again. Each is XORed with the scrambler output
``c_k`` (Scrambler, below, with taps and initial state from register SIG_SCR;
taps of zero give ``c_k = 0``). The cells are differentially encoded:
``X[a_0] = 1 - 2*(s_0 ^ c_0)`` and
``X[a_k] = X[a_(k-1)] * (1 - 2*(s_k ^ c_k))`` for ``k > 0``. Every other bin is
zero. The map must have exactly 384 bins set.

The decoded S1 is the signature ``i`` of the eight S1 signatures with the
least distance ``d1 = H(s_0..s_63, S1_i) + H(s_320..s_383, S1_i)`` (at most
128), the decoded S2 the one of sixteen with the least
``d2 = H(s_64..s_319, S2_j)``. A tie goes to the lower index. The decode is
strong when ``d1`` and ``d2`` are both at or below their thresholds in register
SIG. The FFT size is the SIZE_MAP entry of the decoded S2. An entry of 0,
below 10 or above ``FFT_MAX_LOG2`` is unmapped.

Carriers and pilots
~~~~~~~~~~~~~~~~~~~

In a symbol of size ``N``, FFT bin ``b`` (0 to ``N-1``) is the frequency
``(b - N/2)/N`` cycles per sample. The active carriers are
``k = 0 .. C-1`` at bins ``b = K0 + k``, with ``K0`` and ``C`` from register
CARRIERS. Each active carrier of symbol ``l`` has one type, taken by the first
rule that matches:

P2 symbol (``l < NP2``):

#. P2 pilot: ``k mod Dp2 = 0`` or ``k = C-1``.
#. Continual pilot: ``k`` is in the CP list.
#. Reserved tone: ``k`` is in the TR list and TR is enabled.
#. Data cell.

Data symbol (``l >= NP2``):

#. Edge pilot: ``k = 0`` or ``k = C-1``.
#. Scattered pilot: ``(k + Ksp) mod (Dx*Dy) = Dx * (l mod Dy)``.
#. Continual pilot: ``k`` is in the CP list.
#. Reserved tone: ``k`` is in the TR list and TR is enabled.
#. Data cell.

``Dx``, ``Dy``, ``Dp2`` and the TR enable are in register PILOT and ``Ksp`` in
SPOFF. The CP and TR lists are table RAMs of carrier numbers ``k`` in strictly
increasing order, with lengths in register TABLES.

A pilot of type ``t`` on carrier ``k`` of symbol ``l`` is the real value
``A_t * (1 - 2*(w_k ^ pn_l))``. ``w_k`` is the output of the PRBS generator,
which restarts at the start of every symbol and steps once per active carrier
from ``k = 0``. ``pn_l`` is the output of the PN generator, which restarts at
``l = 0`` and steps once per symbol. The boost ``A_t`` of each pilot type is
given to the core as its reciprocal in register BOOST01 and BOOST23
(unsigned, 1/A = value / 65536), and the transmitter uses exactly
``A_t = 65536 / value``. Reserved tones may carry any value. Data cells carry
constellation points of unit mean power.

The bit ``w_k`` of each continual pilot must also be written into bit 15 of its
CP-list entry. The carrier stream takes ``w_k`` from the generator and the
integer-offset search takes it from the table.

Scrambler, PRBS and PN
~~~~~~~~~~~~~~~~~~~~~~

All three are the same generator, a Fibonacci shift register of length ``L``
(1 to 16) with taps ``T`` and initial state ``S`` (fields of the same width).
Each step outputs ``s[0]``, then computes ``f = parity(s & T)`` and sets
``s = (s >> 1) | (f << (L-1))``. The scrambler has ``L = 16``.

Frequency interleaving
~~~~~~~~~~~~~~~~~~~~~~

The ``Cd`` data cells of a symbol are numbered ``p = 0 .. Cd-1`` in increasing
carrier order. ``Cd`` is CELLS.DATA for data symbols and CELLS.P2 for P2
symbols. The transmitter places input cell ``v[q]`` on data cell
``p = H(q)``. The core outputs, for ``q = 0 .. Cd-1`` in that order, the cell
received on data cell ``H(q)``. Symbols with even ``l`` use the even sequence
``H0``, odd ones ``H1``.

A sequence is generated with ``Nr`` (register FDI) and its own taps and bit
permutation. ``R'`` is an ``Nr-1``-bit word: ``R'_0 = R'_1 = 0``,
``R'_2 = 1``, and for ``i > 2``
``R'_i = (R'_(i-1) >> 1) | (parity(R'_(i-1) & taps) << (Nr-2))``. ``R_i`` has
bit ``perm[j]`` equal to bit ``j`` of ``R'_i``. The candidate is
``(i mod 2) * 2^(Nr-1) + R_i``. Candidates of ``Cd`` or more are skipped, and
the kept ones in order of ``i`` are ``H(0), H(1), ...``. The firmware must give
sequences that are permutations of ``0 .. Cd-1``.

With FDI.INDEPENDENT = 0 the odd sequence is taken to be the inverse of the
even one, and the odd taps and permutation are not used. The core then uses
one in-place exchange per symbol. With FDI.INDEPENDENT = 1 the two sequences
are free and each symbol is written linearly and read out in a separate pass.
For sequences that are inverse of each other the output is the same in both
modes.

Offsets and the words sent to the front end
-------------------------------------------

The front end resamples and derotates the input. Output sample ``n`` of the
front end is the input interpolated at time ``n * (1 + rate * 2^-32)``, where
``rate`` is the signed 24-bit rate word. It is then multiplied by
``exp(-j*2*pi*phi_n)``, where ``phi`` advances by ``freq * 2^-32`` each output
sample and the phase word (``* 2^-16`` turns) is added. A positive frequency
word removes a positive carrier offset. One carrier of a 1K symbol is
``2^22`` in the frequency word. A positive rate word is a receiver clock faster
than the transmitter's.

Every acquisition estimate is added to the current word (the preamble's coarse
fractional offset and its integer offset, the guard correlator's fractional
offset, the timing drift's rate estimate and the integer search), never
written over it. The words are readable in FREQ_WORD, PHASE_WORD and
RATE_WORD.

Acquisition and tracking
------------------------

STATE.STATE shows where acquisition is:

.. list-table::
   :header-rows: 1

   * - Value
     - Name
     - Meaning
   * - 0
     - IDLE
     - CTRL.ENABLE is 0
   * - 1
     - SEARCH
     - No strong decode yet
   * - 2
     - GUARD
     - FFT size adopted, guard interval being measured
   * - 3
     - FRAME
     - Guard adopted, symbols per frame being counted
   * - 4
     - SYNC
     - Symbol timing locking
   * - 5
     - OFFSET
     - Integer carrier search on the first symbols
   * - 6
     - TRACK
     - Cells are output

The frame parameters are adopted only in this order: the FFT size from a strong
decode, then the guard interval, then the symbol count at the preamble after
the guard. The guard is adopted at the first preamble after the size at which
the histogram of guard estimates since the last adoption has a most frequent
entry backed by at least two symbol periods. Estimates are kept across a
preamble that does not adopt. A new
FFT size resets the guard to its initial entry and the symbol count to its
initial value (4,095), and the state returns to GUARD. The initial FFT size and
guard entry are in register INIT. The adopted values, or the initial ones
until a value is adopted, are readable in STATE and GUARD_LEN, and STATE.KNOWN
has one bit each for size, guard and count. After a reset STATE shows the
initial values of INIT's reset and 4,095 symbols.

Preamble detection is armed about 3,072 samples after a reset, a software
reset or a change of PRE_LEN. Once armed, a preamble is detected whatever
precedes it: symbols, noise or silence. The sample index wraps after 2^32
samples, and detection does not depend on its value. PRE_LEN must change only while the
core is disabled, and Lc and Lb must each be at least 64. The sample index of
PRE_INDEX counts from 0 at the first input sample after a reset, a software
reset or the setting of ENABLE.

In SYNC the symbol timing is corrected from the guard correlator's symbol
peaks. After SYNC.LOCK_COUNT consecutive measurements within SYNC.TOLERANCE
samples, STATE.LOCK is set, IRQ bit LOCK is set, and the state goes to OFFSET
when TRK.SEARCH_ENABLE is 1 or to TRACK otherwise. The integer search takes at
most two symbols, outputs no cells, and adds its result to the frequency word.
Output starts with the first P2 symbol of the next frame.

In TRACK every strong decode is checked. Tracking ends when a preamble arrives
more than TRACK.TOLERANCE samples from its expected place, or when a strong
decode's size differs from the current one or is unmapped. A weak decode
increments CNT_WEAK and is ignored, and so is a preamble that finds the capture
banks busy (CNT_PRE_BUSY). When tracking ends, STATE.LOCK clears, IRQ bits
LOCK_LOST is set, CNT_LOCK_LOST increments, symbols whose window precedes the
ending preamble finish their output, and acquisition restarts at GUARD with
the controller's reset rules.

Cell output
-----------

Each P2 and data symbol in TRACK gives exactly ``Cd`` beats, one per data
cell, in the order of Frequency interleaving above. Symbols come out in the
order they were received.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Format
   * - I
     - tdata[11:0]
     - Equalized cell, real part, signed, 1.0 = 512, saturated
   * - Q
     - tdata[23:12]
     - Imaginary part, same format
   * - CSI
     - tdata[31:24]
     - ``min(255, floor(|H|^2 / 2^CSI_SHIFT))``
   * - symbol index
     - tuser[11:0]
     - ``l`` of the symbol
   * - first
     - tuser[12]
     - High on ``q = 0``
   * - P2
     - tuser[13]
     - High on every cell of a P2 symbol
   * - tlast
     -
     - High on ``q = Cd - 1``

``H`` is the channel estimate of the cell's carrier, as the ratio of the
received FFT bin (an unnormalized DFT of the 12-bit input samples, in
integer units) to the transmitted cell value. The equalized cell is the
received bin divided by ``H``. CSI_SHIFT is a field of register CHEST.

Channel estimation uses the pilots of the current symbol and the scattered
pilots of earlier symbols of the same frame held on the ``Dx`` grid. The
estimate on the grid comes from the latest symbol that carried a pilot there,
and frequency interpolation is linear. P2 pilots initialize the grid at the
start of each frame. A dropped symbol leaves its grid positions unusable
until a later symbol or the next P2 refreshes them, and cells there are
interpolated from their neighbours in the meantime.

The stream follows AXI4-Stream: once ``m_axis_tvalid`` is high, the beat
stays unchanged until ``m_axis_tready`` is high in a rising edge. Backpressure
of any length is allowed. The output has an elastic buffer of 1,024 cells
(large build) or 512 (small build). When it fills, the symbol path stalls back
to the FFT readout. If a readout has not finished when its buffer is needed for
the next symbol, that symbol is dropped whole (Errors, below). A cell that is
output is never wrong and every symbol that starts on the output ends with its
``tlast``, unless ``rst_n`` is asserted.

APB4
----

The slave follows AMBA APB4. Register accesses complete with no wait state
(``pready`` high in the first access cycle). Table accesses complete within 16
wait states. ``pslverr`` is set for an address that is neither a register nor a
table entry, for a write to a read-only register, and for a table index at or
above the build's list length. A failed write changes nothing, and a failed read
returns 0. ``pstrb`` selects the bytes written into registers; table writes
ignore it and write the whole entry. Reserved bits read 0.

Register map
------------

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x444C4E0F / 0x444C4E0D
     - [7:0] FFT_MAX_LOG2 of the build
   * - 0x004
     - CTRL
     - RW
     - 0
     - [0] ENABLE; [1] SOFT_RESET, write 1 to reset, reads 0
   * - 0x008
     - IRQ_STATUS
     - W1C
     - 0
     - Bits in Interrupts, below
   * - 0x00C
     - IRQ_ENABLE
     - RW
     - 0
     - Same bits
   * - 0x010
     - CFG_ERR
     - RO
     - 0
     - [0] cells, [1] grid, [2] table length, [3] pilot spacing, [4] size,
       [5] interleaver; sticky, cleared with IRQ_STATUS bit CFG_ERR
   * - 0x040
     - INIT
     - RW
     - 0x10B
     - [3:0] initial FFT log2; [6:4] initial guard entry; [11:8] guard list
       length, 1 to 8
   * - 0x044 .. 0x050
     - GI01 .. GI67
     - RW
     - 0x20
     - Guard fractions x 4096: [10:0] entry 2i, [26:16] entry 2i+1
   * - 0x054
     - PRE_LEN
     - RW
     - 0x01E2021E
     - [10:0] Lc (542), [26:16] Lb (482)
   * - 0x058
     - PRE_THR
     - RW
     - 0x0040300A
     - [4:0] forgetting shift; [15:8] threshold factor x 16; [31:16] floor
       of the detection metric (the sum of the two branch magnitudes over
       16). The threshold is the larger of the floor and the factor times the
       forgotten mean of the metric; a preamble starts when the metric
       exceeds it and each branch magnitude over 16 exceeds half of it.
   * - 0x05C
     - SIG
     - RW
     - 0x0C502820
     - [5:0] search range in preamble carriers, up to 32; [14:8] S1
       threshold; [24:16] S2 threshold; [30:26] narrow range in preamble
       carriers, up to 10, used once a decode has been accepted
   * - 0x060
     - SIG_SCR
     - RW
     - 0
     - [15:0] scrambler taps, [31:16] initial state
   * - 0x064
     - SIZE_MAP0
     - RW
     - 0
     - FFT log2 of S2 = 0 .. 7, 4 bits each, 0 unmapped
   * - 0x068
     - SIZE_MAP1
     - RW
     - 0
     - S2 = 8 .. 15
   * - 0x06C
     - NP2
     - RW
     - 0x111111
     - P2 symbols per frame, 4 bits per size, 1K in [3:0] to 32K in [23:20]
   * - 0x070
     - SYNC
     - RW
     - 0x00000804
     - [7:0] LOCK_COUNT; [15:8] TOLERANCE in samples; [31:16] window backoff
       in samples
   * - 0x074
     - TRACK
     - RW
     - 0x00020040
     - [15:0] TOLERANCE in samples; [19:16] arrival averaging, 2^x frames.
       At lock the preamble of the accepted decode is measured against the
       symbol timing, and its error alone moves the windows from the next
       frame on; later preambles are averaged in blocks of 2^x
   * - 0x078
     - TRK
     - RW
     - 0
     - [5:0] integer search range in carriers, up to 32; [8] SEARCH_ENABLE;
       [9] LOOP_ENABLE; [15:12] frequency proportional shift; [19:16]
       frequency integral shift; [23:20] rate proportional shift; [27:24]
       rate integral shift; [31:28] common-phase shift (Tracking loops)
   * - 0x07C
     - MER_CTRL
     - RW
     - 0
     - [3:0] MER averaging, 2^x symbols; [23:8] LOSS_THRESHOLD in MER units;
       [31:24] LOSS_COUNT in symbols, 0 turns the MER loss of lock off
   * - 0x100
     - PILOT
     - RW, banked
     - 0
     - [5:0] Dx; [12:8] Dy; [21:16] Dp2; [24] TR enable
   * - 0x104
     - CARRIERS
     - RW, banked
     - 0
     - [14:0] K0, the bin of carrier 0; [30:16] C, active carriers
   * - 0x108
     - SPOFF
     - RW, banked
     - 0
     - [14:0] Ksp
   * - 0x10C
     - CELLS
     - RW, banked
     - 0
     - [14:0] DATA cells per data symbol; [30:16] P2 cells per P2 symbol
   * - 0x110
     - TABLES
     - RW, banked
     - 0
     - [11:0] CP list length; [25:16] TR list length
   * - 0x114
     - PRBS
     - RW, banked
     - 0
     - [15:0] taps; [31:16] initial state
   * - 0x118
     - PN
     - RW, banked
     - 0
     - [15:0] taps; [31:16] initial state
   * - 0x11C
     - LFSR_LEN
     - RW, banked
     - 0
     - [4:0] PRBS length; [12:8] PN length
   * - 0x120
     - BOOST01
     - RW, banked
     - 0
     - [15:0] 1/A scattered; [31:16] 1/A continual
   * - 0x124
     - BOOST23
     - RW, banked
     - 0
     - [15:0] 1/A edge; [31:16] 1/A P2
   * - 0x128
     - CHEST
     - RW, banked
     - 0
     - [0] cubic (must be 0 in this release); [2:1] time filter (0 hold);
       [6:4] filter shift; [13:8] CSI_SHIFT
   * - 0x12C
     - FDI
     - RW, banked
     - 0
     - [3:0] Nr; [4] INDEPENDENT
   * - 0x130
     - FDI_TAPS
     - RW, banked
     - 0
     - [13:0] even taps; [29:16] odd taps
   * - 0x134, 0x138
     - PERM_E0, PERM_E1
     - RW, banked
     - 0
     - Even permutation, entry ``j`` in bits [4j+3:4j] of the pair
   * - 0x13C, 0x140
     - PERM_O0, PERM_O1
     - RW, banked
     - 0
     - Odd permutation
   * - 0x200
     - STATE
     - RO
     - 0xFFF00B00
     - [2:0] STATE; [4] LOCK; [11:8] FFT log2; [14:12] guard entry; [17:15]
       KNOWN (size, guard, count); [31:20] symbols per frame
   * - 0x204
     - GUARD_LEN
     - RO
     - 16
     - [14:0] G in samples
   * - 0x208
     - FREQ_WORD
     - RO
     - 0
     - Frequency word
   * - 0x20C
     - PHASE_WORD
     - RO
     - 0
     - [15:0] phase word
   * - 0x210
     - RATE_WORD
     - RO
     - 0
     - Rate word, sign-extended
   * - 0x214
     - PRE_FRAC
     - RO
     - 0
     - Last coarse fractional estimate, frequency-word units
   * - 0x218
     - SIG_RESULT
     - RO
     - 0
     - [2:0] S1; [7:4] S2; [14:8] d1, saturated at 127; [24:16] d2
   * - 0x21C
     - SIG_OFFSET
     - RO
     - 0
     - [6:0] integer offset in preamble carriers, signed; [19:16] FFT log2;
       [20] strong; [21] size valid
   * - 0x220
     - GI_FRAC
     - RO
     - 0
     - Last guard-correlator fractional estimate, frequency-word units
   * - 0x224
     - TRK_OFFSET
     - RO
     - 0
     - [6:0] integer offset of the symbol search, signed carriers
   * - 0x228
     - PRE_INDEX
     - RO
     - 0
     - Sample index of the start of the last decoded preamble
   * - 0x22C
     - MER
     - RO
     - 0
     - [15:0] pilot error power over reference power x 2^16, saturated;
       [16] valid. The MER in dB is ``10*log10(65536 / value)``
   * - 0x230
     - LOCK_CAUSE
     - RO
     - 0
     - [2:0] cause of the last loss of lock: 1 timing miss, 2 size change,
       3 unmapped size, 4 low MER
   * - 0x240 .. 0x268
     - CNT_*
     - RC
     - 0
     - Counters, 32 bits, saturating; a write clears
   * - 0x2000
     - CP list
     - table
     -
     - Entry ``i`` at 0x2000 + 4i: [14:0] carrier ``k``; [15] ``w_k``
   * - 0x4000
     - TR list
     - table
     -
     - Entry ``i`` at 0x4000 + 4i: [14:0] carrier ``k``
   * - 0x5000
     - Signatures
     - table
     -
     - Word ``k`` (0 to 255): [7:0] bit ``k`` of S1 signatures 0..7 (``k`` < 64);
       [23:8] bit ``k`` of S2 signatures 0..15
   * - 0x5400
     - Preamble map
     - table
     -
     - Word ``w`` (0 to 31): bit ``b`` is bin ``32w + b``

The counters are CNT_IN_OVF (0x240), CNT_PRE_BUSY (0x244), CNT_WEAK (0x248),
CNT_DECODE_ERR (0x24C), CNT_MISMATCH (0x250), CNT_DROP_SYM (0x254),
CNT_DROP_CELL (0x258), CNT_LOCK_LOST (0x25C), CNT_SYM_OUT (0x260, symbols
output whole, counted at ``tlast``), CNT_FRAMES (0x264, frame starts in
TRACK) and CNT_PRE_MISS (0x268, frame starts in TRACK whose preamble window
passed with no peak). Each event is counted once,
so a mismatched symbol adds one to CNT_MISMATCH.

Table lengths are 2,048 CP entries and 512 TR entries in the large build, 512
and 256 in the small one.

Shadow banks
~~~~~~~~~~~~

Registers marked banked are written into a live copy and read back from it.
At each strong decode of a preamble with a mapped size, the live copy is
adopted into the idle one of two banks. The symbols whose windows follow that
preamble use the new bank, and the symbols before it, including the one still
in the FFT, finish with the old one. A write in the same cycle as an adoption
reaches the next adoption.

Interrupts
----------

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - 0
     - IN_OVF
     - Input sample dropped
   * - 1
     - DECODED
     - Strong decode with a mapped size
   * - 2
     - DECODE_ERR
     - Strong decode with an unmapped size or one above the build
   * - 3
     - LOCK
     - STATE.LOCK set
   * - 4
     - LOCK_LOST
     - Tracking ended
   * - 5
     - CFG_ERR
     - A configuration error (CFG_ERR register)
   * - 6
     - MISMATCH
     - A symbol's data-cell count differs from CELLS
   * - 7
     - OUT_DROP
     - A symbol dropped
   * - 8
     - PRE_BUSY
     - A preamble ignored because the capture banks were busy
   * - 9
     - WEAK
     - A decode above a distance threshold

``irq`` is ``|(IRQ_STATUS & IRQ_ENABLE)``. A write of 1 clears a status bit. If
an event sets a bit in the same cycle as a write of 1 clears it, the bit stays
set.

Errors
------

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
   * - Input FIFO full
     - Sample dropped; IN_OVF, CNT_IN_OVF
   * - Preamble while the capture banks are busy
     - Preamble ignored; PRE_BUSY, CNT_PRE_BUSY
   * - Decode above a distance threshold
     - Parameters unchanged; WEAK, CNT_WEAK
   * - Strong decode with an unmapped size or one above the build
     - Parameters unchanged, tracking ends if it was on; DECODE_ERR,
       CNT_DECODE_ERR
   * - Configuration beyond a build limit
     - The symbol path does not start; CFG_ERR with its cause
   * - A symbol's data-cell count differs from CELLS
     - That symbol is dropped whole, the symbols before and after it are
       output complete; MISMATCH, CNT_MISMATCH, OUT_DROP, CNT_DROP_SYM,
       CNT_DROP_CELL
   * - Readout not finished when its buffer is needed
     - That symbol is dropped whole; OUT_DROP, CNT_DROP_SYM, CNT_DROP_CELL
       (by the symbol's programmed cell count)

A configuration is beyond a build limit when CELLS.DATA or CELLS.P2 exceeds
the build's ``C_max`` (28,672 large, 6,912 small), when ``C / Dx + 1`` exceeds
the grid store (4,864 large, 2,560 small), when a table length exceeds its
list, when ``Dx`` or ``Dy`` is 0 or ``Dx * Dy`` exceeds 64, or when ``Nr`` is
not 10 to 15 or a permutation entry is ``Nr - 1`` or more.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - APB table write and a data-path read of the same entry
     - Order is free; the read returns the old or the new entry. Firmware
       changes tables only while the core is disabled or the entry is unused.
   * - W1C clear and a new event on the same bit
     - The bit stays set
   * - Software reset and an offered output beat
     - The beat stays offered until it is taken; no later beat follows
   * - Register write and its adoption at a preamble
     - The adoption takes the value before the write
   * - Counter clear and an increment in the same cycle
     - The counter reads 0 afterwards
   * - Two events of one counter in one cycle
     - Both are counted

Resets
------

``rst_n`` clears every register, counter, table-free state and in-flight
symbol. Table contents are undefined after power-up and kept across
``rst_n``. While ``rst_n`` is low, ``m_axis_tvalid``, ``pready``, ``pslverr``
and ``irq`` are low, and input samples are ignored. The release of ``rst_n``
passes a two-stage synchronizer, so the core leaves reset at the second rising
edge of ``clk`` after ``rst_n`` rises. An APB access may start in the cycle
that begins with the first rising edge of ``clk`` after ``rst_n`` rises. If
its setup phase falls in that cycle, it completes with one wait state; later
register accesses have none.

A software reset (CTRL.SOFT_RESET written with 1) acts in the access cycle of
that write, so an access that starts in the next cycle sees its result. It clears
acquisition, tracking, the offset words, every in-flight symbol and the
output buffer, and returns the state to SEARCH (or IDLE when ENABLE is 0). It
keeps every register, counter, status bit and table. The APB port keeps
working. An output beat already offered stays offered until taken.

Clearing CTRL.ENABLE has the same effect on the data path as a software reset,
from the access cycle of that write, and holds it there until ENABLE is set
again. ENABLE is 0 after a reset, so the data path is held in this state from
the first cycle after ``rst_n`` rises.

Build limits
------------

.. list-table::
   :header-rows: 1

   * - Limit
     - Large build
     - Small build
   * - FFT sizes
     - 1K to 32K
     - 1K to 8K
   * - Data cells per symbol, ``C_max``
     - 28,672
     - 6,912
   * - Dx-grid carriers
     - 4,864
     - 2,560
   * - CP list entries
     - 2,048
     - 512
   * - TR list entries
     - 512
     - 256
   * - Guard list entries
     - 8
     - 8
   * - Output elastic buffer
     - 1,024 cells
     - 512 cells
   * - Integer search range
     - plus or minus 32 carriers
     - plus or minus 32 carriers

Rules for parts not yet built
-----------------------------

These rules hold once the parts behind them are built. This release does not
implement them, and the README lists them as known issues.

- In tracking, when the pilot-based MER stays below a programmable threshold
  for a programmable number of consecutive symbols, tracking ends as for a
  timing miss and acquisition restarts, the integer search included.
- When a stalled readout can no longer finish before the swap that needs its
  buffer, the symbol is dropped at the de-interleaver's input and counted, and
  its readout goes on at full rate, so that channel estimation and tracking
  receive the pilots of every symbol.
- The fine-frequency, common-phase and sample-clock loops use only pairs of
  consecutive data symbols of one frame.

Internal formats
----------------

These formats hold at unit boundaries. They are not visible at the ports but
the unit testbenches use them.

.. list-table::
   :header-rows: 1

   * - Item
     - Format
   * - Sample after the front end
     - 12-bit I and Q, signed, same scale as the input
   * - Sample index
     - 32 bits, free running, one per front-end output sample
   * - FFT word
     - ``{Q[11:0], I[11:0]}`` mantissa; value = mantissa x 2^exponent, with
       the exponent per symbol (5 bits) in the descriptor; unnormalized DFT
   * - Delay-line read data
     - The word of a delay-line read in its result cycle, and zero in every
       other cycle. A software reset drops the reads in flight.
   * - Carrier stream
     - FFT word, type (data, scattered, continual, edge, P2, reserved), pilot
       reference bit, boost index, carrier ``k``, first, last, abort, descriptor
   * - Channel estimate
     - 12-bit I and Q mantissa with the symbol exponent
   * - Equalized cell
     - 12-bit I and Q, 1.0 = 512
   * - CSI
     - 8 bits as in Cell output

The capture banks hold part A one sample per 24-bit word. Sample ``m`` is in
bank ``(d0 + d1 + d2 + d3 + d4) mod 4`` at address ``m >> 2``, where ``d`` are
the base-4 digits of ``m``. After the preamble transform, bin ``b`` of the
unshifted DFT is at the position of ``m`` = base-4 digit reversal of ``b``.

Test channels
-------------

The flat channel is a single tap of gain 1. The two multipath profiles are:

.. list-table::
   :header-rows: 1

   * - Profile
     - Delays in samples
     - Power gains
   * - Long echo
     - 0, 2, 17, 36, 75, 137
     - 1, 0.3162, 0.1995, 0.1296, 0.1, 0.1
   * - Twelve taps
     - 0, 1, 3, 4, 5, 7, 8, 12, 17, 24, 29, 49
     - 0.2478, 0.1287, 0.3088, 0.4252, 0.49, 0.0365, 0.1197, 0.1948, 0.4187,
       0.317, 0.2055, 0.1846

The gains are power gains, as the simulator description ("DVB-T2 Receiver:
Physical Layer Simulator", Section 3) gives them in decibels. A tap's
amplitude is the square root, and each seed draws the tap phases once,
uniform over a full turn. SNR is the ratio of the mean signal power at the
receiver input to the noise power in the full sampled band.

Resource counts
---------------

``make synth`` counts as a hardware multiplier every product of two
non-constant signals that synthesis maps to a multiplier, each of at most
18 by 18 bits. Products by constants are shifts and adds and are not counted.
It counts as SRAM the bits of every SRAM macro instantiated through the RAM
wrapper; arrays of 4,096 bits or fewer are flops and are not counted.
