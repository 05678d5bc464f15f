# Roselite-TIADC

Roselite-TIADC is the digital receiver subsystem of a four-channel, 12-bit,
4.6 GS/s time-interleaved ADC. It moves each channel's sub-ADC words into the
core clock, corrects offset and gain per sub-ADC, and sends every channel out
as a non-stalling AXI4-Stream. A SYSREF-driven alignment unit resets the analog
clock dividers and releases every channel at a programmed latency, so that
every chip of a panel gives the same sample index to the same analog instant.
Background calibration of offset, gain and sampling skew closes sign-sign LMS
loops through the correction coefficients and the analog delay trims.

```
             adc_clk[c]                     clk (575 MHz)
  ADC c ──► ingress write ──► 16-word ──► ingress read ──► correction ──► framer ──► AXI4-Stream c
  words     (ramp, restart,   elastic     (release,        (offset, gain,  (TUSER, hold
            start point,      buffer,     index, slip)     swap at marker) and drop)
            frame marker)     Gray ptrs        │                 │  ▲
                                               │                 ▼  │ offers
  sysref_phase/early/late ──► SYSREF capture ──► alignment FSM    statistics ──► sequencer ──► trim
                                               │ (timebase,       engine         qualifier     controller ──► trim_load/code
                                               │  SEARCH..LOCKED)
                                               ▼ div_reset_req/ack
                              skew monitor      APB4 register block ──► irq
```

## Builds

| build | channels | sub-ADCs per channel | rate per channel | file list |
|---|---|---|---|---|
| large | 4 | 8 | 4.6 GS/s | `rtl/rsl_large.f` |
| small | 2 | 4 | 2.3 GS/s | `rtl/rsl_small.f` |

Both are the one module `rsl_top`. The ports, registers and behaviour are in
`doc/interface.rst`, the alignment timing in `doc/alignment.rst` and the
calibration in `doc/calibration.rst`. The design review table is in
`doc/design_review.rst`. The C register header is `sw/rsl_regs.h`.

## Using the repository

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, checkers included |
| `make test` | cocotb unit and top-level tests on Verilator, both builds, from random initial state |
| `make test COVERAGE=1` | the same runs on models built with line and user coverage, keeping the data |
| `make coverage RERUN=0` | line, branch and cover-point report of each build from that data, with reasoned exclusions |
| `make elab` | Yosys elaboration, fails on latches, loops, undriven or multiply driven nets |
| `make formal` | SymbiYosys proofs (framer, elastic buffer, divider handshake, pair merge, coefficient swap, trim bus, coefficient offers) |
| `make mutants-ci` | the mutant table's rows, each applied to a copy and run against its test |
| `make synth` | Yosys and OpenSTA on ASAP7 at the slow corner, before placement (not in CI) |
| `make units` | cells and area of each unit, both builds (not in CI) |
| `make pnr` | the OpenROAD flow unit by unit, `UNIT=name` for one (not in CI) |
| `make gate` | the reset-from-X check and one top-level test on the small build's netlist in Icarus (not in CI) |

CI runs `bash .ci/run`. It installs the Python packages it uses into a
virtual environment, runs `make lint`, runs `make test COVERAGE=1` on both
builds with `make formal` beside it, then `make elab`,
`make coverage RERUN=0` and `make mutants-ci`. The test command is
`make test`. Tests listed in `dv/known_issues.txt` run and are reported but do
not fail the run. Both builds read the design sources from
`rtl/rsl_sources.f` through their own lists.

## Features

Everything below is in both builds unless marked, and is exercised by
`make test`.

- ADC ingress per channel: input registers on the ADC clock, ramp test mode,
  restart detection and start point for alignment, sample-resolution frame
  markers, a 16-word elastic buffer with Gray pointers through `rsl_sync`,
  self-release in free mode, index and slip checks, overflow, underflow and
  channel-lost events.
- SYSREF capture with early and late copies, the fixed software-selected
  margin side, period checks in periodic, gapped and one-shot modes.
- Alignment FSM with its local timebase: N-edge search, divider reset
  handshake with the divider edge checked on the grid, settle, start point,
  release at reference + R with head-word and occupancy checks, lock
  monitoring with MOVE_CONFIRM, alarm and relock policies, every timeout.
- Correction: 8 (small) or 32 (large) four-stage offset, gain, round and
  saturate lanes, with pending sets taken at the data frame marker at sample
  resolution.
- Output framer: non-stalling AXI4-Stream with hold-and-drop, drop counters,
  TUSER frame start, lane, 25-bit index, aligned and overrange flags, and the
  pair-mode merge of two channels into one 16-way stream (large build).
- Skew monitor: occupancy at the marker, windowed minimum and maximum, drift
  alarms.
