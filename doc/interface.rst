Roselite-TIADC interface specification
======================================

Roselite-TIADC takes eight (large build) or four (small build) 12-bit sub-ADC
samples per channel per ADC clock cycle, moves them into the core clock through
a 16-word elastic buffer, corrects offset, gain and bandwidth per sub-ADC, and
sends them out as one non-stalling AXI4-Stream per channel. A SYSREF-driven
alignment unit resets the analog clock dividers and releases every channel at a
programmed latency, so every chip of a panel gives the same sample index to the
same analog instant. Software controls it through an APB4 register block,
whose shadow registers are committed at a local frame boundary, and one
registered ``irq`` line.

Builds
------

Both builds are the one module ``rsl_top`` with three parameters. Each build
has its own file list in ``rtl/``.

============================= ============ ============
parameter                     large build  small build
============================= ============ ============
``NUM_CH`` (C)                4            2
``NUM_LANES`` (L)             8            4
``PAIR_EN``                   1            0
sample rate per channel       4.6 GS/s     2.3 GS/s
TDATA width per channel       128          64
calibration groups            2            1
============================= ============ ============

All clocks run at 575 MHz. A core cycle holds L samples of every channel.

Number formats
--------------

================= =========================================================
quantity          format
================= =========================================================
input sample      12-bit two's complement, one overrange bit per sample
offset            10-bit two's complement, quarter-LSB units
gain              16-bit unsigned Q2.14, unity is 16384
tap               12-bit two's complement, units of 2^-18
output sample     16-bit two's complement, 1/16 LSB units
trim              8-bit unsigned code, 25 fs per code, center 128
================= =========================================================

The correction of sample x with offset o, gain g and a zero tap is::

    y = sat16( ((4*x - o) * g + 2048) >>> 12 )

where ``>>>`` is an arithmetic shift and ``sat16`` clamps to -32768..32767.
Unity coefficients (o = 0, g = 16384) give exactly 16x. A nonzero tap adds a
term ahead of the rounding, as given under Tap. A beat that carries the ramp
flag (see Ramp test mode) is not offset or gain corrected. Lane k of the output
is then the 12-bit ramp value, with its tap term, and four zero bits above it.

Clocks, resets and domains
--------------------------

====================== =====================================================
domain                 signals
====================== =====================================================
core (``clk``)         ``rst_n``, APB, SYSREF capture words,
                       ``div_reset_req``, ``trim_load``, ``trim_code``,
                       ``afe_pair_mode``, AXI4-Stream ports, ``irq``
ADC c (``adc_clk[c]``) ``adc_rst_n[c]``, ``adc_valid[c]``, ``adc_data[c]``,
                       ``adc_ovr[c]``
asynchronous           ``div_reset_ack``, ``trim_ack[c]``
====================== =====================================================

``adc_clk[c]`` has the frequency of ``clk`` and an unknown phase that may drift
slowly. Every reset is synchronous and active low in its own domain.

Core reset alone
   Every core unit returns to its reset state. TVALID is low from the first
   moment of the reset. ``div_reset_req``, ``trim_load``, ``afe_pair_mode`` and
   PREADY are flops with a synchronous reset, so they fall at the first clock
   edge of the reset and can still be high in its first cycle. PREADY stays low
   in the first cycle after the reset as well. Each ingress write side is held
   flushed by a flush request that is asserted during the core reset and
   crosses into the ADC domain through a synchronizer, so the write side writes
   nothing while the read side is in reset. The alignment FSM leaves reset in
   IDLE with the register defaults.

ADC reset of channel c alone
   The write side of channel c clears and writes nothing. Its running status
   crosses to the core domain. When the read side sees the write side leave
   the running state, it flushes, stops the channel's output (TVALID low from
   the next beat on) and raises CH_IRQ_LOST. A locked FSM treats this as a
   lost lock (see Lock monitoring). Between the rise of ``div_reset_req`` and
   the release it ends the alignment in ERROR with cause START_LATE, as given
   under SETTLE, START and RELEASE in Alignment timing. Other channels keep
   running. When the reset ends, the channel resumes as described under
   Ingress.

No port accepts a transfer while the logic behind it is in reset. The ADC
ports ignore ``adc_valid`` while ``adc_rst_n[c]`` is low. While the core
domain holds the channel flushed they write nothing, but the restart
tracking still sees ``adc_valid`` (see Ingress).

A reset must stay low for at least four cycles of its own clock and four
cycles of ``clk``, so that the other domain sees it through its
synchronizers. At power-up the core reset must be low while every ADC reset is
low, so that each write side starts flushed.

Top-level ports
---------------

Arrays are packed with element 0 in the low bits. ``adc_data`` of channel c,
lane k occupies bits ``[12*(L*c+k) +: 12]`` of the flat port.

========================= ===== ======== ========================================
port                      dir   domain   meaning
========================= ===== ======== ========================================
clk                       in    core     core clock
rst_n                     in    core     core reset, active low
adc_clk[C]                in    ADC c    ADC output clocks
adc_rst_n[C]              in    ADC c    ADC domain resets, active low
adc_valid[C]              in    ADC c    word valid
adc_data[C*L*12]          in    ADC c    samples, lane k is sub-ADC k
adc_ovr[C*L]              in    ADC c    overrange per sample
sysref_phase[L]           in    core     nominal SYSREF capture word
sysref_early[L]           in    core     early copy
sysref_late[L]            in    core     late copy
div_reset_req             out   core     divider reset request
div_reset_ack             in    async    divider reset acknowledge
trim_load[C]              out   core     trim load request per channel
trim_code[C*L*8]          out   core     trim codes, lane k of channel c at
                                         ``[8*(L*c+k) +: 8]``
trim_ack[C]               in    async    trim acknowledge per channel
afe_pair_mode[C/2]        out   core     pair-mode select per group
m_axis_tdata[C*L*16]      out   core     stream data, channel c at
                                         ``[16*L*c +: 16*L]``
m_axis_tuser[C*32]        out   core     stream side band, channel c at
                                         ``[32*c +: 32]``
m_axis_tvalid[C]          out   core     stream valid
m_axis_tready[C]          in    core     stream ready
paddr[16]                 in    core     APB address, byte address
psel, penable, pwrite     in    core     APB control
pwdata[32], pstrb[4]      in    core     APB write data and strobes
pprot[3]                  in    core     ignored
pready, pslverr           out   core     APB response
prdata[32]                out   core     APB read data
irq                       out   core     interrupt, level, active high
========================= ===== ======== ========================================

Every output of ``rsl_top`` is driven by a flop, as listed below, so no
input reaches an output through logic alone. The one exception is TVALID.

==================================== ==================================================
output                               driven by
==================================== ==================================================
``div_reset_req``                    request flop of the alignment FSM
``trim_load[c]``                     load flop of the trim controller
``trim_code[c]``                     trim register of the trim controller
``afe_pair_mode[g]``                 pair-mode register of the alignment FSM
``m_axis_tdata``, ``m_axis_tuser``   framer output registers
``m_axis_tvalid[c]``                 framer valid flop AND ``rst_n``, so that TVALID is
                                     low from the first moment of a core reset, before
                                     the first clock edge clears the flop
``pready``, ``prdata``, ``pslverr``  APB response registers
``irq``                              interrupt flop
==================================== ==================================================

Analog contracts
----------------

ADC words
   On each rising edge of ``adc_clk[c]`` with ``adc_valid[c]`` high, lane k of
   ``adc_data[c]`` holds sub-ADC k's sample, which is channel sample
   ``n*L + k`` of word n. The overrange bit goes with its sample. A word with
   ``adc_valid`` low carries nothing and is not counted. Outside an ADC reset,
   ``adc_valid`` is low only in the gap of a divider reset, and a change of
   ``afe_pair_mode`` falls inside that gap. The ingress takes other gaps
   without a slip, but one that comes while the restart tracking is armed is
   taken as the restart gap (see Ingress).

SYSREF capture words
   In each core cycle bit k of ``sysref_phase`` is the SYSREF level at sample
   instant k of that cycle, as seen by the nominal capture flop.
   ``sysref_early`` and ``sysref_late`` are the same level sampled slightly
   before and slightly after the nominal instant. SYSREF is a level that
   stays high for at least two samples and low for at least two samples.

