Roselite-TIADC calibration
==========================

The calibration estimates offset, gain and sampling-time mismatch between the
sub-ADCs from the live signal and closes three sign-sign LMS loops. Offsets
and gains go to the correction as pending coefficient sets. Skew goes to the
analog delay trims over the trim load bus. Four units per group do the work:
the statistics engine (``rsl_stats_engine``) accumulates one window of
statistics, the qualifier (``rsl_qualifier``) decides whether the signal can
be trusted, the sequencer (``rsl_cal_sequencer``) makes the updates, and the
trim controller (``rsl_trim_ctrl``) drives the trim bus.

Ports, registers and number formats are given in the interface specification.
The reference model (``dv/model/cal_model.py``) follows the rules below
exactly. Given the statistics of each window it produces every coefficient,
trim code, status bit and interrupt, window by window.

Groups and reference sets
-------------------------

A group is channels 2g and 2g+1. Without pair mode the group holds two
reference sets, one per channel, each of L sub-ADCs in channel sample order.
In pair mode it holds one reference set of 2L sub-ADCs in merged order
A0 B0 A1 B1 and so on. Below, Lr is the number of sub-ADCs of a reference set
and sub-ADC k+1 means the next sub-ADC in sample order, with sub-ADC Lr-1
followed by sub-ADC 0 of the next beat.

Every comparison in the loops is made between sub-ADCs of one reference set.
Each reference set has its own gears, reversal counters and qualifier
verdict, so a tone on one channel never stops the other channel's loops.

Windows
-------

A window is N = 2^w samples of every sub-ADC of the group, with
w = 10 + CAL_CTRL.WINDOW_LOG2 (10 to 20, field values above 10 act as 10).
It takes every beat. Subsampling is
never used, because a subsampled tone leaves either a constant error or an
error of about A/sqrt(2N) in every window mean.

A window starts at a data frame marker, on the marked sample. For sub-ADC k,
sample n = 0 of the window is its first sample at or after the marker. The
products also read the one sample of every sub-ADC that follows the window,
so the engine finishes one beat after the last window sample. Without pair
mode the two channels start at their own markers, and the group's updates
wait until both windows have finished.

The next window starts at the first marker at which all of these hold:

1. The previous window, including its following beat, has passed the tap.
2. Any coefficient set offered after the previous window has been taken by
   the correction. The window starts at the very marker where the set is
   taken, so every sample of a window is corrected with one set.
3. After a trim load, ``trim_ack`` has fallen (or the load timed out) and 256
   further cycles have passed. The 256 cycles cover the longest path from the
   sampling instant to the tap allowed by the release latency R.
4. At the tracking rate, the gap has passed (see Tracking rate).

The results of a window stay in the engine's accumulators until the next
window starts, so the sequencer reads them before it requests the next
window. A window therefore starts at the first eligible marker after the
sequencer's read, which can be one marker later than rule 1 alone allows.

Both channels of a group take part in every window. Without pair mode the
engine waits for a marker on each channel, so a channel that is disabled in
ALIGN_CTRL.CH_ENABLE, held in reset or stopped keeps its group from starting
windows until it runs again.

A window in which a beat is missing (a flush, an underflow, a lost channel or
an alignment restart) is discarded. It makes no update, is not counted in
CAL_WINDOWS, and the next window is of the same kind. The sequencer reads the
active calibration registers when a window starts and uses that copy for the
window and its update.

Statistics
----------

Let y_k[n] be the n-th corrected 16-bit sample of sub-ADC k in the window and
z_k[n] the channel sample that directly follows it, which is a sample of the
next sub-ADC (in the next beat for the last sub-ADC). Every window accumulates the overrange bits of each sub-ADC with
adders. The rest depends on the window kind.

=========== ============ ==========================================================
kind        quantity     accumulated over n = 0 .. N-1
=========== ============ ==========================================================
all         OVR_k        overrange bits of the window samples
squares     SUM_k        u_k[n]
squares     SQ_k         u_k[n] * y_k[n]
adjacent    SUM_k        u_k[n]
adjacent    ADJ_k        u_k[n] * z_k[n]
qualifier   DSQ_k        (y_k[n+1] - y_k[n])^2
qualifier   SSQ_k        (y_k[n+1] + y_k[n])^2
qualifier   PS_k         y_k[n+1] + y_k[n]
=========== ============ ==========================================================

