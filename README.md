# Roselite-TIADC

Roselite-TIADC is the digital receiver subsystem of a four-channel, 12-bit,
4.6 GS/s time-interleaved ADC. It moves each channel's sub-ADC words into the
core clock, corrects offset, gain and bandwidth mismatch per sub-ADC, and
sends every channel out as a non-stalling AXI4-Stream. A SYSREF-driven alignment unit resets the analog
clock dividers and releases every channel at a programmed latency, so that
every chip of a panel gives the same sample index to the same analog instant.
Background calibration of offset, gain, sampling skew and bandwidth mismatch
closes sign-sign LMS loops through the correction coefficients, the tap of
each sub-ADC and the analog delay trims.

```
             adc_clk[c]                     clk (575 MHz)
  ADC c ──► ingress write ──► 16-word ──► ingress read ──► correction ──► framer ──► AXI4-Stream c
  words     (ramp, restart,   elastic     (release,        (tap, offset,   (TUSER, hold
            start point,      buffer,     index, slip)     gain, swap)     and drop)
            frame marker)     Gray ptrs        │                 │  ▲
                                               │                 ▼  │ offers
  sysref_phase/early/late ──► SYSREF capture ──► alignment FSM    statistics ──► sequencer ──► trim
                                               │ (timebase,       engine         qualifier     controller ──► trim_load/code
                                               │  SEARCH..LOCKED)                ▲▼ bandwidth
                                               ▼ div_reset_req/ack               rule engine
                              skew monitor      APB4 register block ──► irq
```

## Release

This is release 1.0 with its follow-up work. It adds the calibration
arithmetic at the widths its ranges need, one adder and multiplier per group
shared by the qualifier and the update, a drift test for weak tones near even
multiples of fs/(2M), the fixes listed in the design review table, and the
bandwidth-mismatch corrector. The corrector is a symmetric three-tap filter
in every lane. Its background loop sets the taps from bandwidth windows of
the statistics engine through a rule engine per group. Every feature of the
first release is in both builds (pair mode in the large build only). The
release's three requirement targets are met in simulation, but the bandwidth
loop misses its own multi-tone target (see the known issues). Before
placement both builds meet 575 MHz on the final sources (+141.4 ps small,
+103.8 ps large). The channel, register block, alignment and qualifier units were
laid out from the final sources with the present constraints, and they meet
setup and hold at both corners with every net routed and no DRC violation.
The statistics engine and sequencer rows come from older sources and
constraints, and the rule engine has not been laid out to the end (see the
known issues). Each figure below names the make target that measured it, and the
known issues at the end list what was not run.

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
| `make gate` | the reset-from-X check and five top-level tests on the small build's netlist in Icarus: three through alignment (two of them through its error paths) and one with nonzero taps (not in CI) |

CI runs `bash .ci/run`. It starts `make formal`, installs the Python
packages it uses into a virtual environment while the proofs run, runs
`make lint` and `make test COVERAGE=1` on both builds, then `make elab`,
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
  channel-lost events. F crosses to the write side as an offer, and every
  buffer word carries which F placed its frame starts, so a running channel
  takes a new F at one frame start without a slip.
- SYSREF capture with early and late copies, the fixed software-selected
  margin side, period checks in periodic, gapped and one-shot modes. The
  edges from word cycle t - 2 of a restart on are judged with the settings
  that the restart takes.
- Alignment FSM with its local timebase: N-edge search, divider reset
  handshake with the divider edge checked on the grid and the write sides'
  restart tracking armed six cycles ahead of the request (so a divider edge
  in the cycle after the request is counted), settle, start point,
  release at reference + R with head-word and occupancy checks (the
  occupancy held to the 11 words that the buffer sustains at every ADC clock
  phase, whatever OCC_MAX says), lock monitoring with MOVE_CONFIRM, alarm and
  relock policies, every timeout.
