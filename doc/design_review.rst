Design review
=============

Reviewers who had no part in the plan read the requirements and the plan and
worked concrete cases through it. Every fault below was shown by a failing
case. The plan carries each fix. The last column names the test or run that
covers the case, or says plainly that none exists yet.

Findings of the first review
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 35 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - 32K, GI 1/128. The frame's last symbol is still in the FFT and readout
       when the next preamble is decoded. Registers adopted at the preamble
       would make pmap, chest and fdi treat it with the new pilot pattern,
       cell count and interleaver.
     - critical
     - Two shadow banks. Each descriptor carries its bank tag from the first
       fill after the adopting preamble, and each unit switches when the
       tagged symbol reaches it.
     - ``unit_csr`` (adoption into the banks); ``top_bank_switch`` (1K,
       the banked registers change between two frames)
   * - DR-2
     - Small build tracking 8K with 60 symbols. The transmitter changes to
       16K with 30 symbols of the same frame length. Every preamble lands on
       time and decodes as above the build's maximum, so tracking never ends.
     - critical
     - In tracking, a strong decode whose size differs, is unmapped or is
       above the build's maximum ends tracking. Only a weak decode is ignored.
     - ``unit_sync``, ``top_unmapped_size`` and ``top_dr2_small_16k`` (the
       small build given 16K frames of the same length, all pass)
   * - DR-3
     - Programmed count 64 and a symbol with 65 or 63 data cells. A plain
       drop-and-flush outputs misaligned cells or pairs reads of the previous
       symbol with a short one.
     - major
     - Stop writing at the first extra cell or notice the shortfall at the
       end; finish the previous symbol read-only, discard the bad one, write
       the next one write-only.
     - ``unit_fdi``, ``top_count_extra`` and ``top_count_short`` (all pass)
   * - DR-4
     - 1K with an integer offset of +20 carriers. A search of plus or minus
       16 preamble carriers misses half of the offsets of requirement 3(c).
     - critical
     - Search up to plus or minus 32 preamble carriers, several offsets per
       pass, decode within the bound of the specification's decode time.
     - ``unit_sig`` (offsets to plus and minus 32, decode time, passes)
   * - DR-5
     - True offset +3.3 preamble carriers. Writing each estimate over the
       frequency word makes the correction toggle every frame.
     - major
     - Every acquisition estimate is a residual and is added to the word.
     - ``unit_trk`` (passes)
   * - DR-6
     - 32K extended, GI 1/128, +45 ppm. Nothing estimates the rate in
       acquisition, the window drifts during the integer search, and a
       two-band slope discriminator wraps.
     - critical
     - sync estimates the rate from the drift of its corrections and trk
       preloads it before the first fill; at least four sub-bands; whole-sample
       window moves from the averaged preamble error.
     - ``unit_sync`` (rate estimates at 45 and -38 ppm, passes);
       ``unit_trk`` (four quarters, one pair at 1.49 samples of drift and
       the closed rate loop at 32K and 45 ppm on taps, passes); ``unit_gi``
       (the 32K guard of 256 samples found with the clock 50 ppm slow and
       fast, passes); ``top_loop_dr6_32k`` in ``make test-long`` (32K
       extended, GI 1/128, +45 ppm: guard adopted, lock, and every
       symbol after the settling point within 0.5 dB, passes in both
       simulators)
   * - DR-7
     - 32K with a sink ready 40 % of cycles. A drop-on-full output buffer
       loses most of every symbol while the work buffer sits idle.
     - major
     - The elastic buffer's fill level backpressures the symbol path. Cells
       are dropped only as whole symbols when a readout misses its swap.
     - ``unit_fdi`` and ``top_backpressure_drop`` (both pass)
   * - DR-8
     - PP2 at 32K with integer offset 20. Scattered pilots repeat every 12
       carriers, so 20, 8 and -4 look the same to a search on them.
     - major
     - The search walks the continual-pilot list, whose entries carry their
       PRBS bits, within one symbol.
     - ``unit_trk`` (twelve-tap channel at 1K, 8K and 32K, offsets across the
       range, passes); ``top_intoff_*`` (twelve taps at 1K and 8K in
       ``make test`` and 32K in ``make test-long``, with and without a
       backoff and with carrier jumps)
   * - DR-9
     - 1K, GI 1/16. The pair of the last data symbol and the next P2 is three
       times further apart than a normal pair, so the loops read too high.
     - minor
     - Loops use only pairs of consecutive data symbols and skip a pair that
       spans a preamble.
     - ``unit_trk`` (skipped pairs, passes); ``top_loop_dr9`` (1K, GI 1/16, the words do not move across a preamble, passes)
   * - DR-10
     - The signature RAM has no macro shape, and the capture buffer is exact
       only with one sample per word.
     - minor
     - Signatures as 256 x 24 bit-interleaved words, capture banks one
       sample per word, preamble transform at half rate.
     - ``make synth`` memory count: 2,801,664 and 813,056 bits

Findings of the second review
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 35 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-11
     - The input is not oversampled and the signal reaches 0.425 of the
       sample rate. A four-tap cubic interpolator has a gain of 0.34 at the
       edge carriers at half-sample delay, and a clock offset sweeps the
       delay inside the window.
     - major
     - Each Farrow branch is a longer constant-coefficient filter designed
       for a passband to 0.425 of the sample rate. The model's resampler is
       ideal.
     - ``unit_fe`` (48.9 dB MER at plus and minus 50 ppm against an ideal
       resampler, passes)
   * - DR-12
     - Independent even and odd interleaver sequences break the in-place
       exchange, because each symbol composes another permutation.
     - major
     - The in-place exchange is used only for mutually inverse sequences.
       Independent ones are written linearly and drained in a read-only pass.
     - ``unit_fdi`` (both modes, passes) and ``make formal`` (bounded)
   * - DR-13
     - A fade moves the carrier by nearly one carrier in tracking. The fine
       loop settles one carrier off, every preamble still decodes, and lock
       stays set while every cell is wrong.
     - major
     - Tracking ends when the pilot-based MER stays under a threshold for a
       number of measured pairs.
     - ``unit_trk`` (the loss count, passes); ``top_loop_dr13`` (a jump of
       0.86 carrier in a fade ends tracking, no wrong cell, and no symbol
       windowed after the loss is output; every symbol after re-acquisition
       within 0.5 dB of the reference receiver since the front end's headroom
       of DR-35, passes)
   * - DR-14
     - Long backpressure stalls the readout, so chest and trk see no pilots
       while the carrier drifts, and the first cells after the stall are
       equalized with stale estimates.
     - major
     - A symbol that can no longer finish before its swap is abandoned at
       fdi's input while its readout continues at full rate, so every symbol's
       pilots reach chest and trk. pmap finds the late readout from the fill
       of the other buffer, and fdi takes and discards the abandoned cells.
     - ``unit_pmap`` and ``unit_fdi`` (pass); ``top_stall_dr14_2k`` and
       ``top_stall_dr14`` (the 8K run with the recommended warm frames, pass);
       ``top_overflow_*`` (both modes at 2K and 8K, pass)
   * - DR-15
     - A one-sample window move turns the outer carriers by up to 153
       degrees, and grid positions still hold estimates for the old window.
     - major
     - Window moves take effect only in the guard before a frame's first P2
       symbol, which re-initializes the grid.
     - ``unit_sync`` (passes)
   * - DR-16
     - After an FFT size change, symbols windowed at the old size after the
       new preamble are output as P2 cells before the decode shows the
       change.
     - major
     - The readout of every symbol windowed after a preamble waits until that
       preamble's decode is known, with the transformed symbol kept in the
       work buffer. If the decode ends tracking those symbols are discarded
       without a cell.
     - ``unit_fft`` (hold, release, discard and drop of a held symbol);
       ``unit_sync`` (``held_size_change``); ``top_size_change`` (1K to 2K in
       tracking); ``top_hold_size_8k_32k`` and ``top_hold_size_32k_8k``
       (passes)