The weighted sample is ``u_k[n] = (a[n] * y_k[n] + 2^15) >>> 16``, where
``a[n] = TAPER[n >> (w - 10)]`` is the taper weight, the same for every
sub-ADC. u_k[n] fits in 16 bits. All accumulators are exact. For w = 20,
SQ_k and ADJ_k need 51 bits signed, DSQ_k 52 bits and SSQ_k 53 bits unsigned
(SSQ_k reaches 2^52 when every sample is -32768), PS_k 38
bits and SUM_k 36 bits signed.

The squares and adjacent windows use two multipliers per sub-ADC, one for
u_k[n] and one for the product. The qualifier window uses the same two
multipliers for its two squares. All multipliers are 17 x 17 bits signed.

Taper
~~~~~

TAPER is a constant table of 1024 unsigned 16-bit words, a four-term
Blackman-Harris window (0.35875, 0.48829, 0.14128, 0.01168) sampled at
(i + 0.5)/1024 and rounded to nearest after scaling by 65535. It is
symmetric (TAPER[i] = TAPER[1023-i]), so 512 words are stored. Its sum is
24,074,974 and is written W10 below. The table is produced by
``taper_table()`` in the reference model, and the RTL table is generated from
it. No entry lies within 0.001 of a rounding tie, so the table does not
depend on the platform. For w > 10 each weight is held for 2^(w-10) samples.

We need the taper because windows start on frame markers. When a frame holds
a whole number of tone cycles, every window sees the tone at the same phase
and a rectangular window leaves the same leakage error in every mean, square
and product. The loops then converge to that error. For example, on the small
build with w = 10, F = 8192 and a -1 dBFS tone at 1228.5/4096 fs, a window
holds 1228.5 tone cycles per sub-ADC and each 1024-sample mean is off by about
3 LSB, with a different phase per sub-ADC. The offset loop settles on those
errors and the spur at fs/4 stays near -55 dBc. With the taper, a tone
outside the qualifier's exclusion bands leaks less than -90 dB into the sums,
squares and products, because in each sub-ADC's own spectrum the tone and its
double then lie more than five window bins from DC. The measured figures are
under Results.

The taper costs one extra 17 x 17 multiplier per sub-ADC (4L per group
instead of 2L, so 16 instead of 8 on the small build and 64 instead of 32 on
the large build), the 512 x 16-bit table, and a 16-bit weight register per
group. Weighting the product instead of the sample would need a third
multiplier, because the sum needs the weighted sample anyway.

Window rotation
---------------

Windows run in the rotation qualifier, squares, adjacent. ACQUIRE and every
return from HOLD start with a qualifier window, so no update is made before
the first verdict of a run. A qualifier window makes no update. Its verdict
gates the squares and adjacent windows that follow it.

After a qualifier window in which every reference set of the group is frozen,
the next window is again a qualifier window, at the tracking rate. This way a
freeze is lifted by the first clean qualifier window.

Qualifier
---------

The qualifier judges each reference set from its own sums over its sub-ADCs,
with N = 2^w and c = CAL_QUAL_TONE (Q0.16)::

    D = sum DSQ_k        S = sum SSQ_k        V = sum (PS_k^2 >> w)

=========== ========================================================================
reason      freeze when
=========== ========================================================================
overload    sum OVR_k > CAL_QUAL_OVR, judged in every window
power       D + S < CAL_QUAL_POWER << (w + 10 + log2 Lr)
tone        2^17 * D <= (2^16 - c) * (D + S), or
            2^17 * (S - V) <= (2^16 - c) * (D + S - V)
=========== ========================================================================

All terms are exact integers. The multiplications run once per window and can
be done serially. Power and tone come from the qualifier window only. An
overload in a squares or adjacent window freezes that window alone.

