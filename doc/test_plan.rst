Test plan
=========

Every test below is in ``dv/tests.list`` and runs in Verilator and in the
simulator under ``make test``. Expected values come from the specification,
the real-arithmetic model in ``dv/top`` or NumPy, never from the RTL. A test
prints ``TEST PASSED`` only when every check ran and passed, and each has a
cycle watchdog. At the top level the watchdog also checks, at the end, that
the output running in the last tracking has reached the last symbol before
the closing frame, so a core that stops its output and leaves the bench to
end on a quiet output fails as a hang. Runs that allow and count drops leave
that symbol to the drop count check.

Every run starts the design from random register and memory values drawn
from the run's seed. Verilator builds with unique X initialization and runs
with a random reset of every variable that has no initial value. The
simulator runs the design module of the bench (the unit, or ``dln_top``) in
two states from random values, and the bench itself in four. The benches
drive their own variables from set values and assert the reset with an edge
after time 0, so an asynchronous reset acts at once, as it does in silicon.
A register that the reset leaves unset then shows as a wrong or unknown
output. Inside the core the reset passes a synchronizer, whose output can
start low with no edge, so there the reset acts on the first clock edge, and
the checkers of the outputs in reset leave that edge out, as the APB checker
does.

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``unit_cordic``
     - Rotation and vectoring against real arithmetic over random vectors
   * - ``unit_fe``
     - Derotation of every input sample and resampling at plus and minus
       50 ppm against the tones' own interpolation (MER), with the tones
       around the carrier offset that the word removes, among them 129
       carriers at 8K, whose band edge lies past the passband before the
       derotation. Every output of every segment against the branch
       coefficients' interpolation, in real arithmetic, of the input samples
       derotated with the words of their own input time and the gain of
       5/16: within 1.25 of it and none on a rail. Two word updates in
       tracking at named outputs ``m``, with the rate from ``m`` and the
       other words from input ``floor(t_m) + 1``: every output up to
       ``m - 8`` matches the old words alone and every one from ``m + 8``
       the new alone, a change one input early or late misses some outputs,
       and words changed after the name wait for the next; a reset in mid-stream
       with a sample in the first cycle after it; input within the rate rule
       (two runs of 4 at every spacing from 5 to 12 cycles, with and without
       a ninth sample, random legal bursts, and the same runs at the largest
       rate word so that its extra output falls on every launch) with no
       drop; FIFO overflow, each drop flagged 9 cycles after its sample.
       Headroom: full-scale corners in
       patterns that meet the interpolator's largest tap sum, at eight rates
       and frequency words that sweep the delay and turn through every phase;
       the largest expected part above 1,800
   * - ``unit_pre``
     - Detection index and coarse offset on noisy preambles, capture
       contents, busy captures, a plateau echo with one detection, resets in
       mid-capture, a preamble after a wrap of the sample index, short
       bursts over the threshold between preambles that report nothing,
       every preamble of fourteen splits from Lc 64 to 960 at 30 dB, twelve
       preambles of 1K frames with a cyclic prefix at Lc 97 and 913 (DR-67),
       and data after silence that reports nothing at three splits, and
       preambles at Lc 112 and 64 whose metric crosses the threshold and
       falls back before the longer branch passes its share, after data,
       in tracking and after noise alone, each reported once within 3
       samples before to 2 after its start (DR-76)
   * - ``unit_sig``
     - S1, S2, distances, integer offset to plus and minus 32, size mapping,
       weak decodes and ties, the decode bound of the specification from the
       capture with the measured preamble transform, table access under load
   * - ``unit_gi``
     - Guard detection for several list entries, symbol count with rounding,
       adoption order and the reset rules, 32K frames of two symbols whose
       periods across the preambles stay out of the estimates, a 32K
       guard of 2,432 samples measured with the receiver clock 30 ppm slow,
       the 32K guard of 256 samples with the clock 50 ppm slow and fast, on
       a flat channel and on the long echo (DR-34), with the fraction plus
       the clock term against the true offset and the centroid against a
       NumPy sum over the same samples, and the long echo with a guard of
       2,432 samples at the front end's level, whose symbol peaks must lie
       within 16 samples of the middle of their range (DR-42), and 16K
       frames of one symbol at 50 ppm, whose periods all span a preamble
       and must give no vote, followed by frames of four symbols that take
       the guard (DR-37), and 1K frames with a guard of 8 samples whose
       preambles hold regions that match their copies a symbol later, one
       off the symbol period and two on the place of the missing symbol,
       each reported as a symbol peak and none moving the fraction, and
       frames whose symbols follow ones 3 and 10 times stronger at 2K and 8K
       with the window equal to the guard, where every weaker symbol must
       give a symbol peak within the peak tolerance (DR-75)
   * - ``unit_sync``
     - Window positions against the true symbol starts, lock, descriptors,
       the size-change and timing-miss ends of tracking, false detections
       in tracking (decoded weak or finding the banks busy) that end nothing,
       rate estimates, a rate of 0 from jittered peaks and from preamble
       starts 9 samples late in the first two frames with no clock offset
       (``clock_echo_zero``), the warm mark on
       the windows in TRACK before the first output frame, whole warm frames
       (TRACK[23:20]) at 1K with a missing and a busy preamble among them and
       at 4K ended by a timing miss, and the first preamble in tracking as an
       arrival block of its own. In ``held_overlap`` a
       frame without its preamble is confirmed at its miss deadline after
       the next frame has started (two symbols a frame at 1K and a tracking
       tolerance just short of overlapping windows), so two frames are held
       at once and the test checks that it saw them. Every window read out,
       warm or not, is tagged in its bank, and a warm frame's adoption that
       waits for its bank leaves its earlier warm windows unread
       (``warm_bank_busy_1k``). At 1K, GI 1/128, a false detection 40
       samples early on every frame, decoded weak with the real preamble
       busy, moves no window (``false_early_1k``, DR-23). A preamble 3,000
       samples early, decoded strong (``early_1k``) or weak
       (``far_false_1k``), and the late and false peaks: the windows behind
       it completed before its report are taken back by their slots' cancel
       bits, the later ones held until its decode, and discarded when
       tracking ends (DR-30). Every window must take a slot that is not in
       flight, and the slot checker is bound (DR-57).
       ``backoff_write`` and ``backoff_write_down`` write SYNC.BACKOFF in
       mid-window in TRACK at 8K
       (0 to 48, 96 to 8): each window must land on the timing less its own
       offset and carry that offset in its descriptor (DR-25).
       ``backoff_write_named`` and ``backoff_write_named_down`` write it 32
       samples before a window ends, after the gap behind it was named, and
       the window after next must be the first to take it. In every scenario
       each gap between two filled windows in tracking must be named once, at
       the sample 64 before the earlier window ends, with its middle
       ``e + floor(L / 2)`` (DR-58). LOCK must
       be set exactly while the state is OFFSET or TRACK, checked at every
       change of either (DR-54). Every frame start is counted for CNT_FRAMES
       at most once, in TRACK only, within a few samples of the sample at
       which it is confirmed, and every frame released without the search
       is counted exactly once (DR-68). In ``reset_loss`` a strong decode
       of an unmapped size reaches the unit in TRACK one cycle before a
       one-cycle software reset, and in ``reset_loss_enable`` one cycle
       before a reset held for 6 cycles, as ENABLE cleared holds it. Its loss
       of lock falls in the cycle of the reset, so LOCK_LOST must stay clear
       and LOCK_CAUSE must read as before the reset (DR-71). In
       ``lock_after_start_1k`` symbol peaks 6 samples late leave the grid 5
       samples late at lock, which comes just after a frame start, so the
       seed's move waits for the next frame start while that frame's
       preamble is measured. The bench takes the grid's offset from the
       distance detector's halving rule, and the windows must move by -5 in
       all. ``lock_after_start_1k_tight`` repeats it with TRACK.TOLERANCE 4,
       which must end nothing. ``late_decode_1k`` and
       ``late_decode_1k_jumps`` decode 1,200 samples after the peak with one
       symbol a frame, so each move is made after the next preamble is
       detected, and the second jump's preamble is inside its window only
       with the waiting move (DR-73). Each scenario
       starts with a software reset while the unit still works on the last
       scenario's stream, ``timing_miss`` with ``rst_n`` instead, and the
       stream starts again at once
   * - ``unit_fft``
     - 64 to 32K points against NumPy (16K and 32K on full-scale and
       low-level random input, written at start-up by the vector script),
       SQNR and the worst bin against the error's spread, radix-2 pass,
       block floating point, preamble transform, fill, swap and abort, the
       delay-line port with its data zero outside read results, held symbols
       under the miss hold and its discard, and symbols taken back before
       their readout (made unread, untagged once unless held) and after it
       (readout aborted without a drop), each by its slot's cancel bit and
       releasing its slot once, and every descriptor field but the
       exponent carried from fill to work buffer. A software reset during a
       transform and with the work buffer offered clears both, one with a
       delay-line read in flight drops it, and a write in the first cycle
       after the reset is read back at once; after ``rst_n`` the accesses
       start in the first cycle too. A software reset over a held symbol
       (transformed, in its transform, or with ENABLE cleared for 200
       cycles) is followed by no tag, untag, slot release or drop, and the
       next held symbol is tagged once. Fill strobes after tracking has ended
       write nothing
   * - ``unit_fft_prelevel``
     - The preamble transform of low-level inputs against a direct DFT,
       within the grid of the smallest exponent that holds the spectrum
   * - ``unit_pmap``
     - Carrier typing against a model of the spec's rules, backpressure,
       aborts, count mismatch, table access under load, the late-readout
       check at the fill sample the specification gives (DR-14), the
       mark on the first symbol streamed after a P2 symbol dropped unread,
       and warm symbols read out whole, taken back or mismatched without a
       drop or a count error; a symbol taken back before and after its extra
       data cell, whose bank use ends here once and not at all (DR-57); no carrier, or no cell programmed for the
       symbol's kind, refused with CFG_ERR bit 0 (DR-48). Every streamed cell is checked against the
       readout turn computed in real arithmetic from its bin and the
       descriptor's window offset (within 2 LSB), with random offsets and
       sizes and a directed run at 1K, 8K (K0 = 688) and 32K whose offset
       changes from symbol to symbol (DR-31). A symbol with fewer carriers
       than the one before (the band narrowed by 24 and by 64 carriers, and
       two edge pilots with one cell programmed) is not found late at the
       start of a fill, and the two-carrier one is a count mismatch. A symbol
       refused for its pilot spacing while the swap brings a symbol of the
       other bank, with the swap's abort in the check cycle (a drop with no
       refusal) and one cycle later (a refusal with nothing left to drop),
       and a symbol dropped at its swap after exactly one extra data cell
       (a drop of its programmed cells), each ending the use of its own bank
       once (DR-72)
   * - ``unit_chest``
     - Equalized cells and CSI against a real-arithmetic model on a flat and
       a two-tap channel, grid hold, exponent changes, aborts; the time
       filter's step response with exponent changes under it, its
       re-initialization by P2 symbols and by symbols taken back, the
       Catmull-Rom kernel and the band edges against double precision, all
       four estimator combinations at 30 dB SNR, and data symbols on a new
       channel after a P2 symbol dropped unread (with a new pilot offset) or
       taken back, in hold and in the time filter; deep notches at exponents
       that change from symbol to symbol, with cells and CSI against the
       design's own estimate and that estimate against the model within the
       stored resolution and with no mean offset; cubic interpolation at
       pilot periods of 48 and 64 with no usable phase, where evenly spaced
       anchors have their next anchor more than 64 carriers on (DR-43);
       either reset in mid-symbol, with the next frame's first carrier
       offered in the first cycle after the reset ends; P2 symbols with no
       data cell, each ended by one empty beat (DR-49); a refused symbol
       releases its slot once, at its last beat (DR-57)
   * - ``unit_trk``
     - Additive word updates and the integer search at 1K to 32K, within
       two symbols wherever the specification's list-length rule holds, and
       on the twelve-tap channel at 1K, 8K and 32K with offsets across the
       full range and window advances from 4 to 288 samples, given only in
       the searched buffer's descriptor (DR-32); each
       loop's step for one pair against real arithmetic on the taps; skipped
       pairs (DR-9, DR-15); the MER of a block; the MER loss count (DR-13);
       pairs held back by their quarter ratio (noise alone, loss threshold)
       and a pair taken with a phase slope alone; warm pairs at 32K with
       1.49 samples of drift a symbol that move only the rate word and leave
       the loss count, and the same pairs after the warm frames (DR-24,
       DR-33); CP lists with no usable pair (DR-26); the guard fraction's
       clock term in either order of its estimates (DR-34); closed loops in
       real symbol periods at 1K, 2K with a carrier ramp, and 32K at 45 ppm
       (DR-6). Either reset in mid-search clears the words and the search,
       and the next search works; estimates in the first cycle after a
       software reset add to words of 0;
       an 8K loop settled from a small offset whose mean frequency
       error stays within a quarter of the standing error that truncating
       gains would leave (DR-45)
   * - ``unit_fdi``
     - Output order against a model of the spec's generator in both modes,
       frames at full rate with Nr 12 to 15, maximal-length taps and random
       permutations against about 700 cells and against 1 to 4, each symbol
       out within the spec's bound on its beats,
       flush, count mismatch (DR-3), aborts, backpressure, software reset,
       symbols abandoned after a late readout taken at full rate under a
       stalled output (DR-14) and with the output moving again at the late
       report, and warm symbols taken at full rate under a
       stalled output with no output or drop, each ending its bank's use at
       its last carrier, the one taken back at pmap instead (DR-29); either
       reset in mid-stream, with the next frame's first beat offered in the
       first cycle after the reset ends (a beat already offered stays offered
       across the software reset and is cleared by ``rst_n``); a symbol with
       no data cell, counted as a mismatch, and one abandoned after a late
       readout, whose empty beat ends the discard (DR-49); a take-back while
       its symbol's write is stalled (DR-50), and one while its short symbol
       waits whole in front of the input behind a stalled read pass (DR-51);
       a symbol taken back and then dropped with a late readout, counted as
       no drop (DR-51); a take-back discarded upstream followed at once by
       the same index and bank, four take-backs set in one cycle, and a
       take-back between the next symbol's settings and the exchange
       (DR-56). The bench stands in for sync's table of symbols in flight
       and checks that fdi releases every slot once, at the pass that outputs
       the symbol's first cell or at the symbol's end; symbols refused for
       their interleaver settings whose readout pmap aborts after some cells
       or before the first, which end their bank's use only with pmap's drop,
       one with an extra cell, which ends it at that cell, and one whose own
       readout is found late while it is discarded, which ends it once
       (DR-52); a symbol with extra data cells whose readout pmap then aborts,
       written under a stalled output and dropped with the next one by a
       late readout before fdi reaches its extra cell, in both modes. It
       ends once, at that cell, and counts one drop of its programmed cells,
       or none when taken back, and the symbols before and after it come out
       whole (DR-72); ``ch_ready`` low in every cycle that ``rst_n`` is low
   * - ``unit_csr``, ``csr_small``
     - Every register, byte strobes, W1C against events, counters, tables
       through a delayed port, banks and their use counts (a symbol made
       unread by fft ends its count once), resets, CFG_ERR bit 6 and
       LOCK_CAUSE 5 (DR-26). STATE is read in every cycle around a loss of
       lock and around a strong decode of another size in TRACK, and every
       read must give the whole word of TRACK or that of GUARD after the
       controller's reset rules (DR-69)

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``regs_large``, ``regs_small``
     - Reset values, registers, tables, interrupt, the reset window, both
       resets in mid-traffic. ``rst_n`` falls in the cycle of a write to
       each table: the table RAM's address and data must stay as they were
       after the last clock edge, and every register and table entry is
       read back afterwards (DR-70)
   * - ``top_model``
     - The reference model alone, with planted faults that the scoreboard
       must catch, a symbol cut by a software reset while its beats are
       held for matching by content, and the four estimator combinations
       (below). A noiseless draw on an echo channel must give pilot estimates equal to the true
       channel only when its delay spread fits in ``G - W``, the condition
       of the specification's FFT window section
   * - ``top_e2e_1k``, ``top_e2e_2k``, ``top_e2e_1k_small``
     - The chain end to end on a flat channel, every cell compared, MER
       within 0.5 dB of the reference receiver
   * - ``top_e2e_4k`` to ``top_e2e_32k``, ``top_e2e_4k_small``,
       ``top_e2e_8k_small``
     - The chain at 4K to 32K on a flat channel, six frames, MER within
       0.5 dB, every symbol from the end of its window to its last carrier
       at fdi within one symbol period
   * - ``top_e2e_8k_ext``, ``top_e2e_16k_ext``, ``top_e2e_32k_ext``
     - Extended carriers with Ksp of 6 and an integer offset of nearly 32
       preamble carriers, the edge of the preamble search
   * - ``top_e2e_32k_gi128``
     - 32K at the shortest guard, 1/128, where a symbol period is 231,168
       cycles (requirement 3(d))
   * - ``top_random``
     - Random size, guard, pilot pattern, tables, offsets, channel and
       backpressure
   * - ``top_backpressure_drop``
     - Drops of whole symbols under long backpressure (DR-7), counters
   * - ``top_count_extra``, ``top_count_short``
     - A symbol with one data cell too many or too few (DR-3)
   * - ``top_cfg_empty``
     - 1K, tracking, three pairs of frames with banked values that leave a
       symbol no data cell, each pair followed by the good values: no
       carrier and no data cell programmed are refused with CFG_ERR bit 0
       and give no cell and no drop, and two carriers that are both pilots
       give a count mismatch of every symbol, counted exactly. No cell of
       these frames may be output, and every symbol of the good frames
       after them is output right (DR-48, DR-49)
   * - ``top_bank_switch``
     - A register change at a frame boundary with the last symbol in flight
       (DR-1)
   * - ``top_size_change``
     - A preamble that changes the FFT size in tracking
   * - ``top_unmapped_size``
     - A strong decode of an unmapped size in tracking (DR-2)
   * - ``top_hw_reset``, ``top_sw_reset``, ``top_disable``
     - Each reset alone in mid-traffic, with an APB access and an input
       sample in the first cycle after it ends: after ``rst_n`` rises (the
       sample finds the core disabled and is not counted), after the software
       reset's write, and after the write that sets ENABLE again. PRE_INDEX
       is then checked against the preambles sent, counted from that sample
   * - ``top_mer_8k_*``, ``top_mer_32k_*``
     - Requirement 3(b): MER within 0.5 dB of the reference receiver at
       30 dB SNR on the flat, long-echo and twelve-tap channels, two seeds
       each, and the reference receiver's own MER checked (below)
   * - ``top_mer_loops_8k_*``, ``top_mer_loops_32k_*``
     - Requirement 3(b) at 8K and 32K with the tracking loops on at the
       recommended TRK value, as firmware runs them (below)
   * - ``top_guard_8k_twelve``, ``top_guard_8k_long``
     - Guard detection and lock on the two profiles at 8K with guards of 64
       and 608 samples
   * - ``top_ext_8k``
     - Extended carriers at 8K with the carrier offset at the edge of the
       preamble search range
   * - ``top_dr2_small_16k``
     - The small build tracking 8K meets 16K frames of the same length
       (DR-2)
   * - ``top_random_s2`` .. ``top_random_s5``, ``top_random_small_s6`` ..
       ``top_random_small_s9``
     - ``top_random`` on more seeds, up to 8K on each build (other seeds on
       the small build, because a cap of 8K draws the same plan on both)
   * - ``top_random_s103``
     - A seed of the sweep (Random test) whose STATE poll caught LOCK one
       cycle before OFFSET (DR-54)
   * - ``top_random_s113``, ``top_random_1k_twelve_s301``
     - Seeds of the sweep at 1K on the twelve-tap channel whose windows
       started after the first path with the old advance of 4 samples
       (DR-53). They stay known failures on CSI values alone: the reference
       receiver takes its timing at the first path, where the core's timing
       lies 5 to 14 samples later
   * - ``top_random_size_change_s513``, ``top_random_swreset_stall_s419``,
       ``top_random_cfo_edge_1k_small_s505``, ``top_random_stall_1k_s424``
     - Passing seeds of the sweep for what no other test covers: a size change
       in tracking with the loops on (8K to 4K, twelve taps, stalls), a
       software reset in mid-traffic under stalls that drop symbols (8K, long
       echo), the carrier offset at the edge of the preamble search at 1K
       (31.66 preamble carriers), and stalls of up to 10 symbol periods at 1K
       with GI 1/128 (15 symbols dropped)
   * - ``top_random_2k_twelve_small_s2010``
     - 2K, GI 1/16, twelve taps at 28.8 ppm on the small build: the window
       advance of DR-53 at 2K (2 to 5 dB under the reference receiver and
       wrong cells before it)
   * - ``top_random_swreset_1k_twelve_s2024``,
       ``top_random_swreset_stall_2k_small_s2022``
     - Seeds of the second sweep that fail, kept as known failures: CSI
       above its bound on the P2 symbols at 1K on the twelve taps, and a fault of the
       testbench with a software reset drawn inside an output symbol under
       ``+STALL_SYMS``
   * - ``top_random_swreset_long_2k_s2007``,
       ``top_random_stall_2k_twelve_s2003``,
       ``top_random_size_change_stall_s2027``,
       ``top_random_cfo_edge_stall_2k_twelve_s2032``
     - Passing seeds of the second sweep for what no other test covers: a
       software reset inside an output symbol on the long echo at 2K with
       10 warm frames, stalls that drop symbols on the twelve taps at 2K
       (6 dropped, 27.6 ppm), a size change from 4K to 1K under stalls that
       drop symbols (13 dropped), and the offset at the edge of the preamble
       search on the twelve taps at 2K under stalls that drop symbols
   * - ``top_random_swreset_stall_s2004``
     - A software reset at 1K on the small build under stalls, taken after
       91 cells of a symbol with no beat offered, so the scoreboard holds part
       of a symbol across the reset (DR-55)
   * - ``top_burst_pairs``
     - 1K with the input sent as pairs of 4-sample bursts after 70 idle
       cycles, the second burst 5 to 12 cycles after the first, then samples
       8 cycles apart. CNT_IN_OVF is read after every pair and must stay 0,
       and every cell is compared. The driver checks every send against the
       sample rule (at most 9 samples in any 64 cycles, at most 4 in
       consecutive cycles), and the whole plan is checked before it is sent
   * - ``top_burst_random``
     - 1K with the input sent as bursts of 1 to 4 samples, each as early as
       the sample rule allows after a random pause: no sample dropped
   * - ``top_prelen_64`` .. ``top_prelen_960``, ``top_prelen_2k_277``
     - PRE_LEN written before ENABLE with Lc of 64, 97, 155, 208, 277, 306,
       433, 524, 542, 652, 659, 913 and 960 and Lb the rest of 1,024, PRE_THR at reset, 4,500 samples or more of noise, then 1K
       frames (2K with Lc 277) at 30 dB: every preamble sent is decoded at
       its start, and the output is checked as in ``top_e2e_1k``
   * - ``top_split_2k_64``, ``top_split_2k_960``
     - 2K frames at 30 dB with PRE_LEN's Lc at the two ends of its range, 64
       and 960, Lb the rest of 1,024. Every preamble whose decode is due
       before the input ends is decoded strong within 32 samples of its
       start, with the S1, S2 and size sent and the integer offset that
       the frequency word leaves (PRE_INDEX, SIG_RESULT and SIG_OFFSET read
       after every change of PRE_INDEX, FREQ_WORD a poll before it).
       STATE goes from SEARCH through GUARD, FRAME, SYNC and OFFSET to TRACK
       once and stays there, the counters end as in ``top_e2e_1k``, and
       every cell is compared
   * - ``top_split_silence_97``, ``top_split_silence_913``
     - The same checks on 1K frames with Lc 97 and 913, the input all zeros
       from before ENABLE until 20,000 samples after it. Once armed, a
       preamble is detected whatever precedes it, silence included
   * - ``top_split_gap_97``, ``top_split_gap_913``, ``top_split_gap_542``
     - 1K frames with Lc 97 and 913, and 542 as the control, and 30,000
       samples of zeros between frames 4 and 5 (frames count from 0), the
       core in TRACK when the gap starts. The core confirms the frame starts
       that it expects in the gap without a preamble (CNT_PRE_MISS) and may
       output their windows. These, and a window behind the preamble after
       the gap that escapes its take-back, match no symbol sent, so each is
       taken whole and only its fields are checked. The preamble of frame 5
       is a timing miss (LOCK_CAUSE 1, one loss of lock), no symbol of
       frame 5 is output, and the core acquires again from GUARD to TRACK.
       Every preamble is decoded and every other cell compared
   * - ``top_split_10db_208``, ``top_split_10db_833``
     - 200 1K frames at 10 dB SNR with Lc 208 and 833. At least 99 % of
       the preambles due are decoded as in ``top_split_2k_64``. This extends
       requirement 3(c), which the acquisition runs show at the reset split,
       to uneven splits in tracking. Each preamble not decoded may add one to
       CNT_WEAK, CNT_PRE_BUSY or CNT_PRE_MISS. The state sequence and the
       cells are checked as above
   * - ``top_frame_count``
     - 1K, GI 1/32, six symbols a frame, the input stopping 64 samples after
       the last frame. CNT_FRAMES, read every 300 cycles, steps once per
       frame start in TRACK, no earlier than Lc samples after the preamble
       starts (no preamble can be detected before its part A arrives) and no
       later than ``E + TRACK.TOLERANCE + 2048 + 640``, and the start whose
       window is still open at the end is not counted
   * - ``top_state_loss``
     - 1K, GI 1/32, six symbols a frame, the preamble of frame 5 sent 300
       samples late (a timing miss). STATE is read every other cycle, with
       the read's cycle parity changed every 32 reads, from before that
       preamble until SYNC, and every value read must be the one its state
       allows: in GUARD the size alone known, the initial guard entry and
       4,095 symbols
   * - ``top_held_swreset``, ``top_held_disable``
     - 1K, GI 1/32, six symbols a frame, tready high. A software reset
       (or ENABLE cleared for 200 cycles) 5, 100 and 330 input samples after
       a frame's P2 window is filled, while that symbol is held for its
       frame's verdict, each once the previous tracking has output five
       frames. The first access after the reset reads SEARCH (or IDLE)
       with nothing known, every frame of each later tracking is output
       whole, and CNT_DROP_SYM, CNT_DROP_CELL, OUT_DROP and CNT_LOCK_LOST
       do not move (DR-62)
   * - ``top_carrier_cut_s2``, ``top_carrier_cut_s4``
     - 1K, GI 1/32, six symbols a frame, tready high. From frame 6 every
       other frame has 24 to 60 fewer carriers, with K0 moved up by half of
       that, and CARRIERS, TABLES and CELLS are written 300 samples before
       each frame's expected start, 24 times. Every symbol is output whole,
       with no drop or count mismatch (DR-63)
   * - ``top_carrier_none``
     - 1K, two frames programmed with two carriers, both pilots, and one
       cell of each kind, then the good values again. CNT_MISMATCH,
       CNT_DROP_SYM and CNT_DROP_CELL each count exactly the twelve symbols
       of the two frames, and every symbol before and after them is output
       whole (DR-63)
   * - ``top_fdi_nr11_*`` .. ``top_fdi_nr15_*``
     - 1K, about 700 data cells, tready high, Nr of 11 to 15 with maximal
       taps and random permutations in both sequences, in place
       (``_inplace``) and drained (``_indep``, FDI.INDEPENDENT set), at
       GI 1/128 (``_g8``) and 1/32 (``_g32``). Every symbol is output whole,
       with no drop (DR-66)
   * - ``top_bank_extra``, ``top_bank_short``
     - 1K, GI 1/32, six symbols a frame, flat, 30 dB, tready high. Three
       register sets that differ in C and K0, pilot pattern, Dp2, PN,
       boosts, CSI shift and interleaver taps and permutations are written
       from frame 5 on, a different one for every frame, after the previous
       frame's last symbol. Frame 8 has CELLS one below (one above) the
       counts its symbols carry. Its six symbols are dropped, CNT_MISMATCH
       and CNT_DROP_SYM count exactly six and CNT_DROP_CELL their programmed
       counts, and every other frame is output whole with the cells of its
       own set
   * - ``top_bank_abort``
     - The same plan with tready low for two frame periods from the P2
       window of frame 8. CNT_DROP_SYM and CNT_DROP_CELL equal exactly the
       symbols that the scoreboard misses and their programmed counts, no
       cell of any frame is wrong, and every frame that starts after the
       stall is output whole
   * - ``top_bank_swreset``, ``top_bank_swreset_s2``, ``top_bank_enable``
     - The same sets changed for every frame from frame 1 on. A software
       reset (or ENABLE cleared for 200 cycles) 37 samples after the start
       of a frame and a tenth of a frame further on each time, ten times, in
       the frame after the first output frame of each tracking. Every symbol
       of each tracking received before the reset, less two symbol periods
       and 1,000 samples of output lag, is output whole, and nothing counts
       as a drop or a loss of lock
   * - ``top_bank_miss``, ``top_bank_miss_s6``
     - The plan of ``top_bank_extra`` without the mismatch, and silence in
       place of the preamble of frame 5, the first frame start in TRACK and
       the first with a set of its own. Tracking holds, CNT_PRE_MISS counts
       one, and every frame from the first output on is output whole
   * - ``top_bank_cut``
     - The same plan with frames 8 and 9 programmed with two carriers (both
       pilots), TABLES to match and no cell of either kind. Their twelve
       symbols are refused with CFG_ERR bit 0 and no cell, nothing counts as
       a drop or mismatch, and the frames before and after them are output
       whole
   * - ``top_silence_pre_s1``, ``top_silence_pre_s5``,
       ``top_silence_pre_112_s1``, ``top_silence_pre_112_s2``,
       ``top_silence_pre_112_s29``, ``top_silence_pre_quiet_112_s6``,
       ``top_silence_pre_97_s9``, ``top_silence_pre_913_s43``
     - 1K, GI 1/128, six symbols a frame, flat, 30 dB, one register set,
       and 2,048 zeros in place of the preamble of frame 5, the first frame
       start in TRACK. PRE_LEN is written with the core disabled, at its
       reset split or with Lc 112, 97 or 913 (``_112``, ``_97``, ``_913``).
       In ``_quiet`` the input itself is zero over those samples, noise
       included. No PRE_INDEX may lie more than 32 samples from a preamble
       sent, so none is reported on the symbols after the silence. Frame
       5's start is confirmed without a preamble (CNT_PRE_MISS one),
       tracking holds, CNT_WEAK stays 0, nothing counts as a drop and
       OUT_DROP stays clear, and every symbol of frame 5 and of the frames
       after it is output whole. The seeds other than ``_s1`` and
       ``_112_s2`` are draws on which a preamble was once reported 1,400 to
       2,100 samples into the silence
   * - ``top_reject_noise_low_1k``, ``top_reject_noise_high_1k``,
       ``top_reject_zeros_1k``, ``top_reject_quiet_1k``,
       ``top_reject_noise_high_2k``, ``top_reject_quiet_2k``
     - 1K GI 1/128, five symbols a frame, one P2 symbol, flat, 30 dB, at
       350 rms (2K at GI 1/32 for ``noise_high_2k`` and GI 1/128 for
       ``quiet_2k``). The 9,000 samples before frame 0 and four frame
       periods after it, where the guard is being measured, carry noise of
       11 rms (``noise_low``), 350 or 700 rms (``noise_high``), zeros, or
       zeros with noise of 1.5 rms (``quiet``) in place of the channel's
       noise. The checks below apply
   * - ``top_reject_step_up_1k``, ``top_reject_step_down_1k``,
       ``top_reject_step_up_2k``, ``top_reject_step_down_2k``,
       ``top_reject_step_down_late_2k``
     - The same frames with a gain step at the input in the middle of
       symbol 2 of frame 0: 70 to 700 rms and 2,500 to 250 rms at 1K GI
       1/128, 110 to 350 rms at 2K GI 1/128, and 1,400 to 250 rms at 2K
       GI 1/32, also in frame 2 (``_late``, in SYNC). The reference
       receiver takes the core's input, so the samples that clip do so for
       both. The checks below apply
   * - ``top_reject_boost_1k_g128``, ``top_reject_boost_1k_g32``,
       ``top_reject_boost_2k_g128``, ``top_reject_boost_2k_g32``,
       ``top_reject_boost_8k_g128``, ``top_reject_boost_8k_g32``,
       ``top_reject_long_8k``
     - P2 symbols sent at three times the power of the data symbols, with
       one to three P2 symbols a frame, at 1K, 2K and 8K with GI 1/128 and
       1/32, and at 8K with GI 1/4, whose adopted window of 2,048 samples
       takes the region threshold of 0.46. A lead of at least one frame
       carries noise at the frames' level. The checks below apply
   * - (checks of the ``top_reject_*`` tests)
     - STATE is read every 256 cycles. Every guard entry and symbol count
       read is the one sent. The size is adopted at the preamble of frame
       0. The guard is adopted at the preamble of frame 1 when at least
       three symbols of frame 0 end after the size adoption, since their two
       distances weigh 2, and otherwise at that of frame 2. The count is
       adopted at the preamble after the guard's, and LOCK rises within two
       frames of it. TRACK is entered once and holds to the end, GUARD_LEN
       is the guard sent, every symbol from the first output frame on is
       output whole, and the counters, cells and decisions are checked as
       in ``top_e2e_1k``
   * - ``top_prelen_miss_112_s39``, ``top_prelen_miss_112_s61``
     - 1K, GI 1/128, six symbols a frame, flat, 30 dB, no offset, one
       register set, and PRE_LEN written with the core disabled to Lc 112
       and Lb 912, PRE_THR at reset. The first of twelve frames starts at
       sample index 4,500 after noise (``prelen_miss_2k`` runs the same plan
       at 2K, ``+SILENCE`` puts zeros before the first preamble and
       ``+PRE_LC`` sets the split). Every preamble after the first gives a
       PRE_INDEX within 32 samples of its start, read with a strong decode of
       the signature and size sent and the integer offset that FREQ_WORD
       leaves, and CNT_PRE_MISS stays 0. The seeds are draws on which a
       preamble in TRACK was once not detected and its frame start was
       confirmed at the deadline (frame 8 of ``_s39``, frame 10 of ``_s61``)
   * - ``top_pre_jitter_1k_30db_s3``, ``top_pre_jitter_1k_10db_s3``,
       ``top_pre_jitter_4k_10db_s1``; in ``make test-long``
       ``top_pre_jitter_4k_twelve_s1``, ``top_pre_jitter_4k_long_s1``
     - 300 preambles in frames of two symbols, flat channel at 30 or 10 dB
       (1K GI 1/32, 4K GI 1/8), and the twelve-tap and long-echo profiles at
       30 dB (4K). Every preamble start read through PRE_INDEX, taken from
       a software reset that an input sample meets in its first cycle, is
       compared with the first path sent, and must lie within the
       specification's jitter for that channel (5 before to 6 after on the
       flat channel, 0 to 23 after on the twelve taps, 2 before to 24 after
       on the long echo). Every preamble must be seen, or 99 % at 10 dB. The
       run prints the histogram. In ``make test-long`` eleven more runs
       (``top_pre_jitter_1k_*`` and ``_4k_*`` named by size, SNR, Lc and
       seed) cover splits from Lc 64 to 960 at 10, 20 and 30 dB and with no
       noise, each a draw whose starts reached 4 or 5 samples off. With no
       noise the reference receiver reaches about 58 dB against the core's
       fixed-point floor of about 42 dB, so those runs fail the 0.5 dB MER
       bounds and are listed for them
   * - ``top_pre_jitter_1k_20db_97_s2030``,
       ``top_pre_jitter_1k_20db_64_s2085``,
       ``top_pre_jitter_1k_20db_64_s2085_g128``,
       ``top_pre_jitter_1k_none_97_s1002``,
       ``top_pre_jitter_1k_none_960_s1014``; in ``make test-long`` the same
       with 300 preambles (``_300``)
     - The plan of ``top_pre_jitter_1k_30db_s3`` at 1K with PRE_LEN at Lc
       97, 64 or 960, at 20 dB or with no noise, and GI 1/128, 1/32 or 1/8.
       Each seed is a draw on which a preamble was once never detected
       (CNT_PRE_MISS counted it), at frame 14, 48, 8, 21 and 111 in that
       order. The runs in CI stop just past that frame, and every preamble
       must be seen. The runs with no noise also fail the MER bounds, as
       above, because the test has no switch that leaves them out
   * - ``top_guard_power_8k_a_s3``, ``top_guard_power_8k_a_s4``,
       ``top_guard_power_8k_a_s7``, ``top_guard_power_16k_b_s19``,
       ``top_guard_power_draw_*``
     - Frames whose P2 symbols carry two to three times the power of the
       data symbol after them (Dp2 2, P2 boost 1.5 to 2.5, the other boosts
       1.2 to 2.5), flat, 30 dB, SYNC.LOCK_COUNT 2. ``_a`` is 8K, GI 1/128,
       two symbols a frame with one P2 symbol and boost 2.5, ten frames
       after 4,500 samples of noise (an adoption at the latest decode
       allowed still leaves one whole frame to output). ``_b`` is 16K, GI 1/128, three symbols
       with two P2 symbols and boost 2.05, five frames, the integer search
       off. The draws take the size (1K to 16K), GI 1/128 or 1/32, NP2 (1
       to 3) and the boosts from the seed. From the frame whose decode
       adopted the size, the test counts the plateau distances inside the
       frames that surely end before each later decode, and the guard must
       be adopted at the first decode with two of them, or no earlier than
       the first that can follow two (below 16K up to two frames later,
       since distances across a preamble vote for another entry). The
       count must follow at the next decode, LOCK at the LOCK_COUNT-th
       symbol peak after it or the next one, and TRACK within the search's
       two symbols. ``_b`` must adopt at frame 2's decode and enter TRACK
       in frame 3. Every cell of the frames after lock is checked as in
       ``top_e2e_8k``. On the seeds listed a data-symbol plateau of about
       0.97 correlation gave no estimate: ``_a_s4`` stayed in GUARD,
       ``_a_s7`` and ``_b_s19`` adopted late, and ``_a_s3`` adopted the
       entry of 2,048 samples that the distances across the preambles give