Findings of the review of the preamble-decode hold
--------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 35 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-17
     - 1K, shortest guard, tracking. A preamble is not detected, is hidden by
       a false maximum, or finds the capture banks busy. No decode ever comes,
       so every symbol of the frame is held and then dropped.
     - critical
     - The hold ends at the first of a decode of the preamble inside the
       window, a busy preamble inside the window, or the window passing in
       sync's sample time with no preamble. The last two are counted, and a
       decode of a capture outside the window ends no hold.
     - ``unit_sync`` (``held_1k``: a busy preamble, a missing preamble with
       its CNT_PRE_MISS event, and a missing decode each end the hold at the
       specified sample); ``top_hold_miss`` (a frame sent without its
       preamble is output and counted, passes);
       ``top_case_dr17_busy_16k`` (a weak burst before the preamble holds
       the capture banks at 16K, the preamble is counted busy and its frame
       is output with its own values, passes). With legal frames a busy
       preamble cannot be made at the ports
   * - DR-18
     - Firmware writes new banked registers for frame k with the cell count
       unchanged, and preamble k decodes weak. Nothing is adopted, so frame
       k is read with frame k-1's bank.
     - major
     - The live registers are adopted at every frame start that sync
       confirms, not only at a strong decode.
     - ``unit_sync`` (one adoption per frame start, at a weak decode and at a
       missing preamble too, and every output window carries its frame's
       bank); ``top_bank_switch``; ``top_hold_weak`` (passes)
   * - DR-19
     - 1K, one symbol per frame, registers changed every frame, output
       stalled. A later adoption writes the bank of a symbol that fdi has not
       finished, so its cells use the new settings.
     - major
     - csr counts per bank the symbols not yet ended. An adoption into a bank
       in use waits, with the new frame's held symbols, which are dropped and
       counted if the wait outlasts their swap.
     - ``unit_csr`` (symbols in use per bank); ``unit_sync`` (an adoption and
       its held symbols wait for a bank in use); ``unit_pmap`` and
       ``unit_chest`` (after a held P2 symbol is dropped, or a P2 symbol is
       taken back, no phase of the grid is used until a data symbol rewrites
       it); ``top_backpressure_drop``
       (drops under a stall with both banks in use); ``top_hold_stall`` (two
       symbols per frame, because one gives the guard correlator nothing to
       measure; passes)
   * - DR-20
     - The single decode bound of 16,000 cycles from the capture is too long
       at 1K and is broken at 32K, where the preamble transform waits for the
       previous symbol's transform.
     - major
     - The specification states the decode bound from the later of the
       capture and the end of the running symbol transform, with the full
       and the narrow search range, and the hold deadline per size.
     - ``unit_sig`` (full and narrow decodes against the bound with the
       measured preamble transform, the narrow range in one pass); the sig
       checker, which states the bound per size and range and is bound into
       the top-level benches with the symbol transforms in view

Findings of the review of the warm frames and the search turn
-------------------------------------------------------------

