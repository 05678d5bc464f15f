Alignment timing
================

The alignment logic is two units in the core domain. The SYSREF capture unit
turns each set of capture words into at most one edge report, with its
resolved position, margin flag and period check. The alignment FSM uses these
reports to find the grid, time the divider reset request, start the write
sides and release the read sides, and then watches the grid while locked. The
states and registers are described in the Alignment section of the interface
specification. Here we add their cycle timing and ordering as seen at the
ports and registers.

Cycle numbering
---------------

Cycles are core cycles. The word cycle w of an edge is the core cycle in which
the capture words that contain its rising edge are on ``sysref_phase``,
``sysref_early`` and ``sysref_late``. A command acts in the cycle after the
APB write that carries it completes. We call that the command cycle t.

Edge reports
------------

Each word cycle gives at most one edge, the first rising edge of the nominal
word. A legal SYSREF never holds two. Every edge is decided in cycle w + 6 and
counts in the state the FSM holds in that cycle, so a state change caused by
the edge is seen from cycle w + 7.

ALIGN_START, RELOCK, an automatic relock and ALIGN_STOP drop the previous
edge. The first edge with word cycle t - 2 or later then has no predecessor.
It is not period-checked, and no gap is counted before it. In one-shot mode
no edge is period-checked.

Edges from word cycle t - 2 on belong to the new alignment, so they are
resolved and accepted with the MARGIN_SIDE and SYSREF mode of the ALIGN_CTRL
that the alignment takes (for an automatic relock, the ALIGN_CTRL of its cycle
t), and they are period-checked against the P that it takes. Edges before
word cycle t - 2 keep the settings of the previous alignment. ALIGN_STOP
changes neither MARGIN_SIDE nor the SYSREF mode, so the edges after it keep
those of the last alignment, but when its lengths are legal the edges from
word cycle t - 2 on are period-checked against its P.

Margin resolution
   A flagged edge takes the first case that holds in the table below, looking
   only at the copy selected by ALIGN_CTRL.MARGIN_SIDE. An unflagged edge
   always has d = 0.

   ======================================================== =====
   selected copy                                            d
   ======================================================== =====
   rises at the nominal sample                              0
   rises one sample before the nominal sample               -1
   rises one sample after the nominal sample                +1
   none of the above                                        0
   ======================================================== =====

Interrupt latency
   The table gives the first cycle in which the IRQ_STATUS bit reads set.
   ``irq`` follows one cycle later when the bit is enabled.

   ================================== =========================================
   event                              IRQ_STATUS bit set from
   ================================== =========================================
   PERIOD_ERROR                       w + 6
   GAP                                w + 6, w being the word cycle in which
                                      the gap is counted
   MARGIN, PHASE_MOVE, LOCK_LOST      w + 8 for an edge, or two cycles after
                                      the ingress event that caused the loss
   LOCKED                             c_rel + 2
   ALIGN_ERROR                        one cycle after the first ERROR cycle
   CONFIG_ERROR                       t + 13 for a failed check, t + 2 for
                                      ALIGN_STOP
   ================================== =========================================

Period check and gaps
---------------------

Every edge with a predecessor is measured from it by resolved position. In
periodic mode IRQ_PERIOD_ERROR is raised unless the distance is exactly P. In
gapped mode the rule is applied after the gap rule below has moved the
reference on by whole periods.

The gap rule keeps a reference, which starts at the resolved position of the
last edge. An edge-free word cycle that holds sample reference + P + 1 or any
later sample counts one missing edge and moves the reference on by P. An edge
at reference + P + 2 or later that shares its word cycle with sample
reference + P + 1 also counts one missing edge. In periodic mode every missing
edge raises IRQ_GAP once, so an edge at distance D > P + 1 from its
predecessor gives floor((D - 2) / P) gaps. A missing edge also makes the next
edge fail the periodic check, because its distance to the previous edge is
not P.

For example, with L = 8 and P = 256, take the previous edge at sample 1000.
Word cycle 157 holds samples 1256 to 1263. An edge at 1257 lies in that word
and gives IRQ_PERIOD_ERROR alone. An edge at 1258 gives IRQ_GAP and
IRQ_PERIOD_ERROR together in word cycle 157. An edge at 1264 lies in the next
word, so word cycle 157 raises IRQ_GAP and the edge then raises
IRQ_PERIOD_ERROR. In gapped mode none of these edges raises IRQ_GAP, and an
edge at 1512 is correct.

