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
design, calibration included. The crossing column is the worst slack over
every clock domain crossing of the build (see below).

========== ========= ============ =============== =============== ==============
build      cells     area (um^2)  worst slack     worst slack     worst slack
                                  ``clk``         ``adc_clk``     crossing
========== ========= ============ =============== =============== ==============
small      169,459   22,979       +142.2 ps       +631.5 ps       +513.1 ps
large      553,967   74,624       +101.3 ps       +575.6 ps       +530.8 ps
========== ========= ============ =============== =============== ==============

Before the first multiplicand of each statistics lane was registered, the
large build missed clk by 2.2 ps on that operand path. The taper table's
read path met clk here but missed it by 22 ps after placement and global
routing of the statistics unit (see the layout document), so the taper index
of the next beat now comes from a flop of its own. abc moves these
margins by some tens of picoseconds after small RTL changes, so they are read
again after every change to the statistics lanes.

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
enables differ from lane to lane, so the copies survive synthesis. The engine changes
the settings only between windows, and every lane is idle for at least four
cycles before its first take, so the copies always hold the engine's values
when they are used.

The first multiplier of a lane takes the taper weight of the current or the
previous beat, from either window in pair mode, or the sample difference in a
qualifier window. Its partial products alone take about 1.45 ns, so both
operands come straight from lane registers. The window reads the taper table
one beat ahead, which makes its weight belong to the beat at the tap, and the
lane registers the selected weight with the sample at the take. The fanout of
the shared weight flop and the selects then fall in the cycle before the
multiplier, where there is no arithmetic.

Area by unit
------------

``make units`` synthesizes the same design with every unit kept as a module of
its own and everything below a unit flattened into it. Nothing is optimized
across a unit boundary, so the sum is a little larger than the flat figure
above (23,348 um^2 against 22,979 um^2 on the small build, 75,241 um^2 against
74,624 um^2 on the large one). The target uses the hierarchy mode of
``read_slang``, which is marked experimental and warns about interface fields
that two units drive in part. The figures are per instance, taken from the
first instance where instances differ by a few cells. The trim stop sits
inside the update, so it is counted in the sequencer row.

The table comes from one run each of ``make units-small`` and
``make units-large`` on the present design. The small run takes about
3 minutes and 0.6 GB, the large one about 10 minutes and 1.6 GB, on one core.
``make units`` is not part of CI.

================================== ========= ================ ================
unit                               instances small build      large build
                                             cells / um^2     cells / um^2
================================== ========= ================ ================
ingress                            per       6,710 / 998      10,764 / 1,634
                                   channel
correction                         per       8,374 / 1,118    16,422 / 2,166
                                   channel
framer (even / odd channel)        per       331 / 58         836 / 117,
                                   channel                    1,242 / 172
SYSREF capture                     one       1,164 / 168      1,297 / 186
alignment FSM with timebase        one       6,657 / 920      6,726 / 933
skew monitor                       one       1,393 / 200      2,643 / 378
register block                     one       6,347 / 1,022    15,863 / 2,577
statistics engine                  per group 70,042 / 9,058   136,396 / 17,679
qualifier                          per group 15,091 / 2,040   15,088 / 2,042
sequencer with update              per group 38,279 / 5,245   52,632 / 7,352
trim controller                    per group 2,300 / 308      4,098 / 548
top-level wiring                   one       469 / 41         1,860 / 160
sum                                          172,531 / 23,348 557,648 / 75,241
================================== ========= ================ ================

Per channel, with every instance counted, each group's units split over its
two channels and the shared units over every channel, the area comes to:

======================================== ============ ============
share per channel (um^2)                 small build  large build
======================================== ============ ============
data path (ingress, correction, framer)  2,173        3,949
calibration                              8,326        13,803
shared units                             1,175        1,059
======================================== ============ ============

The calibration takes 71% of the area on the small build and 73% on the
large one, about 3.8 and 3.5 times the data path of the channels it serves.
The reasons follow.

Statistics engine
   Each sub-ADC has a lane with three 17-bit multipliers in two stages, one
   for the taper weight and one for each product, and 167 accumulator bits,
   because a window runs up to 2^20 tapered samples at full precision and
   takes every beat. The third multiplier works in adjacent windows only,
   where SQ_k and ADJ_k need two products of the same weighted sample. On the
   small build the engine takes about 1,130 um^2 per sub-ADC, its window
   control included. In TRACK the lanes work for at most one window time in
   16, and every register has a flop enable, so the engine's share of
   switching power is far below its share of area. Its leakage scales with
   area.

Calibration sequencer
   The update unit works on 96-bit two's complement values in 24-bit limbs,
   with two multipliers, and keeps a spacing sum and a skew sum of 96 bits for
   every sub-ADC. The per-sub-ADC sums alone are 1,536 flops on the small
   build, about 560 um^2 per group. The unit runs once per window, so this is
   where a narrower design would save most. Whether the sums need 96 bits has
   not been checked.

Qualifier
   The qualifier has its own 96-bit adder and multiplier (about
   1,000 um^2 on the small build). It also runs once per window. Whether one
   set of wide arithmetic could serve both units has not been checked.

Ingress
   The 16-word elastic buffer is built from flops, about 680 um^2 per
   channel on the small build including its read mux. It is written on
   ``adc_clk`` and read asynchronously on ``clk``, and at 928 bits on the
   small build it is far below the 4,096 bits from which the platform would
   map a RAM macro.
