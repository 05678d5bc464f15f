Layout
======

The small build is about 150,000 cells, more than the OpenROAD flow routes
in a reasonable time on one machine, so we lay it out unit by unit. Each unit
is a thin wrapper in ``syn/pnr`` that instantiates the RTL units with flat
ports in place of the interfaces, at the small build's parameters (two
channels of four lanes, no pair mode). ``make pnr UNIT=channel`` runs one
unit through the stock flow on ASAP7, and ``make pnr`` runs them all, one
after the other. Every unit shares one flow configuration
(``syn/pnr/config.mk``) and one constraint file (``syn/pnr/unit.sdc``).

Units
-----

=========== ======================== ================================================
unit        top                      contents
=========== ======================== ================================================
channel     ``rsl_pnr_channel``      ingress, correction and framer of one channel
regs        ``rsl_pnr_regs``         register block
align       ``rsl_pnr_align``        SYSREF capture, alignment FSM with its timebase,
                                     skew monitor
stats       ``rsl_pnr_stats``        statistics engine of one group, two lanes per
                                     channel
qual        ``rsl_pnr_qual``         qualifier of one group, without the adder and
                                     multiplier it uses
seq         ``rsl_pnr_seq``          sequencer with its update datapath and the
                                     shared adder and multiplier, trim controller
                                     of one group
rule        ``rsl_pnr_rule``         bandwidth rule engine of one group, four lanes
                                     per channel
=========== ======================== ================================================

The channel wrapper builds one ingress with ``NUM_CH`` set to 1, which only
changes the width of the status vectors it writes. Its framer has no partner
beat, because the small build has no pair mode. Its correction is built with
the pair logic of channel A (``PAIR_EN`` set, ``UPPER`` clear), and the
partner's beat, the pair mode and the tap coefficients come in on ports, so
synthesis keeps the tap and the pair neighbours. Channel B's path from A's
raw beat into its last lane is not laid out.

The qualifier and the update share one 84-bit adder and one 20 x 27
multiplier per group, which sit in the sequencer. Both are laid out with the
seq unit, so the qual unit holds the qualifier's control, its set totals and
its tests, and nothing of the arithmetic. Both wrappers bring the qualifier's
side of the shared arithmetic (``rsl_cal_arith_if``) out as flat ports at the
interface's full widths. The operands leave the qual unit and enter the seq
unit, and the result and product go the other way. Tying these ports off
instead would let synthesis remove the qualifier's operand logic and fold
away its use of the results. Of the qual unit's 581 port bits, 435 carry the
arithmetic.

The stats wrapper brings out the drift test flags (``drift_busy`` and
``drift``) that the qualifier reads, and the align wrapper brings out the
early frame boundary (``frame_boundary_ahead``) that the trim controller
reads. Without these ports synthesis would remove the logic behind them.

The sequencer talks to the bandwidth rule engine over ``rsl_cal_tap_if``. The
seq wrapper brings the sequencer's side of it out as flat ports and the rule
wrapper the engine's side, so each unit keeps the logic behind the other's
requests.

The table below gives the size of each unit after the flow's ``synth``
target, run on the sources of commit e0a7e8c with the arguments that
``make pnr`` passes, and the floorplan settings in ``syn/pnr/config.mk``. Layout adds tap cells
and buffers to these counts.

=========== ========= ========= ======= ========== =========== =========
unit        lanes per port bits cells   area       utilization placement
            channel                     (um^2)                 density
=========== ========= ========= ======= ========== =========== =========
channel     4         616       31,441  4,024      45%         0.60
regs        4         1,469     10,201  1,401      12%         0.60
align       4         429       10,804  1,421      25%         0.60
stats       2         226       51,920  6,458      45%         0.60
qual        4         581       9,462   1,099      45%         0.60
seq         2         1,568     37,731  4,712      30%         0.45
rule        4         138       81,931  10,663     45%         0.60
=========== ========= ========= ======= ========== =========== =========

