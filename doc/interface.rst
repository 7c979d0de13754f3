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
a burst of up to 4 samples in consecutive cycles is absorbed by a 7-entry FIFO.
Seven entries are the most that input within this rule can fill. The resampler
takes one sample, or two, for each output and starts its outputs at least 6
cycles apart, and a fast transmitter clock adds an output that takes no sample
at most once in 512 outputs. Two runs of 4 samples that start 5 cycles apart,
with one more sample two cycles after the second run and an extra output among
them, fill all seven. The search over every input within the rule is
``dv/py/fe_fifo_depth.py``. The FIFO sits after the derotator, which takes one
sample per cycle, and a sample whose derotated value finds the FIFO full is
dropped 8 cycles after it was taken. A dropped sample still advances the
derotator's phase, so the samples after it keep the phase of their own input
time. The drop sets IRQ_STATUS bit IN_OVF and increments CNT_IN_OVF. Samples
are ignored, and neither counted nor flagged, while ``rst_n`` is low, while the
core is disabled (CTRL.ENABLE = 0) and in the cycle of a software reset.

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
taps and initial state of zero give ``c_k = 0``). The cells are differentially encoded:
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

A pass moves one cell every other cycle, and the address generator examines
16 candidates a cycle. With ``tready`` high, the ``Cd`` beats of a symbol
therefore come out within ``2 Cd + 2^(Nr-4) + 16`` cycles of its first beat.
With FDI.INDEPENDENT = 0 the exchange that reads a symbol also writes the next
one, so there the bound holds while the next symbol's cells are offered
without a gap.

Offsets and the words sent to the front end
-------------------------------------------

The front end derotates and scales every input sample, then resamples. Input
sample ``k``, counted from a reset or a software reset with dropped samples
included, is multiplied by ``5/16 * exp(-j*2*pi*(phi_k + p))``, where
``phi_0 = 0``, ``phi`` advances by ``freq * 2^-32`` with every input sample
and ``p`` is the phase word (``* 2^-16`` turns). Output sample ``n`` is the
derotated input interpolated at time ``n * (1 + rate * 2^-32)`` while the
words stay constant, where ``rate`` is the signed 24-bit rate word. A
positive frequency word removes a positive carrier offset. A positive rate
word is a receiver clock faster than the transmitter's. The first sample after ``rst_n`` is turned with the words'
reset values (0), because the words are loaded in the same cycle.

The frequency word counts cycles per input sample, at the down-converter's
rate. The word that removes a carrier offset therefore does not depend on the
clock offset, and a rate update leaves the carrier where it is. One carrier of
a 1K symbol is ``2^22`` in the frequency word. The loops and the acquisition
measure what is left at the output, where one cycle per input sample is
``1 + rate * 2^-32`` cycles per output sample, so every estimate is added to
the word with a relative error equal to the clock offset, at most 50 ppm:

- In the loops this is a change of loop gain by at most 5 x 10^-5, and the
  frequency path integrates its error to zero, so it costs nothing.
- An acquisition estimate ``e`` made while RATE_WORD is ``r`` is off by
  ``e * r * 2^-32``. RATE_WORD is 0 in the first acquisition after a reset.
  It keeps its value when tracking ends (a software reset clears it), and the largest estimate, an integer
  offset of 32 preamble carriers, is then off by at most 0.0016 carrier at 1K
  and 0.051 carrier at 32K. The guard correlator's fraction, measured after
  the preamble's estimates, takes it out, and the fine loop's pull-in range
  covers it.

The fixed gain of 5/16 leaves room for every rotation of every 12-bit input,
whose magnitude reaches 2,048 times sqrt(2), and for the interpolator's
overshoot, whose largest sum of tap magnitudes is 2.15 (half way between two
input samples). No output sample is clipped, and neither part exceeds 1,944
in magnitude. The gain is exact, and the derotated samples keep 5 fraction
bits through the delay line and 4 through the interpolator, so the only
rounding to 12 bits is at the output. The output keeps the 12-bit format, so
the preamble correlator and capture, the guard correlator, the FFT and
everything after it work at 5/16 of the input's scale.

While tracking, the words change only at one output sample of each gap
between two FFT windows, the gap's update sample ``m`` (FFT window, below).
Outside tracking a word acts from the input sample or output after it changes.
To state where the change lands, the output and input sample times are
written as sums over the words in use:

- Output ``n`` is interpolated at time ``t_n`` in input samples, with
  ``t_0 = 0`` and ``t_(n+1) = t_n + 1 + r_n * 2^-32``, where ``r_n`` is the
  rate word of output ``n``. The times are exact in units of ``2^-32``.
- Output ``n`` is made from the 16 input samples ``floor(t_n) - 7`` to
  ``floor(t_n) + 8``.
- Input sample ``k`` is turned by ``phi_k + p_k``, with ``phi_0 = 0`` and
  ``phi_(k+1) = phi_k + f_k * 2^-32``, where ``f_k`` is the frequency word
  of input sample ``k`` and ``p_k`` its phase word times ``2^-16`` turns.

At an update the new rate word is the rate word of output ``m`` and every
later output, so ``t_m`` is still reached with the old one. The new frequency
and phase words are the words of input sample ``K = floor(t_m) + 1``, the
first input sample after the instant of output ``m``, and of every later one.
Sample ``K`` is therefore turned by ``phi_K + p_new``, where ``phi_K`` holds
the old frequency word's last step, and ``phi_(K+1) = phi_K + f_new * 2^-32``.

Only the outputs whose 16 input samples include both ``K - 1`` and ``K`` see
both words. With RATE_WORD at 0 these are outputs ``m - 7`` to ``m + 7``, so
every output up to ``m - 8`` is made with the old words alone and every one
from ``m + 8`` on with the new words alone. With a rate word ``r`` the span
moves by one output, to ``m - 8`` or ``m + 8``, only where ``t_m`` lies
within ``8 * |r| * 2^-32`` of a whole input sample.