Divider reset handshake
   ``div_reset_req`` rises in a cycle chosen by the alignment FSM. The analog
   block resets every channel's clock dividers on the divider edge, the first
   SYSREF rising edge whose nominal sample is at or after lane 0 of the first
   cycle with the request high, at the sample where the nominal flop first
   sees SYSREF high (the nominal position). It holds ``adc_valid`` low on every
   channel from at most four ADC cycles after the request rises until the first
   word after the restart, and at least one word is low. That word (the
   restart word) holds, in lane 0, the sample taken at the nominal position.
   After the restart word the analog block raises ``div_reset_ack``. The
   request stays high until the acknowledge is seen or times out, until
   CMD.ALIGN_START or CMD.ALIGN_STOP drops it, or until the FSM drops it
   after an off-grid divider edge. The acknowledge falls after the request
   falls. A request that falls before any edge arrived resets nothing, and
   ``adc_valid`` is high again from at most four ADC cycles after it falls.
   An acknowledge that is still high when a request would rise delays that
   request until it falls.

Trim load handshake
   The codes are placed on ``trim_code[c]`` at least one cycle before
   ``trim_load[c]`` rises, and they change only while both ``trim_load[c]``
   and ``trim_ack[c]`` are low. ``trim_load[c]`` rises only in a cycle that
   holds a local frame boundary, and never while ``trim_ack[c]`` is high. The
   trim DAC raises ``trim_ack[c]`` once it has taken the codes and lowers it
   after ``trim_load[c]`` has fallen. The acknowledge passes a two-flop
   synchronizer, so ``trim_load[c]`` falls three cycles after the cycle in which
   ``trim_ack[c]`` rises. TRIM_ACTIVE holds the codes last acknowledged and
   takes the new ones in the cycle in which ``trim_load[c]`` falls. For example,
   when ``trim_load[c]`` rises in cycle n and ``trim_ack[c]`` in cycle n+5,
   ``trim_load[c]`` is high in cycles n to n+7 and TRIM_ACTIVE shows the new
   codes from cycle n+8.

   Let T be CAL_TRIM_CTRL.ACK_TIMEOUT, where 0 acts as 1. ``trim_load[c]`` is
   high for at most 16T cycles. When it rises in cycle n and no acknowledge is
   seen, it is high in cycles n to n+16T-1, and CAL_IRQ_STATUS shows
   CAL_IRQ_TRIM_TIMEOUT from cycle n+16T+1. TRIM_ACTIVE keeps the old
   codes. The controller keeps the new ones and loads the channel again after
   the next skew update, because its codes then differ from the acknowledged
   ones.

   After a timeout the controller watches the acknowledge for the 16T cycles
   that follow the fall, that is cycles f to f+16T-1 when ``trim_load[c]`` is
   first low in cycle f. The load is complete only when this window has
   passed, so the skew update or manual load that started it completes no
   earlier, and no other load of the group starts before. An acknowledge that
   rises in the window is never taken as the answer of a load. The DAC may
   raise such a late acknowledge only inside the window and must lower it at
   least three cycles before the window ends, because the controller sees it
   through the synchronizer. An acknowledge that rises after the window is
   outside the DAC contract.

   An acknowledge still seen high in cycle f+16T-1, whether it answered the
   load or rose after the timeout, raises CAL_IRQ_TRIM_TIMEOUT once more, and
   CAL_IRQ_STATUS shows it from cycle f+16T+1. Seen high in f+16T-1 means that
   ``trim_ack[c]`` rose in cycle f+16T-3 or earlier and had not fallen before
   cycle f+16T-2. This happens once however long it stays high. The channel
   is then blocked until the acknowledge falls. For example, with T = 2, a load
   acknowledged in cycle n+5 falls in f = n+8, and an acknowledge that stays
   high shows the second timeout from cycle n+41, with ``irq`` rising in n+42
   when the bit is enabled.

   The controller starts each load in the cycle before the boundary, when the
   local timebase announces that the next cycle holds one, so that
   ``trim_load`` and ``trim_code`` come straight from flops. The timebase
   announces only the boundaries that its own frame count reaches. It does not
   announce the boundary that an ALIGN_STOP restart makes in the next cycle
   unless the old frame count had already announced that cycle. It also makes
   no announcement in a SETTLE cycle, because the re-phase can move the
   boundary. A boundary in the first START cycle is therefore never announced,
   while the announcement made in the first START cycle for the next one
   already comes from the re-phased count. A load that misses a boundary in
   this way rises at the next announced one, so every load rises on the frame
   grid in force. A load already on the bus when the timebase is re-phased or
   restarted completes its handshake unchanged.

   The sequencer holds a skew update until the controller takes it. The
   update counts as taken in the cycle the controller accepts it, which is
   the first cycle in which no other update, load or manual load of the group
   is in progress or pending. The controller then adds the moves, clamps them
   to MIN..MAX and loads every channel whose codes differ from the codes it
   last had acknowledged. A channel whose acknowledge is seen high as the
   moves are applied is blocked. Outside pair mode the moves of a blocked
   channel are dropped and its codes stay as they are, while the other
   channel takes its moves and loads alone. In pair mode both channels always
   load together, so one blocked channel drops the moves of both and the
   update loads nothing. CAL_IRQ_TRIM_RANGE is raised only when a move that
   is applied is clamped. An update completes when its loads are complete, or
   at once when it loads nothing. The calibration loops read the codes that
   the controller holds, so a dropped move is proposed again from the unmoved
   codes by a later update.

   For example, when the acknowledge of channel 2g+1 stays high after a load,
   CAL_IRQ_TRIM_TIMEOUT is raised once. Outside pair mode the following skew
   updates move and load channel 2g alone, and channel 2g+1 keeps its codes
   until the first update after its acknowledge falls. In pair mode those
   updates move neither channel, and the group's windows go on without a
   settling wait.

   A commit loads the active TRIM codes of both channels of a group as
   written, without clamping. Every commit does so except one made with the
   group's CAL_CTRL.ENABLE set both before and after it. A commit while the
   calibration is IDLE, the commit that sets ENABLE and the commit that clears
   it therefore all load the manual trims. The controller takes the manual
   load in the first cycle after the copy cycle in which it is idle and both
   synchronized acknowledges read low. ``trim_load`` then rises
   at the first announced local frame boundary from the second cycle after
   the take. When nothing holds the load off, that is the first announced
   boundary from cycle x+3, x being the copy cycle. A blocked channel holds it
   off until its acknowledge falls, and when the last acknowledge falls during
   cycle n the load rises at the first announced boundary from cycle n+4.
   Every commit copied before the take shares this one load, which carries the
   latest codes. A commit copied after the take gets a load of its own after
   it. After a core reset
   ``trim_code`` and TRIM_ACTIVE read 128 on every lane, but the DAC keeps its
   codes until the next load.

Pair-mode select
   ``afe_pair_mode[g]`` is high when group g runs in pair mode. It loads the
   group's PAIR_MODE bit, as taken at the alignment start, at the end of every
   cycle in which ``div_reset_req`` is high. When the request rises in cycle r,
   the new mode therefore shows from cycle r+1, also when the request is high
   in cycle r alone (with ACK_TIMEOUT = 0 in periodic or gapped mode, or after
   an ALIGN_STOP whose command cycle is r). Apart from a core reset, ``afe_pair_mode`` changes at no other
   time. The analog front end offsets channel 2g+1's sampling clock by half a
   sample while the bit is high.

Time, frames and indexes
------------------------

F (frame length) and P (multiframe length, the SYSREF period) count channel
samples in every mode. F is 2L to 65,536 and need not be a multiple of L.
P is 32L to 2^24 and must be a multiple of F and of L.

Local timebase
   The alignment FSM counts core samples: cycle c holds local samples
   ``c*L .. c*L+L-1``, where cycle 0 is the first cycle with ``rst_n`` high.
   The local multiframe phase counts modulo P and the local frame phase
   modulo F. Both free-run from reset. The multiframe phase is set to 0 at
   every edge that SEARCH counts and at the divider edge, and the frame phase
   is re-phased in the first START cycle, so that from then on phase 0 of both
   falls on the reference instant. A cycle holds a local frame boundary when
   one of its samples has frame phase 0. Shadow commits and trim loads act
   only in such cycles.