One group's statistics engine maps to 93,733 cells at four lanes per
channel, more than routes here in an hour, so the stats unit is laid out at
two lanes per channel. Note that this halves the fanout of the window
settings, which are the critical paths of the full engine in synthesis (see
the synthesis document), so its slack is better than that of the full engine
would be. At two lanes a bandwidth window's lane would also swap its partner
sample into its second operand's delay line five cycles after its take. The
delay line has three stages, so the swap falls past its end and the stats
unit has no partner path. The product builds swap two cycles after the take
at four lanes and one at eight, and are not affected.

The seq unit is laid out at two lanes per channel as well, which takes it
from 46,199 cells to 37,731. It shrinks less than the statistics engine,
because most of it is the serial update datapath, whose size does not follow
the lanes. The qualifier and the sequencer together come to about 56,000
cells at four lanes, so they are separate units. Every other unit is laid
out at production size.

The register block and the alignment unit have many pins for their cells, so
their dies are sized for the pins at 12% and 25% utilization. These figures
were chosen because the register block's router, at 45%, was left with 2,577
violations after its first pass. That run was stopped after the pass, so the
register block may route at a higher figure. The qual unit routes at 45% with
more pins per cell than the alignment unit, so the alignment unit may as
well. Because its die is large for its logic, the register block's cell
count under Results holds many tap cells. The seq unit runs at
30% utilization and a placement density of 0.45, because at 45% and 0.60 its
router was left with about 10,800 violations after its first pass.

Constraints
-----------

Every unit is timed at 1739 ps on ``clk`` and, where it has one, on
``adc_clk``. Every input has a maximum delay of a quarter period and a minimum
delay of 20 ps against the clock of its domain, and every output a maximum of
a quarter period and a minimum of 20 ps against ``clk``. Unlike the synthesis
constraints, the resets are timed, because the flow buffers their trees
before the final timing.

The inputs of a unit are of two kinds, and ``unit.sdc`` lists both for every
wrapper. A pin of ``rsl_top`` itself keeps the block's own delays, measured
from the ideal clock edge. These are the pins in the table below.

=================== =====================================================
unit                pins of ``rsl_top``
=================== =====================================================
channel             ``clk``, ``rst_n``, ``adc_clk``, ``adc_rst_n``,
                    ``adc_valid``, ``adc_data``, ``adc_ovr``,
                    ``m_axis_tready``
regs                ``clk``, ``rst_n`` and the APB inputs
align               ``clk``, ``rst_n``, ``sysref_phase``, ``sysref_early``,
                    ``sysref_late``, ``div_reset_ack``
seq                 ``clk``, ``rst_n``, ``trim_ack``
stats, qual, rule   ``clk``, ``rst_n``
=================== =====================================================

Every other input is an internal port, driven by a flop of a neighbouring
unit on the same clock tree. Its arrival includes that tree's insertion
delay, so its delays are measured from the clock arrival at a reference pin
(``set_input_delay -reference_pin``). We use the clock pin of the first
register, by name, that drives one of the unit's outputs, as a stand-in for
the neighbour's launching flop. With ideal clocks the reference adds nothing.
After clock tree synthesis it adds the propagated latency of that pin at the
corner being analysed, so the hold check at BC is credited with BC's
insertion delay. OpenSTA keeps one reference pin per port and clock edge, so
the maximum delay of an internal port is measured from the same pin. Without
the credit the sequencer unit, which latches its whole configuration straight
from its ports, needs about 7,000 hold buffers at clock tree synthesis and
stops at the flow's buffer limit.

An input that is in neither list stops the flow with an error, and so does a
listed name that is not a port. A new port must therefore be placed in one
list before its unit can be laid out.

The ADC clock is mesochronous to ``clk`` with an unknown phase. Each crossing
between the two is given a maximum datapath delay of one core period and no
hold check. That covers the reads of the elastic buffer storage by the core
domain, which the design allows two core cycles for the data words and one
for the registered head tag. The divider-reset and trim acknowledges are
asynchronous by contract and are not timed.

