Synthesis
=========

``make synth`` reads each build with Yosys (``read_slang``), maps it to the
ASAP7 RVT cells at the slow corner with buffering for the platform's driver
and load, and times it with OpenSTA at 1739 ps on ``clk`` and on every
``adc_clk``. Clocks are ideal and nothing is placed, so the figures are an
early check of logic depth, not sign-off. Reset pins and the asynchronous
acknowledges are not timed, for the reasons given in ``syn/rsl_top.sdc``.

Results
-------

These figures come from one ``make synth`` run per build of the complete
design, calibration and the bandwidth loop included, on commit e0a7e8c. The
commits after it change tests, checkers, the formal harness and documents,
and no file in ``rtl/core`` or ``rtl/lib``. The crossing column is the worst
slack over every clock domain crossing of the build (see below).

========== ========= ============ =============== =============== ==============
build      cells     area (um^2)  worst slack     worst slack     worst slack
                                  ``clk``         ``adc_clk``     crossing
========== ========= ============ =============== =============== ==============
small      271,365   36,550       +141.4 ps       +675.8 ps       +1,054.6 ps
large      892,449   119,431      +103.8 ps       +617.7 ps       +1,005.1 ps
========== ========= ============ =============== =============== ==============

On both builds the worst ``clk`` path runs in a correction lane, from the
tap's second difference (``second_q``) into its product register
(``product_q``). On the small build ``adc_clk0`` has +703.6 ps and
``adc_clk1`` +675.8 ps. The worst crossing of both builds is in the group
``clk to adc_clk1, all``.