Every acquisition estimate is added to the current word (the preamble's coarse
fractional offset and its integer offset, the guard correlator's fractional
offset, the timing drift's rate estimate and the integer search), never
written over it. The preamble's coarse fractional offset is added only in
SEARCH and GUARD. From the guard's adoption on, a decode adds its integer
offset alone, so the word does not move while the guard correlator measures
its finer fraction, nor after it. The words are readable in FREQ_WORD,
PHASE_WORD and RATE_WORD.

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
the guard. A preamble in FRAME that is busy or not detected leaves the count
running, so the count adopted at the next decode spans both frames. The lock
on it ends at the next preamble (a timing miss). Each symbol peak of a run of regular peaks votes for the nearest listed
guard ``G``, if its estimate is within ``floor(G/8) + 2`` samples of it, with
the weight of the span its estimate covers (1, 2 or 4 symbol periods). The
votes are counted from a preamble on, and the entry with the most weight (the
lower entry on a tie) is adopted at a later preamble once it weighs at least 2. A
preamble that does not adopt keeps the votes. A new
FFT size resets the guard to its initial entry and the symbol count to its
initial value (4,095), and the state returns to GUARD. The initial FFT size and
guard entry are in register INIT. The adopted values, or the initial ones
until a value is adopted, are readable in STATE and GUARD_LEN, and STATE.KNOWN
has one bit each for size, guard and count. The fields of one STATE read
belong to one state, so at the end of tracking a read gives either TRACK (or
OFFSET) with the old values or GUARD with the values of the reset rules.
After a reset STATE shows the initial values of INIT's reset and 4,095
symbols.

Preamble detection is armed about 3,072 samples after a reset, a software
reset or a change of PRE_LEN. Once armed, a preamble is detected whatever
precedes it: symbols, noise or silence. The sample index wraps after 2^32
samples, and detection does not depend on its value. A detection whose metric
reaches its maximum fewer than ``floor(Lc/8)`` samples after the metric itself
first exceeded the threshold (PRE_THR) is dropped without a peak, and a metric
still above the threshold in the next sample starts a new one. The count starts
at that crossing even when a branch passes its own test later. A preamble's metric climbs over
most of ``Lc`` samples above the threshold, while a noise excursion on symbols
peaks just past it. A detection whose maximum does not have the products of
both branches aligned (PRE_THR) is dropped without a peak as well, and the
search that follows counts its rise from the same crossing. A preamble's correlated products are aligned at its peak.
Products of unrelated samples are not, and the C branch takes in products
1,024 samples after the B branch does, so symbols after a silence (such as a
frame sent with silence in place of its preamble) give no detection at any
split. PRE_LEN must change only while the
core is disabled, and Lc and Lb must each be at least 64. The sample index of
PRE_INDEX counts from 0 at the first input sample after a reset, a software
reset or the setting of ENABLE.

The guard correlator runs with the current FFT size until tracking starts.
Until the guard is adopted its window is the shortest listed guard, and every
symbol gives a plateau whose distance from the previous one, less ``N``, is
one guard estimate. From 8K on, a distance with a preamble decode between its
two plateaus spans that preamble and gives no estimate, since the decode
always lands before the first plateau behind its preamble. Below 8K the
decode can come later, and such a distance gives the guard plus the preamble
length, which the plateaus inside the frame outvote. A region of the correlator that is already above its
threshold when the correlator starts, after a new size or a new window, gives
no estimate. No rate word is loaded yet, so a clock offset moves a sample and
its copy ``N`` samples later by ``N`` times the offset, 0.82 sample at 16K and
1.64 samples at 32K for 50 ppm. A full-band correlation falls below zero at
such a shift, so from 16K the correlator takes its samples through a low-pass
filter that narrows the band:

.. list-table::
   :header-rows: 1

   * - FFT size
     - Filter
     - Delay (samples)
     - Normalised correlation at 50 ppm, flat channel
   * - 16K
     - ``[1 2 1] / 4``
     - 1
     - 0.76
   * - 32K, window below 2,048 samples
     - ``[1 2 3 4 3 2 1] / 16``
     - 3
     - 0.79
   * - 32K, window of 2,048 samples or more
     - ``[1 2 1] / 4``
     - 1
     - 0.32

The filter's delay is taken off every symbol peak index. The longer filter
is used at 32K only, because random data over the 128-sample window of 16K at
GI 1/128 would cross the threshold more often through it. It is not used for
a window of 2,048 samples or more either. Such a window's symbol peak is the
top of a broad triangle, and with the narrower band the magnitude there is
about half as large and the energy of the data moves its largest sample by
tens of samples, so the timing would not lock on the long-echo profile. A
window that long only follows an adopted guard of 1/16 or more at 32K, and
there the region threshold of 0.46 below holds up to about 40 ppm on a flat
channel. Before the adoption the window is the shortest listed guard, so the
guard itself is found at 50 ppm.

From the adoption on, the window is the adopted guard, and each symbol gives
one peak at the window's exact alignment. A region of the correlator starts
where the normalised correlation passes 0.61. A region of a window of ``W``
samples ends after ``max(4, floor(W / 32))`` consecutive samples below its
threshold, because the data can pull the broad top of a long window below the
threshold for a few samples and split it into an early region and the real
top. A region gives a symbol peak only if one of its samples above the
threshold has a magnitude ``1.647 |S|`` above ``0.8125 E/2 + 25 * 2^(ceil(log2 W) + 3)``,
where ``S`` is the window's correlation and ``E`` the energy of both windows
at that sample, so near-silent input gives no peak. A region of a window
below 32 samples also needs one sample whose normalised correlation passes
0.9. The test takes no energy from other samples, so a symbol gives its
plateau however much weaker it is than the symbol before it. For a window of
32 samples or more the symbol peak is placed half way
between the first and the last sample of the region that reach its largest
magnitude. The top of a long window is nearly flat for tens of samples, and
the first of those samples alone moves with the data (at 32K on the long-echo profile by up
to about 20 samples with a guard of 256 samples and 44 with one of 2,432). A window of 2,048 samples or
more gives a single broad peak, and before the rate word is loaded the clock
offset and a long echo can hold its top below 0.61 (near 0.59 at 32K, guard
8,192, 30 ppm on the long-echo profile). For such a window a region therefore
starts at 0.46, which random data does not reach over 2,048 samples.

From the guard's adoption on, the guard correlator also measures the
fractional carrier offset left in the frequency word. It gives one vector for
every region that it reports as a symbol peak. Within the region it takes the
window whose samples best match their copies, the sample with the largest
``|S| - E/2``, where ``S`` is the window's correlation and ``E`` the energy of
both windows. Unlike the largest magnitude, this does not follow the energy
of the data moving through the window, and a noise crossing of more energy
than the plateau scores low. If that window's normalised correlation
``|S| / (E/2)`` is above 0.85, the vector is the sum of its newest
``floor(W/2)`` products, scaled one bit less than ``S``. Otherwise it is
``S`` itself.

The newest half is used because on a dispersive channel the echoes of the
previous symbol reach into the first part of the guard, and there the
pilots, which repeat from symbol to symbol, give products of a fixed phase
that do not average out over the peaks. At 32K with a guard of 256 samples
on the long-echo profile (seed 1, no clock offset) the whole window left
0.0058 carrier, the newest half 0.0002. Below 0.85 the copy is decorrelated,
mostly by the clock offset before the rate word is loaded, and the whole
window averages more of that noise. In a NumPy model of the correlator
(``dv/py/gi_fraction_model.py``, 16 runs of 10 peaks, no clock offset) the
RMS error is:

.. list-table::
   :header-rows: 1

   * - Channel and SNR
     - Largest magnitude (carrier)
     - Best match, whole window (carrier)
     - This rule (carrier)
   * - flat, 30 dB
     - 0.0026
     - 0.0006
     - 0.0004
   * - flat, 10 dB
     - 0.0027
     - 0.0020
     - 0.0020
   * - long echo, 30 dB
     - 0.0037
     - 0.0018
     - 0.0010
   * - long echo, 10 dB
     - 0.0035
     - 0.0024
     - 0.0033

The vector is ready ``W`` samples after its window, after the region's peak
has been reported. Only the vector of a region reported as a symbol peak is
summed, and only when its period is regular. The period is the distance
between the middle of its region and that of the symbol peak before it. It is
regular within ``min(N/16, 1024)`` samples of ``N + G``, or of
``N + G + 2048`` when a preamble lies between the two peaks. The first symbol
peak after the correlator starts has no period and is summed. A region whose
middle lies less than ``N`` samples after that of the last symbol peak is
not reported, and if it is the stronger of the two, the next period is
measured from it. A region inside a preamble is summed only within that
tolerance of where the symbol after the frame's last one would have been, or
as the first peak after the correlator starts, so every preamble decode
before tracking starts takes back those of the last two summed vectors whose
peaks lie between 64 samples before the preamble start that the decode
reports and the end of that preamble. Two are kept because at 1K the next
symbol peak can be summed before the decode. At 1K a preamble spans two
symbol periods, and two regions one period apart inside it, with the
decode after the next symbol peak, would leave the first of them summed. The
vectors of up to 64 symbols add up to one, so each weighs as much as its
magnitude. The phase of the sum, in turns, is the offset in carriers of
``N``. The estimate is added to the frequency word once per adoption, within
100 cycles of STATE.LOCK rising. The peak that completes the lock starts
tracking before its vector is ready, so it is not summed. The first window
after lock opens almost a whole symbol later and never sees the change. The
word does not move over the peaks that are summed, and GI_FRAC shows the
estimate. An acquisition that does not reach lock adds no estimate. The
vectors and their take-back show at no port or register.

Over the same span, from the adoption to the start of tracking, the
correlator also sums ``r[n] * conj(r[n-1])`` of its filtered samples. It
uses the cycles in which its multipliers are free, so it skips a sample now
and then, it takes the real and the imaginary part from alternate pairs of
samples, and it stops after 2^22 products. The angle of the sum is the
power-weighted mean frequency of the received spectrum, the centroid ``c``,
in turns per sample times 2^16. It goes to the tracking unit with the
fraction. With ``e`` the clock estimate of the same lock (below), the
tracking unit adds ``floor(e * c / 2^16)`` to FREQ_WORD once both are known,
within 40 cycles of the later of the two. This takes out the part of the
fraction that the clock offset causes (next paragraphs) at every size.
GI_FRAC shows the fraction without this term.


On a flat channel at signal-to-noise ratio ``r`` the phase of one peak has a
variance of ``(1/r + 1/(2 r^2)) / G`` rad^2, so ``K`` peaks give a standard
deviation of ``sqrt((1/r + 1/(2 r^2)) / (G K)) / (2 pi)`` carrier. It depends
on the guard length in samples alone. With the ``K = 8`` peaks of a typical
acquisition we expect these figures:

.. list-table::
   :header-rows: 1

   * - ``G`` (samples)
     - Example
     - 30 dB (carrier)
     - 10 dB (carrier)
   * - 8
     - 1K, 1/128
     - 0.00063
     - 0.0064
   * - 32
     - 1K, 1/32 or 4K, 1/128
     - 0.00031
     - 0.0032
   * - 128
     - 1K, 1/8 or 8K, 1/64
     - 0.00016
     - 0.0016
   * - 256
     - 8K, 1/32 or 32K, 1/128
     - 0.00011
     - 0.0011
   * - 1,024
     - 8K, 1/8 or 32K, 1/32
     - 0.00006
     - 0.0006
   * - 8,192
     - 32K, 1/4
     - 0.00002
     - 0.0002

These figures are for peaks that sum the whole guard. A flat channel above
about 8 dB gives matches above 0.85, whose peaks sum the newest ``G/2``
products, and this term of their variance is then twice as large (the figures
above times 1.41). In the unit test and at the top level the error is set
more by where the window lies and by the echoes than by this term.

A window below 32 samples can take its peak a sample off the alignment, and
at 1K, guard 1/128 and 30 dB we measured three times the figure above. A
dispersive channel adds the echoes of the previous symbol that fall into the
first part of the guard, which the newest half leaves out while the echoes
are shorter than ``G/2``. Before the rate word is loaded, a clock offset ``d`` also moves each
sample against its copy by ``d * N`` samples, and the phase then carries
that shift times the centroid, ``d * N * c / 2^16`` carrier. On a flat
channel the centroid is near zero, but the long-echo profile tilts the
spectrum, and at 32K the error reaches about 0.045 carrier at 50 ppm. The
clock estimate is ``-d * 2^32``, so the term above takes this error out to
within its second order, about 0.003 carrier at 50 ppm. Where the estimate
is 0 (below about 20 ppm at 32K, and at 8K and below) the error stays, at
most about 0.02 carrier at 20 ppm on the long echo, well inside the
frequency loop's pull-in. The shift also lowers the correlation of each
sample with its copy, and the part that no longer matches adds to the noise
of the phase. ``unit_gi`` (``make test``; 32K, guard of 256 samples, 30 dB)
measures these errors against the true offset:

.. list-table::
   :header-rows: 1

   * - Channel and clock offset
     - Fraction alone (carrier)
     - With the clock term (carrier)
   * - flat, receiver clock 50 ppm slow
     - 0.0005
     - 0.0005
   * - flat, receiver clock 50 ppm fast
     - 0.0049
     - 0.0048
   * - long echo, 50 ppm slow
     - 0.0446
     - 0.0007
   * - long echo, 50 ppm fast
     - 0.0388
     - 0.0046

The narrower band of the 32K filter also leaves fewer independent samples in
a window, so with no clock offset its estimate is noisier than the figures
above. On the loops-off 32K runs at GI 1/128 (``make test-long``,
``top_mer_32k_*``: flat, twelve taps and long echo, seed 1, and long echo,
seed 2) FREQ_WORD enters TRACK within 0.0006 carrier of the channel.

In SYNC the symbol timing is corrected from the guard correlator's symbol
peaks. Each peak gives a measurement, the distance from the symbol start
that the timing expects. A measurement within twice SYNC.TOLERANCE moves the
timing by half the distance, truncated toward zero, and continues the run of
measurements. A measurement beyond it moves the timing by the whole distance
and starts the run again. When the run holds SYNC.LOCK_COUNT measurements and
the last one is within SYNC.TOLERANCE itself, STATE.LOCK is set, IRQ bit LOCK
is set, and the state goes to OFFSET when TRK.SEARCH_ENABLE is 1 or to TRACK
otherwise. The halving averages the jitter of the peaks on a dispersive
channel (up to about 15 samples at 32K on the long-echo profile), so the
timing settles within the tolerance even when single peaks do not. SYNC has
no time-out. It ends only at a lock, a strong decode of another size, a
software reset or ENABLE cleared.

The integer search outputs no cells and adds its result to the frequency
word. Output starts with the first P2 symbol of the next frame, or of a later
one when TRACK[23:20] asks for whole warm frames. The symbols windowed in
TRACK before it feed the tracking loops without output (Symbols before the
output).

The search evaluates the ``2R + 1`` offsets of its range ``R`` (TRK[5:0]) one
at a time, each in at most ``2 * CP + 24`` cycles for a CP list of ``CP``
entries, and it has ``4.5 * N`` cycles of every transformed symbol. It
therefore takes at most two symbols when
``floor(4.5 * N / (2 * CP + 24))`` is at least ``R + 1``, and at most
``ceil((2R + 1) / floor(4.5 * N / (2 * CP + 24)))`` symbols otherwise. At the
full range of 32 the list lengths that keep two symbols are:

.. list-table::
   :header-rows: 1

   * - FFT size
     - 1K
     - 2K
     - 4K
     - 8K
     - 16K
     - 32K
   * - CP entries, at most
     - 57
     - 127
     - 267
     - 546
     - 1,105
     - 2,048 (the whole list)

A longer list is allowed and only makes the search take more symbols.

For a candidate ``m`` the search reads the cells at ``k0 + k + m`` for the
carriers ``k`` of the CP list, in list order, as the transform leaves them
(without the readout turn of FFT window, below). Every cell is first multiplied
by ``exp(j*2*pi*k*a/N)``, where ``a`` is the offset ``W = A + B`` that placed
the searched symbol's window, rounded to four significant bits. Each turned cell is then
multiplied by the conjugate of the one before it, and the product is negated
when the two entries' PRBS bits differ. Only neighbours at most ``N / 32`` carriers apart
contribute, and a cell outside the buffer reads as zero. The metric is the
magnitude of the sum of the products, taken as the larger absolute part plus
half the smaller, and the candidate with the largest metric is the result (the
earlier one in the order 0, +1, -1, +2, ... on a tie). Metrics from two
buffers are compared at the larger of their exponents.

A list in which no entry is within ``N / 32`` carriers of the entry before it
gives every candidate a metric of 0, whatever the offset. This is a
configuration error, not a result. The search stops after its first pass,
adds nothing to FREQ_WORD, leaves TRK_OFFSET as it was, and sets CFG_ERR bit
6 (CP_PAIR) and IRQ_STATUS bit CFG_ERR. The state stays OFFSET until
tracking ends at the first sample of the next guard interval with LOCK_CAUSE
5 (Loss of lock). Acquisition then restarts as after any loss of lock, so
the error comes back at every lock until firmware loads a usable list. A list
of fewer than two entries is such a list.

The window advance and the delay of the echoes give the cells a phase slope
across the band, and since continual pilots are spaced irregularly, the
products of a whole band add with scattered phases and the true offset can lose
to an alias (seen at 1K on the twelve-tap channel with a backoff of 32).
Turning the cells takes out the known part of the slope, and the limit of
``N / 32`` leaves out the neighbours that the echoes decorrelate.

We compared the two metrics in a NumPy model of the search
(``dv/py/search_metric.py``) on the twelve-tap channel at 20 dB, with random
tap phases, the timing up to 6 samples after the first path, pilots boosted
by 1.2 to 2, CP lists of the testbench's density (``C / 24`` entries off the
scattered grid and four on it) or of 57 entries at 1K, and offsets across a
range of 32.