The statistics window's taper table is a 512 x 16 ROM. The flow counts it
against its RAM limit although Yosys maps it to logic, so the limit is raised
to 8,192 bits.

Reading the results
-------------------

``syn/pnr_report.py`` reads the flow's reports for each unit and prints one
row per unit. The worst slack and total negative slack per corner come from a
short report that the flow writes after extraction (``syn/pnr/corners.tcl``),
which also counts the nets left without wires. The router's violation count
comes from its report and its log, which must agree. A unit passes when every
net is routed, the router reports no violation, and no setup or hold slack is
negative at WC or BC. A missing report, a missing corner or an unparsed line
fails the unit.

Results
-------

Every row below comes from ``make pnr UNIT=<unit>`` and
``syn/pnr_report.py``. Slack is in picoseconds, and a cell count includes tap
cells and the buffers that layout added but not the fillers. Every unit
listed has every net routed and no violation left in the router, and meets
setup and hold at both corners.

=========== ======= ========== ======== ======== ======== ======== ======== ======== ======== ========
unit        cells   area       WC setup WC setup WC hold  WC hold  BC setup BC setup BC hold  BC hold
                    (um^2)     WNS      TNS      WNS      TNS      WNS      TNS      WNS      TNS
=========== ======= ========== ======== ======== ======== ======== ======== ======== ======== ========
channel     32,394  4,124      235.8    0        30.6     0        570.1    0        22.9     0
regs        13,474  1,631      317.2    0        45.6     0        577.8    0        23.9     0
align       11,604  1,473      246.0    0        16.1     0        826.7    0        15.5     0
qual        9,670   1,119      35.9     0        29.6     0        475.8    0        13.0     0
stats       45,290  5,548      9.6      0        85.2     0        659.9    0        38.4     0
seq         46,135  5,452      65.9     0        89.8     0        565.5    0        42.0     0
=========== ======= ========== ======== ======== ======== ======== ======== ======== ======== ========

The channel and alignment rows come from commit e0a7e8c, the register block
row from commit 5eb2678 and the qualifier row from commit ac15792, all with
the present constraints. The later commits leave the sources and constraints
of these four units as they are. The runs shared their machine with other
jobs. The channel ran on three cores beside another layout, two syntheses
and simulations, and took 55 minutes with a peak of 8.9 GB. Its detailed
routing cleared its violations in four passes. The alignment unit ran on two
cores in 42 minutes, with a peak of 5.8 GB. The register block and the
qualifier ran side by side on two cores each, and the qualifier took about
35 minutes.

The statistics engine and sequencer rows come from older sources and from the
older constraints, which gave every input of a unit 170 ps of minimum delay.
Neither unit has been laid out to the end on the present sources (see Runs
that did not reach the end). The statistics engine's row comes from the
release sources, which have no drift test, no bandwidth window and no pair
flag on the beats. The sequencer's row comes from the sources before the
fixes of the release code review (rows R6-1 to R6-7 of the design review).
Those sources lack the narrowed and shared calibration arithmetic, the abort
of a dropped window's update, the trim controller's watch state and the
bandwidth loop's control.

Runs that did not reach the end
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cell counts in this table are those of the flow's synthesis on the
sources of each run.

=========== ========= =============================================================
unit        cells     how far it got
            (synth)
=========== ========= =============================================================
stats       51,920    Run on the present sources and constraints (commit 9eca3d4)
                      with three cores. It met setup after global routing and
                      its timing repair, with a worst WC slack of +0.67 ps. The
                      router left 10,576 violations after its first pass, and
                      the run was stopped in the second pass at 12.9 GB, an
                      hour after its start, to free the machine's memory for
                      other jobs.
seq         36,917    Not run on the present sources or constraints. On the
                      sources of commit 0972e3f it met setup after detailed
                      placement (worst WC slack +118.4 ps) and was stopped
                      there to free the machine for syntheses.
