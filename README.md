# Dillon-DEMOD

dln_ is an OFDM terrestrial-broadcast demodulator core for IHP SG13G2 at
64 MHz. It takes 12-bit I/Q samples, finds and decodes the preamble, measures
the guard interval and frame length, locks the symbol timing, transforms each
symbol on a shared memory-based FFT, estimates the channel from pilots, tracks
the carrier and sample-clock offsets, and delivers de-interleaved data cells
with CSI on AXI4-Stream. Firmware controls it over APB4 and loads every
table; no broadcast standard's table is built in.

```
in -> fe -+-> pre --(capture banks)--> fft (preamble) --> sig
          +-> gi  <--(symbol buffers as delay line, acquisition)
          +-> sync --fill--> fft (symbol) --readout--> pmap --> chest --> fdi --> AXI4-Stream
                                         trk <-- pilot taps
   trk --> fe (frequency, phase and rate words)     csr <--> every unit (APB4, irq)
```

The specification is `doc/interface.rst`, the unit plan `doc/architecture.rst`,
the review of the plan `doc/design_review.rst` and the test plan
`doc/test_plan.rst`.

## Features

Each item runs in `make test` (see the known issues for what fails):

- Sample input with a 4-entry FIFO, overflow flag and counter; a Farrow
  resampler with 16-tap branch filters and a CORDIC derotator (dln_fe).
- Preamble correlator, adaptive threshold, gradient peak search with plateau
  hold-off, coarse fractional offset and part-A capture (dln_pre).
- Preamble transform on the shared FFT, integer offset search over plus or
  minus 32 preamble carriers and a narrow range once a decode is accepted,
  differential decode, descrambling and minimum Hamming distance over
  loadable signatures (dln_sig).
- Guard-interval correlator on the FFT buffers (smoothed from 16K, and over
  more samples at 32K, against the clock offset), guard median, fractional
  offset from the vector sum of the symbol peaks, symbol counter with rounding
  and the frame-parameter controller (dln_gi).
- Symbol timing, distance detector, lock, a clock estimate from the preamble
  starts, window placement with a fixed advance and a backoff, fill,
  descriptors with shadow-bank tags, the preamble-decode hold with confirmed
  frame starts, the symbols before the output read out for the loops with a
  programmable number of whole warm frames, the preamble arrival averaged in
  blocks after a first block of one frame, and the tracking checks at each
  preamble (dln_sync).
- Memory-based in-place FFT from 1K to 32K with block floating point, CORDIC
  twiddles, ping-pong buffers and held symbols (dln_fft).
- Pilot marking from run-time Dx, Dy and table RAMs, PRBS and PN, the
  extended-carrier offset, and the check that finds a readout which can no
  longer meet its swap (dln_pmap).
- Least-squares pilots, a per-carrier hold or first-order time filter on the
  Dx grid, linear or Catmull-Rom cubic interpolation, one shared reciprocal
  and CSI (dln_chest).
- Integer carrier search on neighbouring continual pilots, each cell turned
  back by the window advance, additive offset words,
  fine-frequency, common-phase and sample-clock loops with PI filters on
  pairs of consecutive data symbols, pilot-based MER and the loss of lock on
  a low MER (dln_trk).
- Frequency de-interleaver in one cell buffer, in-place or drained mode,
  flush, count-mismatch and drop handling, symbols abandoned at full rate
  after a late readout (DR-14), elastic buffer and AXI4-Stream output
  (dln_fdi).
- APB4 registers, two shadow banks with per-bank use counts, table
  apertures, status, MER and loss-of-lock cause, eleven counters and the
  interrupt (dln_csr), with a C header in `sw/dln_regs.h`.

Both builds come from one source: `rtl/dln_large.f` (1K to 32K) and
`rtl/dln_small.f` (1K to 8K).

## Layout

| Path | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, one folder per unit; `rtl/include/` shared definitions; `rtl/common/` RAM wrapper, FIFOs, skid buffer, reset synchronizer, CORDIC |
| `dv/unit/` | unit testbenches |
| `dv/top/` | class-based top-level environment: real-arithmetic transmitter, channel and receiver, driver, APB firmware, AXI sink, scoreboard; the tests in `tb.sv` and `tests_*.svh` |
| `dv/regs/` | register, table, interrupt and reset tests of the top |
| `dv/sva/` | bound assertion checkers |
| `dv/formal/` | SymbiYosys proofs |
| `dv/py/` | NumPy scripts: vector generators, the cross-check, the header check |
| `dv/tests/cases/` | test inputs the project writes, each with its generator named |
| `dv/mutants/` | the mutant table of deliberate test bugs, its scripts and the equivalence proofs |
| `syn/` | constraints and the resource count |
| `sw/` | C register header |
| `tools/` | everything that names the team's simulator and synthesis tools, with versions (`tools/README.rst`) |