Configuration check
-------------------

ALIGN_START, RELOCK and an automatic relock take the alignment registers at
the end of cycle t. For an automatic relock, t is the cycle in which the FSM
decides to relock. After a lock loss that is two cycles before the first
cycle in which IRQ_STATUS.LOCK_LOST reads set. The FSM enters SEARCH
(DIVRESET in one-shot mode) in cycle t + 1, and the registers are checked
alongside for 11 cycles, from t + 1 to
t + 11. When the check fails, the FSM enters ERROR with cause CONFIG in cycle
t + 12, whatever state it has reached. A request waits for the end of the
check, so illegal settings never reach the analog block.

SEARCH
------

SEARCH counts edges decided from cycle t + 4 on (word cycle t - 2 or later),
and only while every enabled write side runs. The first edge counts as 1, an
edge that passes the period check adds one, and an edge that fails it
restarts the count at 1. ALIGN_STATUS.EDGE_COUNT shows the count. The edge
that brings the count to N ends SEARCH, and DIVRESET follows in cycle w + 7.
With N = 1 the first edge ends SEARCH. A cycle in which some enabled write
side is not running clears the count.

The search timeout counts cycles from t + 4 while every enabled write side
runs, and restarts from zero after any cycle in which one does not. ERROR with
cause SEARCH_TIMEOUT is entered exactly SEARCH_TIMEOUT * P / L counted cycles
after the count starts. For example, with every write side running, L = 8,
P = 512 and SEARCH_TIMEOUT = 2, the FSM is in ERROR from cycle t + 132. When
the timeout and the N-th edge fall in the same cycle, the timeout wins. A
value of 0 disables the timeout.

Divider reset request
---------------------

Let e be the resolved position of the edge that ended SEARCH. The request is
due in the cycle after the one that holds sample e + P/2. In one-shot mode it
is due in the first DIVRESET cycle (t + 1). ``div_reset_req`` rises in the
cycle it is due, or later while the acknowledge, seen through a two-flop
synchronizer, is still high or the restart arm below is not yet ready. It also
waits for the register check, so it rises no earlier than t + 13. Only a
one-shot request can meet this limit, because the edge that ends SEARCH has
word cycle t - 2 or later and P/2 is at least 16 cycles.

Restart arm
   The analog block may begin the gap in ``adc_valid`` right after the request
   rises, and the divider edge may follow in the next cycle, so the gap can be
   over within two or three ADC cycles. The FSM therefore arms the write
   sides' restart tracking ahead of the request. The arm rises six cycles
   before the request can first rise: in cycle t + 7 in one-shot mode, where
   the register check holds the request until t + 13, and six cycles before
   the due cycle in periodic and gapped mode. The request rises only in a
   cycle preceded by six cycles in which the arm was high and every enabled
   write side ran. A request that an enabled write side held back by not
   running therefore rises in cycle x + 6 at the earliest, x being the first
   cycle in which every enabled write side runs again. In every other case the
   arm is ready when the request is due, and the request keeps the timing
   given above.

   The arm stays high until the release. It falls with the request after an
   off-grid divider edge (below), and it is low from cycle t + 1 after every
   command that begins or ends an alignment and from the first ERROR cycle.
   While the arm is high, a write side waits for a valid word and then takes
   the next gap (see Ingress in the interface specification). The arm rises
   no earlier than t + 7, so the gap of a request dropped by a command in
   cycle t, which ends within four ADC cycles after the request falls, is
   over or still running when the arm arrives, and is not taken.

The divider edge is the first edge whose nominal sample is at or after lane 0
of the first cycle with the request high. Edges before it are ignored in
DIVRESET. For example, with L = 8 and P = 512, an edge resolved at sample
10,005 makes the request due in cycle 1283, because sample 10,261 lies in cycle
1282. If the request rises then, the divider edge is the first edge at or
after sample 10,264.

The divider edge must lie on the grid e + jP by resolved position (in
one-shot mode it always does). If it does not, the request and the restart
arm fall in cycle w + 7, and a new request is due in the cycle after the
one that holds that edge's resolved position plus P/2. The arm rises again
six cycles before that, so it stays low for at least three cycles. The grid
stays the one from SEARCH. Each request, the first and every repeat, adds
one to ALIGN_STATUS.DIVRESET_TRIES, which counts from 0 at each alignment
start and saturates at 15.