rule        83,841    Not run on the present sources, which add the pipeline
                      stages of its timing repair, nor on the present
                      constraints. Both of its runs, on the bandwidth loop's
                      sources, stopped in placement. At twice the cells that
                      route here in the time of a run, the engine needs its
                      front and back halves as units of their own.
=========== ========= =============================================================

Gate level
----------

``make gate`` takes the synthesized netlist of the small build from
``make synth`` (it runs the synthesis first if the netlist is missing) and
simulates it in Icarus Verilog with the ASAP7 cell models of the platform.
The cell models run without delays and no SDF is annotated, so these runs
check function and reset behaviour, not timing.

The reset check (``dv/gate/rsl_gate_reset_tb.sv``) starts every flop at X,
holds ``rst_n`` and both ``adc_rst_n`` low for eight cycles with all inputs
idle, and then checks that ``div_reset_req``, ``trim_load``,
``afe_pair_mode``, ``m_axis_tvalid``, ``pready``, ``pslverr`` and ``irq`` are
known in each of the 256 cycles after the reset ends. It fails if any of them
is X or Z in any of those cycles.

Five cocotb tests then run on the netlist, one after the other, through
``dv/gate/run_top.py``. It builds the test module's own top level and
testbench sources around the netlist in place of the RTL, and it fails when
a source is missing or the test leaves no result.

``test_datapath.test_ramp`` has the netlist itself as the top level. It sends
ramp data through the ingress, correction and framer of both channels with
TREADY drops, then flushes and sends a second ramp.

``test_ramp_lock.test_ramp_through_lock`` runs in the four-chip testbench
(``dv/harness/rsl_chip4_tb.sv``) built with ``RSL_NETLIST`` defined. In that
build the testbench holds chip 0 only and instantiates ``rsl_top`` without
parameter overrides, because the netlist has the small build's parameters
fixed. The chip starts in ramp test mode and then aligns three times, the
second and third time after ``CMD.RELOCK``. Each alignment goes through
SEARCH, the divider-reset handshake with the testbench's divider responder,
SETTLE, START and RELEASE into LOCKED. After each lock the test checks
IRQ_LOCKED, ALIGN_STATUS.STATE, LOCK_REF of both channels and at least three
multiframes of beats per channel from the head beat on (lane values, ramp and
INDEX steps, TUSER.ALIGN, SOF and LANE). The head beat's value, INDEX and
cycle and the LOCK_REF bounds come from the testbench's alignment model. We
also clear LOCK_COUNT in the cycle of the second entry into LOCKED and expect
the counts 1, 1 and 2.

The last two tests take the alignment through its error paths in the same
one-chip testbench. ``test_align.test_error_retry_relock`` runs under the
relock policy with ACK_TIMEOUT = 4, and the divider responder leaves the
first request unanswered. The test expects IRQ_ALIGN_ERROR, and the state
read just after it must be SEARCH again, or ERROR with cause ACK_TIMEOUT.
The responder acknowledges the second request. The test then checks the lock
(the cycle of IRQ_LOCKED from the model, STATE, LOCKED and REF_LANE), the
head beat and three SYSREF periods of both streams, and that two divider
resets were requested in all.

``test_align.test_gap_and_period_error_after_lock`` locks under the alarm
policy and then leaves out one SYSREF edge and, four periods later, delivers
an edge three samples late. The event interrupts after each of the two are
compared with the alignment model. With seed 1 these are IRQ_GAP for the
missing edge, then IRQ_GAP, IRQ_PERIOD_ERROR, IRQ_PHASE_MOVE and
IRQ_LOCK_LOST for the late one. The chip must then stay in LOCKED with
ALIGNED clear, and both channels must keep streaming in order with
TUSER.ALIGN clear on every beat.

