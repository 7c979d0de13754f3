# Dillon-DEMOD

dln_ is an OFDM terrestrial-broadcast demodulator core for IHP SG13G2 at
64 MHz. It takes 12-bit I/Q samples, finds and decodes the preamble, measures
the guard interval and frame length, locks the symbol timing, transforms each
symbol on a shared memory-based FFT, estimates the channel from pilots and
delivers de-interleaved data cells with CSI on AXI4-Stream. Firmware controls
it over APB4 and loads every table; no broadcast standard's table is built in.

```
in -> fe -+-> pre --(capture banks)--> fft (preamble) --> sig
          +-> gi  <--(symbol buffers as delay line, acquisition)
          +-> sync --fill--> fft (symbol) --readout--> pmap --> chest --> fdi --> AXI4-Stream
                                         trk <-- pilot taps
   trk --> fe (frequency, phase and rate words)     csr <--> every unit (APB4, irq)
```

The specification is `doc/interface.rst`, the unit plan `doc/architecture.rst`
and the review of the plan `doc/design_review.rst`.

## Features

What runs in this release, each item exercised by `make test`:

- Sample input with a 4-entry FIFO, overflow flag and counter; a Farrow
  resampler with 16-tap branch filters and a CORDIC derotator (dln_fe).
- Preamble correlator, adaptive threshold, gradient peak search with plateau
  hold-off, coarse fractional offset and part-A capture (dln_pre).
- Preamble transform on the shared FFT, integer offset search over plus or
  minus 32 preamble carriers, differential decode, descrambling and minimum
  Hamming distance over loadable signatures (dln_sig).
- Guard-interval correlator on the FFT buffers, guard median, symbol counter
  with rounding and the frame-parameter controller (dln_gi).
- Symbol timing, distance detector, lock, window placement, fill, descriptors
  with shadow-bank tags, and the tracking checks at each preamble (dln_sync).
- Memory-based in-place FFT from 1K to 32K with block floating point,
  CORDIC twiddles and ping-pong buffers (dln_fft; 1K and 2K run at the top
  level, 64 points to 8K in its unit test).
- Pilot marking from run-time Dx, Dy and table RAMs, PRBS and PN (dln_pmap).
- Least-squares pilots, Dx-grid hold, linear interpolation, one shared
  reciprocal and CSI (dln_chest).
- Integer carrier search on continual pilots and the additive offset words
  (dln_trk).
- Frequency de-interleaver in one cell buffer, in-place or drained mode,
  flush, count-mismatch and drop handling, elastic buffer and AXI4-Stream
  output (dln_fdi).
- APB4 registers, two shadow banks, table apertures, status, counters and the
  interrupt (dln_csr), with a C header in `sw/dln_regs.h`.

Both builds come from one source: `rtl/dln_large.f` (1K to 32K) and
`rtl/dln_small.f` (1K to 8K).

## Layout

| Path | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, one folder per unit; `rtl/include/` shared definitions; `rtl/common/` RAM wrapper, FIFO, skid buffer, reset synchronizer, CORDIC |
| `dv/unit/` | unit testbenches |
| `dv/top/` | class-based top-level environment: real-arithmetic transmitter, channel and receiver, driver, APB firmware, AXI sink, scoreboard |
| `dv/regs/` | register, table, interrupt and reset tests of the top |
| `dv/sva/` | bound assertion checkers |
| `dv/formal/` | SymbiYosys proofs |
| `dv/py/` | NumPy scripts: vector generators, the cross-check, the header check |
| `dv/tests/cases/` | test inputs the project writes, each with its generator named |
| `dv/mutants/` | the mutant table and its scripts |
| `syn/` | constraints and the resource count |
| `sw/` | C register header |
| `tools/` | everything that names the team's simulator and synthesis tools, with versions (`tools/README.rst`) |

## Running

```
make lint        # Verilator -Wall and slang on both builds
make test        # NumPy cross-check, header check, unit and top-level tests in Verilator and the simulator
make elab        # elaboration check of both builds: latches, loops, drivers
make mutants-ci  # the mutant rows of the units whose own tests pass
make synth       # resource count and synthesis of both builds (outside CI)
make formal      # the proofs (outside CI)
make mutants     # every mutant row
```

`.ci/run` runs lint, elab, test and mutants-ci. Failures listed in
`dv/known_failing.list` are reported but do not fail `make test`; each is in
the known-issues list below.

## Measured results

## Known issues
