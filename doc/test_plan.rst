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
       mid-capture, a preamble after a wrap of the sample index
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
       preamble transform, fill, swap and abort, the delay-line port with its
       data zero outside read results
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

- Loss of lock on a low MER (DR-13): in tracking, offset the carrier by 0.86
  carrier between two preambles; tracking must end and re-acquire.
- Pilots during a stall (DR-14): hold ``tready`` low for many symbols while
  the carrier drifts; the first cells after the stall must be within
  tolerance.
- Loop pairs across a preamble (DR-9) and the rate loop at 32K and 45 ppm
  (DR-6).
- MER at 8K and 32K on the three channels (requirement 3(b)) and 500
  preambles at 10 dB (requirement 3(c)) at the top level.