These margins are not fixed figures. abc's mapping of the flat design moves
them by tens of picoseconds between runs of nearly the same sources, and the
paths of the bandwidth rule engine's back half on the large build by more
than 100 ps. On commit d6521cb, whose core sources differ only in the
alignment FSM and the ingress, ``make synth`` gave +159.1 ps on the small
build and +73.0 ps on the large one, with the large build's worst path in
the back half (from the returned job's tag into the term register that
takes the multiplier's product).

The rule engine's back half is pipelined so that no cycle holds a select, a
conditional negation, a wide adder and a hold together. The DFT half-sums
accumulate in two 16-bit limbs with a registered carry. The exact turns and
chains form their sums in a phase of their own from terms picked and inverted
a cycle ahead, the odd turn's operand sum has a stage of its own, and each sum
before a store is formed in two halves. The front half rounds x_k as the
product returns, and holds and writes it a cycle later. The rule engine's
multiplier takes six stages (unsigned slices with the signs added as rows,
half products, and the last sum split in two), and the sequencer's multiplier
takes four. The stages change no result, so the steps stay bit-exact with the
reference model. In a flat synthesis of the rule engine alone (not a make
target, on the rule engine sources of both runs above) every endpoint has at
least +313.5 ps at four lanes and +303.6 ps at eight lanes, so the margin of
these paths in the flat large build is smaller than the module figures
suggest.

The drift unit compresses the three terms of M_k into a carry-save pair and
adds the pair in two 22-bit halves with a registered carry, because one
44-bit carry chain does not fit in a cycle. The deviation Lr M_k - sum M_j
(a shift by the set size and a 48-bit subtraction) also runs in two halves
with a registered carry. Each of the two carries adds a cycle to every pass
of the drift test.

The write side takes its frame step from the offered F into a flop of the
ADC domain before the marker arithmetic, so the crossing from ``clk`` into
the ADC domain ends at that flop.

Against commit b34b3f2, the last without the bandwidth loop, the present
builds are about 79,000 cells (10,800 um^2) larger on the small build and
236,000 cells (32,200 um^2) on the large one. Most of the difference is the
rule engines of the groups (see the known issues in the README). On that
commit ``make synth`` gave 192,475 cells and 25,721 um^2 on the small build
and 656,309 cells and 87,262 um^2 on the large one.

Every flop maps to DFFHQx4, the only flop of the library with a true output,
so the flop area here is about 8% above what a DFFHQNx1 with an inverter
would take.

Clock domain crossings
----------------------

Each ``adc_clk`` has the frequency of ``clk`` and an unknown phase that
drifts, so the edge relation that STA would assume between the two clocks
means nothing. We give every crossing a maximum delay of its own instead, with
clock latency left out so that the budget still holds after clock tree
synthesis. Hold is not checked across the domains.

=================================== ============= ===========================================
path                                maximum delay reason
=================================== ============= ===========================================
into a synchronizer first stage     one period    keeps the bits of a Gray pointer within
                                                  one step of each other and the crossing
                                                  latency at the figure that the buffer
                                                  depth and R assume
quasi-static setting into the ADC   one period    taken only after its synchronized
domain (start point, frame length)                qualifier, which is at least two cycles
                                                  later, so one period is a safe bound
elastic buffer storage to the core  two periods   a word can be popped only after its Gray
registers                                         write pointer has passed both
                                                  synchronizer flops
elastic buffer storage to the head  one period    the tag samples the head word every cycle
tag                                               and is used from the first cycle in which
                                                  the occupancy counts the word
=================================== ============= ===========================================

The timing run prints one line per crossing group and ADC clock with its worst
slack, for example ``crossing adc_clk0 to clk, storage to core registers``,
and stops with an error when a group has no path. A group is found by the
instance names of the storage, the head tag and the synchronizers, and the
constraints check that those names still match.

Statistics engine settings
--------------------------

The window kind and the pair mode of the statistics engine reach every lane of
a group, about a thousand loads on the large build. From one flop, the buffer
chain alone takes 0.9 ns. Yosys merges identical register copies, so each
lane keeps its own copy and loads it only while that lane is idle. The
enables differ from lane to lane, so the copies survive synthesis. The
engine changes the settings only between windows, and every lane is idle
for at least four cycles before its first take, so the copies always hold
the engine's values when they are used.

The first multiplier of a lane takes the taper weight of the current or the
previous beat, from either window in pair mode, or the sample difference in a
qualifier window. Its partial products alone take about 1.45 ns, so both
operands come straight from lane registers. The window reads the taper table
one beat ahead, which makes its weight belong to the beat at the tap, and the
lane registers the selected weight with the sample at the take. The fanout of
the shared weight flop and the selects then fall in the cycle before the
multiplier, where there is no arithmetic. The taper index of the next beat
comes from a flop of its own. Without it, the path from the window position
through the taper table into the weight register meets ``clk`` here but not
after placement and global routing of the statistics unit.

Area by unit
------------

``make units`` synthesizes the same design with every unit kept as a module of
its own and everything below a unit flattened into it. Nothing is optimized
across a unit boundary, so the sum is a little larger than the flat figure
of ``make synth`` on the same sources. The target uses the hierarchy mode of
``read_slang``, which is marked experimental and warns about interface
fields that two units drive in part. The figures are per instance, taken
from the first instance where instances differ by a few cells. The trim
stop sits inside the update, so it is counted in the sequencer row.
``make units`` is not part of CI.

The table and the per-channel shares below come from one ``make units`` run
of both builds on commit b34b3f2 and were not run again on the present
sources. Those sources have the tap corrector but not the bandwidth loop, so
there is no row for the rule engine, and the sequencer, statistics engine,
ingress, SYSREF capture, timebase and register block have changed since. On
that commit the small build's sum is 26,066 um^2 against 25,721 um^2 from
``make synth``. The small build took 5 minutes and 0.7 GB, the large one
22 minutes and 1.8 GB, each on one core of a loaded machine (166 s and
602 s of processor time).

================================== ========= ================ ================
unit                               instances small build      large build
                                             cells / um^2     cells / um^2
================================== ========= ================ ================
ingress                            per       6,710 / 998      10,812 / 1,636
                                   channel
correction                         per       19,485 / 2,518   38,843 / 5,004
                                   channel
framer (even / odd channel)        per       331 / 58         836 / 117,
                                   channel                    1,242 / 172
SYSREF capture                     one       1,139 / 167      1,269 / 185
alignment FSM with timebase        one       6,627 / 921      6,712 / 932
skew monitor                       one       1,393 / 200      2,612 / 376
register block                     one       7,182 / 1,153    18,906 / 3,094
statistics engine                  per group 79,530 / 10,339  150,713 / 19,566
qualifier                          per group 7,586 / 920      7,556 / 914
sequencer with update              per group 35,587 / 4,873   50,198 / 6,887
trim controller                    per group 2,185 / 294      3,907 / 522
top-level wiring                   one       682 / 59         2,714 / 234
sum                                          194,832 / 26,066 658,982 / 87,702
================================== ========= ================ ================

More than half of the correction is the tap corrector. Each lane folds the
gain into the tap with a 17 x 12 multiplier behind the pending set,
multiplies h by the second difference with a 14 x 14 multiplier, and keeps
h, the second difference and the tap product in registers of its own. The
input stage also holds every raw beat for a cycle, with the last lane of the
beat before it and, in pair mode, the partner's beat. One small-build
correction has 1,294 flops. A lane's tap registers hold while both of its sets have a zero s, as
given under Tap in the interface specification. The register block holds the
shadow and committed TAP registers and the read paths of TAP and TAP_ACTIVE,
and the sequencer holds the taps that the loops load.

Per channel, with every instance counted, each group's units split over its
two channels and the shared units over every channel, the area comes to:

======================================== ============ ============
share per channel (um^2)                 small build  large build
======================================== ============ ============
data path (ingress, correction, framer)  3,569        6,789
calibration                              8,214        13,931
shared units                             1,250        1,205
======================================== ============ ============

On those sources the calibration takes 63% of the area on the
small build and 64% on the large one, about 2.3 and 2.1 times the data path
of the channels it serves. The reasons follow.

Statistics engine
   Each sub-ADC has a lane with three 17-bit multipliers in two stages, one
   for the taper weight and one for each product, and 167 accumulator bits,
   because a window runs up to 2^20 tapered samples at full precision and
   takes every beat. The third multiplier works in adjacent windows only,
   where SQ_k and ADJ_k need two products of the same weighted sample. In
   the run above the engine takes about 1,290 um^2 per sub-ADC on the small
   build, its window control included. In TRACK the lanes work for at most
   one window time in 16, and every register has a flop enable, so the
   engine's share of switching power is far below its share of area. Its
   leakage scales with area.

Calibration sequencer
   The sequencer holds the group's 84-bit adder in four 21-bit limbs and its
   20 x 27 multiplier, which the update and the qualifier take in turns.
   The update has one narrower multiplier of its own in the skew estimate,
   and keeps a spacing register of 77 bits and a skew sum of 84 bits for
   every sub-ADC. Those sums are 1,288 flops on the small build and 2,576
   on the large one. Every width is the one derived in
   Arithmetic widths of the calibration specification, and the skew sums,
   which add up to 15 windows of position errors, set the widest.

   We keep the limbs because a plain registered 84-bit adder of three
   operands, synthesized alone with the same libraries and abc settings (not
   a make target), misses the clock by far, and every pass is scheduled
   around the five-cycle latency of the limbs. The sums stay in flops. In the
   sign pass they are read at two places and written at a third in one
   cycle, which a register file with one port cannot do without a slower
   schedule, and at 2,576 bits or less they are below the 4,096 bits from
   which the platform would map a RAM macro. A register-file wrapper was not
   synthesized for comparison.

Qualifier
   The qualifier has no adder or multiplier of its own. Its tests compare
   shifted values instead of full products, so no value needs more than 76
   bits, and it runs on the sequencer's 84-bit adder and 20 x 27 multiplier
   while its ``busy`` flop is set. The schedule is given in Arithmetic widths
   of the calibration specification. The operands and results pass through
   an interface (``rsl_cal_arith_if``), and the sequencer selects the
   qualifier's or the update's operands with ``busy``, as it does for the
   result bank.

The table below compares three versions of the qualifier and the sequencer
with update: every value 96 bits wide with a 96-bit adder in the qualifier,
the widths cut with a 76-bit adder and a 20 x 20 multiplier in the
qualifier, and the present shared arithmetic. The figures come from
``make units-small`` and ``make units-large`` on the sources of each
version, all before the tap corrector and the bandwidth loop, and were not
run again. The changes in area are against the 96-bit version.

========================================= ================ ================
unit, cells / um^2                        small build      large build
========================================= ================ ================
qualifier, 96 bits                        15,091 / 2,040   15,088 / 2,042
qualifier, 76 bits                        13,335 / 1,751   13,291 / 1,747
qualifier, shared arithmetic              7,520 / 912      7,565 / 913
sequencer with update, 96 bits            38,279 / 5,245   52,632 / 7,352
sequencer with update, 84 bits            33,545 / 4,633   46,166 / 6,516
sequencer with update, shared arithmetic  35,062 / 4,798   48,902 / 6,738
both units, widths cut                    -12.4%           -12.0%
both units, shared arithmetic             -21.6%           -18.6%
========================================= ================ ================

Sharing takes 839 um^2 out of the qualifier on the small build and 834 um^2
on the large one. The sequencer grows by 165 and 222 um^2 for the operand
select and the wider multiplier (20 x 27 instead of 18 x 27), so the two
units save 674 and 612 um^2 together. The target for the two units together
is a cut of one third, which the shared arithmetic misses. Narrower
arithmetic cannot do much more, because the skew sums, the spacings and the
band test need 74 to 84 bits (Arithmetic widths in the calibration
specification), not far below 96. The two units also hold the control, the
register copy, the offsets and gains, the gears and the trim stop state,
which neither step touches.

Ingress
   The 16-word elastic buffer is built from flops. On commit 17e6335 it
   took about 680 um^2 per channel on the small build, its read mux
   included, and that figure was not measured again. It is written on
   ``adc_clk`` and read asynchronously on ``clk``, and at 928 bits on the
   small build it is far below the 4,096 bits from which the platform would
   map a RAM macro.