Reference receiver on the core's decisions
------------------------------------------

The per-cell, CSI and per-symbol bounds measure the fixed-point arithmetic,
so the reference receiver behind them takes the core's own decisions. A
monitor bound in the top-level benches (``dv/top/dln_tb_decisions.sv``)
records every window that sync fills (its first front-end sample, found from
the fill data, and the descriptor's symbol index, P2 bit, size and ``W``),
every ``sync_fe_update`` with the update sample that sync names
(``sync_fe_sample``) and the words that trk offers the front end in that
cycle, the words in force when tracking starts, and the input sample
that the core counts as 0 after a reset, a software reset or the setting of
ENABLE. At each window the reference replays the words from the core's
12-bit input in real arithmetic: the phase accumulator and the resampler's
input time are carried in the specification's units, and each update takes
effect from the input sample that the specification names from the window
positions (Offsets and the words sent to the front end), never from the
sample where the core applied it. The window's samples are interpolated with
the model's own windowed sinc, transformed, turned back by the descriptor's
``W`` and equalized as before. A window that is transformed and never read
out (discarded and not warm) leaves the reference's channel estimate alone.

The bounds then hold for every output symbol, before the settling point
too:

- every cell and every CSI value against the reference receiver on the
  same window;
- every output symbol's MER within the run's margin of that reference
  (0.5 dB in the 3(b) runs), the loops-on runs included;
- requirement 3(b) unchanged: the whole stretch's MER against the reference
  receiver on the true timing and the true offsets, within 0.5 dB.

The decisions are checked on their own against the truth:

- the symbol timing of every window whose cells are output (its first
  sample plus ``W``, mapped to input time by the replayed rate) against the
  first path of the channel, within the bound of the specification's FFT
  window section;
- every gap between two filled windows of a tracking: exactly one update
  must be named for it, and its ``sync_fe_sample`` must equal the gap's
  update sample ``m = e + floor(L / 2)`` (modulo 2^16) computed from the two
  windows' first samples and sizes (FFT window). The reference replays the
  update's words from that ``m``, the rate word from output ``m`` and the
  frequency and phase words from input sample ``floor(t_m) + 1``. A gap
  after a window that was not filled is not checked, and the reference
  then takes the grid's previous position with the same ``W`` and no move;
- the front end's own samples of every window against the replayed ones,
  at 40 dB or better (the resampler and derotator's figure in Cell output),
  with the common phase left by acquisition measured on the first window of
  each tracking and held for the rest of it, so that a word applied at
  another sample shows as a step between windows;
- the error power of the first and of the last 16 samples of every window
  against the window's mean, at most six times it, because a word that
  reaches into a window shows at its edge first. An edge is not compared
  where the gap next to it is under 20 samples, since the specification
  lets the change reach the window there. The front end's own error is not
  white, and its 16-sample means reached 3.2 times the mean in the runs
  made; six times catches a step of about 0.013 rad where the front end is
  at 45 dB;
- from the settling point (60 pairs after TRACK starts, and two symbol
  periods for the last update), the words taken at every update against the
  channel's offsets, RMS within the specification's tracking accuracy on the
  flat channel at 30 dB, and reported on the profiles. Runs with a carrier
  drift, a jump, a fade or a loss of lock check their words in their own
  way.

The gate-level bench has no monitor, and there the bounds fall back to the
reference receiver on the true timing and offsets.

A symbol that misses its MER bound is reported with the share of its extra
error that the cells more than 25 dB under the symbol's mean ``|H|^2``
carry, and its MER without them.

We reran the listed misses in the simulator with the reference on the
decisions:

- The CSI and cell misses of ``top_random_1k_twelve_s301``,
  ``top_random_s113``, ``top_random_swreset_1k_twelve_s2024`` and
  ``top_case_dr24_16k_p45`` and ``_m50`` came from the reference's timing at
  the first path and its exactly removed offsets. None remains, and seeds
  301 and 2024 pass.
- The single symbols under the per-symbol bound on the twelve-tap and
  long-echo profiles remain against the reference on the same windows and
  words, with the timing inside its bound and the words after settling
  well inside the tracking accuracy, so neither the loops' noise nor a
  window move makes them. The cells more than 25 dB under the symbol's mean
  ``|H|^2`` carry 61 to 99 % of each first miss's extra error, and without
  them the symbols are within 0.1 to 0.4 dB. Every CSI value stays inside
  the bound of Cell output, so the estimates keep the arithmetic error that
  the specification states, and the notches raise it after equalization.
  With the bound on every output symbol, every run on the profiles that we
  made fails on it: the 3(b) runs with the loops off and on
  (``top_mer_8k_*``, ``top_mer_loops_8k_*``), the estimator runs
  (``top_chest_8k_*``), ``top_backoff_write_*``, ``top_guard_8k_long``,
  ``top_plateau_8k``, the DR-24 cases, two readout-turn runs and
  ``top_random_s2``.
- ``top_random`` (seed 1, 4K twelve taps at 35 dB) has three P2 symbols
  1.7 to 1.9 dB under the reference on their windows. The cells 25 dB down
  carry almost none of it, but every cell of frame 8 l 0 where the core and
  the reference differ by more than 0.01 lies 15 to 27 dB under the mean
  ``|H|^2``, in the three notches of that draw. At 35 dB the reference's own
  error there is small, so the same arithmetic error shows over a wider
  part of each notch.
- In the three readout-turn runs with a backoff of 224 (``W = G``) sync
  gives every update one front-end sample before the guard start that the
  next window names. Against the reference on its windows every symbol of
  ``top_turn_8k_dx12_dy4_cubic_filter_b224_long`` is within 0.5 dB, so its
  listed misses came from the reference's own timing.
- ``top_plateau_1k`` has one symbol 0.55 dB under with no cell in a notch.
  Its source is not found.
- In ``top_random_s3`` (4K) and ``top_random_swreset_stall_s2004`` (1K),
  both with ``G = 32`` and ``W = 8``, the front end's error against the
  replay rises over the last 5 to 14 samples of some windows (1 of 40 and
  15 of 100) to 4 to 40 times its level in the rest, although trk offers
  the same words over the whole window and the gap's update lies 9 samples
  after its end. An input-side change about 4 samples after the window's
  end would reach those outputs through the interpolator's span. Its source
  is not found.

Random test
-----------

``top_random`` draws one configuration per seed (``dln_cfg`` in
``dv/top/dln_tb_model.svh``), loads the tables it implies and sends an idle
gap, ten frames and a tail frame through the drawn channel. Firmware sets the
recommended loop gains with LOOP_ENABLE, the integer search over 8 carriers,
SYNC.LOCK_COUNT 4 with a tolerance of 8 samples and no window backoff, and the
MER loss of lock at 15 dB over 4 measured pairs. The size is drawn from 1K to
the build's largest, or to ``+MAX_LOG2``. The two simulators' constraint
solvers draw differently from one seed.

.. list-table::
   :header-rows: 1

   * - Draw
     - Values
     - Limit in the specification
   * - FFT size
     - 1K to the build's largest or ``+MAX_LOG2``
     - 1K to FFT_MAX_LOG2
   * - Guard
     - 1/128, 1/32, 1/16, 1/8, 1/4, 19/256 and 19/128 of ``N``, all seven
       in the loaded guard list
     - List entries that give a whole ``G``
   * - Pilots
     - (Dx, Dy) of (3, 4), (3, 2), (6, 4), (6, 2), (12, 4), (12, 2) or
       (24, 2), Dx at least 6 at 32K; Dp2 of 2, 3 or 6; Ksp 0 to 11
     - Dx * Dy at most 64, ``C / Dx + 1`` within the grid store, anchors at
       most 64 carriers apart
   * - Frame
     - 4 to 7 symbols up to 4K and 4 or 5 above, NP2 1 or 2
     - ``L`` at most 4,095
   * - Tables
     - ``C / 24`` continual pilots off every grid, and in half the seeds one
       more on each grid residue; ``C / 64`` reserved tones; PRBS of 9 to 16
       bits, PN of 5 to 16
     - 2,048 and 512 CP entries, 512 and 256 TR entries
   * - Data cells
     - At most ``C``
     - ``C_max``
   * - Carrier offset
     - Integer part up to 20 preamble carriers either way, fraction up to
       half a carrier of ``N``
     - Preamble search over 32 preamble carriers (SIG)
   * - Clock offset
     - Up to 30 ppm either way
     - 50 ppm
   * - Channel
     - Flat, long echo or twelve taps; a profile only where ``G`` covers its
       last tap and with Dx of 3 or 6, the long echo from 2K up and with Dx
       of 3 at 2K
     - The test channels
   * - SNR and level
     - 26 to 35 dB, 250 to 450 LSB rms
     - No limit; the MER figure is stated at 30 dB
   * - Backpressure
     - None, ``tready`` high in 75 % of cycles, or the same with stalls of
       100 to 1,500 cycles
     - Any length, with drops flagged and counted

We checked every draw against the specification and found each inside what
it says the core handles, so the generator is unchanged. A sink ready in 75 %
of cycles takes cells faster on average than the carrier path delivers them,
one item per 2 cycles, so the test allows no drop in that mode. The stall mode
may drop symbols, and the drops are then checked against the counters.

The checks and the specification's rules behind them:

.. list-table::
   :header-rows: 1

   * - Check
     - Specification
     - Relation
   * - STATE order, KNOWN and LOCK; adopted size, guard and count among the
       frames sent
     - Acquisition and tracking
     - As stated
   * - Every output cell within 6 noise sigma, plus three times the
       reference receiver's error, plus 0.1 of the transmitted cell, except
       in the first output frame when the acquisition rate estimate was 0
       with a clock offset
     - Where the estimate is 0 the first frames' cells may miss the MER
       figure, and the MER figure holds once settled
     - Stricter after the first frame before the loops settle (below)
   * - CSI within the bound of Cell output, ``floor(C - 2*d*sqrt(C) - d^2)``
       to ``floor(C + 2*d*sqrt(C) + d^2)`` with ``C`` from the reference
       receiver's estimate and ``d = 0.076 * sqrt(M)``
     - Cell output, with ``H`` from the front end's output
     - As stated once the loops have settled, stricter before (the DR-24
       cases below)
   * - Core MER over the compared cells at most 1.5 dB below the reference
       receiver's
     - Within 0.5 dB at 30 dB SNR once settled, that is after 60 pairs
     - Applied before settling, with a wider margin
   * - FREQ_WORD within 0.1 carrier of the channel at the entry into TRACK
       and at the end
     - No accuracy before settling, pull-in from 0.35 carrier
     - Stricter
   * - RATE_WORD at the entry into TRACK against the acquisition rate rule
       (below)
     - The estimate from the preamble starts P0 and P1
     - As stated
   * - RATE_WORD within 5 ppm at the end, once 60 pairs have passed
     - 2 ppm RMS on a flat channel at 30 dB SNR
     - Looser on the flat channel, no figure on the profiles
   * - PRE_INDEX within 32 samples of a preamble sent
     - No figure
     - Testbench tolerance
   * - No loss of lock, with the MER loss set at 15 dB
     - The MER reads low while the rate loop pulls in from a large residual
     - Stricter while the rate loop pulls in, none seen so far
   * - Counters and drops against the scoreboard
     - Statistics, Errors
     - As stated

Frames of 4 to 7 symbols are short against the 2^18-sample floor of the
rate rule below 16K, so the acquisition rate estimate is 0 in most draws up to
8K and the rate loop starts from the whole clock offset. The first output
frame is then compared without failing, as the specification allows, and
later frames are held to the cell bound. TRACK starts in the fourth frame at
the earliest, so the plan holds at most 35 pairs in TRACK, fewer than the 60
of the settling figure, and no output symbol of the test lies past the point
where the MER figure applies. We keep these checks and list the failures they
cause in ``dv/known_failing.list``. For the failure cases the test prints the
MER of the P2 and of the data symbols of every output frame, and
``+BACKOFF`` sets a window backoff without changing the draw.

Further plusargs fix part of the draw or add a stress that the draw does not
make. A fixed part is drawn with the rest of the configuration around it, so
the draw differs from that of the same seed without the plusarg.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Effect
     - Checked against
   * - ``+LG``, ``+GI_FRAC``, ``+CHANNEL``, ``+BP``
     - Size (log2), guard fraction times 4096, channel or backpressure mode
       fixed
     - As without them
   * - ``+CFO_EDGE``
     - Carrier offset of 31 to 32 preamble carriers either way, the edge of
       the preamble search
     - FREQ_WORD within 0.1 carrier at the entry into TRACK and at the end
   * - ``+STALL_SYMS=s``
     - The stall mode, with stalls of a quarter to ``s`` symbol periods, one
       per eight symbol periods on average, so that whole symbols are
       dropped; output symbols are matched by content
     - Readout through a stall: every output cell compared, drops against
       OUT_DROP, CNT_DROP_SYM and CNT_DROP_CELL
   * - ``+SWRESET``
     - A software reset once 1 to 3 frames of symbols are out, delayed by up
       to a symbol period, then a STATE read in the next cycle; the plan
       carries frames for a second acquisition
     - Resets: SEARCH with KNOWN and LOCK clear in that read, CTRL and
       LOCK_CAUSE kept, the cleared symbols counted in no drop counter
       (unless the stall mode may have dropped them first), CNT_SYM_OUT equal
       to the ``tlast`` beats taken, and 2,000 cells compared after the reset
   * - ``+SIZE_CHANGE``
     - Two or three frames after the typical start of the output,
       frames of a second format of another size on the same channel, pilot
       grid and NP2; firmware writes its banked registers after the last
       frame of the first format
     - Preambles in tracking: one loss of lock with LOCK_CAUSE 2, the symbols
       behind the preamble discarded without a drop, both sizes output
   * - ``+TRK=h``, ``+WARM_PAIRS=n``, ``+MER_CTRL=h``, ``+LOOPS=0``
     - Other loop shifts (TRK[31:12] in hex), warm frames for ``n`` pairs
       instead of 10, another MER_CTRL, or the loops, the MER loss and the
       warm frames off, to take a failure apart
     - As without them

The specification places every window ``W = A + B`` samples before the
symbol timing, the fixed advance plus the backoff, and has the core turn each
bin ``b`` back by ``2 pi (b - N/2) W / N`` (FFT window). The reference
receiver does the same in every top-level run, from the exact first useful
sample and the ``W`` of each symbol's own configuration. Both channel
estimates therefore see the channel against the symbol timing, and while the
delay spread fits in ``G - W`` the turned cells do not depend on where the
window starts. A test that writes SYNC.BACKOFF in tracking
(``top_backoff_write_*``) keeps the reference receiver at its first backoff
for that reason.

We swept 144 new seeds of ``top_random`` in the simulator, 86 on the large
build capped at 8K and 58 on the small build. They drew 1K in 29 runs, 2K in
31, 4K in 44 and 8K in 40, the flat channel in 67, the long echo in 26 and the
twelve taps in 51, and no backpressure in 47, the random sink in 44 and the
stall mode in 53. 46 runs were plain draws. The others added the stresses
above: 20 the offset at the edge of the preamble search, 22 a software reset,
24 a size change, 14 long stalls (up to 10 symbol periods, up to 18 symbols
dropped), 6 GI 1/128 at 1K and 2K, and 12 fixed 1K, 2K or 4K on the twelve
taps. Two faults of the core came out, and their seeds stay in the test
list (``top_random_s103`` passes in both simulators since its fix, the
others are known failures on CSI values):

- STATE shows LOCK one cycle before OFFSET (``top_random_s103``, fixed as
  DR-54).
- At 1K on the twelve taps the cells from the second output frame on are
  wrong once warm frames have run, the P2 symbols most. 13 of the 15 runs
  that output 1K symbols on the twelve taps failed, a size change to 1K
  among them (``top_random_s113``, ``top_random_1k_twelve_s301``). The
  window started after the first path (fixed as DR-53). The warm frames
  only moved the output past an arrival block that put the timing later;
  with no warm frame and 16 frames the same seed fails from its first
  output frame.

With the fix no cell of either seed is wrong, but CSI values still leave
their bound, 7 in ``top_random_1k_twelve_s301`` and 308 in
``top_random_s113``. The reference receiver places its timing at the first
path, while the specification turns the core's cells against the core's own
symbol timing, which it allows several samples after the first path. With
linear interpolation over 6 carriers and a delay spread of 49 samples the
two estimates differ by more than the arithmetic errors that the CSI bound
covers. A noise-free NumPy model of the interpolation (200 draws of the
tap phases) puts 0.18 % of the CSI values outside the bound at a timing 9
samples late and 2.75 % at 14 samples, the timings of the two seeds. Since
the reference receiver takes the core's own windows (Reference receiver on
the core's decisions, above), no CSI value of either seed misses, and
``top_random_1k_twelve_s301`` passes. ``top_random_s113`` stays listed for
one symbol 1.58 dB under the reference on its window, most of it in two
notch cells.

The rest of the failures were the testbench's and are fixed: the checkers of
three internal streams did not leave out the edge a software reset acts on,
the bench cut an APB transfer after its setup phase when a test ended, and
the first version of ``+SIZE_CHANGE`` gave the larger size loop pilots in
one quarter only and too few frames after the change.

A second sweep followed the changes to the loop gains (rounded to nearest),
the guard correlator's fraction, the empty-symbol beat, fdi's take-back and
the reference receiver's window turn. It ran seeds 2001 to 2081 in the
simulator, which no earlier run had used (the seeds of the first sweep in the
test list lie between 103 and 513), and was weighted toward what changed.
Every run had the loops on with warm frames. 46 runs were on the large build
(40 capped at 8K, 4 at 4K and 2 at 2K) and 35 on the small build. They drew
1K in 20 runs, 2K in 33, 4K in 17 and 8K in 11, the flat channel in 31, the
long echo in 18 and the twelve taps in 32, and no backpressure in 14, the
random sink in 15 and the stall mode in 52. 7 runs were plain draws, 58
fixed the size and 37 the channel, and the stresses were a software reset in
21, a size change in 10, the offset at the edge of the preamble search in 11,
long stalls in 29 and GI 1/128 at 1K and 2K in 4. 66 runs passed and 15
failed:

- At 2K on the twelve taps two runs of 14 fall 2 to 5 dB under the reference
  receiver, the P2 symbols most (``top_random_2k_twelve_small_s2010``, and
  seed 2030). Both pass with SYNC.BACKOFF of 8, and seed 2010 still fails
  with TRACK[23:20] at 0 and with the loops off, so at 2K the warm frames are
  not needed for the fault. Since the window advance of DR-53 seed 2010
  passes (18.28 against 18.12 dB, no wrong cell) and stays in the list as a
  passing test.
- At 1K on the twelve taps, three of the ten runs that output 1K symbols show
  the fault of the first sweep (seeds 2005, 2011 and 2012). Two more, both
  with Dp2 of 6, have CSI values of P2 symbols above the bound while their
  MER is at or above the reference receiver's
  (``top_random_swreset_1k_twelve_s2024``, and seed 2021). On those P2
  symbols the reference receiver is 2.5 dB weaker than the core, and the
  seed passes with no warm frame.
- Nine runs with ``+SWRESET`` and ``+STALL_SYMS`` fail in the testbench. With
  the stalls the scoreboard matches symbols by content and holds each
  symbol's beats until its ``tlast``. A symbol that the reset cuts short is
  then matched with the next one (seeds 2004 and 2047), and a reset drawn to
  fall inside an output symbol waits for a state the scoreboard never shows,
  so it comes at the end of the input
  (``top_random_swreset_stall_2k_small_s2022``, and seeds 2020, 2021, 2044,
  2045, 2046 and 2048). The scoreboard now checks the held beats at a reset
  (DR-55, ``top_random_swreset_stall_s2004``), and the reset's wait counts
  them as cells of the output symbol. With the wait mended seed 2022 and
  seeds 2020 and 2044 to 2048 on its plusargs pass in the simulator, three
  of them with the reset inside an output symbol. Seeds 2045 (twelve taps,
  reset at cell 612) and 2048 (GI 1/128) joined the list as
  ``top_random_swreset_stall_2k_twelve_small_s2045`` and
  ``top_random_swreset_stall_2k_g16_small_s2048``. Seed 2021 on the 1K
  twelve-tap draw (``top_random_swreset_stall_1k_twelve_s2021``) outputs no
  wrong cell, but 150 CSI values miss the bound from frame 8 on, before the
  reset as well as after it, where the reference receiver is 3 dB weaker
  than the core, so it is listed with that cause.

Eight more seeds (2101 to 2108) were meant for Verilator, but the bench's
Verilator build crashed in the C++ compiler after 50 minutes on a loaded
machine, so none of them ran.

With ``+SIZE_CHANGE`` the continual pilots off the grid are spread over the
wider of the two bands, at the density of the wider one, and each format's
TABLES holds the entries inside its own band. Lists made for the narrower band
leave the wider one with loop pilots in its lowest quarter only, where the
rate loop never updates. The monitor polls STATE every 512 cycles, or every
``+POLL`` cycles.

``make test`` runs nine seeds in the simulator: seeds 1 to 5 on the large
build with the size capped at 8K, and seeds 6 to 9 on the small build. Seed 1
also runs in Verilator. It also runs eighteen seeds of the two sweeps of new
seeds, four of them listed as known failures (above). ``make test-long`` runs
seeds 1, 6, 9 and 13 on the large build with the size left open.

Full-size runs
--------------

These tests are in ``dv/top/tests_full.svh``. Every plan is checked on the
adopted size, guard and symbol count, on ``GUARD_LEN`` and on lock at the end,
besides the scoreboard's usual checks. The multipath tests draw the tap phases
once per seed.

A pass within 0.5 dB of the reference receiver means nothing if the reference
receiver itself fails, so every MER test also checks the reference receiver
against the true channel (the noise variance of each cell divided by its
channel gain). The check is made per class of data cell, because the two
classes lose differently:

- held cells lie on a grid carrier that carries no pilot in the symbol, and
  take the grid value ``G_k`` as it stands;
- interpolated cells take a linear or cubic mix of anchors.

The bound of each class follows from the estimator's noise and bias. A
least-squares estimate on a pilot of amplitude ``A`` carries the bin's noise
variance ``s2`` divided by ``A^2``. Hold passes a grid value on unchanged,
and the time filter gives ``(1 - 2^-s)^2`` times the stored variance plus
``2^-2s`` times the new estimate's. An interpolated estimate
``sum w_j E_j`` carries ``sum w_j^2 var(E_j)`` with the weights of the
specification. The reference receiver runs the same estimator on the
noiseless pilots of the true channel, and the difference from the true
channel at the cell is the bias ``b``. With the noiseless estimate
``h0 = H + b`` and ``rho = var / |h0|^2``, a cell ``v`` then has the error
power

``(s2 (1 + rho + 2 rho^2) + |v|^2 (var (1 + 2 rho) + |b|^2 (1 + rho + 2 rho^2))) / |h0|^2``,

from the series of ``E 1/|1+x|^2`` and ``E |x|^2/|1+x|^2`` for the
estimate's relative error ``x``. The series holds where ``rho`` is small, so
cells with ``rho`` above 0.05, which lie in the notches, are left out of both
sums. The predicted loss of a class is the sum of this over its cells against
the sum of ``s2 / |H|^2``, and the
measured loss may exceed it by ``10 log10(1 + 3 / sqrt(n / m))`` dB for
``n`` cells. This is three standard deviations of a sum of exponentially
distributed errors in which at most ``m = Dy (4 Dx - 1)`` cells share one
pilot's noise (two cubic segments on each side of an anchor over ``Dy``
symbols), times ``2^s`` with the time filter. On the flat channel the
reference receiver must also not be more than 0.3 dB better than the true
channel. A cell's error with the true channel is capped at the largest that
the saturated output allows, and the reference receiver's cells are
saturated as the port saturates them, because a few cells in deep notches
otherwise decide the MER of the profiles. The long-echo profile's notches
bring the MER with the true channel down to about 20 dB at 30 dB SNR, so the
3(b) comparison there is made at that level. The 0.5 dB margin between the
core and the reference receiver is unchanged.

The reference receiver takes one of two inputs. The 3(b) runs, with the
loops off or on, and the other runs with neither an integer carrier offset nor
a clock offset give it the channel's output before the offsets, with the same
noise draw as the core's input. The random runs, the runs built on the loop
tests' frame (``top_loop_*``, ``top_warm_frames*``, ``top_chest_*``,
``top_stall_dr14*`` and several ``top_case_*``), the guard-fraction cases, the
runs at an integer carrier offset (the extended-carrier runs) and every plan
with a clock offset (``top_round_32k``, ``top_round_loops_32k``) give it the
core's own 12-bit input with the carrier and clock offsets removed in real
arithmetic. The CSI bound of Cell output holds the estimate against one taken
from the same received signal, and the two inputs differ in their noise
otherwise:

- An integer offset moves every noise sample to other bins than the
  reference's own draw would put it in.
- With a clock offset the shared draw is added to the core's input after the
  resampling and to the reference's before it, so the two noise sequences slip
  apart by the offset times the sample count, 127 samples by the end of the
  32K plan at 20 ppm. At 32K the P2 pilots of the two then differ by 0.027 of
  the mean ``|H|`` (RMS) in every frame, about the noise of a pilot, against
  0.0055 when the reference receiver takes the core's input.

In both cases the estimates of a held grid carrier differ by the noise of a
pilot, which the CSI bound does not hold. Taking the 12-bit input also gives
the reference receiver every sample that the input clips: at 2K with a short
PRBS the P2 pilots can add up to a peak above full scale, and the core cannot
take that error back.

The MER tests use a guard of 256 samples (1/32 at 8K, 1/128 at 32K), longer
than both profiles, Dx = 3 at 8K, and Dx = 6 at 32K, the smallest spacing
that the large build's grid store allows there.

Firmware backs the window off by 32 samples into the guard (SYNC[31:16]), as
it would on a channel with echoes. The preamble timing lands up to about 20
samples late on the profiles, and without the backoff the window then takes
the first samples of the next symbol's guard. With the backoff the window
stays in the part of the guard that the longest echo (137 samples) leaves
clean. The reference receiver places and turns its window by the same
``W``, which is 64 samples here. The estimator runs (``top_chest_*``) on the
profiles use the same backoff.