Here is why the tone test works. Near k fs/(2M) (M = Lr) each sub-ADC sees an
almost periodic signal. For even k it sees a slow tone, so the step
y[n+1] - y[n] is small. For odd k it sees a tone near its own Nyquist
frequency, so y[n+1] + y[n] is small once the mean is removed. Since
d^2 + s^2 = 2y[n]^2 + 2y[n+1]^2, (D + S)/4 is the raw power and
(D + S - V)/4 the mean-removed power, all from the same window. For a tone of
sub-ADC phase step theta the first test reads cos(theta) >= c and the second
-cos(theta) >= c. With the default c = 65503 (cos(0.01 pi)) the band is
+-1% of fs/(2M) around every multiple, that is +-0.00125 fs on the small
build, +-0.000625 fs on the large build and +-0.0003125 fs in pair mode. The
model puts the edge at 0.00126 to 0.00130 fs on the small build with
w = 10, for k = 1 to 4 and +-32 LSB offsets.

The small quantity is measured directly, so a power change only scales the
threshold. A 1% power step inside the window moves the band edge by less
than 1% of its width. Comparing lag products with the squares of an earlier
window instead fails on a 0.1% power change between the two windows. The mean is
removed only in the odd test, because for even k the tone shows up as a
per-window DC that must stay in the raw power.

Updates
-------

Updates are made after squares and adjacent windows, for each reference set
whose latest verdict is a pass and whose window is not overloaded. Offsets
update after both kinds. Gains and trims update after the adjacent window,
from the squares window just before it and the adjacent window itself, so the
gains and trims are the same in both. When that squares window made no
update (frozen or overloaded), the gain and skew updates are skipped for the
turn. Each update uses the present gear step of its quantity.

In every update sign(x) is -1, 0 or +1, and a sign within a deadband is 0.

Offset
   With T = sum SUM_j and B = Lr * ((step * W) >> 15), where
   W = W10 << (w - 10)::

       e_k = Lr * SUM_k - T
       s_k = sign(e_k) if |e_k| > B, else 0
       offset_k += step * s_k

   A sub-ADC that reads high gets a larger offset, because the correction
   subtracts it. B is half a step at unity gain, so the offset settles on the
   nearest code instead of dithering between two.

Gain
   With T = sum SQ_j and B = (step * T) >> 14::

       e_k = Lr * SQ_k - T
       s_k = sign(e_k) if |e_k| > B, else 0
       gain_k -= step * s_k

   B is again half a step, since one gain step changes the power by
   2 * step/16384.

Skew
   The adjacent products measure the spacing between neighbours. We first
   remove the gain mismatch from them with the powers of the squares window,
   then turn spacings into positions, so every trim sees its own error::

       sh  = max(bitlength(sum SQ_j) - 16, 0)
       p   = (sum SQ_j) >> sh
       c   = (sum ADJ_j) >>> sh      (held to 18 bits signed, see below)
       X_j = 2p * ADJ_j - c * (SQ_j + SQ_{j+1 mod Lr})
       X   = sum X_j
       E_0 = 0,  E_k = E_{k-1} + Lr * X_{k-1} - X
       e_k = Lr * E_k - sum E_j
       trim_k += step * sign(e_k)

   A late sub-ADC is closer to its successor and farther from its
   predecessor, so X_k rises, X_{k-1} falls, e_k comes out negative and its
   trim code falls. A larger trim code is a later sampling instant.

   Two simpler rules fail. The sign of ADJ_k - ADJ_{k-1} measures the second
   difference of the skews, and with every trim moving at once it locks into
   a limit cycle in which the alternating pattern hides a linear one (in a
   noise-free run at 0.3 fs the skews stayed at -39, -9, 11 and 37 fs).
   Without the power term, a gain error of half a gain code between the
   neighbours of a sub-ADC moves its skew target by about 1.4 codes at
   0.48 fs.

   The term c fits 18 bits signed whenever the tapered power of the window
   is not far below its plain power, which holds for every signal the
   qualifier passes. The sequencer holds c to 18 bits, and its checker flags a
   window where that limit would bite.

   At gear 3 the sequencer sums e_k over n = SKEW_AVERAGE adjacent windows
   (0 acts as 1) and moves the trims once per sum, with a deadband. The turns
   in between make no trim change. Every window of the sum adds its own share
   to the band, with p, c and sh of that window::

       a_k = sum of e_k over the n windows
       B   = sum over the n windows of max((Lr * (p - c) * p << sh) >> 16, 0)
       s_k = sign(a_k) if |a_k| > B, else 0
       trim_k += step * s_k

   Near 0.48 fs one adjacent window estimates a skew to about one code rms at
   0.5 LSB rms input noise. One trim code alternating between neighbours is
   already -75.2 dBc there on the small build, so without the band the trims
   spend the spur budget dithering on noise. For a tone at phase step theta
   per sample, p - c is about p (1 - cos(theta)), so the band is wide only
   near fs/2. On the small build it is about 0.7 code at 0.48 fs, 0.3 code at
   0.44 fs and below 0.2 code from 0.02 to 0.4 fs, and on the large build
   half of that. ``make test`` checks these widths on the reference model
   (``test_skew_band_width``). An alternating trim error as wide as the band
   is about -78 dBc at 0.48 fs. A band of fixed size in e_k (p^2 instead of (p - c) * p) would
   span a dozen codes at 0.02 fs, where the trims could then drift unseen and
   show up as soon as the signal moves up in frequency. Since each window
   adds its own share, a change of power within the n windows scales the
   band and the sum alike.