.. list-table::
   :header-rows: 1

   * - Size, CP entries, ``a``
     - Wrong, whole-band sum
     - Wrong, turned neighbours within ``N / 32``
   * - 1K, 39, 4
     - 10 of 1,000
     - 7 of 1,000
   * - 1K, 39, 36
     - 472 of 1,000
     - 5 of 1,000
   * - 1K, 57, 4
     - 0 of 1,000
     - 0 of 1,000
   * - 1K, 57, 36
     - 199 of 1,000
     - 0 of 1,000
   * - 8K, 288, 64
     - 0 of 200
     - 0 of 200
   * - 32K, 1,141, 64
     - 0 of 40
     - 0 of 40

At 1K with 39 entries the search still errs in under one draw in a hundred,
because few neighbours are close enough to stay coherent over echoes of up to
49 samples. Firmware that needs the offset at 1K on such channels should load
a longer list, up to the 57 entries that keep two symbols.

FFT window
~~~~~~~~~~

The symbol timing is the sample at which sync expects a symbol's useful part
to start. Every FFT window starts ``A + B`` samples before it, with
``A = min(floor(G / 4), 32)`` and ``B`` = SYNC.BACKOFF, and the sum
is limited to ``G``. The window is ``N`` samples long, so it ends ``A + B``
samples before the end of the useful part. The advance depends on the guard
alone, at every size:

.. list-table::
   :header-rows: 1

   * - Guard ``G``
     - Advance ``A``
   * - 8
     - 2
   * - 16
     - 4
   * - 32
     - 8
   * - 64
     - 16
   * - 128 and above
     - 32

We place the window early by default because the timing found from the
preamble and the guard correlator lands several samples after the first path
on a channel with echoes, and a window started there takes samples of the
next symbol. In tracking the preamble arrival keeps the timing on the
preamble starts, which on the twelve-tap profile land 0 to 23 samples after
the first path, depending on the tap phases. At 1K with guards of 128 and 152
we measured the timing 5 to 14 samples after the first path. Near a channel notch even one sample of the
next symbol costs the equalized cells about 8 dB (1K, twelve taps, P2
symbols at 11 dB against 19 dB for a window starting one sample after the
first path). A quarter of the guard, up to 32 samples, covers that
error and leaves the rest of the guard to the delay spread. The readout turn
(below) takes out the slope that the advance gives the cells, so the advance
is not scaled down with ``N``. SYNC.BACKOFF adds to ``A`` for channels with
pre-echoes.

In TRACK the symbol timing of every window whose cells are output lies
between 5 samples before the first path of the channel and ``A`` samples
after it. A timing later than ``A`` lets a window without a backoff take
samples of the next symbol. The preamble starts that the timing follows land
at most 1 sample before the first path on the echo profiles, so an earlier
timing comes only from their jitter, up to 5 samples on a flat channel
(Filters, under Tracking loops). Warm windows (Symbols before the output) may lie outside the bound,
because the timing drifts with the clock offset until the rate loop has
pulled in.

A window that starts ``W = A + B`` samples ahead of the timing turns the cell
of bin ``b`` by ``-2 pi (b - N/2) W / N``. The core turns every cell that it
reads out of the FFT for the carrier stream back by ``+2 pi (b - N/2) W / N``,
with ``W`` of that symbol's own window, before pilots and data are told apart.
Pilots, data and the pilot taps of the tracking loops therefore see the
channel against the symbol timing, and the linear interpolation no longer has
to follow the slope of ``W`` (at 8K with ``Dx = 24`` and ``W = 32`` that slope
is 0.59 rad between interpolation points). The angle is taken from each
carrier's bin, not counted from the first carrier, so a change of ``W`` leaves
no common phase step on the held pilots. It is exact in units of ``2^-16``
turn at every size, and the rotation adds at most 2 LSB to each 12-bit part
(rounded, and saturated at -2048 and 2047).

While the delay spread of the channel fits in ``G - A - B``, the window sees
no other symbol, and the turned cells do not depend on the window position.

In tracking the windows form a grid, and every window of the grid counts
below, filled or not. Window ``l`` covers the samples ``s_l`` to
``s_l + N - 1``. The next window starts at

``s_(l+1) = s_l + N + G + W_l - W_(l+1) + v``

plus 2,048 when window ``l+1`` is the first of a frame, where ``W_l`` is the
``A + B`` of window ``l`` and ``v`` is the timing move made at that frame
start (Preambles in tracking), 0 elsewhere.

The gap after window ``l`` holds the ``L`` samples from ``e`` to
``s_(l+1) - 1``, where ``e = s_l + N``, or ``s_l + N + 2048`` when window
``l+1`` is the first of a frame, so that a preamble is never part of a gap.
Its length is ``L = G + W_l - W_(l+1) + v``. The gap's update sample is

``m = e + floor(L / 2)``

which is the middle sample when ``L`` is odd and the first sample of the
second half when ``L`` is even (``e + 4`` for ``L = 8``, ``e + 8`` for
``L = 16``). The front end applies the words at ``m`` as Offsets and the
words sent to the front end states, so with RATE_WORD at 0 the outputs
``m - 7`` to ``m + 7`` see both the old and the new words:

- With ``L`` of 15 or more no window sample sees both. That is every gap
  with ``G`` of 16 or more whose two windows have the same ``W`` and no
  timing move between them.
- With ``L = 8`` (``G = 8``) the last 3 samples of window ``l`` and the
  first 4 of window ``l+1`` see both.
- A larger ``W`` or a negative move shortens that one gap by the change, and
  the window edges within 7 samples of ``m`` see both.

The timing names the gap after window ``l`` when the front end produces
sample ``s_l + N - 64``, 64 samples before the window ends, and the words
applied at ``m`` are the tracking unit's words at that moment. A word that
changes later waits for the next gap. From the naming on, the position of
window ``l+1`` is fixed: its ``W`` and the move before it are taken from
SYNC.BACKOFF and the arrival blocks as they stand at the naming. A
SYNC.BACKOFF write therefore takes effect at the first window whose gap was
not yet named at the write: window ``l+1`` for a write that completes before
the front end produces sample ``s_l + N - 64``, and window ``l+2`` for one
that completes after it. A move likewise waits for the first frame start
whose gap is named after its block completes. The front end produces output
sample ``i`` after input sample ``i + 8`` arrives, because the interpolator
needs 8 samples ahead, and with the input at one sample per 6 to 8 cycles
before input sample ``i + 13`` arrives. The new window starts earlier or later by the change in
``W`` while the timing stays where it is, and its readout turn and an
integer search on it use its own ``W``. No window is turned with a ``W``
other than the one that placed it. The preamble arrival and the window moves
of TRACK are measured against the symbol timing, not against the window, so
a move shifts the timing and every window by the same number of samples and
leaves ``A + B`` unchanged.

No gap is named outside tracking. The first gap named after lock is the gap
after the first window whose sample ``s_l + N - 64`` is produced in
tracking, and the first window filled in a lock is the one after the first
gap named with the timing's clock estimate already in RATE_WORD
(Acquisition and tracking). Windows before it are placed by the same rules
but not filled.

Preambles in tracking
~~~~~~~~~~~~~~~~~~~~~

In TRACK the symbol timing gives every frame an expected preamble start ``E``,
the first sample after the useful part of the frame's last symbol, moved by
every arrival move that has been decided but not yet made at a frame start
(below). The preamble window of that frame is ``E - TRACK.TOLERANCE`` to
``E + TRACK.TOLERANCE``. A preamble is inside the window when its start (the
value PRE_INDEX would show) is inside it. sync measures time in received
samples, so every deadline below is a sample index.

Tracking ends at the first of these events, and the state goes to GUARD:

- a strong decode of a preamble detected more than TRACK.TOLERANCE samples
  from the nearer of the expected starts of the current and the previous
  frame (a timing miss),
- a strong decode whose size differs from the current one, is unmapped or is
  above the build's maximum, whatever the preamble's start.

A weak decode increments CNT_WEAK and is ignored, and so is a preamble that
finds the capture banks busy (CNT_PRE_BUSY). A false detection on the symbols
therefore never ends tracking, and a timing miss takes effect at its decode,
not at its detection. When tracking ends, STATE.LOCK
clears, IRQ bit LOCK_LOST is set, CNT_LOCK_LOST increments, symbols whose window
precedes the ending preamble finish their output, and acquisition restarts at
GUARD with the controller's reset rules. The symbols windowed behind a preamble
that is off its expected start are held or taken back until its decode is
known (Preambles off the expected start, below), so a timing miss outputs none
of them. A low pilot-based MER also ends tracking (Tracking loops).

The frame start is confirmed at the first of these events:

.. list-table::
   :header-rows: 1

   * - Event
     - Counted
   * - A preamble detected inside the window, its capture taken
     -
   * - A preamble detected inside the window that finds the capture banks busy
     - CNT_PRE_BUSY
   * - No preamble detected inside the window by the sample index
       ``E + TRACK.TOLERANCE + 2048 + 640`` (preamble length and detection
       latency)
     - CNT_PRE_MISS

Every confirmed frame start adopts the live banked registers into the idle
bank (Shadow banks, below), whether or not the preamble decodes strong, so
firmware that writes new values before a frame's preamble sees them used for
that frame's symbols. One adoption is made per frame start.

The preamble arrival keeps the symbol timing on the preambles. Only a
preamble whose capture decodes strong with the current FFT size is measured.
Its error is taken at its detection, against the nearer of the expected starts
of the current and the previous frame, less every move decided between the
detection and the decode, and it joins a block at the decode. A move that
waits for its frame start is therefore counted once. For example, if the
preamble measured at lock gives +3 and the next preamble starts 4 samples
after the useful part of the last symbol before it, while the +3 still waits,
its error is +1. A preamble that finds the capture banks busy, decodes weak, or whose decode does
not come is not measured, so a false detection that takes the capture never
moves the windows. The errors are averaged in blocks. A block's
mean, rounded to the nearest sample with halves rounded up, moves the symbol
timing, and with it every window, by whole samples at the first frame start
whose gap is named after the block's last decode (FFT window), before that
frame's first P2 window. The
blocks are these:

- At lock the preamble of the accepted decode is measured against the symbol
  timing and forms a block of its own. When its error exceeds
  SYNC.TOLERANCE it is dropped and moves nothing.
- The first preamble measured after lock forms a block of its own too, so
  its error moves the windows one frame after lock, or two when its decode
  lands after the next frame start (1K with one symbol a frame).
- Every later block holds ``2^x`` preambles, with ``x`` = TRACK[19:16].