The runs above leave TRK at its reset value, so any carrier residual that
acquisition leaves turns the held pilots from symbol to symbol. Firmware
would run the loops, and the specification promises the MER figure at the
recommended TRK value once the loops have settled. The companion runs
``top_mer_loops_8k_flat``, ``_long`` and ``_twelve`` (seeds 1 and 2) set
TRK to LOOP_ENABLE with the recommended shifts and keep the window backoff of
32 samples. Frames of 12 symbols give 10 pairs a frame, and the plan holds
six frames for acquisition, the 60 settling pairs and three more frames. The
core's MER over every symbol that starts after the settling point (60 pairs
after TRACK starts, plus two symbols for the last update to take effect) must
be within 0.5 dB of the reference receiver's on the same cells, with at least
two frames of symbols there. The scoreboard checks every cell as in the other
runs, and the whole-run MER, which holds the pull-in, is printed only. The
runs also read FREQ_WORD and RATE_WORD over APB twice a symbol, and no step
between two readings after the settling point may exceed the tracking
accuracy (0.002 carrier, 2 ppm). A settled loop on a static channel moves its
words by far less than that from one pair to the next, so a larger step is a
jump of the loop on any channel. The loops-off runs stay as they are.
``make test-long`` runs the same at 32K (``top_mer_loops_32k_flat``,
``_long`` and ``_twelve``, seeds 1 and 2, GI 1/128, Dx = 6), and
``top_round_loops_32k`` runs the rounding plan of
``top_round_32k`` (shortest guard, long echo, +20 ppm, so the frame is not a
whole number of symbols) with the loops on, frames of 12 symbols and the
same MER comparison after the settling point.