- Correction: 8 (small) or 32 (large) five-stage lanes with a symmetric
  three-tap filter on the raw samples (tap coefficient s_k per sub-ADC,
  folded with the gain when a set is offered), offset, gain, one rounding and
  saturation. Pending sets (offset, gain, tap) are taken at the data frame
  marker at sample resolution. A sample whose neighbour is not a sample of
  the same run (after a flush, release, relock, underflow, ADC reset, stop,
  a change of pair mode, or a neighbour's beat with another ramp flag) takes
  no tap term, and in pair mode the tap follows the merged order of the two
  channels. Each beat carries the pair mode it was formed in to the framer.
  The tap's own registers run only while a lane has a nonzero tap.
- Output framer: non-stalling AXI4-Stream with hold-and-drop, drop counters,
  TUSER frame start, lane, 25-bit index, aligned and overrange flags, and the
  pair-mode merge of two channels into one 16-way stream (large build).
- Skew monitor: occupancy at the marker, windowed minimum and maximum, drift
  alarms.
- APB4 register block with shadow registers committed at a local frame
  boundary (offsets, gains, taps and trims among them), read-back of the
  active sets, W1C interrupts, counters, and the C header `sw/rsl_regs.h`.
- Calibration per channel pair: statistics engine (6L pipelined multipliers
  per group, Blackman-Harris tapered windows of 2^10 to 2^20 samples, only
  the running channels taking part), qualifier (overload, mean-removed low
  power, tone near k fs/(2M), a band test for weak tones at odd
  multiples and a drift test for weak tones near even ones), sign-sign LMS
  sequencer with gears, a gear-3 trim stop, one wide adder and multiplier
  per group shared by the qualifier and the update,
  re-centering that yields at a trim limit, per-channel ACQUIRE and TRACK
  states and duty-cycled TRACK, and the trim controller with step limit,
  clamp and the four-phase trim bus driven from flops, with acknowledge
  timeouts, a watch for late acknowledges and a stuck acknowledge blocking
  only its own channel. A dropped window stops its update at once, so no
  loop state moves after ENABLE falls.
- Bandwidth loop per group (CAL_CTRL.TAP_EN, off after reset): once the gain
  and skew loops of the ready sets are at their last gear, every adjacent
  window is followed by a bandwidth window with one partner lag from a fixed
  schedule, read on the existing lane multipliers. A rule engine with its own
  20 x 27 multiplier and 84-bit adder turns the windows into exact sign-sign
  steps of the taps (spread gate against single tones, summed numerators,
  tap gears, re-centering, clamp with an interrupt). Pair mode holds the
  taps.

## Measured results

All figures are from runs of the stated target on the stated build. Spur
figures are the worst interleave spur over the channels, read from a windowed
FFT of 65,536 corrected samples per channel after 128 windows of 1024 samples
per sub-ADC in ACQUIRE, unless the row says otherwise.

| figure | target | measured | how |
|---|---|---|---|
| worst interleave spur, tone 0.02 / 5fs/24 / 0.48 fs, small build | -75 dBc | -84.4 / -85.7 / -84.9 dBc | `make test` (`test_cal_spurs.test_spur_target`) |
| worst spur with clipping during acquisition, small build | -75 dBc | -87.6 dBc | `make test` (`test_cal_spurs.test_spur_clipping`) |
| calibration bit-exact against the reference model, small build | exact | 128 windows replayed, every register read equal | `make test` (`test_cal_spurs.test_loop_bit_exact`) |
| spur just outside an exclusion band, k = 1 / 2 / 3, small build | -75 dBc | -89.7 / -85.6 / -90.5 dBc | `make test` (`test_cal_bands.test_band_edge_spurs`) |
| weak second tone 30 or 50 dB down, 0.5 to 2 bins off fs/M or fs/2, F = 1024 and 8192, arriving in ACQUIRE or TRACK, both builds | images at -75 dBc or lower, or updates frozen | eight runs pass. The freeze comes within 2 windows of the tone in ACQUIRE and 4 in TRACK, and lifts within 4 windows after it goes. On the multiple -83 to -92 dBc | `make test` (`test_cal_even.test_even_tone`). All 128 cases pass with `make test TEST_ARGS=--long` |
| the same cases on the reference model, second tone 0.5, 1 and 2 bins off at 0.1 rad, 12 cases per build, level and multiple (3 offsets x 2 F x 2 arrivals) | as above | none missed at 30 dB, nor at 50 dB near fs/M. At 50 dB near fs/2, 11 of the 24 cases of both builds missed (5 small, 6 large) at -46.1 to -66.3 dBc (see the known issues) | `make test` (`test_cal_model.test_even_tone_off_the_multiple`) |
| lone -1 dBFS tone 1 bin off a hold image of the taper, TRACK, w = 12 / 14, small build (reference model) | -72 dBc | -62.4 / -70.1 dBc (see the known issues) | `make test` (`test_cal_drift.test_lone_tone_beside_a_hold_image_in_track`) |
| every calibration value within its width in the width table, model at the extremes of w, Lr, steps and SKEW_AVERAGE | fits | fits, each check shown live one bit narrower | `make test` (`test_cal_widths`) |
| ideal fit of gain, delay and one symmetric tap, front ends at 2 fs with 1% mismatch, alternating / random (model, for the bandwidth corrector) | -75 dBc | -78.1 / -81.4 dBc (gain and delay alone -69.0 / -72.6 dBc) | `make test` (`test_cal_bandwidth.test_ideal_reach_table`) |
| model bandwidth rule in the closed-loop model prototype, front ends at 2 fs with 1% mismatch | -75 dBc | Target input -77.9 dBc. Random pattern on 3 seeds -73.2 to -75.1 dBc. Large build on 3 runs -74.6 to -76.2 dBc. 13 of 16 random tone sets met, worst -74.7 dBc. Single runs scatter by about 3 dB with the rounding of the loop's totals (see the known issues) | `make test` (`test_cal_bandwidth.test_model_rule_in_closed_loop`, `test_model_rule_over_random_spectra`) |
| hardware plan of the model bandwidth rule (one partner lag per window, bandwidth windows from the last gain and skew gear, numerators summed before a step), bit-exact and floating point alike, after 256 windows | -75 dBc | Target input -70.9 dBc. Random pattern on 3 seeds -72.6 to -75.4 dBc. Large build on 2 runs -73.7 and -78.5 dBc. 11 of 16 random tone sets met, worst -71.4 dBc. After 128 windows -67.4 to -72.9 dBc (see the known issues) | `make test` (`test_cal_bandwidth.test_plan_in_closed_loop`, `test_plan_over_random_spectra`) |
| RTL bandwidth loop, single tone 0.02 / 5/24 / 0.48 fs, front ends at 2 fs with 1% mismatch, 128 windows, small build | -75 dBc | -84.9 / -81.0 / -84.5 dBc | `make test` (`test_cal_tap_loop.test_single_tone_with_the_loop`) |
| RTL bandwidth loop on from ENABLE, one tone at 0.2475 / 0.26 fs, small build | TRACK reached, taps within two gear-3 steps | pass over 8 TRACK windows (64 with `make test TEST_ARGS=--long`) | `make test` (`test_cal_tap_loop.test_one_tone_holds_the_taps_in_track`) |
| RTL bandwidth loop, target input at 2 fs with 1% mismatch, 256 windows in ACQUIRE, alternating / random pattern, small build | -75 dBc | -71.3 dBc, missed (see the known issues) / -76.1 dBc. Loop off -68.8 dBc (alternating) | `make test` (`test_cal_tap_loop.test_multi_tone_target`), loop off with `make test TEST_ARGS=--long` (`test_multi_tone_loop_off`) |
| the same on the large build's tone set, alternating / random pattern | -75 dBc | -73.7 dBc, missed (see the known issues) / -76.7 dBc. Loop off -70.5 dBc (alternating) | `make test TEST_ARGS=--long` (`test_cal_tap_loop.test_multi_tone_target`, `test_multi_tone_loop_off`) |
| qualifier freeze at the centre of and inside every band, none outside, both builds | as specified | every band k = 1 to 3 (small) and 1 to 7 (large) | `make test` (`test_cal_bands.test_band_freeze`) |
| worst spur, large build without pair mode, 5fs/24 | -75 dBc | -89.1 dBc | `make test` (`test_cal_qualifier.test_large_convergence`) |
| worst spur at window 128 and over 16 TRACK windows at 0.48 / 0.02 fs, 1 LSB rms noise, small build | -75 dBc ACQUIRE, -72 dBc TRACK | -84.4 / -81.3 dBc at window 128 (0.02 fs: over windows 128 to 143 in ACQUIRE), -84.4 / -84.4 dBc TRACK | `make test` (`test_cal_review.test_noise_dither`) |
| worst merged spur in pair mode, tone 0.02 / 5/24 / 0.48 of 9.2 GS/s, large build | -75 dBc | -90.1 / -88.0 / -83.4 dBc | `make test` (`test_pair_cal.test_pair_spur_target`) |
| reference model, 36 seeds per tone: small 0.02 to 0.48 fs, large 0.02 to 0.48 fs, pair mode 0.02 to 0.48 of 9.2 GS/s | -75 dBc | worst -81.6 / -80.0 / -77.7 dBc, no seed missed | No make target runs the 36-seed sweep, whose figures are recorded in the calibration document (Results). `make test` runs twelve seeds of the large build and pair mode at 0.46 to 0.48 (`test_cal_model.test_large_build_spurs_over_seeds`) |
| tracking: statistics, drift and update enables high, small build | at most 1 cycle in 16 (6.25%) | 5.18% | `make test` (`test_cal_track.test_track_power`) |
| tracking spur under 0.05 ps/ms skew drift on every sub-ADC in alternating directions, 40 TRACK windows (85 fs, 3.4 trim codes), tone 0.4413 fs, small build | -72 dBc, and each trim moves to cancel the drift, within 1.5 codes of it | -79.0 dBc, where the trims held at their TRACK entry codes would leave -64.7 dBc (analog model). Each trim moved 3 or 4 codes to cancel it. Over 80 windows (6.8 codes) at 0.4413 / 0.4792 fs it reads -80.4 / -79.8 dBc against -59.0 / -58.3 dBc untracked, with moves of 6 or 7 codes | `make test` (`test_cal_track.test_track_power`), 80 windows with `make test TEST_ARGS=--long` |
| tracking with the bandwidth loop on (front ends at 2 fs with 1% mismatch, alternating), 0.05 ps/ms skew drift, enables of the statistics, drift, update and qualifier and the rule engine's busy span, small build | at most 1 cycle in 16, -72 dBc | one tone at 0.3131 fs: 4.10%, -87.8 dBc after 8 TRACK windows. Target input: 4.24%, -67.8 dBc after 8 TRACK windows, missed (see the known issues). The 40-window runs (4.04%, -87.5 dBc and 4.21%, -73.3 dBc) come from the sources before the rule engine's pipeline stages and were not run again | `make test` (`test_cal_tap_loop.test_track_power_with_the_loop`), 40 windows with `make test TEST_ARGS=--long` |
| the same in the reference model, 256 TRACK windows under drift, worst over the last 16, alternating / random pattern | -72 dBc | one tone -85.3 / -82.4 dBc, target input -72.2 / -72.4 dBc (see the known issues) | `make test` (`test_cal_tap_loop_model.test_tracking_under_skew_drift_with_the_loop`) |
| pair mode, large build, target input, loop on and off, 256 windows (reference model) | taps held, gain and skew loops converge | taps held, same run either way, TRACK from window 140. Worst image -54.6 dBc with zero taps, -67.7 dBc with the ideal-fit taps loaded by hand (no bandwidth target in pair mode) | `make test` (`test_cal_tap_loop_model.test_pair_mode_target_input_holds_the_taps`) |
| enables with one channel idle / in ADC reset, the other in TRACK | at most 1 cycle in 16 | 4.93% / 4.93% (small), 5.18% in reset (large) | `make test` (`test_cal_sets`) |
| tap corrector against the reference model: random sets with saturation, taps on single lanes, swaps on both sides of the marker with large gain changes, a nonzero tap after a long zero stretch, pair mode with a partner in reset or disabled, both builds | every sample exact | every sample exact | `make test` (`test_tap`, `test_tap_collisions`) |
| ramp mode with odd taps through a flush, an ADC reset, an underflow, a lock, a relock and a RAMP_EN change | no sample lost, duplicated or reordered, no tap term without a real neighbour | pass, every sample checked | `make test` (`test_tap.test_tap_ramp_breaks`, `test_tap_ramp_relock`, `test_tap_ramp_switch`) |
| four chips, 50 resets: lock time from the first SYSREF edge | 4 periods | 3.17 periods worst | `make test` (`test_latency.test_latency_four_chips`) |
| four chips, 50 resets: index spread of one analog instant | 0 samples | 0 samples | `make test` (`test_latency.test_latency_four_chips`) |
| line / branch coverage of rtl/core and rtl/lib | 90% | small 95.6% / 97.1%, large 97.5% / 98.5% (commit 076679f) | `make coverage` |
| test-plan cover points | all hit | small 120 of 120, large 141 of 141 (commit 076679f) | `make coverage` |
| mutants killed | 30 of 30 (at most two waived) | 35 of 35, none waived, each by the one test its row names (commit 076679f) | `make mutants-ci` |
| framer hold-and-drop | proven | unbounded (k-induction), pass | `make formal` |
| elastic buffer order, no loss or duplication | proven, a bounded proof with its depth | bounded: depth 32 with free resets of the minimum width, depth 52 without mid-run resets, pass. Unbounded induction did not converge (see the known issues) | `make formal` |
| divider reset handshake and its progress bound, and six cycles of restart arm before every request | proven, a bounded proof with its depth | bounded: depth 56, pass | `make formal` |
| pair-mode merge order, nothing lost or duplicated, index modulo 2P for every legal P | proven | unbounded (k-induction, depth 6), eight lanes, pass | `make formal` |
| coefficient swap from the marker lane, one set per sample, each lane's h and second difference from its own set and raw neighbours | proven | unbounded (k-induction, depth 8), four lanes, normal mode, pass | `make formal` |
| trim bus contract (codes held while loading), timeout bound and event, update handshake and `loaded` | proven, a bounded proof with its depth | bounded: depth 72, two lanes, ACK_TIMEOUT up to 2, moves up to 15 codes, late acknowledges inside the watch window, pass | `make formal` |
| sequencer offers coefficients only while ENABLE is set | proven | unbounded (k-induction, depth 4), update datapath cut, pass | `make formal` |
| setup slack on `clk`, small / large, before placement | 0 ps or more | +141.4 / +103.8 ps (271,365 / 892,449 cells, commit e0a7e8c). The worst paths of both builds run in a correction lane's tap. The flat mapping moves these margins by tens of picoseconds between runs, and the large build's rule engine paths by more than 100 ps (synthesis document, Results) | `make synth` |
| setup slack on every `adc_clk` and on the crossings, small / large | 0 ps or more | +675.8 / +617.7 ps, crossings +1,054.6 / +1,005.1 ps | `make synth` |
| layout of channel / register block / SYSREF and alignment / qualifier / statistics engine / sequencer / rule engine units, WC and BC | no negative slack, all routed, no DRC | met +235.8 / met +317.2 / met +246.0 / met +35.9 ps WC setup, worst hold +13.0 ps, 0 DRC, 0 unrouted, on the present sources and constraints of these units (channel and alignment on commit e0a7e8c, top pins at 20 ps minimum input delay). The statistics engine (+9.6 ps) and sequencer (+65.9 ps) rows come from older sources and constraints, and the rule engine has not been laid out to the end (see the known issues) | `make pnr` |
| gate level, small build: control outputs known after reset from X | known | all seven known in the 256 cycles after reset | `make gate` (commit e0a7e8c, 271,365 cells) |
| gate level, small build: `test_datapath.test_ramp` on the netlist | pass | pass | `make gate` |
| gate level, small build: `test_ramp_lock.test_ramp_through_lock` on the netlist, three locks | pass | pass | `make gate` |
| gate level, small build: `test_align.test_error_retry_relock` on the netlist, acknowledge timeout retried under the relock policy | pass | pass | `make gate` |
| gate level, small build: `test_align.test_gap_and_period_error_after_lock` on the netlist, missing and late SYSREF edge after lock | pass | pass | `make gate` |
| gate level, small build: `test_tap.test_tap_gain_step` on the netlist, eight manual sets with nonzero taps swapped at markers, every sample against the reference model | pass | pass, 1.52 us simulated in 118 s | `make gate` |
| `.ci/run` wall time, 8 cores | about 30 minutes | 26 minutes on commit 076679f with the machine otherwise idle: suite with coverage 21 min (1,321 pass, 0 fail, 40 known, 0 xpass, 48 skipped), formal 23 min beside it, mutants 129 s | `bash .ci/run` |

Cells and area by build and by unit, and the crossing constraints, are in
`doc/synthesis.rst`. Layout per unit is in `doc/layout.rst`. Layout runs the
small build unit by unit: one channel's ingress, correction and framer, the
register block, SYSREF capture with alignment, and the qualifier, each at
production size, and the statistics engine and the sequencer unit at two
lanes per channel.
The test plan and its cover points are in `doc/verification.rst`.

## Known issues

Open items, each with its reason. Tests that fail and may land are listed in
`dv/known_issues.txt`.

- The bandwidth loop misses its multi-tone target. With the loop on, the
  target input (five to seven tones, front ends at 2 fs with 1% mismatch)
  reads -71.3 dBc (alternating) on the small build and -73.7 dBc on the
  large build (alternating, from the sources before the rule engine's
  pipeline stages) after 256 windows, against -75 dBc, and the loop-off
  figures are -68.8 dBc (small) and -70.5 dBc (large)
  (`test_cal_tap_loop.test_multi_tone_target/pattern=alternate`, listed in
  `dv/known_issues.txt`). The random pattern meets it (-76.1 dBc small,
  -76.7 dBc large). The pipeline stages move each bandwidth window's steps
  by a few cycles against the data, which moved the small build's figures
  from -71.6 and -72.7 dBc.
  The large build's runs and the loop-off runs need
  `make test TEST_ARGS=--long`. The reference model with the loop misses too,
  at -72.8 dBc (alternating) and -74.3 dBc (random) on the small build
  (`test_cal_tap_loop_model.test_target_input_with_the_loop`).
  The loop becomes due only once the gain and skew loops reach gear 3 (about
  window 69), and one partner lag per bandwidth window then leaves 43 to 47
  bandwidth windows in a run, so the taps are still moving at window 256.
  These are the third and fourth attempts at the target after the two of the
  hardware plan, so the miss is recorded with these figures. The model rule
  with every product in every window did better in the closed-loop
  prototype (-77.9 dBc on the target input) but still missed on three of
  seven runs and on 3 of 16 random tone sets. With `make test TEST_ARGS=--long`
  it still misses on one of the 16 sets after 512 windows (-74.5 dBc) and on
  two of the large build's 16 sets (-74.3 and -74.2 dBc)
  (`test_cal_bandwidth.test_model_rule_over_random_spectra[4-512]` and
  `[8-256]`). With a second tone 13 dB down the hardware plan reads
  -73.1 dBc, but gain and delay alone already miss there with the loop off
  (-74.3 dBc, `test_cal_bandwidth.test_plan_on_weak_inputs[two-tones-13dB]`).
  No second-order statistic blind
  to the front end works on every input (calibration specification,
  Bandwidth mismatch). Pair mode holds the taps and has no bandwidth target.
- Tracking with the loop on meets -72 dBc on one tone but not reliably on
  the multi-tone target input. The sets reach TRACK with the taps still at
  their first gear, because the taps take no part in convergence, and after
  8 TRACK windows under the slow drift the target input reads -67.8 dBc
  (`test_cal_tap_loop.test_track_power_with_the_loop/source=target`, listed
  in `dv/known_issues.txt`). Before the rule engine's pipeline stages it read
  -69.9 dBc after 8 windows and -73.3 dBc after 40. In the reference model the
  worst of the last 16 of 256 TRACK windows meets it by 0.2 to 0.4 dB, but
  read after every window over 1,024 TRACK windows it reaches -70.1 dBc, and
  17 to 18 of 64 blocks of 16 windows hold one window above -72 dBc, most of
  them in the first 400 windows while the taps settle. The duty limit holds
  with the rule engine's busy span counted (4.24% at most).
- The spread gate reads the stored rho_2, so a change from many tones to one
  just after a lag-2 window can still step the taps up to twice, and a set
  that stops keeps its part of the rule's state (calibration specification,
  Bandwidth loop, Known limits).