- APB4 register block with shadow registers committed at a local frame
  boundary, W1C interrupts, counters, and the C header `sw/rsl_regs.h`.
- Calibration per channel pair: statistics engine (4L pipelined multipliers
  per group, Blackman-Harris tapered windows of 2^10 to 2^20 samples, only
  the running channels taking part), qualifier (overload, mean-removed low
  power, tone near k fs/(2M) and a band test for weak tones at odd
  multiples), sign-sign LMS sequencer with gears, a gear-3 skew band,
  re-centering that yields at a trim limit, per-channel ACQUIRE and TRACK
  states and duty-cycled TRACK, and the trim controller with step limit,
  clamp and the four-phase trim bus driven from flops.

## Measured results

All figures are from runs of the stated target on the stated build. Spur
figures are the worst interleave spur over both channels, read from a
windowed FFT of 65,536 corrected samples per channel after 128 windows of 1024
samples per sub-ADC in ACQUIRE.

| figure | target | measured | how |
|---|---|---|---|
| worst interleave spur, tone 0.02 / 5fs/24 / 0.48 fs, small build | -75 dBc | -83.9 / -85.1 / -80.5 dBc | `make test` (`test_cal_spurs.test_spur_target`) |
| worst spur with clipping during acquisition, small build | -75 dBc | -85.6 dBc | `make test` (`test_cal_spurs.test_spur_clipping`) |
| calibration bit-exact against the reference model, small build | exact | 128 windows, 2048 register reads equal | `make test` (`test_cal_spurs.test_loop_bit_exact`) |
| spur just outside an exclusion band (k = 1), small build | -75 dBc | -87.1 dBc | `make test` (`test_cal_qualifier`) |
| worst spur, large build without pair mode, 5fs/24 | -75 dBc | -82.5 dBc | `make test` (`test_cal_qualifier.test_large_convergence`) |
| tracking: statistics and update enables high, small build | at most 1 cycle in 16 (6.25%) | 4.86% | `make test` (`test_cal_track.test_track_power`) |
| tracking spur under 0.05 ps/ms skew drift, small build | -72 dBc | -81.5 dBc | `make test` (`test_cal_track.test_track_power`) |
| four chips, 50 resets: lock time from the first SYSREF edge | 4 periods | 3.17 periods worst | `make test` (`test_latency.test_latency_four_chips`) |
| four chips, 50 resets: index spread of one analog instant | 0 samples | 0 samples | `make test` (`test_latency.test_latency_four_chips`) |
| line / branch coverage of rtl/core and rtl/lib, small build | 90% | 98.8% / 97.2% | `make coverage BUILD=small` (before the last ingress change) |
| mutants killed | 30 of 30 (at most two waived) | 30 of 30 | `make mutants-ci` |
| framer hold-and-drop proofs | proven | unbounded (k-induction), pass | `make formal` |
| elastic buffer order, no loss or duplication | proven | bounded: depth 32 with free resets of the minimum width, depth 52 without mid-run resets, pass | `make formal` |
| divider reset handshake and its progress bound | proven | bounded: depth 54, pass | `make formal` |

Synthesis before placement (`make synth`, ASAP7 slow corner, 1739 ps on
every clock, ideal clocks) is in `doc/synthesis.rst`.

## Known issues

Open items, each with its reason. Tests that fail and may land are listed in
`dv/known_issues.txt` (empty at present).

- Pair-mode calibration of the merged 16-way stream is built and unit tested
  against the model, but no top-level run has measured its spurs yet.
- The long pair-mode run that shows the 25-bit index at P = 2^24
  (`RSL_LONG=1`) takes about an hour and has not completed.
- `make synth` misses 1739 ps before placement by 38.6 ps on the small build
  and 100.4 ps on the large build. The window settings of the statistics
  engine drive every lane through a chain of buffers. One attempt (a
  registered copy per lane) was merged back by synthesis and not kept. See
  `doc/synthesis.rst`.
- The constraints declare each ADC clock asynchronous to `clk`, so the paths
  from the elastic buffer storage into the core domain (two cycles by design,
  one for the registered head tag) are not timed. Layout needs explicit
  maximum delays there.
- `make pnr` (layout) has not been run.
- `trim_load` is a flop compare in the timebase, a gate and the port, not a
  flop output.
- The manual trim load made by the commit that sets CAL_CTRL.ENABLE is not
  followed by the 256-cycle wait that the calibration specification asks
  before the first window. It loads the codes already on the DAC in the tests.
- CAL_WINDOWS timing relative to the end of a window is not specified.
- The ingress proof (`make formal`) is bounded (depth 32 with resets, 52
  without); unbounded induction did not converge within 16 minutes.
- Coverage and formal are not yet run by CI; CI runs `make lint test elab`
  and the mutant rows. With every unit at the top level, the next step is to
  add them.
