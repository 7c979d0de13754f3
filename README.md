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

- Sample input with a fixed gain of 5/16 in shifts and adds and a CORDIC
  derotator on every input sample (the frequency word counts per input
  sample), a 7-entry FIFO that holds every input within the rate rule, with
  overflow flag and counter, and a Farrow
  resampler with 16-tap branch filters that sees the centred spectrum; every
  rotation of every 12-bit input stays unclipped and the sample is rounded to
  12 bits once, at the output. In tracking the new words take effect at the
  sample that sync names in the middle of the gap between two windows
  (dln_fe).
- Preamble correlator, adaptive threshold with each branch held to its share
  by its length and a mean that forgets at half rate over a preamble's ramp
  after a quiet stretch, gradient peak search with plateau
  hold-off, a peak reported only where both branches' products add in
  phase (so symbols after a silence start no detection), coarse fractional
  offset and part-A capture (dln_pre).
- Preamble transform on the shared FFT, integer offset search over plus or
  minus 32 preamble carriers and a narrow range once a decode is accepted,
  differential decode, descrambling and minimum Hamming distance over
  loadable signatures (dln_sig).
- Guard-interval correlator on the FFT buffers (smoothed from 16K, and over
  more samples at 32K, against the clock offset), symbol peaks placed half
  way across the samples at the region's largest magnitude, regions that end
  only after W/32 samples below the threshold, guard median with no vote
  from a distance across a preamble from 8K, fractional offset from the
  vector sum of the symbol peaks on a regular period (those inside a
  preamble taken back at its decode) with the clock estimate times the
  spectrum's centroid taken out, symbol counter with rounding and the
  frame-parameter controller (dln_gi).
- Symbol timing, distance detector, lock, a clock estimate from the preamble
  starts with a 12-sample drift floor against echoes, window placement with a
  fixed advance and a backoff, the front end's update sample named in each
  gap with the next window's position fixed from then on (a backoff write
  takes effect at the first window whose gap was not yet named), fill,
  descriptors with shadow-bank tags, the window offset and the slot of a
  table of symbols in flight whose cancel bits carry take-backs to every
  unit, the preamble-decode hold with
  confirmed frame starts, the symbols before the output read out for the
  loops with a programmable number of whole warm frames, the preamble arrival
  measured against the timing with every move still waiting for a frame
  start and averaged in blocks of strong decodes of the current size, the windows
  behind a preamble off its expected start held until its decode or taken
  back at its report, and the tracking checks at each preamble (dln_sync).
- Memory-based in-place FFT from 1K to 32K with block floating point, CORDIC
  twiddles, ping-pong buffers and held symbols (dln_fft).