A preamble farther from its expected start than TRACK.TOLERANCE joins no
block (a timing miss when it decodes strong, above). A frame whose preamble is
not detected, is busy or decodes weak adds nothing to a block, so a block of
``2^x`` measured preambles may span more than ``2^x`` frames. The blocks
restart at every start of tracking.

Held symbols
~~~~~~~~~~~~

Every symbol of a frame in TRACK, that is every window that begins after
``E``, is held until that frame's verdict is known and its adoption has taken
place. A held symbol is transformed and then kept in the FFT's work buffer,
and its readout (and so every cell of it) waits. The verdict is known at the
first of:

- the decode of the preamble whose capture confirmed the frame start
  (a decode of a capture outside the window ends no hold and adopts nothing),
- a preamble inside the window that finds the capture banks busy,
- the sample index ``E + TRACK.TOLERANCE + 2048 + 640`` with no preamble
  detected inside the window,
- the sample index ``E + TRACK.TOLERANCE + W`` (table below) with a preamble
  detected inside the window whose decode has not come; this cannot happen
  while the decode meets its bound.

What a held symbol becomes:

.. list-table::
   :header-rows: 1

   * - Verdict
     - Held symbol
   * - Strong decode of the current size, weak decode, busy preamble, no
       preamble
     - Read out and output with the bank adopted at the frame start, once that
       adoption has taken place
   * - Tracking ends (timing miss, or a strong decode of another, unmapped or
       too large size)
     - Discarded without a cell, not counted as a drop; the symbols windowed
       before the preamble finish
   * - Still held when the fill of the next symbol completes
     - Dropped whole, OUT_DROP, CNT_DROP_SYM, CNT_DROP_CELL

A held symbol is also kept while a preamble off its expected start awaits
its decode (below), whatever its frame's verdict, and it is discarded without
a cell if tracking ends meanwhile. A held symbol keeps its slot (Symbols in
flight, below) until it is read out, or until the swap that drops it or the
release of its buffer without a readout. The symbols of the integer search (OFFSET)
and the warm symbols (below) output no cells and are not held.

Preambles off the expected start
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A preamble detected in TRACK more than TRACK.TOLERANCE samples from the nearer
of the expected starts of the current and the previous frame, and whose peak
takes the capture (not busy), is off its expected start. Its start ``P`` is
known when its peak is reported, at most ``2048 + 640`` samples after ``P``. We
say a window is behind ``P`` when its last sample is at or after ``P``, so the
window that contains ``P`` is behind it too. Until the decode of that
preamble is known, its windows may carry preamble samples on the old timing:

- Every window behind ``P`` that completes after the report is held. A
  strong decode ends tracking (a timing miss, or another size), and the held
  symbols are discarded without a cell and not counted. A weak decode ends
  the hold, and so does the sample index ``P + W`` (Decode time) with no
  decode. The hold does not make a warm window readable: a warm window
  completed while it lasts is discarded unread.
- Every window behind ``P`` that completed before the report is taken back
  at the report, unless the de-interleaver has begun the pass that outputs
  its first cell. sync sets the cancel bit of the symbol's slot (Symbols in
  flight, below), and each unit reads that bit where it decides. A symbol
  still in the FFT is discarded unread, a running readout is aborted (the
  stream ends with an abort beat), a symbol on the stream or in its write
  into the de-interleaver's cell buffer is dropped when its write ends, and
  a symbol stored whole in the cell buffer is discarded there before its
  read pass or exchange. The bit stays set until the slot is released, so a symbol
  read out whole before the report stays taken back wherever it waits and
  however long the output stalls, and a later symbol with the same symbol
  index and bank is never taken for it. A symbol taken back is not counted
  (no OUT_DROP, CNT_DROP_SYM or CNT_DROP_CELL). One taken back in the FFT or
  during its readout gives no pair, while one discarded on the stream or
  from the cell buffer has already been read out whole and measured like
  any other. Any number of the symbols in flight can be taken back at once.

Whatever the decode, the windows taken back never reach the output. A window
behind ``P`` escapes only when the de-interleaver has begun its output at the
report. That output begins at the earliest once the window is transformed and
read out, and then only for a symbol that is flushed (the last of its frame,
FDI.INDEPENDENT set, or tracking ended) or whose successor's readout has
begun. The transform and the readout take about 3,100 cycles at 1K and 6,600
cycles at 2K (the transform alone 1,374 and 3,184), which is 450 and 950
samples at one sample per 7 cycles. These
windows can therefore escape, with FDI.INDEPENDENT at 0 and the output not
stalled:

.. list-table::
   :header-rows: 1

   * - Size, guard
     - Windows behind ``P`` that can escape
   * - 1K, GI 1/128
     - A window ending at most about 2,240 samples after ``P`` that is the
       last of its frame, or whose successor ends at most about 2,490 samples
       after ``P``, so at most three windows.
   * - 2K, GI 1/128
     - The window that contains ``P``, when it ends at most about 1,740
       samples after ``P`` and is the last of its frame, or ends at most about
       170 samples after ``P``.
   * - 4K
     - The window that contains ``P``, when it is the last of its frame and
       ends at most about 800 samples after ``P``.
   * - 8K to 32K
     - None.