Readout turn
~~~~~~~~~~~~

The core turns every cell back by its window's offset ``W = A + B`` (FFT
window in the specification), so its channel estimate sees the channel
against the symbol timing. The ``top_turn_*`` runs (``dv/top/tests_turn.svh``,
``+TEST=turn``) check this at 8K and 32K with ``G`` = 256 (GI 1/32 and
1/128), no carrier or clock offset, and the loops on at the recommended TRK
value with the recommended warm frames. The plan is that of the MER runs with
the loops on (frames of 12 symbols, six frames for acquisition, the 60
settling pairs and three more frames). The runs cover six factors of two
values each:

.. list-table::
   :header-rows: 1

   * - Factor
     - Values
     - Plusarg
   * - Scattered-pilot spacing
     - Dx = 24, 12
     - ``+DX``
   * - Pilot period
     - Dy = 2, 4
     - ``+DY``
   * - Frequency interpolation
     - linear, cubic
     - ``+CHEST`` bit 0
   * - Time filter
     - hold, first order with CHEST.SHIFT 2
     - ``+CHEST`` bit 1
   * - SYNC.BACKOFF
     - 0, and 224 (``G - A``, the largest that still moves the window, so
       ``W = G``)
     - ``+BACKOFF``, ``+BACKOFF_MAX``
   * - Channel
     - flat, long echo
     - ``+CHANNEL``

Dx = 24 with Dy = 4 is beyond the build limit ``Dx * Dy`` of 64, so that
pair is left out, and a full factorial would take 48 runs per size. We run a
covering set instead. At 8K six runs hold every pair of values of any two
factors at least once (pairwise, apart from the illegal pair). At 32K four
runs hold every value of each factor (and 48 of the 59 legal pairs). One more
8K run writes BACKOFF as 65,535, the largest the field holds, which must give
the same window as 224 because ``A + B`` is limited to ``G``.

.. list-table::
   :header-rows: 1

   * - Test
     - Dx, Dy
     - Interpolation, filter
     - Backoff
     - Channel
     - List
   * - ``top_turn_8k_dx24_dy2_linear_hold_b224_flat``
     - 24, 2
     - linear, hold
     - 224
     - flat
     - ``make test``
   * - ``top_turn_8k_dx24_dy2_linear_filter_b224_long``
     - 24, 2
     - linear, filter
     - 224
     - long echo
     - ``make test``
   * - ``top_turn_8k_dx24_dy2_cubic_hold_b0_long``
     - 24, 2
     - cubic, hold
     - 0
     - long echo
     - ``make test``
   * - ``top_turn_8k_dx12_dy2_cubic_filter_b0_flat``
     - 12, 2
     - cubic, filter
     - 0
     - flat
     - ``make test``
   * - ``top_turn_8k_dx12_dy4_linear_hold_b0_flat``
     - 12, 4
     - linear, hold
     - 0
     - flat
     - ``make test``
   * - ``top_turn_8k_dx12_dy4_cubic_filter_b224_long``
     - 12, 4
     - cubic, filter
     - 224
     - long echo
     - ``make test``
   * - ``top_turn_8k_dx24_dy2_linear_hold_b65535_flat``
     - 24, 2
     - linear, hold
     - 65,535
     - flat
     - ``make test-long``
   * - ``top_turn_32k_dx24_dy2_linear_hold_b224_long``
     - 24, 2
     - linear, hold
     - 224
     - long echo
     - ``make test-long``
   * - ``top_turn_32k_dx12_dy4_cubic_filter_b0_flat``
     - 12, 4
     - cubic, filter
     - 0
     - flat
     - ``make test-long``
   * - ``top_turn_32k_dx24_dy2_cubic_filter_b224_flat``
     - 24, 2
     - cubic, filter
     - 224
     - flat
     - ``make test-long``
   * - ``top_turn_32k_dx12_dy4_linear_hold_b0_long``
     - 12, 4
     - linear, hold
     - 0
     - long echo
     - ``make test-long``

The reference receiver places and turns its window by ``W`` as in every
top-level run (Random test). It is checked against the true channel as in the
MER runs, except where the window leaves less of the guard than the delay
spread (the long echo with a backoff of 224), because the predicted loss has
no term for samples of the previous symbol. A run passes on the scoreboard's
check of every cell and its CSI, the whole-run MER within 0.5 dB of the
reference receiver on the same cells (as in ``top_chest_*``), the MER of
every symbol after the settling point within 0.5 dB of the reference
receiver's on its cells (as in the loop runs), the steps of the loop words
after the settling point within the tracking accuracy (as in the MER runs
with the loops on), and the end checks of every top-level run. The runs
also print the worst time from a window's end to fdi taking its last carrier.

With ``W`` = 256 the slope is 4.71 rad between grid carriers 24 apart at 8K,
so with linear interpolation a missing or wrong turn spoils every
interpolated cell. Dx = 24 cannot follow the long echo's 137-sample path,
which turns by 2.5 rad between grid carriers at 8K, so on that channel the
reference receiver itself reaches only 12 to 14 dB there (against about
23 dB with the true channel) and its own error widens the cell tolerance. Those runs show the turn and the bookkeeping of ``W``
rather than a tight bound on the cells.

Model self-test
~~~~~~~~~~~~~~~