- Pilot marking from run-time Dx, Dy and table RAMs, PRBS and PN, the
  extended-carrier offset, every cell turned back by its own window's offset
  from its bin (a phase per symbol from the serial shift-add product that
  also forms dln_trk's clock term, and a CORDIC at one cell per cycle), and the check that finds a readout which can no longer meet
  its swap (dln_pmap).
- Least-squares pilots, a per-carrier hold or first-order time filter on the
  Dx grid, linear or Catmull-Rom cubic interpolation, one shared reciprocal
  and CSI (dln_chest).
- Integer carrier search on neighbouring continual pilots, each cell turned
  back by the searched window's own offset, additive offset words,
  fine-frequency, common-phase and sample-clock loops with PI filters on
  pairs of consecutive data symbols (warm pairs move only the rate word,
  whatever their quarter ratio), pilot-based MER, the loss of lock on a low
  MER, and a continual-pilot list with no usable pair reported in CFG_ERR
  and LOCK_CAUSE 5 (dln_trk).
- Frequency de-interleaver in one cell buffer, in-place or drained mode,
  address generators that examine 16 candidates a cycle, so a pass keeps up
  at every Nr,
  flush, count-mismatch and drop handling, symbols abandoned at full rate
  after a late readout (DR-14), symbols taken back by the cancel bit of
  their slot, which fdi releases when it starts the pass that outputs the
  symbol's first cell, elastic buffer and AXI4-Stream output (dln_fdi).
- APB4 registers, with the software reset and ENABLE from registers (a CTRL
  write completes with one wait state) and reset values that select the
  receiving mode (loops on, MER loss of lock on, one warm frame), two shadow
  banks with per-bank use counts that include warm symbols, table apertures, status, MER and loss-of-lock cause, eleven
  counters (CNT_FRAMES at the frame starts confirmed in TRACK), a STATE word whose
  fields always belong to one state, table RAM inputs that hold from a fall
  of rst_n to the next clock edge (the flops that drive them take rst_n at
  an edge), and the interrupt (dln_csr), with a C header in `sw/dln_regs.h`.

Both builds come from one source: `rtl/dln_large.f` (1K to 32K) and
`rtl/dln_small.f` (1K to 8K).

## Layout

| Path | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, one folder per unit; `rtl/include/` shared definitions; `rtl/common/` RAM wrapper, FIFO, reset synchronizer, CORDIC, serial product |
| `dv/unit/` | unit testbenches |
| `dv/top/` | class-based top-level environment: real-arithmetic transmitter, channel and receiver, driver, APB firmware, AXI sink, scoreboard; the tests in `tb.sv` and `tests_*.svh` |
| `dv/regs/` | register, table, interrupt and reset tests of the top |
| `dv/gates/` | the bench that starts the synthesized netlist from X |
| `dv/sva/` | bound assertion checkers |
| `dv/formal/` | SymbiYosys proofs |
| `dv/py/` | NumPy scripts: vector generators (run by the benches at start-up into the build folder), the cross-check, the header check |
| `dv/tests/cases/` | test inputs the project writes and keeps (the register dump) |
| `dv/mutants/` | the mutant table of deliberate test bugs, its scripts and the equivalence proofs |
| `syn/` | synthesis constraints and the resource count |
| `pnr/` | layout config, constraints, power grid and hooks for the stock OpenROAD flow, and the sign-off summary (`doc/layout.rst`) |
| `sw/` | C register header |
| `tools/` | everything that names the team's simulator, synthesis, router and equivalence tools, with versions (`tools/README.rst`) |

## Running

```
make lint           # Verilator -Wall and slang on both builds
make test           # NumPy cross-check, header check, unit and top-level tests (dv/tests.list)
make elab           # elaboration check of both builds: latches, loops, drivers
make coverage       # line, branch and cover-point counts of the coverage set (dv/tests_coverage.list) in Verilator
make formal         # the proofs (six sby tasks)
make mutants        # every mutant row of dv/mutants/mutants.tsv against its test
make test-long      # the 16K and 32K runs and the slowest ones (dv/tests_long.list), outside CI
make synth          # resource count and synthesis of both builds (outside CI)
make mutants-equiv  # the equivalence proofs of surviving mutant rows (outside CI)
make pnr            # synthesis, layout, sign-off summary and equivalence of the small build (outside CI)
make pnr-units      # the same for each unit of the large build (outside CI)
make pnr-unit UNIT=dln_fe   # the same for one unit (outside CI)
make pnr-small-units        # the small build with its units kept, proved unit by unit (outside CI)
make gates          # top_e2e_1k on the small build's netlist, and its control outputs from X (outside CI)
```

`.ci/run` runs lint, elab, test, coverage, formal and mutants. `make test`
runs the 1K and 2K tests in Verilator and the simulator and the 4K and 8K
top-level runs in the simulator only, with every unit's bound checkers. Every
run starts the design's registers and memories from random values drawn from
the seed (Verilator's unique X start with a random reset, the simulator's
random two-state start of the design module). A run listed in
`dv/known_failing.list` fails `make test` unless it reaches the bench's
final report in a simulator that its line names and every check that failed
is one that the line names (each failed check prints its name, see the test
plan's Known failures section). A time-out, a crash or any other failed
check fails `make test`. Each listed run is in the known-issues list below.

## Measured results

Each figure names the target that measured it. Limits and targets are the
specification's and the requirements'. Top-level figures are from the
simulator with seed 1 unless a test name says otherwise. "This tree" means
the tree this README ships with; other figures say when they were taken.

| Figure | Target or limit | Measured | By |
|---|---|---|---|
| SRAM macro bits, large build | at most 3.3 Mbit | 2,889,728 | `make synth` (count) |
| SRAM macro bits, small build | at most 0.85 Mbit | 845,824 | `make synth` (count) |
| Hardware multipliers (18 x 18 or less), each build | at most 32 | 31 | `make synth` (count) |
| Clock, large build, slow corner | 64 MHz, no path over 80 % of the period before layout | synthesized for 80 % of the period (12.5 ns), meets 15.6 ns with 3.19 ns to spare, 317,330 cells (estimate before layout; worst path in trk's metric evaluator); the latest path from an APB input ends in csr (`paddr[2]`, 3.31 ns to spare); on this tree's RTL | `make synth` |
| Clock, small build, slow corner | 64 MHz, no path over 80 % of the period before layout | synthesized for 80 % of the period (12.5 ns), meets 15.6 ns with 3.24 ns to spare, 330,237 cells (estimate before layout; worst path in pre's detector, inside its vectoring CORDIC); the latest path from an APB input ends in csr (`paddr[15]`, 3.05 ns to spare); on this tree's RTL | `make synth` |
| Equalized-cell MER, flat channel, 30 dB SNR, 1K / 2K / 4K | within 0.5 dB of the real-arithmetic receiver | 28.82 / 28.92 / 28.94 dB against 29.02 / 29.11 / 29.15 dB; this tree, by `.ci/run` | `make test` (`top_e2e_1k`, `_2k`, `_4k`) |
| Equalized-cell MER, flat channel, 30 dB SNR, 8K, G = 256, loops off | within 0.5 dB | 28.96 against 29.13 dB; 28.63 against 28.80 dB; this tree, by `.ci/run` | `make test` (`top_mer_8k_flat_s1`, `_s2`) |
| Equalized-cell MER, long-echo profile, 30 dB SNR, 8K, G = 256, loops off | within 0.5 dB | 18.98 against 19.27 dB; 21.16 against 21.13 dB; this tree, by `.ci/run`; single symbols miss the per-symbol bound in the notches (known issues) | `make test` (`top_mer_8k_long_s1`, `_s2`) |
| Equalized-cell MER, twelve-tap profile, 30 dB SNR, 8K, G = 256, loops off | within 0.5 dB | 15.94 against 16.21 dB; 19.57 against 19.67 dB; this tree, by `.ci/run`; single symbols miss the per-symbol bound in the notches (known issues) | `make test` (`top_mer_8k_twelve_s1`, `_s2`) |
| Equalized-cell MER after the loops settle, 8K, G = 256, recommended TRK and warm frames, flat / long echo / twelve taps, seeds 1 and 2 | within 0.5 dB | 28.74 / 21.73 / 18.54 dB against 28.91 / 21.90 / 18.75 dB; 28.75 / 19.81 / 23.05 dB against 28.93 / 20.00 / 23.18 dB; this tree, by `.ci/run`; on the two profiles single symbols miss the per-symbol bound in the notches (known issues) | `make test` (`top_mer_loops_8k_*`) |
| Equalized-cell MER after the loops settle, 32K, GI 1/128, recommended TRK and warm frames, flat / long echo / twelve taps, seed 1 | within 0.5 dB | flat 29.11 against 29.32 dB on the previous tree (`make test-long`, simulator); 29.12 / 20.99 / 23.27 dB against 29.32 / 21.22 / 23.51 dB for flat / long echo / twelve taps on an earlier tree, before the previous release's last merges and the later control, slot-table and update-sample changes; seed 2 not rerun since the loop-gain rounding | `make test-long` (`top_mer_loops_32k_*`) |
| Equalized-cell MER, 32K, GI 1/128, loops off, long echo, seed 1 | within 0.5 dB | 20.60 against 20.56 dB on the previous tree (simulator); one symbol misses the per-symbol bound in the notches (known issues); the flat and twelve-tap runs were not rerun since DR-47 | `make test-long` (`top_mer_32k_long_s1`) |
| Readout turn, 8K, G = 256, loops on, pairwise over Dx 24 / 12, Dy 2 / 4, linear / cubic, hold / time filter, backoff 0 / 224, flat / long echo | within 0.5 dB of the real-arithmetic receiver, whole run and each symbol after the settling point | 29.25 / 11.78 / 29.60 / 28.94 dB against 29.42 / 11.69 / 29.77 / 29.12 dB (Dx 24 linear hold 224 flat, Dx 24 linear filter 224 long echo, Dx 12 Dy 2 cubic filter 0 flat, Dx 12 Dy 4 linear hold 0 flat); the two cubic runs on the long echo are within 0.5 dB over the run but miss on single symbols (known issues) | `make test` (`top_turn_8k_*`) |
| Readout turn, 32K, four runs covering every value of each factor | the same | Dx 12 Dy 4 cubic filter 0 flat 29.49 against 29.72 dB, worst symbol 0.34 dB under; Dx 12 Dy 4 linear hold 0 long echo and Dx 24 Dy 2 linear hold 224 long echo miss on single symbols (known issues); the previous tree, simulator | `make test-long` (`top_turn_32k_*`) |
| SYNC.BACKOFF written in tracking, twelve taps, loops on: 32 to the largest the profile allows, then 0 | no wrong cell, MER within 0.5 dB after each write, the new offset from the next window, no word jump beyond the specification's tracking accuracy | 8K: 22.15 / 21.39 dB against 22.40 / 21.44 dB, output steps of -141 / +177 samples at the next window (-143 / +175 expected), FREQ_WORD 0.00013 carrier (bound 0.0085), RATE_WORD 0.06 ppm (bound 8.5); 2K the same in both simulators; this tree, by `.ci/run` | `make test` (`top_backoff_write_8k`, `_2k`) |
| Extended carriers, offset at the edge of the preamble search, 8K | within 0.5 dB | 28.86 against 29.04 dB; this tree, by `.ci/run` | `make test` (`top_e2e_8k_ext`) |
| Integer carrier offset on the twelve-tap profile, offsets across the search range, with and without a backoff and with carrier jumps, 1K / 8K | the right offset in every trial | 64 / 35 of 64 / 35 trials | `make test` (`top_intoff_*`) |
| Preambles detected and decoded, 10 dB SNR, flat channel, offsets across the search range | at least 99 % of 500 | 500 of 500 (two runs of 250); 500 of 500 in one run of 500 on the previous tree | `make test` (`top_acq_flat_1`, `_2`), `make test-long` (`top_acq_flat_500`) |
| 32K at GI 1/128, window end to fdi taking the symbol's last carrier, tready high | within one symbol period, 231,168 cycles | 154,229 cycles (66.7 %) | `make test` (`top_e2e_32k_gi128`) |
| 32K at GI 1/128, last input sample to `tlast` in the drained mode, and in the in-place mode less the one symbol period by which the exchange that writes the next symbol outputs it | within one symbol period | in-place 123,938 cycles (53.6 %), MER 29.07 against 29.31 dB, on the previous tree (simulator); drained 169,437 cycles (73.3 %), MER 29.08 against 29.30 dB, measured before the loop-gain rounding, the guard fraction change (DR-47) and the later merges, not rerun since | `make test-long` (`top_rate_32k_*`) |
| DR-6: 32K extended, GI 1/128, +45 ppm, loops on | lock, and MER within 0.5 dB after the settling point | 28.99 against 29.32 dB after the settling point, words 0.00002 carrier and 0.00 ppm RMS off; one P2 symbol 0.54 dB under the reference receiver on its window (known issues); the previous tree, simulator | `make test-long` (`top_loop_dr6_32k`) |
| DR-13 at 32K, GI 1/16: RATE_WORD when tracking ends on a 0.86-carrier jump | within the specification's tracking accuracy | 0.02 ppm off, on an earlier tree, before the previous release's last merges and the later control, slot-table and update-sample changes | `make test-long` (`top_case_dr13_32k`) |
| 32K, GI 1/128, long echo, +20 ppm, loops on | MER within 0.5 dB after the settling point, no wrong cell or CSI | 20.82 against 21.13 dB, no wrong cell or CSI value, RATE_WORD 1.17 ppm off at TRACK; single symbols miss the per-symbol bound in the notches (known issues); the previous tree, simulator | `make test-long` (`top_round_loops_32k`) |
| DR-24 at 16K, GI 1/128, twelve taps, -50 ppm, clock estimate 0 | lock, MER within 0.5 dB after the settling point, no wrong cell | 20.46 against 20.91 dB, no wrong cell or CSI value (simulator; Verilator not rerun, so it stays listed), on an earlier tree, before the previous release's last merges and the later control, slot-table and update-sample changes; +45 and -50 ppm miss the per-symbol bound (known issues) | `make test-long` (`top_case_dr24_16k_*`) |
| Guard fraction at the front end's level, 32K long echo, guard 2,432 | within the frequency loop's pull-in | 0.00003 carrier (0.00014 before the best-match window of DR-47) | `make test` (`unit_gi`) |
| FFT SQNR against NumPy, random full-scale and low-level input, 64 to 32K points | 42 dB (unit threshold) | 45.3 to 50.6 dB | `make test` (`unit_fft`) |
| Resampler and derotator MER | 40 dB (unit threshold) | 41.7 to 47.6 dB | `make test` (`unit_fe`) |
| Front-end headroom, full-scale corners at every rotation and delay | no output clipped | largest expected part 1,935 of 2,047, every output within 0.66 of the coefficients' interpolation of the derotated input, none clipped | `make test` (`unit_fe`) |
| Bank-conflict freedom of the FFT at 64 and 128 points | proof | full proof passes | `make formal` |
| fdi elastic buffer loses, duplicates and reorders nothing | proof | k-induction passes | `make formal` |
| fdi, 64-cell symbol exactly its permutation | proof | bounded, depth 280, passes | `make formal` |
| fdi, the same under output stalls | proof | whole symbol under a 64-cycle burst (depth 352), tready one cycle in four (depth 418) and an LFSR pattern (depth 328), each passes; with tready free in every cycle bounded at depth 184 | `make formal` |
| RTL lines and branches covered, every cover property hit | 90 % (requirement), every cover point | lines 98.8 % of 5,518, branches 97.7 % of 1,721, 44 of 44 cover properties hit, over the 20 tests of `dv/tests_coverage.list` (every unit and register test and four 1K top-level runs); this tree, by `.ci/run` | `make coverage` |
| Mutants | each killed, proved equivalent or one of at most two waived | every row killed, proved equivalent (M08, M21, M23, M27, M28, M34) or waived (M13, M17); none open; `make mutants` and `make mutants-equiv` on this tree | `make mutants`, `make mutants-equiv` |
| Small build laid out with its units kept, slow and fast corners at 64 MHz | every net routed, no router DRC violation, no negative slack | 0 unrouted, 0 DRC; setup +2.029 / +7.071 ns, hold +0.231 / +0.111 ns; 415,070 cells, 62 macros, die 4.02 mm; on this tree's RTL | `make pnr-small-units` |
| Large build laid out unit by unit (all eleven units) | the same | every unit met, 0 unrouted, 0 DRC, on this tree's RTL (worst setup +1.223 ns, dln_fe slow; worst hold +0.012 ns, dln_fft fast) | `make pnr-unit` |
| Routed netlist equal to its RTL | proved | every unit of the large build, in two steps (routed against synthesis netlist, synthesis netlist against RTL); the small build: the whole routed netlist against its synthesis netlist, every unit's synthesis module against its RTL and the top's own logic with the units as black boxes; all proved on this tree's RTL | `make pnr-unit`, `make pnr-small-units` |
| Small build's synthesized netlist in the simulator with the kit's models | `top_e2e_1k` passes | passed on this tree's RTL, 25,579 checks, 0 errors, 686,813 cycles, MER 28.82 against 29.02 dB | `make gates` |
| Small build's synthesized netlist started from X | every control output known in and after reset | passed on this tree's RTL | `make gates` (reset check) |

The 3(b) runs back the window off by 32 samples into the guard, as firmware
would on a channel with echoes, on top of the fixed advance of the window.
The loops-off runs keep TRK at 0, so they measure the acquisition estimates
and the fixed-point chain alone; the loops-on runs use the recommended TRK
and warm frames and compare only the symbols after the specification's
settling point. Where a run has an integer or a clock offset, and in the
random and loop runs, the reference receiver takes the core's own 12-bit
input with
the offsets removed, so both see the same noise in every bin and the same
clipped samples (DR-38, DR-39). The reference receiver's loss against the
true channel is checked per cell class (held and interpolated carriers)
against the loss its estimator's noise and bias predict
(`doc/test_plan.rst`), and the long-echo and twelve-tap figures are low
because the profiles' notches set the MER that even the true channel allows
at 30 dB SNR. The layout, equivalence and gate-level flow is described in
`doc/layout.rst`.

Run on this tree's RTL: `make synth`; `make pnr-unit` with both
equivalence steps for dln_pre (39,587 cells, setup +1.735 / +6.800 ns, hold
+0.193 / +0.124 ns; the other ten units on earlier trees whose RTL of those
units equals this one's); `make pnr-small-units` with its thirteen proofs;
`make gates`; `make mutants`; every row of `dv/tests.list` in its
simulators with the known-failures list, before the last known-failure
lines were added; and `.ci/run` on a clean clone with an empty HOME
(below); and `make mutants-equiv` (10 rows as expected). The preamble-start figures of the
specification come from about 45,000 preambles of probe runs of
`top_pre_jitter` at every split, of which the eleven in `make test-long` are
the draws that reached 4 or 5 samples off. `make test-long` as a whole was
last run on the tree that the figures above call the previous tree, two
landings back (before the arrival, table-reset and both detector mends and
the guard-correlator mend), in the simulator only: of its 82 runs 40 passed
and 41 failed on listed checks, and `top_case_dr24_32k_m50` was stopped
unfinished, so it counts as not run. Not run on this tree: `make test-long`
(other than its jitter runs) and the flat small build (`make pnr`).

`.ci/run` on a clean clone of this tree with an empty HOME (before the
README's last two text edits and the merge of `unit_pre`'s two case-generator
loops into one task, after which `unit_pre` was rerun in both simulators and
passes) passed in 33 minutes: lint, elab, `make test`
with 366 runs passing and 66 listed failures, coverage (lines 98.8 % of
5,519, branches 97.7 % of 1,723, 44 of 44 cover points), the six formal
tasks, and `make mutants` with 22 rows killed and 8 proved equivalent or
waived.

## Known issues

Failing tests, each listed in `dv/known_failing.list` with the simulators
it fails in, the checks it may fail and its reason and first miss. `make
test` fails if such a run fails any other check, times out or crashes. No
listed run of `make test` hangs, while four of `make test-long` end on the
watchdog (below). Only `top_round_32k` (the measurement mode outside its
range, loops off) outputs wrong cells against the reference receiver that
follows the core's windows and words. `top_bank_swreset_s2` output cells
that agreed with that receiver but not with the data sent, because its first
tracking ran 6 carriers off; it passes on this tree only because the lock
now comes a symbol earlier (below). Both hold back release 1.0.

Per-symbol MER on the echo profiles (`make test`). The reference receiver
takes each window's position and the offset words from the core, and
every output symbol is held to the per-symbol bound (0.5 dB, 1.5 dB in the
random runs). On the long-echo, twelve-tap and plateau channels single
symbols miss it, while the whole settled stretch of every run stays within
0.5 dB of the real-arithmetic receiver on the true timing and offsets
(requirement 3(b)). In every miss examined the extra error sits in the few
cells more than 25 dB down in the channel's notches (61 to 99 % of it), and
without them the symbols are within 0.1 to 0.4 dB. The loops' words, the
window moves and the symbol timing were checked and are not the cause. The
specification gives no per-symbol figure, so whether the bound should leave
out or weight these cells (which carry CSI 0), or the FFT words be widened,
is for the architecture lead. Each of these runs is excused only for the
per-symbol check (`symbol_mer`), so `make test` still fails it on a miss of
requirement 3(b) over the run (`run_mer`) or on any wrong cell, CSI value or
field. The tests: `top_random` (seed 1),
`top_random_s113`, `top_mer_8k_long_s1`, `_s2`, `top_mer_8k_twelve_s1`,
`_s2`, the four `top_mer_loops_8k` long-echo and twelve-tap runs, the seven
`top_chest_8k` runs on the two profiles but twelve-tap linear with the time
filter, `top_guard_8k_long`, `top_plateau_8k`, `top_backoff_write_8k`,
`top_backoff_write_2k` (both simulators) and
`top_turn_8k_dx24_dy2_cubic_hold_b0_long`; in `make test-long`
`top_case_dr24_16k_p45`, `top_case_dr24_16k_m50`,
`top_turn_32k_dx12_dy4_linear_hold_b0_long` and `top_mer_32k_long_s1`.

Three runs that passed before this tree now fail the per-symbol bound
only, because the arrival mend moves their windows (checked by running them
on the previous tree and with the arrival mend alone): `top_guard_8k_twelve`
(windows 3 to 4 samples after the first path instead of -1 to 3, 4 of 18
symbols under, the extra error in the notch cells), `top_random_swreset_long_2k_s2007`
(one symbol 1.78 dB under against a bound of 1.5, 99 % of it in one notch
cell) and `top_plateau_1k` (two symbols 0.52 and 0.56 dB under, no notch
cell, source not found). Every window lies within the FFT window bound and
no cell or CSI value is wrong. They are listed, not mended, and whether the
per-symbol bound should leave out the notch cells is for the architecture
lead, as above.

Other failures in `make test`:

- `top_guard_power_8k_a_s3` (8K, GI 1/128, two symbols a frame, P2 boost
  2.5): the guard is adopted at frame 6's decode where the order allows
  frames 3 to 5, so the ten frames end before any output. Behind the
  boosted P2 symbol the data symbol's region opens late, because the
  delayed window still holds P2's tail, and its middle lands 5 to 14
  samples late. Its guard estimates (71 to 79 against 64) then miss the
  vote tolerance of 10 in three of five frames, while the largest samples
  lie within it. Seed 5 of the same plan does the same (probe). Whether the
  estimate should come from the largest sample at such windows is open.
- Boosted P2 symbols: with Dp2 2 and a P2 boost of about 1.7 or more (P2
  at two to three times the data symbols' power), P2 symbols are 0.5 to
  0.7 dB under the reference receiver on their windows, with no cell or
  CSI value wrong and no notch cell. The core is 37.7 to 39.6 dB against
  the reference there, where the e2e runs give about 41 dB. A diagnosis
  with probes in a scratch copy found the cause in the FFT's block floating
  point: each pass shifts for the worst-case radix-4 growth of the previous
  pass's peak, so the boosted pilots' larger peak costs one more shift on
  the intermediate passes, which the final pass cannot win back, and the
  unboosted P2 data cells take the coarser rounding in full (3.9 to 4.3 dB
  more error against the reference than the data symbols). The
  specification's transform budget of 42 dB is relative to the mean bin,
  while these data cells sit 4.1 to 5.6 dB below it. Assuming a growth of 2
  on the inner passes cleared the four runs but broke `unit_fft`
  (saturation on tones), so no mend is in the RTL. `top_guard_power_8k_a_s7`, `top_reject_boost_8k_g128`, `_g32`
  and `top_reject_long_8k` miss the per-symbol bound, and
  `top_guard_power_16k_b_s19` also the whole run (29.17 against 29.68 dB,
  requirement 3(b)'s margin on a plan outside its profiles).
  `top_guard_power_draw_1k_s1` (1K, GI 1/128) misses only the whole run
  (28.54 against 29.06 dB), as other 1K GI 1/128 draws do (below).
- The eight 1K `top_reject_*` runs (noise, zeros, level steps and boosted
  P2 before and during the guard measurement, both simulators) fail only
  their `order` check: the guard is adopted at frame 2's preamble where the
  test expects frame 1's, the same on the RTL before the guard-correlator
  mend. By reasoning, the correlator restarts at the size adoption and
  opens regions only after its sums fill and one more symbol (2N + W
  samples), so one period of frame 0 votes, with weight 1 of the 2 needed.
  The specification does not state that warm-up. The check is not eased;
  for the architecture lead. Every guard and count adopted in these runs is
  the one sent, and no cell is wrong.
- `top_release_rr2_s2` (1K then 2K, GI 1/128, two symbols a frame, seed 2):
  the first acquisition adopts the guard 1/4 with symbol counts that match
  no frame sent, so the 1K frames never lock and the RR-2 sequence is not
  reached (one loss of lock counted against two).
- `top_random_s3` (4K, G 32, W 8), `top_random_swreset_stall_s2004` (1K,
  G 32, W 8) and `top_random_swreset_stall_2k_twelve_small_s2045` (2K, G 64,
  W 16): no wrong cell and every update sample named as specified, but the
  front end's error against the replayed words rises over the last few
  samples of some windows (up to 0.07 rad at the last sample in s2004)
  although the gap's update sample lies 17 samples past the window. Source
  not found; a fault in the front end's word application is not ruled out.
  s2045 also has 47 windows whose symbol timing is 18.8 samples after the
  first path, over the bound of A = 16 stated in FFT window.
- `top_random_size_change_s513` (8K to 4K): after the size change every
  window of the second tracking is 36.4 to 39.8 dB against the replayed
  words (bound 40 dB), and 5 symbols miss the per-symbol bound. The replay
  does not carry the resampler's time through the acquisition between the
  two trackings, so the bench may be the cause.
- `top_bank_swreset_s2` (1K, GI 1/32, the banked registers changed every
  frame, seed 2), both simulators: the integer search in the first
  acquisition reads frame 4's first window before that frame's decode has
  adopted its registers, so with frame 3's K0, and tracking starts 6
  carriers off (the K0 change). The specification adopts in acquisition
  only at a decode and does not hold the search symbols, so it allows this;
  whether CARRIERS may change between frames in acquisition is for the
  architecture lead. `top_bank_enable` fails the same way with seed 2.
  Since the guard-correlator mend this run locks a symbol earlier and
  passes in both simulators, but nothing was mended for it, so it stays
  listed.

In `make test-long`:

- `top_round_32k` (32K, GI 1/128, long echo, +20 ppm, loops off): the
  measurement mode outside its stated range (Tracking loops, Loops off).
  The clock estimate stays 0 and every cell is wrong from frame 6. With the
  reset values of TRK and MER_CTRL the same run ends tracking on the MER
  loss of lock and locks again (`top_round_mer_32k`), and with the loops on
  no cell is wrong (`top_round_loops_32k`).
- `top_round_mer_32k` (the same run in the measurement mode with MER_CTRL
  at reset): tracking ends on the MER loss of lock with its cause and
  interrupt and acquisition locks again, but 7 windows drift more than the
  stated 4 samples ahead of the first path before the loss, which the
  decision check counts. At +20 ppm the MER loss is also marginal: the
  second one came about two symbol periods after its due time.
- `top_round_loops_32k`: per-symbol misses in the notches, as above.
- `top_loop_dr6_32k` (32K extended, GI 1/128, +45 ppm, loops on, flat):
  one P2 symbol 0.54 dB under the reference receiver on its window, with no
  notch cell and the words settled; source not found.
- The eight `top_chest_32k_long_*` runs (32K, GI 1/128, long echo, Dx 6,
  every estimator combination), in the simulator: the four on a fixed
  channel give no output after an entry into TRACK, and the four on a
  slowly moving channel output 4 symbols and end on the watchdog, the last
  symbol before the end not output. Seen on the previous tree and the one
  before it, and not rerun on this tree; cause not investigated. These
  hold back release 1.0.
- 25 further runs of the list failed only the per-symbol bound on the
  previous tree, each with no
  wrong cell or CSI value and the whole run within 0.5 dB (the 32K
  twelve-tap and moving estimator runs, the 8K moving estimator runs, the
  DR-24 runs at 32K, the guard-fraction runs at plus and minus 50 ppm,
  `top_guard_32k_long`, three of the six `top_mer_loops_32k` runs,
  `top_random_full_s1` and `_s9`, and
  `top_turn_32k_dx24_dy2_linear_hold_b224_long`); each is listed with its
  first miss, presumed the notch cells as above but not examined.
- `top_pre_jitter_4k_twelve_s1` and `_long_s1` (4K, GI 1/8, 300 preambles
  on each echo profile, run once on this tree): every preamble start lies
  within the specification's jitter, but single symbols miss the
  per-symbol bound, with most of the extra error in the notch cells.

Not built or not run:

- DR-24 at 32K cannot be shown from a clock estimate of 0 at the ports. At
  32K, GI 1/128 with three symbols a frame, a frame is 101,120 samples and
  the lock comes three or four frames after the anchor, so the estimate's
  span is at least 303,360 samples and the estimate is nonzero from about
  26 ppm; no register sets it. The pull-in from 0 is shown at 16K
  (`top_case_dr24_16k_p45`, `_m50`, which lock and then miss as listed) and
  at the unit (`unit_trk`, warm pairs with 1.49 samples of drift a symbol).
- The DR-22 hazard cannot be reached at the ports with one symbol a frame at
  1K, because the frame's verdict always comes after its only window, so
  every warm window there is discarded unread; both DR-22 tests check the
  outcome only.
- `make test-long` was run in the simulator only, one of its runs stopped
  unfinished; no Verilator run of the long list was made. KLayout's DRC and LVS and a gate-level run of the routed
  netlist with delays were not run.
- The top-level Verilator runs of the newest tests were made only by the
  final `.ci/run` (see Measured results); none of the random seeds of the
  second sweep was run in Verilator outside it.

Surviving mutants: of the 30 rows of `dv/mutants/mutants.tsv`, six are
proved equivalent by `make mutants-equiv` and two are waived (M13, M17);
none is open. M34 is proved with the bank select compared only with its
adoption strobe. M08, M21, M23, M27 and M28 leave one register different
between the two copies until its first write (a changed reset value, or for
M27 the wait flag after a software reset). Their proofs state that the
copies differ only in that register and only while nothing reads it; these
lemmas are asserted and proved with the outputs, never only assumed
(DR-36), and each proof ends within 8 minutes. The M23 and M27 proofs use
the core's own rules for driving the unit (the software reset after a reset,
no work buffer after a software reset), so they hold inside the core.

Weaknesses found by tests, probes, reviews or reasoning:

- The claim that the small build's module proofs add up to the whole rests
  on the kept module ports. The small build's last layout has a setup slack
  of 0.181 ns at the slow corner, on a path from the APB address input into
  sync's rate divider, which the current RTL ends in csr. Its clock
  skew after layout is about 1.8 ns, and the hold repair after the clock
  tree stops at its buffer limit; the later repair clears the remaining
  violations.
- At G = 8, or where a backoff increase or a negative timing move shortens
  one gap below 15 samples, the window samples within 7 of the gap's update
  sample (at G = 8, the last 3 of one window and the first 4 of the next)
  are made with both sets of words, as the specification states.
- A SYNC.BACKOFF write or an arrival move that lands in the last 64 samples
  of a window takes effect one window later, because that gap is already
  named. A write that completes within about a cycle of the naming sample
  can land on either window.
- After an input FIFO overflow in tracking, the frequency and phase update
  lands off by the number of dropped input samples until the next software
  reset, because the front end counts dropped samples where the resampler
  does not (found by reading, not tested).
- sync names a gap only at its own sample, so a lock late in a window
  leaves that gap to the words in force. This has no unit case, because the
  unit bench's lock never falls in a window's last 64 samples.
- At 2K with a short PRBS the P2 pilots can add up to an input peak that the
  12-bit input clips (3 samples in the 2K loop runs). The reference receiver
  sees the same clipped input, so the comparison holds, but the loss of
  about 0.3 dB on that symbol is real.
- The gate-level bench has no decisions monitor, so there the bounds use
  the reference receiver on the true timing and offsets.
- The preamble starts land up to 23 samples after the first path on the
  twelve-tap profile and up to 24 on the long echo, in some frames and not
  in others (`top_pre_jitter_4k_twelve_s1`, `_long_s1`), so two starts with
  no clock offset can differ by more than the clock estimate's 12-sample
  drift floor. Where the span at lock allows a nonzero estimate (16K and
  32K) it can then be off by up to about 24 samples over the span, about 92
  ppm at the span floor. The 32K twelve-tap run spread over 2 to 7 samples;
  16K and the 32K long echo beyond one seed were not measured. The bench's
  rate rule allows a span error of 8 samples on the twelve taps and 10 on
  the long echo, less than this spread, although no run has failed on it.
  For the architecture lead.
- The noiseless model check that pilot estimates equal the true channel
  applies only where the delay spread fits in G - W, the specification's
  condition (DR-53); one 2K draw with a spread of 49 against 48 fell
  outside it.
- On the long-echo and twelve-tap profiles single symbols fall up to 3 dB
  under the reference receiver that follows the core's windows and words.
  The loops' words stay within 0.00023 carrier and 0.15 ppm of the channel
  after settling (the loops-on runs now fail on any step of a word beyond
  the tracking accuracy between two readings) and no miss falls on a window
  move; the extra error sits in
  the few cells more than 25 dB down in the channel's notches, whose
  estimates are as small as the FFT words' arithmetic error (a few LSB), and
  without those cells every symbol is within 0.4 dB. These cells carry CSI
  0. The per-symbol bound now applies to every output symbol, so the profile
  runs that show this are listed as known failures (see above).
- The clock estimate's drift floor of 12 samples makes it 0 at 32K for
  offsets under about 15 to 20 ppm, and at 8K and below with frames of a few
  symbols, so the rate loop starts from the whole offset. Firmware therefore
  sets TRACK[23:20] to the whole warm frames that give the loops 10 pairs
  before the output, as the specification recommends and every test with the
  loops on does. With the loops off a residual of this size is never taken
  out (`top_round_32k`).
- A false detection off the expected start that takes the capture also
  takes back the windows behind it, so at 1K up to three windows can be lost
  before its decode shows it was false. The escape bounds at 2K and 4K in
  the specification come from
  estimated, not measured, readout times, and were not recomputed for the
  larger 1K and 2K advance of DR-53.
- The table of symbols in flight has 7 slots from a count of six symbols
  that can hold one at once; the top-level runs reached at most 3.
- The CSI bound cites the resampler's 40 dB and the transform's 42 dB unit
  thresholds as error budgets, and the reference receiver's per-class check
  leaves out cells whose relative noise is above 0.05 (in the notches).
- The sig checker takes the size of the running symbols from the last
  strong decode in range, not from the size gi works with, and its instance
  inside dln_sig, which cannot see the engine, skips the 16K and 32K bounds.
  The narrow decodes in 32K tracking land 68 cycles under their bound of
  5,500 cycles (seed 1 only).
- A search is reported only if at its maximum each branch's running sum
  exceeds half the sum of its products' magnitudes. At a preamble's peak
  the ratio was 0.90 to 0.96 at 30 dB, and it falls with the SNR (about
  SNR / (1 + SNR) for the products), so below about 0 dB SNR preambles
  would be dropped (reasoning, not tested; the requirement is 10 dB). The
  slow forgetting no longer needs the mean above the floor, since the
  alignment test drops what that condition kept out.
- The specification's decode bound disagrees with itself from 1K to 8K: the
  prose counts from the later of the capture and the end of a symbol
  transform running at it, while the table of bounds and the checker count
  from the capture. A preamble that lands during a 1K symbol transform (one
  off its expected start, after a missed preamble) can then not be decoded
  within 5,500 cycles of its capture, since its transform waits for the
  engine. It was seen once, before the slow-forgetting mend of the
  detector, as a checker failure (5,608 cycles from the capture, 5,430
  from the end of the running transform). Which reading stands is for the
  architecture lead.
- 32 checker properties are disabled on the sampled software reset, so
  they leave out the cycle it acts in, where the two simulators read a
  plain clause differently. `a_abandon_no_write` in the fdi checker was
  seen to fire only on a fault of two lines.
- The guard correlator's symbol peaks on the 32K long echo spread over 29
  samples where the unit case allows 32 (DR-42). `top_random_full_s9`
  (guard of 8,192 samples) passes, but the scatter of its peaks against the
  SYNC tolerance of 8 that the bench writes was not measured, so its margin
  is not known.
- With a random start the csr and fdi checkers skip the first clock edge,
  because the reset synchronizer can start low with no edge to act on. The
  mutant runs start from reset values, not from a random start.
- Synthesis builds for 80 % of the period (`tools/README.rst`), and its
  estimate before layout shows no path over 12.5 ns; the plan's rule is met
  by that estimate, with one path pipelined (pre's detector shift). The
  margin to the rule is small (0.25 ns on the large build, in pre's
  detector CORDIC, and 0.04 ns on the small build, in trk's evaluator
  CORDIC) and moves by about 0.15 ns with changes in other units, as synthesis
  spends spare time on area; sync's sample-index compare, the worst path of an earlier run,
  could be registered a cycle ahead if it comes back.
- The Farrow branch filters are products by generated constants, which
  synthesis builds without a multiplier, where the plan asks for shifts and
  adds.
- The integer search turns each cell back by its window's offset and uses
  only neighbouring continual pilots within N/32 carriers. A NumPy model of
  the metric (`dv/py/search_metric.py`) still finds a wrong result in about
  0.5 to 0.7 % of draws at 1K with 39 CP entries at 20 dB; with 57 entries,
  and at 8K and 32K, it found none.
- The integer search takes more than two symbols with a CP list longer than
  the specification's table (57 entries at 1K up to 1,105 at 16K, at the full
  range of 32).
- At 1K, GI 1/128 with no burst, data symbols l 2 to l 5 are 0.7 to 1.0 dB
  under the reference receiver while l 0 and l 1 are within 0.3 dB, so the
  DR-23 test allows 1.5 dB per symbol after the burst.
- The small build's SRAM is 845,824 bits against its 850,000 limit.
- FFT SQNR is 45 to 50 dB, and the unit test's threshold of 42 dB comes
  from the MER budget.
- S1 distance saturates at 127 in SIG_RESULT.
- The register test allows at most one wait state, not exactly none, for a
  setup phase in the second cycle after `rst_n` rises.
- The fdi no-loss proof covers the whole 64-cell symbol under three fixed
  stall patterns only. With tready free in every cycle it is bounded at
  depth 184, which reaches the first 18 output beats. With one 31-cycle
  burst at a free start the solver was at step 228 of 312 after 7 minutes
  and was stopped.
- The late-readout check counts six cycles per fill sample and a margin of
  1,024 cycles, so a symbol can be abandoned a little earlier than it must.
- A symbol taken back and then abandoned after a late readout counts no
  drop (DR-51), as the specification's Readout through a stall section
  states.
- A search that starts on a noise edge early in the correlation ramp can
  still hold the capture banks with a false decode while the real preamble
  arrives; it is then ignored and counted in CNT_PRE_BUSY.
- A busy preamble inside its tracking window cannot be made at the ports
  with legal frames below 16K; `top_case_dr17_busy_16k` (`make test-long`)
  makes it at 16K with a test burst, and `unit_sync` covers it at the unit.
- The guard fraction's take-back keeps the last two summed vectors, so at
  1K two chance regions one period apart inside one preamble, with the
  decode after the next symbol peak, leave the first summed; a decode that
  lands after the lock takes nothing back, and a take-back that meets the
  start of tracking within the few cycles of the CORDIC is dropped (found
  by reasoning, not tested).
- The flops that drive the table RAMs (csr's table request, the table
  arbitration of pmap and sig, pmap's list prefetch, trk's search control,
  and sig's state and distance counter) take rst_n at a clock edge, so they
  clear at the first edge in reset rather than at its fall. The reset
  synchronizer holds reset for at least two edges. `csr_quiet_in_reset`
  checks the table requests from the second edge in reset
  (`csr_table_idle_in_reset`), and the M08 proof's lemma allows the bit
  count to differ while in reset, because sig's state now clears one edge
  later. A pmap list read that waits behind a table write could not be made
  at the unit bench, because the data path takes the RAM first.
- Found by probe runs outside the test lists, on this tree, in the
  simulator: with `top_silence_pre`'s plan at Lc 112, seed 10, frame 4's
  preamble is reported 5 samples late at 30 dB on the flat channel, and as
  the first block after lock it moves every window to 4 samples after the
  first path (bound 2 at GI 1/128), with the run at 22.75 dB against 29.18
  dB. With the same plan (seeds 17 and 31) and with `top_arrival`'s (seeds
  17, 18 and 40) the whole run is 1.0 to 2.4 dB under the real-arithmetic
  receiver on the true timing and offsets (the arrival runs with the loops
  off), while every
  symbol is within its bound of the reference receiver on the core's
  windows and words and the timing is within 1 sample of the first path;
  the source, presumably the acquisition's offset estimate, was not found.
  With `top_pre_jitter`'s plan, 1K GI 1/16 on the twelve taps at 30 dB
  (seed 1), the run is 16.96 against 17.91 dB. The bench's conversion of
  PRE_INDEX from the ENABLE write can read one sample late when an input
  sample falls in the last cycle of that write.
- The preamble detector's slow forgetting now starts when the longer
  branch is over half its share with a quarter of its products aligned, and
  the shorter branch also passes on half its share while its products are
  aligned (PRE_THR). The four probe seeds that never detected some
  preambles (Lc 97 and 64 at 20 dB, Lc 97 and 960 with no noise) now detect
  all of them (`top_pre_jitter_1k_20db_*`, `_none_97_s1002`,
  `_none_960_s1014`; the no-noise rows stay listed for MER by the bench's
  design). A sweep of `top_pre_jitter`'s plan at 1K (14 splits, 10, 20
  and 30 dB and no noise, 3 seeds, 200 preambles each) missed 67 of 33,600
  preambles before the mend and none after; 4K runs, the silence plan and
  the missed-preamble plan at every split gave the same result before and
  after. The same sweep found, before and after the mend, starts 7 samples
  off the preamble at 10 dB (seed 4013, GI_FRAC 128: +7 at Lc 97, -7 at Lc
  209 and 524) against the specification's 5 before to 6 after; one draw
  (Lc 433, 20 dB, seed 4113, GI_FRAC 128) that adopts guard 256 instead of
  32 and never locks; whole-run MER failures where every symbol is within
  its bound; and at Lc 913 after silence (seed 5053) a symbol timing 6
  samples from the first path. `top_pre_jitter_1k_none_960_s2014` now sees
  all 300 preambles and fails only its MER checks. A review found that no test needs the shorter branch's
  half-share pass: with it removed, `unit_pre` and seed 2085 still pass. It
  was kept, because removing it would change laid-out RTL, but it admits
  more searches that only the aligned test at the maximum stops, and it has
  no case that fails without it. The `unit_pre` comment on the `pre_ramp`
  cases says they cover it, which is not true.
- The guard correlator still places a region at its middle, so behind a
  boosted P2 symbol a symbol's estimate can miss the vote tolerance and the
  guard is adopted frames late or a SYNC measurement is rejected
  (`top_guard_power_8k_a_s3`, `_s5`, `_2k_p17_s1`, `_16k_p205_s1`, `_s8`,
  `_16k_twelve_s4`, listed). Placing narrow regions at their best match
  (largest `|S| - E/2`) mended the flat rows but made three 8K twelve-tap
  seeds adopt late that adopt on time with the middle; over 82 P2-to-data
  estimates at 8K (twelve taps and flat) the middle missed the tolerance 9
  times, the best match 24, each edge normalised by its own window 13, and
  the middle of the samples at 13/16 of the largest `|S|` 7, but that rule
  failed `unit_gi`'s 32K case with the smoothing filter. None of these is in
  the RTL. A region also closes after W/32 samples below the threshold, so
  a short crossing on a rising edge can be reported 33 samples early
  (`_16k_p205_s1`); a gap of W/8 mended it in a scratch branch, not in the
  RTL. `top_guard_power_8k_twelve_s1` (LOCK late) and `_s15` (P2 MER) fail
  on this RTL too and are listed.
- The specification's FFT window bound now allows the symbol timing 5
  samples before the first path, as the jitter reads, while the bench's
  timing check still stops at 4 (`TIMING_EARLY`), and its rate check allows
  2 samples of span on the flat channel, 8 on the twelve taps and 10 on the
  long echo, against starts that can differ by 11, 23 and 26. Widening
  either follows the specification but eases a check, so both are left
  for the architecture lead; no run has failed on them. A start 5 or 6
  samples late that forms an arrival block alone can still move the timing
  past `A` where `A` is 2 or 4 (above).
- IRQ_STATUS.LOCK_LOST and CNT_LOCK_LOST change one cycle before STATE.LOCK
  clears, and with a TRACK.TOLERANCE of about half a frame or more two frame
  starts can be confirmed in one cycle and are counted once in CNT_FRAMES
  (found by reading).
- The reference receiver's symbol-timing check leaves out the windows of
  symbols that must never be output (held and discarded behind a late
  preamble); the scoreboard fails any cell of such a symbol that is output.
- The carrier-cut case of the late-readout check (`top_carrier_cut_s2`,
  `_s4`) hits the fault only on some input plans: seeds 1, 3 and 6 reach no
  cut symbol whose check starts before its carriers are set up. The unit
  case in `unit_pmap` covers it on every seed.
- The de-interleaver's two address generators each examine 16 candidates a
  cycle, about 9,800 cells together, although only one runs in any pass.