Re-centering
   Sign-sign updates against a mean leave the common mode unobserved, so after
   each update the mean is pulled back. If the sum of offsets is at least
   Lr * step from zero, every offset moves one step toward zero. If the sum of
   gains minus Lr * 16384 is at least Lr * step from zero, every gain moves one
   step toward unity. Re-centering acts per reference set, so in pair mode the
   trim mean is taken over both channels.

   Trims are re-centered by one code r that is added to every move_k. With
   C = sum (trim_k + move_k - CENTER), r = -sign(C) when |C| >= Lr and 0
   otherwise. Here trim_k is the code before the update. A trim sits at MIN
   when trim_k <= MIN and at MAX when trim_k >= MAX, and then the rules
   below apply in order:

   1. If a trim sits at MIN and its move_k is negative, r = +1.
   2. Otherwise, if a trim sits at MAX and its move_k is positive, r = -1.
   3. r becomes 0 if it points toward a limit that a trim sits at, or if
      trims sit at both limits.

   The set thus keeps its relative positions and gives up its mean when the
   spread needs it. Take one channel of the large build with skews of +2 ps
   on sub-ADC 0 and -2 ps on the other seven. Sub-ADC 0 must sit 160 codes
   below the others, so centered on 128 it would need -12. With the plain
   rule it clamps at 0, and at gear 3 the re-centering cancels the upward
   moves of the others well short of 160. Sub-ADC 0 then stays several codes
   late for good, and CAL_IRQ_TRIM_RANGE is raised on every update. With the
   rules above, the move of sub-ADC 0 past MIN becomes a move of the others
   away from it, so they climb to about 160 while sub-ADC 0 stays at 0
   without a clamp. ``make test`` runs this case on the reference model, with
   and without pair mode (``test_trim_spread_near_the_range``).

Limits
   Skew gear steps above 15 codes act as 15.
   No trim moves by more than the present skew step in one update:
   move_k is clamped to +-step after re-centering. A trim that would leave
   MIN..MAX is clamped there and raises CAL_IRQ_TRIM_RANGE. The clamp
   applies at every skew update to every trim of the set, moved or not, so a
   trim that software or a change of MIN or MAX left outside the range is
   brought to the limit, with the interrupt, at the next skew update. Apart
   from that, the re-centering rules keep the clamp idle unless
   the spread of the set does not fit the range or a step of more than one
   code points past a limit. Offsets are clamped to -512..511 and gains to
   0..65535 without an interrupt.

Gears, reversals and convergence
--------------------------------

Each quantity of a reference set has a gear from 0 to 3, and its step is byte
``gear`` of its CAL_GEAR register. A settle event of a coefficient is an
update whose sign is 0 or opposite to the coefficient's last nonzero sign.
Each coefficient counts its settle events at the present gear, saturating at
255. In ACQUIRE, after an update in which every coefficient of a quantity
has at least CAL_REVERSALS.SHIFT settle events, that quantity shifts one gear
down (to a smaller step) and its counters clear. The new step applies from the
next update.

A reference set has converged when every enabled quantity is at gear 3 and
every one of its coefficients has at least CAL_REVERSALS.CONVERGE settle
events there. When every reference set of the group has converged, the group
raises CAL_IRQ_CONVERGED and enters TRACK after that window's updates. A
channel that stays frozen for its whole acquisition therefore keeps the group
in ACQUIRE.