For example, at 1K with GI 1/128, no backoff and frames of several symbols, a
strong preamble 3,000 samples early has three windows behind it, the last
three of the frame, ending about 933, 1,965 and 2,997 samples after ``P``. The
third completes after the report and is held, then discarded at the decode.
The second is taken back, since its successor has not been read out at the
report. The first escapes when the report comes more than about 2,160 samples
after ``P`` (once the second window's readout has begun), and is taken back
otherwise. At 8K the window that contains ``P`` is held, or with a backoff of more
than about 280 samples taken back before its readout, and no cell of the old
timing is output.

Symbols in flight
~~~~~~~~~~~~~~~~~

sync keeps a table of 7 slots for the symbols in flight. A window takes the
lowest free slot when its fill completes, and a fill cut short (a loss of
lock, a size change, a software reset) takes none. The slot number travels in
the symbol's descriptor through the FFT, the readout, pilot marking, channel
estimation and the de-interleaver. Every slot has a cancel bit, which a
take-back sets (Preambles off the expected start, above) and which the
release clears.

A slot is released once no take-back can act on its symbol any more. A slot
is never reused while its symbol is in flight, so a take-back names exactly
one symbol and nothing lapses on a timer. Every allocation has exactly one
release, on the first of these paths:

.. list-table::
   :header-rows: 1

   * - Path
     - Slot released
   * - Output
     - The de-interleaver starts the pass that outputs the symbol's first
       cell: its read pass, the flush before the next symbol, or the
       exchange that reads it
   * - Taken back in the cell buffer
     - The de-interleaver discards the stored symbol, or ends the write pass
       of a symbol taken back while it was written
   * - Taken back in the FFT, discarded unread
     - Pilot marking or the integer search releases the work buffer without
       a readout, or the next swap takes the buffer
   * - Dropped at the next fill, a held symbol among them
     - The swap that takes the FFT buffer, when the readout had not begun
   * - Readout aborted (taken back, or its buffer taken by the next fill)
     - Its abort beat reaches the de-interleaver's input
   * - Abandoned after a late readout, or taken back on the stream
     - Its last or abort beat is taken at the de-interleaver's input
   * - Warm symbol read out
     - Its last or abort beat is taken at the de-interleaver's input
   * - Refused for its configuration
     - Pilot marking's check, or the last beat of the symbol at channel
       estimation or at the de-interleaver's input
   * - Dropped at the de-interleaver (no data cell, too few or too many
       cells)
     - Its last or abort beat is taken at the de-interleaver's input
   * - Software reset, CTRL.ENABLE cleared, ``rst_n``
     - Every slot, with its cancel bit

The release of a symbol that is output comes later than the end of its bank
use (Shadow banks), which stays at its last carrier into the de-interleaver,
because the symbol can then wait whole in the cell buffer until the next
readout, and a take-back must still reach it there.

The depth is the number of symbols that can hold a slot at once, plus one.
At most six do: the window whose fill has just completed, the symbol in the
FFT's work buffer (which the swap drops, or whose readout runs), two on the
stream ahead of the de-interleaver (one read out whole and one whose abort
beat follows it), the symbol that the de-interleaver writes and the one it
stores. A longer stall does not add to them, because the late readout check
(Readout through a stall) abandons the symbols on the stream before the next
swap. A fill therefore never finds the table full.

Symbols before the output
~~~~~~~~~~~~~~~~~~~~~~~~~

A symbol is warm when its window follows the first gap named in TRACK (FFT
window) and comes before the window of the symbol that starts the output.
That gap's update is the first to carry the words with the integer search's
result, so every warm window is filled with the final acquisition words.
With TRK.SEARCH_ENABLE at 0 it is the first gap named after lock. The symbols windowed before it, those of the integer search among them,
are discarded without a readout. So is a warm window completed while its
frame would still hold its symbols (Held symbols), because its bank may not
be adopted yet.

Output starts at a frame's first P2 symbol. We call a frame whose first P2
window is filled in TRACK, before the output has started, a frame start
before the output. With TRACK[23:20] at 0 the first of them starts the
output, so the warm symbols are the rest of the frame in which TRACK began,
and none of them is the first P2 symbol of a frame. A value ``Nw`` from 1 to 15
makes the first ``Nw`` frame starts before the output whole warm frames, and
the output starts at the first P2 symbol of the next one. The warm symbols are
then the rest of the frame in which TRACK began followed by ``Nw`` whole
frames, their P2 symbols included. sync counts the warm frames from 0 at every
start of tracking, so the rule holds after a loss of lock and re-acquisition
too. It compares the count with TRACK[23:20] at each frame start before the
output, so a write to the field takes effect at the next one, and a value at
or below the count starts the output there.

A warm symbol is transformed and read out whole at the full rate through
pilot marking and channel estimation, so the tracking loops and the
pilot-based MER measure pairs from it as from an output symbol (Loop pilots
and pairs). Its cells reach the de-interleaver, which takes them at one a
cycle whatever the output does and discards them. Channel estimation keeps
the pilots of warm symbols in its grid. The first P2 symbol of a warm frame,
like that of the first output frame, re-initializes the grid as every P2
symbol does. Warm P2 symbols are never part of a pair, and the data symbols of
a warm frame pair among themselves.

A warm symbol counts nowhere:

.. list-table::
   :header-rows: 1

   * - Counter or flag
     - Warm symbol
   * - CNT_SYM_OUT
     - Not counted, since no beat of it is output
   * - CNT_DROP_SYM, CNT_DROP_CELL, OUT_DROP
     - Not counted, also when its buffer is taken back by the next fill or
       its readout is found late (Readout through a stall)
   * - CNT_MISMATCH, MISMATCH
     - Not counted when its data-cell count differs from CELLS
   * - CFG_ERR
     - Set with its cause for a configuration beyond a build limit, as for
       any symbol. The symbol then gives no pilot.
   * - MER, loss of lock
     - Its pairs are measured and count toward MER_CTRL's averaging and
       loss count
   * - Shadow banks
     - It carries the bank of its frame and keeps it in use until it ends,
       like any symbol that is read out

A warm frame is a frame in TRACK like any other. Its start is confirmed in
its preamble window (Preambles in tracking), counted in CNT_FRAMES and, with
no preamble detected, in CNT_PRE_MISS, and it adopts the live registers into
the idle bank. Its preamble is measured for the arrival when it decodes
strong. Its windows are
never held. A warm window completed before its frame's verdict and adoption
is discarded without a readout, as above, and is no drop. At 1K, and at 2K
with the shortest guards, the verdict can come after the frame's first window
has completed (Decode time), so the first P2 symbol of a warm frame may be
discarded there. It would give no pair anyway, and the frame's data symbols
are read out. From 4K up the verdict comes before the first window completes.

A warm symbol keeps its frame's bank in use from its window until it ends
(Shadow banks), as every symbol that is read out does. An adoption into a
bank that a warm symbol still reads therefore waits, whatever
TRACK.TOLERANCE, and the held symbols of the adopting frame wait with it. A
warm window of that frame completed before the adoption is discarded unread,
as above, and counts in no bank. This holds for whole warm frames as for the
rest of the frame in which TRACK began. The first output frame adopts the
bank of the warm frame two before it, or the bank of the frame in which TRACK
began when ``Nw`` is 1.

A software reset in the middle of the warm symbols clears them with every
other in-flight symbol and the count of warm frames, and nothing is counted.
A preamble that is missing, busy or decoded weak in a warm frame changes
nothing above. When tracking ends in the middle of the warm symbols (a timing
miss, a size change or a low MER), no further window is filled, the warm
symbols whose windows are complete finish their readout and are discarded as
above, and they give no pair, because the loops measure pairs only in TRACK.
The next start of tracking begins the count of warm frames again.

Decode time
~~~~~~~~~~~

The decode of a preamble ends within ``D`` cycles of its reference point:
``D`` is 7,700 cycles with the full search range and 5,500 with the narrow
one. Both include the preamble transform (about 2,930 cycles) and signature
table accesses by firmware during the decode. The reference point is the
later of the capture (``pre_cap_ready``) and the end of the symbol transform
that is running at the capture, because the preamble transform takes the
engine only when it is idle. The FFT size in the table below is therefore
that of the symbols in progress, not the size the preamble decodes to. At
the last 32K symbol before an 8K frame, for example, the 8K preamble's
decode is counted from the end of that 32K symbol's transform.

.. list-table::
   :header-rows: 1

   * - FFT size
     - Reference point
     - ``W`` in samples
   * - 1K, 2K
     - the capture, about 2,700 samples after the preamble's start
     - 4,400
   * - 4K, 8K
     - the capture
     - 4,400
   * - 16K
     - the end of the previous symbol's transform, about 4,200 samples after
       the preamble's start
     - 5,600
   * - 32K
     - the end of the previous symbol's transform, about 9,400 samples after
       the preamble's start
     - 11,000

At 1K with the shortest guard the first window behind the preamble ends about
3,080 samples after the preamble's start and the next one about 4,110 samples
after it. A decode that meets the bound is then known early enough that the
held symbol (about 1,750 cycles of readout) is read out before the next fill
completes, with the full search range too, as long as the output is not
stalled. At every larger size the held symbol's readout ends before the next
swap with a wide margin.

Search range
~~~~~~~~~~~~

sig searches the integer offset over plus or minus SIG[5:0] preamble carriers
(at most 32). Once a decode has been accepted (strong, mapped, and its integer
offset added to the frequency word), every later preamble is searched over
plus or minus SIG[30:26] carriers (the narrow range, at most 10), in
acquisition and in tracking, because the frequency word already removes the
integer offset. The full range returns at a weak decode in acquisition made
with the narrow range, at every end of tracking, at a software reset and while
ENABLE is 0. A narrow decode takes one pass of the offset evaluator.
SIG_OFFSET shows the offset found within the range used.

Tracking loops
--------------

In TRACK three loops measure what is left of the carrier and sample-clock
offsets after the front end and move the words sent to it. They compare the
continual pilots of two consecutive data symbols, as in Li and Zhang's
estimator ("DVB-T2 Receiver: Physical Layer Simulator", Section 3.2.3), and
filter the result with fixed-point proportional-integral filters whose gains
are powers of two from register TRK. The same pilots give the pilot-based
MER.

Loop pilots and pairs
~~~~~~~~~~~~~~~~~~~~~

The loop pilots are the carriers ``k`` of the CP list with
``(k + Ksp) mod Dx`` not 0 and ``0 < k < C-1``. They are continual pilots in
every data symbol and never scattered or edge pilots, so their set is the same
in every data symbol of a bank. With ``Dx = 1`` there are none, and the loops
and the MER do nothing. ``H(l,k)`` is the estimate of loop pilot ``k`` in
symbol ``l``: the received FFT bin divided by the pilot's value, as a 12-bit
mantissa with the symbol's exponent (Internal formats).

A pair is two data symbols ``l-1`` and ``l`` of one frame, with
``l > NP2``, whose windows were filled one after the other in TRACK and which
were both read out whole. Warm symbols (Symbols before the output) are read
out whole and form pairs among themselves. A pair is skipped, and changes
neither the words nor the MER, when it spans a preamble (so the first data
symbol of a frame is never the second of a pair), when either symbol was
dropped, discarded without a readout or cut short, when the two symbols use
different shadow banks, or when their exponents differ by more than 2. A
warm symbol and an output symbol are never a pair, since the first output
symbol is a P2 symbol. Window moves take
effect only before a frame's first P2 symbol, so no pair spans one. P2
symbols are never part of a pair.

Discriminators
~~~~~~~~~~~~~~

For every pair the loop pilots are split into four quarters by carrier:
quarter 0 holds ``k < q1``, quarter 1 ``q1 <= k < q2``, quarter 2
``q2 <= k < q1 + q2`` and quarter 3 the rest, with ``q1 = floor(C/4)`` and
``q2 = floor(C/2)``. With ``conj`` the complex conjugate:

- ``Z_b`` is the sum over the loop pilots of quarter ``b`` of
  ``conj(H(l-1,k)) * H(l,k)``, and ``Z = Z_0 + Z_1 + Z_2 + Z_3``.
- ``phi_b = arg(Z_b)``, in turns from -1/2 to 1/2, and ``d_b`` is
  ``phi_(b+1) - phi_b`` wrapped into -1/2 to 1/2 turn, for ``b = 0, 1, 2``.
- The slope is ``s = d_0 + d_1 + d_2``. Four quarters keep each difference
  below half a turn at 50 ppm at 32K (DR-6).
- The common phase ``theta`` is the mean of the four quarter phases unwrapped
  along the slope, ``phi_0 + (3*d_0 + 2*d_1 + d_2)/4``, wrapped into -1/2 to
  1/2 turn, when every quarter holds a loop pilot, and ``arg(Z)`` otherwise.
  At 50 ppm at 32K the slope turns the band by more than a turn, and ``Z``
  then nearly cancels, so ``arg(Z)`` alone would not hold the frequency
  loop's pull-in.
- The frequency error is ``e_f = theta * 2^32 / N`` and the rate error is
  ``e_r = -s * 2^32 / N``, both in word units and truncated towards minus
  infinity.

The frequency error is about ``(N + G) / N`` of the true residual, and the
rate error between 0.6 and 0.8 of it for continual pilots spread evenly over
the carriers. Each word integrates its error, so these factors scale the loop
gains and leave no steady-state error.

Filters
~~~~~~~

With TRK.LOOP_ENABLE set, every pair that is not skipped, and not held back
by its quarter ratio (below), updates the words once, within 2,000 cycles of
the pair's last pilot. A shift field of 0 turns
its path off, and a value ``x`` from 1 to 15 gives the gain ``2^-x``, a
shift right of the error rounded to nearest with ties to even (written
``>>`` below). A shift that truncated would take half a unit off every step,
and the frequency integral would then settle about ``2^(Kif-1)`` word units
off the carrier (DR-45):

- frequency: ``FREQ_WORD += e_f >> Kpf`` and ``I_f += e_f >> Kif``
  (TRK[15:12] = Kpf, TRK[19:16] = Kif);
- rate: ``RATE_WORD += (e_r >> Kpr) + I_r``, then ``I_r += e_r >> Kir``
  (TRK[23:20] = Kpr, TRK[27:24] = Kir), only for a pair in which each quarter
  holds at least one loop pilot; RATE_WORD saturates at plus and minus
  ``2^23 - 1`` and ``I_r`` at plus and minus ``2^19 - 1``;
- common phase: ``PHASE_WORD += (theta * 2^16) >> Kc`` (TRK[31:28] = Kc),
  modulo 2^16.

The frequency integral ``I_f`` is a drift per ``8 * N`` cycles, about one
symbol period. While tracking with LOOP_ENABLE set, FREQ_WORD moves by
``I_f * 2^-(n+3)`` in every cycle, with ``n`` the log2 of N of the last pair
and 18 fraction bits carried from cycle to cycle. The word therefore follows
a carrier drift through the preamble and through symbols that give no pair,
such as those dropped while the output stalls.

Every pair is also given a quarter ratio ``r_q = E_q / (P_(l-1) + P_l)``, with
``E_q = P_(l-1) + P_l - 2 * (|Z_0| + |Z_1| + |Z_2| + |Z_3|)`` and the powers of
Pilot-based MER below. It sees the noise and the interference of the pilots
but little of their phase slope. A pair whose ``floor(65536 * r_q)`` is above
MER_CTRL[23:8] when MER_CTRL[31:24] is not 0, or at least 32,768 when it is
0, is held back. It is still measured for the MER and, unless it is warm,
for the loss of lock, but it changes neither the words nor the integrals. A
fade or a carrier jump then ends tracking with the words it found, rather than
with words walked off by the pairs that led to the loss. With a threshold of
15 dB the quarter ratio stays below it up to about 0.65 sample of timing
drift per symbol, which is 20 ppm at 32K with GI 1/128.

Warm pairs (Symbols before the output) follow two other rules, because a
clock offset that acquisition left in the rate word spreads the pilot phase
inside each quarter and so raises the quarter ratio by itself:

- A warm pair held back by its quarter ratio still updates RATE_WORD and
  ``I_r`` by the rate rule above (when each quarter holds a loop pilot). It
  leaves FREQ_WORD, PHASE_WORD and ``I_f`` alone.
- A warm pair never adds to the loss count and never clears it.

The rate loop therefore pulls in over the warm frames from a clock estimate
of 0 at every size, 32K with GI 1/128 included, with the loss threshold set.
From the first output symbol on, a held-back pair moves no word, so a fade
cannot walk RATE_WORD off (DR-13). With TRACK[23:20] at 0 there are no warm
pairs, and at 32K with GI 1/128 the loops then pull in only from a clock
offset below about 20 ppm.

FREQ_WORD and PHASE_WORD wrap modulo their width, and ``I_f`` saturates at
plus and minus ``2^24 - 1``. The integrals and the carried fraction clear when
tracking ends and at a software reset. The words keep their values when
tracking ends, and a software reset clears them (Resets). The
front end takes the words at the update sample of the next gap between two
windows (Offsets and the words sent to the front end). The common-phase path turns the
following symbols back by part of the phase that the pair measured, so the
held pilots of the channel estimate and the current symbol stay closer in
phase while the frequency path settles.

We recommend Kpf = 2, Kif = 6, Kpr = 1, Kir = 0 and Kc = 3 (TRK =
0x30162200 plus the search fields), and TRK resets to these shifts with
LOOP_ENABLE set and the integer search off, so the core leaves reset in the
receiving mode. The figures below hold for these values.
The rate path needs no integral, because RATE_WORD already integrates the
rate error and the clock offset is constant. With these gains we recommend
``TRACK[23:20] = min(15, ceil(10 / (L - NP2 - 1)))`` for frames of ``L``
symbols, the fewest whole warm frames (Symbols before the output) whose data
symbols give the loops 10 pairs before the output. The rule applies for
``L >= NP2 + 2``. A frame of fewer symbols holds at most one data symbol, so it
gives the loops and the MER no pair, and the field should then be 0. At Kpr = 1
each pair takes out 0.3 to 0.4 of the rate residual, so 10 pairs leave less
than 1/30 of it, below 1 ppm from a rate estimate of 0 at 30 ppm, and the
frequency path settles in about as many pairs. TRACK[23:20] resets to 1, one
warm frame, which gives the 10 pairs with frames of ``NP2 + 11`` symbols or
more. Firmware sets the rule's value for shorter frames. With the loops off
the field should be 0.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Frequency pull-in range
     - residual up to plus or minus 0.35 carrier at every guard interval up
       to 1/4
   * - Rate pull-in range
     - residual up to plus or minus 50 ppm at every size and guard interval
       up to 1/4, with the recommended warm frames (at 32K with GI 1/128
       the clock estimate may be 0)
   * - Settling
     - within 60 pairs from the edge of either range, to the accuracy below
   * - Accuracy at 30 dB SNR, flat channel, at least 8 loop pilots per
       quarter
     - FREQ_WORD within 0.002 carrier and RATE_WORD within 2 ppm of the
       channel, RMS over the pairs after settling
   * - Carrier drift followed
     - a ramp of up to 0.002 carrier per symbol, with a lag below 0.006
       carrier, also through a stall of the output
   * - Equalized-cell MER
     - within 0.5 dB of the real-arithmetic receiver at 30 dB SNR once
       settled, at up to plus or minus 50 ppm and the drift above

The acquisition residuals that the loops start from are the guard
correlator's fractional error and the sample-clock estimate of sync. sync
takes that estimate from the preamble starts of two accepted decodes of the
same acquisition, whole frames apart. The anchor ``P0`` is the preamble start
of the first accepted decode after a reset, a software reset, an end of
tracking or a decode of a new FFT size. The end ``P1`` is the preamble start
of the last accepted decode before STATE.LOCK rises. Decodes in tracking do
not move either. With ``N``, ``G`` and ``L`` the adopted size, guard and
symbol count at lock, we use these quantities:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Span ``S``
     - ``P1 - P0`` modulo 2^32, in samples
   * - Frame length ``F``
     - ``L * (N + G) + 2048``
   * - Frames ``K``
     - ``floor((S + floor(F / 2)) / F)``, the span rounded to whole frames
   * - Drift ``D``
     - ``S - K * F``, signed
   * - Estimate
     - ``floor(|D| * 2^32 / S)`` with the sign of ``D``

The estimate is 0 when any of these holds:

- no anchor is held when STATE.LOCK rises, or ``S`` is below 2^18 samples,
- ``K`` is 0 or more than 255, or ``|D|`` is 2^16 or more,
- ``|D|`` is below 12 samples, more than the drift that two preamble
  starts can make with no clock offset on a flat channel (below),
- ``floor(|D| * 2^32 / S)`` is 2^19 or more (about 122 ppm).

sync gives the estimate within 100 cycles of STATE.LOCK, and no window is
filled before it. The preamble starts are whole samples. On a static flat
channel they lie from 5 samples before to 6 after the preamble's start at
every split of PRE_LEN, from 10 dB SNR to no noise, because the metric's top
is flat to a few LSB over several samples. On the twelve-tap
and long-echo profiles the detector's peak can also sit on a later path, in
some frames and not in others. At 30 dB SNR the starts lie from 0 to 23
samples after the first path on the twelve taps (2 to 7 at 32K) and from 2
before to 24 after it on the long echo (4K, GI 1/8, seed 1: 0 to 24 in one
run; 32K, GI 1/128, seed 2: starts 9, 1, 0, 6, 1 and 9 samples late), so two
starts can make a drift of up to about 24 samples with no clock offset. A
nonzero estimate is therefore off by up to about 24 samples over ``S``,
which at the 2^18-sample floor is about 92 ppm, and it is
nonzero only for a clock offset of more than about ``12 / S``. With frames
of a few symbols the span at lock is two to four frames, so a nonzero
estimate comes only at 32K, and at 16K with long frames, for an offset of
roughly 15 to 20 ppm or more, and the estimate is 0 at 8K and below. A lower span floor would let the twelve-tap jitter alone read as
28 ppm at 8K on a channel with no clock offset. Where the estimate is 0 the
rate loop starts from the whole clock offset and pulls in on the pairs of the
warm symbols (Symbols before the output). The loops settle in about 8 to 10
pairs, and the warm frames of TRACK[23:20] hold the output back until the
warm symbols have given the loops the pairs of the recommendation (Filters).
With fewer warm pairs the first output frame's cells may miss the MER
figure. Until the rate loop has pulled in, the symbol timing drifts with the
clock offset. The first preamble measured after lock is an arrival block of
its own (Preambles in tracking), so that drift is taken out one frame after
lock, and after that at the end of each averaging block (TRACK[19:16]). A
longer span would need more acquisition time: at 4K with frames of about
30,000 samples, a 5 ppm estimate on the twelve-tap channel needs about 20
frames of preamble starts.

Loops off
~~~~~~~~~

With TRK.LOOP_ENABLE clear the core is in a measurement mode that firmware
chooses. Pairs are still measured for the MER and the loss of lock, but the
words move only by the acquisition estimates. Nothing then takes out a clock
offset whose drift over the span ``S`` at lock is below the estimate's floor
of 12 samples, and a span below 2^18 samples gives no estimate at all. The
shortest span that the lock rule allows sets the largest offset left whole,
``12 / S``. ``P0`` and ``P1`` are whole frames apart and ``S`` is at least
2^18 samples for a nonzero estimate, so the offset left whole can reach
45.8 ppm in any format. After the anchor the controller takes a frame for the
guard interval and one for the symbol count, and then SYNC.LOCK_COUNT symbol
measurements, so with its reset value of 4 and fewer than 4 symbols after the
preamble the lock comes a frame later. At 32K with GI 1/128
(``F = 33,024 * L + 2,048``):

.. list-table::
   :header-rows: 1

   * - Symbols a frame ``L``
     - Shortest span with an estimate
     - Clock offset left whole
   * - 3
     - 3 frames, 303,360 samples
     - below 39.6 ppm
   * - 5
     - 2 frames, 334,336 samples
     - below 35.9 ppm

At 8K and below, with frames of a few symbols, the span is under the floor
and every clock offset stays whole. The measurement mode's clock-offset range
is therefore an offset of 0, and the figures of Cell output with the loops off
are given for that range only. An offset that stays whole turns the pilots of
consecutive symbols apart. Where that raises the quarter ratio above the
threshold (at MER_CTRL's reset value of 15 dB, about 0.65 sample of drift a
symbol, which is 20 ppm at 32K with GI 1/128), the MER loss of lock ends
tracking with its cause and interrupt, and acquisition starts again.

Pilot-based MER
~~~~~~~~~~~~~~~

Every pair that is not skipped is measured in TRACK, whatever LOOP_ENABLE.
With ``P_l`` the sum over the loop pilots of ``|H(l,k)|^2``, scaled to the
exponent of symbol ``l-1``, the pilot error power of the pair is
``E = P_(l-1) + P_l - 2 * |Z|``, the sum of
``|H(l,k) * exp(-j*2*pi*arg(Z)) - H(l-1,k)|^2``, and its ratio is
``r = E / (P_(l-1) + P_l)``. The ratio also holds the pilots' phase slope, so
the MER reads low while the rate loop pulls in from a large residual. The loss
of lock takes the quarter ratio ``r_q`` (Filters) instead, which sees little
of the slope.

MER[15:0] is the mean of ``min(65535, floor(65536 * r))`` over a block of
``2^x`` measured pairs (``x`` = MER_CTRL[3:0], 0 to 8, and values above 8
act as 8), truncated, and it is
written at the end of each block. MER[16] is set at the first write and
cleared, with the block, when tracking ends and at a software reset; the last
value stays readable. The MER in dB is ``10*log10(65536 / MER[15:0])``. On a
flat channel the ratio is about ``1 / (A^2 * SNR)``, with ``A`` the boost of
the continual pilots, because the error holds the noise of two estimates and
the reference the power of two.

Loss of lock
~~~~~~~~~~~~

Tracking ends on any of the causes below, and LOCK_CAUSE holds the cause of
the last end. If two causes come in the same cycle, the lower number is
recorded.

.. list-table::
   :header-rows: 1

   * - LOCK_CAUSE
     - Cause
     - When
   * - 1
     - timing miss
     - a strong decode in TRACK of a preamble more than TRACK.TOLERANCE
       samples from its expected place
   * - 2
     - size change
     - a strong decode in TRACK whose FFT size differs from the current one
   * - 3
     - unmapped size
     - a strong decode in TRACK whose size is unmapped or above the build's
       maximum
   * - 4
     - low MER
     - ``floor(65536 * r_q)`` above MER_CTRL[23:8] for MER_CTRL[31:24]
       consecutive measured pairs that are not warm
   * - 5
     - continual-pilot list
     - an integer search whose CP list has no entry within ``N / 32``
       carriers of the one before it (Acquisition and tracking)
   * - 0
     - none
     - reset value; LOCK_CAUSE is kept across a software reset

MER_CTRL resets to the recommended setting: a threshold of 2,072 (15 dB)
for 4 pairs, with the MER averaged over 2 pairs. For the MER cause, each
measured pair whose quarter ratio is above the threshold adds one to a count
and a measured pair at or below it clears the count. Skipped pairs and warm pairs
leave it. The count clears when tracking ends. When it reaches MER_CTRL[31:24]
(0 turns the check off), tracking ends at the first sample of the next guard
interval, as for a timing miss: STATE.LOCK clears, IRQ bit LOCK_LOST is set,
CNT_LOCK_LOST increments, symbols whose windows are complete finish their
output, and acquisition restarts at GUARD with the controller's reset rules,
the integer search included when TRK.SEARCH_ENABLE is set. The words keep
their values, and every later acquisition estimate is added to them.

Statistics
~~~~~~~~~~

CNT_SYM_OUT counts the output beats with ``m_axis_tlast`` high that are
taken, one per symbol output whole. Warm symbols output nothing and are
never counted. CNT_FRAMES counts the frame starts
confirmed in TRACK (Preambles in tracking), also one whose window opened in
OFFSET. CNT_PRE_MISS counts those of them confirmed with no preamble
detected.

Cell output
-----------

Each P2 and data symbol in TRACK gives exactly ``Cd`` beats, one per data
cell, in the order of Frequency interleaving above. Symbols come out in the
order they were received. With FDI.INDEPENDENT 0 a symbol is output by the
exchange that writes the next symbol, so its ``tlast`` comes after the next
window has been received (up to about 355,000 cycles after its own window's
last sample at 32K, GI 1/128), and with FDI.INDEPENDENT 1 it comes within one
symbol period (about 173,000 cycles there).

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
received FFT bin (an unnormalized DFT of the front end's output samples, in
their integer units, so 5/16 of the DFT of the input, turned back by the
window offset as in FFT window) to the transmitted cell value. The equalized
cell is the received bin divided by ``H``. CSI_SHIFT is a field of register
CHEST.

CSI is formed from the estimate in its internal format, I and Q as 12-bit
mantissas rounded to nearest at the symbol's exponent, as the square of its
magnitude shifted right by CSI_SHIFT and rounded down. Against the
real-arithmetic estimate ``H`` of the rules below, taken from the received
signal without the core's arithmetic, the estimate differs by the errors of
the front end, the transform and the mantissas that carry it:

.. list-table::
   :header-rows: 1

   * - Source
     - Error of the estimate, RMS, relative to the symbol's mean ``|H|``
   * - Resampler and derotator, MER at least 40 dB
     - 0.0100
   * - Transform, SQNR at least 42 dB
     - 0.0079
   * - Least-squares and estimate mantissas, each rounded to a step of at
       most 0.0194 of the mean bin, which the transform's SQNR needs
     - 0.0112
   * - Grid store, time filter and interpolation, each rounded to a quarter
       step, with weights whose squares sum to at most 1
     - below 0.003

Added in power they give 0.017 RMS. A complex error goes beyond 4.5 times
its RMS in about one cell in 10^9, so the estimate is within
``d = 0.076 * sqrt(M)`` of ``H`` in units of ``2^(CSI_SHIFT/2)``, where ``M``
is the symbol's mean ``|H|^2`` over ``2^CSI_SHIFT``. With ``C = |H|^2 / 2^CSI_SHIFT`` CSI is therefore
within ``floor(C - 2*d*sqrt(C) - d^2)`` and ``floor(C + 2*d*sqrt(C) + d^2)``,
each limited to 0 and 255. At ``M`` = 64 this is about plus or minus 10 at
``C`` = 64 and plus or minus 3 at ``C`` = 4.

Channel estimation
~~~~~~~~~~~~~~~~~~

We estimate ``H`` on every active carrier from anchors, carriers whose
estimate is known, and interpolate in frequency between them. A symbol is
equalized with its own pilots and with the grid as it stands after them,
never with a later symbol's pilots, so no symbol waits for another. The rules
below are in real arithmetic. The core computes them in fixed point, and
the values it stores are 16-bit mantissas with two fraction bits at the
exponent of the symbol that wrote them, shifted with rounding (and
saturation) to the exponent of the symbol that reads them. The shift, the
time filter and the interpolation round to nearest with ties to even, so
that the small estimates near a notch, a few quarter units, carry no offset.

A pilot of type ``t`` on carrier ``k`` gives the least-squares estimate
``LS_k = Y_k / (A_t * (1 - 2*(w_k ^ pn_l)))``, where ``Y_k`` is the received
bin. These estimates go to the tracking loops unchanged, whatever CHEST
selects.

The Dx grid is the set of carriers with ``(k + Ksp) mod Dx = 0``. Grid
carrier ``k`` belongs to pilot phase ``floor((k + Ksp) / Dx) mod Dy``, and the
scattered pilots of data symbol ``l`` lie on the grid carriers of phase
``l mod Dy``. The core keeps one estimate ``G_k`` per grid carrier and one
usable flag per phase.

The anchors of a symbol and their values ``E_k`` are:

- P2 symbol: every P2 pilot, and every continual pilot when CHEST.CUBIC is
  0, with ``E_k = LS_k``.
- Data symbol: every edge pilot, every continual pilot on the grid, and every
  continual pilot off the grid when CHEST.CUBIC is 0, with ``E_k = LS_k``.
- Data symbol: every scattered pilot, with ``E_k`` from the time filter below.
- Data symbol: every grid carrier that carries no pilot and whose phase is
  usable, with ``E_k = G_k``.

The time filter is selected by CHEST.FILTER. With hold (0), a scattered
pilot has ``E_k = LS_k``. With the first-order filter (1), a scattered pilot
whose phase is usable at the start of the symbol has
``E_k = G_k + (LS_k - G_k) * 2^-s``, with ``s`` = CHEST.SHIFT (0 to 7, where
0 gives ``LS_k``), and one whose phase is not usable has ``E_k = LS_k``. After
a data symbol, every scattered pilot carrier of that symbol stores
``G_k = E_k``. After a P2 symbol, every grid carrier stores ``G_k`` equal to
the estimate ``H_k`` of that P2 symbol (below), and every phase is usable.

The grid is therefore re-initialized by every P2 symbol, and so at the start
of each frame. A window move takes effect only in the guard before a frame's
first P2 symbol, so it is always followed by this re-initialization. A data
symbol that is taken back (its stream ends with an abort beat) after its
first scattered pilot leaves its phase unusable, and the next whole data
symbol of that phase stores ``LS_k`` there (the filter restarts) and makes the
phase usable again. An exponent change re-initializes nothing, because
``G_k`` is a value in the units of ``H``. After a reset or a software reset no
phase is usable until the next P2 symbol.

A P2 symbol that is dropped before its readout starts (a held symbol still
waiting at the swap, Held symbols above) never reaches channel estimation,
and one that is taken back leaves part of the grid unwritten. The grid then
still holds the estimates of an earlier frame, which may have used the other
bank's pilot settings or a window placed elsewhere. So after a P2 symbol
taken back, and from the next symbol that reaches channel estimation after
a P2 symbol dropped unread, no phase is usable. Each whole data symbol after
it stores ``LS_k`` on its scattered pilots and makes their phase usable
again, as after a data symbol taken back.

Between two consecutive anchors ``a1 < a2`` of the symbol, with
``D = a2 - a1``, a carrier ``k`` has ``t = (k - a1) / D`` and is interpolated
linearly, ``H_k = E_a1 + t * (E_a2 - E_a1)``, unless CHEST.CUBIC is 1 and the
segment is cubic. A segment is cubic when ``D`` is at most 31, the anchor
before ``a1`` is at ``a0 = a1 - D`` and the anchor after ``a2`` is at
``a3 = a2 + D``. It then uses the four-point Catmull-Rom kernel:

``H_k = c0(t)*E_a0 + c1(t)*E_a1 + c2(t)*E_a2 + c3(t)*E_a3``

.. list-table::
   :header-rows: 1

   * - Weight
     - Polynomial
   * - ``c0(t)``
     - ``(-t^3 + 2*t^2 - t) / 2``
   * - ``c1(t)``
     - ``(3*t^3 - 5*t^2 + 2) / 2``
   * - ``c2(t)``
     - ``(-3*t^3 + 4*t^2 + t) / 2``
   * - ``c3(t)``
     - ``(t^3 - t^2) / 2``

At the band edges the outer neighbour is missing, so the first and the last
segment of every symbol are linear, and so is a segment next to an anchor off
the regular spacing (an edge pilot off the grid, a continual pilot in linear
mode, a grid carrier of an unusable phase). An anchor's own estimate is
``H_k = E_k``. Carrier 0 and carrier ``C - 1`` are pilots of every symbol when
``Dp2`` is not 0, and consecutive anchors must be at most 64 carriers apart;
otherwise the estimates of the cells between them are not specified.
CHEST.CUBIC and CHEST.FILTER are independent, and all four combinations are
allowed.

The stream follows AXI4-Stream: once ``m_axis_tvalid`` is high, the beat
stays unchanged until ``m_axis_tready`` is high in a rising edge. Backpressure
of any length is allowed. The output has an elastic buffer of 1,024 cells
(large build) or 512 (small build). When it fills, the symbol path stalls back
to the FFT readout. A readout that can no longer finish before its buffer is
needed is abandoned as below, and a readout that still has not finished when
its buffer is needed is taken back (Errors, below). A cell that is output is
never wrong and every symbol that starts on the output ends with its
``tlast``, unless ``rst_n`` is asserted.

Readout through a stall
~~~~~~~~~~~~~~~~~~~~~~~

While the FFT buffer of a symbol ``m`` of size ``N`` with ``C`` active carriers
is read for the cell stream, let ``k`` be the number of its carriers read so
far. At every sample that sync writes into the other buffer, with address
``a`` (0 to ``N - 1``), the core checks ``6*(N - 1 - a) < 2*(C - k) + 1024``.
The left side is the least number of cycles left before that buffer is full,
since the front end delivers at most one sample per 6 cycles, and the right
side bounds the cycles that the rest of the readout needs at the full rate of
one carrier per 2 cycles. At the first sample where the check holds, symbol
``m`` is abandoned:

- ``m``, and every earlier symbol whose cells are not yet all written into the
  de-interleaver, is dropped at the de-interleaver's input. No cell of such a
  symbol is output, and a symbol already being output is completed.
- Their carriers still pass pilot marking and channel estimation, at the full
  rate, and the de-interleaver takes and discards their cells. The readout of
  ``m`` thus ends before the swap, and channel estimation and the tracking
  loops receive the pilots of every symbol.
- Each abandoned symbol sets IRQ_STATUS bit OUT_DROP, adds one to
  CNT_DROP_SYM and adds its programmed cell count to CNT_DROP_CELL.

A warm symbol (Symbols before the output) that is abandoned, or that is
still in the de-interleaver's input when a later symbol is abandoned, is
taken and discarded in the same way but sets no flag and counts nothing. The
same holds for a symbol already taken back (Preambles off the expected
start), since a symbol taken back is never a drop. Every abandoned symbol
releases its slot (Symbols in flight) when its last or abort beat is taken
at the de-interleaver's input. A symbol is checked only while its own
readout runs, so a stall that ends before the check holds drops nothing. A symbol programmed with no cell never
reaches its readout (Errors). An abandoned symbol whose carriers hold no
data cell is dropped and counted like any other, and the de-interleaver
stops discarding at the end of its readout.

APB4
----

The slave follows AMBA APB4. Register accesses complete with no wait state
(``pready`` high in the first access cycle), except a write to CTRL, which
completes with one wait state (Resets). Table accesses complete within 16
wait states. ``pslverr`` is set for an address that is neither a register nor a
table entry, for a write to a read-only register other than a counter (a
write clears a counter), and for a table index at or above the build's list
length. A failed write changes nothing, and a failed read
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
     - [0] ENABLE; [1] SOFT_RESET, write 1 to reset, reads 0. A write
       takes one wait state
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
     - [0] cells, [1] grid, [2] table length, [3] pilot spacing, [4]
       reserved, [5] interleaver, [6] continual-pilot pairs (CP_PAIR); sticky,
       cleared with IRQ_STATUS bit CFG_ERR
   * - 0x040
     - INIT
     - RW
     - 0x10B
     - [3:0] initial FFT log2, 10 to FFT_MAX_LOG2; [6:4] initial guard entry; [11:8] guard list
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
       16, each branch a running sum of products of two front-end samples
       divided by 128). The threshold is the larger of the floor and the
       factor times the forgotten mean of the metric. After 1,024
       consecutive samples with the metric at or below the threshold, the
       slow forgetting starts at the first sample at which the longer
       branch (C when Lc equals Lb) exceeds half the branch test below and
       its magnitude exceeds a quarter of the sum of the magnitudes of its
       products, whether or not the metric is above the threshold. The
       mean then forgets at half rate (the shift plus one, at most 31) for
       the max(Lc, Lb) samples that start two samples later, and the next
       start needs another 1,024 consecutive samples at or below the
       threshold.
       A preamble starts when the metric exceeds the threshold and each
       branch magnitude over 16, scaled by 1,024 over that branch's length
       (Lb or Lc), exceeds it too. While the metric stays above the
       threshold, a branch also passes when it exceeds twice the threshold
       of the sample at which the metric rose above it (Acquisition and
       tracking gives the shortest rise kept). The shorter branch (B when
       Lc equals Lb) also passes when it exceeds half the threshold and
       its magnitude exceeds half the sum of the magnitudes of its
       products. The preamble is reported
       only if at its maximum each branch magnitude exceeds half the sum
       of the magnitudes of that branch's products, each product's
       magnitude taken as the larger of its two parts plus half the
       smaller.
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
     - P2 symbols per frame, 4 bits per size, 1K in [3:0] to 32K in [23:20].
       The entry of each size in use must be 1 to 15
   * - 0x070
     - SYNC
     - RW
     - 0x00000804
     - [7:0] LOCK_COUNT; [15:8] TOLERANCE in samples; [31:16] BACKOFF,
       samples by which the FFT window starts earlier than its fixed advance,
       from the first window whose gap is not yet named at the write (FFT
       window)
   * - 0x074
     - TRACK
     - RW
     - 0x00120040
     - [15:0] TOLERANCE in samples; [19:16] arrival averaging, 2^x measured
       preambles.
       At lock the preamble of the accepted decode is measured against the
       symbol timing, and its error alone moves the windows from the next
       frame on. The first preamble measured after lock is a block of one
       preamble too, and later preambles are averaged in blocks of 2^x
       (Preambles in tracking); [23:20] whole warm frames before the output,
       0 to 15 (Symbols before the output, Filters)
   * - 0x078
     - TRK
     - RW
     - 0x30162200
     - [5:0] integer search range in carriers, up to 32; [8] SEARCH_ENABLE;
       [9] LOOP_ENABLE; [15:12] frequency proportional shift; [19:16]
       frequency integral shift; [23:20] rate proportional shift; [27:24]
       rate integral shift; [31:28] common-phase shift (Tracking loops)
   * - 0x07C
     - MER_CTRL
     - RW
     - 0x04081801
     - [3:0] MER averaging, 2^x measured pairs, 0 to 8; [23:8]
       LOSS_THRESHOLD in MER units; [31:24] LOSS_COUNT in measured pairs, 0
       turns the MER loss of lock off (Tracking loops, Loss of lock)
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
     - [0] CUBIC, 1 selects cubic frequency interpolation; [2:1] FILTER,
       0 hold, 1 first-order time filter, 2 and 3 reserved and taken as 0;
       [6:4] SHIFT, the filter's ``s``; [13:8] CSI_SHIFT (Channel
       estimation)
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
     - Even permutation, entry ``j`` in bits [4j+3:4j] of the pair for ``j``
       = 0 to ``Nr - 2``; bits [31:24] of PERM_E1 are reserved
   * - 0x13C, 0x140
     - PERM_O0, PERM_O1
     - RW, banked
     - 0
     - Odd permutation, the same layout; bits [31:24] of PERM_O1 are
       reserved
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
       3 unmapped size, 4 low MER, 5 continual-pilot list
   * - 0x240 .. 0x268
     - CNT_*
     - RO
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
CNT_DROP_CELL (0x258), CNT_LOCK_LOST (0x25C), CNT_SYM_OUT (0x260), CNT_FRAMES
(0x264) and CNT_PRE_MISS (0x268). Statistics gives the events of the last
three. Each event is counted once, so a mismatched symbol adds one to
CNT_MISMATCH.