Data frame markers
   The ingress write side marks frame starts in the data: the sample at which
   writing began, and then one frame start every F samples, each frame taking
   the F that the write side holds at its start (see Frame length crossing
   in Ingress). A marker is carried with its
   word as a valid bit and the lane of the sample. Coefficient swaps, TUSER's
   frame start and statistics windows follow these markers.

Sample index
   The index of a sample is its distance in samples from the reference sample,
   modulo P. The ingress read side loads a counter from the head word at
   release and advances it by L per beat, so TUSER carries the index of lane 0.
   Outside alignment the reference sample is the first sample written after the
   flush, or the start point of a head word written in aligned mode (see Free
   running after a fault).

SYSREF capture
--------------

A rising edge at sample k of a cycle is a 1 at bit k with a 0 at the sample
before it (bit k-1, or bit L-1 of the previous cycle). The edge position is the
local sample number of that sample. The same rule applied to the early and
late copies gives their positions. The nominal copy decides whether there is an
edge. If the early or the late position of that edge differs from the nominal
position, the edge carries a margin flag. SYSREF_STATUS shows an edge to a
read whose first access cycle is w+5 or later, w being the edge's word cycle
(see Cycle numbering in Alignment timing).

Margin resolution
   A flagged edge is resolved to the position of the copy selected by the
   MARGIN_SIDE that the FSM took at the start of the current or last
   alignment (late after reset), whichever copy disagrees. A write of
   ALIGN_CTRL changes the side only at the next alignment start (see Edge
   reports in Alignment timing for the edges around a start). If the
   selected copy shows no edge within one sample of the nominal position, the
   nominal position is used. An unflagged edge resolves to its nominal
   position. The resolved minus nominal difference d is -1, 0 or +1.

   Using one fixed copy for every flagged edge makes the resolved position the
   same on every edge, every reset and every chip, as long as the edge lies
   inside the early/late window. The copy on the far side of the
   disagreement would always equal the nominal copy and resolve nothing.

Period check
   Each edge is compared with the previous edge by resolved position.
   Periodic mode requires exactly P samples, gapped mode a whole non-zero
   multiple of P. In one-shot mode only the first edge after arming is used
   and the rest are ignored until the next arm. CMD.SYSREF_ARM arms the
   capture, and so does the FSM in the cycle it raises a one-shot request.
   Every nominal edge disarms it, whether the edge is used or not. The
   illegal mode 3 is judged as gapped mode for as long as the FSM holds it
   (until its configuration error and after, up to the next alignment
   start). An edge that breaks the rule
   raises IRQ_PERIOD_ERROR. In periodic mode, when no edge arrives within P+1
   samples of the previous edge, IRQ_GAP is raised once per missing edge.

Alignment
---------

The alignment registers (ALIGN_CTRL, FRAME_LEN, MFRAME_LEN, RELEASE, SETTLE,
SEARCH_TIMEOUT) are taken by the FSM each time it enters SEARCH, or DIVRESET
in one-shot mode. Writes while an alignment runs or holds take effect only
at the next alignment. Illegal values (F < 2L, P < 32L, P not a multiple of F
or L, N = 0, m = 0, mode 3, R < L, OCC_MIN > OCC_MAX, no enabled channel)
raise IRQ_CONFIG_ERROR. The check takes 11 cycles, during which STATE reads
SEARCH (DIVRESET in one-shot mode), and a failed check enters ERROR with cause
CONFIG.

The check compares OCC_MIN with OCC_MAX as written, not with the release
bound min(OCC_MAX, 11). An OCC_MIN above min(OCC_MAX, 11) that is not above
OCC_MAX (12 with OCC_MAX = 15, for example) passes the check and raises no
IRQ_CONFIG_ERROR, but no occupancy can then pass the release check. Every
alignment that reaches the occupancy check ends in ERROR with cause
OCCUPANCY.

===========  ==============================================================
state        operation
===========  ==============================================================
IDLE         Timebase free-runs. Ingress runs unaligned: each read side
             releases itself at half depth. Left on CMD.ALIGN_START.
SEARCH       Waits until every enabled write side runs, then counts
             consecutive period-correct edges by resolved position. A wrong
             edge restarts the count. After N edges it goes to DIVRESET.
             After SEARCH_TIMEOUT multiframes without success, ERROR with
             cause SEARCH_TIMEOUT.
DIVRESET     Arms the write sides' restart tracking, and half a period
             after the last edge flushes the ingress and raises
             ``div_reset_req``. The next edge is the divider edge. It
             must lie on the SEARCH grid by resolved
             position, otherwise the request is dropped and repeated half a
             period after that edge. On the acknowledge the request falls and
             the FSM enters SETTLE. Without acknowledge within ACK_TIMEOUT,
             ERROR with cause ACK_TIMEOUT.
SETTLE       Waits SETTLE_TIME. Each write side counts samples from its
             restart word and writes nothing.
START        The reference instant is the divider edge's resolved position
             plus m·P. Each write side receives its start point m·P + d,
             counted in restart samples, where d is the divider edge's
             resolved minus nominal difference. A write side that had already
             passed its start point reports late, and the FSM enters ERROR
             with cause START_LATE. The local timebase is re-phased to the
             reference instant.
RELEASE      In the cycle that holds local sample (reference + R), every
             enabled read side is released. The head word must carry the
             first-word tag (else cause HEAD_WORD) and the occupancy must lie
             in OCC_MIN..min(OCC_MAX, 11) (else cause OCCUPANCY, see Legal
             range of R).
LOCKED       Checks each edge against the grid (see Lock monitoring).
ERROR        Raises IRQ_ALIGN_ERROR on entry. Under the relock policy it
             goes back to SEARCH once every enabled write side runs, except
             for cause CONFIG, which waits for a command.
===========  ==============================================================

In one-shot mode, the FSM enables the SYSREF capture for its single edge and
flushes the ingress in the cycle it raises the request. It raises the
request as soon as the configuration check has passed and the restart
tracking has been armed long enough (see Restart arm in Alignment timing),
in cycle t + 13 at the earliest (N is taken as 1). The single pulse is both
the divider edge and the grid.

A command takes effect in the FSM two cycles after the APB write that carries
it completes (one cycle in the register block, one in the FSM). The exact
cycle counts of the alignment sequence are given in Alignment timing.

CMD.ALIGN_STOP returns to IDLE from any state. A request in flight is dropped.
It also flushes every ingress, applies FRAME_LEN, MFRAME_LEN and CH_ENABLE to
free mode, and restarts the local frame phase at 0. Lane 0 of
the second cycle after the APB write completes holds local sample 0. This is how software changes F and P for unaligned
operation.
CMD.RELOCK enters SEARCH from LOCKED or ERROR and is ignored in every other
state, so a relock request during DIVRESET, SETTLE, START or RELEASE has no
effect. CMD.ALIGN_START in any state other than IDLE restarts from SEARCH,
and a request in flight is dropped.

Lock monitoring
   In LOCKED each edge's resolved position is compared with reference + jP.
   An edge on the grid is correct. A flagged edge off the grid by exactly one
   sample raises IRQ_MARGIN. When MOVE_CONFIRM consecutive edges lie off the
   grid by the same amount, or any edge lies off the grid without a margin
   flag, a phase move is declared (IRQ_PHASE_MOVE). A phase move, a slip, a
   buffer overflow or underflow, or a lost channel is a lock loss. Under the
   alarm policy the FSM stays in LOCKED, raises IRQ_LOCK_LOST and clears the
   aligned flag until the next alignment. Under the relock policy it raises
   IRQ_LOCK_LOST and enters SEARCH. A relock resets the dividers of all
   channels. A missing edge raises IRQ_GAP in periodic mode and is normal in
   gapped mode.

Deterministic index
   The reference sample is a SYSREF edge resolved by the fixed rule, and the
   data counter starts from it, so the index does not depend on the divider
   phase, the ADC clock phase, the core clock phase or on which edge a chip
   locked to.