``top_model`` runs the reference receiver's four estimator combinations
without the core. On a noiseless flat channel each must be exact. With noise
on a fixed channel the time filter must beat hold. On the noiseless long echo
cubic interpolation must beat linear by 3 dB, and this plan is fixed rather
than drawn from the seed: 8K, G = 256, Dx = 3, Dy = 4, Dp2 = 3, the plan of
the 8K MER runs. There the 137-sample echo turns by 0.05 cycle between
anchors 3 carriers apart, so the error is the kernel's, of second order for
linear and higher for cubic. A drawn plan can put the echo near the anchors'
own limit (at 2K with Dp2 = 6 it turns by 0.4 cycle between P2 pilots),
where neither kernel follows the channel and the comparison says nothing
about the model.

Symbol rate at 32K
~~~~~~~~~~~~~~~~~~

Requirement 3(d) is measured by ``top_rate_32k_inplace`` and
``top_rate_32k_drained`` (FDI.INDEPENDENT 0 and 1) at 32K, GI 1/128
(``G`` = 256), six symbols a frame, with ``tready`` always high. The symbol
period is ``7 (N + G)`` = 231,168 cycles. For every symbol output we record
the cycle in which its last useful sample is taken at ``in_valid`` (the
transmitter's sample, so the core's window, which ends at or before it, is
favoured by at most the window backoff) and the cycle in which its ``tlast``
beat is taken. The difference is the symbol's latency.

- In the drained mode the symbol is written into the cell buffer and read out
  in its own pass, so its latency must be at most one symbol period.
- In the in-place mode a symbol's cells leave while the next symbol is
  written, so one symbol period is subtracted first and the rest must be at
  most one symbol period. The frame's last symbol, flushed without a
  successor, is held to the same bound and reported apart.
- Over the run the latency of a symbol may exceed that of the first output
  symbol with the same index by at most one guard interval (7G cycles), so
  the output keeps pace with the input.
- ``CNT_DROP_SYM``, ``CNT_DROP_CELL`` and IRQ bit OUT_DROP stay 0 (the
  elastic buffer never overflows), ``CNT_SYM_OUT`` equals the symbols that
  the scoreboard saw complete, ``CNT_FRAMES`` lies between the frames output
  and the frames sent, and ``CNT_PRE_MISS`` stays 0. The input overflow
  counter stays 0, as in every test.

The specification does not give the de-interleaver's latency in either mode,
so the subtraction above is our reading of "one in-place exchange per
symbol". The bound it checks is requirement 3(d)'s.

Corner cases and long runs
~~~~~~~~~~~~~~~~~~~~~~~~~~

The loop, estimator, stall, overflow and plateau runs, in ``make test``
except the eight 8K moving-channel estimator runs, which are in
``make test-long``:

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``top_loop_ppm_p50``, ``top_loop_ppm_m50``, and the same at 2K
       (``_2k``)
     - 8K (and 2K) with the loops on and the receiver clock 50 ppm fast or
       slow.
       After the stated 60 pairs in TRACK the RMS errors of FREQ_WORD and
       RATE_WORD stay within 0.002 carrier and 2 ppm, and every symbol's MER
       is within 0.5 dB of the reference receiver on the same cells.
       RATE_WORD is checked against the acquisition rate rule when TRACK
       starts at 8K. Firmware sets the recommended warm frames, as in every
       test with the loops on, and every such test without allowed drops
       checks that the output starts at the first P2 symbol after them. Where
       the estimate was 0 the first output
       frame is compared without failing, as the specification allows when
       the rate loop starts from the whole offset
   * - ``top_loop_ramp``, ``top_loop_ramp_2k``
     - 8K (and 2K) with the carrier drifting 0.002 carrier per symbol from
       the start.
       After settling FREQ_WORD lags the channel by less than 0.006 carrier
       and every symbol meets the MER bound
   * - ``top_reset_mode_p40_1k``, ``top_reset_mode_p40_8k``
     - TRK and MER_CTRL left at their reset values, which the test reads
       back, with the receiver clock 40 ppm off, beyond the measurement
       mode's range: the loops pull in, the MER loss of lock never fires,
       and every output cell is checked from the first output frame on
       (RR-5)
   * - ``top_loop_dr9``
     - 1K, GI 1/16, loops on, with a carrier phase step of 0.3 to 0.45 turn
       at every preamble (DR-9). FREQ_WORD and PHASE_WORD, read over APB
       every 40 cycles, move by no more than 0.01 carrier or turn from a
       symbol before each preamble to three after it, while the word keeps
       moving with the pairs inside the frames
   * - ``top_loop_dr13``
     - 2K in TRACK with a fade to -40 dB over two symbols and a jump of 0.86
       carrier at its bottom (DR-13). Tracking ends with LOCK_CAUSE 4 no later
       than the guard after the fourth measured pair behind the jump and not
       before the fade, no symbol windowed after the loss is output,
       and acquisition restarts and delivers correct cells. Cells between
       the fade and the loss are counted as good only when they are within
       the noise tolerance of the true cells
   * - ``top_warm_frames``
     - 2K, GI 1/16, six symbols a frame, loops on at +20 ppm with the rate
       estimate 0, and the firmware's recommended warm frames (three). The
       first output symbol is the first P2 symbol of the frame that the
       transmitter's frame plan gives after the entry into TRACK and the warm
       frames, no cell of a warm frame is output or counted, and the run's
       MER is within 0.5 dB of the reference receiver
   * - ``top_warm_frames_1k``
     - 1K, GI 1/128, six symbols a frame, loops on at +20 ppm with the rate
       estimate 0, and the recommended warm frames (three), whose first P2
       windows complete before their frames' verdicts. A second register set
       with its own PN, boosts and interleaver is written in the preamble of
       a frame after the output has started. The output starts as in
       ``top_warm_frames``, every later symbol is output and matched with no
       drop, and the cells from that frame on are those of the second set
   * - ``top_chest_8k_*``
     - 8K, GI 1/32, each of the four estimator combinations (linear or
       cubic, hold or first-order filter) on the long-echo and the
       twelve-tap profiles, fixed or slowly moving (every tap turning by at
       most 1/500 turn per symbol period), with the window backoff of 32
       samples of the MER runs. MER within 0.5 dB of the reference receiver
       running the same combination
   * - ``top_stall_dr14``, ``top_stall_dr14_2k``
     - 8K (and 2K), Dy = 4, loops on, ``tready`` low for 20 symbol periods
       while the carrier drifts 2 Hz per symbol period (DR-14). Drops are
       flagged and counted against the scoreboard, every output cell is
       compared, the words keep their RMS accuracy, and the first symbol
       output that was windowed after the stall began is within the MER
       bound. At 8K the drift is 0.0018 carrier per symbol, within the drift
       that the specification states, and the lag is left to the ramp tests
   * - ``top_overflow_inplace_2k``, ``top_overflow_indep_2k``,
       ``top_overflow_inplace_8k``, ``top_overflow_indep_8k``
     - Stalls of three symbol periods that overflow the output in each
       de-interleaver mode at 2K and 8K. Every cell is compared, every drop
       is counted, and MER stays within 0.5 dB of the reference receiver,
       which takes the pilots of every symbol
   * - ``top_plateau_1k``, ``top_plateau_8k``
     - A pre-echo 3 dB down 12 samples ahead of the main path and a 0 dB
       echo 5 samples after it, with a window backoff of 16. Each decoded
       preamble lies between the pre-echo and the last echo, and the cells
       meet the MER bound

``make test-long`` runs the 32K cases of ``dv/tests_long.list`` outside CI:

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``top_rate_32k_inplace``, ``top_rate_32k_drained``
     - Requirement 3(d), above
   * - ``top_guard_32k_twelve``, ``top_guard_32k_long``
     - Guard detection and lock on the two profiles at 32K with guards of
       1,024 and 2,432 samples
   * - ``top_round_32k``
     - The shortest guard at 32K on the long-echo channel with a clock
       offset of 20 ppm, so that a frame is not a whole number of symbols in
       input samples and the count must be rounded
   * - ``top_round_mer_32k``
     - ``top_round_32k`` with TRK written 0 and MER_CTRL at reset, five
       symbols a frame: the MER loss of lock ends tracking with LOCK_CAUSE 4
       and LOCK_LOST after LOSS_COUNT measured pairs, the first at its due
       time, and acquisition locks again (RR-5)
   * - ``top_round_loops_32k``
     - The same with the loops on and frames of 12 symbols: MER within
       0.5 dB of the reference receiver after the settling point
   * - ``top_ext_16k``, ``top_ext_32k``, ``top_ext_32k_low``
     - Extended carriers (C of 13,921 and 27,841 before the phase rule) with
       the carrier offset 32 to 32.4 preamble carriers, up and down
   * - ``top_dr2_small_32k``
     - The small build tracking 8K meets 32K frames of the same length (DR-2)
   * - ``top_random_full_s1``, ``_s6``, ``_s9``, ``_s13``
     - ``top_random`` drawing every size of the large build

The six 32K MER runs of requirement 3(b) run in ``make test-long`` in both
simulators; Verilator takes two to three times as long on them.

