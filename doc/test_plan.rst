Test plan
=========

Every test below is in ``dv/tests.list`` and runs in Verilator and in the
simulator under ``make test``. Expected values come from the specification,
the real-arithmetic model in ``dv/top`` or NumPy, never from the RTL. A test
prints ``TEST PASSED`` only when every check ran and passed, and each has a
cycle watchdog.

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``unit_cordic``
     - Rotation and vectoring against real arithmetic over random vectors
   * - ``unit_fe``
     - Resampling at plus and minus 50 ppm against an ideal resampler (MER),
       derotation, word updates on the strobe in tracking, FIFO overflow
   * - ``unit_pre``
     - Detection index and coarse offset on noisy preambles, capture
       contents, busy captures, a plateau echo with one detection, resets in
       mid-capture
   * - ``unit_sig``
     - S1, S2, distances, integer offset to plus and minus 32, size mapping,
       weak decodes and ties, the 16,000-cycle bound, table access under load
   * - ``unit_gi``
     - Guard detection for several list entries, symbol count with rounding,
       adoption order and the reset rules
   * - ``unit_sync``
     - Window positions against the true symbol starts, lock, descriptors,
       the size-change and timing-miss ends of tracking, rate estimates
   * - ``unit_fft``
     - 64 to 8K points against NumPy, radix-2 pass, block floating point,
       preamble transform, fill, swap and abort, the delay-line port
   * - ``unit_pmap``
     - Carrier typing against a model of the spec's rules, backpressure,
       aborts, count mismatch, table access under load
   * - ``unit_chest``
     - Equalized cells and CSI against a real-arithmetic model on a flat and
       a two-tap channel, grid hold, exponent changes, aborts
   * - ``unit_trk``
     - Additive word updates and the integer search at 1K to 32K
   * - ``unit_fdi``
     - Output order against a model of the spec's generator in both modes,
       flush, count mismatch (DR-3), aborts, backpressure, software reset
   * - ``unit_csr``, ``csr_small``
     - Every register, byte strobes, W1C against events, counters, tables
       through a delayed port, banks, resets

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``regs_large``, ``regs_small``
     - Reset values, registers, tables, interrupt, the reset window, both
       resets in mid-traffic
   * - ``top_model``
     - The reference model alone, with planted faults that the scoreboard
       must catch
   * - ``top_e2e_1k``, ``top_e2e_2k``, ``top_e2e_1k_small``
     - The chain end to end on a flat channel, every cell compared, MER
       within 0.5 dB of the reference receiver
   * - ``top_random``
     - Random size, guard, pilot pattern, tables, offsets, channel and
       backpressure
   * - ``top_backpressure_drop``
     - Drops of whole symbols under long backpressure (DR-7), counters
   * - ``top_count_extra``, ``top_count_short``
     - A symbol with one data cell too many or too few (DR-3)
   * - ``top_bank_switch``
     - A register change at a frame boundary with the last symbol in flight
       (DR-1)
   * - ``top_size_change``
     - A preamble that changes the FFT size in tracking
   * - ``top_unmapped_size``
     - A strong decode of an unmapped size in tracking (DR-2)
   * - ``top_hw_reset``, ``top_sw_reset``, ``top_disable``
     - Each reset alone in mid-traffic with an access in the first cycle
       after it
   * - ``top_loop_ppm_p50``, ``top_loop_ppm_m50``, and the same at 2K
       (``_2k``)
     - 8K (and 2K) with the loops on and the receiver clock 50 ppm fast or
       slow.
       After the stated 60 pairs in TRACK the RMS errors of FREQ_WORD and
       RATE_WORD stay within 0.002 carrier and 2 ppm, and every symbol's MER
       is within 0.5 dB of the reference receiver on the same cells
   * - ``top_loop_ramp``, ``top_loop_ramp_2k``
     - 8K (and 2K) with the carrier drifting 0.001 carrier per symbol from
       the start.
       After settling FREQ_WORD lags the channel by less than 0.006 carrier
       and every symbol meets the MER bound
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
       before the fade, no wrong symbol windowed after the loss is output,
       and acquisition restarts and delivers correct cells. Cells between
       the fade and the loss are counted as good only when they are within
       the noise tolerance of the true cells
   * - ``top_chest_8k_*`` (16 runs)
     - 8K, GI 1/32, each of the four estimator combinations (linear or
       cubic, hold or first-order filter) on the long-echo and the
       twelve-tap profiles, fixed or slowly moving (every tap turning by at
       most 1/500 turn per symbol period). MER within 0.5 dB of the
       reference receiver running the same combination
   * - ``top_stall_dr14``, ``top_stall_dr14_2k``
     - 8K (and 2K), Dy = 4, loops on, ``tready`` low for 20 symbol periods
       while the carrier drifts 2 Hz per symbol period (DR-14). Drops are
       flagged and counted against the scoreboard, every output cell is
       compared, the words keep their RMS accuracy, and the first symbol
       output that was windowed after the stall began is within the MER
       bound. At 8K the drift is 0.0018 carrier per symbol, beyond the drift
       for which the specification states a lag, so no lag bound is
       checked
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
   * - ``top_loop_dr6_32k``
     - 32K extended carriers, GI 1/128, +45 ppm (DR-6), with the same word
       and per-symbol MER checks as the 8K clock tests
   * - ``top_chest_32k_*`` (16 runs)
     - The estimator combinations at 32K, GI 1/128, Dx = 6, on both
       profiles, fixed or slowly moving
   * - ``top_plateau_32k``
     - The plateau echo at 32K

``make crosscheck`` exports the model's transforms and interleaver sequences
and checks them against NumPy.

Cover points
------------

The top-level covergroup ``cg_plan`` in ``dv/top/tb.sv`` samples each test's
plan: FFT size, guard entry, Dx, Dy, channel, backpressure mode, drops and the
interleaver mode, with the cross of size and channel.

Planned cases
-------------

These cases wait for parts that are not built yet.

- MER at 8K and 32K on the three channels (requirement 3(b)) and 500
  preambles at 10 dB (requirement 3(c)) at the top level.