Disabled channels
   A channel whose bit is clear in the CH_ENABLE taken by the FSM is left out
   of the alignment but keeps streaming. Its read side is never released by the
   FSM, so it runs in free mode in every state: it releases itself at 8 words,
   its head beat has INDEX 0 with the frame start on lane 0, and its index and
   frame starts follow the applied F and P. A new P that the ingress applies
   while the channel runs takes effect at the next wrap of its index. The index
   finishes its multiframe under the old P, and the sample at which it wraps to
   0 becomes the channel's reference sample, from which the index counts modulo
   the new P. For example, with L = 8 an index of 3528 under P = 8192 runs on
   to 8184 when P = 256 is applied, and then reads 0, 8, 16 and so on. A read
   side that restarts after a flush or an underflow takes the applied P at
   once. A new F that the ingress applies while the channel runs takes effect
   at one frame start, as described under Frame length crossing in Ingress,
   and raises no slip. TUSER.ALIGN is clear on every one of its beats, because its
   index is not tied to the reference. STATUS.CH_RUNNING still shows its write
   side. Its slips, overflows, underflows and losses raise its CH_IRQ bits as
   usual, but they are not lock losses, and the FSM does not wait for its write
   side. Once the ingress has applied the new CH_ENABLE, the calibration leaves
   its reference set out (SET_RUNNING clear).

   The divider reset holds ``adc_valid`` low on every channel, so a disabled
   channel also loses its words from each request until the restart word. If
   the request flushes it (it was enabled in the previous configuration),
   TVALID falls without an event. If not, the buffer runs empty and the
   channel raises CH_IRQ_UNDERFLOW (see Ingress flush in Alignment timing).
   Either way it releases itself again after the restart word and starts over
   at INDEX 0. For example, take ALIGN_START from reset with CH_ENABLE =
   0b01. Channel 1 is flushed by the first request and raises nothing. A later
   RELOCK underflows it once, and channel 0 locks again.

Ingress
-------

The write side writes one buffer word per valid ADC word. Free mode (FSM in
IDLE, SEARCH or ERROR): after its reset or a flush it writes every valid word,
tags the first with the first-word flag and marks lane 0 of it as a frame
start. Aligned mode (from DIVRESET): the FSM arms restart tracking at least
six cycles before it raises the request. The arm is one level for every
channel. While it is high, the write side waits for a valid word, then for
the next gap in ``adc_valid``, and counts samples from the first valid word
after that gap, the restart word. A gap that is already running when the arm
arrives, or when the write side leaves an ADC reset with the arm high, is not
taken. When the arm falls the tracking starts again from the beginning at
its next rise, and nothing else changes in the write side. A channel outside
the CH_ENABLE that the FSM took runs free and ignores its count. The write
side keeps writing in free mode until the request's flush. After the flush
it writes nothing until its count reaches the start point, then writes from
the word that holds the start point, tags it first and marks the start
point's lane as a frame start. If the FSM leaves aligned mode while a write
side waits, that write side starts writing in free mode.

The FSM flushes the ingress in the cycle the request rises, after the arm.
The tracking is not cleared by the flush and depends only on the arm, so a
gap that begins in the first request cycle and a restart word that arrives
while the flush handshake is still running are counted. It also runs for a
channel that an underflow or a lost write side left in free mode, which
returns to aligned mode only with that flush.

The read side holds until released. In free mode it releases itself when the
buffer holds 8 words. Once released it pops one word per cycle. An empty
buffer at a pop is an underflow (CH_IRQ_UNDERFLOW), and the channel stops and
re-releases as after a flush. A full buffer at a write is an overflow
(CH_IRQ_OVERFLOW), and the word is dropped. Every marker is checked against
the read side's own frame count, loaded at release and stepped at each frame
start by the F that the frame start's word carries. A marker where none is
expected, or a missing marker, is a slip (CH_IRQ_SLIP).

A word with ``adc_valid`` low is not written and not counted, so a gap in
``adc_valid`` never causes a slip. Only words dropped on overflow do. After a
slip the read side takes the marker that arrived as its new frame position,
so one disturbance raises CH_IRQ_SLIP once.

Frame length crossing
   The write side fixes the length of each frame when it places the frame's
   start, with the F that it holds then, and every buffer word carries which
   F that was. The read side steps its frame count by the F that the word of
   each frame start carries, so a change of F never causes a slip.

   When the ingress applies a new F, the read side offers it to the write
   side. Only one offer is on its way at a time. The next one is made once the
   read side has popped a frame start placed with the last offer, or at once
   while the channel is being flushed (by the FSM, after an underflow or after
   a lost write side). The read side offers the F that the ingress holds at
   that time, so an F that was replaced before it could be offered is never
   used. An offer is made at the end of the first cycle in which these
   conditions hold. The write side takes it at the third ``adc_clk`` edge
   after that, or at the fourth when its synchronizer resolves late, and every
   frame that starts in a word sampled by that edge or a later one has the new
   F. The offer comes back to the read side two ``clk`` edges after the take,
   or three. A running channel therefore changes F at one frame start, and
   every frame before it keeps the old F. For example, with L = 8 a channel
   streaming frames of 64 samples that is given F = 48 shows frame starts 64
   samples apart up to the first frame start placed after the write side took
   the offer, and 48 samples apart from there on. At the ports the change
   shows as that one frame start, with no CH_IRQ_SLIP. Its cycle depends on
   when the offer is made, which the ports do not show.

   While the channel is flushed, the write side takes the offer in every
   cycle, and the read side makes an offer at once, without waiting for the
   last one to come back. The flush holds until the F that the ingress holds
   has been offered, so a channel that restarts after any flush starts with
   that F. An ADC reset alone does not lose it either, and it does not delay
   the first word after the reset. A flushed channel whose new F is applied in
   cycle n does not report flushed to the FSM in cycle n, and reports it
   again from cycle n + 1. A channel that the
   FSM does not flush (a disabled channel that underflows in a request's gap,
   for example) can restart before or after the ingress applies the new F,
   depending on the other channels' flush handshakes, so its first frames
   after the restart can have either F. It then changes F at one frame start
   as above.

Flush handshake
   The read side asks the write side to stop. The write side stops writing and
   returns an acknowledge, which crosses back through a synchronizer. The read
   side then waits two cycles for the pointer crossing to settle and sets its
   read pointer to the write pointer, which leaves the buffer empty. The
   channel counts as flushed in this drained state, once the applied F has
   been offered, for as long as the FSM holds its flush. The request falls
   only once the buffer is drained and the applied F has been offered (see
   Frame length crossing), and it cannot rise again until the acknowledge has
   fallen.

   After an ADC reset or a flush the write side writes nothing until the
   handshake has completed. In free mode, after an ADC reset alone that the
   read side has seen (CH_IRQ_LOST), the first word written is the first valid
   word from word n on, where word 1 is the word sampled by the first
   ``adc_clk[c]`` edge with ``adc_rst_n[c]`` high and n is 5 or 6. The value
   6 needs a synchronizer that resolves late or clock edges that coincide,
   so a test must accept both.

   An ADC reset that meets a flush is not covered by this rule. The read side
   may not see the write side leave the running state, and the write side
   waits for the flush handshake. CH_IRQ_LOST may then be raised or not, and
   the first word can come later than word 6.

Free running after a fault
   After an underflow or a lost write side (CH_IRQ_LOST), the channel runs in
   free mode even while the FSM stays in an aligned state. It releases itself
   at 8 words, expects the frame start on lane 0 of the head word and restarts
   its index at 0. It returns to aligned operation only when the FSM next
   flushes it or leaves aligned mode.

   A read side can also release itself on a head word that its write side
   wrote in aligned mode, when the alignment ends without a release pulse
   (with cause START_LATE, for example). It then keeps the head word's marker
   lane k and makes the start point index 0, so the head beat carries INDEX
   P-k, or 0 for k = 0.

Marker occupancy
   When a word that carries a frame marker is popped, the read side reports
   the occupancy before that pop in samples (words times L). The value is
   registered and accompanies the beat one cycle after the pop. The skew
   monitor uses it.

Ramp test mode
   With DP_CTRL.RAMP_EN[c] set, the write side replaces the samples with a
   12-bit ramp: lane k of the n-th valid word since the write side's last reset
   or flush is ``(n*L + k) mod 4096``. Overrange bits are zero. The words carry
   the ramp flag, which the correction honours. In free mode the first word
   written after a reset or flush has n = 0. A write side that waited in
   aligned mode and then starts writing in free mode, because the start point
   never came, keeps counting from the flush, so its first word has the n of
   its place since the flush.