The request falls at the second rising clock edge after the edge that first
samples ``div_reset_ack`` high. A request that is due but held back by a high
acknowledge rises at the second rising clock edge after the edge that first
samples ``div_reset_ack`` low, unless the restart arm is not ready then.
For example, an acknowledge that falls during cycle n is first sampled low by
the edge that starts cycle n + 1, and ``div_reset_req`` is high from cycle
n + 3. SETTLE begins two cycles after the later of the first cycle in which
the synchronized acknowledge reads high and the decision cycle of an on-grid
divider edge. ``afe_pair_mode`` takes ALIGN_CTRL.PAIR_MODE in the cycle after
the request rises.

Acknowledge timeout
   The timer starts in the cycle the request is due and is restarted by every
   repeat. If no acknowledge has been seen, the FSM enters ERROR with cause
   ACK_TIMEOUT exactly ACK_TIMEOUT * 16 cycles after that cycle. With
   ACK_TIMEOUT = 0 it enters ERROR in the next cycle. An acknowledge stops
   the timer only when the request falls before the first ERROR cycle. When
   the request would first read low in that cycle, the FSM enters ERROR with
   cause ACK_TIMEOUT.

Note that an analog block that acknowledges without any SYSREF edge leaves
DIVRESET waiting for the divider edge with no timeout. This breaks the divider
reset handshake contract and is not covered by the acknowledge timeout.

SETTLE, START and RELEASE
-------------------------

SETTLE lasts exactly SETTLE_TIME * 16 cycles, or one cycle with SETTLE_TIME =
0. START follows, and the local timebase is re-phased in the first START cycle.
The last SETTLE cycle still has the previous frame phase. From the first START
cycle on, a cycle holds a local frame boundary when one of its samples lies a
whole number of frames after the divider edge's resolved position, for every
legal F and SETTLE_TIME. For example, with L = 8, F = 16 and the divider edge
resolved at sample 10,005 (cycle 1250), the boundaries fall in the
even-numbered cycles.

With the reference at lane k of cycle c_ref, the release cycle is c_rel as
defined under Latency in the interface specification. The FSM is in START in
cycle c_rel - 1 and in RELEASE in cycle c_rel, which carries the release
pulse to every enabled read side. The cause START_LATE is set in three cases:

* SETTLE has not ended before cycle c_rel - 1, and the FSM enters ERROR in
  the cycle after its first SETTLE cycle at or after c_rel - 1
* an enabled write side reports in START that it had already passed its
  start point
* an enabled write side is seen stopped in any cycle from the one in which
  ``div_reset_req`` rises for the divider edge that is taken (the last
  request, after any repeat) to c_rel - 1, and the FSM enters ERROR in c_rel
  without a release pulse

The late report crosses two synchronizers, so it reaches the FSM before the
release only when START begins early enough. Write sides that are already
past their start point when START begins give START_LATE when the first
START cycle is c_ref or earlier. When it is c_ref + 2 or later, their read
sides are released on empty buffers, the FSM enters ERROR with cause
HEAD_WORD, and each of these channels raises CH_IRQ_UNDERFLOW. When it is
c_ref + 1, either outcome can occur.

A write side counts as seen stopped in a cycle when its bit of
STATUS.CH_RUNNING reads 0 in that cycle, a few cycles after its ADC reset
begins. We fail the alignment even when the write side runs again in time to
count the restart word, because the FSM cannot tell whether it did. Without
this rule, a write side that restarted in free mode could pass the head-word
and occupancy checks and leave the FSM in LOCKED with that channel unaligned.
A stop first seen in c_rel sets START_LATE as well, with ERROR from c_rel + 1
instead of LOCKED. A stop first seen after c_rel is a lock loss, and one seen
before the request rises holds the request back (see Divider reset request).

ALIGN_STATUS.ALIGNED and the aligned flag rise in c_rel with the release
pulse, so the head beat already carries TUSER.ALIGN. The head-word and
occupancy checks are made in c_rel. When they pass, the FSM is in LOCKED from
c_rel + 1 and LOCK_COUNT counts the entry. When they fail, ALIGNED falls and
the FSM is in ERROR from c_rel + 1.