The acquisition, table and hold runs, all in ``make test`` except
``top_acq_twelve_*`` and the 32K hold runs, which are in ``make test-long``:

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``top_acq_flat_1``, ``top_acq_flat_2``
     - Requirement 3(c): 500 preambles (two seeds of 250) at 10 dB SNR on a
       flat channel, each after a software reset so that sig searches its
       full range, with S1, S2 and the FFT size drawn per preamble, integer
       offsets drawn over plus or minus 32 preamble carriers and fractional
       ones over plus or minus half a carrier. Firmware serves each DECODED or WEAK interrupt and
       reads SIG_RESULT, SIG_OFFSET, PRE_INDEX and PRE_FRAC. A preamble counts
       as decoded when S1, S2 and the size are the ones sent, PRE_INDEX is
       within 32 samples of its start, and the integer offset plus PRE_FRAC
       is within half a carrier of the offset sent. At least 99 % of each
       seed's preambles must be decoded
   * - ``top_acq_twelve_1``, ``top_acq_twelve_2``
     - The same run with the twelve-tap profile and every S2 on the 1K entry,
       printed without a bound
   * - ``top_tables``
     - Every table written whole with contents the test draws (the entries
       past each list's length with random words), read back whole, and the
       banked registers read back after each write; the chain then runs on
       them while firmware writes and reads, in bursts on one entry, CP and
       TR entries, signature words and preamble map words that the core
       reads in tracking. Each write leaves the core's result the same
       whether it reads the old or the new entry, so any other value shows as
       wrong cells or a lost lock. The tables are read back again at the end
   * - ``top_hold_size_8k_32k``, ``top_hold_size_32k_8k``
     - A preamble that changes the FFT size between 8K and 32K in tracking;
       the symbols held behind it are discarded and not counted as drops
   * - ``top_hold_bank_32k``
     - The bank switch of ``top_bank_switch`` at 32K (DR-1)
   * - ``top_hold_miss``
     - 1K, GI 1/128, 20 symbols per frame, one frame sent without its
       preamble in tracking: its symbols are output, CNT_PRE_MISS counts
       it and the lock holds (DR-17)
   * - ``top_hold_weak``
     - New banked values for a frame whose preamble decodes weak: the frame
       is output with them, CNT_WEAK counts one (DR-18)
   * - ``top_hold_stall``
     - 1K, GI 1/128, two symbols per frame, the banked values changed every
       frame, and two stalls of five frames each. Every output symbol is
       matched by its cells to a frame and compared with that frame's
       values (DR-19)
   * - ``top_hold_overlap``
     - 1K, GI 1/128, two symbols per frame, one frame sent without its
       preamble in tracking, and TRACK.TOLERANCE set halfway between the
       value that puts the frame's miss deadline past the next frame's
       expected start and the value at which two windows would overlap.
       The frame's start is confirmed after the next frame has begun, so
       its first symbol is still held when the fill of its second completes.
       The test expects exactly the symbols that the specification drops
       (here the first), counted as drops, every other symbol output, one
       CNT_PRE_MISS and no loss of lock. ``top_hold_overlap_97`` and
       ``top_hold_overlap_913`` repeat it with PRE_LEN written to Lc 97 and
       913 while the core is disabled, with the same expectations, because
       the miss deadline does not depend on the split

Integer carrier offset
~~~~~~~~~~~~~~~~~~~~~~

These runs are in ``dv/top/tests_intoff.svh``. Each one acquires on the
twelve-tap profile at 30 dB SNR several times, and every trial starts with a
software reset, which clears the offset words and returns sig to its full
range. The trials of a run split the preamble search range, plus or minus 32
preamble carriers (``32 N / 1024`` carriers of ``N``), into equal slices in
order, and each trial draws its integer offset in its own slice and a
fraction of up to 0.45 carrier either way. The input takes the new offset
from the sample after the reset's write, and the reset waits until 4,500
samples before a preamble, so that detection is armed before the preamble
starts. Firmware sets the integer search to its full range of 32 carriers and
leaves the loops off. A trial ends at the first poll that finds TRACK with a
second software reset, before any cell is output.

.. list-table::
   :header-rows: 1

   * - Test
     - Plan
   * - ``top_intoff_1k_s1`` .. ``_s3``
     - 1K, guard 128 samples (1/8), Dx 3, Dy 4, six symbols per frame, no
       window backoff, eight trials
   * - ``top_intoff_1k_backoff_s1`` .. ``_s3``
     - The same with SYNC.BACKOFF at 16 samples
   * - ``top_intoff_1k_jump_s1``, ``_s2``
     - The same without backoff, each trial's offset moved by 1 to 24
       carriers either way when SYNC starts (below)
   * - ``top_intoff_8k_s1`` .. ``_s3``
     - 8K, guard 256 samples (1/32), Dx 3, Dy 4, four symbols per frame, no
       backoff, five trials
   * - ``top_intoff_8k_backoff_s1``, ``_s2``
     - The same with SYNC.BACKOFF at 32 samples
   * - ``top_intoff_8k_jump_s1``, ``_s2``
     - The same without backoff, with the jump of the 1K runs
   * - ``top_intoff_32k_s1``, ``_s2``, ``top_intoff_32k_backoff_s1``,
       ``top_intoff_32k_jump_s1``
     - 32K, guard 256 samples (1/128), Dx 6, four symbols per frame, three
       trials, with no backoff, 32 samples or the jump (``make test-long``)

The 1K runs run in both simulators and the 8K runs in the simulator only.
Each trial is checked against the offset the channel applied:

.. list-table::
   :header-rows: 1

   * - Check
     - Specification
     - Relation
   * - TRACK within nine frames of the reset
     - No figure
     - Testbench bound
   * - PRE_INDEX of every decode, counted from the last software reset,
       within 32 samples of a preamble sent
     - The sample index counts from a software reset
     - Testbench tolerance, as in every top-level test
   * - FREQ_WORD after the first strong decode equals SIG_OFFSET times
       ``2^22`` plus PRE_FRAC, unless a weak decode came first
     - Every acquisition estimate is added to the word
     - As stated
   * - FREQ_WORD moves over the integer search by exactly TRK_OFFSET times
       ``2^32 / N``, from its value at the second poll in OFFSET
     - The integer search adds its result to the word
     - As stated
   * - TRK_OFFSET is the integer nearest the offset left at that poll, when
       that offset is within the search range and within 0.4 carrier of an
       integer
     - The search finds the integer offset in its range
     - As stated
   * - FREQ_WORD at the entry into TRACK within 0.1 carrier of the channel's
       offset; half a carrier or more is reported as an alias with the seed,
       size, true and found offsets
     - Frequency pull-in up to 0.35 carrier
     - Stricter, as at the entry into TRACK in ``top_random``

At 30 dB the preamble estimates leave the integer search an offset within a
few thousandths of a carrier of zero, so the runs without a jump show that the
search keeps the right offset. The jump runs make it find a nonzero one. When
the poll first finds SYNC, the channel's offset grows by a whole number of
carriers of ``N`` at the next symbol boundary, 24 samples into the symbol's
guard so that no sample pair of the guard correlator spans the step, with the
phase kept continuous. From the guard's adoption on a decode adds only its
integer offset and the guard correlator sees a whole number of carriers as
none, so the step is left to the integer search, unless a preamble decoded
before lock takes part of it out in whole preamble carriers. The checks above
take the expected result from the word read in OFFSET in either case.

Acquisition rate estimate
~~~~~~~~~~~~~~~~~~~~~~~~~

At the first poll that finds TRACK the state monitor checks RATE_WORD against
the specification's rule for sync's sample-clock estimate, computed from the
transmitter's preamble starts and the channel's clock offset. The span ``S``
counts the front end's samples, so the word held in acquisition, which the
monitor reads on each entry into SEARCH, GUARD or FRAME, scales it, and the
estimate is added to that word. The monitor does not know which decodes the
core accepted, only the input sample counts of its polls. It bounds them as
follows, taking every preamble that starts after detection is armed to decode
strongly, as it does at the SNR of these tests:

- A decode ends at least 1,566 samples after its preamble starts (parts C and
  A) and at most the hold window ``W`` of its size after it.
- The anchor ``P0`` is the first preamble whose decode may end after the
  restart of acquisition (the enable, a reset, or the poll that saw tracking
  end or a new size). In SEARCH the first accepted decode adopts the size, so
  the polls around the entry into GUARD bound it on both sides.
- The end ``P1`` is the last preamble whose decode may end before the poll
  that first saw STATE.LOCK, and at least the last one whose decode surely
  ended before the poll before it.

For every pair of possible anchor and end, the monitor applies the rule with
the span moved by every error up to the stated one either way, 2 samples on
the flat channel, 8 on the twelve-tap channel and 10 on the long-echo
profile, where one start can sit 9 samples late on the echo. The error
moves the span and the drift together, so a drift that crosses the 12-sample
floor inside that range gives 0 on one side and every estimate from the floor
(12 samples over ``S``) to the end of the range on the other. Where every
outcome is 0 (the span is surely below 2^18 samples) RATE_WORD must not
change. Where none is, it must lie within the outcomes of one pair, which is
the stated sample error over ``S``. Where the polls leave both open, for
example when the first preamble after the enable may precede the arming, 0 and
each pair's range are accepted. Only where the estimate was 0 with a clock
offset is the first output frame compared without failing, in
``top_random`` and ``top_loop_ppm_*``.

Every decoded preamble's PRE_INDEX must lie within 32 samples of a preamble
sent. The sample index counts the front end's output samples, so with a rate
word the monitor reads RATE_WORD at each poll and takes the input samples
that the front end has skipped or repeated into account.

Every top-level test ends by checking the counters against the testbench's
own counts:

- CNT_SYM_OUT equals the number of ``tlast`` beats taken since the last
  ``rst_n``.
- CNT_FRAMES lies between the frame starts that fall inside TRACK for
  certain and those that may. A start is uncertain when it lies within
  6,000 samples (12,000 above 8K) before an entry into or exit from TRACK
  as the state monitor saw it, or at the end of the input.
- CNT_PRE_MISS counts, by the same rule, the frames sent without a
  preamble.
- CNT_WEAK and CNT_PRE_BUSY are within the range that the test sets, zero
  unless the test sends a weak preamble.
- CNT_DROP_SYM and CNT_DROP_CELL match the symbols missing from the output.
  The symbols that a software reset or clearing ENABLE clears in flight
  count in neither, as Resets states, unless a stall may have dropped them
  first (``top_random`` with the stall mode).
  After ``rst_n`` the count starts again. After a preamble that ends
  tracking the symbols held behind it are not drops.

More runs of ``make test-long``:

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``top_loop_dr6_32k``
     - 32K extended carriers, GI 1/128, +45 ppm (DR-6), with the same word
       and per-symbol MER checks as the 8K clock tests
   * - ``top_chest_32k_*`` (16 runs)
     - The estimator combinations at 32K, GI 1/128, Dx = 6, on both
       profiles, fixed or slowly moving
   * - ``top_plateau_32k``
     - The plateau echo at 32K

``make crosscheck`` exports the model's transforms, the reference receiver's
readout turn and the interleaver sequences, and checks them against NumPy.
The checker derives the window offset from the guard, the size and the
backoff itself, and the export draws the backoff up to ``G`` so that the
offset reaches its limit in some seeds (``dv/top/EXPORT.rst``).

Review cases after the full-size runs
-------------------------------------

These tests are in ``dv/top/tests_cases.svh`` and ``dv/top/tests_backoff.svh``
and make each failing case of the review of the changes after the full-size
runs at the ports. The 1K to 8K runs are in ``make test`` and the 16K and
32K runs in ``make test-long``.
Where a case needs a signal that legal frames do not give, the test adds it
to the channel's input: a burst is a preamble built with a random S2 (at
least 100 bits from every S2 loaded, so that it decodes weak) added onto the
stream, and the symbols that share samples with it are compared without
failing. The state monitor checks every decoded PRE_INDEX against the
preambles and the bursts sent.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``top_case_dr22_tolerance``
     - 1K, GI 1/128, one symbol a frame, TRACK.TOLERANCE of 3,300 samples
       (longer than the frame of 3,080, so every preamble lies in three
       windows), two whole warm frames, and the banked values changed for
       every frame alternately between two sets that differ in pilot
       pattern, interleaver and mode. Frames of one symbol give the guard
       correlator no estimate, so the plan acquires on a frame of one symbol
       and two of two, which adopt the guard at the third preamble and the
       count of one at the fourth. Every output cell is compared with its
       own frame's values, no symbol may be dropped with ``tready`` high,
       and the lock must hold (DR-22)
   * - ``top_case_dr22_warm``
     - 1K, GI 1/128, seven symbols a frame at +20 ppm with the loops on, two
       whole warm frames by the recommendation, and the banked values
       changed for every frame. The first P2 window of every warm frame is
       discarded unread, so an in-use count that never ended would make a
       later adoption wait and drop held symbols. Every output cell is
       compared with its own frame's values, with no drop (DR-22 with CR-1)
   * - ``top_case_dr23``
     - 1K, GI 1/128, six symbols a frame, tracking: a burst at 1.5 times the
       signal's amplitude starts 40 samples before one frame's preamble,
       inside its window, and is decoded weak at its start (checked). The
       timing must not move: every symbol windowed after it must be within
       0.5 dB of the reference receiver, and every symbol of that frame and
       the later ones is output whole. A window moved 36 samples early takes
       samples of the previous symbol at this guard and loses about 5 dB
   * - ``top_case_cr4_1k``, ``top_case_cr4_8k``
     - 1K and 8K, GI 1/128, tracking: one frame's preamble comes 3,000
       samples early, cut out of the stream before it. Tracking must end at
       its decode with LOCK_CAUSE 1 and start again, with no drop counted.
       Of the windows of the old timing behind the preamble (the last three
       of the frame at 1K, the last one at 8K), only those that the
       specification lets escape may reach the output, and they are compared
       without failing: at 1K the one ending 933 samples after the preamble,
       whose successor ends 1,965 samples after it. Every other must not,
       and the frame behind the preamble outputs nothing (CR-4)
   * - ``top_case_cr4_stall_1k``
     - The 1K case of ``top_case_cr4_1k`` with ``tready`` low from the cell
       of the frame's second data symbol at which the elastic buffer fills
       a few cells before the end of the exchange that writes the first
       window behind the preamble, until LOCK is seen again after the
       re-acquisition. That window's output has not begun at the report, so
       it must not be output either (DR-50)
   * - ``top_case_dr26``
     - 8K, a CP list of 20 entries 340 carriers apart (no two within
       ``N / 32``), and the carrier moved by one carrier of 8K at the fifth
       preamble, after FRAME is entered (checked), where only the integer
       search can take it out. The core must set a CFG_ERR cause with its
       interrupt and a loss-of-lock cause above 4, and must never enter
       TRACK with FREQ_WORD more than half a carrier off the channel; every
       symbol is forbidden from the output (DR-26)
   * - ``top_case_dr17_busy_16k``
     - 16K, GI 1/32, three symbols a frame, tracking: a burst starts 2,500
       samples before frame ``k``'s preamble, outside its window and past the
       detector's hold-off of one preamble length. Its capture comes while
       the previous symbol is transformed, so its decode waits for the
       engine and is still running when the real preamble is detected, which
       finds the banks busy. CNT_PRE_BUSY must count one and CNT_PRE_MISS
       none, frame ``k`` must be output whole with the banked values written
       for it, and the lock must hold. At 1K and 8K a decode ends before a
       preamble past the hold-off is detected, so a busy preamble needs 16K
       or 32K. At 16K the first window behind the preamble completes after
       every verdict's deadline, so the output cannot tell the busy verdict
       from the others, and the counters show which one confirmed the frame
       (DR-17)
   * - ``top_case_dr24_32k_p45``, ``top_case_dr24_32k_m50``,
       ``top_case_dr24_32k_p45_s2``, ``top_case_dr24_16k_p45``,
       ``top_case_dr24_16k_m50``
     - 32K and 16K, GI 1/128, three symbols a frame on the twelve-tap
       channel, +45 and -50 ppm, the loops on with the recommended warm
       frames, MER_CTRL's loss of lock at 15 dB over 4 pairs. The lock must
       hold from the first TRACK, and the symbols after the settling point
       (60 pairs, one a frame) must be within 0.5 dB of the reference
       receiver together, with the steps of the loop words after it
       within the tracking accuracy (as in the MER runs with the loops on).
       Seed 2 draws other tap phases at 32K. At 16K the span at lock is
       below 2^18 samples, so
       the rule's estimate is 0 (checked). At 32K the span is three frames,
       and the rule's estimate is nonzero from about 26 ppm, so the 32K runs
       start from the estimate's residual instead (DR-24).

       The pull-in from an estimate of 0 cannot be made at 32K with these
       frames. A frame is 101,120 samples, so the span is below 2^18 only
       when the lock comes within two frames of the anchor, and the lock
       follows the count, which is adopted at the preamble after the guard.
       In the 16K runs of these cases (seed 1) the guard was adopted at the
       second preamble after the anchor, and the span at lock was three
       frames or more. At 32K three frames are 303,360 samples, where the
       8-sample floor on the drift leaves the estimate at 0 only below
       26.4 ppm. A SYNC.LOCK_COUNT of 2 does not shorten the span: at 32K and
       +45 ppm the lock came at the second symbol peak after the third
       preamble from the anchor, and the estimate was 39.6 ppm. No register
       sets the estimate. The 32K pull-in from 0 is covered by ``unit_trk``
       (warm pairs at 32K with 1.49 samples of drift a symbol).

       The reference receiver takes the input with the channel's offsets
       removed exactly, while Cell output takes ``H`` from the DFT of the
       front end's output, which carries the residual that the loops still
       have. Until they settle, that residual turns the held pilots against
       the current symbol, and a frequency error leaks each carrier into its
       neighbours. Both reach the core's cells and CSI but not the reference
       receiver's. At 16K the first warm pairs move only the rate word
       (their quarter ratio is high), and the frequency path, one pair a
       frame, then overshoots. In frames 18 to 20, the second to fourth
       output frames, FREQ_WORD is still 0.0073 carrier off and RATE_WORD 0.3
       to 0.8 ppm. In a probe that is not part of the bench, with those
       residuals put into the reference receiver's input in real arithmetic,
       the values that fail fell inside their bounds. The CSI at carrier
       11496 was 248 against 241 (allowed 217 to 255), and the cell at
       carrier 13272 lay 0.041 from the reference receiver's, against a
       tolerance of 0.291. The checks between the first output frame and the
       settling point are therefore stricter than the specification, and we
       keep them
   * - ``top_backoff_write_8k``, ``top_backoff_write_2k``
     - 8K with GI 1/32 and 2K with GI 1/8, the twelve-tap channel, twelve
       symbols a frame, the loops on with the recommended gains and warm
       frame, and FDI.INDEPENDENT set, so that each symbol's first output
       cell follows the end of its own window. Three frames after the loops
       have settled, firmware writes SYNC.BACKOFF in the middle of the window
       of a frame's sixth symbol, up from 32 to ``G - A - 49`` (175 at 8K,
       199 at 2K), the largest that keeps the profile inside the guard, and
       four frames later down to 0. The turned cells do not depend on the
       window while the delay spread fits in ``G - A - B``, so the reference
       receiver keeps its own window. The checks:

       - every cell and CSI value against the reference receiver, and the
         lock held;
       - the symbols from the window being filled at each write to the next
         write (or the end), and the whole run after settling, within 0.5 dB
         of the reference receiver together, as in ``top_mer_loops_8k_*``;
       - FREQ_WORD and RATE_WORD, from the write until the pairs of four
         windows with the new offset have updated them, within 0.0085
         carrier and 8.5 ppm of their value at the write, three standard
         deviations of the difference of two readings each at the tracking
         accuracy (0.002 carrier and 2 ppm RMS);
       - PHASE_WORD, which has no accuracy figure, within twice its largest
         excursion over as long a span in the settled frames before the
         writes (a relative check);
       - the first output cell of the four symbols around each write, in
         input samples after each one's last useful sample, steps by the
         change of ``W`` between the window being filled at the write and the
         next one, and by less than a quarter of it elsewhere (DR-25,
         DR-31)
   * - ``top_case_dr13_32k``
     - 32K, GI 1/16, twelve symbols a frame at +20 ppm with the loops on and
       MER_CTRL's loss count at 8 pairs: after the settling point a 0.86
       carrier jump at the bottom of a 40 dB fade ends tracking with
       LOCK_CAUSE 4 by the eighth pair after it, and RATE_WORD read at the
       first poll after the end must be within 2 ppm of the channel (CR-5)
   * - ``top_case_guard_frac_p50``, ``top_case_guard_frac_m50``
     - 32K, GI 1/128, long-echo profile, twelve symbols a frame with the
       loops on, +50 and -50 ppm: the checks of ``top_mer_loops_8k_*`` at
       32K, with FREQ_WORD at the start of TRACK, which the guard
       correlator's fraction decides, within the monitor's 0.1 carrier