Correction
----------

Each channel's correction holds an active and a pending coefficient set per
sub-ADC. An offer replaces the pending set, and the next data frame marker
makes it active from the marker lane on. Each output sample uses only the set
of its own sub-ADC. The correction is five register stages deep, and a beat
appears on TDATA six cycles after it enters the correction.

Tap
~~~

The tap takes out the bandwidth mismatch between sub-ADCs with one symmetric
three-tap filter per sub-ADC. It works on the raw 12-bit samples x in channel
sample order, ahead of the offset and gain. Each set carries the tap
coefficient s_k and the folded tap h_k, which the correction forms from g_k
and s_k in the cycle the set is offered::

    h_k  = (g_k * s_k + 2^13) >>> 14
    d[n] = x[n-1] - 2 x[n] + x[n+1]
    z[n] = sat16(((((4 x[n] - o_k) * g_k) << 2) + h_k * d[n] + 2^13) >>> 14)

d[n] is 14 bits signed and is 0 when a neighbour is missing. h_k lies in
-8192..8188 (g = 65535 with s = -2048 gives -8192). With s_k = 0, h_k is 0
and z[n] equals the correction under Number formats exactly. A saturated sample sets TUSER.OVR as before. The
reference model is ``correct_tap()`` in ``dv/model/bandwidth.py``.

The neighbours enter as raw samples and h_k belongs to the set, so a swap
never leaks across the marker. A sample on either side of it uses its own
sub-ADC's set, old or new, and the raw codes of its neighbours.

Neighbours and continuity
   During a run the correction gets one beat per cycle. We call a beat linked
   when it and the beat of the previous cycle are both valid. A flush, release,
   relock, underflow, ADC reset or stop always leaves at least one invalid
   cycle, so the first beat after it is not linked. Inside a beat, lanes k-1
   and k+1 are the neighbours of lane k. Lane 0 takes lane L-1 of the previous
   beat as its left neighbour when its own beat is linked, and lane L-1 takes
   lane 0 of the next beat as its right neighbour when the next beat is linked.
   The correction waits one cycle for that next beat, which is the fifth stage.
   The last beat of a run still leaves after the same six cycles, and its lane
   L-1 has no right neighbour. Outside pair mode, a beat whose ramp flag
   differs from that of the previous beat is not linked either, so switching
   RAMP_EN in mid-run never pairs a data sample with a ramp sample. In general
   a sample has no neighbour from a beat whose ramp flag differs from that of
   its own beat, which in pair mode includes the partner's beat (see Pair mode
   below).

   Two events lose samples while the read side keeps popping, and they do
   not unlink beats: a word dropped on a buffer overflow, and a phase move
   under the alarm policy. The tap then takes the samples on either side as
   neighbours. Both events are lock losses and clear the aligned flag.

   For example, take the small build with o = 0, g = 16384 and s = 1024 on
   every sub-ADC. Then h = 1024 and each output is 16x + round(d/16), with
   halves rounded up. A linked beat 100, 120, 160, 140 whose previous beat
   ends in 90 and whose next beat starts with 110 has d = 10, 20, -60, -10
   and gives 1601, 1921, 2556, 2239. When the beat is the last of its run
   (a relock follows), lane 3 has no right neighbour and gives 2240.