An ALIGN_START or ALIGN_STOP whose command cycle t is c_rel wins over the
release. The read sides are still released in c_rel, but from c_rel + 1 the
FSM follows the command as in any other state. It does not enter LOCKED, and
neither IRQ_LOCKED nor LOCK_COUNT records an entry.

Lock monitoring
---------------

In LOCKED each edge's grid offset is its resolved position minus the nearest
grid position reference + jP, taken in the range -P/2 to P/2 - 1. The FSM
keeps a count of consecutive flagged off-grid edges with the same offset.

==================================== ==========================================
edge in LOCKED                       action
==================================== ==========================================
offset 0                             count cleared
unflagged, offset not 0              phase move, count cleared
flagged, offset +1 or -1             IRQ_MARGIN, counted
flagged, offset of 2 or more samples counted, no IRQ_MARGIN
==================================== ==========================================

A counted edge adds one when its offset equals that of the previous edge and
the count is not zero, and sets the count to 1 otherwise. When the count
reaches MOVE_CONFIRM, a phase move is declared and the count is cleared. A
MOVE_CONFIRM of 0 acts as 1. For example, with MOVE_CONFIRM = 2 two flagged
edges at +1 raise IRQ_MARGIN twice, and the second one also raises
IRQ_PHASE_MOVE and IRQ_LOCK_LOST. A missing edge leaves the count unchanged.

A lock loss (phase move, slip, overflow, underflow or lost channel on an
enabled channel) raises IRQ_LOCK_LOST and sets CAUSE to LOCK_LOST. Under the
alarm policy the FSM stays in LOCKED and every further loss event raises
IRQ_LOCK_LOST again. Under the relock policy it takes the registers again
and enters SEARCH as after RELOCK, and CAUSE stays LOCK_LOST. The aligned flag
falls in the cycle after the loss in both cases.

Causes and state codes
----------------------

CAUSE is set on entry to ERROR and on a lock loss. It is cleared only by
ALIGN_START and ALIGN_STOP, so it still shows the last cause after a relock.

===== ============== ===== ==================
STATE meaning        CAUSE meaning
===== ============== ===== ==================
0     IDLE           0     NONE
1     SEARCH         1     CONFIG
2     DIVRESET       2     SEARCH_TIMEOUT
3     SETTLE         3     ACK_TIMEOUT
4     START          4     START_LATE
5     RELEASE        5     HEAD_WORD
6     LOCKED         6     OCCUPANCY
7     ERROR          7     LOCK_LOST
===== ============== ===== ==================

Lengths and ALIGN_STOP
----------------------

F reaches the local frame phase only at the START re-phase and at
ALIGN_STOP. Until then the local frame boundaries keep the previous F, even
while the FSM searches with the new F and P.

ALIGN_STOP checks only F >= 2L and P >= 32L. When both hold, the local frame
phase restarts in cycle t + 1 and the ingress receives the new F, P and
CH_ENABLE after the flush described below. When either fails, the FSM still
goes to IDLE and flushes, but keeps the F, P and CH_ENABLE that the ingress
holds (those of a request that the ingress has not yet taken are dropped),
leaves the frame phase running and raises IRQ_CONFIG_ERROR. Software must keep the
other register rules itself for free-running operation.

Ingress flush
-------------

=================================== ==========================================
cause                               channels flushed
=================================== ==========================================
core reset                          every built channel
each request, first or repeated     every channel enabled in the new or the
                                    previous configuration
ALIGN_STOP                          every built channel
=================================== ==========================================

A channel that is disabled in both configurations is not flushed by a
request, but the analog block still holds its ``adc_valid`` low until the
restart word. In periodic and gapped mode the request rises about half a
multiframe (P/(2L) cycles, 16 or more) before the divider edge, so the gap
outlasts the 8 or 9 words that a free-running buffer holds. The read side
then underflows once per request (CH_IRQ_UNDERFLOW), flushes itself and
releases again at 8 words with INDEX 0. In one-shot mode a pulse that follows
the request within a few cycles can leave the buffer short of empty, and the
channel then streams on with a jump in its samples and no event. The FSM
ignores the underflow, because the channel is not enabled.

A flush starts in the cycle the request rises, or in cycle t + 1 for
ALIGN_STOP. The ingress takes the new F, P and CH_ENABLE once every flushed
channel reports its write side flushed or not running. After that, each
channel's flush is held until its write side reports flushed or not running
and the applied F has been offered to it (see Frame length crossing in the
interface specification).
