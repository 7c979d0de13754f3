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
     - 64 to 32K points against NumPy (16K and 32K on full-scale and
       low-level random input, written at start-up by the vector script),
       SQNR and the worst bin against the error's spread, radix-2 pass,
       block floating point, preamble transform, fill, swap and abort, the
       delay-line port
   * - ``unit_pmap``
     - Carrier typing against a model of the spec's rules, backpressure,
       aborts, count mismatch, table access under load, the late-readout
       check at the fill sample the specification gives (DR-14)
   * - ``unit_chest``
     - Equalized cells and CSI against a real-arithmetic model on a flat and
       a two-tap channel, grid hold, exponent changes, aborts; the time
       filter's step response with exponent changes under it, its
       re-initialization by P2 symbols and by symbols taken back, the
       Catmull-Rom kernel and the band edges against double precision, and
       all four estimator combinations at 30 dB SNR
   * - ``unit_trk``
     - Additive word updates and the integer search at 1K to 32K; each
       loop's step for one pair against real arithmetic on the taps; skipped
       pairs (DR-9, DR-15); the MER of a block; the MER loss count (DR-13);
       closed loops at 1K, 2K with a carrier ramp, and 32K at 45 ppm (DR-6)
   * - ``unit_fdi``
     - Output order against a model of the spec's generator in both modes,
       flush, count mismatch (DR-3), aborts, backpressure, software reset,
       symbols abandoned after a late readout taken at full rate under a
       stalled output (DR-14)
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

- Loss of lock on a low MER (DR-13) at the top level: in tracking, offset
  the carrier by 0.86 carrier between two preambles; tracking must end and
  re-acquire.
- Pilots during a stall (DR-14): hold ``tready`` low for many symbols while
  the carrier drifts; no buffer may be taken back, the abandoned symbols
  must be counted, and the first cells after the stall must be within
  tolerance.
- The loops at the top level: plus and minus 50 ppm, a carrier ramp, pairs
  across a preamble (DR-9) and 32K at 45 ppm (DR-6).
- MER at 8K and 32K on the three channels (requirement 3(b)) and 500
  preambles at 10 dB (requirement 3(c)) at the top level.