Pair mode
   In pair mode (large build) the tap follows the merged order A0 B0 A1 B1
   ... of the group, where A is channel 2g and B channel 2g+1. Each beat is
   formed in the mode that the group's ``afe_pair_mode[g]`` shows in the
   cycle the beat enters the correction, and it keeps that mode through the
   framer (see Output stream). When ``div_reset_req`` rises in cycle r, the
   new mode shows from cycle r+1 (see Pair-mode select). A beat that arrives
   at the framer output register in cycle r+7 or later is formed and framed
   in the new mode, and one that arrived there by cycle r+6 in the old mode.
   With TREADY high that is the cycle in which the beat is first on TDATA,
   and an old-mode beat that a low TREADY holds there stays in the old mode.
   A beat whose mode differs from that of the previous beat is not linked to
   it.

   Lane k of A has lane k-1 of B's beat on its left (lane L-1 of B's previous
   beat for k = 0) and lane k of B's beat on its right. Lane k of B has lane k
   of A's beat on its left and lane k+1 of A's beat on its right (lane 0 of
   A's next beat for k = L-1). A pair beat is linked when both channels' beats
   are valid in its cycle and in the previous one. A neighbour in the same
   beat needs the partner's beat to be valid in that cycle, and a neighbour in
   the previous or next beat needs the later of the two beats to be linked. In
   both cases the beat that holds the neighbour must carry the same ramp flag
   as the sample's own beat. A pair beat has no ramp flag of its own, and a
   flag change in one channel removes only the neighbours whose flags differ.
   When B leaves the ramp while A keeps counting, for example, B's last ramp
   sample still takes lane 0 of A's next beat as its right neighbour. Each
   channel's correction computes its own lanes from the partner's raw beat.

   For example, with RAMP_EN set for channel 2g+1 only, every ramp sample of
   B has data samples of A on both sides, so it has no neighbour and passes
   unchanged (r, r+1, r+2 and so on on the odd merged lanes), whatever its
   tap. The same holds for the beats after a RAMP_EN change in which the two
   channels' flags differ.

   While one channel of the pair is held in ADC reset or flushed, its beats
   are not valid. The framer then sends nothing on either port, and the
   running channel's samples take zero tap terms. A channel left out of
   CH_ENABLE in pair mode runs free instead (see Disabled channels). Its beats
   are valid but not aligned to its partner's, the ports carry the merge of
   these unaligned beats as in release 1.0 with TUSER.ALIGN clear, and the tap
   takes the partner's samples as neighbours by the same rules. Such a stream
   has no defined meaning, and software must not use pair mode with one
   channel of the pair disabled.

Ramp test mode
   The ramp flag bypasses the offset and gain but not the tap. Lane k of a
   ramp beat is the 12-bit value (x + h_k * d_r) mod 2^12 with four zero
   bits above it. Here d_r is the second difference taken modulo 2^12 as a
   12-bit signed number, or 0 when a neighbour is missing, and h_k is the
   set's own, formed from its real gain. The product is added unshifted, so
   with an odd h_k every nonzero d_r changes the lane. A ramp whose
   neighbours are consecutive values has d_r = 0 and passes unchanged, also
   across the wrap (4094, 4095, 0 gives -4096, which is 0 modulo 2^12). A tap
   that reads a wrong neighbour at a discontinuity therefore shows up in the
   ramp check. Ramp beats never saturate, and the tap never sets OVR on them.

   In pair mode, for a pair that the FSM releases, both channels count the
   same ramp, so the merged order reads r, r, r+1, r+1 and d_r is -1 on the
   lanes of A and +1 on those of B. A
   ramp test in pair mode with nonzero taps must take its expected values
   from the formula above.

Power
   A lane's own tap registers (its second difference, h and tap product)
   are enabled only while the lane's active or pending set has a nonzero s,
   from the cycle after an offer with nonzero s. Each beat carries the enable
   it saw through the pipeline, so a beat formed with the tap on keeps its
   term after the enable falls behind it, and one formed with the tap off
   gets a zero term. With every s at zero these registers hold, so no operand
   held through an idle stretch reaches an output. The raw sample registers
   (the beat, the last lane of the previous beat and, in pair mode, the
   partner's beat) load with every valid beat, because the first beat that
   can take a new set needs neighbours that arrived before the offer. A manual commit of nonzero s
   after a long zero stretch gives exact outputs from the first sample that
   uses it.

Manual and calibrated taps
   TAP[c][k] belongs to the manual set and is committed and offered with COEF
   (see Shadow registers and commit). A commit that clears CAL_CTRL.ENABLE
   offers the whole manual set, TAP included. While ENABLE owns a group's
   offers, every offered set carries the tap that the loops loaded with the
   channel's offsets and gains. That is the committed manual TAP at the
   moment the loops load the coefficients after ENABLE rises or the pair
   mode changes, so a TAP committed together with ENABLE is kept although
   the correction has not yet taken it.
   With CAL_CTRL.TAP_EN set outside pair mode, the bandwidth loop then moves
   the taps, and each bandwidth window that changes a tap offers the new
   taps with the set's present offsets and gains in its count cycle. A TAP
   committed while ENABLE is set is not offered (as for COEF).

   TAP_ACTIVE[c][k] always reads the correction's active s_k. While the
   calibration runs, that is the tap the loops loaded or last offered, and a
   TAP committed in the meantime leaves TAP_ACTIVE unchanged.

Skew monitor
------------

The skew monitor watches each channel's buffer occupancy at frame markers.
Every popped marker gives one sample, the marker occupancy in samples, and
SKEW_STAT.LAST shows the latest one. The monitor keeps the minimum and
maximum over a window of WINDOW_FRAMES markers (a value of 0 acts as 1). At
the end of a window it copies them to SKEW_STAT.MIN and SKEW_STAT.MAX and
raises CH_IRQ_DRIFT when any of these holds:

* MIN is below OCC_LOW
* MAX is above OCC_HIGH
* a lock reference is valid and LOCK_REF minus MIN, or MAX minus LOCK_REF,
  exceeds DRIFT_MAX

Let the marker that ends the window be popped in cycle p. CH_IRQ_STATUS shows
CH_IRQ_DRIFT from cycle p+5, and ``irq`` rises in cycle p+6 when the bit is
enabled. The window ends with the WINDOW_FRAMES in force in cycle p+1 and is
judged against the OCC_LOW, OCC_HIGH and DRIFT_MAX in force in cycle p+2.
A window counts only markers popped while the read side is released.
Whenever the read side is not released, the running window is discarded and
the next marker after the release starts a new one.

LOCK_REF is the sample of the first marker popped after the FSM enters
LOCKED whose beat carries the aligned flag. When the flag falls before such a
marker, no reference is taken until the next lock. The reference test applies
from the first window that ends after the reference marker until the aligned
flag falls, and again after the next lock. A window that the reference marker
itself ends is not tested against it. A channel that the FSM has not released
in aligned mode (left out of CH_ENABLE, or running free after an underflow or
a loss) takes no reference and has no reference test. For example, with
L = 8, LOCK_REF = 40 and DRIFT_MAX = 16, a window with MIN = 24 passes and one
with MIN = 16 raises CH_IRQ_DRIFT. Every SKEW_STAT field reads 0 after a core
reset.

Output stream
-------------

Each channel has one AXI4-Stream master. TDATA holds L 16-bit samples, lane 0
in the low bits. After release there is one beat per cycle.

========== ===== ==============================================================
TUSER bits name  meaning
========== ===== ==============================================================
[24:0]     INDEX sample index of lane 0 (bit 24 is used in pair mode only)
[28:25]    LANE  lane of the frame start, valid with SOF
[29]       SOF   a frame start lies in this beat
[30]       ALIGN the channel is locked and no lock loss has been raised since
[31]       OVR   an input overrange bit of the beat is set or a sample saturated
========== ===== ==============================================================

TUSER.ALIGN of a beat is the aligned flag (ALIGN_STATUS.ALIGNED) of the cycle
in which the read side popped it, and it is set only on a channel that the
FSM released. A beat reaches the port seven cycles after its pop, so the port
shows a change of the flag seven cycles after it happens. The flag rises in
c_rel (see Latency). It falls in the cycle after a lock loss, and in cycle t+1
for ALIGN_START, RELOCK and ALIGN_STOP, where t is the command cycle defined
in Alignment timing. For example, after ALIGN_START in LOCKED the beats on the
port up to cycle t+7 carry TUSER.ALIGN and the beats from cycle t+8 on do not.

The stream cannot stall. When TREADY is low the beat on the port is held
unchanged until it is taken. A beat that arrives while the port holds an
untaken beat is dropped and counted in DROP_COUNT[c], with CH_IRQ_DROP. The
drop belongs to a cycle in which TVALID is high, TREADY is low and the next
beat arrives. The count increments at the end of the following cycle, so
DROP_COUNT and CH_IRQ_DROP show it two cycles after the drop cycle.
A beat that arrives in the cycle a held beat is taken replaces it.

Pair mode
   In pair mode (large build) group g's two ports carry one 2L-way stream whose
   merged sample order is A0 B0 A1 B1 ..., where A is channel 2g and B channel
   2g+1. Port 2g carries merged samples 0 to L-1 of each 2L-sample group and
   port 2g+1 merged samples L to 2L-1. INDEX is the merged index of the port's
   lane 0 (twice the channel index, plus L on port 2g+1), so it counts to
   2P-1 and needs 25 bits. SOF and LANE describe the pair's frame start, LANE
   being the merged lane 0 to 2L-1, and are the same on both ports.

   A beat is merged or sent alone according to the mode it was formed in
   (see Correction, Pair mode), not the mode of the cycle it leaves, so
   across a change of PAIR_MODE every beat has its tap terms in the order
   of its own format.

   In free mode each read side of a pair releases itself, so the merged
   stream pairs the beats that the two channels deliver in one cycle and has
   no defined sample pairing until the next lock.

   After an ADC reset of one channel of a pair, the two channels carry
   different sample counts. Both ports then take INDEX and the frame starts
   from channel 2g alone, with TUSER.ALIGN clear, and the merged stream has
   no defined meaning until the next alignment.

Latency
-------

Let the reference sample fall on lane k of core cycle c_ref. The read sides are
released in cycle ``c_rel = c_ref + n_rel``, where
``n_rel = floor((k + R) / L)``. The head beat is on TDATA with TVALID in cycle
``c_rel + 7``: one cycle of read register, five cycles of correction and one
of framer register. The local timebase then leads the data index by
``R - ((k + R) mod L)`` samples, which the read side does not need because it
keeps its own count.

Path through the buffer
   Take e0 as the ``adc_clk[c]`` edge that registers a word at the pins, and
   let phi (0 < phi <= 1) be the time from an ADC clock edge to the next core
   clock edge, in cycles. The earliest core cycle that can pop the word begins
   2 + phi cycles after e0. One cycle goes to the storage write and the Gray
   pointer flop, phi to the first synchronizer flop and one cycle to the
   second. The path is therefore just over 2 cycles at best and 3 at worst,
   or 4 when the first synchronizer flop resolves late.

Legal range of R
   Let A be the time from the start of cycle c_ref to the edge e0 of the
   reference word, in cycles. A contains the ADC pipeline latency and the ADC
   clock phase, and lies between A_min and A_max over chips and resets. The
   occupancy at release is ``ceil(n_rel - A) - 2`` words, or one less when
   the synchronizer resolves late. R is legal when, for every reference lane
   k (n_rel takes the values ``floor(R/L)`` and ``floor((R+L-1)/L)``):

   * ``n_rel >= A_max + 4``, so the head word is readable at release
   * ``ceil(n_rel - A_max) - 3 >= OCC_MIN``
   * ``ceil(n_rel - A_min) - 2 <= min(OCC_MAX, 11)``

   The write side judges the buffer full against a read pointer that crossed
   a two-flop synchronizer. Once the reads run, it sees three words more than the
   read side reports, or four when the ADC and core clock edges nearly
   coincide, and it drops a word when it sees 16. A release at 11 words is
   therefore held at every clock phase and synchronizer outcome, with almost
   one clock period of ADC clock phase drift in hand. At 12 words a word is
   lost when the edges coincide, and at 13 words always.

   With OCC_MAX at 11 or above, the last rule gives
   ``R <= L * (13 + floor(A_min))``. For A_min = 1.5 cycles that is R <= 14L,
   which is 112 samples on the large build and 56 on the small build.

   For example, the default R = 8L gives n_rel = 8 for every lane. With A
   between 1.5 and 2.5 cycles, the head word is readable with a margin of 1.5
   cycles and the occupancy at release is 4 or 5 words (3 after a late
   synchronizer).

Register map
------------

All registers are 32 bits at word addresses. PSLVERR is raised on an unmapped
address (including channels, lanes and groups that the build lacks) and on a
write to a read-only register. An address that is not a multiple of 4 is
unmapped. A write with PSLVERR changes nothing. Reads take
one wait state (PREADY low in the first access cycle) and return the values
of that first access cycle, writes none. Reserved
bits read 0. Fields and bits of channels and groups that the build lacks are
reserved, also inside a mapped register (CH_ENABLE[3:2], PAIR_MODE and
RAMP_EN[3:2] on the small build, for example).

Fields whose reset value is not given reset to 0. Access types: RW read-write; RWS read-write shadowed (reads return the shadow);
RO read-only; W1C write one to clear; WO write-only, reads 0; RC read-only
counter that any write clears.

====== ================== ===== =================================================
offset name               type  fields
====== ================== ===== =================================================
0x000  ID                 RO    0x52534C01
0x004  BUILD              RO    [3:0] C, [7:4] L, [8] PAIR_EN
0x008  CMD                WO    [0] COMMIT, [1] ALIGN_START, [2] ALIGN_STOP,
                                [3] RELOCK, [4] SYSREF_ARM
0x00C  STATUS             RO    [0] COMMIT_PENDING, [7:4] ALIGN_STATE,
                                [8] LOCKED, [9] ALIGNED, [19:16] CH_RUNNING
0x010  IRQ_STATUS         W1C   global events, see Interrupts
0x014  IRQ_ENABLE         RW    same layout, reset 0
0x018  CH_IRQ_STATUS      W1C   channel c events at bits 8c+i
0x01C  CH_IRQ_ENABLE      RW    same layout, reset 0
0x020  CAL_IRQ_STATUS     W1C   group g events at bits 8g+i
0x024  CAL_IRQ_ENABLE     RW    same layout, reset 0
0x040  ALIGN_CTRL         RW    [3:0] EDGES_N (2), [5:4] MODE (0 periodic,
                                1 gapped, 2 one-shot), [6] POLICY (0 alarm,
                                1 relock), [7] MARGIN_SIDE (0 late, 1 early),
                                [11:8] REF_PERIODS m (1), [15:12] MOVE_CONFIRM
                                (2), [19:16] CH_ENABLE (all built channels),
                                [21:20] PAIR_MODE (large build only)
0x044  FRAME_LEN          RW    [15:0] F-1 (1023)
0x048  MFRAME_LEN         RW    [23:0] P-1 (8191)
0x04C  RELEASE            RW    [9:0] R in samples (8L), [20:16] OCC_MIN (1),
                                [28:24] OCC_MAX (11)
0x050  SETTLE             RW    [15:0] SETTLE_TIME in 16-cycle units (16),
                                [31:16] ACK_TIMEOUT in 16-cycle units (256)
0x054  SEARCH_TIMEOUT     RW    [15:0] multiframes, 0 disables (16)
0x060  ALIGN_STATUS       RO    [3:0] STATE, [7:4] CAUSE, [8] LOCKED,
                                [9] ALIGNED, [14:12] REF_LANE,
                                [19:16] EDGE_COUNT, [23:20] DIVRESET_TRIES
0x064  SYSREF_STATUS      RO    [2:0] NOMINAL_LANE, [6:4] RESOLVED_LANE,
                                [9:8] DELTA, [12] MARGIN, [16] ARMED
0x068  LOCK_COUNT         RC    entries into LOCKED, saturating
0x080  DP_CTRL            RWS   [3:0] RAMP_EN per channel (0)
0x084  SKEW_CTRL          RWS   [15:0] WINDOW_FRAMES (256),
                                [23:16] DRIFT_MAX samples (16)
0x088  SKEW_WINDOW        RWS   [7:0] OCC_LOW (0), [15:8] OCC_HIGH (255)
0x0A0  SKEW_STAT[c]       RO    [7:0] MIN, [15:8] MAX, [23:16] LOCK_REF,
                                [31:24] LAST, at 0x0A0 + 4c, reset 0
0x0C0  DROP_COUNT[c]      RC    dropped beats, saturating, at 0x0C0 + 4c
0x100  COEF[c][k]         RWS   [9:0] OFFSET (0), [31:16] GAIN (16384),
                                at 0x100 + 4(8c+k)
0x180  TAP[c][k]          RWS   [11:0] TAP (0), two's complement s_k in
                                units of 2^-18, at 0x180 + 4(8c+k)
0x200  COEF_ACTIVE[c][k]  RO    same layout, the correction's active set,
                                at 0x200 + 4(8c+k)
0x280  TAP_ACTIVE[c][k]   RO    [11:0] TAP, the correction's active s_k,
                                at 0x280 + 4(8c+k)
0x300  TRIM[c][k]         RWS   [7:0] CODE (128), at 0x300 + 4(8c+k)
0x380  TRIM_ACTIVE[c][k]  RO    [7:0] last code loaded, at 0x380 + 4(8c+k),
                                reset 128
0x400  CAL group g        ...   see Calibration registers, at 0x400 + 0x40g
====== ================== ===== =================================================

Calibration registers (group g, offset from 0x400 + 0x40g). How the
calibration uses them is given in Roselite-TIADC calibration, section
Registers.

====== ================ ===== ===================================================
offset name             type  fields
====== ================ ===== ===================================================
0x00   CAL_CTRL         RWS   [0] ENABLE (0), [1] HOLD (0), [7:4] WINDOW_LOG2-10
                              (0), [15:8] TRACK_INTERVAL (16, values below 16
                              act as 16), [16] OFFSET_EN (1), [17] GAIN_EN (1),
                              [18] SKEW_EN (1), [19] TAP_EN (0)
0x04   CAL_GEAR_OFFSET  RWS   steps of gears 0..3 in bytes 0..3, quarter LSB
                              (16, 4, 2, 1)
0x08   CAL_GEAR_GAIN    RWS   steps in gain LSB (64, 16, 4, 1)
0x0C   CAL_GEAR_SKEW    RWS   steps in trim codes (8, 4, 2, 1)
0x10   CAL_REVERSALS    RWS   [7:0] reversals per gear shift (4),
                              [15:8] reversals at gear 3 for convergence (8),
                              [19:16] SKEW_AVERAGE, adjacent windows summed
                              per trim move at gear 3 (2, 0 acts as 1)
0x14   CAL_QUAL_OVR     RWS   [15:0] overrange count per window and reference
                              set above which the window is frozen (16)
0x18   CAL_QUAL_POWER   RWS   [31:0] mean square in LSB squared, each
                              sub-ADC's mean removed, below which the
                              qualifier freezes (256)
0x1C   CAL_QUAL_TONE    RWS   [15:0] c in Q0.16 (65503, cos(0.01 pi))
0x20   CAL_TRIM_CTRL    RWS   [7:0] CENTER (128), [15:8] MIN (0), [23:16] MAX
                              (255), [31:24] ACK_TIMEOUT in 16-cycle units (16)
0x24   CAL_STATUS       RO    [1:0] STATE (0 IDLE, 1 ACQUIRE, 2 TRACK,
                              3 HOLD), [3:2] GEAR_OFFSET, [5:4] GEAR_GAIN,
                              [7:6] GEAR_SKEW (each the coarsest gear over
                              the running reference sets), [8] FROZEN,
                              [11:9] FREEZE_REASON (bit 9 overload, 10 power,
                              11 tone or band), [12] CONVERGED, [14:13] SET_TRACK,
                              [17:16] SET_RUNNING, [21:20] SET_LATE,
                              [23:22] GEAR_TAP
0x28   CAL_WINDOWS      RC    windows completed, qualifier and frozen
                              windows included, discarded ones not
0x2C   CAL_GEAR_TAP     RWS   tap steps of gears 0..3 in bytes 0..3, in
                              units of 2^-18 (8, 4, 2, 1)
0x30   CAL_TAP_CTRL     RWS   [10:0] CLAMP (512), taps held within
                              -CLAMP..+CLAMP, [23:16] SPREAD (16), spread
                              threshold in units of 2^-8
====== ================ ===== ===================================================

Calibration status
   Each reference set of a group (set 0 is channel 2g, or the pair in pair
   mode, set 1 is channel 2g+1) has its own loop state, ACQUIRE or TRACK.
   SET_TRACK bit s is set while set s is in TRACK, SET_RUNNING bit s while
   set s takes part in windows (its channels are enabled in the applied
   CH_ENABLE and their write sides run), and SET_LATE bit s while set s has
   finished 512 windows in ACQUIRE without converging. Bit 1 of these fields
   reads 0 in pair mode. In IDLE and HOLD, STATE reads that state. Otherwise
   it reads TRACK when every enabled set is in TRACK (every set when none is
   enabled) and ACQUIRE when not. CONVERGED is set under the same condition in
   every group state. The set states change only as a window is counted or
   the loops restart. A window whose results were in before HOLD is still
   counted in HOLD, so a set can converge or become late there (see States
   in the calibration specification). The set states are kept in IDLE, and
   ENABLE rising puts every set in ACQUIRE. The gear fields, FROZEN and
   FREEZE_REASON are taken over the running sets. CAL_IRQ_CONVERGED is raised
   each time a set enters TRACK, once when both sets enter in one window. For
   example, with channel 2g converged and channel 2g+1 frozen on low power,
   CAL_STATUS reads STATE 1, CONVERGED 0, SET_TRACK 01 and SET_RUNNING 11,
   and the interrupt has been raised once. With channel 2g+1 held in ADC
   reset instead, it reads STATE 1, CONVERGED 0, SET_TRACK 01 and
   SET_RUNNING 01, and with channel 2g+1 disabled in CH_ENABLE, STATE 2,
   CONVERGED 1, SET_TRACK 01 and SET_RUNNING 01.

Window count
   A window is counted once its updates are done, in the same cycle in which
   its CAL_IRQ_CONVERGED, CAL_IRQ_FREEZE_ON and CAL_IRQ_FREEZE_OFF events
   fire. Let n be the first cycle in which CAL_WINDOWS reads the new count.
   The count cycle, in which the events fire, is cycle n-1. CAL_IRQ_STATUS
   shows the window's events from cycle n as well, and ``irq`` rises in cycle
   n+1 when one of them is enabled. A W1C of one of these bits that completes
   in cycle n-1 leaves it set, and one that completes in cycle n clears it. A
   read whose first access cycle is n returns the new count and the new
   status bits, and one whose first access cycle is n-1 returns the old ones. A
   CAL_IRQ_TRIM_RANGE caused by the window's skew update is set in a later
   cycle, when the trim controller applies the moves.

Interrupts
   IRQ_STATUS bits: 0 COMMIT_DONE, 1 LOCKED, 2 ALIGN_ERROR, 3 PHASE_MOVE,
   4 MARGIN, 5 PERIOD_ERROR, 6 GAP, 7 CONFIG_ERROR, 8 LOCK_LOST.
   CH_IRQ_STATUS bits of channel c at 8c+i: 0 SLIP, 1 OVERFLOW, 2 UNDERFLOW,
   3 LOST, 4 DROP, 5 DRIFT. CAL_IRQ_STATUS bits of group g at 8g+i:
   0 CONVERGED, 1 FREEZE_ON, 2 FREEZE_OFF, 3 TRIM_RANGE, 4 TRIM_TIMEOUT,
   5 TAP_RANGE.
   ``irq`` is registered. It is high in the cycle after any status bit and
   its enable are both set.

Shadow registers and commit
   Writing CMD.COMMIT sets COMMIT_PENDING from the next cycle. The copy
   cycle is the first pending cycle that holds a local frame boundary, which
   is the cycle right after the write when that cycle holds one. In the copy
   cycle every shadow is copied to the active set. COMMIT_PENDING reads 0 and
   COMMIT_DONE reads 1 from the cycle after the copy cycle, and ``irq`` can
   rise one cycle later. The active manual coefficients are offered to the
   correction of every channel whose group calibration is in IDLE in the
   cycle after the copy cycle. The manual set includes the TAP registers,
   which are committed and offered with COEF. The correction takes them at
   the first marker beat that reaches it after the offer. Seen at the port,
   the swap happens on the first beat with SOF whose TVALID cycle is at least
   7 cycles after the copy cycle, at the SOF lane. The manual trims follow the
   rule in Trim load handshake.

Collisions
----------

========================================= =====================================
case                                      outcome
========================================= =====================================
CMD.COMMIT written in a boundary cycle    applied at the next boundary, not in
                                          this one
shadow write while a commit is pending    taken; the copy uses the shadow as it
                                          is at the start of the boundary cycle
shadow write completing in the boundary   not part of this copy; needs another
cycle of a pending commit                 commit
COMMIT written while one is pending       one copy, no second interrupt
COMMIT written in the copy cycle of a     the pending commit is copied in that
pending commit                            cycle and the new one stays pending
                                          for the next boundary (two copies,
                                          two COMMIT_DONE)
W1C write in the cycle its event fires    the bit stays set
counter write in the cycle it increments  the counter reads 1 afterwards
CAL_WINDOWS or CAL_IRQ_STATUS read as a   new count and new status bits
window is counted                         together, or neither (see Window
                                          count)
manual COEF or TAP write and commit while the manual active set is updated but
the group's calibration runs              not offered to the correction; the
                                          calibration owns it until IDLE
manual TAP commit while the bandwidth     not offered, and the loop goes on
loop runs (ENABLE set)                    from its own taps. The calibrated set
                                          wins, as for COEF, and the loops load
                                          the committed TAP when ENABLE rises or
                                          the pair mode changes
commit writing TAP_EN, CAL_GEAR_TAP or    the window finishes with the values
CAL_TAP_CTRL while a bandwidth window is  read at its own start, and the next
processed                                 window start reads the new ones. A
                                          start that reads TAP_EN clear clears
                                          the rule, and a bandwidth window due
                                          then runs as a qualifier window
commit that clears CAL_CTRL.ENABLE        the group counts as IDLE for this
                                          commit's coefficient (COEF and TAP)
                                          and trim offer
CMD.RELOCK in DIVRESET, SETTLE, START or  ignored
RELEASE
CMD.ALIGN_STOP with the request raised    request dropped, IDLE
alignment register write while locked     no effect until the next alignment
two commands in one CMD write             COMMIT and SYSREF_ARM act beside
                                          any other bit; ALIGN_STOP wins over
                                          ALIGN_START, which wins over RELOCK
APB access in the first cycle after       PREADY stays low in that cycle; an
core reset                                access started then completes
                                          normally one cycle later
APB access whose setup and first access   a read completes in cycle 2 and a
phase fall in the last cycles of core     write in cycle 1, where cycle 0 is
reset                                     the first cycle with ``rst_n`` high
second coefficient offer before the       replaces the pending set
pending set was taken
commit while a channel is stopped         the channel takes the last offered
                                          set at its first marker after it
                                          restarts
divider reset request with a channel      the channel is not flushed; in
disabled in the previous and the new      periodic and gapped mode it underflows
CH_ENABLE                                 once (CH_IRQ_UNDERFLOW) and restarts
                                          in free mode at INDEX 0; no lock loss
ADC reset of a disabled channel while     CH_IRQ_LOST of that channel only; the
LOCKED                                    FSM stays in LOCKED and the enabled
                                          channels keep TUSER.ALIGN
ADC reset of an enabled channel seen      ERROR with cause START_LATE from
from the cycle in which ``div_reset_req`` c_rel, or from c_rel+1 when first
rises until c_rel                         seen in c_rel, also when the write
                                          side runs again in time (see SETTLE,
                                          START and RELEASE in Alignment
                                          timing)
request due while ``div_reset_ack`` is    rises at the second clock edge after
still high                                the edge that first samples the
                                          acknowledge low (see Divider reset
                                          request in Alignment timing)
ALIGN_START, RELOCK or ALIGN_STOP while   TUSER.ALIGN set on the beats up to
LOCKED                                    cycle t+7 and clear from cycle t+8
                                          until the next lock (see Output
                                          stream)
``trim_ack`` still high at the end of     CAL_IRQ_TRIM_TIMEOUT once more, shown
the 16T cycles after ``trim_load`` fell   from cycle f+16T+1 (see Trim load
                                          handshake)
W1C of a window's CAL_IRQ bit as the      the events fire in the count cycle
window is counted                         n-1, so a W1C completing in n-1
                                          leaves the bit set and one in n
                                          clears it (see Window count)
========================================= =====================================