Example. With the default gain table (64, 16, 4, 1) and SHIFT = 4, a sub-ADC
that is 2% hot needs a gain of 16063, 321 codes below unity. It gets there in
five steps of 64 and then sits inside the deadband, so each further update
is a settle event. After four settle events of every gain of the reference
set, the gain gear moves to steps of 16.

States
------

======== ==================================================================
state    operation
======== ==================================================================
IDLE     No window, no update. The correction keeps its coefficients until
         a commit offers the manual set.
ACQUIRE  Windows back to back under the start rules, gears shifting.
TRACK    Gear 3 for every quantity, one window per tracking interval.
HOLD     No window and no update. The statistics engine is stopped.
======== ==================================================================

CAL_CTRL.ENABLE rising moves the group from IDLE to ACQUIRE. The loops start
from the correction's active coefficients and the last trims loaded, with
every gear at 0, every counter clear and no verdict. ENABLE falling returns
the group to IDLE from any state at once. A window in progress is discarded
and a trim load in flight completes. CAL_CTRL.HOLD moves ACQUIRE or TRACK to
HOLD at once, discarding the window in progress. When HOLD clears, the group
returns to the state it left and starts with a qualifier window. Gears and
settle counters are kept, and a partial skew average is dropped. HOLD wins
when both bits are set. CAL_STATUS.CONVERGED is set on entry to TRACK and
cleared when ENABLE rises again.

Tracking rate
   In TRACK, and in ACQUIRE while every reference set is frozen by its
   verdict, the next window waits until (I - 1) * (2^w + 512) cycles have
   passed since the update enable fell, where I = max(TRACK_INTERVAL, 16).
   The statistics enables are high for at most 2^w + 16 cycles per window and
   the update enable for at most 496 cycles, so the enables are high at most
   one cycle in I. The flop enables of the multipliers, operand registers and
   accumulators, and the update logic's enable, are low in the gap.

Freeze
   A reference set is frozen while its latest verdict has a reason set, and
   for a squares or adjacent window that was overloaded. A frozen set makes
   no update. The group's FROZEN status is set while any set is frozen.
   CAL_IRQ_FREEZE_ON is raised when FROZEN rises and CAL_IRQ_FREEZE_OFF when
   it falls, both judged after each window.

Trim bus
--------

After a skew update, every channel of the group whose codes differ from the
codes it last had acknowledged is loaded. ``trim_load[c]`` rises in the next
cycle that holds a local frame boundary, with all L codes of the channel on
``trim_code[c]``. When both channels need a load they rise in the same cycle,
and in pair mode both channels are always loaded together. The codes stay
stable while ``trim_load[c]`` is high. After ``trim_ack[c]`` is seen high,
``trim_load[c]`` falls, and the controller waits for ``trim_ack[c]`` low.
TRIM_ACTIVE then holds the acknowledged codes.

If ``trim_ack[c]`` does not rise within CAL_TRIM_CTRL.ACK_TIMEOUT x 16
cycles of the rise of ``trim_load[c]``, the request falls,
CAL_IRQ_TRIM_TIMEOUT is raised and TRIM_ACTIVE keeps the old codes. The
controller keeps the new codes, so the channel is loaded again after the
next skew update.

Registers
---------

The calibration registers of group g are listed in the interface
specification. This is how the units use them.

=================== ===================================================================
register            use
=================== ===================================================================
CAL_CTRL            ENABLE and HOLD act at once. WINDOW_LOG2, TRACK_INTERVAL and the
                    quantity enables are read at each window start. A disabled
                    quantity makes no update and counts as converged.
CAL_GEAR_OFFSET     offset steps of gears 0 to 3, quarter LSB (16, 4, 2, 1)
CAL_GEAR_GAIN       gain steps, Q2.14 LSB (64, 16, 4, 1)
CAL_GEAR_SKEW       trim steps, codes (8, 4, 2, 1)
CAL_REVERSALS       SHIFT (4) and CONVERGE (8) settle events, SKEW_AVERAGE (4)
CAL_QUAL_OVR        overrange count per window and reference set (16)
CAL_QUAL_POWER      mean square in LSB^2 (256)
CAL_QUAL_TONE       c in Q0.16 (65503)
CAL_TRIM_CTRL       CENTER, MIN, MAX and ACK_TIMEOUT of the trim controller
CAL_STATUS          state, lowest gear of each quantity over the group's reference
                    sets, FROZEN, FREEZE_REASON (OR over the sets, bit 0 overload,
                    bit 1 power, bit 2 tone), CONVERGED
