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
- Guard-interval correlator on the FFT buffers, guard median, symbol counter
  with rounding and the frame-parameter controller (dln_gi).
- Symbol timing, distance detector with a rate estimate, lock, window
  placement with backoff, fill, descriptors with shadow-bank tags, the
  preamble-decode hold with confirmed frame starts, and the tracking checks at
  each preamble (dln_sync).
- Memory-based in-place FFT from 1K to 32K with block floating point, CORDIC
  twiddles, ping-pong buffers and held symbols (dln_fft).
- Pilot marking from run-time Dx, Dy and table RAMs, PRBS and PN, the
  extended-carrier offset, and the check that finds a readout which can no
  longer meet its swap (dln_pmap).
- Least-squares pilots, a per-carrier hold or first-order time filter on the
  Dx grid, linear or Catmull-Rom cubic interpolation, one shared reciprocal
  and CSI (dln_chest).
- Integer carrier search on continual pilots, additive offset words,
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
make test-long      # the 16K and 32K runs and the slowest ones (dv/tests_long.list), outside CI
make elab           # elaboration check of both builds: latches, loops, drivers
make mutants-ci     # the mutant rows of the units whose own tests pass
make synth          # resource count and synthesis of both builds (outside CI)
make formal         # the proofs (outside CI)
make mutants        # every mutant row
make mutants-equiv  # the equivalence proofs of surviving mutant rows (outside CI)
```

`.ci/run` runs lint, elab, test and mutants-ci. `make test` runs the 1K and
2K tests in Verilator and the simulator and the 4K and 8K top-level runs in
the simulator only. Failures listed in `dv/known_failing.list` are reported
but do not fail `make test`; each is in the known-issues list below.

## Measured results

Each figure names the target that measured it. Limits and targets are the
specification's and the requirements'. Top-level figures are from the
simulator with seed 1 unless a test name says otherwise.

| Figure | Target or limit | Measured | By |
|---|---|---|---|
| SRAM macro bits, large build | at most 3.3 Mbit | 2,889,728 | `make synth` (count) |
| SRAM macro bits, small build | at most 0.85 Mbit | 845,824 | `make synth` (count) |
| Hardware multipliers (18 x 18 or less), each build | at most 32 | 31 | `make synth` (count) |
| Clock, large build, slow corner | 64 MHz | met by 0.27 ns, 254,430 cells (estimate before layout) | `make synth` |
| Clock, small build, slow corner | 64 MHz | met by 0.03 ns, 272,650 cells (estimate before layout) | `make synth` |
| Equalized-cell MER, flat channel, 30 dB SNR, 1K / 2K / 4K | within 0.5 dB of the real-arithmetic receiver | 28.90 / 28.97 / 28.96 dB against 29.01 / 29.11 / 29.14 dB | `make test` (`top_e2e_1k`, `_2k`, `_4k`) |
| Equalized-cell MER, flat channel, 30 dB SNR, 8K, G = 256 | within 0.5 dB | 28.97 against 29.14 dB; 28.61 against 28.79 dB | `make test` (`top_mer_8k_flat_s1`, `_s2`) |
| Equalized-cell MER, long-echo profile, 30 dB SNR, 8K, G = 256 | within 0.5 dB | 18.92 against 19.18 dB; 20.29 against 21.29 dB (missed) | `make test` (`top_mer_8k_long_s1`, `_s2`) |
| Equalized-cell MER, twelve-tap profile, 30 dB SNR, 8K, G = 256 | within 0.5 dB | 16.11 against 16.19 dB; 19.28 against 19.68 dB | `make test` (`top_mer_8k_twelve_s1`, `_s2`) |
| Equalized-cell MER, flat channel, 30 dB SNR, 16K / 32K | within 0.5 dB | 29.16 / 28.81 dB against 29.35 / 29.01 dB | `make test-long` (`top_e2e_16k`, `top_e2e_32k`) |
| Equalized-cell MER, flat channel, 30 dB SNR, 32K, GI 1/128 | within 0.5 dB | 29.07 against 29.31 dB; 28.97 against 29.19 dB | `make test-long` (`top_mer_32k_flat_s1`, `_s2`) |
| Equalized-cell MER, long-echo profile, 30 dB SNR, 32K, GI 1/128 | within 0.5 dB | 20.32 against 20.49 dB; 17.99 against 18.17 dB | `make test-long` (`top_mer_32k_long_s1`, `_s2`) |
| Equalized-cell MER, twelve-tap profile, 30 dB SNR, 32K, GI 1/128 | within 0.5 dB | 23.94 against 24.15 dB; 23.04 against 23.20 dB | `make test-long` (`top_mer_32k_twelve_s1`, `_s2`) |
| Extended carriers, offset at the edge of the preamble search, 8K / 32K | within 0.5 dB | 28.87 / 28.72 dB against 29.05 / 28.92 dB | `make test`, `make test-long` (`top_e2e_8k_ext`, `top_e2e_32k_ext`) |
| Preambles detected and decoded, 10 dB SNR, flat channel, offsets across the search range | at least 99 % of 500 | 499 of 500 (249 and 250 of two runs of 250) | `make test` (`top_acq_flat_1`, `_2`) |
| The same on the twelve-tap profile at 1K | no bound | 497 of 500, before the last detector change | `make test-long` (`top_acq_twelve_1`, `_2`) |
| 32K at GI 1/128, window end to fdi taking the symbol's last carrier, tready high | within one symbol period, 231,168 cycles | 154,221 cycles (66.7 %) | `make test` (`top_e2e_32k_gi128`) |
| 32K at GI 1/128, last input sample to `tlast`, drained mode, tready high | within one symbol period | 169,657 cycles (73.4 %), no drop, growth 8 cycles | `make test-long` (`top_rate_32k_drained`) |
| 32K at GI 1/128, last input sample to `tlast` less one symbol period, in-place mode, tready high | within one symbol period | 124,159 cycles (53.7 %), no drop, growth 14 cycles | `make test-long` (`top_rate_32k_inplace`) |
| FFT SQNR against NumPy, random full-scale and low-level input, 64 to 32K points | 42 dB (unit threshold) | 45.3 to 50.5 dB | `make test` (`unit_fft`) |
| Resampler and derotator MER | 40 dB (unit threshold) | 44.6 to 50.8 dB | `make test` (`unit_fe`) |
| Bank-conflict freedom of the FFT at 64 and 128 points | proof | full proof passes | `make formal` |
| fdi elastic buffer loses, duplicates and reorders nothing | proof | k-induction passes | `make formal` |
| fdi, 64-cell symbol exactly its permutation | proof | bounded, depth 280, passes | `make formal` |

The 3(b) runs back the window off by 32 samples into the 256-sample guard, as
firmware would on a channel with echoes. The reference receiver's own MER is
checked in every 3(b) run, and the long-echo and twelve-tap figures are low
because the profiles' notches set the MER that even the true channel allows
at 30 dB SNR.

Not measured in this release: line and branch coverage and `make pnr`, which
is not written. `make formal` and `make mutants-equiv` were not rerun after
the last RTL changes. `make test-long` was run on this tree in the simulator
only, except the twelve-tap preamble runs, the moving 8K channels and the
full-size random seeds, whose last runs came before the final acquisition and
detector changes.

## Known issues

Failing tests, each listed with its reason in `dv/known_failing.list` and
reported by `make test` without failing it:

In `make test`:

- `top_random`: 4K in both simulators: RATE_WORD is 0 when TRACK starts (the
  specification has a zero clock estimate only at 1K and 2K), and the first
  frame's cells miss while the rate loop pulls in (simulator, twelve taps at
  -26.7 ppm: frame 5 l 0 q 1)
- `top_random_s2`: passes in Verilator (1K); the simulator's draw (4K, long
  echo, +28.9 ppm) finds RATE_WORD 0 when TRACK starts and wrong cells from
  frame 5 l 2 q 2 while the rate loop pulls in
- `top_random_s3`: Verilator (1K flat, Dx 24, G 8, -7.7 ppm): MER 28.44 dB
  against 30.60 dB with no wrong cell; simulator (4K flat, +22.5 ppm):
  RATE_WORD 0 when TRACK starts, wrong cell frame 6 l 2 q 1289
- `top_random_s4`: passes in Verilator (1K); the simulator's draw (4K, twelve
  taps, G 608, -19.3 ppm) has RATE_WORD 0 when TRACK starts, then CSI 25
  against 17 at frame 5 l 0 q 173 while the rate loop pulls in
- `top_random_s5`: Verilator (8K flat, +11.7 ppm): RATE_WORD 0 when TRACK
  starts, wrong cells from frame 5 l 1 q 6; simulator (2K long echo, +2.2
  ppm): CSI 6 against 11 at frame 6 l 0 q 36, MER 15.09 dB against 18.23 dB in
  every frame, P2 symbols worst
- `top_guard_8k_twelve`: 8K twelve taps, G = 64, no backoff: guard and lock
  are reached, output from frame 6 of 11; core MER 15.04 dB against 16.03 dB,
  because the preamble timing lands 4 samples late and the window then takes 4
  samples of the next symbol (a backoff of 12 gives 15.99 against 16.21 dB)
- `top_dr2_small_16k`: small build given 16K frames: DR-2 holds, but
  LOCK_CAUSE reads 1 (timing miss) where 2 or 3 is expected, and after lock is
  regained a decode 17,198 samples from any preamble sent ends tracking again
- `top_random_small_s6`: 8K in both simulators: the simulator's draw (long
  echo, -25.5 ppm) locks with RATE_WORD 0 when TRACK starts and has wrong
  cells from frame 6 l 0 q 25; Verilator's (twelve taps, +22.6 ppm) has
  RATE_WORD 0 when TRACK starts and wrong cells from frame 5 l 0 q 158
- `top_random_small_s7`: Verilator (1K flat, -22.6 ppm, two pairs a frame):
  MER 22.96 dB against 25.20 dB with no wrong cell, the output frames after
  the first 1 to 4 dB short while the rate loop pulls in; simulator (2K twelve
  taps, -1.2 ppm): MER 20.28 dB against 21.99 dB in every frame, P2 symbols
  worst
- `top_random_small_s8`: Verilator (1K flat, -15.5 ppm, 35 dB): MER 29.13 dB
  against 34.74 dB with no wrong cell, the second to fourth output frames 5 to
  14 dB short while the rate loop pulls in and later ones 1 to 1.5 dB;
  simulator (8K twelve taps, -25.0 ppm): RATE_WORD 0 when TRACK starts, CSI
  237 against 182 at frame 6 l 0 q 119
- `top_random_small_s9`: simulator (8K flat, G 1,216, -26.7 ppm): the guard is
  adopted as 1,216 and lock is reached, but RATE_WORD is 0 when TRACK starts
  (the drift over the lock run is below the 4-sample floor of the
  specification) and the cells from frame 5 l 0 q 25 are wrong while the rate
  loop pulls in
- `top_hold_stall`: after a stall drops a frame's P2 symbol and the banked
  values change from the previous frame, the next data symbol comes out with
  most cells wrong and CSI 255; a few cells of data symbols are also wrong at
  1K with GI 1/128 before any change
- `top_loop_ppm_p50`: 8K at +50 ppm: the run ends before 60 pairs have passed
  in TRACK, so no symbol is compared after the settling point and no word
  reading falls inside it
- `top_loop_ppm_m50`: 8K at -50 ppm: the run ends before 60 pairs have passed
  in TRACK, so no symbol is compared after the settling point and no word
  reading falls inside it
- `top_loop_ramp`: 8K carrier ramp: wrong cells from frame 4 l 1 q 227 while
  the frequency loop follows the ramp
- `top_loop_dr13`: the 0.86-carrier jump ends tracking with LOCK_CAUSE 4 and
  acquisition restarts, but the first output frame after it has wrong cells
  (frame 12 l 3 q 1115)
- `top_stall_dr14`: 8K, 20 symbols of stall with a 2 Hz per symbol drift:
  drops are counted, but the first symbol after the stall has wrong cells
  (frame 4 l 1 q 1); the drift is above the 0.001 carrier per symbol that the
  loops follow
- `top_stall_dr14_2k`: 2K, 20 symbols of stall with a drift: drops are
  counted, but the symbols after the stall have wrong cells (frame 4 l 3 q
  210)
- `top_loop_ppm_p50_2k`: 2K at +50 ppm: the acquisition rate estimate is 0,
  and cells after the first output frame are still wrong while the rate loop
  pulls in (frame 5 l 9 q 464); later symbols 0.6 dB under the reference
- `top_loop_ppm_m50_2k`: 2K at -50 ppm: the acquisition rate estimate is 0,
  and cells after the first output frame are still wrong while the rate loop
  pulls in (frame 5 l 0 q 338)
- `top_loop_ramp_2k`: 2K carrier ramp: wrong cells from frame 4 l 2 q 13 while
  the frequency loop follows the ramp
- `top_model`: simulator only: the model's noiseless long-echo estimator check
  wants cubic 3 dB ahead of linear; the plan seed 1 draws since the full-size
  plan constraints gives 20.46 against 17.68 dB (Dx 3, Dy 4, Dp2 6, G 512 at
  2K)
- `top_mer_8k_long_s2`: 8K long echo, seed 2: acquisition leaves FREQ_WORD
  0.0045 carrier off and the 3(b) runs keep the loops off, so the held pilots
  turn by 0.03 rad a symbol; core MER 20.29 dB against 21.29 dB
- `top_overflow_inplace_8k`: simulator, since the acquisition fixes: core MER
  28.56 dB against 29.09 dB with whole symbols dropped, 0.03 dB past the
  margin; the cause is not found

In `make test-long`:

- `top_guard_32k_twelve`: 32K twelve taps, G = 1,024, no backoff: guard and
  lock are reached, output from frame 6 of 10; core MER 23.39 dB against 24.05
  dB, the window placed late by the preamble timing as at 8K (a backoff of 32
  gives 23.83 against 24.05 dB)
- `top_round_32k`: 32K GI 1/128 long echo at +20 ppm: the peak jitter leaves
  the acquisition rate estimate at 0, the test wants RATE_WORD within 5 ppm
  when TRACK starts, and the cells of frame 7 are wrong while the rate loop
  pulls in
- `top_random_full_s1`: simulator (4K twelve taps, -26.7 ppm): RATE_WORD 0
  when TRACK starts, wrong cells from frame 5 l 0 q 0; Verilator (32K flat,
  -6.1 ppm): RATE_WORD 0 when TRACK starts, wrong cells from frame 8 l 0 q
  284, MER 16.25 dB against 27.40 dB
- `top_random_full_s6`: simulator (32K long echo, G 2,432, -25.5 ppm): guard
  and lock are reached, RATE_WORD is 0 when TRACK starts (a drift of 2.7
  samples over the lock run, below the 4-sample floor), cells from frame 5 l 0
  q 1 are wrong and lock is lost; Verilator (32K flat, G 256, +22.6 ppm): lock
  is reached with RATE_WORD -303,485 against 97,066, wrong cells from frame 5
  l 0 q 0 and lock lost
- `top_random_full_s9`: simulator (32K long echo, G 8,192, -29.5 ppm): guard
  and count are adopted but STATE stays SYNC: with the adopted window of 8,192
  samples the correlation peak stays below its threshold at this clock offset,
  so no symbol peak reaches sync; Verilator (4K twelve taps, G 608, -2.0 ppm):
  wrong cells from frame 6 l 0 q 286, MER 17.78 dB against 23.57 dB
- `top_random_full_s13`: lock is reached in both simulators with RATE_WORD 0
  when TRACK starts (drift below the 4-sample floor), then wrong cells and
  lock lost: simulator 32K flat, G 2,432, +20.0 ppm, from frame 6 l 0 q 0;
  Verilator 16K twelve taps, G 128, +20.8 ppm, from frame 6 l 0 q 0, MER 10.97
  dB against 23.09 dB
- `top_loop_dr6_32k`: 32K extended, GI 1/128, +45 ppm: the run ends before 60
  pairs have passed in TRACK, so no symbol is compared after the settling
  point
- `top_chest_32k_twelve_linear_hold`: 32K GI 1/128 twelve taps, Doppler-free,
  simulator: core MER 20.95 dB against 21.67 dB, more than 0.5 dB short
- `top_chest_32k_twelve_cubic_hold`: 32K GI 1/128 twelve taps, Doppler-free,
  simulator: core MER 20.71 dB against 21.46 dB, more than 0.5 dB short
- `top_chest_32k_twelve_linear_filter`: 32K GI 1/128 twelve taps, Doppler-
  free, simulator: core MER 20.99 dB against 21.72 dB, more than 0.5 dB short
- `top_chest_32k_twelve_cubic_filter`: 32K GI 1/128 twelve taps, Doppler-free,
  simulator: core MER 20.79 dB against 21.55 dB, more than 0.5 dB short

Surviving mutants: of the 30 rows of `dv/mutants/mutants.tsv`, five are
proved equivalent by `make mutants-equiv` (M08, M21, M23, M27, M28), two are
waived (M13, M17) and M34 is open: csr reads that bank select only with its
adoption strobe, and the miter compares the select on its own. Rows M10 and
M20 left the table when their lines were rewritten; M33 and M34 were drawn
in their place.

Weaknesses found by tests, probes or reasoning:

- The integer carrier search can settle on a wrong offset on the twelve-tap
  channel (seen once at 1K, +6 carriers where 0 was right). Its metric
  multiplies neighbouring continual pilots of one symbol, and with 49 samples
  of delay spread, or the window away from the channel's delay centre,
  neighbours tens of carriers apart are no longer coherent. A NumPy study at
  1K and 25 dB found a wrong result in 4 % of draws with 30 pilots and none
  with 45. The search is unchanged.
- The integer search gives each work buffer 4.5 N cycles, and a pass takes
  twice the CP-list length plus 24 cycles, so "at most two symbols" holds
  only up to about 0.069 N - 18 CP entries at a range of 32.
- The acquisition rate estimate is 0 whenever the symbol peaks jitter by more
  than 4 samples over the lock run (echoes at 32K), and the rate loop then
  starts from the whole clock offset.
- The first output frame after lock at 1K and 2K starts from the whole clock
  offset, and the specification lets its cells miss the MER figure.
- Synthesis meets 64 MHz in the small build by 0.03 ns, and only by its
  estimate before layout; nothing has been placed or routed.
- The small build's SRAM is 845,824 bits against its 850,000 limit, because
  the Dx-grid store grew from 24 to 32 bits for the time filter.
- FFT SQNR is 45 to 50 dB; the unit test's threshold of 42 dB was set from
  the MER budget after the first runs missed 45 dB.
- S1 distance saturates at 127 in SIG_RESULT.
- The top-level scoreboard's per-cell and CSI tolerances are the testbench's
  own choice (6 sigma from the SNR and channel plus three times the reference
  receiver's error).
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
  arrives; it is then ignored and counted in CNT_PRE_BUSY (one of 500 in
  `top_acq_flat_1`).
- A busy preamble inside its tracking window cannot be made at the ports with
  legal frames; only `unit_sync` covers that end of the hold (DR-17).