Release cases
-------------

These tests are in ``dv/top/tests_release.svh`` and make the cases of the
review of the changes before release 1.0 at the ports: the table of symbols
in flight (Symbols in flight in the specification), the words applied at the
gap's update sample, and the window position fixed when a gap is named (FFT
window). The tests read two inter-unit nets that the architecture names:
``pre_peak`` for the input sample at which a preamble's report reaches sync,
and the last carrier into the de-interleaver. Both serve only to check that
a run reached its case. The ``_s2`` entries of ``top_release_rr1_1k``,
``top_release_rr2`` and ``top_release_loops_1k_g8`` run the same plans with
seed 2, in the simulator only.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``top_release_rr1_1k``
     - 1K, GI 1/128, six symbols a frame, tracking: one frame's preamble
       comes 3,070 samples early at ``P``, cut out of the stream as in
       ``top_case_cr4_1k``. The windows behind ``P`` end 1,004, 2,036 and
       3,068 samples after it. The report comes about 2,190 samples after
       ``P``, so at exactly 3,000 it would come as the first window's output
       begins; at 3,070 it comes after the first window is stored in the
       de-interleaver and the second window's fill has completed, and before
       the second window's transform ends (all checked). No window behind
       ``P`` may reach the output, every window before ``P`` is output
       right, nothing counts as a drop (CNT_DROP_SYM, CNT_DROP_CELL and
       OUT_DROP), LOCK_CAUSE is 1, and every symbol after the re-lock is
       output (RR-1)
   * - ``top_release_rr2``
     - Two symbols a frame at 1K, GI 1/128, then at 2K, GI 1/128, with
       TRACK.TOLERANCE set as in ``top_hold_overlap``. A 1K frame without
       its preamble has its held symbols dropped at the next fill, exactly
       those whose next fill completes before the verdict (CNT_DROP_SYM).
       The first 2K frame ends tracking with another size, and a later 2K
       preamble 2,000 samples late ends it with a timing miss, each while
       the old grid fills a window (checked from the state's polls). Two
       losses of lock, and after the second re-lock every symbol up to the
       closing frame is output with every cell compared (RR-2)
   * - ``top_release_rr3_8k``, ``top_release_rr3_2k``
     - Flat channel, GI 1/128 (``G`` of 64 and 16), twelve symbols a frame,
       the loops on with the recommended gains, warm frames and MER loss of
       lock, and FDI.INDEPENDENT set. Three frames after the loops have
       settled, SYNC.BACKOFF goes from 0 to ``G - A`` (48 and 12), and four
       frames later back to 0. Each write completes 24 input samples before
       the end of the window of a frame's sixth symbol, after the gap behind
       it was named (checked). The first output cell of five symbols around
       each write, in input samples after each one's last useful sample,
       must step by the change of ``W`` at the window after next and by less
       than a quarter of it elsewhere. Every cell is compared, and every
       symbol after the settling point must be within 0.5 dB of the
       reference receiver (RR-3). The 8K run is in the simulator only
   * - ``top_release_loops_1k_g8``, ``top_release_loops_1k_g16``,
       ``top_release_loops_2k_g16``
     - Flat channel at 1K with ``G`` of 8 (GI 1/128) and 16 (GI 1/64, the
       eighth entry of the guard list) and at 2K with ``G`` of 16, twelve
       symbols a frame, a carrier offset of 0.15 carrier, the loops on with
       the recommended gains, warm frames and MER loss of lock. Every output
       symbol must be within 0.5 dB of the reference receiver, and the lock
       must hold

Preamble arrival at lock
------------------------

These tests are in ``dv/top/tests_arrival.svh``. They start tracking after a
frame start and before the next preamble, so that the first preamble
measured after lock is detected while the move of the lock's own block still
waits for the next frame start (Preambles in tracking). The moves of both
blocks then take effect together, and they must add up to the first
preamble's error alone. Each run checks from the state's polls
(every 128 cycles) when TRACK began against the preamble starts, and that
the preambles before and after that point were decoded, and fails
otherwise.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``top_arrival_1k``, ``top_arrival_1k_late``
     - 1K, GI 1/128 (``A`` of 2), five symbols a frame with two P2 symbols,
       a flat channel at 30 dB without clock offset, a carrier offset of
       0.19 carrier, the loops off and TRACK at its reset value.
       SYNC.LOCK_COUNT and the search range (2 and 0, 6 and 24) make TRACK
       begin about 210 samples after frame 4's start and about 250 samples
       after frame 5's start with seed 1. Every cell and CSI is compared,
       every output symbol must be within 0.5 dB of the reference receiver
       on its window, and every output window's symbol timing must lie
       within the FFT window bound. TRACK must begin at most 300 input
       samples after the preamble's start
   * - ``top_arrival_1k_mid_s49``
     - The same plan with SYNC.LOCK_COUNT at 4 and a search range of 8. With
       seed 49 every preamble is detected 1 sample late, the symbol timing
       at lock is 3 samples early against them, and TRACK begins about
       4,530 samples after frame 4's start, before frame 5's preamble. The
       lock's block and frame 5's preamble together must move the windows
       by the lock's error alone (3 samples), so every output window must
       keep within the FFT window bound

Cover points
------------

The top-level covergroup ``cg_plan`` in ``dv/top/tb.sv`` samples each test's
plan: FFT size, guard entry, Dx, Dy, channel, backpressure mode, drops and the
interleaver mode, with the cross of size and channel.

The cover properties of the bound checkers in ``dv/sva/`` are the cover points
that ``make coverage`` requires to be hit at least once.

Proofs
------

The fdi no-loss harness (``dv/formal/fdi``) sends two 64-cell symbols and
checks each output beat of the first against the interleaver's reference
order, its first-cell and ``tlast`` flags, that nothing of the second symbol
comes out before it ends, and that no drop or error is flagged. With tready
always high the first symbol ends by cycle 272 (task ``ready``, depth 280).
Three tasks fix tready to a stall pattern from the first offered beat and
run to a depth that covers the symbol's end, which the harness asserts:

.. list-table::
   :header-rows: 1

   * - Task
     - tready
     - End by cycle
     - Depth
   * - ``burst``
     - low for 64 cycles, then high
     - 344
     - 352
   * - ``throttle``
     - high one cycle in four
     - 410
     - 418
   * - ``random``
     - a 16-bit LFSR bit, low for up to 15 cycles in a row
     - 320
     - 328

In simulation the symbol ends at cycles 272, 336, 401 and 311 in the
exchange mode (FDI.INDEPENDENT 0), and each bound leaves 8 or 9 cycles for
the other mode, which the proof covers too. Each stall pattern fills the elastic buffer, so the read pass waits
on it, and a copy of fdi whose read pass ignores a full buffer fails the
``burst`` task while it passes ``ready``. The ``stall`` task leaves tready
free in every cycle and is bounded at depth 184, the first 18 beats, because
the solver slows to tens of seconds a step and more past the first beats. It is not in
``make formal``.

Line and branch coverage
------------------------

``make coverage`` runs the coverage set, the tests named in
``dv/tests_coverage.list``, in Verilator with line and branch counting and
the cover properties. Each test bench of the set is built once with coverage
and shared by its runs, which take ``COVERAGE_JOBS`` processes (``nproc`` by
default), and a run starts as soon as its build is done. A Verilator build
compiles with as many jobs as the script runs processes, and Verilator
spreads the C++ model over that many files of about equal size. Every test of
``dv/top/tb.sv`` runs in a process of its own, so that no function of the
model holds more than one test's inlined tasks. With the tests in one case
statement the coverage build of ``dv/top/tb.f`` spent most of its time on
one core, compiling a single function of 5.8 MB. The target merges
the counts of all runs and builds and reports each file of ``rtl/``. A line
counts as covered when any block on it ran in any instance, and a branch
(each arm of an ``if``, ``case`` or conditional expression) when it was
taken in any instance. The target fails below 90 % of the lines or of the
branches, or when a cover property was never hit. It also fails when a test
of the set fails, known failure or not, when a test leaves no count file,
when a build or run exceeds its time limit, and on any line of the counts
that the report cannot read, so nothing that did not run counts as covered
or as zero.

The set holds every unit test with the register tests, which reach the
lines and branches of each unit directly, and a few 1K top-level runs: the
plain chain, backpressure with drops, a software reset under traffic and
``top_hold_overlap``. The bound checkers of ``dv/sva/`` are compiled into the
unit, register and top-level test benches (``cover_two_open`` is hit by the
``held_overlap`` scenario of ``unit_sync``). The sig checker states the decode
bound as the specification counts it: 7,700 cycles with the full search range
and 5,500 with the narrow one, from the capture up to 8K and from the end of
the symbol transform running at the capture at 16K and 32K. Bound into
``dln_sig`` it sees no symbol transform and checks up to 8K. The top-level
benches bind it a second time into ``dln_top``, where it sees the fills and
the transformed symbols and checks every size. The end of a held symbol's
transform shows at no port, so there the start of the preamble transform
stands for it. The range in use is narrow after a strong, mapped decode and
full again after a software reset, the end of tracking or a weak decode in
acquisition. The set leaves out the small build's top level, which would
add a second build of the whole core (the small build's register and CSR
tests are in the set), and the reference model, which has no RTL. The
figures of ``make coverage`` are those of this set only. A test joins the set
when it reaches a line, a branch or a cover point that the set misses. No
line or branch is excluded today; an exclusion would go into a list given to
``dv/py/coverage_report.py`` with its reason. The uncovered lines and
branches are listed in ``holes.txt`` beside the counts.

Checkers across resets
----------------------

Every property of the bound checkers is disabled while ``rst_n`` is low. A
property whose state the software reset clears is also disabled by it, and
its clause takes the reset's sampled value (``$sampled(sw_rst)``), so the
cycle the reset acts in is left out and the first cycle after it is checked.
The simulator reads a plain ``disable iff`` at the value after the clock
edge, where Verilator reads the sampled value. At the top level ``sw_rst``
changes on the clock edge, so a plain clause left the reset's own cycle
checked in the simulator alone, and a property that began in that cycle and
ended after it could fail there. The guard correlator's clear is taken the same
way. A property that looks back into the reset's cycle from the cycle after
it, as ``a_pre_active_until_done`` does, leaves that cycle out by its own
term. The properties disabled by ``rst_n`` alone hold across the software
reset and are checked in its cycle too, among them the output beat that
stays offered (``a_beat_stable``) and the reset's own effects
(``sync_state_idle``, ``a_index_restart``, ``a_sw_rst_words``).

Known failures
--------------

Every check of the top-level testbench has a name, which its error line
carries (``ERROR [cell]: ...``), and the bench's last report names the checks
that failed (``failed checks: symbol_mer``, or ``none``). A check that names
nothing is ``general``. A line of ``dv/known_failing.list`` gives the test, its
simulators (``verilator``, ``sim`` or both, comma-separated), the checks it
excuses, comma-separated, and the reason. A test may have several lines, so a
missed requirement is listed apart from a stricter bound of the same run.

A failed run counts as a known failure only if it ended at its own report and
every check that failed is named for that test and simulator. A time-out, a
crash, a run that stopped before its report or any other failed check fails
``make test``. The simulator runs on after a bound checker's assertion, so the
runner looks for the simulator's own error lines in the log and counts them as
the check ``assertion``. Verilator stops at the assertion, before the report.

.. list-table::
   :header-rows: 1

   * - Check
     - What fails it
   * - ``symbol_mer``
     - An output symbol's MER under the reference receiver on its own window
       and words by more than the per-symbol bound
   * - ``run_mer``
     - The MER of the whole run, or of the stretch after settling, against the
       real-arithmetic receiver (requirement 3(b))
   * - ``cell``, ``csi``
     - An equalized cell or its CSI outside the tolerance of the reference
   * - ``field``
     - TUSER or TLAST fields, a symbol cut short or output that should not be
   * - ``stream``
     - An AXI4-Stream beat changed before it was taken, or unknown bits
   * - ``cell_count``
     - Fewer cells compared than the test needs
   * - ``drop``
     - Symbols missing without a reason, or no drop where one must occur
   * - ``output_start``
     - The first output symbol
   * - ``timing``
     - A window's symbol timing outside its bound from the first path
   * - ``update_sample``
     - A gap whose update sample is not the specification's
   * - ``front_end``
     - A front-end window below its bound against the replayed words
   * - ``window_edge``
     - A window edge that carries a word change
   * - ``window``
     - An output symbol that no window of the core matched
   * - ``words``
     - FREQ_WORD or RATE_WORD against the channel, or their steps after
       settling
   * - ``state``
     - STATE, LOCK, the adopted parameters or PRE_INDEX as the monitor polls
       them
   * - ``register``
     - A register read against its expected value
   * - ``interrupt``
     - The interrupt pin or an IRQ_STATUS bit
   * - ``counter``
     - A statistics counter
   * - ``apb``
     - APB wait states or PSLVERR
   * - ``reset``
     - Outputs during reset, or the first cycle after it
   * - ``watchdog``
     - A hang: the test not finished in time, or the last symbol not output
   * - ``assertion``
     - An error line of the simulator's own, such as a failed assertion

Runs outside CI
---------------

``make test-long`` runs ``dv/tests_long.list``: the 16K and 32K runs, the
slowly moving channels, the twelve-tap preamble runs, the readout turn's run
with a backoff of 65,535 and 500 preambles on a third seed in one run on both
channels (``top_acq_flat_500``, ``top_acq_twelve_500``). ``make test`` runs the 1K and 2K
tests in both simulators and the 4K and 8K runs in the simulator only, which
is about three times faster than Verilator on them.