CAL_WINDOWS         windows completed, including qualifier and frozen windows
=================== ===================================================================

SKEW_AVERAGE is a proposed field of CAL_REVERSALS at [19:16]. A value of 0
acts as 1.

Collisions
----------

=============================================== ================================================
case                                            outcome
=============================================== ================================================
commit changes WINDOW_LOG2, a gear table or a   taken at the next window start
threshold while a window runs
commit clears ENABLE or sets HOLD during a      window discarded, no update from it
window
commit clears ENABLE while an offered set is    the set is still taken at the next marker
pending
update due while a trim load is in flight       cannot happen, the next window waits for the
                                                load to finish
freeze and convergence in one window            both interrupts are raised, and the group
                                                enters TRACK
CAL_IRQ_FREEZE_OFF and FREEZE_ON in one window  cannot happen, FROZEN changes once per window
trim clamp in several sub-ADCs in one update    one CAL_IRQ_TRIM_RANGE
CAL_WINDOWS cleared as a window completes       reads 1 afterwards
alignment restart or pair-mode change           window discarded, the group restarts ACQUIRE
                                                after a pair-mode change
HOLD set after a window's results are in        that window's updates and offers complete
ENABLE cleared while a window is processed      the window is dropped with no offer, trim
                                                move, event or CAL_WINDOWS count
=============================================== ================================================

Results
-------

The reference model was run in closed loop against the analog TI-ADC model
(``dv/model/cal_study.py``) on the small build. Each channel starts from
uniform random offsets of +-32 LSB, gains of +-2% and skews of +-2 ps, with
0.5 LSB rms input noise and a -1 dBFS tone (1825 LSB). Spurs at k fs/4 and
k fs/4 +- fin are read from a Blackman-Harris windowed FFT of 65,536 corrected
samples per channel, as the power within six bins of each spur against that
of the tone. The defaults of the register map were used, with
SKEW_AVERAGE = 4.

=============================================== ==================== ==========
case                                            worst spur (dBc)     target
=============================================== ==================== ==========
ACQUIRE, 204 runs (17 tones from 0.02 to        -75.7                -75
0.48 fs including fs/24, 5fs/24, 1228.5/4096 fs
and tones 0.0026 fs outside a band, F = 1024
and 8192, three seeds, read after 128 and 144
windows)
ACQUIRE, 128 windows, tones 0.44 to 0.48 fs,    -75.4                -75
220 runs with 26 seeds
clipping in windows 10 to 19 (+3 dBFS), two     -80.2                -75
tones
TRACK after 200 windows, skew drift 0.05 ps/ms  -77.2                -72
(about 22 codes over 240 windows), three
tones, enables high 4.8% of cycles
ACQUIRE with 1 LSB rms noise, 36 runs           -74.6                -75
=============================================== ==================== ==========

The median over the 204 runs is -83.6 dBc. The margin is smallest near
0.48 fs, where one trim code is -87 dBc on its own, the adjacent-sample
estimator is least sensitive, and two sub-ADCs a code early with two a code
late come to -75 dBc. With twice the noise one run in 36 missed the target
(0.47 fs, -74.6 dBc). The offsets reach gear 3 after about 30 windows, the
gains after about 50 and the trims after about 80 (up to 120 at 0.02 fs, where
skew hardly matters). TRACK is entered after about 210 windows.

The taper removes the error of frame-locked tones. Over F = 1024, 4096, 8192 and 12288 and two seeds,
the worst spur after 128 windows was:

=================== ================== ==============
tone (fs)           rectangular (dBc)  taper (dBc)
=================== ================== ==============
0.02                -71.9              -82.6
1/24                -63.6              -83.5
5/24                -55.4              -82.7
1228.5/4096         -54.8              -83.1
0.3131              -59.1              -82.0
0.4413              -55.4              -78.1
0.48                -58.8              -75.7
=================== ================== ==============

``dv/tests/test_cal_model.py`` repeats a subset of these runs, the
frame-locked tone comparison, clipping and tracking, and checks the update
rules, the qualifier band and the statistics against plain loops.