Table lengths are 2,048 CP entries and 512 TR entries in the large build, 512
and 256 in the small one.

Shadow banks
~~~~~~~~~~~~

Registers marked banked are written into a live copy and read back from it.
The symbol path reads them from one of two banks, and every symbol carries the
bank it uses from its window to its last cell. An adoption copies the whole
live copy into a bank. Adoptions happen:

- in acquisition, at every strong decode of a mapped size that the controller
  accepts, into the bank not used last;
- in tracking, at every confirmed frame start (Preambles in tracking, above),
  into the bank not used by the previous frame. A frame's symbols use the bank
  adopted at its start, and the symbols before it, including those still in
  the FFT, finish with the previous frame's bank.

A bank is in use while a symbol that carries it and will be read out has
not ended. Every such symbol counts, output and warm symbols alike: from its
window, or for a held symbol from the verdict that releases it, until it
ends. A symbol ends on every path out of the symbol path:

- the de-interleaver takes its last cell into the cell buffer, or for a warm
  symbol its last carrier, or for a symbol whose carriers hold no data cell
  the end of its readout;
- it is dropped or abandoned (Errors; counted in CNT_DROP_SYM unless warm
  or taken back);
- it is taken back (Preambles off the expected start) or, being warm, its
  readout is taken back by the next fill;