- The bandwidth rule engine is large for what it does. The layout flow maps
  one group's engine to 83,841 cells (10,714 um^2) at four lanes, about 29%
  of the small build's area, and it is busy less than 1% of the cycles. Most
  of it is working storage of one run held in flops (about 6,100 of its
  10,100 flops). On the large build the loop adds 32,200 um^2 (27%), with two
  engines of eight lanes. An estimate from a synthesis with the hierarchy kept
  puts the saving of a register-file store and shared working registers at
  about 16 to 22% of the engine. This was not built.
- The statistics engine, sequencer and rule engine have not been laid out
  to the end on the present sources. The statistics engine (51,920 cells
  after the flow's synthesis, at two lanes per channel) met setup after
  global routing (+0.67 ps at WC) and was stopped in detailed routing with
  10,576 violations left after the router's first pass, at 12.9 GB, to leave
  the machine's memory to the CI run and the gate-level checks. This is its
  third run to stop in routing, so its row in the layout table still comes
  from the release sources and the old constraints.
  The sequencer was not laid out on the present sources and constraints (its
  row comes from sources before the release code review's fixes and from
  the old constraints, which gave every unit input 170 ps of minimum delay),
  and the rule engine (83,841 cells after the flow's synthesis, twice what
  routes here in the time of a run) stopped in placement in both of its
  runs on older sources and needs its front and back halves as units of
  their own (layout document, Runs that did not reach the end). It was not
  run on the present sources, whose pipeline stages close its timing. The
  sequencer's logic is unchanged by that repair, because the rule engine
  took a six-stage multiplier of its own and the shared arithmetic still
  gives the sequencer the unchanged four-stage one.
- The drift test for weak tones near even multiples of fs/(2M) is blind near
  fs/2 while the tone's phase at the window centre is close to 0 or pi. With
  frame-locked windows a tone 50 dB down then still parks the offsets (model:
  -46.1 to -66.3 dBc in 11 of 24 cases 0.5 to 2 bins off fs/2, listed in
  `dv/known_issues.txt`). A curvature term (a parabola under the taper,
  judged from about -20 dBFS) is planned and freezes all of these cases in
  the model, but it is not yet in the RTL and stays off in the model by
  default. It needs a further accumulator per sub-ADC, and it also freezes
  a strong second tone four bins off a multiple (calibration
  specification, Curvature). The term does not close the spot closer than
  0.4 bin (for example 40 dB down 1/6 bin off, -40.4 dBc in TRACK) or at
  w = 14 and above, and it freezes lone tones 6.5 and
  7.5 bins off fs/2 (model tests in `test_cal_drift`, listed in
  `dv/known_issues.txt`). A tone exactly on an even multiple is taken as
  an offset pattern and removed, which takes up to 150 windows (small) or
  350 (large) in TRACK.
- For w > 10 the held taper leaks a lone tone one bin off an image at
  j fs/Lr +- m fs/(Lr 2^(w-10)) into the sums at about -63 dB, and the
  offsets park on it: -62.4 dBc in TRACK at w = 12 (0.1874390 fs) and
  -70.1 dBc at w = 14 (0.2343903 fs) against -72 dBc in the model
  (`test_cal_drift.test_lone_tone_beside_a_hold_image_in_track`).
- Two bins off such an image the drift test freezes a lone tone instead.
  At w = 12 a -1 dBFS tone at 0.1876221 fs fails it in every squares window,
  so the set stays in ACQUIRE at -34.5 dBc in the model
  (`test_cal_drift.test_lone_tone_beside_a_hold_image_in_track[12-two-bins]`).
- The drift test is judged only above a fixed power floor (a lone tone at
  about -29 dBFS), because below it the noise hides a turning tone 50 dB
  down. A weak tone near an even multiple under a quieter carrier is not
  caught, and just above the floor a lone tone still fails the test in a
  few windows (one in 20 at -28 dBFS in the model). No top-level test holds
  the group in HOLD while the drift unit runs.
- A broadband input fails the band test in nearly every squares window up
  to w = 16 and in some at w = 18, and the drift test up to w = 16 (model),
  so gains and trims hold at the default w = 10. One window cannot tell a
  broadband floor from a tone 51 dB down.
- The qualifier and the sequencer with update are 21.6% (small) and 18.6%
  (large) smaller than with the 96-bit arithmetic, not a third. The skew
  sums, spacings and band test need 74 to 84 bits by the width table, and
  the rest of the two units is control and loop state that widths do not
  touch (synthesis document, Area by unit). Several rows of the width table
  are a few bits wider than the tightest bound (for example X at 74 bits
  where 58 suffice while c is not held), and the drift test's own widths
  are in the calibration document's Drift section, not in the table. The
  skew term c is asserted at 18 bits in `test_cal_widths` only, because two
  unit tests feed the model made-up windows where c is larger.
- The long pair-mode run that shows the 25-bit index at P = 2^24
  (`RSL_LONG=1`, `test_pair_mode.test_pair_index_25_bits`) has not passed.
  An earlier run reached 2.62 million of about 3.1 million cycles in 2 hours
  on a busy machine, and the latest, started with `--timeout 14400`, was
  stopped after 2 hours 10 minutes on a machine with a load of about 20 to
  give the CI run the machine. The formal
  proof of the merge covers every legal P.
- The window-count collision test (`test_collisions.test_cal_w1c_meets_window`)
  takes the count cycle from the `irq` rise of a first run, because the
  specification states that cycle against the ports, not against the
  window's last sample.
- Two faults of the divider reset handshake remain, found by the reading of
  the restart arm's specification (design review R15-5 and R15-6) and not
  changed here. After an off-grid divider edge the repeat is due half a
  period after that edge, so with an ADC latency near the top of the legal
  range of R (about 40 cycles with P = 256 and R = 360, for example) it rises
  before the off-grid reset's restart word, the two gaps merge and the
  alignment ends in HEAD_WORD. And the acknowledge of a request that a
  command or an off-grid edge dropped can rise after the next request has
  risen and be taken as its acknowledge. That ends in HEAD_WORD or
  OCCUPANCY, or, when the occupancy lands in range, in a lock on the wrong
  restart. No test runs either case.
- A write side takes any gap in `adc_valid` that comes while its restart
  tracking is armed as the restart gap. The arm rises six cycles before the
  request and stays up while a request is held back, so a gap there, which
  the ADC words contract excludes, would lock the channel a few words off
  with no event (design review R15-3). The tracking is checked by the
  ingress checker and by unit and top-level tests, but by no proof, and the
  checker compares the tracking state by its encoding because Verilator
  faults on a hierarchical reference to the enum constant.
- The specification gives no cycle for the last beat of a stream that a
  request flushes. In `test_restart_arm_review_cases` a stream that the FSM
  released ends in the cycle before the request and a self-released one six
  cycles after it, so that module judges every stream only up to the cycle
  before the request. The alignment harness starts its beat checks two
  cycles after the restart word, and the modules whose divider edge follows
  the request within a few cycles start them later themselves, because
  free-mode beats popped before the flush still leave after that point.
- Gate level covers one chip of the small build, without delays and on few
  seeds. The tap's arithmetic runs there in one test of manual sets in
  normal mode (`test_tap.test_tap_gain_step`), and a ramp with odd taps
  through a flush, an ADC reset and an underflow
  (`test_tap.test_tap_ramp_breaks`) passed once outside `make gate`.
  Saturation by the tap, a relock or RAMP_EN change with nonzero taps, pair
  mode and the bandwidth loop have not run on a netlist. Of the alignment's
  error paths only an acknowledge timeout with its retry, and a missing and a
  late SYSREF edge after lock, run there, and none of the restart arm's
  tests. The large build's netlist, several
  netlists aligning to one SYSREF, the search timeout, configuration and
  occupancy errors, relock after a lock loss and ADC reset hold have not
  been simulated at gate level.
- The coefficient-offer select in `rsl_top` and the one-user rule of the
  shared calibration arithmetic are checked by assertions in simulation
  only, not in a proof, and the proof of the sequencer's offers cuts the
  update datapath and frees the settle counter.
- The elastic buffer proof is bounded (depth 32 with resets, 52 without);
  unbounded induction did not converge.
- `make units` uses the experimental `--keep-hierarchy` option of
  `read_slang`, and its total area is 1.6% (small) and 0.8% (large) above the
  flat netlist.
- After the file splits, the bandwidth back half's per-mode values cross
  between `rsl_cal_bw_back`, `rsl_cal_bw_turns` and `rsl_cal_bw_operands` as
  about twenty separate array ports where one structure per mode would do,
  `rsl_cal_sets` takes the window's configuration as loose bits rather than
  `cal_cfg_t`, and two of the back half's stores are still decoded in
  `rsl_cal_bw_back` while the rest moved to `rsl_cal_bw_turns`. The splits
  changed no behaviour (side-by-side simulation of the old and new back half,
  no mismatch in about 2.6 million cycles at four and eight lanes).
- `make lint` and `make elab` read `rsl_top` only, not the layout wrappers in
  `syn/pnr`. The sequencer's wrapper had fallen behind the rule engine's
  interface and did not elaborate until it was mended. At the two lanes of
  the statistics layout unit a lane would swap its bandwidth partner into
  its second operand's delay line five cycles after its take, past the
  line's three stages, so slang reports an index out of range there and
  that unit has no partner path. The product
  builds (four and eight lanes) are not affected.
- Tap corrector: a word dropped on overflow and a phase move under the
  alarm policy do not unlink beats (as the interface specification states).
  The raw sample registers that feed the tap load with every valid beat,
  whatever the taps. The correction's checker compares the loaded second
  difference with the RTL's own net, so which neighbour is chosen is checked
  by the unit tests' model, the top-level tests and the swap proof, and that
  proof covers normal mode only and cuts the multiplier that folds the gain
  into the tap. The correction is about 2.3 times its release size (two
  multipliers per lane).