## Running

```
make lint           # Verilator -Wall and slang on both builds
make test           # NumPy cross-check, header check, unit and top-level tests (dv/tests.list)
make elab           # elaboration check of both builds: latches, loops, drivers
make coverage       # line, branch and cover-point counts of the coverage set (dv/tests_coverage.list) in Verilator
make formal         # the proofs
make mutants        # every mutant row of dv/mutants/mutants.tsv against its test
make test-long      # the 16K and 32K runs and the slowest ones (dv/tests_long.list), outside CI
make synth          # resource count and synthesis of both builds (outside CI)
make mutants-equiv  # the equivalence proofs of surviving mutant rows (outside CI)
```

`.ci/run` runs lint, elab, test, coverage, formal and mutants. `make test`
runs the 1K and 2K tests in Verilator and the simulator and the 4K and 8K
top-level runs in the simulator only, with every unit's bound checkers.
Failures listed in `dv/known_failing.list` are reported but do not fail
`make test`; each is in the known-issues list below.

## Measured results

Each figure names the target that measured it. Limits and targets are the
specification's and the requirements'. Top-level figures are from the
simulator with seed 1 unless a test name says otherwise.

| Figure | Target or limit | Measured | By |
|---|---|---|---|
| SRAM macro bits, large build | at most 3.3 Mbit | 2,889,728 | `make synth` (count) |
| SRAM macro bits, small build | at most 0.85 Mbit | 845,824 | `make synth` (count) |
| Hardware multipliers (18 x 18 or less), each build | at most 32 | 31 | `make synth` (count) |
| Clock, large build, slow corner | 64 MHz | met by 0.32 ns, 267,601 cells (estimate before layout) | `make synth` |
| Clock, small build, slow corner | 64 MHz | met by 0.37 ns, 282,525 cells (estimate before layout) | `make synth` |
| Equalized-cell MER, flat channel, 30 dB SNR, 1K / 2K / 4K | within 0.5 dB of the real-arithmetic receiver | 28.86 / 28.96 / 28.97 dB against 29.01 / 29.11 / 29.14 dB | `make test` (`top_e2e_1k`, `_2k`, `_4k`) |
| Equalized-cell MER, flat channel, 30 dB SNR, 8K, G = 256, loops off | within 0.5 dB | 28.93 against 29.13 dB; 28.60 against 28.79 dB | `make test` (`top_mer_8k_flat_s1`, `_s2`) |
| Equalized-cell MER, long-echo profile, 30 dB SNR, 8K, G = 256, loops off | within 0.5 dB | 19.00 against 19.16 dB; 20.71 against 20.96 dB | `make test` (`top_mer_8k_long_s1`, `_s2`) |
| Equalized-cell MER, twelve-tap profile, 30 dB SNR, 8K, G = 256, loops off | within 0.5 dB | 15.80 against 16.20 dB; 19.38 against 19.60 dB | `make test` (`top_mer_8k_twelve_s1`, `_s2`) |
| Equalized-cell MER after the loops settle, 8K, G = 256, recommended TRK and warm frames, flat / long echo / twelve taps, seeds 1 and 2 | within 0.5 dB | 28.71 / 21.64 / 18.47 dB against 28.91 / 21.85 / 18.73 dB; 28.73 / 19.80 / 22.88 dB against 28.93 / 19.97 / 23.12 dB, over the whole output (twelve taps seed 1 fails the reference receiver's own check) | `make test` (`top_mer_loops_8k_*`) |
| Equalized-cell MER, flat channel, 30 dB SNR, 16K / 32K | within 0.5 dB | 29.15 / 28.81 dB against 29.35 / 29.01 dB, before this release's guard-correlator change at 32K (not rerun) | `make test-long` (`top_e2e_16k`, `top_e2e_32k`) |
| Equalized-cell MER, flat channel, 30 dB SNR, 32K, GI 1/128, loops off | within 0.5 dB | 28.83 against 29.31 dB; 28.85 against 29.19 dB (simulator) | `make test-long` (`top_mer_32k_flat_s1`, `_s2`) |
| Equalized-cell MER, long-echo profile, 30 dB SNR, 32K, GI 1/128, loops off | within 0.5 dB | 19.40 against 20.61 dB (missed); 18.23 against 18.38 dB (simulator) | `make test-long` (`top_mer_32k_long_s1`, `_s2`) |
| Equalized-cell MER, twelve-tap profile, 30 dB SNR, 32K, GI 1/128, loops off | within 0.5 dB | 23.70 against 24.10 dB (simulator); 22.96 against 23.20 dB before this release's guard-correlator change (not rerun) | `make test-long` (`top_mer_32k_twelve_s1`, `_s2`) |
| Extended carriers, offset at the edge of the preamble search, 8K / 32K | within 0.5 dB | 28.86 / 28.72 dB against 29.05 / 28.92 dB (the 32K figure before this release's guard-correlator change, not rerun) | `make test`, `make test-long` (`top_e2e_8k_ext`, `top_e2e_32k_ext`) |
| Integer carrier offset on the twelve-tap profile, offsets across the search range, with and without a backoff and with carrier jumps, 1K / 8K / 32K | the right offset in every trial | 64 / 35 / 12 of 64 / 35 / 12 trials (32K in the simulator) | `make test`, `make test-long` (`top_intoff_*`) |
| DR-6: 32K extended, GI 1/128, +45 ppm, loops on | lock, and MER within 0.5 dB of the real-arithmetic receiver after the settling point | locks; 28.98 against 29.32 dB over the output, and the 44 symbols after the settling point within 0.41 dB (both simulators) | `make test-long` (`top_loop_dr6_32k`) |
| Preambles detected and decoded, 10 dB SNR, flat channel, offsets across the search range | at least 99 % of 500 | 500 of 500 (250 and 250 of two runs of 250) | `make test` (`top_acq_flat_1`, `_2`) |
| The same on the twelve-tap profile at 1K | no bound | 499 of 500 (250 and 249), before this release's search, guard-correlator and window changes (not rerun) | `make test-long` (`top_acq_twelve_1`, `_2`) |
| 32K at GI 1/128, window end to fdi taking the symbol's last carrier, tready high | within one symbol period, 231,168 cycles | 154,221 cycles (66.7 %) | `make test` (`top_e2e_32k_gi128`) |
| 32K at GI 1/128, last input sample to `tlast`, drained mode, tready high | within one symbol period | 169,433 cycles (73.3 %), no drop, growth 14 cycles, before this release's changes (not rerun) | `make test-long` (`top_rate_32k_drained`) |
| 32K at GI 1/128, last input sample to `tlast` less one symbol period, in-place mode, tready high | within one symbol period | 123,929 cycles (53.6 %), no drop, growth 12 cycles, before this release's changes (not rerun) | `make test-long` (`top_rate_32k_inplace`) |
| FFT SQNR against NumPy, random full-scale and low-level input, 64 to 32K points | 42 dB (unit threshold) | 45.3 to 50.6 dB | `make test` (`unit_fft`) |
| Resampler and derotator MER | 40 dB (unit threshold) | 42.2 to 50.8 dB | `make test` (`unit_fe`) |
| Bank-conflict freedom of the FFT at 64 and 128 points | proof | full proof passes | `make formal` |
| fdi elastic buffer loses, duplicates and reorders nothing | proof | k-induction passes | `make formal` |
| fdi, 64-cell symbol exactly its permutation | proof | bounded, depth 280, passes | `make formal` |
| RTL lines and branches covered, every cover property hit | 90 % (requirement), every cover point | lines 98.6 % of 4,762, branches 97.0 % of 1,488, 32 of 32 cover properties hit, over the 20 tests of `dv/tests_coverage.list` (every unit and register test and four 1K top-level runs) | `make coverage` |

The 3(b) runs back the window off by 32 samples into the guard, as firmware
would on a channel with echoes, on top of the fixed advance of the window.
The loops-off runs keep TRK at 0, so they measure the acquisition estimates
and the fixed-point chain alone; the loops-on runs use the recommended TRK
and warm frames and compare only the symbols after the specification's
settling point. The reference receiver's own MER is checked in every 3(b)
run, and the long-echo and twelve-tap figures are low because the profiles'
notches set the MER that even the true channel allows at 30 dB SNR.

Run on this tree: `make lint`, `make elab`, `make test` in both simulators,
`make coverage`, `make formal`, `make mutants` (22 killed, the 8 others as
listed below), `make synth`, and from `make test-long` the 32K runs of DR-6,
the integer offset, the guard and MER on the twelve-tap profile, the flat and
long-echo MER, the rounding run and four full-size random seeds in the
simulator, with DR-6 and three random seeds (1, 6 and 13, all passing)
also in Verilator, and the eight 8K moving-channel estimator runs in the
simulator on the tree before the search change. Not run on this tree: the
rest of `make test-long` (the 16K runs, the 32K extended-carrier, rate and
estimator runs, the 500-preamble runs), whose figures above say so, and
`make mutants-equiv`, which now fails on M27 as described below. `make pnr`
is not written.

## Known issues

Failing tests, each listed with its reason in `dv/known_failing.list` and
reported by `make test` without failing it:

In `make test`:

- `top_random_small_s9`: simulator (8K flat, G 1,216, Dx 24, -26.7 ppm, 35 dB,
  four warm frames): no wrong cell, but the data symbols of every output frame
  are about 4.3 dB under the reference receiver (P2 symbols 0.6 dB), core MER
  30.37 dB against 34.39 dB; inferred, not confirmed: the window advance of 32
  samples turns the phase by 0.59 rad between pilots 24 carriers apart, which
  linear interpolation does not follow
- `top_mer_loops_8k_twelve_s1`: the reference receiver's own check: its MER is
  2.06 dB below the true-channel MER where the test allows 2.0, a limit from a
  1.5 dB budget that holds only for interpolated cells (the cells on held
  carriers lose about 1.4 dB with Dx 3, Dy 4); core 18.47 dB against 18.73 dB
- `top_loop_dr13`: both simulators: the 0.86-carrier jump ends tracking with
  LOCK_CAUSE 4 and no wrong cell, and after re-acquisition the output starts
  behind one warm frame, but the P2 symbol of frame 18, the first symbol after
  the 60-pair settling point, is 28.74 dB against 29.64 dB: the front end's
  derotator saturates one sample of its window (input magnitude about 2,285,
  rotated part 2,262 clipped to 2,047), because the specification keeps the
  derotated sample in 12 bits at the input's scale

In `make test-long`:

- `top_mer_32k_long_s1`: 32K long echo, seed 1, loops off: acquisition leaves
  FREQ_WORD about 0.006 carrier off on this channel; core MER 19.40 dB against
  20.61 dB (simulator)
- `top_round_32k`: 32K GI 1/128 long echo at +20 ppm, loops off: RATE_WORD
  2.05 ppm under the channel when TRACK starts (inside the 5 ppm check), and
  the residual turns the held pilots until CSI and cells are wrong from frame
  6 (l 0 q 3515: CSI 16 against 11; l 1 q 509); core MER 14.88 dB against
  18.58 dB (simulator)
- `top_random_full_s9`: simulator (32K long echo, G 8,192, -29.5 ppm, five
  warm frames): output from frame 10, wrong cells from frame 10 l 3 q 34
  (carrier 10166), core MER 22.68 dB against 24.41 dB; the guard correlator's
  fractional offset takes the clock offset's sample shift before the rate word
  is loaded (0.033 carrier off when TRACK started before the warm frames);
  Verilator's draw passed before the warm frames and was not rerun

Surviving mutants: of the 30 rows of `dv/mutants/mutants.tsv`, four are
proved equivalent by `make mutants-equiv` (M08, M21, M23, M28), two are
waived (M13, M17) and two are open. M34: csr reads that bank select only with
its adoption strobe, and the miter compares the select on its own. M27: the
proof that held for the search before the cell turn was added no longer ends
within its 40-minute limit on the larger search, so `make mutants-equiv`
fails on it until a stronger lemma is written. Rows M10 and M20 left the
table when their lines were rewritten; M33 and M34 were drawn in their
place.

Weaknesses found by tests, probes, reviews or reasoning:

- Open findings of the review of the warm frames and the search turn
  (`doc/design_review.rst`, DR-22 to DR-26): warm symbols keep no bank in use,
  which is safe only while TRACK.TOLERANCE is below about half a frame; the
  first arrival block of one takes any preamble detected in its window, so a
  false early detection moves the windows until the next block; with the
  clock estimate 0 at 32K and a MER loss threshold of 15 dB the warm pairs
  may all be held back by their quarter ratio, so the rate loop never pulls
  in; a SYNC.BACKOFF write after lock is not defined against the search's
  turn; and a CP list with no two pilots within N/32 carriers gives the
  search nothing and raises no flag.
- The integer search now turns each cell back by the window advance and uses
  only neighbouring continual pilots within N/32 carriers. A NumPy model of
  the metric (`dv/py/search_metric.py`) still finds a wrong result in about
  0.5 to 0.7 % of draws at 1K with 39 CP entries at 20 dB; with 57 entries,
  and at 8K and 32K, it found none.
- The front end keeps the derotated sample in 12 bits at the input's scale,
  so an input sample whose magnitude is above 2,047 (possible for any 12-bit
  I and Q pair) is clipped once it is rotated. In `top_loop_dr13` four
  samples clipped over the run, all in P2 symbols, and one of them costs
  frame 18's P2 symbol 0.9 dB. A wider front-end output or a scaled one
  would need a change of the specification's internal format and CSI scale.
- The integer search takes more than two symbols with a CP list longer than
  the specification's table (57 entries at 1K up to 1,105 at 16K, at the full
  range of 32).
- The acquisition clock estimate from the preamble starts is 0 at 8K and
  below with frames of a few symbols, and at 32K for offsets under about
  20 ppm, so the rate loop starts from the whole offset. Firmware therefore
  sets TRACK[23:20] to the whole warm frames that give the loops 10 pairs
  before the output, as the specification recommends and every test with the
  loops on does; with 4 to 7 symbols a frame that takes 2 to 10 frames of
  the input.
- The guard correlator's filter at 32K keeps the plateau at 50 ppm but about
  doubles the noise of the fractional offset with no clock offset: the 32K
  loops-off flat run `top_mer_32k_flat_s1` is now 0.48 dB under the reference
  against the 0.5 dB bound. At 32K with GI 1/16 or longer the shorter filter
  is kept, and timing did not lock above about 40 ppm at GI 1/8. The
  fractional offset is biased at 32K on the long echo with a large clock
  offset (`top_random_full_s9`), because the sample shift before the rate word
  is loaded turns the correlation phase, and a residual of 0.006 carrier
  stays with the loops off on the long echo at 32K (`top_mer_32k_long_s1`).
- At Dx 24 the fixed window advance of 32 samples turns the phase by about
  0.59 rad between neighbouring pilots, which linear interpolation does not
  follow; `top_random_small_s9` loses about 4 dB on its data symbols, and the
  cause is inferred from that figure, not confirmed.
- The random test's reference receiver now takes the core's own input with
  the channel's offsets removed, as the loop and estimator tests do, because
  with a noise draw of its own the per-cell CSI check near the echo notches
  compared two noise draws. The per-cell tolerance (6 sigma from the SNR and
  channel plus three times the reference receiver's error) and the CSI
  tolerance (2 plus 25 %, and 255 accepted from an expected 200) are the
  testbench's own; the specification states no CSI accuracy.
- The 3(b) self-check of the reference receiver allows 2.0 dB under the
  true-channel MER, from a budget of 1.5 dB that holds for interpolated cells
  only; with Dx 3 and Dy 4 the cells on held carriers lose about 1.4 dB on a
  channel with no notch, so `top_mer_loops_8k_twelve_s1` fails that check.
- The top-level benches bind every unit's checkers except the sig checker,
  whose decode bound is counted from the capture and holds only with the
  engine idle, as in its unit bench.
- A timing miss in tracking ends tracking at the preamble's strong decode,
  about 1,700 samples after its peak at 1K to 8K, so up to about two 1K
  symbols windowed on the old timing are output.
- Synthesis meets 64 MHz by 0.32 ns (large) and 0.37 ns (small) only by its
  estimate before layout, and the figure moved between a few hundredths and
  0.46 ns across this release's merges with little change in the logic.
  Nothing has been placed or routed.
- The small build's SRAM is 845,824 bits against its 850,000 limit, because
  the Dx-grid store grew from 24 to 32 bits for the time filter.
- FFT SQNR is 45 to 50 dB; the unit test's threshold of 42 dB was set from
  the MER budget after the first runs missed 45 dB.
- S1 distance saturates at 127 in SIG_RESULT.
- The register test allows at most one wait state, not exactly none, for a
  setup phase in the second cycle after `rst_n` rises.
- The fdi no-loss proof with output stalls is bounded at depth 184, which
  covers only the first 40 or so output beats of a 64-cell symbol.
- The late-readout check counts six cycles per fill sample and a margin of
  1,024 cycles, so a symbol can be abandoned a little earlier than it must.
  A late symbol programmed with cells whose carriers hold no data cell gives
  no cell, and fdi would then go on discarding until a later symbol with the
  same index.
- A configuration with no carriers ends a symbol with no beat and no drop,
  so its bank counts as in use until a software reset.
- A search that starts on a noise edge early in the correlation ramp can
  still hold the capture banks with a false decode while the real preamble
  arrives; it is then ignored and counted in CNT_PRE_BUSY (none in
  `top_acq_flat_1` and `_2`, one of 500 on the twelve-tap channel in
  `top_acq_twelve_2`).
- A busy preamble inside its tracking window cannot be made at the ports with
  legal frames; only `unit_sync` covers that end of the hold (DR-17).