``test_tap.test_tap_gain_step`` runs the tap's arithmetic on the netlist,
which again is the top level. Both channels carry random codes within +-900,
and after a flush to a frame of 151 samples the test commits eight manual
sets. Their gains alternate between about 1.8 and 0.4 of unity, and their
taps are negative in two sets, then positive in two, over the whole range.
Every corrected sample of both ports from the flush on is compared with the
reference model, which places each swap at the first marker after its
commit. With seed 1 the swaps fall on marker lanes 1 and 3, so a set changes
inside a beat and the lanes of that beat run on two sets.

Gate-level results
~~~~~~~~~~~~~~~~~~

These runs used Icarus Verilog 13.0 and cocotb 2.1 with seed 1 on the
netlist of commit e0a7e8c (271,365 cells), whose design sources the later
commits leave as they are, on a machine shared with two layouts, a
synthesis and simulations. A wall time covers the simulation and the
loading of the netlist, without the Icarus build before it.

=================================================== ====== ========== =========
check                                               result simulated  wall time
=================================================== ====== ========== =========
reset from X, seven control outputs                 pass   256 cycles
``test_datapath.test_ramp``                         pass   10.2 us    1,025 s
``test_ramp_lock.test_ramp_through_lock``           pass   3.34 us    418 s
``test_align.test_error_retry_relock``              pass   1.26 us    148 s
``test_align.test_gap_and_period_error_after_lock`` pass   1.51 us    128 s
``test_tap.test_tap_gain_step``                     pass   1.52 us    118 s
=================================================== ====== ========== =========

With the netlist already built, this ``make gate`` took about 36 minutes,
the Icarus builds included. A test that starts a new simulation spends
about 17 s loading the netlist before its first cycle.

The runs described in the rest of this section were made on earlier
netlists and were not repeated on the present one. Both
alignment tests gave the same result on the RTL in Verilator, at the
same simulated time. We also ran a copy of ``test_error_retry_relock`` that
logs every edge of ``div_reset_req``, ``div_reset_ack`` and ``irq`` after
power-up, on both models, and the two logs agree cycle for cycle. The
request falls 64 cycles after it rises, at the timeout, and the chip is back
in SEARCH with CAUSE = ACK_TIMEOUT when ALIGN_STATUS is read after the
interrupt.

Outside ``make gate`` we also ran ``test_ramp_through_lock`` on the netlist
with seeds 2 and 3, which draw other clock phases and SYSREF timing. Both
passed, in 138 s and 132 s.

We also ran ``test_tap.test_tap_ramp_breaks`` on the netlist outside
``make gate``. It sends a ramp with odd h on every lane through a flush, an
ADC reset of channel 0 and an underflow of channel 1, then swaps to a new
set, and checks every beat. It passed in 447 s (5.42 us simulated). The tap
test in ``make gate`` ends at the same simulated time (1,519.89 ns) on the
RTL in Verilator.

To make sure the lock test looks at the netlist's outputs, we tied one output
flop of channel 0 (``m_axis_tdata[20]``, bit 0 of lane 1) low in a copy of
the netlist. The test then failed on the ramp lanes of every lock.

The following has not been run at gate level:

* the large build's netlist,
* the newer alignment and pair-mode tests (``test_align_limits``,
  ``test_pair_beats``, ``test_align_restart_edges``,
  ``test_divider_edge_after_request``, ``test_divider_request_held``,
  ``test_restart_arm_stale_gaps``, ``test_restart_arm_review_cases``),
* more than one chip, so no alignment of several netlists to one SYSREF (with
  four copies Verilator ran out of memory at 15 GB, and the testbench's
  netlist build holds one chip),
* the other alignment tests (search timeout, the error cycle of the
  acknowledge timeout, configuration and occupancy errors, the two
  phase-move policy tests, ADC reset hold), calibration and pair mode,
* the other tap tests (saturation by the tap alone, single lanes, a relock,
  a RAMP_EN change) and the bandwidth loop,
* any simulation with annotated delays,
* ``test_ramp`` and the two alignment tests with any seed other than 1, and
  the lock test with seeds other than 1 to 3.