- its configuration is refused, also for no carrier or no programmed cell;
- it is discarded unread.

A symbol ends once, also where two of these meet (a refusal or an extra data
cell followed by a drop, abandonment or take-back), and it ends the use of the
bank it carries and of no other. A symbol whose buffer is needed before its
configuration has been checked is dropped (Errors), even if the check would
refuse it, and then sets no CFG_ERR bit.

A window that will never be read counts in no bank: the windows of the
integer search, a warm window completed before its frame's verdict and
adoption, and a held symbol discarded at the end of tracking. An adoption
into a bank in use waits until the bank is free, and the held symbols of the
new frame wait with it. If they are still held when the next fill completes,
they are dropped and counted as drops (Held symbols, above). A cell is never
read with another frame's bank.

A register write in the same cycle as an adoption reaches the next adoption.
An adoption that waits for its bank copies the live values of the cycle in
which it takes place.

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
   * - In TRACK, no preamble inside a frame's preamble window
     - Frame start confirmed, its held symbols are output; CNT_PRE_MISS
   * - Decode above a distance threshold
     - Parameters unchanged; WEAK, CNT_WEAK
   * - Strong decode with an unmapped size or one above the build
     - Parameters unchanged, tracking ends if it was on; DECODE_ERR,
       CNT_DECODE_ERR
   * - Configuration beyond a build limit
     - The symbol path does not start; CFG_ERR with its cause
   * - A symbol with no active carrier (CARRIERS.C of 0), or with a
       programmed cell count of 0 for its kind (CELLS.DATA for a data
       symbol, CELLS.P2 for a P2 symbol)
     - That symbol is refused before its readout, gives no cell and is not
       counted as a drop; CFG_ERR bit 0 (cells)
   * - CP list with no two neighbours within ``N / 32`` carriers, with
       TRK.SEARCH_ENABLE set
     - No search result; tracking ends with LOCK_CAUSE 5; CFG_ERR bit 6,
       LOCK_LOST, CNT_LOCK_LOST
   * - A symbol's data-cell count differs from CELLS, also one whose
       carriers hold no data cell
     - That symbol is dropped whole, the symbols before and after it are
       output complete; MISMATCH, CNT_MISMATCH, OUT_DROP, CNT_DROP_SYM,
       CNT_DROP_CELL
   * - Readout that can no longer finish before its buffer is needed
       (Readout through a stall)
     - That symbol, and every earlier one not yet wholly in the
       de-interleaver, is dropped at the de-interleaver's input while its
       pilots still reach channel estimation; OUT_DROP, CNT_DROP_SYM,
       CNT_DROP_CELL (by each symbol's programmed cell count)
   * - Readout not finished when its buffer is needed
     - That symbol is dropped whole; OUT_DROP, CNT_DROP_SYM, CNT_DROP_CELL
       (by the symbol's programmed cell count)

A configuration is beyond a build limit in these cases, each with the
CFG_ERR bit it sets:

- bit 0 (cells) when CELLS.DATA or CELLS.P2 exceeds the build's ``C_max``
  (28,672 large, 6,912 small), and for a cell count of 0 or a ``C`` of 0
  (below)
- bit 1 (grid) when ``C / Dx + 1`` exceeds the grid store (4,864 large, 2,560
  small)
- bit 2 (table length) when a table length exceeds its list
- bit 3 (pilot spacing) when ``Dx`` or ``Dy`` is 0 or ``Dx * Dy`` exceeds 64
- bit 5 (interleaver) when ``Nr`` is not 10 to 15 or a permutation entry is
  ``Nr - 1`` or more

A symbol with no carrier or no programmed cell could hold no data cell, so
it is refused like a configuration beyond a build limit, and its bank's use
ends there. Each symbol is checked against the cell count of its own kind. A
symbol whose carriers hold no data cell although its cell count is 1 or more
(two carriers, both edge pilots, for example) is a count mismatch. It still
ends at the de-interleaver, which counts its drop.

A symbol with a count mismatch whose readout is also not finished when its
buffer is needed counts as one drop of a readout not finished (above).
Whether MISMATCH and CNT_MISMATCH also step for it is free.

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
``rst_n``. A table write that ``rst_n`` cuts either writes its own entry or
writes nothing, and no other entry changes. While ``rst_n`` is low,
``m_axis_tvalid``, ``pready``, ``pslverr`` and ``irq`` are low, and input
samples are ignored. The release of ``rst_n``
passes a two-stage synchronizer, so the core leaves reset at the second rising
edge of ``clk`` after ``rst_n`` rises. An APB access may start in the cycle
that begins with the first rising edge of ``clk`` after ``rst_n`` rises. If
its setup phase falls in that cycle, it completes with one wait state more
than the APB4 section gives (one for a register access, two for a CTRL write).

A CTRL write is taken in its setup phase and completes with one wait state.
The software reset and ENABLE reach the data path from registers in the
control unit only, so no APB input reaches another unit in the cycle in which
it arrives. A software reset (CTRL.SOFT_RESET written with 1) acts in the wait
cycle of that write, so an access that starts after its ``pready`` sees the
result. It clears acquisition, tracking, the offset words, every in-flight
symbol and the output buffer, frees every slot of the table of symbols in
flight with its cancel bit, and returns the state to SEARCH (or IDLE when
ENABLE is 0). It
keeps every register, counter, status bit and table. The APB port keeps
working. An output beat already offered stays offered until taken.

The symbols that a software reset clears are not drops: CNT_DROP_SYM,
CNT_DROP_CELL and OUT_DROP do not count them, and neither do warm symbols
(Symbols before the output). CNT_SYM_OUT counts ``tlast``
beats taken at the port, so a symbol cleared before its last beat is not
counted. A frame start in TRACK whose preamble window is still open at the
software reset is never confirmed, so CNT_FRAMES does not count it.

Clearing CTRL.ENABLE has the same effect on the data path as a software reset,
from the wait cycle of that write, and holds it there until ENABLE is set
again. Setting ENABLE releases the data path in the wait cycle of that
write. ENABLE is 0 after a reset, so the data path is held in this state from
the first cycle after ``rst_n`` rises.

A software reset or clearing ENABLE in TRACK is not a loss of lock. It sets
no LOCK_LOST and leaves LOCK_CAUSE and CNT_LOCK_LOST as they were.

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

Internal formats
----------------

These formats hold at unit boundaries. They are not visible at the ports but
the unit testbenches use them.

.. list-table::
   :header-rows: 1

   * - Item
     - Format
   * - Sample after the front end
     - 12-bit I and Q, signed, 5/16 of the input's scale, each at most
       1,944 in magnitude
   * - Sample index
     - 32 bits, free running, one per front-end output sample
   * - FFT word
     - ``{Q[11:0], I[11:0]}`` mantissa; value = mantissa x 2^exponent, with
       the exponent per symbol (5 bits) in the descriptor; unnormalized DFT
   * - Delay-line read data
     - The word of a delay-line read in its result cycle, and zero in every
       other cycle. A software reset drops the reads in flight.
   * - Carrier stream
     - FFT word turned back by the window offset, type (data, scattered,
       continual, edge, P2, reserved), pilot reference bit, boost index,
       carrier ``k``, first, last, abort, descriptor
   * - Descriptor
     - 48 bits, of which bits 0 to 32 pass the readout. Bits 30 to 32 hold
       the symbol's slot (Symbols in flight), from 0 to 6, and bits 33 to 47
       the window offset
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