One reviewer read the requirements, the plan and the specification, and
worked cases through two changes: whole warm frames before the output
(TRACK[23:20]) with the first preamble in tracking as an arrival block of its
own, and the turn of each cell by the window advance in the integer search.
Where the fix column says none, the case stays open and is in the README's
known issues.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 35 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-21
     - 1K, GI 1/128, two warm frames. A warm frame's first P2 window
       completes before its preamble's decode, so it is held. If it were
       released at the verdict it would be output before the output starts,
       and if it were discarded while its bank counts as in use, every later
       adoption into that bank would wait.
     - major
     - The specification discards such a window unread and counts it in no
       bank.
     - ``top_warm_frames_1k`` (1K, GI 1/128, three warm frames and an
       adoption after them: output starts at the expected frame and the new
       bank is used from its frame, passes)
   * - DR-22
     - 1K, one symbol a frame, TRACK.TOLERANCE of 3,300 samples. The window
       of frame k+2 opens before the last warm symbol of frame k is read out,
       so a detection there adopts into the bank that symbol still reads.
     - minor
     - Warm symbols count in their bank's use like any symbol that is read
       out, so the adoption waits whatever TRACK.TOLERANCE (DR-29 for the
       ends of the count).
     - ``unit_sync`` (every window read out, warm or not, is tagged;
       ``warm_bank_busy_1k``: a warm frame's adoption waits for its bank and
       its warm windows completed before it are unread); ``unit_fdi`` (a warm
       symbol ends its bank's use at its last carrier). With one symbol a
       frame at 1K the only window of a warm frame always completes before
       the frame's verdict and is unread, so the case cannot be made at the
       ports in that configuration
   * - DR-23
     - 1K, GI 1/128. A false detection 40 samples early takes the capture, the
       real preamble finds the banks busy, and the false one, decoded weak
       inside the window, is the first arrival block of one and moves every
       window 40 samples early until the next block.
     - major
     - A preamble is measured at its detection and joins an arrival block only
       when its capture decodes strong with the current size, less the moves
       made in between.
     - ``unit_sync`` (``false_early_1k``: 1K, GI 1/128, a false detection 40
       samples early on every frame decoded weak with the real preamble busy,
       and no window moves)
   * - DR-24
     - 32K, GI 1/128, three symbols a frame, twelve taps, 45 ppm, with the
       clock estimate 0 and MER_CTRL's loss threshold at 15 dB. Every warm
       pair's quarter ratio is above the threshold, so no pair moves the words
       and tracking ends after LOSS_COUNT pairs, again at every
       re-acquisition.
     - major
     - Fixed with DR-29. A warm pair held back by its quarter ratio still
       updates RATE_WORD by the rate rule, and leaves FREQ_WORD, PHASE_WORD
       and the loss count. After the warm frames a held-back pair moves
       nothing.
     - ``unit_trk`` (32K, 1.49 samples of drift a symbol, a 15 dB
       threshold: six warm pairs above it each move the rate word by the
       rate rule and leave the other words and the loss count; the same
       pairs after the warm frames move nothing and end tracking at the
       fourth); ``top_loop_dr6_32k`` (45 ppm with a nonzero estimate)
   * - DR-25
     - 1K, SYNC.BACKOFF written from 0 to 32 after lock. If the window follows
       the write but the search's turn keeps the old advance, the turn is 32
       samples off, where the whole-band metric failed in about half the
       draws.
     - major
     - sync keeps the offset in use apart from the register and takes a
       written one only where it places the next window, which moves by the
       change so that the timing stays. The offset travels in that window's
       descriptor, and the readout turn and the search take it from there.
     - ``unit_sync`` (``backoff_write``, 8K, 0 to 48, and
       ``backoff_write_down``, 96 to 8, each written in mid-window in TRACK:
       every window lands on the timing less its own offset and carries that
       offset, passes); ``top_backoff_write_8k`` and ``_2k`` (twelve taps,
       loops on, written in mid-window in TRACK from 32 up to the largest
       that keeps the profile in the guard and then down to 0: the first
       output cell steps by the change of ``W`` at the next window alone, no
       wrong cell, passes)
   * - DR-26
     - 8K, 20 continual pilots about 340 carriers apart and a residual of one
       carrier. No two pilots are within N/32 carriers, every metric is 0, the
       search returns 0, and no flag is raised.
     - minor
     - Fixed. A list with no entry within ``N / 32`` carriers of the one
       before it ends the search after one pass with no result, sets
       CFG_ERR bit 6 and IRQ CFG_ERR, and ends tracking with LOCK_CAUSE 5.
     - ``unit_trk`` (20 entries 340 apart at 8K, one entry, an empty list,
       25 entries 33 apart at 1K; two entries exactly ``N / 32`` apart still
       give a result); ``unit_csr`` (CFG_ERR bit 6 with its interrupt, no
       TRK_OFFSET capture, LOCK_CAUSE 5)
   * - DR-27
     - 1K with one or two symbols a frame. The warm-frame recommendation
       divides by zero or goes negative.
     - minor
     - The recommendation applies from L = NP2 + 2; below that the field is
       0 and the frames give the loops and the MER no pair.
     - Specification (Filters)
   * - DR-28
     - The name of the warm-frame count clashed with the decode deadline, and
       the TRACK row spoke of frames where the text counts measured
       preambles.
     - minor
     - Renamed, and the row says measured preambles.
     - Specification (Register map)

Review of the changes after the full-size runs
----------------------------------------------

One reviewer read the requirements, the plan with its changes after the
full-size runs, and the specification, and worked cases through the readout
turn by the window offset, the front-end headroom and the fixes of the open
acquisition and tracking cases. Its findings continue the ids of the table
above. ``W`` is the window offset ``A + B`` of the specification (FFT window).

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 35 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-29
     - 1K, GI 1/128, two warm frames. A warm frame's first P2 window completes
       before its verdict and is discarded unread. If warm symbols counted in
       their bank until their readout ended, this one would never end, and
       every later adoption into the bank would wait. The same for a warm
       symbol taken back behind a stalled output.
     - critical
     - A window is counted from its tag only when it will be read out, and
       every path out ends it once: the last carrier into fdi (warm or not),
       a drop or take-back at pmap (warm ones uncounted), a take-back that
       fft makes unread, a refused configuration. Unread windows are never
       tagged.
     - ``unit_csr`` (an unread take-back ends the count); ``unit_fdi`` (warm
       ends, none for the one taken back); ``unit_sync`` (tag rule)
   * - DR-30
     - 1K, GI 1/128, tracking, a strong preamble 3,000 samples early. Its peak
       is reported up to 2,688 samples after its start, so windows completed
       before then carried no hold and were output, made of preamble samples
       on the old timing.
     - major
     - Windows behind a preamble off its expected start that complete after
       its report are held until its decode and discarded if tracking ends.
       Those completed before are taken back at the report (made unread in
       the FFT, readout aborted, or dropped from fdi's cell buffer) unless
       fdi has begun to output them. The specification lists which windows
       can still escape at 1K, 2K and 4K.
     - ``unit_sync`` (``early_1k``, ``far_false_1k`` and the late and false
       peaks: the windows taken back at the report, the hold to the decode,
       the discard at the end of tracking)
   * - DR-31
     - 8K, first carrier K0 = 688, SYNC.BACKOFF written from 0 to 16 after
       lock. A turn counted from 0 at the first carrier leaves every cell with
       a common phase of 2 pi (K0 - N/2) W / N, which moves by 0.34 turn when
       W changes. Three of the four held grid phases keep the old phase,
       interpolation mixes anchors 0.34 turn apart, and the loops read a pair
       with a 0.34-turn step.
     - major
     - pmap turns every cell by its own bin, ``2 pi (K0 + k - N/2) W / N``.
       The first carrier's phase comes from one serial shift-add product per
       symbol, the step is ``W * 2^16 / N`` per carrier read in order, and a
       CORDIC turns one cell per cycle. The phase is exact at every size.
     - ``unit_pmap`` (every streamed cell against a rotation in real
       arithmetic, within 2 LSB, W random or at 0, 32, 48, 16 and 8,192 from
       symbol to symbol at 1K, 8K with K0 = 688 and 32K, passes);
       ``top_random_small_s9`` (8K, Dx 24, W = 32, core MER 33.65 dB
       against the reference receiver's 34.39 dB, passes);
       ``top_backoff_write_8k`` (K0 = 687, W from 64 to 207 and then to 32
       in TRACK: FREQ_WORD within 0.00014 carrier and PHASE_WORD within
       0.00008 turn across each write, no wrong cell, passes)
   * - DR-32
     - 1K, twelve taps, 57 continual pilots, W = 36. The search reads pilots
       in list order, so a turn stepped per carrier read in order would give
       pilot i no turn or i W / N instead of k_i W / N, neighbours would differ
       by up to 1.1 turns, and a turn on the live SYNC.BACKOFF is off by any
       write since the searched window was placed.
     - major
     - The search reads the cells before the readout turn and keeps its own
       turn on each pilot's index, with W from the searched symbol's
       descriptor.
     - ``unit_trk`` (twelve-tap searches at 1K, 8K and 32K with W of 36 to
       288 given only in the descriptor, passes); ``top_intoff_1k_backoff_s1``,
       ``top_intoff_8k_backoff_s1``
   * - DR-33
     - 32K, GI 1/16, loops settled, then a 0.86-carrier jump in a fade for
       LOSS_COUNT = 8 pairs. If held-back pairs moved the rate loop, each
       would move RATE_WORD by about 7.6 ppm RMS on noise, about 22 ppm
       after 8 pairs, tracking would end with that word kept, and about 6 %
       of such events would never re-lock.
     - major
     - Only warm pairs with a high quarter ratio move the rate word, and
       only the rate word. From the first output symbol on, a held-back
       pair moves no word.
     - ``unit_trk`` (the warm and output pairs of DR-24, and a warm pair of
       noise alone that does not end tracking with a loss count of one);
       ``top_loop_dr13``
   * - DR-34
     - 32K, long echo, G 8,192, -29.5 ppm, five warm frames (the full-size
       random seed 9). Before the rate word is loaded each sample meets its
       copy ``d * N`` samples off, and the long echo tilts the spectrum, so
       the guard fraction carries ``d * N`` times the spectrum's mean
       frequency: 0.033 carrier when tracking started, and wrong cells in
       the first output frame.
     - major
     - The guard correlator also sums ``r[n] * conj(r[n-1])`` over the same
       span, on multiplier cycles that no sample needs. Its angle, the
       centroid ``c``, goes with the fraction, and trk adds
       ``floor(e * c / 2^16)`` for the clock estimate ``e`` of the lock.
     - ``unit_gi`` (32K, long echo, guard 256, 50 ppm slow and fast: the
       fraction alone is 0.043 and 0.036 carrier off, with the term 0.0002
       and 0.0072, and the centroid within a sixteenth of a NumPy sum over
       the same samples); ``unit_trk`` (the term in either order of the two
       estimates, once per lock); ``top_random_full_s9``
   * - DR-35
     - 2K, the DR-13 run after re-acquisition. An input sample of magnitude
       about 2,285 is derotated to a real part of 2,262, which the 12-bit
       output clips to 2,047, and the P2 symbol of frame 18 is 0.9 dB under
       the reference receiver where 0.5 dB is allowed. Any rotation of a
       12-bit input can reach 2,896 in one part, and the interpolator's taps
       add up to 2.15 half way between two samples, so the worst case from
       the coefficients is 6,217.
     - major
     - A fixed gain of 5/16 (one shift and add, no multiplier) before the
       derotator brings the worst case to 1,942.8, and the coefficient
       script refuses a gain that does not fit. We chose the gain over a
       wider sample because pre's delay line and capture banks, gi's delay
       line in the FFT banks and the FFT's mantissas all hold fe's output,
       and one more bit in them does not fit the small build's SRAM margin
       of about 4 Kbit (the interpolator's overshoot would need a second
       bit). pre divides its products by 128 instead of 1,024 and gi's level
       floor moves from 32 to 3, so both keep their range of input levels.
       The specification states the output scale, the products behind
       PRE_THR and ``H`` at the new scale.
     - ``unit_fe`` (full-scale corners at every rotation and a sweep of the
       delay against the coefficients in real arithmetic: largest expected
       part 1,942, no output clipped, passes); ``top_loop_dr13`` (the 84
       symbols after re-acquisition within 0.27 dB of the reference receiver,
       passes)
   * - DR-36
     - ``make mutants-equiv`` on M34, whose mutant changes a reset value, as
       a plain miter with no condition on the bank select. The miter assumed
       every register equal in both copies in the reset cycle, where each copy
       already shows its own reset value, so the assumption was false and the
       proof passed for no input at all. M08, M21, M23 and M28 also change a
       reset value, so their earlier proofs showed nothing.
     - major
     - The register that the mutated line writes is left out of the equal
       start. M34 also runs as a plain miter that must differ. M08, M21, M23
       and M28 were then undecided within 25 minutes. They are proved with
       lemmas that the copies differ only in the mutated register and only
       until its first write, each asserted in every cycle and assumed for
       the cycles before it.
     - ``make mutants-equiv`` (the plain M34 row and M22 under the M28 lemmas
       are expected to differ)
   * - DR-37
     - 32K, GI 1/128, three symbols a frame, twelve taps, 45 ppm (the top-level
       DR-24 case). The plateaus inside the frames are weak and some are
       missed, so the distance across a preamble (the guard plus 2,048
       samples, nearest to the entry of 2,432) outvotes the guard of 256, and
       the core adopts entry 6, counts two symbols and never locks. The same
       at 16K with -50 ppm.
     - major
     - From 16K on, a distance with a preamble decode between its two
       plateaus starts a new run and gives no vote.
     - ``top_case_dr24_32k_p45`` (``make test-long``) adopts the
       guard of 256, locks and tracks with no wrong cell;
       ``top_case_dr24_16k_m50`` adopts the guard of 128 at the second
       preamble after the anchor and holds the lock from a clock estimate of
       0 (it fails on one cell and two CSI values of its early output frames,
       listed as a known failure); ``unit_gi`` (``preamble_span_16k``: 16K
       frames of one symbol at 50 ppm give no vote, then a frame of four
       symbols takes the guard)
   * - DR-38
     - 2K with the loops on at +50 ppm and on the carrier ramp, seed 1
       (``top_loop_ppm_p50_2k``, ``top_loop_ramp_2k``). The P2 symbol of
       frame 12 is 28.80 and 28.72 dB against the reference receiver's 29.33
       and 29.34 dB, where 0.5 dB is allowed. With a short PRBS the P2 pilots
       add up to a peak of 2,179 in one part of one input sample in its
       window (2,195 in the ramp run), which the 12-bit input clips to 2,047.
       The clipped part is about -41.6 dB of the symbol's power and spreads
       over every bin as white noise. The reference receiver took the
       samples before the clip. The update strobes are not the cause: at
       +50 ppm each of the 151 updates reaches the front end at least 8
       samples after a window ends and 247 before the next one starts, and
       frame 12 starts with no window move.
     - minor
     - The testbench fault is in the reference receiver's input, since the
       specification's reference is the received 12-bit signal (Sample input,
       Cell output). In the random runs and the runs built on the loop
       tests' frame, the reference receiver takes the core's own 12-bit
       input with the offsets removed, so a clipped sample reaches both. The frame's P2 symbol is then 28.80 and 28.72 dB
       against 28.99 and 29.02 dB.
     - ``top_loop_ppm_p50_2k`` (worst symbol after the settling point
       0.38 dB under, passes), ``top_loop_ramp_2k`` (0.36 dB, passes)
   * - DR-39
     - 8K extended carriers at an integer offset of 255 carriers, seed 1
       (``top_e2e_8k_ext``; ``top_ext_8k`` at 258 carriers). Carrier 2,148 of
       frame 5 is a scattered pilot in symbol 2 and a held grid carrier in
       symbols 3 and 4, in the core and in the reference receiver alike. The
       reference receiver's noise draw was added before the carrier offset,
       so the core's bin carried the noise of a bin 255 carriers away. The
       reference's pilot estimate was 0.948 of the channel and the core's
       about 1.04 by its CSI, so CSI missed the bound of Cell output, which
       assumes one received signal, by up to 1.17 times.
     - minor
     - These runs also give the reference receiver the core's own 12-bit
       input with the offsets removed, as in DR-38.
     - ``top_e2e_8k_ext``, ``top_ext_8k`` (largest CSI deviation 0.19 of the
       bound, both pass)
   * - DR-40
     - 8K random draw, seed 6, carrier offset of +129 carriers. fe resampled
       before it derotated, so the offset moved the upper band edge to 0.432
       cycles per sample, past the resampler's passband of 0.425, and 91 CSI
       values at carriers 6,700 to 6,816 fell below the CSI bound by up to
       1.43 times it (seed 8 the same with 4 values). No cell was wrong.
     - minor
     - fe scales each input sample by 5/16 in shifts and adds and derotates
       it before it enters the FIFO and the resampler's delay line, so the
       resampler always sees the centred spectrum. The samples keep 5
       fraction bits up to the interpolator and are rounded to 12 bits once,
       at the output. The frequency word now counts per input sample, and
       the specification states what that means for the estimates and how
       far the update point moves.
     - ``unit_fe`` (tones around an offset of 129 carriers at 8K with
       +50 ppm, and every output against the coefficients' interpolation of
       the derotated input); ``top_random_small_s6``, ``top_random_small_s8``
       guard of 256, locks and tracks with no wrong cell; no unit case yet
   * - DR-41
     - 32K, GI 1/128, long-echo profile, no clock offset, loops on, seed 2.
       The preamble detector's peak sits 9 samples after the first path in
       the anchor frame and 1 sample after it in the frame before lock (the
       starts of six frames are 9, 1, 0, 6, 1 and 9 samples late). The drift
       of -9 samples over two frames passes the 8-sample floor, and RATE_WORD
       enters TRACK at -11.30 ppm where the channel has none.
     - major
     - The floor of the clock estimate's drift rises to 12 samples, and the
       specification states the spread of the starts on the long echo. We
       kept the preamble starts rather than the guard correlator's symbol
       peaks that the plan names, because at 32K on this profile those peaks
       scatter by up to about 20 samples about the symbol start (33,009 to
       33,044 samples apart where 33,024 is nominal), so an estimate from them
       would be off more often than one from the starts.
     - ``unit_sync`` (``clock_echo_zero``: the first two starts 9 samples
       late at 0 ppm, estimate 0; fails with the 8-sample floor);
       ``top_mer_loops_32k_long_s2`` (``make test-long``: RATE_WORD 0 at
       TRACK, and with DR-42 the run passes)
   * - DR-42
     - 32K on the long-echo profile at the front end's level, no clock
       offset. With a guard of 2,432 samples (``top_guard_32k_long``) the
       core adopts the guard and the count but never locks, and on the
       twelve-tap profile with 1,024 samples (``top_guard_32k_twelve``) the
       same. With GI 1/128, seed 2 (``top_mer_loops_32k_long_s2``) lock takes
       9 frames, and no symbol is left after the loops' settling point. The
       symbol peak was the first sample at the region's largest magnitude,
       and the top is flat to within a unit for tens of samples, so the
       peaks scatter by up to 44 samples (33,009 to 33,044 samples apart where
       33,024 is nominal at GI 1/128). With a window of 1,024 samples the data
       also pulls the top below the threshold for four samples and splits the
       region, and the early part, 300 to 560 samples ahead, goes to sync as
       the symbol, which makes the grid jump away and back.
     - major
     - The peak is placed half way between the first and the last sample at
       the largest magnitude, and a region ends only after
       ``max(4, floor(W / 32))`` samples below the threshold. The
       specification states both.
     - ``unit_gi`` (``long_echo_broad_32k``: the peaks after the adoption
       spread over 44 samples before and 30 after, where 32 are allowed);
       ``top_guard_32k_long``, ``top_guard_32k_twelve``,
       ``top_mer_loops_32k_long_s2``, ``top_case_dr24_16k_m50``
       (``make test-long``, each locks and passes)
   * - DR-43
     - 8K, Dx 24, Dy 2, cubic interpolation, long echo (the readout-turn
       case ``top_turn_8k_dx24_dy2_cubic_hold_b0_long``). In a data symbol
       with no usable phase, a continual pilot on the grid midway between two
       scattered pilots gives three anchors 24 apart. The carriers of the
       segment wait for a fourth anchor to decide on cubic, but the next
       anchor is 48 carriers on, 72 from the segment start, and the
       interpolator's queue of 64 carriers fills before it arrives. The
       carrier stream into fdi stops for good and every later symbol is
       abandoned. Every pilot period of 48 can show it (Dx 12 Dy 4 and
       Dx 6 Dy 8 too), and one of 64 with two continual pilots on the grid
       before a scattered pilot.
     - critical
     - A full queue without the fourth anchor decides a linear segment. The
       queue then holds every carrier up to ``a2 + D``, because twice the
       widest cubic segment (62) is below its depth, so a fourth anchor at
       the cubic spacing would already be in it.
     - ``unit_chest`` (wide period runs at Dx 24 Dy 2, Dx 12 Dy 4, Dx 16
       Dy 4 and Dx 8 Dy 8 with no usable phase and continual pilots placed
       on the grid, against the model; hangs before the fix); the bound
       checker's ``a_input_progress`` and ``a_full_queue_moves``; the
       readout-turn cubic runs
   * - DR-44
     - 32K, GI 1/128, flat channel, loops off, seed 1
       (``top_mer_32k_flat_s1``). Since the front end's gain of 5/16 the
       guard correlator kept the scaling shift that was sized for a
       full-scale 12-bit sample, so each scaled symbol peak is only about 50
       to 100 units and the floor of the shift biases every part down by
       half a unit. FREQ_WORD enters TRACK 0.003 carrier off where it was
       0.001 before the gain, and the core gives 27.53 dB against the
       reference receiver's 29.31 dB. The drained rate run (27.6 against
       29.3 dB) and the twelve-tap run (23.21 against 24.10 dB) fail the same
       way.
     - major
     - The window energy at the front end's level is (5/16)^2 of what it
       was, so the shift is three bits shorter with the same bound (a
       constant full-scale input after the gain keeps the correlation below
       2^17). The scaling rounds to nearest, and the level floor moves from
       3 to 25. Half the energy saturates instead of wrapping, because a
       12-bit corner past the front end's range now reaches 2^19.
     - ``unit_gi`` (the fraction of ``long_echo_broad_32k`` is 0.00014
       carrier off where it was 0.00134, and the tones at full-scale 12-bit
       corners give no peak); ``top_mer_32k_flat_s1``,
       ``top_rate_32k_drained``, ``top_mer_32k_twelve_s1``,
       ``top_guard_32k_long`` (``make test-long``)
   * - DR-45
     - 32K, Dx 12, Dy 4, cubic interpolation, time filter, flat channel,
       loops on (``top_turn_32k_dx12_dy4_cubic_filter_b0_flat``). The loop
       gains were arithmetic right shifts, which truncate towards minus
       infinity, so each step of the frequency integral (Kif = 6) came out
       half a unit low on average. The loop settled where the frequency error
       made up for it, about 2^5 word units, and the cells turned by 0.0012
       rad a symbol (1.9e-4 carrier at 32K, four times less at 8K). The time
       filter lags such a turn, so from each P2 symbol to the last symbol of
       the frame the estimate fell up to 0.009 rad behind the cells (-41 dB),
       and 8 of the 72 symbols after the settling point missed the
       per-symbol bound, all late in their frames (worst 29.42 against
       29.92 dB).
     - major
     - Every loop gain (both frequency paths, both rate paths and the common
       phase) shifts with rounding to nearest and ties to even, so no
       standing offset is left. The specification states the rounding.
     - ``unit_trk`` (an 8K loop settled from 0.01 carrier keeps its mean
       frequency error within 8 word units, a quarter of the truncation's
       standing error; 0.5 units after the fix, 17.8 before);
       ``top_turn_32k_dx12_dy4_cubic_filter_b0_flat`` (``make test-long``,
       worst symbol 0.34 dB under the reference receiver, no symbol outside
       the bound)
   * - DR-47
     - 32K, GI 1/128, long-echo profile, loops off, seed 1, no clock offset
       (``top_mer_32k_long_s1``). FREQ_WORD enters TRACK at -762, 0.0058
       carrier off, and the held pilots turn with it: 19.60 dB against the
       reference receiver's 20.61 dB. The words add up as specified (the
       preamble's fractions give 10,560 and the word then holds while the
       guard fraction is measured), but the guard correlator adds -11,322
       where 10,560 was left, and every one of its ten symbol peaks lies
       between -0.0816 and -0.0932 turn against -0.0806. A NumPy model of the
       correlator on the run's own front-end samples gives the same 0.0057.
       The echoes of the previous symbol reach 143 samples into the guard of
       256 through the filter, and there the continual and scattered pilots,
       which repeat from symbol to symbol, give products of a fixed phase
       that the sum over the peaks does not average out. In the model over
       40 symbols, five draws of the tap phases leave up to 0.0044 carrier
       with the pilots and up to 0.0015 without them.
     - major
     - Within each reported region the fraction takes the window that best
       matches its copy (largest ``|S| - E/2``) instead of the largest
       magnitude, and when its normalised correlation is above 0.85 only
       the newest half of its products, summed from the products that leave
       the window ``W/2`` to ``W`` samples later. A window below 0.85 (mostly
       the clock offset before the rate word) keeps its whole correlation.
       The specification states the rule and that a flat channel's noise
       term per peak then doubles.
     - ``top_mer_32k_long_s1`` (FREQ_WORD -20, 20.43 against 20.61 dB),
       ``top_mer_32k_long_s2``, ``top_mer_32k_flat_s1``,
       ``top_mer_32k_twelve_s1`` (``make test-long``); ``unit_gi`` (every
       case within the old bounds, the 50 ppm long-echo cases 0.0007 and
       0.0046 with the clock term where they were 0.0016 and 0.0068). The
       unit cases' symbols carry no pilots, so no unit case shows the bias,
       and ``dv/py/gi_fraction_model.py`` gives the model's figures
   * - DR-48
     - 1K, tracking, CARRIERS.C written as 0 for two frames and then set back
       (``top_cfg_empty``). pmap reads no carrier, so nothing reaches chest
       or fdi, and the symbol ends with no beat and no drop. Its bank counts
       as in use until a software reset, every later adoption into it waits,
       and the held symbols of every later frame are dropped at the next
       fill: 70 symbols dropped and no cell of the good frames output.
     - critical
     - A symbol with no active carrier, or whose own programmed cell count
       (CELLS.DATA or CELLS.P2) is 0, is refused at pmap's configuration
       check with CFG_ERR bit 0, and its bank's use ends there like that of
       any refused symbol. The specification's Errors section states the
       rule.
     - ``top_cfg_empty`` (two frames with no carrier and two with no data
       cell programmed give CFG_ERR 0x01, no cell and no drop, and every
       symbol of the good frames after them is output right);
       ``unit_pmap`` (both cases for data and P2 symbols)
   * - DR-49
     - A symbol whose carriers hold no data cell although CELLS is 1 or more
       (two carriers, both edge pilots, in ``top_cfg_empty``). chest closed
       it without a beat, so fdi saw nothing: no mismatch was counted, its
       bank stayed in use, and a late readout of such a symbol left fdi
       discarding every beat up to a later symbol with the same index.
     - major
     - chest ends a symbol with no data cell with one abort beat marked
       empty. fdi counts it as a count mismatch (MISMATCH, CNT_MISMATCH and
       the drop counters by its programmed count) and ends its bank's use;
       after a late readout it ends the discard there and counts the
       abandoned symbol; a warm one ends its use and counts nothing.
     - ``top_cfg_empty`` (two frames of such symbols: 12 mismatches and
       drops of 8,214 cells, exactly the model's); ``unit_fdi`` (a symbol
       with no data cell in a frame, and one abandoned after a late readout
       under a stalled output, in both modes); ``unit_chest`` (P2 symbols
       with a P2 spacing of 1)
   * - DR-50
     - 1K, GI 1/128, the CR-4 case with the output stalled from about 1,300
       samples after the early preamble's start until LOCK is seen again
       (``top_case_cr4_stall_1k``). The exchange that writes the first
       window behind the preamble stops with its last cells unwritten when
       the elastic buffer fills, after that window's readout has ended. The
       report's take-back of it is in force, but fdi checks it only for a
       symbol stored whole. The take-back ends when tracking starts again,
       the write then completes, and the window, made of preamble samples on
       the old timing, is output (frame 6 l 3).
     - major
     - fdi marks the symbol it is writing when a take-back names it, and
       drops it at the end of the write, however long the stall. A symbol
       whose whole data fits in the beats between the transform and fdi
       could still wait there past the end of its take-back.
     - ``top_case_cr4_stall_1k`` (fails before the fix); ``unit_fdi`` (a
       take-back that ends while the write is stalled, fails before the
       fix); ``top_case_cr4_1k``, ``top_case_cr4_8k``
   * - DR-51
     - The DR-50 case with a short symbol (40 to 90 data cells, fewer than
       the beats that pmap, chest and fdi's input hold). The window taken
       back was read out whole before the report and waits in the stream
       ahead of fdi while fdi's read pass of the symbol before it is stalled
       by the output. sync ends the take-back when tracking starts again (or
       when a window with the same tag begins), fdi has not seen the symbol
       yet, and once the output moves the symbol is written and output. If a
       later readout is found late instead, fdi discards the symbol taken
       back with the late one and counts it as a drop, where a symbol taken
       back is never counted.
     - major
     - fdi keeps every take-back that sync announces until the named
       symbol's last beat has passed its input or its stored copy is
       dropped, so the take-back is applied whenever the symbol arrives. A
       kept take-back also lapses after fdi's input has been empty for 256
       cycles, because no beat read out before it can then still be on its
       way and the next window with the same tag needs a whole fill first.
       A symbol that a take-back names, live or kept, counts no drop when
       fdi discards it after a late readout (Readout through a stall in the
       specification).
     - ``unit_fdi``: the take-back ends while the short symbol waits in
       front of the input behind a stalled read pass (the symbol was output
       before the fix); a take-back during a stalled exchange, then the late
       report of the next symbol, and the same for a short symbol whose
       take-back ended before the report (two drops counted before the fix,
       one after it). No top-level run places a whole symbol ahead of fdi
       across the end of a take-back
   * - DR-52
     - A bank whose FDI.NR is out of range (9) or whose permutation has an
       entry of ``Nr - 1`` or more, and a symbol of it whose readout pmap
       aborts (taken back, or not finished at its swap), before or after its
       first cell. fdi refuses the symbol at its first beat and ended its
       bank's use there, and pmap ended it again with the drop. The same
       refused symbol whose own readout is found late while fdi discards it
       ended it at the refusal and again at its last beat, and by reading
       so did a symbol with an extra cell abandoned after its mismatch.
       csr's use count of the bank then falls one short, so an adoption can
       copy new values into a bank that a symbol still reads, or the 4-bit
       count wraps and every later adoption into the bank waits.
     - major
     - fdi ends a refused symbol's use at its last beat instead of at the
       refusal, and not at all when the symbol ends with pmap's abort beat,
       since pmap's drop ends it then. A refused symbol with an extra cell
       ends at that cell, because pmap leaves such a symbol to fdi also when
       it aborts it. A symbol that fdi has already ended
       or refused is not ended again when a late readout discards the rest
       of it. The specification's Shadow banks section states that a symbol
       ends once.
     - ``unit_fdi`` (a refused symbol aborted after some cells, one aborted
       before its first cell, one with an extra cell and then aborted, one
       abandoned while it is discarded and one ended whole: 9 ends before
       the fix where 6 are expected, 6 after it). No test abandons a symbol
       after its extra cell, and no top-level run meets a refused symbol
       with a pmap abort
   * - DR-53
     - 1K, G = 128, twelve taps, loops on, 5 warm frames
       (``top_random_1k_twelve_s301``, and ``top_random_s113`` with G = 152).
       The guard correlator locks the timing 11 to 14 samples after the first
       path, and in tracking the preamble arrival moves it to the preamble
       starts, 4 to 16 samples after the first path. The advance was
       ``min(G/4, N/256, 32)``, only 4 samples at 1K, so the window started 1
       to 10 samples after the first path and took samples of the next
       symbol. Near the notches this cost about 8 dB on the P2 symbols for a
       single sample and 14 dB for five (P2 at 6.3 against 20.0 dB, 714 wrong
       cells). The warm frames only delayed the output to frames after the
       arrival block that moved the timing 3 samples later; with no warm
       frame and 16 frames the same seed fails from its first output frame.
     - critical
     - The advance is ``min(G/4, 32)`` at every size. The readout turn takes
       out the slope of the advance, which the bound of ``N/256`` had limited
       before it existed. Sizes from 8K up are unchanged. The specification's
       FFT window section states the new rule and the measured timing.
     - ``top_random_1k_twelve_s301`` (no wrong cell, P2 symbols 20.6 to
       23.6 dB against 20.0 to 21.7 dB), ``top_random_s113`` (no wrong cell);
       both keep CSI values outside their bound, 7 and 308, because the
       reference receiver takes its timing at the first path (known
       failures); ``unit_sync`` (window positions with the new advance,
       fails before the fix); ``top_e2e_1k``
   * - DR-54
     - 8K, GI 1/128, twelve taps, loops on, STATE polled every 512 cycles
       (``top_random_s103``). sync set STATE.LOCK from its tracking flag but
       showed the state from a register loaded from that flag a cycle later,
       so a read in the cycle of the lock returned SYNC with LOCK set
       (0x0053cd14), where the specification sets LOCK and OFFSET together.
     - minor
     - LOCK is formed from the registered state (OFFSET or TRACK), so it
       rises and falls in the same cycle as the state. The LOCK interrupt
       comes one cycle later than before, together with the state.
     - ``unit_sync`` (LOCK checked against the state at every change of
       either, fails before the fix in every case that locks);
       ``top_random_s103``
   * - DR-55
     - 1K random run with a software reset under stall backpressure, seed
       2004 (``top_random_swreset_stall_s2004``, small build). The reset
       comes after 91 beats of frame 6 l 6 were taken and with no beat
       offered. The next beat is the first cell of frame 13 l 0, as the
       specification's Resets section requires, but the bench reported that
       the output restarts at symbol index 6 and that frame 12 l 6 was cut
       short at cell 91. With stalls the scoreboard holds each symbol's
       beats until its ``tlast`` to match it by content, and the reset left
       the 91 held beats in place, so they were checked after it, in front
       of frame 13 l 0, as one symbol.
     - minor
     - The testbench fault is in the scoreboard, and the core is unchanged.
       At a reset the scoreboard first checks the beats it holds against the
       received symbol whose start they match best, then applies the reset.
       A beat offered at a software reset is checked as the next cell of
       that symbol without being held.
     - ``top_random_swreset_stall_s2004`` (passes in the simulator; its
       Verilator draw resets only at the end of the input, a known failure);
       ``top_model`` (a symbol cut after 12 held beats by a software reset,
       its offered beat and a P2 symbol after it, fails before the fix with
       the two errors of the random run)

Review of the changes before release 1.0
----------------------------------------

One reviewer read the requirements, the plan with its changes before
release 1.0, the specification and the RTL, and worked cases through the
in-flight symbol table, the front-end update sample, the reference receiver
and the loops-off range. The review of the closure landing found the APB
path. Both continue the ids of the tables above.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 35 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-56
     - 1K, GI 1/128, a strong preamble 3,000 samples early at ``P``. The
       first window behind ``P`` enters fdi whole about 1,380 samples after
       ``P`` and waits in the cell buffer until the next readout, about 2,160
       samples after ``P``. If its slot were freed at its last carrier into
       fdi, the third window would take the slot at about 1,973, and a
       report between 2,000 and 2,160 would either let old-timing cells out
       or cancel the wrong symbol and count a drop.
     - critical
     - A slot is released only when no take-back can act on its symbol: when
       fdi starts the read pass, flush or exchange that outputs its first
       cell, or when the symbol leaves the path another way (Symbols in
       flight in the specification). The bank-use end stays at the last
       carrier into fdi. fdi reads the cancel bit of the stored symbol's
       slot in the cycle it decides the read pass or exchange, which also
       closes the two cycles between taking the next symbol's settings and
       starting the exchange.
     - ``unit_fdi`` (a take-back between the next symbol's settings and
       the exchange, which fails with symbol 0's cells out when that read
       of the cancel bit is left out of a copy of the design; four
       take-backs at once; a take-back discarded upstream followed at once
       by the same index and bank); ``top_release_rr1_1k`` (1K, GI 1/128,
       a preamble 3,070 samples early, the report after the first window
       behind it is stored in fdi: no cell behind the preamble is output and
       no drop is counted)
   * - DR-57
     - 8K tracking. A size change or a timing miss cuts window ``l``'s fill,
       and a held symbol is dropped at the next fill without ever being
       tagged. If slots were taken at the start of a fill and freed only with
       the bank use, each such event would leak a slot, and after two a fill
       would find the table full: a stall or a silent reuse.
     - major
     - A slot is taken when a window's fill completes, so a fill cut short
       takes none. Every path out releases it exactly once: fft for a symbol
       that leaves the work buffer before pmap takes it, pmap for one it
       discards unread or refuses, chest for one it refuses, fdi for every
       symbol that reached the stream, and the software reset for all. A
       bound checker (``dv/sva/dln_slots_sva.sv``) asserts that every
       allocation takes a free slot, that every release names a slot in use,
       that no two units release one slot in a cycle, and that no fill finds
       the table full. pmap no longer ends the bank use of a symbol taken
       back after its extra data cell, which fdi has ended at that cell.
     - The checker in ``unit_sync`` and every top-level run; ``unit_pmap``
       (take-back before and after the extra cell, the second fails with
       two ends when pmap's old rule is put back in a copy of the design);
       ``top_release_rr2`` (a size change and a timing miss each cutting a
       fill, two losses of lock and a held symbol dropped at the next fill,
       then a re-lock that outputs every later symbol)
   * - DR-58
     - The front end took new words two cycles after the first sample of a
       guard reached sync, and they reached the outputs 12 to 19 samples
       later, so with ``G - A - B`` under 20 (1K with ``G`` of 8 or 16, 2K
       with 16, or a large backoff) the first samples of a window were made
       with both sets of words. Naming an update sample in the gap instead
       still fails while a backoff write can move the next window after the
       name: 8K, GI 1/128 (``G = 64``, ``A = 16``), loops on, SYNC.BACKOFF
       from 0 to 40 late in window ``l``'s fill. The sample for the gap after
       ``l`` is named about 32 samples after ``l``'s end, but window ``l+1``,
       placed with the new backoff, starts 24 samples after it, so its first
       samples see both words. At 2K with ``G = 16`` any backoff increase
       does this.
     - major
     - sync names the gap after window ``l`` 64 samples before the window
       ends, with the update sample ``m = e + floor(L / 2)`` from the window
       positions (FFT window). The front end applies the rate word from
       output ``m`` and the frequency and phase words from input
       ``floor(t_m) + 1``, which it finds by stepping its output timing
       ahead from the name, so with ``L`` of 15 or more no window sample
       sees both. The words are taken at the name, and later changes wait
       for the next gap. From the name the next window's ``W`` and timing
       move are fixed, so a SYNC.BACKOFF write or a move takes effect from
       the first window whose gap was not yet named.
     - ``unit_fe`` (two named updates with rate, frequency and phase
       changes, against the unit's exact model: every output up to
       ``m - 8`` made with the old words alone and every one from ``m + 8``
       with the new alone, and a change one input early or late misses 18
       or more outputs); ``unit_sync`` (the update sample of every gap
       against the window positions and the name at ``s_l + N - 64``;
       ``backoff_write_named`` and ``backoff_write_named_down``, a write 32
       samples before a window ends moves the window after next, and fails
       when the step to the next window takes SYNC.BACKOFF as written
       instead of as named); the bound checkers of sync
       (update sample ahead and outside every window) and fe (the input
       sample turned before output ``m`` is launched); ``top_e2e_1k``,
       ``top_e2e_2k``, ``top_case_dr23``, ``top_backoff_write_2k``,
       ``top_backoff_write_8k`` and the six ``top_mer_loops_8k`` runs in the
       simulator; ``top_release_loops_1k_g8``, ``top_release_loops_1k_g16``
       and ``top_release_loops_2k_g16`` (every symbol within 0.5 dB of the
       reference receiver on the core's windows and words, worst 0.31, 0.28
       and 0.27 dB under), ``top_release_rr3_2k`` and ``top_release_rr3_8k``
   * - DR-59
     - The core applies a word update one sample inside a window (an
       off-by-one in the sample that sync names or in the front end's
       compare). A reference receiver that replays the words at the samples
       where the core applied them reproduces the same blend, so every
       per-cell, CSI and per-symbol bound passes, and the whole-run MER
       averages the one damaged symbol away.
     - major
     - The reference receiver takes only each window's position (from the
       fill and the descriptor, through a monitor bound in the top-level
       benches) and the values of the words that trk offers the front end.
       It applies each update from the sample that the specification
       names from the window positions. The monitor checks, for every gap
       between two filled windows, that the update sample sync names equals
       ``m = e + floor(L / 2)`` from those windows, and the front end's
       samples of every window against the replayed words at 40 dB and at
       the window edges, with the phase left by acquisition held from the
       first window of each tracking. Every output symbol's MER is bounded
       against the reference on its own window, and the symbol timing and
       the loop words are checked against the truth on their own.
     - Every top-level run in the RTL benches (no update sample off in any
       run made). A bench copy that feeds the monitor the named sample plus
       one fails ``top_e2e_1k`` with 27 of 27 gaps off. Before the update
       sample was named, the same monitor found the core's update one
       sample early when ``W = G`` (the 8K readout-turn runs with a backoff
       of 224), which the named sample removed. No fault has been planted in
       the RTL.
   * - DR-60
     - ``top_round_32k`` with TRK and MER_CTRL at their reset values, which
       were 0: loops off and the MER loss of lock off. The clock estimate's
       floor of 12 samples over the span at lock (about 36 ppm over the
       shortest span of two frames, 334,336 samples, and 23.9 ppm over the
       three frames of this run) leaves RATE_WORD at 0 at +20 ppm, and every
       cell from frame 6 on is wrong while LOCK stays set, with nothing
       flagged.
     - major
     - TRK resets to the recommended shifts with LOOP_ENABLE set
       (0x30162200), MER_CTRL to the recommended loss of lock (0x04081801,
       15 dB for 4 pairs) and TRACK to one warm frame. Loops off is a
       measurement mode whose clock-offset range the specification states
       from the shortest span (Tracking loops, Loops off). The testbench
       writes TRK and MER_CTRL in every test.
     - ``top_round_mer_32k`` (long list: the same run with TRK written 0
       and MER_CTRL at reset ends tracking with cause 4 and IRQ LOCK_LOST
       within the detection time, and locks again);
       ``top_reset_mode_p40_1k`` and ``top_reset_mode_p40_8k`` (40 ppm,
       TRK and MER_CTRL left at reset, every cell checked);
       ``unit_csr``, ``regs_large`` and ``regs_small`` (reset values);
       ``top_round_loops_32k``
   * - DR-61
     - Small build after layout: a CTRL write drove the software reset
       combinationally from ``paddr``, ``pwdata`` and ``pstrb`` into the
       synchronous clear of every unit, the worst path of the build (0.181
       ns of setup slack, from ``paddr[4]`` into sync's rate divider). An
       input with 5 ns of external delay fanned out to the whole core in one
       cycle.
     - major
     - The CTRL write is taken in its setup phase into csr's registers and
       completes with one wait state. The software reset and ENABLE leave
       csr from those registers and act in the wait cycle, so an access
       after ``pready`` sees the result. No other output of csr depends on
       an APB input in the same cycle. Other register accesses keep no wait
       state.
     - ``unit_csr`` and ``csr_small`` (wait state, ``sw_rst`` at each edge of
       the write, STATE read in the cycle after ``pready`` for SOFT_RESET,
       ENABLE cleared and set); ``regs_large`` and ``regs_small`` (the same
       after a decode in GUARD); the bound checkers; the software-reset top
       tests; make synth, which names the latest path from an APB input in
       each build: it ends at a register of csr (``paddr[4]`` into the read
       data in the large build, ``paddr[15]`` into the table write data in
       the small one)

Faults found after layout
-------------------------

DR-62 to DR-70 were shown at the ports by a directed case and mended in the
RTL. DR-71 and DR-72 were found by tracing the units' reset paths and every
path that ends a symbol's bank use, and were shown on the unit benches.
DR-73, DR-75 and DR-76 were found at the ports and DR-74 by tracing every
table RAM input back to its flops. The
unit and top-level tests named last fail on the RTL before the mend and pass
after it, except where a row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 35 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-62
     - 1K, GI 1/32, six symbols a frame, tready high. A software reset, or
       ENABLE cleared for 200 cycles, 5 to about 330 samples after a frame's
       P2 window is filled, while that symbol waits for its frame's verdict.
       The work descriptor's HOLD bit outlived the reset, so a held verdict
       fired for an empty work buffer and tagged a bank use that no symbol
       ended. Every second frame of the new tracking was then dropped whole.
     - critical
     - The held verdict also needs a symbol in the work buffer. The other
       flags and descriptor bits of every unit were read for the same
       hazard, and each clears on a software reset or is gated by it.
     - ``unit_fft`` (a software reset over a held symbol in three states);
       ``top_held_swreset`` and ``top_held_disable`` (resets 5, 100 and 330
       samples after the fill, no drop, every cell checked)
   * - DR-63
     - 1K, the carriers cut by 24 to 64 for one frame, tready high. The
       late-readout check ran from ST_PN with the previous symbol's carrier
       count, so ``C - k`` wrapped and the P2 symbol was abandoned at its
       first fill sample. With C = 2 and one data cell, the first such
       symbol was counted as a drop and not as a mismatch.
     - critical
     - The carrier count is cleared when the symbol is loaded.
     - ``unit_pmap`` (a narrower symbol after a wider one, and a two-carrier
       symbol); ``top_carrier_cut_s2``, ``_s4`` and ``top_carrier_none``
       (CNT_MISMATCH 12)
   * - DR-64
     - 1K, G = 8 or 32, loops off, about one acquisition in thirty. A
       window crossed the guard correlator's threshold by chance inside the
       preamble, and its vector entered the fractional offset. FREQ_WORD
       entered TRACK 0.021 to 0.031 carrier off and the MER fell from 29 to
       12 dB under LOCK.
     - major
     - A vector is summed only when its peak lies one symbol period, within
       the guard estimates' tolerance, after the peak before it, or a period
       and a preamble after it. Each preamble decode before tracking takes
       back the last two summed vectors whose peaks lie inside that
       preamble.
     - ``unit_gi`` (``preamble_strays_1k``); ``top_release_rr1_1k_s2`` and
       ``top_case_cr4_1k`` at seed 2
   * - DR-65
     - After an idle stretch, 4 samples in consecutive cycles and 4 more
       starting 5 to 12 cycles after the first, within the input rule. The
       4-entry FIFO, emptied at most once every 6 cycles, dropped 1 or 2
       samples of every such pair.
     - critical
     - A 7-entry FIFO, the deepest fill that a search over every input
       within the rule reaches (``dv/py/fe_fifo_depth.py``).
     - ``unit_fe`` (both runs at every spacing, random legal bursts, the
       extra output of a fast clock); ``top_burst_pairs`` and
       ``top_burst_random``
   * - DR-66
     - 1K, about 700 data cells, FDI.Nr 12 to 15, tready high. The address
       generator gave one candidate a cycle, so a pass took about
       ``2^Nr`` cycles and the late-readout check abandoned up to 29
       symbols in 24 frames.
     - critical
     - The generator examines 16 candidates a cycle and passes the first
       valid one, so a symbol's beats come out within
       ``2 Cd + 2^(Nr-4) + 16`` cycles of its first.
     - ``unit_fdi`` (Nr 12 to 15, both modes, about 700 and 1 to 4 cells);
       ``top_fdi_nr12`` to ``top_fdi_nr15`` in both modes at GI 1/128 and
       1/32
   * - DR-67
     - PRE_LEN with Lc (or Lb) from 64 to about 370 and the other branch
       the rest of 1,024. The detector also asked each branch magnitude
       over 16 to exceed half of the threshold, which the shorter branch of
       an uneven split never reaches, so no preamble was detected.
     - major
     - Each branch is compared with the threshold scaled by its length
       (a serial shift-add product, no multiplier), and while the metric
       stays above the threshold with twice the threshold of its crossing.
       The shortest rise kept is counted from the metric's own crossing.
       With that alone, Lc 97 and 913 still missed two or three preambles
       in nine, because the forgotten mean climbed with the longer branch's
       ramp and the threshold passed the metric before the shorter branch
       had ramped. The mean therefore forgets at half rate for max(Lc, Lb)
       samples when the metric rises above the threshold after 1,024
       samples at or below it with the mean above the floor and the longer
       branch over its share. Without the last condition, data after a
       frame sent without its preamble started the slow window on one
       branch and was detected as a preamble (``top_hold_overlap``).
       Still, in TRACK a frame sent with 2,048 samples of silence in place
       of its preamble was detected about 1,800 samples into the symbols
       after it in about one draw in four at Lc 542, and at Lc 97 and 112,
       because the mean had forgotten the data during the silence. Each
       branch therefore also sums its products' magnitudes, and a search
       whose maximum has a branch magnitude at or below half that sum is
       dropped without a peak. A preamble's peak has both branches full of
       aligned products, while B is full of unrelated products whenever C
       holds any after a silence. With that test in place the slow
       forgetting no longer needs the mean above the floor, a condition
       that missed preambles at Lc 64 after a silence in tracking, where
       the mean had fallen below the floor.
     - ``unit_pre`` (14 splits from Lc 64 to 960, 1K frames with a cyclic
       prefix at Lc 97 and 913, and silence before data);
       ``top_prelen_64`` to ``top_prelen_960``, ``top_prelen_2k_277``,
       and ``top_split_*`` (2K, silence before the first preamble, a
       silent gap in tracking, and 10 dB). Before the slow forgetting,
       ``top_prelen_97``, ``top_prelen_913``, ``top_split_2k_64``,
       ``top_split_silence_97``, ``top_split_silence_913``,
       ``top_split_gap_97`` and ``top_split_gap_913`` fail, and the other
       top-level tests named here pass; ``top_hold_overlap`` checks that
       the slow forgetting makes no false detection in a frame without its
       preamble. ``unit_pre`` sends twelve frames with silence in place of
       the preamble at Lc 542, 112, 97, 913 and 64, each followed by two
       preambles after silence. Before the branch magnitude sums it gives
       one to four false peaks at each split and misses both preambles at
       Lc 64. With the sums alone the false peaks go and the Lc 64 misses
       stay. ``top_bank_miss_s6``, ``top_hold_overlap_97`` and six of the
       eight ``top_silence_pre`` runs fail before the sums with the false
       detection at the top level and pass after them
   * - DR-68
     - 1K, TRACK, CNT_FRAMES read every 300 cycles. It stepped when the
       timing grid entered a frame, about 40 samples after the expected
       start, and counted a frame whose window was still open when the
       input stopped.
     - minor
     - CNT_FRAMES and CNT_PRE_MISS count the frame starts that sync
       confirms in TRACK.
     - ``unit_sync``; ``top_frame_count``
   * - DR-69
     - 1K, TRACK, frame 5's preamble 300 samples late. For two cycles at
       the loss of lock STATE read GUARD with the old guard entry, symbol
       count and KNOWN bits.
     - minor
     - STATE keeps its last word while the state shown and the KNOWN bits
       disagree, so every read gives the fields of one state.
     - ``unit_csr`` and ``csr_small``; ``top_state_loss``
   * - DR-70
     - rst_n falls just before the clock edge that takes a table write. The
       table RAMs' address and data came from csr registers that rst_n
       clears, so the macro could take its write enable with an address
       part way to 0 and write another entry. Zero-delay simulation cannot
       show it.
     - major
     - csr's table address and data registers have no reset, and the CP,
       TR and signature RAMs' address multiplexers hold the table address
       unless the data path reads, so a falling rst_n clears only the
       request.
     - ``regs_large`` and ``regs_small`` (the table RAMs' address and data
       at the fall of rst_n in a table write)
   * - DR-71
     - TRACK, a loss of lock (a strong decode of an unmapped size) in the
       cycle of a software reset or of ENABLE cleared. The reset cancelled
       the loss, so LOCK_LOST stayed clear, but LOCK_CAUSE took its cause
       and read 3 after the reset.
     - minor
     - LOCK_CAUSE takes a cause only outside a software reset and ENABLE
       cleared. The registers of sync, csr and gi that a reset does not
       clear were read for the same hazard, and each is qualified by a
       flag that the reset clears.
     - ``unit_sync`` (a one-cycle software reset and one held for six
       cycles, each one cycle after the losing decode)
   * - DR-72
     - A configuration refusal by pmap in the cycle of a swap was reported in
       the bank of the next symbol, whose descriptor the swap had just
       brought, and the swap's drop then ended the symbol a second time. A
       symbol dropped at its swap with exactly one extra data cell ended
       nowhere, because chest discards its held cell at an abort, so fdi saw
       only the programmed count while pmap left the end to fdi. An abandoned
       symbol whose extra cells were followed by pmap's abort was never ended
       by fdi. Each leaves a bank's use count wrong, so a later adoption into
       that bank waits for good or copies new values while a symbol still
       reads the bank.
     - major
     - A refusal ends the use of the symbol's own bank. A refusal that meets
       the swap's abort is not reported, since the drop ends the symbol, and
       pmap's release of the work buffer in that cycle is held back. pmap ends
       a dropped symbol unless at least two extra data cells were pushed. fdi
       counts each symbol's cells at its input, and ends an abandoned symbol,
       counting its drop unless it was taken back, at its first extra cell or
       else at its last beat. New checkers: ``a_refusal_single`` and
       ``a_abort_ends`` in pmap, ``a_end_with_beat``, ``a_end_once`` and
       ``a_extra_ends`` in fdi. The specification's Shadow banks and Errors
       sections state the outcome.
     - ``unit_pmap`` (a refusal with the swap's abort in its check cycle and
       one cycle later, and a swap after exactly one extra data cell);
       ``unit_fdi`` (an abandoned symbol with extra cells then aborted, in
       both modes and taken back), each failing before the fix;
       ``top_bank_extra``, ``_short``, ``_abort``, ``_swreset``, ``_enable``,
       ``_miss`` and ``_cut`` check bank use at the ports with the register
       sets changed every frame, and pass before and after it
   * - DR-73
     - 1K, GI 1/128, five symbols a frame, TRACK at its reset value, lock 58
       samples after a frame start. The accepted decode's preamble measures
       +3, a move that waits for the next frame start. The preamble of the
       frame just begun starts 4 samples after the grid's expected start and
       was measured against the grid without the waiting move, so its block
       moved the windows by another +4, to 2 samples after the useful start,
       and the first output frame's P2 cells came out at 25.7 and 15.6 dB
       MER against 57.9 dB. With TRACK.TOLERANCE below the waiting move the
       same preamble ended tracking as a timing miss, and a frame's preamble
       window ignored a move decided after its start.
     - major
     - Each preamble is measured against the expected starts with every
       move that has been decided but not yet made at a frame start, and
       only a move decided between its detection and its decode is taken
       off the stored error. The timing-miss check uses the same distance.
       A frame's preamble window and deadlines start from the expected
       start with the waiting moves in, and shift with each move decided
       while the frame is open. The specification's Preambles in tracking
       states the expected start and the error.
     - ``unit_sync``: ``lock_after_start_1k`` (the seed's move of -5 waits
       while the next preamble is measured, and the windows must move by -5
       in all), ``lock_after_start_1k_tight`` (TRACK.TOLERANCE 4, no timing
       miss) and ``late_decode_1k_jumps`` (one symbol a frame with late
       decodes and two jumps of 3, the second preamble inside its window
       only with the waiting move) fail before the fix, and
       ``late_decode_1k`` (a waiting move made between the next preamble's
       detection and its decode) passes before and after it;
       ``top_arrival_1k_mid_s49`` (every preamble detected 1 sample late and
       the timing 3 samples early at lock) fails before the fix with
       windows 4 samples after the first path, and ``top_arrival_1k`` and
       ``_late`` pass before and after it
   * - DR-74
     - The core runs, and a CP or TR list read, the integer search's CP read
       or sig's distance read meets a firmware write to an unused entry of
       the same table. rst_n falls shortly before the clock edge that takes
       the write. The table RAMs' enables and address selects still came
       from csr's table request and from arbitration, list and search flops
       that rst_n clears at once, so the write enable could fall or rise
       while the address turned between the table's and the data path's.
       Zero-delay simulation cannot show it.
     - major
     - Every flop whose output reaches a table RAM input takes rst_n at a
       clock edge: csr's table request and write bit, the table arbitration
       in pmap and sig, pmap's list prefetch with its clear and lengths,
       trk's search control, and sig's state and distance counter. No table
       RAM input moves between the fall of rst_n and the next edge. The
       other RAMs hold nothing across rst_n. New checker
       ``a_port_held_at_reset`` on the CP, TR and signature RAMs and the
       carrier-map flops.
     - ``unit_pmap`` (a CP list, TR list and search read each taken while
       the write waits); ``unit_sig`` (the distance pass against a waiting
       signature write, a signature write taken while the pass waits, and a
       carrier-map write); each drops rst_n 2 ns before the edge and reads
       back every entry. ``unit_trk`` (the search's table-port outputs held
       from the fall of rst_n to the edge); ``regs_large`` and
       ``regs_small`` (DR-70's cut writes under the checker). The checker
       fails ``unit_pmap``, ``unit_sig`` and ``regs_large`` before the
       mend, and the hold check fails ``unit_trk``
   * - DR-75
     - 8K, GI 1/128, two symbols a frame (a P2 symbol boosted 2.5, then a
       data symbol), flat, 30 dB. A region gave a symbol peak only if its
       largest magnitude also passed 0.81 of the half energy averaged over
       N/2 samples. Behind the stronger P2 symbol that average still held
       its energy, so the data symbol's plateau gave no peak, no frame voted
       and the core stayed in GUARD. With the plateau back, the period
       across the preamble (the guard plus 2,048 samples) voted for the
       entry of 2,048 at 8K and on some draws won. The same at 16K with two
       P2 symbols adopted the guard a frame late.
     - major
     - The level is taken from each sample above the region threshold
       (0.81 of that sample's own half energy plus the floor), so a symbol
       gives its plateau however much weaker it is than the one before it,
       and near-silent input still gives none. From 8K on a distance with a
       preamble decode between its plateaus gives no vote.
     - ``unit_gi`` (``weak_after_strong_2k``, ``weak_after_strong_8k``);
       ``top_guard_power_8k_a_s4`` and ``_16k_b_s19`` (the guard at the
       decode that the order allows); ``top_guard_power_8k_a_s3`` adopts the
       entry of 2,048 before the mend and the right entry three frames late
       after it (a known issue); the
       ``top_reject_*`` tests (noise, zeros and level steps give no other
       guard) pass before and after it
   * - DR-76
     - 1K, GI 1/128, PRE_LEN Lc 112, 30 dB, flat, in tracking. The slow
       forgetting started only at a crossing that followed 1,024 steps at
       or below the threshold with the longer branch over its share at that
       step. The metric crossed, fell back by a few LSB and crossed again,
       each dip restarted the quiet count, the mean forgot at the full rate
       and overtook the metric before the C branch passed its share, and
       the preamble was never detected (about one preamble in 300 at Lc
       112, now and then at other splits and after noise).
     - major
     - The quiet count holds at 1,024 until the slow forgetting starts, at
       the first step with the metric over the threshold and the longer
       branch over its share. The next start needs another 1,024 steps at or
       below the threshold, and a checker asserts that a slow window is never
       restarted before it ends.
     - ``unit_pre`` (``pre_dither_first``, ``pre_dither_track`` at Lc 112,
       ``pre_dither_silence`` at Lc 64 after noise alone);
       ``top_prelen_miss_112_s39`` and ``_s61``
