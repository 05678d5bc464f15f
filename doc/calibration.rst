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
so the engine finishes one beat after the last window sample.

A bandwidth window reads further, up to the third beat after the beat that
holds its last sample on the small build and up to the second on the large
build. It does so at every lag, because these are the beats that lag 12
needs. A missing beat among them drops the channel from the window like any
other missing beat. For example, a window of w = 10 on the small build that
starts on lane 0 of beat b has its last sample in beat b + 1023 and reads
beat b + 1026 last. Its results are in nine cycles after beat b + 1026 has
been at the tap. When the marker is on another lane, the last sample is in
beat b + 1024 and the last beat read is b + 1027.

Only running reference sets take part in a window. A channel is enabled
while its bit is set in the CH_ENABLE that the ingress has applied, and it
runs while it is enabled and its write side runs (STATUS.CH_RUNNING). Without
pair mode a reference set is enabled or runs with its channel. In pair mode
the one set is enabled or runs when both channels are or do. The
sequencer takes the running sets when it requests a window, and they are
the window's taking sets. Without pair mode each taking channel starts at its
own marker, and the group's updates wait until every taking channel has
finished its window or dropped it (see below). A set that does not take part makes no update, and its
coefficients, trims, gears and counters stay as they are. When no set runs,
no window is requested until one does.

The next window starts at the first marker at which all of these hold:

1. The previous window, including the beats it reads after its last sample,
   has passed the tap.
2. Any coefficient set offered after the previous window to a taking channel
   has been taken by its correction. The window starts at the very marker
   where the set is taken, so every sample of a window is corrected with one
   set.
3. After a trim load, ``trim_ack`` has fallen and 256 further cycles have
   passed. When the acknowledge did not rise or did not fall in time, the 256
   cycles count from the end of the 16T cycles that follow the fall of
   ``trim_load`` (T as in Trim load handshake of the interface
   specification). The 256 cycles cover the longest path from the sampling
   instant to the tap allowed by the release latency R. This holds for every
   load on the group's trim buses, a channel loaded alone included, and for
   the load of the manual trims made by the commit that sets
   CAL_CTRL.ENABLE. A skew update that loads nothing, because no code
   differs or its moves were dropped for a blocked channel, adds no wait.
4. At the tracking rate, the gap has passed (see Tracking rate).

The results of a window stay in the engine's accumulators until the next
window starts, so the sequencer reads them before it requests the next
window. A window therefore starts at the first eligible marker after the
sequencer's read, which can be one marker later than rule 1 alone allows.

A taking channel that misses a beat (a flush, an underflow, a lost channel
or an alignment restart) or stops running at any time between the request
and the end of its window drops its set from the window. This includes a stop
before the channel's own start marker. The dropped set makes no update and
loses its verdict, its overload flag and its squares window, as on a stop.
The other set finishes its window and updates as usual. When every taking set
is dropped, the window is discarded. It makes no update, is not counted in
CAL_WINDOWS, and the next window is of the same kind. In pair mode a missing
beat on either channel therefore discards the window. The sequencer reads
the active calibration registers when it requests a window and uses that
copy for the window and its update, apart from the trim clamp (see
CAL_TRIM_CTRL under Registers).

When a set stops running, its verdict, its overload flag and its squares
window are dropped before the next window is requested, so after it runs
again it makes no update before its next qualifier window. It keeps its band
result, state, gears, settle counters, late count, trim stop state and
partial skew average. A set whose last squares window failed the band test
therefore stays frozen after it runs again, until its next squares window.
For example, with channel 2g+1 held in ADC reset, the windows of group g
take channel 2g alone at the rate that channel's own state asks for. When
the reset ends, channel 2g+1 joins the next window that is requested after
CH_RUNNING rises and updates again after the next qualifier window.

Statistics
----------

Let y_k[n] be the n-th corrected 16-bit sample of sub-ADC k in the window and
z_k[n] the channel sample that directly follows it, which is a sample of the
next sub-ADC (in the next beat for the last sub-ADC). In a bandwidth window of
lag m, v_k[n] is the channel sample m places after y_k[n]. Every window accumulates the overrange bits of each sub-ADC with
adders. The rest depends on the window kind.

=========== ============ ==========================================================
kind        quantity     accumulated over n = 0 .. N-1
=========== ============ ==========================================================
all         OVR_k        overrange bits of the window samples
squares     SUM_k        u_k[n]
squares     SQ_k         u_k[n] * y_k[n]
squares     ALT_k        (-1)^n * u_k[n]
squares     RAMP_k       u_k[0] + ... + u_k[n] at the last n of each taper step
adjacent    SUM_k        u_k[n]
adjacent    SQ_k         u_k[n] * y_k[n]
adjacent    ADJ_k        u_k[n] * z_k[n]
bandwidth   SUM_k        u_k[n]
bandwidth   SQ_k         u_k[n] * y_k[n]
bandwidth   R_k(m)       u_k[n] * v_k[n]
qualifier   DSQ_k        (y_k[n+1] - y_k[n])^2
qualifier   SSQ_k        (y_k[n+1] + y_k[n])^2
qualifier   PS_k         y_k[n+1] + y_k[n]
=========== ============ ==========================================================

The weighted sample is ``u_k[n] = (a[n] * y_k[n] + 2^15) >>> 16``, where
``a[n] = TAPER[n >> (w - 10)]`` is the taper weight, the same for every
sub-ADC. u_k[n] fits in 16 bits. All accumulators are exact and at least
as wide as the values they hold, whose widths are given in Arithmetic
widths below. ALT_k needs no multiplier,
because it sums the weighted sample that SUM_k already uses. It is kept in
the accumulator of ADJ_k, which squares windows leave idle, so each sub-ADC
only gains a negated copy of the weighted sample and its register.

RAMP_k adds the running value of SUM_k once per taper step, after the
last sample of the step (n with its low w - 10 bits all ones, every sample
at w = 10). It needs an adder and a 44-bit signed register per sub-ADC but
no multiplier. The running value is read from the SUM_k accumulator
together with its pending carry, so no copy of the sum is kept.

The squares window uses two multipliers per sub-ADC, one for u_k[n] and one
for SQ_k. The adjacent window uses a third for its second product, so SQ_k
and ADJ_k come from the same samples. The qualifier window uses the first two
multipliers for its two squares. All multipliers are 17 x 17 bits signed.
Every window clears the accumulators it uses when it starts, so the SQ_k that
an update reads always belongs to the window just finished.

The bandwidth window is an adjacent window whose second product takes v_k[n]
in place of z_k[n]. The sequencer gives the lag m (2 to 12) with the request.
Pair mode never requests this kind, and the engine would run such a request
as an adjacent window. The window uses the same three multipliers, keeps
R_k(m) in the accumulator of ADJ_k and reports it as ADJ. SUM_k, SQ_k and the
overrange counts are those of an adjacent window on the same samples, and
the drift test does not run after it. Each lane picks v_k[n] from the next 12
channel samples with a multiplexer. Its inputs are the beat at the tap, the
held beat and the beats before it (two on the small build, one on the large
build), which are kept in registers that load in bandwidth windows only. The
multiplexer select is zero outside a bandwidth window, so the partner path
does not follow the stream between windows. ``lag_window()`` in
``dv/model/bandwidth_plan.py`` is the bit-exact definition of SQ_k and
R_k(m).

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

That figure holds at w = 10 only. For w > 10 the held weights act like the
1024-point taper times the kernel of the hold, so the main lobe comes back
at every multiple of 2^(10-w) of the sub-ADC rate, that is at
j fs/Lr +- m fs/(Lr 2^(w-10)). Exactly on such an image the leak stays
under -90 dB (``test_lone_tone_on_a_hold_image``), but it grows with the
distance, and one bin off a lone -1 dBFS tone leaks about -62 to -63 dB
into SUM_k. On the small build a tone at 0.2343903 fs with w = 14 passes
the drift test at every phase and hands the offset loop a pattern of
-63.1 dBc (the largest offset error from the window's sums, against the
tone's amplitude). In the closed-loop model a tone at 0.1874390 fs with w = 12 ends at
-62.4 dBc in TRACK and one at 0.2343903 fs with w = 14 at -70.1 dBc, against
the -72 dBc tracking target. Two bins off the image the drift test fails
instead, and at w = 12 a tone at 0.1876221 fs fails it in every squares
window, so the set never leaves ACQUIRE (-34.5 dBc after 400 windows).
These runs are ``test_cal_drift.test_lone_tone_beside_a_hold_image`` and
``test_lone_tone_beside_a_hold_image_in_track`` (``make test``), and they
fail. A tone away from the images (0.2087 and 0.3131 fs at w = 12 to 16)
leaks less than -90 dB (``test_lone_tone_away_from_the_hold_images``). We
propose to interpolate the taper linearly between table entries for
w > 10 and to make the ramp and the parabola of the drift test smooth
within a step as well. This fix is not adopted yet.

The taper costs one extra 17 x 17 multiplier per sub-ADC, the 512 x 16-bit
table, and a 16-bit weight register per group. With the adjacent window's
SQ_k, a group has 6L multipliers, so 24 on the small build and 48 per group
(96 in all) on the large build. We weight the sample rather than each
product because the sum needs the weighted sample anyway, and one weighted
sample then serves both products of the adjacent window.

Window rotation
---------------

Windows run in the rotation qualifier, squares, adjacent. ENABLE rising and
every return from HOLD start with a qualifier window, so no update is made before
the first verdict of a run. A qualifier window makes no update. Its verdict
gates the squares and adjacent windows that follow it.

After a qualifier window in which every set that finished it is frozen, the next window
is again a qualifier window, at the tracking rate. This way a freeze is
lifted by the first clean qualifier window. The rotation is one for the
group, so a set that starts to run again joins it wherever it stands.

Qualifier
---------

The qualifier judges each reference set from its own sums over its sub-ADCs.
A qualifier window gives the set its verdict, which gates the squares and
adjacent windows that follow. Overload is also judged in the squares and
adjacent windows and freezes only its own window. The band test is judged
in every squares window, and its result holds until the next squares
window. With N = 2^w and c = CAL_QUAL_TONE (Q0.16), the qualifier window
gives::

    D = sum DSQ_k        S = sum SSQ_k        V = sum (PS_k^2 >> w)

and the squares window gives::

    B = sum ALT_k^2      P = ((W10 * sum SQ_k) << (w - 10)) - ((sum SUM_k^2) << 16)
    M_k = ((SUM_k << 10) + SUM_k) - (RAMP_k << 1)
    E = sum |Lr * M_k - sum M_j|      Q = sum SQ_k

============ ====================================================== ==============
reason       freeze when                                            window
============ ====================================================== ==============
overload     sum OVR_k > CAL_QUAL_OVR                               every window
power        D + S - V < CAL_QUAL_POWER << (w + 10 + log2 Lr)       qualifier
tone         2^17 * D <= (2^16 - c) * (D + S), or                   qualifier
             2^17 * (S - V) <= (2^16 - c) * (D + S - V)
tone (band)  B << 33 > P                                            squares
tone (drift) lead8(E)^2 > lead8(Q) << (w + 3 log2 Lr - 8 + h)       squares
             and Q >= 2^(w + log2 Lr + 18), h = (w - 10) >> 1
============ ====================================================== ==============

All terms are exact integers. The multiplications run once per window and can
be done serially. lead8 is the function of the skew stop rule (see Skew). A
squares window frozen by overload, by the band test or by the drift test
makes no update, so the gain and skew updates of its turn are skipped.

A set fails the band test when the band or the drift condition holds, and
what follows holds for both. A set that fails the band test stays frozen,
with the tone bit of FREEZE_REASON set, until a squares window passes the
test. That squares
window makes its own updates when the verdict allows. The qualifier and
adjacent windows of a band-frozen set make no update. The squares windows
keep running for such a set, because the rotation only stays on qualifier
windows while every set is frozen by its verdict. While every set is frozen
by its verdict or by the band test, windows run at the tracking rate. A
steady signal therefore raises one CAL_IRQ_FREEZE_ON when the band test
first fails and one CAL_IRQ_FREEZE_OFF when it passes again. ENABLE rising
and HOLD clearing clear the band result together with the verdict.

The qualifier does not detect two tones whose aliases coincide in a sub-ADC,
one lying on the other's image (for example bins 90 and 166 of 1024 on the
large build, or 190 and 322 on the small one). On a converter without
mismatch such a pair gives the sub-ADCs unequal powers and products, which
the loops take for a mismatch. The gain loop then moves a full gear-0 step in
one direction every adjacent window. With the default gear table that is 64
codes every third window, so the gains are about 13% from unity after 100
windows. Software must hold the calibration (CAL_CTRL.HOLD) while such an
input is present.

Power
   Since d^2 + s^2 = 2y[n]^2 + 2y[n+1]^2, (D + S)/4 is the raw power of the
   window and (D + S - V)/4 its power with each sub-ADC's own mean removed.
   We test the mean-removed power, because re-centering leaves the common
   offset of the sub-ADCs in the output. For example, an idle input with
   0.5 LSB rms noise and offsets of +30, +25, +12 and +13 LSB keeps 20 LSB of
   common DC. Its raw power is 405 LSB^2 and passes the default threshold of
   256, while its mean-removed power is 0.32 LSB^2. In the model, three
   channels with these offsets that had reached TRACK on a tone at 0.48 fs
   were given 300 idle windows. With the raw power in the test their gains
   and trims wandered and the returning tone showed images at -54 to
   -58 dBc. With the mean-removed power every qualifier window froze and the
   images stayed at -76.9 dBc or lower (``make test`` repeats one channel
   pair in ``test_cal_model``). The default threshold freezes a signal below
   -39 dBFS (16 LSB rms) whatever the offsets. Note that a tone exactly on
   an even multiple of fs/(2M) is a constant in every sub-ADC, so it fails
   the power test as well as the tone test.

Tone
   Near k fs/(2M) (M = Lr) each sub-ADC sees an almost periodic signal. For
   even k it sees a slow tone, so the step y[n+1] - y[n] is small. For odd k
   it sees a tone near its own Nyquist frequency, so y[n+1] + y[n] is small
   once the mean is removed. For a tone of sub-ADC phase step theta the first
   test reads cos(theta) >= c and the second -cos(theta) >= c. With the
   default c = 65503 (cos(0.01 pi)) the band is +-1% of fs/(2M) around every
   multiple, that is +-0.00125 fs on the small build, +-0.000625 fs on the
   large build and +-0.0003125 fs in pair mode. The model puts the edge at
   0.00126 to 0.00130 fs on the small build with w = 10, for k = 1 to 4 and
   +-32 LSB offsets.

   The small quantity is measured directly, so a power change only scales the
   threshold. A 1% power step inside the window moves the band edge by less
   than 1% of its width. Comparing lag products with the squares of an
   earlier window instead fails on a 0.1% power change between the two
   windows. The mean is removed only in the odd test, because for even k the
   tone shows up as a per-window DC that must stay in the raw power.

Band
   The tone test only catches a tone that carries most of the window's power.
   A weaker tone at an odd multiple still sits at a fixed level in every
   sub-ADC, so it biases SQ_k and ADJ_k and parks the gains and trims. With a
   -1 dBFS tone at 0.2 fs, a tone exactly at fs/8 or 3fs/8 at -30 dB below it
   left images at -65 and -63 dBc after 128 windows in the model, and the
   images grow by about 20 dB for every 10 dB of the weaker tone. The bias
   of ADJ_k does not depend on the first tone, but the skew rule turns it
   into a trim error that grows as 1/sin(2 pi f1/fs), so a given second tone
   costs 17.6 dB more near 0.02 and 0.48 fs than at 0.2 fs. Near 0.48 fs a
   tone 42 dB down still gave -67 dBc and one 48 dB down -72 dBc.

   ALT_k is the taper-weighted content of sub-ADC k at its own Nyquist
   frequency, which is where a tone at an odd multiple of fs/(2M) lands. For
   a tone at the band centre, B and P/2^16 are both W^2 times its power
   summed over the sub-ADCs, where W = W10 * 2^(w-26) is the sum of the
   weights. P is the tapered power with each sub-ADC's weighted mean
   removed, so B << 16 over P is the share of the window's power that lies
   at the odd band centres. The test freezes
   the window when that share exceeds 2^-17 (-51.2 dB). The taper's main lobe
   spans +-4 sub-ADC bins of 1/N, so the test sees a tone up to about 1/N of
   the sub-ADC rate off the centre at nearly full weight (3.3 dB less at one
   bin) and nothing outside the lobe. A tone outside the exclusion band leaks
   less than -90 dB into ALT_k, so the band test does not freeze it. P is
   zero or slightly negative only for a window without AC power, which the
   test freezes and the power test freezes as well.

   The table gives the trade-off measured in the model on the small build
   with w = 10. The input is a -1 dBFS tone at 0.02, 0.2, 0.3131, 0.4413,
   0.47 or 0.48 fs and a second tone at fs/8 or 3fs/8, on the multiple or
   0.5 or 1 sub-ADC bin below it, with F = 1024 and 8192 and two seeds. Each entry is
   the worst spur of the 48 runs after 128 windows, or "frozen" where every
   squares window of every run was frozen and the gains and trims kept their
   starting values. The runs use the closed-loop study of the reference
   model (``dv/model/cal_study.py`` with a second tone). ``make test`` repeats
   the 0.2 fs rows at 30, 45 and 56 dB and the TRACK case below
   (``test_cal_model``).

   ================ ================ ================ ================
   second tone      on the multiple  0.5 bin off      1 bin off
   (dB below)       (dBc)            (dBc)            (dBc)
   ================ ================ ================ ================
   45               frozen           frozen           frozen
   50               frozen           frozen           -77.4
   51.5             -76.1            -78.3            -76.4
   53               -74.8            -76.9            -76.9
   56               -77.5            -76.2            -75.1
   ================ ================ ================ ================

   The worst entries come from the tones at 0.47 and 0.48 fs, whose spurs
   without a second tone reach -75.7 dBc in the same kind of run. One run at
   0.48 fs with the second tone 53 dB down missed the -75 dBc target by
   0.2 dB. With the first tone at 0.2 fs every run that passed ended at
   -82.3 dBc or lower.
   When a second tone 30 dB down appears at fs/8 after TRACK is reached,
   every squares window is frozen and the spurs stay at -83.9 dBc or lower.

   The price is paid by signals with much broadband content. White noise has
   about 2^-9 of its power within the main lobe of the odd band centres at
   w = 10, and the share halves with each step of w. In the model a white
   input froze every squares window up to w = 16 and none at w = 20. One
   window cannot do better, because the share of a white input varies by
   about 70% of its 2^-9 from window to window (a chi-square of Lr degrees
   of freedom), far more than the 2^-17 that a tone 51 dB down adds. A
   broadband input therefore holds the gains and trims at short windows,
   and software that expects one should set WINDOW_LOG2 to 10 (w = 20) and
   take the tone bit of FREEZE_REASON with FROZEN as a sign of it. Thermal
   noise of 0.5 LSB rms under a tone at the power threshold
   (-39 dBFS) froze 1 to 3% of the squares windows, and none for a tone 3 dB
   louder. Multi-tone and band-limited signals with nothing near an odd band
   centre are not affected.

Drift
   A weak tone near an even multiple k fs/(2M) lands in every sub-ADC as a
   slow tone a few window bins from DC, at a phase of its own in each
   sub-ADC. Its tapered sums then differ between the sub-ADCs like offsets,
   and the offset loop parks on them. With a second tone 30 dB below a
   -1 dBFS tone at 0.2 fs and F = 8192, the model left images of -33 dBc
   one bin off fs/4 and -30 dBc one bin off fs/2 (-44 and -40 dBc two bins
   off), and a tone 50 dB down still -59.6 dBc. The band test cannot see
   this, and comparing the sums of successive windows does not help either,
   because windows start on frame markers. On the small build with
   F = 8192 a tone 0.5, 1 or 2 bins off the multiple is at the same phase at
   every marker, so every window sees the same sums.

   We therefore look for the turn of the tone inside one window.
   M_k is the sum of (2 (n >> (w - 10)) - 1023) u_k[n], a ramp under the
   taper that steps with it. Because the taper is symmetric, M_k is
   exactly zero for a constant, whatever the offset and gain of the
   sub-ADC. A slow tone gives M_k in proportion to the sine of its phase at
   the window centre. The response peaks near one bin, is about 4 dB lower
   at 0.5 and 2 bins, and falls under the taper's leakage four bins out.
   The ramp must step with the taper. A ramp that rises inside each taper
   step leaves a sawtooth in the weight for w > 10, and a lone -1 dBFS
   tone at 0.1875 fs then failed the test at w = 12 in the model. E is the
   spread of M_k over the set, so a slow tone common to every sub-ADC (near
   DC) is not counted, and Q is the tapered power.
   E^2 / (Q 2^(w + 20) Lr^3) is the share of the window that turns, and
   the test freezes when it exceeds 2^-(28 - h) (-84.3 dB at w = 10 and
   w = 11, -69.2 dB at w = 20). lead8 keeps the comparison to an 8 x 8 bit
   square, at the price of about 0.1 dB of uncertainty in the threshold.

   A tone exactly on an even multiple is a constant in every sub-ADC, and
   no test can tell it from an offset. The drift test does not freeze it.
   The offset loop takes the tone's pattern as offsets and removes it, so
   the tone disappears from the output while it lasts and the images of
   the other tones are unaffected. In ACQUIRE the offsets settle on it
   with the rest. In TRACK they move one gear-3 step per update, so the
   tone is absorbed gradually, and when it goes the offsets return at the
   same rate, with the offset spur at the tone's former level meanwhile.
   In the model a tone 30 dB down exactly on fs/4 took 150 windows to
   reach -75 dBc on the small build, and one on fs/8 took 350 windows on
   the large build (40 windows at 50 dB down). Exactly on fs/2 the size of
   the pattern depends on the tone's phase against the sampling instants.
   For k = 0 the pattern is common to every sub-ADC and the offset loop
   ignores it.

   Between the multiple and the 0.5 bin of the filed cases the response
   falls in proportion to the distance. At w = 10 the test caught a tone
   30 dB down from 0.02 bin off fs/4 in every window of the model, and one
   50 dB down from 0.2 bin (two thirds of the windows at 0.15 bin). Closer
   in, the tone acts like one on the multiple whose pattern turns slowly,
   and the offsets follow it with a lag. A tone 30 dB down 0.01 bin off
   fs/4 (F = 8192) left -53.7 dBc with the tone present after 128 windows
   in ACQUIRE and -84.3 dBc 60 windows after its arrival in TRACK.

   Near fs/2 the test has a blind spot. There the sub-ADCs see the tone at
   phases 0 and pi only, so every M_k vanishes when the tone's phase at the
   window centre is 0 or pi, which is just when its sums pull the offsets
   hardest. Near every other even multiple the sub-ADC phases are spread
   round the circle and some M_k is always large. In the model the test
   missed the tone for 1.7% of its phases at 30 dB down and for 8 to 14%
   at 50 dB down (0.5 to 2 bins off, both builds). When the windows are
   frame locked the phase stays in the blind spot and the tone parks the
   offsets as before. The curvature term below is planned to close the
   spot from 0.4 bin out, for w <= 12. It is not yet in the RTL.

   The share of a white input is about 2^-15 at w = 10 and falls by about
   a bit per step of w, so a broadband floor of full power fails the drift
   test at short windows, as it fails the band test. The threshold rises
   with w so that such an input passes at long windows. In the model a
   white input froze every squares window up to w = 16 and one in six at
   w = 18 and none at w = 20, where the band test passes it too. A tone
   50 dB down at 1 bin is caught up to w = 16, and one 30 dB down at every
   w. A quiet signal has the same problem, because the noise then carries
   a larger share. We therefore judge the test only when Q is at least
   2^(w + log2 Lr + 18), which a lone tone reaches at about -29 dBFS, and
   leave quieter signals to the power test. In the model
   with 0.5 LSB rms of noise at w = 10, a lone tone at -25 dBFS or louder
   never failed the test, and one at -28 dBFS failed it in one of 20
   squares windows on the small build. A weak tone near an even multiple
   under a carrier below about -29 dBFS is not caught. Offsets of more
   than about 32 LSB add to Q as well and can lift a quieter signal over
   the floor until they have been taken out.

   The drift test runs in the statistics engine (``rsl_stats_drift``) as
   soon as the results of a squares window are in, over one set and then
   the other, in two passes that read one sub-ADC per cycle. It takes
   2 Lr + 28 cycles per set, and the qualifier takes its flag when it has
   finished that set's band test, which it reaches later (8 Lr + 49
   cycles after its start). The timing of the window is therefore
   unchanged. The drift unit always finishes the test of a window whose
   results are in, also when HOLD or a cleared ENABLE stops the engine,
   so a window processed in HOLD has its flag. A window that is dropped
   drops its flag with it. The engine takes no window request while the
   drift unit runs, because the test reads the lane accumulators that the
   next window clears. That only delays a window requested at once after a
   dropped squares window (for example HOLD set in the squares window's
   last cycle and cleared two cycles later), by at most 4 Lr + 56 cycles.
   The drift unit's registers are enabled only while it is busy, at most
   4 Lr + 56 cycles per squares window, and these cycles lie within the
   processing of the window, while the qualifier also works.
   ``test_cal_track.test_track_power`` counts them with the other enables.
   No register field is added, because the threshold is fixed like that of
   the band test.

   The test costs, per sub-ADC, the RAMP_k register of 44 bits with its
   adder, two carry flops between its halves and five flops that carry the
   step end beside the valid bits, 51 flops in all, that is 408 flops on
   the small build and 1,632 on the large build. Each group adds the drift
   unit with about 600 flops, three wide adders (44 to 48 bits), three
   split accumulators (47, 57 and 51 bits), two 57-bit leading-one
   detectors and an 8 x 8 bit squarer. No 17 x 17 multiplier is added.
   The widths follow from the bounds at w = 20. The sum of |u_k[n]| over a
   window is below 2^33.6, so RAMP_k stays below 2^42.6 and M_k below
   2^41.4. With Lr = 16, Lr M_k and sum M_j stay below 2^45.4 and half of
   E below 2^49.4, and Q is below 2^55.

   The table gives the outcome of the filed cases in the closed-loop model
   (``test_cal_model.test_even_tone_off_the_multiple`` and
   ``test_even_tone_on_the_multiple``, run by ``make test``) with a -1 dBFS
   tone at 0.2 fs and a second tone 30 or 50 dB below it at phase 0.1 rad
   (1.1 rad on channel 2g+1), w = 10 and F = 1024 and 8192. The second
   tone arrives in ACQUIRE (128 windows from reset) or in TRACK (after 240
   windows, then 60 windows with the tone). Images are read with the
   second tone removed from the input, except on the multiple, where it
   stays and its own bins are left out. A case passes when each channel is
   frozen in every squares window with the tone or ends at -75 dBc or
   lower. On the multiple in TRACK the images must reach -75 dBc within
   400 windows of the tone's arrival and again within 400 windows of its
   departure. Bins are window bins of the sub-ADC rate.

   ================= ========================= ===============================
   second tone       outcome                   misses (best figure)
   ================= ========================= ===============================
   0.5, 1, 2 bins    frozen in every squares   none
   off fs/M          window, released by the
                     first squares window after
                     the tone goes
   0.5, 1, 2 bins    as above, unless in the   30 dB: none. 50 dB: 11 of 24
   off fs/2          blind spot                (-46.1 to -66.3 dBc)
   on fs/M or fs/2   not frozen, absorbed      none
   ================= ========================= ===============================

Curvature (planned, not yet in the RTL)
   We plan a second term for the drift test that sees the cosine of the
   tone's phase at the window centre, where M_k sees its sine. The RTL does
   not have it yet. The reference model has it behind
   ``CalConfig.drift_curvature``, which is off by default, so the model
   stays bit-exact with the RTL. The two model tests of the blind spot
   that are listed as known issues keep failing on the default model until
   the RTL follows.

   Each sub-ADC gets a third running sum, CURVE_k, which adds RAMP_k once
   per taper step, just after RAMP_k has taken that step. With
   x = 2 (n >> (w - 10)) - 1023 the drift unit forms::

       A_k = 8 CURVE_k - 4104 RAMP_k + 1050625 SUM_k
       C_k = 32 A_k - 2574877 SUM_k
       G   = sum |Lr * C_k - sum C_j|

   A_k is the sum of x^2 u_k[n], so C_k weights each sample with
   32 x^2 - 2574877, a parabola under the taper that steps with it.
   2574877/32 matches the taper's own mean of x^2 (80464.9065) to within
   0.00025, but not exactly. From the table, 32 sum TAPER[j] x_j^2 -
   2574877 W10 = 192154, so before the weighted samples are rounded a
   constant y gives C_k = 192154 y 2^(w-26), which is 2.93 y at w = 10
   (``test_cal_drift.test_curvature_residual_of_a_constant``). The rounding
   leaves a larger residual, because the parabola does not cancel it by
   symmetry as the ramp does. A bench check of C_k for a constant must
   therefore expect these residuals, not zero. A constant within the
   offset range never reaches the floor
   below, and under any signal the residual acts like noise. Near the
   multiple a slow tone gives C_k in proportion to the cosine of its
   phase at the window centre, and the response grows with the square of
   its distance from the multiple, where that of M_k grows with the
   distance itself.

   ================ ================================================== ==========
   reason           freeze when                                        window
   ================ ================================================== ==========
   tone (curvature) lead8(G)^2 > lead8(Q) << (w + 3 log2 Lr + 18 + h)  squares
                    and Q >= 2^(w + log2 Lr + 21)
   ================ ================================================== ==========

   A set fails the drift test when the drift condition of the qualifier
   table or this one holds, and everything said above about a failed drift
   test then applies. The threshold sits 2^26 above that of E, which places
   a tone 50 dB down 0.5 bin off fs/2 over it at every phase for w = 10.
   The threshold rises with h while the response stays of second order, so
   the term covers less at long windows (see the limits at the end of
   this part). Against noise
   the curvature is less sensitive than M_k at 0.5 bin, because its
   response is of second order there. We therefore judge it only from 2^21
   per sample and sub-ADC, about -20 dBFS, which is eight times the floor
   of the ramp term. With 0.5 LSB rms of noise a lone tone between
   -29 and -20 dBFS then sees the ramp term alone, as today, and a weak
   tone near fs/2 under such a carrier keeps the blind spot.

   The table gives what the model measured with the term on. Every test is
   in ``test_cal_model`` and is run by ``make test``.

   ===================================== ================================= ======================================================
   case                                  result                            test
   ===================================== ================================= ======================================================
   filed cases (0.5, 1, 2 bins off fs/M  every channel frozen in every     ``test_even_tone_off_the_multiple_with_curvature``
   and fs/2, 30 and 50 dB down, both     squares window with the tone,
   builds, as in the table above)        none missed (11 of 24 near fs/2
                                         at 50 dB without the term)
   one window, 90 tone phases 0.5 to     no phase missed (8 to 14% at      ``test_curvature_closes_the_blind_spot``
   2 bins off fs/2, 30 and 50 dB down,   50 dB without the term)
   both builds, w = 10
   one window, 50 dB down 0.3 bin off    no phase caught that the ramp     ``test_curvature_closes_the_blind_spot``
   fs/2                                  term misses
   lone -1 dBFS tone from 0.02 to 0.48   no window fails outside the bands ``test_curvature_passes_a_lone_tone_across_the_band``
   fs in steps of half a window bin,     of the tone test
   both builds
   second tone 4 bins off fs/M or fs/2,  44 of 48 windows fail at 20 dB    ``test_curvature_reaches_four_bins_out``
   48 phases, small build                down, none at 30 dB (none for
                                         the ramp term alone)
   the drift tests of the ramp term      pass                              ``test_with_curvature``
   except the blind-spot count, the
   band freeze, weak odd tones in
   ACQUIRE and TRACK, tones on the
   multiple
   runs of ``test_cal_even`` on the      off the multiple frozen and       ``test_even_bench_runs_with_curvature``
   model (its main tones and phase)      released, on it never frozen
   ===================================== ================================= ======================================================

   The term does not move the edge of the test near the multiple, because
   the curvature falls faster than M_k there. Its main lobe is wider than
   that of M_k, so a strong second tone four bins off a multiple now
   freezes the set (see the table), although such a tone leaks less than
   -90 dB into the sums.

   The term covers less than the table above suggests. A reading of the
   planned change found the limits below, and the model confirms each of
   them. The tests are in ``test_cal_drift`` and run by ``make test``. They
   fail and are listed as known issues.

   ===================================== ================================= ======================================================
   case                                  result                            test
   ===================================== ================================= ======================================================
   one window, second tone 40 dB down    not frozen, curvature margins     ``test_blind_spot_tones_with_curvature``
   1/6 bin off fs/2 at phase 0, 53 dB    -2.1 to -3.9 dB, offset patterns
   down 1/3 bin off at 0.1 rad (w = 10), -40.1, -53.4 and -53.2 dBc
   52 dB down 0.5 bin off at 0.3 rad
   (w = 14), both builds
   the first two tones arriving in       small: channel 0 passes 20 of 20  ``test_blind_spot_tone_in_track_with_curvature``
   TRACK, F = 8192, the 40 dB tone on    squares windows and ends at
   the large build as well               -40.4 and -48.6 dBc. Large:
                                         channel 1 passes 17 of 20 and
                                         ends at -41.8 dBc
   one window, 90 phases, 50 dB down     none missed at w = 12, 11 missed  ``test_curvature_at_longer_windows``
   0.5 bin off fs/2                      at w = 14 (both builds), 35 at
                                         w = 16
   lone -1 dBFS tone 5.5 to 8 bins off   6.5 and 7.5 bins fail at 6 or 7   ``test_curvature_passes_a_lone_tone_beside_the_half_rate_band``
   fs/2 in half-bin steps, 18 phases,    of 18 phases, margins up to
   small, large and pair mode            +1.9 dB
   steady lone -1 dBFS tone 6.5 and      6.5 bins: every squares window    ``test_curvature_lone_tone_beside_the_half_rate_band_in_closed_loop``
   6.55 bins below fs/2, 300 windows     frozen, ACQUIRE at -34.5 dBc.
   from reset, small build               6.55 bins: 79 of 100 frozen, 16
                                         CAL_IRQ_FREEZE_ON, no TRACK
   ===================================== ================================= ======================================================

   The term therefore closes the blind spot only from 0.4 to 2 bins off
   fs/2 and for w <= 12. At w = 10 a tone 50 dB down 0.4 and 0.45 bin off
   is caught at all 90 phases on both builds
   (``test_cal_drift.test_curvature_from_0_4_bin``, which passes). Closer
   in, the cosine part of a slow tone looks just like an offset, so any
   even weight within one window loses its response as the square of the
   distance. In TRACK the window cadence holds such a tone at one phase
   (exactly 0 or pi in the small-build runs above), so a tone that is
   missed once is missed in nearly every squares window. Moving the
   threshold does not help. The missed tones stay 2.1 to 3.9 dB under it,
   while lone tones just outside the fs/2 band already reach 1.9 dB over
   it. Those lone tones fail from the near sidelobes of the parabola,
   whose value at the window ends is about twelve times its value at the
   centre. A steady tone at such a distance keeps the set frozen, and one
   whose phase walks raises CAL_IRQ_FREEZE_ON and CAL_IRQ_FREEZE_OFF over
   and over, unlike what the Qualifier section says of a steady signal.

   Two changes are proposed and neither is adopted yet. The first starts
   every squares window a pseudo-random 0 to 3 markers late and holds a
   drift freeze for several squares windows after the last failing one,
   so that the tone's phase is spread and one failing window is enough.
   Release then takes those several windows, not the first clean one. The
   second replaces the parabola by an even weight with the taper's own
   sidelobes, for example the taper times (cos 2 pi t - k) with k chosen
   to null a constant, at the cost of a second weight table and one
   product per sub-ADC.

   In hardware the term costs the following. None of it has been built,
   synthesized or timed, so the counts are estimates.

   * Per sub-ADC, CURVE_k of 52 bits in two 26-bit halves with two carry
     flops, and one flop that delays the step end by a cycle, about 55
     flops and one split adder. That is about 440 flops on the small build
     and 1,760 on the large build. CURVE_k adds RAMP_k together with RAMP_k's
     pending carry at its weight, as RAMP_k adds SUM_k, so no copy of
     RAMP_k is kept.
   * Per group, the drift unit reads CURVE_k in the same passes as RAMP_k
     and forms C_k beside M_k as
     C_k = 256 CURVE_k - 131328 RAMP_k + 31045123 SUM_k. The first two
     constants are shifts (131328 = 2^17 + 2^8), and 31045123 has nine
     signed digits, so twelve terms go through a carry-save tree of five
     3:2 levels into a pair of 56-bit words. The pair is added in two
     halves with a registered carry, as for M_k. Then come a 60-bit sum of
     C_j, a 61-bit deviation in two halves, a 62-bit accumulator of G/2, a
     62-bit leading-one detector, and a second 8 x 8 bit square and compare
     (or the present squarer one cycle later). We estimate about 600 flops,
     about as much as the drift unit has today, and no multiplier.
   * C_k takes about two pipeline stages more than M_k, and the second
     compare about two cycles, so a set would take about 2 Lr + 34 cycles
     against 2 Lr + 28 today. The two sets are tested one after the other,
     so the second set's flag is ready only after 4 Lr + 68 cycles (84 on
     the small build, 100 on the large build and 132 in pair mode). The
     qualifier reaches the first set's flag 8 Lr + 49 cycles after its
     start (81, 113 and 177) and waits there while the drift unit is busy,
     so it never takes a stale flag. On the small build it would wait
     3 cycles, or 5 if the present squarer is shared, and the squares
     window's processing would grow by as much. The three 4 Lr + 56 figures
     of the Drift part (the delay of a window request, the drift unit's
     enabled cycles and their place within the qualifier's processing)
     would become 4 Lr + 68. Starting the second set's reads while the
     first set's C_k is still in the pipeline would bring both sets down to
     about 4 Lr + 34 cycles. This is proposed and not adopted yet.

   The widths follow from the bounds at w = 20, where the magnitudes of
   the weighted samples of a window sum to less than 2^33.6. As for M_k,
   the terms of C_k can be kept modulo 2^56.

   ================== ===== =================================
   quantity           bits  bound at w = 20
   ================== ===== =================================
   CURVE_k            52 s  below 2^50.7
   C_k                56 s  below 2^54.8
   Lr * C_k, sum C_j  60 s  below 2^58.8 at Lr = 16
   Lr * C_k - sum C_j 61 s  below 2^59.7 at Lr = 16
   G/2                62 u  below 2^61.8 at Lr = 16
   ================== ===== =================================

   When the RTL follows, the unit test of the statistics engine should
   compare CURVE_k and both flags with the model, ``test_cal_widths``
   should drive these quantities to their bounds, and the option becomes
   the default. The model does not check these widths yet.

Updates
-------

Updates are made after squares and adjacent windows, for each reference set
whose latest verdict is a pass and whose window is not frozen on its own
(overload, or the band test in a squares window). Offsets
update after both kinds. Gains and trims update after the adjacent window,
from its own SQ_k and ADJ_k. When the squares window just before it made no
update (frozen or overloaded), the gain and skew updates are skipped for the
turn. Each update uses the present gear step of its quantity.

The gain and skew rules both take SQ_k from the adjacent window. The skew
rule needs the powers and the products of the same samples, because the
input noise in a power taken from another window does not cancel against
the products. In pair mode near 0.48 of the merged rate that noise alone
left the trims about 0.45 code rms from their targets, where one code is
worth about -80 dBc.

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
   remove the gain mismatch from them with the powers SQ_k of the same
   window, then turn spacings into positions, so every trim sees its own
   error::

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
   (0 acts as 1) and moves the trims once per sum. The turns in between make
   no trim change. A plain sign of the sum would keep every trim whose target
   lies between two codes stepping back and forth between them, and near
   0.48 fs one code alternating between neighbours is already -75.2 dBc on
   the small build. So each trim stops on the nearer of the two codes around
   its target, judged by comparing the size of the sum on either side. With
   a_k the sum, s = sign(a_k) and m = lead8(abs(a_k)), where lead8(x) clears
   every bit of x below its eight leading bits (x itself when x < 256), each
   sub-ADC keeps the direction d_k of its last move (-1, 0 or +1), the size
   l_k of the sum that made it, a hold size h_k (0 when not held) and a hold
   count c_k::

       if s == 0:          s_k = 0
       elif h_k != 0:      if m > h_k:  s_k = s,  h_k = 0,  d_k = s,  l_k = m
                           else:        s_k = 0,  c_k += 1
                                        if c_k == 16:  d_k = 0,  l_k = 0,  h_k = 0,  c_k = 0
       elif s == -d_k:     c_k = 0
                           if m > l_k:  s_k = s,  h_k = m
                           else:        s_k = 0,  h_k = l_k
       else:               s_k = s,  d_k = s,  l_k = m
       trim_k += step * s_k

   A trim that is told to step back to the code it just left does so only
   when the sum here is larger than it was there, and in both cases it is
   then held on the code with the smaller sum. It moves again only when a
   sum exceeds the one it was held against, which happens when the target
   moves, for example under drift. Only the sign and the first eight
   significant bits of a sum take part, so the state is 2 + 2 x 15 + 4 bits
   per sub-ADC (eight leading bits and a 7-bit bit length for each size, and
   the count).

   Take a trim whose target is 0.3 code above code 100. At code 100 the
   sum reads +0.3 units and the trim moves up (d = +1, l = 0.3). At 101 it
   reads -0.7, larger than 0.3, so the trim steps back to 100 and is held
   against 0.7. Back at 100 the sum reads +0.3 again, not above 0.7, so the
   trim stays. Noise of a fraction of a code changes the sums but rarely
   lifts one above the size it is held against.

   The sizes carry the scale of the sums, which grows with the window
   length, the number of windows summed and the input power, and with the
   estimator's sensitivity, which falls toward 0.02 fs. A size kept from
   another scale could hold a trim for good after the input drops by 10 dB
   or moves down in frequency. Three rules keep the state fresh:

   1. A held trim counts the gear-3 updates that leave it held. At the
      16th its state clears, so its next update moves it with the plain
      sign and measures a new size.
   2. Each set remembers w and n of its last skew update. A skew update
      with another w or n first drops the set's partial sum and clears its
      stop state.
   3. The stop state clears, with the partial sum, when HOLD clears, and
      for a set when it restarts in ACQUIRE. It also clears at every skew
      update made below gear 3.

   The state follows s_k alone. Re-centering and the limits below act on
   the move after the rule and never change d, l, h or the count. Settle
   events count s_k once per sum, so the turns in between count nothing.

Re-centering
   Sign-sign updates against a mean leave the common mode unobserved, so after
   each update the mean is pulled back. If the sum of offsets is at least
   Lr * step from zero, every offset moves one step toward zero. If the sum of
   gains minus Lr * 16384 is at least Lr * step from zero, every gain moves one
   step toward unity. Re-centering acts per reference set, so in pair mode the
   trim mean is taken over both channels.

   Trims are re-centered by one code r that is added to every move_k. With
   C = sum (trim_k + move_k - CENTER), r = -sign(C) when abs(C) >= Lr and 0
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
   applies at every skew update to every trim of the set that is not blocked
   by a high acknowledge, moved or not, so a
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

Gears shift only while the set is in ACQUIRE. A reference set has converged
when every enabled quantity is at gear 3 and every one of its coefficients
has at least CAL_REVERSALS.CONVERGE settle events there. The set then enters
TRACK after that window's updates and CAL_IRQ_CONVERGED is raised. Each set
converges on its own, so a channel that stays frozen or stopped never keeps
its partner in ACQUIRE. When both sets converge in one window the interrupt
is raised once.

Example. With the default gain table (64, 16, 4, 1) and SHIFT = 4, a sub-ADC
that is 2% hot needs a gain of 16063, 321 codes below unity. It gets there in
five steps of 64 and then sits inside the deadband, so each further update
is a settle event. After four settle events of every gain of the reference
set, the gain gear moves to steps of 16.

States
------

The group has one control state, and each reference set has its own loop
state within it.

======== ==================================================================
state    operation
======== ==================================================================
IDLE     No window, no update. The correction keeps its coefficients until
         a commit offers the manual set.
RUN      Windows for the running sets under the start rules. Each set is
         in ACQUIRE or TRACK.
HOLD     No new window. The statistics engine is stopped, and only a
         window whose results were in completes.
======== ==================================================================

A reference set in ACQUIRE shifts its gears as it settles. A set in TRACK
stays at gear 3 for every quantity and shifts no gear. A set changes its
state, and its late count, only in the count cycle of a window that it
finished, and when the loops restart because ENABLE rises or the pair mode
changes. A set leaves TRACK only through such a restart.

CAL_CTRL.ENABLE and CAL_CTRL.HOLD act in the cycle after the copy cycle of
the commit that writes them, which is the first cycle in which the sequencer
sees the new values. CAL_STATUS.STATE still reads the old state in that
cycle and shows the new one from the next. A window is in progress from its
request until its results are in, and it is then being processed until it is
counted.

The results of a window are in when the statistics engine reports it done.
That is nine cycles after the last beat that the window reads of the last
taking channel to finish has been at the tap. This is the beat that follows
the window, or for a bandwidth window the beat given in Windows. Without
pair mode the two channels start at their own markers, so one channel can
finish well before the other. The channel that finished first waits and can no longer be
dropped from the window. A dropped channel is not waited for. The qualifier
then
runs, followed by the update of set 0 and then of set 1, for the sets that
finished the window. The window is counted two cycles after the update
datapath reports the last set done. In that count cycle the window's
coefficient offers go out (to each channel whose offsets or gains changed),
its skew update goes to the trim controller, its CAL_IRQ_CONVERGED,
CAL_IRQ_FREEZE_ON and CAL_IRQ_FREEZE_OFF events fire and it is counted. The
set states, late counts and FROZEN take their new values in the same cycle,
and processing ends with it. Only the gear fields of CAL_STATUS move
earlier, as each set's update shifts a gear. A window that is dropped
instead stops its update at once (see below), and a gear that the update
shifted before the drop keeps its new value.

ENABLE rising moves the group from IDLE to RUN with every set in ACQUIRE,
every late count clear and no verdict, and the first window is a qualifier
window. FREEZE_REASON then reads 0, while FROZEN keeps its value until the
first window is counted. That window's CAL_IRQ_FREEZE_ON or
CAL_IRQ_FREEZE_OFF is judged against the kept value, as when HOLD clears.
The commit that sets ENABLE also loads the manual trims on both channels,
and the first window waits for that load. It is requested no
earlier than 256 cycles after the trim controller has finished the load
(``trim_ack`` has fallen on both channels or the load has timed out), and it
then starts at the first marker that the other start rules allow.

The gears, settle counters, partial skew sums and trim stop state of both
sets restart in the cycle in which the results of the first window after
ENABLE rose are in. The gear fields of CAL_STATUS read 0 until then.

Each set's loop takes its starting coefficients when the set first finishes
a window after ENABLE rose, in the cycle in which that window's results are
in. It loads the set that its own correction holds active in that cycle, and
it starts from the trims that the trim controller holds. Start rule 2 makes
the active set the one the window was corrected with, which is the manual
set when one offered by an earlier commit was still pending as ENABLE rose.
In pair mode the one set loads both channels together.

For example, take channel 2g+1 held in ADC reset with a manual set pending
for it as ENABLE rises. Set 0 runs the first windows alone and loads its own
channel. Channel 2g+1 keeps its old active set and the pending manual set
until it runs again. Its correction then takes the manual set at the marker
where the channel's first window starts, set 1 loads it when that window's
results are in, and its first offer is formed from it.

ENABLE falling returns the group to IDLE from any state. A window in
progress or being processed is dropped with no offer, trim move, event or
count. Only a window that is counted at the latest in the first cycle in
which the sequencer sees ENABLE clear still stands. In that same cycle the
commit offers the manual set to both corrections, so the manual set
replaces any set still pending there. A running channel takes it at its
next marker, and a stopped channel at its first marker after it runs again.
A window counted in the copy cycle offers its set one cycle ahead of the
manual set. When a marker comes in between, the channel takes the window's
set at that marker and the manual set at the next one. A trim load in
flight completes, and a skew update that the trim controller has not yet
taken is withdrawn, because the commit loads the manual trims.

The update of a dropped window stops in the first cycle in which the
sequencer sees ENABLE clear. From the next cycle until ENABLE rises again,
the gears, settle counters, coefficients and trim moves of the loops, the
trim stop state, the partial skew sums, the set states and the late counts
keep the values they had in that cycle, so the gear fields of CAL_STATUS do
not move in IDLE. FROZEN and FREEZE_REASON keep their values in IDLE as
well. Results that come in as the sequencer sees ENABLE clear restart no
loop and load no coefficients. A clear that leaving HOLD has
deferred to the end of a count cycle is not made when the sequencer sees
ENABLE clear in or before that cycle. ENABLE rising restarts all of this
state anyway.

HOLD moves RUN to HOLD, and no window is requested in HOLD. A window in
progress is discarded. A window whose results are in at the latest in the
first cycle in which the sequencer sees HOLD is processed in HOLD as usual,
with its offers, trim move, events and count, so a set can shift a gear,
converge or become late in HOLD. A commit that sets ENABLE and HOLD together
moves the group from IDLE straight to HOLD. The set states, late counts and
verdicts clear at once, the manual trim load and its 256-cycle wait run in
HOLD, and the gears restart when the results of the first window after HOLD
clears are in.

When HOLD clears, the group returns to RUN with every set in the state it
left. Every verdict, overload flag, band result and squares window is
dropped, and so are the partial skew sums and the trim stop state. The next
window is a qualifier window and does not wait for the tracking gap. Gears,
settle counters, set states and late counts are kept. FROZEN keeps the value
of the last counted window until the qualifier window is counted, while
FREEZE_REASON reads 0. When HOLD clears while a window is processed, we make
these clears at the end of that window's count cycle. The window therefore
completes every update with the verdicts that its sets had when its results
came in (a qualifier window with the verdicts it made), and it is counted as
usual.

A change of the group's pair mode in RUN or HOLD restarts the loops in the
first cycle in which the sequencer sees it. Every set goes to ACQUIRE with
its late count, verdict, overload flag, band result and squares window
clear, the next window is a qualifier window and the tracking gap is
cleared. The group stays in RUN or HOLD. A window in progress is discarded,
and a window being processed is dropped as when ENABLE falls, also in HOLD,
unless it is counted at the latest in that cycle. Its update stops in the
first cycle in which the sequencer sees the change, so the gears, settle
counters, coefficients, trim moves, trim stop state and partial skew sums
keep their values until the restart below. The skew update of a
window counted before the change still goes to the trim controller. As
after ENABLE rises, the gears, settle counters, partial skew sums and trim
stop state restart in the cycle in which the results of the first window
after the change are in, and each set's loop loads the coefficients its
correction holds active when the set first finishes a window after the
change. In HOLD that is a window after HOLD clears, and the gear fields
read 0 until the restart. The trims are not reloaded, so the loops go on
from the codes that the trim controller holds. In IDLE the pair mode can
change freely, because ENABLE rising restarts the loops anyway.

A set in ACQUIRE counts the windows that it finishes. Once it has finished
512 windows in ACQUIRE since ENABLE rose (or since a pair-mode restart)
without converging, it is late. A late set stays in ACQUIRE and keeps
shifting gears, but no longer holds its partner at the back-to-back rate (see
Tracking rate). A set can fail to converge when a trim sits at its limit and
its sign never reverses, or when its squares windows keep freezing. Normal
acquisition takes about 210 windows, so 512 leaves a wide margin.

CAL_STATUS shows the states as follows. SET_TRACK bit s is set while
reference set s is in TRACK (set 0 is channel 2g, or the pair in pair mode,
and set 1 is channel 2g+1). SET_RUNNING bit s is set while set s runs, and
SET_LATE bit s while set s is late. Bit 1 of all three reads 0 in pair mode,
where set 1 does not exist. STATE reads IDLE or HOLD for those group states.
In RUN it reads TRACK when every enabled set is in TRACK, and ACQUIRE
otherwise. A set held in ADC reset but enabled therefore keeps STATE at
ACQUIRE until it has converged. When no set is enabled, STATE reads TRACK
when every set is in TRACK. CONVERGED reads the same condition in every group
state. The gear fields are the lowest gear over the running sets, or over
every set when none runs. A change of CH_ENABLE can clear CONVERGED without an interrupt, because
software makes it.

Tracking rate
   The next window waits until (I - 1) * (2^w + 512) cycles have passed since
   the update enable fell, where I = max(TRACK_INTERVAL, 16), when every set
   that finished the window just done is in TRACK, late or frozen by its
   verdict or by the band test. A set counts as frozen here when its latest
   verdict has a reason set or its latest squares window failed the band
   test. Sets that did not take part or were dropped are left out, so a
   stopped, idle or stuck channel never keeps its partner at the back-to-back
   rate for long. For example, with channel 2g in TRACK and channel 2g+1
   frozen for low power in ACQUIRE, every window waits the gap. A stuck
   channel holds its partner at the back-to-back rate for at most 512
   windows. The statistics enables are high for
   at most 2^w + 16 cycles per window and the update enable for at most 496
   cycles, so the enables are high at most one cycle in I. The flop enables
   of the multipliers, operand registers and accumulators, and the update
   logic's enable, are low in the gap. A set that runs again after a stop has
   no verdict yet. It is frozen only when its last squares window failed the
   band test, and then stays frozen (FROZEN, the tone bit of FREEZE_REASON
   and the tracking gap) until its next squares window. Otherwise the windows
   run back to back until its qualifier window.

Freeze
   A reference set is frozen while its latest verdict has a reason set or
   its latest squares window failed the band test, and for a squares or
   adjacent window that was overloaded. A frozen set makes
   no update. The group's FROZEN status is set while any running set is
   frozen.
   CAL_IRQ_FREEZE_ON is raised when FROZEN rises and CAL_IRQ_FREEZE_OFF when
   it falls, both judged after each window.

Arithmetic widths
-----------------

The qualifier and the update hold every value at the width that its largest
possible magnitude needs, over w up to 20, Lr up to 16 (pair mode on the
large build), steps up to 255, SKEW_AVERAGE up to 15 and c held to 18 bits
signed. Every value is exact at its width, and a value that does not fit is
a design error. In the table below, s marks a signed (two's complement) and
u an unsigned width.

We bound each statistic by 2^w times its largest term, and not by the
taper's sum. With
|u_k[n]| <= 32767 this gives |SUM_k|, |ALT_k| < 2^35 and
0 <= SQ_k, |ADJ_k| < 2^50, and the widths then hold for every value the
accumulators can report. The taper would lower the bounds of the weighted
sums by one or two bits only.

=============================== ======= ============================================
quantity                        bits    largest value and reason
=============================== ======= ============================================
*statistics*
SUM_k, ALT_k                    36 s    2^w * 32767 < 2^35
SQ_k                            50 u    2^w * 32767 * 32768 < 2^50, never negative
                                        because u_k[n] has the sign of y_k[n]
ADJ_k, R_k(m)                   51 s    as SQ_k
DSQ_k                           52 u    2^w * 65535^2 < 2^52
SSQ_k                           53 u    2^w * 2^32 = 2^52, reached when every sample
                                        is -32768
PS_k                            37 s    -2^36 <= PS_k < 2^36
*qualifier*
D                               56 u    Lr * DSQ_k < 2^56
PS_k^2                          73 u    at most 2^72, never formed whole
PS_k^2 >> w                     53 u    at most 2^(w+32)
S, V                            57 u    Lr * 2^(w+32) = 2^56
D + S                           57 u    below 2^57
D + S - V                       58 s    above -2^56 and below 2^57
power test                      36 s    (D + S - V) >> (w + 10 + log2 Lr), as the
                                        shift is at least 22
m = 2^16 - c                    17 u    1 to 2^16
multiplier product              40 s    20 x 20 bits
m * (D + S), m * (D + S - V)    74 s    2^16 * 2^57, never formed whole
(m * (D + S - V)) >> 17         57 s    below 2^56, likewise for D + S
tone test                       58 s    that less D, or less S - V
SUM_k^2, ALT_k^2                70 u    below 2^70
M = sum SUM_k^2, B              74 u    Lr * 2^70
sum SQ_k (squares window)       54 u    Lr * 2^50
W10 * (sum SQ_k mod 2^19)       44 u    W10 < 2^25
R = W10 * sum SQ_k              79 u    never formed whole
R >> (26 - w)                   73 u    R >> 6 < 2^73
K = (R >> (26 - w)) - M         75 s    above -2^74
band test                       76 s    (K >>> 17) - B, above -2^74 - 2^57
*update*
Lr * SUM_k, offset T            40 s    Lr * 2^35
offset e_k                      41 s    Lr * SUM_k - T is a sum of Lr - 1
                                        differences, each below 2^36
step * W10                      33 u    2^8 * 2^25
offset band                     32 u    Lr * ((step * W10) >> (25 - w))
multiplier products             45 s    18 x 27 bits, and 43 s for 18 x 25 bits
gain total T = sum SQ_j         54 u    Lr * 2^50
Lr * SQ_k                       55 s    as T, held signed
gain e_k                        55 s    (Lr - 1) * 2^50
step * T                        62 u    2^8 * 2^54
gain band                       48 u    (step * T) >> 14
sh                              6 u     bitlength(sum SQ_j) <= 54, so sh <= 38
p, 2p                           16 u,   by the choice of sh
                                17 u
c                               18 s    held to 18 bits
sum ADJ_j                       55 s    Lr * 2^50
X_j                             70 s    2p * |ADJ_j| + 2^17 * (SQ_j + SQ_j+1)
                                        < 3 * 2^67, written Xm
X, Lr * X_j                     74 s    Lr * Xm
E_k                             77 s    E_k = (Lr - k) * (X_0 + .. + X_k-1) -
                                        k * (X_k + .. + X_Lr-1), so
                                        |E_k| <= Lr^2/2 * Xm
Lr * E_k                        81 s    2048 * Xm = 3 * 2^78, approached at Lr = 16
                                        with X_j = Xm for j < 8 and -Xm for the rest
sum E_j, skew e_k               80 s    the coefficients of the X_j in e_k add up to
                                        1024 in magnitude for Lr = 16 (128 for
                                        Lr = 8, 16 for Lr = 4), 1024 * Xm
partial skew sum, a_k           84 s    at most 15 windows of e_k, 45 * 2^77
=============================== ======= ============================================

Three of these values are never formed whole. PS_k^2 >> w is the sum of
the three partial products of the 18-bit high and the 19-bit low part of
PS_k, each shifted into place, and only the low one is shifted right,
because w <= 20 leaves the others whole. The products m * (D + S) and
m * (D + S - V) are formed as three products of m and a 19-bit chunk, and
only the lowest has bits below 2^17, so
(p0 >> 17) + (p1 << 2) + (p2 << 21) gives the shifted product exactly. R is
the sum of six products of a 13-bit part of W10 and a 19-bit chunk of
sum SQ_k. The two products of the low chunk are summed first, and that sum
is shifted right by 26 - w once it is out. The other four products have no
bits below 2^19 and enter already shifted, which gives R >> (26 - w) exactly.

The tests are rearranged so that none of them compares full products or
shifted thresholds. For integers x, t and s >= 0, x < t * 2^s holds exactly
when (x >> s) < t, and t * 2^s <= x exactly when t <= (x >> s), with >>
rounding toward minus infinity. So the power test compares
(D + S - V) >> (w + 10 + log2 Lr) with CAL_QUAL_POWER, the tone tests read
D <= (m * (D + S)) >> 17 and S - V <= (m * (D + S - V)) >> 17, and the band
test reads B > K >>> 17. They give the same verdicts as the forms in
Qualifier, which the reference model keeps.

For example, the shifted threshold of the power test alone would need
32 + 34 = 66 bits in pair mode with w = 20, while the shifted power is below
2^57 >> 34 = 2^23 there.

The update runs every pass on one adder of 84 bits, enough for a_k. The
spacing registers hold X_j and then E_k at 77 bits, and the partial skew
sums are held at 84 bits. The qualifier needs 76 bits, enough for the band
test.

The qualifier and the update take turns on one 84-bit adder and one
20 x 27 multiplier per group, which sit in the sequencer. The qualifier
owns them from the cycle after its start until the cycle after its done,
which is exactly while its ``busy`` flop is set, and the update owns them
at every other time. The two never meet, because the sequencer starts the
update of a window only after the qualifier's done, and starts the next
qualifier only after the last update of the window has finished or been
aborted. The hand-over needs no clearing, since each user starts every sum
with a load and reads a result only after operations of its own. The
qualifier's adder operands are zero-extended to 84 bits and its multiplier
operands sign-extended, so the low 76 bits of every sum and the low 40 bits
of every product are the ones that its own 76-bit adder and 20 x 20
multiplier would give. The sequencer's checker asserts that the two never
request the arithmetic in the same cycle.

Trim bus
--------

After a skew update, every channel of the group whose codes differ from the
codes it last had acknowledged is loaded. ``trim_load[c]`` rises in the next
cycle that holds a local frame boundary, with all L codes of the channel on
``trim_code[c]``. When both channels need a load they rise in the same cycle,
and in pair mode both channels are always loaded together. The codes stay
stable while ``trim_load[c]`` is high. After ``trim_ack[c]`` is seen high,
``trim_load[c]`` falls, and the controller waits for ``trim_ack[c]`` low.
TRIM_ACTIVE then holds the acknowledged codes. A channel whose acknowledge is
still high when an update is taken is blocked, and the update leaves its
codes alone (see Trim load handshake in the interface specification). The
loops do not see the block. Their settle events, gear shifts and trim stop
state follow the update as the sequencer computed it, and only the codes of
the blocked channel stay.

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
                    quantity makes no update and counts as converged. TAP_EN
                    (bit 19, 0 after reset) turns the bandwidth loop on and is
                    read at each window start as well (see Bandwidth loop).
CAL_GEAR_OFFSET     offset steps of gears 0 to 3, quarter LSB (16, 4, 2, 1)
CAL_GEAR_GAIN       gain steps, Q2.14 LSB (64, 16, 4, 1)
CAL_GEAR_SKEW       trim steps, codes (8, 4, 2, 1)
CAL_REVERSALS       SHIFT (4) and CONVERGE (8) settle events, SKEW_AVERAGE (2)
CAL_QUAL_OVR        overrange count per window and reference set (16)
CAL_QUAL_POWER      mean-removed mean square in LSB^2 (256)
CAL_QUAL_TONE       c in Q0.16 (65503)
CAL_TRIM_CTRL       CENTER, MIN, MAX and ACK_TIMEOUT of the trim controller. A skew
                    update is re-centered with the copy read at the window's request
                    and clamped with the MIN and MAX in force when the trim
                    controller takes it
CAL_STATUS          state, lowest gear of each quantity, FROZEN, FREEZE_REASON (OR
                    over the running sets and 0 when none runs, bit 0 overload,
                    bit 1 power, bit 2 tone),
                    CONVERGED, SET_TRACK, SET_RUNNING and SET_LATE (see States),
                    GEAR_TAP at [23:22] (see Bandwidth loop, Gears)
CAL_WINDOWS         windows completed, including qualifier and frozen windows
CAL_GEAR_TAP        tap steps of gears 0 to 3 in units of 2^-18 (8, 4, 2, 1), so the
                    register resets to 0x01020408
CAL_TAP_CTRL        CLAMP at [10:0] (512), taps held within -CLAMP to +CLAMP, and
                    SPREAD at [23:16] (16), the spread gate's threshold in units
                    of 2^-8
CAL_IRQ_STATUS      TAP_RANGE at bit 5 of the group's byte, raised in the count
                    cycle when the clamp holds a tap
=================== ===================================================================

SKEW_AVERAGE is the field of CAL_REVERSALS at [19:16]. A value of 0 acts
as 1.

Collisions
----------

=============================================== ================================================
case                                            outcome
=============================================== ================================================
commit changes WINDOW_LOG2, a gear table or a   taken by the next window requested after the
threshold while a window runs                   copy cycle. A window requested in the copy
                                                cycle, which can be the count cycle of the
                                                window before, still uses the old values
commit clears ENABLE or sets HOLD while a       window discarded, no update from it
window is in progress
commit clears ENABLE while an offered set is    the manual set offered by that commit replaces
pending                                         the pending set. A running channel takes it at
                                                its next marker, a stopped channel at its first
                                                marker after it runs again
commit that clears ENABLE copied in the count   the window stands with its events and count. The
cycle of a window or in the cycle before it     manual set is offered in the cycle of its offer
                                                or one cycle later, so the correction ends with
                                                the manual set. Its skew update is withdrawn, or
                                                loaded ahead of the manual trims when the trim
                                                controller took it in the copy cycle
commit sets ENABLE and HOLD from IDLE           group goes to HOLD with the set states cleared.
                                                The gears restart as the results of the first
                                                window after HOLD clears are in
first window after ENABLE rises with a manual   that channel's set loads the manual set when it
set pending for a channel that does not take    first finishes a window, and its first offer is
part                                            formed from it
update due while a trim load is in flight       cannot happen, the next window waits for the
                                                load to finish
freeze and convergence in one window            both interrupts are raised, and the set enters
                                                TRACK
CAL_IRQ_FREEZE_OFF and FREEZE_ON in one window  cannot happen, FROZEN changes once per window
trim clamp in several sub-ADCs in one update    one CAL_IRQ_TRIM_RANGE
CAL_WINDOWS cleared as a window completes       reads 1 afterwards
alignment restart or pair-mode change while a   window discarded, every set restarts in ACQUIRE
window is in progress                           after a pair-mode change
taking channel stops or misses a beat between   its set is dropped from the window, the other
the request and the end of its window           set finishes and updates. With no set left the
                                                window is discarded
channels of a window finish at different cycles the results are in nine cycles after the later
                                                channel's last beat at the tap. The earlier
                                                channel can no longer be dropped
channel starts running during a window          it takes part from the next request
both sets converge in one window                one CAL_IRQ_CONVERGED
HOLD set after a window's results are in        the window completes in HOLD with its offers,
                                                trim move, events and count, and its sets can
                                                shift gears, converge or become late
HOLD set and cleared while a window is          the window completes with the verdicts it had
processed                                       when its results came in. The clears of leaving
                                                HOLD follow at the end of its count cycle, and
                                                the next window is a qualifier window without
                                                the tracking gap
ENABLE cleared while a window is processed      the window is dropped with no offer, trim move,
                                                event or CAL_WINDOWS count, also when ENABLE is
                                                set again before it ends
pair-mode change while a window is processed    dropped as when ENABLE is cleared, also in HOLD.
                                                The loops restart as the results of the next
                                                window are in. Each set loads the coefficients
                                                its correction holds when it first finishes a
                                                window
ENABLE cleared while a skew update waits for    the update is withdrawn and the manual trims are
the trim controller                             loaded
trim load that only clamps codes into MIN..MAX  the next window waits 256 cycles after
or reloads a channel after a timeout            ``trim_ack`` falls, as after any load
W1C of a CONVERGED, FREEZE_ON or FREEZE_OFF     the bit stays set. The count cycle is n-1, where
bit in the count cycle of its window            n is the first cycle in which CAL_WINDOWS reads
                                                the new count, so a W1C that completes in n
                                                clears the bit
``trim_ack`` still high 16T cycles after        CAL_IRQ_TRIM_TIMEOUT once more, shown from cycle
``trim_load`` fell in cycle f                   f+16T+1 (see Trim load handshake in the
                                                interface specification)
=============================================== ================================================

Results
-------

With the present rules (squares of the adjacent window, the gear-3 trim
stop and SKEW_AVERAGE = 2) the reference model was run in closed loop on
the small build, on the large build without pair mode and in pair mode, 36
seeds per tone, each from uniform random offsets of +-32 LSB, gains of +-2%
and skews of +-2 ps, with 0.5 LSB rms noise and a -1 dBFS tone, read after
128 windows in ACQUIRE. In pair mode the tone frequency is a fraction of
the merged 9.2 GS/s rate. Under the old rules (squares window power and the
gear-3 band, SKEW_AVERAGE = 4) pair mode missed -75 dBc in 7, 12 and 17 of
36 seeds at 0.46, 0.47 and 0.48 of the merged rate (-67.3 dBc worst), and
the large build in 4 of 24 seeds at 0.48 fs (-73.4 dBc worst).

=========== ============================ ===================== ============
build       tones (fraction of the rate) worst / median (dBc)  misses
=========== ============================ ===================== ============
small       0.02, 0.2087, 0.3131, 0.46,  -81.6 / -86.3 at 0.48 0 of 180
            0.48
large       0.02, 0.2087, 0.46, 0.48     -80.0 / -84.0 at 0.48 0 of 144
pair mode   0.02, 0.2087, 0.46, 0.47,    -77.7 / -81.6 at 0.46 0 of 180
            0.48
=========== ============================ ===================== ============

Under a skew drift of 0.05 ps/ms in TRACK (the case of the tracking row
below, eight seeds at 0.2087 and 0.48 fs) the worst spur was -81.1 dBc.
``make test`` runs the large build and pair mode near 0.48 over twelve
seeds (``test_cal_model.test_large_build_spurs_over_seeds``).

The sweeps below were made with earlier rules and are kept as they were
measured.

The reference model was run in closed loop against the analog TI-ADC model
(``dv/model/cal_study.py``) on the small build. Each channel starts from
uniform random offsets of +-32 LSB, gains of +-2% and skews of +-2 ps, with
0.5 LSB rms input noise and a -1 dBFS tone (1825 LSB). Spurs at k fs/4 and
k fs/4 +- fin are read from a Blackman-Harris windowed FFT of 65,536 corrected
samples per channel, as the power within six bins of each spur against that
of the tone. The defaults of the register map were used, with
SKEW_AVERAGE = 4. These sweeps were run before the gear-3 skew band, the band
test, the mean-removed power test and the per-set states were added, and have
not been repeated over every case since. The figures measured with those
rules are given with the sections that introduced them and, for the RTL, in
the README.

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

Runs like those of the first row (17 tones, F = 1024 and 8192, three seeds,
read after 128 and 144 windows) were repeated with the band test and the
mean-removed power test in the model and without them. No window froze, and
both gave the same worst spur (-75.7 dBc) and median (-83.2 dBc).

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

Bandwidth mismatch
------------------

Each sub-ADC's front end has its own bandwidth, so its gain and phase differ
from its neighbours' by amounts that grow with frequency. The gain loop takes
out the gain at the frequencies that carry the power, and the trims take out
the delay, which is the first-order part of the phase. What is left is a gain
error that rises with frequency and a small cubic phase error. We plan to
correct the gain part with one symmetric three-tap filter per sub-ADC and a
fourth sign-sign loop. The tap itself is built. It sits in each channel's
correction and takes its coefficients by hand from the TAP registers (see Tap
in the Roselite-TIADC interface specification), while the calibration offers
the taps it loaded with the offsets and gains unchanged. The loop is not
built yet. This section gives the reference model work that must come before
it: the front-end model, the reach of the corrector, the tap's arithmetic and
the statistics.
The model is ``dv/model/bandwidth.py``.

Front-end model
~~~~~~~~~~~~~~~

The analog model takes an optional bandwidth B_k per sub-ADC. Each tone
reaches sub-ADC k through H_k(f) = 1 / (1 + j f / B_k), applied as an
amplitude and a phase at the tone's frequency, so the sampling instants stay
exact. Without bandwidths the model returns the same codes as before, and
``test_cal_model`` and ``test_cal_spurs.test_loop_bit_exact`` (small build)
passed unchanged.

A corner (B, m) gives sub-ADC k the bandwidth B (1 + u_k), with B given as
a multiple of the channel's sample rate fs. In the random pattern u_k is uniform
in +-m on a fixed seed. In the alternating pattern u_k is -m for even k and
+m for odd k, so every other sub-ADC is wide. The target corner is B = 2 fs
with m = 1%.

Ideal reach
~~~~~~~~~~~

Before any loop we asked how far one gain, one delay and one tap per sub-ADC
can go at best. For a tone at f, sub-ADC k delivers E_k(f) e^(j 2 pi f n/fs),
where E_k holds its front end, gain, delay and tap (the tap reads the
neighbours through their own front ends). The image m of the tone is the
m-th DFT coefficient of E_0 .. E_(L-1) over the 0-th. ``ideal_fit()`` finds
the coefficients that minimise the squared images over 93 frequencies from
0.02 to 0.48 fs. The taps are held at zero mean, because a common tap shapes
the channel and makes no image. The taps are then rounded to their 12-bit
codes, while the gains and delays are kept exact.

The table gives the worst image over the band. The random rows are the worst
of eight seeds. ``make test`` measures every entry
(``test_cal_bandwidth.test_ideal_reach_table``).

====== ============ ============ ============== ====================
build  corner       pattern      with tap (dBc) gain and delay (dBc)
====== ============ ============ ============== ====================
small  2 fs, 1%     alternating  -78.1          -69.0
small  2 fs, 1%     random       -81.4          -72.6
large  2 fs, 1%     alternating  -78.1          -69.0
large  2 fs, 1%     random       -83.2          -74.3
small  1.5 fs, 2%   alternating  -67.1          -58.4
small  1.5 fs, 2%   random       -70.7          -62.0
large  1.5 fs, 2%   alternating  -67.1          -58.4
large  1.5 fs, 2%   random       -72.3          -63.7
====== ============ ============ ============== ====================

In the alternating pattern the worst image is always the one near 0.48 fs.
At the target corner the best fit leaves 3.1 dB to the -75 dBc target, and
the loop's estimate and dither must fit in that margin. The fitted taps are
+-31 codes, positive on the wide sub-ADCs. At 1.5 fs and 2% no setting of the
three coefficients reaches -75 dBc. With the fitted codes applied to 0.5 LSB
rms noisy codes by the bit-exact tap, the image of a tone at 0.4787 fs stays
below -75 dBc (``test_cal_bandwidth.test_fitted_tap_on_codes``).

Tap arithmetic
~~~~~~~~~~~~~~

The tap works on the raw 12-bit samples x in sample order, ahead of the
offset and gain, so every output depends only on the coefficient set of its
own sub-ADC. In real terms it is
z[n] = g_k ((4x[n] - o_k) + s_k (4x[n-1] - 8x[n] + 4x[n+1])). The tap
coefficient s_k is a 12-bit signed code, worth code / 2^18, so it spans
+-0.0078 in steps of 3.8e-6. The bit-exact form is::

    h_k  = (g_k * s_k + 2^13) >>> 14            once per coefficient set
    d[n] = x[n-1] - 2 x[n] + x[n+1]             0 without both neighbours
    z[n] = sat16(((((4 x[n] - o_k) * g_k) << 2) + h_k * d[n] + 2^13) >>> 14)

With s_k = 0, h_k is 0 and z[n] equals the present correction exactly, for
every offset and gain. The sample is rounded once. We fold the gain into the
tap coefficient to keep the multipliers narrow. Applying g_k to the exact
sum would need a 31 x 17 product per sample, while the folded form keeps
today's 15 x 17 product and adds one 14 x 14 product (h_k by d[n]). The
price is a rounding of h_k by up to half a code once per set, so the step of
the tap follows the gain. h_k belongs to the coefficient set, so it is formed
when the set is offered and swaps with o_k and g_k at the data frame marker.
d[n] and h_k fit in 14 bits signed, and the sum before the shift in 33 bits.
For example, with unity gain and s_k = 1024 (2^-8) the output is
16 x[n] + round(d[n] / 16), so a second difference of 160 codes adds 10
output codes.

A sample takes d[n] = 0 unless both neighbours are samples of the same run.
Every beat carries a flag that is set when the beat follows the previous one
in the same run. Samples within a beat are always neighbours. Lane 0 takes
lane L-1 of the previous beat only when its own beat's flag is set, and lane
L-1 takes lane 0 of the next beat only when that beat's flag is set.
``correct_tap()`` and ``beat_links()`` follow these rules, and
``test_cal_bandwidth.test_tap_against_plain_integers`` checks them with
per-sample coefficient sets and random breaks.

Lag-2 window
~~~~~~~~~~~~

The planned window kind accumulates SUM_k and SQ_k as the adjacent window
does, and L2_k = sum u_k[n] * v_k[n], where v_k[n] is the sample two places
after y_k[n] in sample order. The window reads two samples past its end.
``lag2_stats()`` gives it in the layout of ``window_stats()``, and L2_k needs
the width of ADJ_k.

Sensitivity
~~~~~~~~~~~

We expanded every statistic around an ideal channel on the small build, with
front ends at 2 fs and the target input of seven equal tones at 0.0325,
0.0975, 0.1771, 0.2424, 0.3083, 0.3832 and 0.48 fs that add up to -1 dBFS.
Each entry is the change of a statistic of sub-ADC k per unit error of
sub-ADC k+j, for j = 0, 1, 2, 3, from central differences of the expected
values (an infinite window). SUM, ALT and PS are in LSB, and the quadratic
statistics are in units of 1e-4 of the mean power SQ. The units of error are
1 LSB of offset, 1% of gain, 1 ps of skew, 1% of bandwidth and 16 codes of
tap.

===== ========== ================== ================ ========================== ==========================
stat  offset     gain               skew             bandwidth                  tap
===== ========== ================== ================ ========================== ==========================
SUM   1 0 0 0    0 0 0 0            0 0 0 0          0 0 0 0                    0 0 0 0
ALT   0 0 0 0    0 0 0 0            0 0 0 0          0 0 0 0                    0 0 0 0
SQ    0 0 0 0    200 0 0 0          0 0 0 0          3.87 0 0 0                 -2.34 0 0 0
ADJ   0 0 0 0    4.03 4.03 0 0      22.0 -22.0 0 0   6.30 -8.58 0 0             0.557 0.557 0 0
DSQ   0 0 0 0    364 0 0 0          0 0 0 0          6.32 0 0 0                 -4.12 0 0 0
SSQ   0 0 0 0    436 0 0 0          0 0 0 0          9.17 0 0 0                 -5.25 0 0 0
PS    2 0 0 0    0 0 0 0            0 0 0 0          0 0 0 0                    0 0 0 0
L2    0 0 0 0    -0.596 0 -0.596 0  -8.75 0 8.75 0   -2.59 0 3.14 0             0.032 0 0.032 0
TILT  0 0 0 0    0 0 0 0            0 0 0 0          0.284 -0.284 0.284 -0.284  0.025 -0.025 0.025 -0.025
===== ========== ================== ================ ========================== ==========================

The quadratic statistics see no offset to first order because the input has
no DC, and ALT sees nothing away from the band centres. A bandwidth error
acts on SQ and ADJ like a small gain and skew error, which the gain and skew
loops take up. Only L2 is left for the bandwidth loop, but L2 alone carries
a skew term of 8.75 per ps against about 3 per 1% of bandwidth, and a gain
term that follows the input's lag-2 correlation.

We cancel them the way the skew rule does. With P the mean SQ_j and C the
mean L2_j of the window::

    Q_j    = 2 P * L2_j - C * (SQ_j + SQ_(j+2))
    TILT_k = (Q_(k-2) + Q_k) / (2 P)

Q_j has no first-order gain term, and the two lag-2 pairs that contain
sub-ADC k cancel its own skew. On the small build sub-ADCs k-2 and k+2 are
the same, so every first-order skew term cancels. On the large build TILT_k
keeps a term of 17.5e-4 per ps from sub-ADC k+2, and the opposite from
sub-ADC k-2. On the small build TILT_k sees only the alternating part of the
bandwidths, because sub-ADCs 0 and 2 enter every TILT_k alike. A wide
sub-ADC raises its TILT_k. With this input a positive tap raises it too, so
the tap cannot cancel the bandwidth term with the right sign.
``test_cal_bandwidth.test_tilt_cancels_gain_and_skew`` and
``test_tilt_keeps_skew_terms_on_the_large_build`` check these terms.

The tones are chosen so that none lies on another's image. A sub-ADC sees a
tone at f as its alias, L f folded into half its own rate, and a tone on
another's image has the same alias, so every loop takes the pair for a
mismatch. For example, 0.48 fs lies on the fs/2 image of 0.02 fs, and with
these two tones the present gain and skew loops drive the trims to 0 and 255
in the model (``test_cal_bandwidth.test_image_pair_misleads_the_loops``). The
multi-tone tests of this feature must use such alias-free sets, and on the
large build the aliases are 8 f folded, which rules out more sets.

Balance of the lag-2 loop
~~~~~~~~~~~~~~~~~~~~~~~~~

Sign-sign loops settle where every statistic equals its set mean, so we
solved for the gains, trims and taps at which SQ_k, the skew rule's spacings
and TILT_k are all level (``balance()``), and read the images of the tones
there. The bandwidths are the alternating pattern at the target corner, and
every input is a set of equal tones at -1 dBFS in all. The taps column gives
the tap of the wide sub-ADCs, and the narrow ones take the opposite. The
ideal tap is +31 codes. ``make test`` measures every row
(``test_cal_bandwidth.test_balance_of_the_lag2_loop``).

=========================================== ============= ========== ============= ==============
tones (fs)                                  TILT per tap  tap        with tap      without tap
                                                          (codes)    (dBc)         (dBc)
=========================================== ============= ========== ============= ==============
target set above                            +0.025        -182       -55.0         -68.9
0.1363, 0.1945, 0.23, 0.3223, 0.4546        -0.262        +46        -80.6         -70.5
0.0352, 0.1569, 0.2937, 0.3342, 0.3894,     -0.057        +122       -61.1         -71.3
0.4452, 0.4769
0.0662, 0.1397, 0.2717, 0.2885, 0.3042,     +0.311        +22        -93.6         -76.8
0.3311
=========================================== ============= ========== ============= ==============

Over 16 alias-free sets of five to seven tones drawn on a fixed seed, the tap
term of TILT_k was negative in 10, and in 7 of those the balance reached
-75 dBc (``test_cal_bandwidth.test_balance_over_random_spectra``).

The lag-2 statistic does not do the job on the target input. The sign of its
tap term changes with the spectrum, so a loop with a fixed sign runs s_k to
its clamp on some inputs. Where the sign holds, the balance can still sit
far from the ideal tap and leave larger images than no tap at all. The
reason is that once the gain and skew loops have levelled SQ_k and the
spacings, any statistic built from lags 0 to 2 differs between sub-ADCs only
through L2_k. The loop then zeroes the residual gain error weighted by
cos(4 pi f/fs) over the input spectrum. That weight is positive near DC and
fs/2 and negative near fs/4, so its balance with the tap depends on where
the tones fall. In the alternating pattern every weighting that compares
like sub-ADCs is symmetric about fs/4, while the tap's shape is not, so the
tap shows only through how the tones sit on either side of fs/4. The images
need the residual small at every tone, which a weighting that follows the
tap's own shape sin^2(pi f/fs) would give. That
shape needs the lag-1 product of a sub-ADC with itself, which no window can
form, because a sub-ADC never takes two neighbouring samples. We therefore
do not fix TILT_k as the bandwidth statistic, and the RTL should not be
started on it. The other statistics we modelled are compared under Other
statistics below.

Closed-loop prototype
~~~~~~~~~~~~~~~~~~~~~

``dv/model/bandwidth_study.py`` adds the tap and a lag-2 window to the
closed-loop study of the calibration. A lag-2 window follows every adjacent
window, and the loop steps s_k by the gear table (8, 4, 2, 1) from the sign
of n TILT_k - sum TILT_j, with the re-centering of the gain loop, a clamp of
512 codes and the spread gate below. Each channel starts from the
requirements' offsets, gains and skews and the alternating pattern at the
target corner, and the images are read after 256 windows of 1,024 samples per
sub-ADC, lag-2 windows included. The prototype takes rho1 from the lag-2
window's own samples. ``make test`` runs every row
(``test_cal_bandwidth.test_prototype_on_the_target_input``,
``test_prototype_where_the_sign_holds`` and
``test_prototype_holds_the_taps_on_one_tone``).

=================================== ============ ===================== ===============
input                               s_k step     taps of the wide      worst image
                                                 sub-ADCs (codes)      (dBc)
=================================== ============ ===================== ===============
target set, loop off                                                   -68.7
target set                          up           +496 and +512         -48.4
target set                          down         -108                  -58.1
0.1363, 0.1945, 0.23, 0.3223,       up           +44 and +47           -76.9
0.4546
one tone at 0.2475 or 0.26 fs       up           0 for 400 windows     below -89
=================================== ============ ===================== ===============

The step column gives the direction of s_k while TILT_k is above the set
mean. Up is the direction a wide sub-ADC needs when the tap term of TILT_k
is negative, and down suits the target input, where it is positive. The two
channels of the group settled on different taps in some runs, which is why
two values are given. With the spread gate held open on a single tone, the
taps walked by 20 codes or more within 400 windows.

Other statistics
~~~~~~~~~~~~~~~~

We modelled three more statistics for the tap, and a rule that estimates the
bandwidth error from TILT_k, in ``dv/model/bandwidth_rules.py``. The
statistics were first solved in expected values at the point where the gain
and skew loops settle with the taps held at a given code
(``held_tap_balance()``). The first two statistics and the estimate were then
run in the closed-loop prototype above, with the same gears, clamp,
re-centering and spread gate. As a yardstick
we also solved for the tap at which the gradient of the summed image power
with respect to s_k is level. This is where an LMS loop would settle if it
had the ideal signal to form its error. Every input below uses the
alternating pattern at the target corner on the small build unless the table
says otherwise.

The yardstick settles at +32.3 codes on the target input and leaves
-78.1 dBc, close to the ideal fit. Over the 16 random sets of the balance
study it settles between 23.3 and 39.7 codes and leaves -79.7 dBc or less
(``test_cal_bandwidth.test_lag_weightings_against_the_image_gradient`` and
``test_image_gradient_settles_near_the_fitted_tap``). The tap that the images
need therefore depends mostly on the bandwidths and little on the spectrum.
The trouble is only in measuring it blind.

**Regressor product.** The tap's own regressor is
d[n] = y[n-1] - 2 y[n] + y[n+1], and the blind form of the LMS rule compares
D_k = sum u_k[n] d[n] of every sub-ADC with the set mean, stepping s_k up
while D_k is below it. Its window would accumulate SUM_k, SQ_k and
NB_k = sum u_k[n] (y[n-1] + y[n+1]), so that D_k = NB_k - 2 SQ_k. That takes
the taper weight and two products, like the adjacent window, and one sample
before the window's start. ``regressor_stats()`` gives D_k bit-exact
(``test_cal_bandwidth.test_regressor_window_against_loops``).

The rule cannot work, because the neighbours of sub-ADC k are sub-ADCs k-1
and k+1, so in expected value D_k = ADJ_(k-1) + ADJ_k - 2 SQ_k. These are
exactly the products that the gain and skew loops level. Once they settle,
D_k is level for every tap, so the tap gets no information. In the model the
departure of D_k from the set mean stays below 1e-12 of the power for taps
of 0, +31 and -100 codes, on the small build with the alternating and random
patterns and on the large build with the random pattern
(``test_regressor_product_is_levelled_by_the_gain_and_skew_loops``). The
true gradient differs because the ideal error of sub-ADC k holds only its own
mismatch, while the products with its neighbours carry theirs as well, and in
the alternating pattern those are opposite. Driving E[(y_k - mean) d_k] to
zero is the same rule. Without the set mean, E[y_k d_k] is negative for every
input and has no zero.

**TILT_k with its sign taken from the input.** On the small build the tap
term of TILT_k (in 1e-4 per 16 codes) equals -1.22 (rho1 rho2 - (rho1 +
rho3)/2) over the target input and the 16 random sets, where rho3 is the
lag-3 correlation of the set
(``test_cal_bandwidth.test_tilt_tap_term_follows_the_input_correlations``).
The loop can therefore set its direction from the window, stepping s_k up
while TILT_k is above the set mean when rho1 rho2 - (rho1 + rho3)/2 is
positive, and down otherwise. This needs a lag-3 window as well as the lag-2
one. The direction was the same in every window of the runs below. It stops
the run to the clamp, but the loop still settles where TILT_k is level, which
is the balance given above, so the wrong taps remain. On the large build,
where TILT_k keeps skew terms, the taps ran towards the clamp.

**Mixes of lag 2 and lag 4.** Once the gain and skew loops settle, the
alternating part of the bandwidths shows only in products of sub-ADCs of the
same parity. On the small build these are the lags 0, 2 and 4, where lag 4 is
the sub-ADC with itself as in DSQ and SSQ. Their weights over the power
spectrum are cos(2 m w) with w = 2 pi f/fs, which are symmetric about fs/4,
while the tap's shape 1 - cos w is not. This is the reason behind the balance
table above. We formed V_m,k = (L_m,k - rho_m SQ_k) / P for m = 2 and 4,
where L_m,k is the lag-m product of sub-ADC k, and solved for the tap at
which cos(a) V_2,k + sin(a) V_4,k is level. Lag 2 alone (a = 0) settles at
-181.8 codes and leaves -55.0 dBc on the target input, and lag 4 alone
(a = 90 degrees) settles at +78.9 codes and leaves -68.5 dBc. On a grid of
2 degrees the target input reaches -75 dBc only for a from 100 to 110
degrees. Over 99 to 112 degrees in steps of 1 degree, no more than 11 of the
16 random sets reach it
(``test_no_fixed_mix_of_lag_2_and_lag_4_serves_every_input``). A mix whose
angle follows the input would need a rule for the angle, which we have not
found.

**Estimate of the bandwidth error.** Since the tap that the images need is
close to 31 codes per 1% of bandwidth whatever the spectrum, we can instead
read the bandwidth error from TILT_k and set the tap in proportion. To first
order, TILT_k / 4P = W u_k + T s_k, where u_k is the relative bandwidth error
of sub-ADC k and s_k its real tap. We predict both terms from the set's
correlations rho1 to rho4 (rho0 = 1). The tap term is
T = -2 (rho1 rho2 - (rho1 + rho3)/2) as above. For W we fit the gain change
per unit bandwidth of a single-pole front end at B = 2 fs,
(f/B)^2 / (1 + (f/B)^2), over 0.02 to 0.48 fs with p0 + p1 cos w + p2 cos 2w,
which gives p = (0.01983, -0.02339, 0.00519), and take::

    W       = sum over m = 0, 1, 2 of p_m ((rho_(m+2) + rho_|m-2|) / 2 - rho2 rho_m)
    V_k     = sign(W) (TILT_k / 4P - (T + W / kappa) s_k)

with kappa = 31 / 2^18 per 1% of bandwidth (0.011826 per unit). The loop steps
s_k up while V_k is above the set mean. V_k is level where s_k = kappa u_k,
which is the ideal tap. In the model rho1 comes from the adjacent window,
rho2 and P from the lag-2 window, and rho3 and rho4 from plain products of
the same samples. Hardware would need a lag-3 window kind (taper weight and
two products, like the others) and the lag-4 product, which on the small
build is the same-sub-ADC product of the qualifier window. W, T and the
division by P are set-level arithmetic once per window, but the model
divides freely, and a form without a divider and its widths have not been
worked out. No dead zone was modelled.

In expected values at the balance of the gain and skew loops, the tap term
of TILT_k / 4P matches T to 0.2% over the target input and the 16 random
sets. The bandwidth term is 0.57 to 1.22 times W, so the settled tap is off
by the same factor. Part of this comes from the three-term fit, but part
remains with the exact shape at the tone frequencies, and we have not traced
it
(``test_cal_bandwidth.test_estimate_terms_against_the_balance``).

On the target input the taps of the wide sub-ADCs settled at +32 and +40
codes and the images reached -76.9 dBc. Over the 16 random sets of the
balance study 14 reached -75 dBc
(``test_cal_bandwidth.test_estimate_over_random_spectra``). The two that
failed (-70.6 and -70.7 dBc) have |W| below 1e-3, against 1.4e-3 or more
for the others, so TILT_k hardly sees the bandwidth and the taps stayed near
zero. With the random pattern the images improved from -70.0 to -72.7 dBc
but missed the target. On the small build TILT_k sees only the alternating
part of the bandwidths, and in the second channel of that run the part at
fs/4 dominates. There no alternating tap from -40 to +40 codes does better
than -72.1 dBc at the balance of the gain and skew loops, while the fitted
taps (-12, +12, +18 and -18 codes) reach -86.7 dBc
(``test_random_pattern_needs_more_than_the_alternating_tap``). The rule also
relies on the assumed front-end shape and nominal bandwidth. It is not
defined on the large build, where TILT_k keeps skew terms and lag 4 is not a
same-sub-ADC product.

The closed-loop results are given below. Each row is one run of 256 windows
from the requirements' starting errors, and the images are read once at the
end. Readings with fresh noise of one run with the loop off spread over
more than 1 dB (``test_cal_bandwidth.test_image_reading_spread``), so
differences of about a dB are not significant. The large-build tones are
0.0891, 0.1945, 0.2914, 0.2983, 0.3955 and 0.4702 fs, because the target set
is not alias-free there. ``make test`` runs every row
(``test_cal_bandwidth.test_rule_in_closed_loop``).

=================== ======= ============ =========== ================== ==============
rule                build   pattern      tones       taps of the odd    worst image
                                                     sub-ADCs (codes)   (dBc)
=================== ======= ============ =========== ================== ==============
loop off            small   alternating  target                         -68.7
regressor product   small   alternating  target      wander             -63.4
loop off            small   random       target                         -70.0
regressor product   small   random       target      wander             -63.2
TILT_k, input sign  small   alternating  target      -108               -58.1
TILT_k, input sign  small   random       target      +72 and +36        -61.6
TILT_k, input sign  small   alternating  sign kept   +44 and +47        -76.9
loop off            large   alternating  large set                      -70.0
regressor product   large   alternating  large set   wander             -64.1
TILT_k, input sign  large   alternating  large set   wander, to 488     -44.0
estimate            small   alternating  target      +32 and +40        -76.9
estimate            small   alternating  sign kept   +32 and +34        -76.5
estimate            small   random       target      -27 and -4         -72.7
=================== ======= ============ =========== ================== ==============

The odd sub-ADCs are the wide ones in the alternating pattern, and where
two values are given the two channels of the group differ. "Wander" means
that the taps did not follow any pattern. For example, with the regressor
product on the target input one channel ended at -78, +46, +40 and -8
codes. On one tone at 0.26 fs the spread gate held every tap at zero for 400
windows with all three rules (``test_rule_holds_the_taps_on_one_tone``).

Limit of a blind statistic
~~~~~~~~~~~~~~~~~~~~~~~~~~

Take the gain error of sub-ADC k at w = 2 pi f/fs as a_k(w), its phase error
as b_k(w) and the power spectrum of the set as P(w). To first order the lag-m
product of sub-ADC k is::

    R_k(m) = sum over w of P(w) [cos(m w) (1 + a_k + a_(k+m)) + sin(m w) (b_k - b_(k+m))]

For an alternating error a_k(w) = (-1)^k a(w) the odd lags see no gain term,
and every even lag departs from the set mean by 2 (-1)^k sum P(w) a(w)
cos(m w). Because cos(m w) = cos(m (pi - w)) for even m, the spectrum and the
error enter only as P(w) a(w) + P(pi - w) a(pi - w). No second-order
statistic of the samples can tell an error at f from the same error at
fs/2 - f, and the tap that the images need can have opposite signs in the two
cases, when the input has power at both. For example, take equal tones at
0.1, 0.2 and 0.4 fs and an alternating gain error of 1e-3 on the tone at
0.1 fs, or on the one at 0.4 fs instead. Every sub-ADC departs from the set
mean alike at lags 0 to 8 in both cases, while the best tap of sub-ADC 1 is
-67 codes in the first and +87 codes in the second
(``test_cal_bandwidth.test_image_side_is_not_identifiable``).

Note that 0.4 fs is the fs/2 image of 0.1 fs on both builds, and the
alias-free test sets exclude such pairs. For an alias-free input P(pi - w) is
zero wherever P(w) is not, so the example does not explain the failures of
the statistics above on those sets. The limit there is another one. Each lag
gives one weighted sum of P(w) a(w), so the few lags that a window can form
give a few moments of the error over the spectrum, while the images need the
error at every tone. We have no alias-free example of two errors that every
lag up to 4 sees alike but that need taps of opposite sign. The model rule
does not depend on one, because it reads the error through a model of its
shape rather than from the lags alone.

Model rule
~~~~~~~~~~

The rule assumes the single-pole front end of the model, with a nominal
bandwidth B held in a register (2 fs here) and an unknown relative error u_k
per sub-ADC. With x = f/B, a sub-ADC's gain then changes by u_k c(w) and its
phase by u_k d(w), where c = x^2/(1 + x^2) and d = x/(1 + x^2). The tap adds
-2 s_k (1 - cos w) to the gain, and a delay of tau_k samples adds tau_k w to
the phase. Every mean over the spectrum that the rule needs, such as the mean
of cos(m w) c(w), is replaced by a cosine series in w fitted over 0.02 to
0.48 fs. Each mean is then a fixed row of constants times the set's
correlations rho_0 to rho_12, where rho_j = C_j / C_0 and C_j is the sum of
the set's lag-j products. ``weight_table()`` gives the rows, each a
least-squares fit of degree 12 on 240 evenly spaced frequencies. The delay's
weighting w sin(m w) has a kink at fs/2, so its series converges slowly,
which is why we fit to so high a degree. The rows depend on B and must be
loaded by software or taken from a table for each allowed B, which is not
decided yet.

From the window's products R_k(m), with P and C_m the means of R_k(0) and
R_k(m) over k, we form::

    X_k(m) = 2 P R_k(m) - C_m (R_k(0) + R_(k+m)(0))
    Y_k(m) = A_1 X_k(m) - A_m (X_k(1) + X_(k+1)(1) + ... + X_(k+m-1)(1))

where A_m is the mean of w sin(m w). X has no gain term, as in the skew rule,
and Y has no delay term either. To first order Y_m = 2 P^2 (G_m u + H_m s),
where G_m and H_m are circulant matrices over the sub-ADCs whose entries
follow from rho and the rows (``lag_terms()`` and ``skew_free()``). The lags m
are 2, 3 and 4 on the small build, where lag 4 pairs a sub-ADC with itself,
and 2 and 3 on the large build. The central differences of the expected
statistics match these terms to 1e-6
(``test_model_terms_against_the_expected_statistics``).

The taps are right when s = kappa u, with kappa = 31 codes per 1% of
bandwidth. The loop compares the measured Y with the Y predicted for that
case at the present taps::

    r_m = Y_m - 2 P^2 (G_m / kappa + H_m) s        = 2 P^2 G_m (u - s / kappa)
    N_v = sum over m of conj(g_m(v)) rhat_m(v)       v = 1 .. L/2

where rhat_m(v) is the DFT of r_m over the sub-ADCs at mode v, and g_m(v) is
the eigenvalue of G_m at that mode. The common mode is left out because a
common tap makes no image. N_v divided by the sum over m of ``|g_m(v)|^2``
is the least-squares estimate of mode v of u - s/kappa, so the sign of N_v
alone gives its direction and no divider is needed. Each mode steps on its
own, because with one gradient per sub-ADC a strong and noisy mode can set
the sign of every s_k. With c_v and e_v the signs of the real and imaginary
parts of N_v, sub-ADC k takes::

    D_k = sum over v of (c_v cos(2 pi v k/L) - e_v sin(2 pi v k/L))

and s_k steps by the present gear in the direction of the sign of D_k, with
the gears, clamp and re-centering of the other prototypes. Mode L/2 has only
a real part.

The rule is homogeneous in the window sums. If every rho_j is replaced by C_j,
each term takes a known power of C_0, and multiplying the measured side by
the matching power of C_0 leaves every sign unchanged, because C_0 > 0. The
model computes in floating point, and a bit-exact form with its roundings has
not been written.

Gate
~~~~

The gain of mode v is the root of the sum over m of ``|g_m(v)|^2``. A mode
whose gain is below 1/1024 is held (N_v is taken as zero). Single tones at 0.02, 5/24,
0.1, 0.2475, 0.26, 0.4 and 0.48 fs give at most 4.7e-4 on the small build and
2.7e-4 on the large build, while the target input and the 16 random sets give
at least 3.7e-3 and 1.6e-3 (``test_mode_gains_hold_single_tones``). The
spread gate and the window verdict stay in front of the rule.

Hardware
~~~~~~~~

The rule needs one new window kind, the bandwidth window, in place of the
lag-2 window. It holds:

* the products R_k(m) of every sub-ADC with the taper weight, at lags 0 to 4
  on the small build (SQ, ADJ, L2, a lag-3 product and the same-sub-ADC
  product) and 0 to 3 on the large build, each at the width of ADJ_k.
* the set's products C_j at the remaining lags up to 12 (8 more on the small
  build and 9 on the large one), one accumulator each. The window reads
  12 samples past its end.

Forming every product on every sample takes one multiplier per sample and
lag, and one more for the taper weight. By our count that is 56 multipliers
per channel on the small build and 112 on the large one. The set-level
products could be taken from a subset of the samples, which we have not
modelled. Once per set and window the rule needs roughly 400 multiply-adds,
of which 169 (small) or 130 (large) form the means from the rows and the
rest the terms, the predicted Y, the DFTs and the numerators. That is more
than one shared multiplier gives in the 256-cycle update, so the rule needs a
multiplier of its own or must run during the following window. With the
window sums shifted so that C_0 has 16 bits, as the lag-2 prototype does, we
expect the set-level operands to need about 18 bits. This count and the
widths were estimates. The Hardware plan below replaces them.

Results
~~~~~~~

In expected values, at the balance of the gain and skew loops with the taps
at zero, a least-squares solve of the same equations recovers u to within
2.0% of the largest error. This holds for the target input and the 16 random
sets with the alternating pattern, the target input with eight random seeds,
and the large set with the alternating pattern and eight random seeds. The
taps kappa u then leave -77.6 dBc at worst
(``test_least_squares_estimate_at_the_balance``).

The register need not match the front end closely. With front ends at
1.6 fs or 2.5 fs and the register at 2 fs, the estimate of u is off by a
factor of about 1.5 or 0.65, but the tap that the images need scales in the
same way. Over the target input and the 16 random sets the taps kappa u then
leave -73.3 dBc and -82.4 dBc at worst, against -74.2 dBc and -81.7 dBc for
the ideal fit (``test_estimate_with_the_register_off_the_true_bandwidth``).
This was not run in closed loop.

The closed-loop runs use the prototype above, 256 windows of 1,024 samples
per sub-ADC with the bandwidth windows included, from the requirements'
starting errors at 2 fs with 1% mismatch. ``make test`` runs every row
(``test_cal_bandwidth.test_model_rule_in_closed_loop``,
``test_model_rule_over_random_spectra`` and
``test_model_rule_holds_the_taps_on_one_tone``). ``RSL_LONG=1`` adds a
fourth random seed, the 16 random sets with 512 windows and the 16 random
sets of the large build.

================== ===== ============== ======================= ============== ========
input              build pattern        taps of channel 0       worst image    loop off
                                        (codes)                 (dBc)          (dBc)
================== ===== ============== ======================= ============== ========
target set         small alternating                            -77.9          -68.7
target set         small random, 1                              -75.1          -70.0
target set         small random, 2                              -73.2          -74.2
target set         small random, 3                              -74.2          -73.7
target set         small random, 4      +12, +3, +21, -35       -76.8          -72.1
16 random sets     small alternating                            -74.7 to -81.0
large set          large alternating, 1                         -75.8          -70.0
large set          large alternating, 2                         -76.2          -70.3
large set          large random, 1                              -74.6          -73.1
one tone at 0.2475 small alternating    0 for 400 windows       below -88
or 0.26 fs
================== ===== ============== ======================= ============== ========

The number after the pattern is the seed of the run. The ideal taps
kappa u_k are +26, -20, +18 and -24 codes for channel 0 of random seed 1, and
+-31 for the alternating pattern.

These runs are chaotic in the small. Each sign-sign step compares a value
with the set's total, and the prototype forms that total with ``math.fsum``,
so the readings do not depend on how the Python version adds floats (its
built-in sum became compensated in Python 3.12). With a plain sum, a few
totals round differently, a step goes the other way and the taps take
another path. The same runs then read -75.3, -77.2, -78.4 and -77.9 dBc on
the small build and -76.8, -76.0 and -78.2 dBc on the large one, so a single
reading is worth about +-3 dB. The fourth random seed, which runs only with
``RSL_LONG=1``, and the taps given come from the plain sum. The rule misses
-75 dBc on three of the seven runs (listed in ``dv/known_issues.txt``). The
hardware plan below is bit-exact and reads the same either way except where
noted.

Over the 16 random sets 13 reach -75 dBc, and sets 8,
10 and 11 read -74.7, -74.7 and -74.9 dBc. With the plain sum 14
reached it. There the first set read -74.8 dBc, with two taps of channel 1
at -16 and +12 codes, and the eleventh (0.1507, 0.26, 0.4395, 0.456 and
0.4797 fs) read -72.3 dBc, although its taps settled within 6 codes of +-31. On that set,
taps held at +-31 in the same run read -76.0 to -77.3 dBc over three readings
(``test_ideal_taps_on_the_worst_random_spectrum``), against -80.2 dBc at the
expected balance, so most of that miss comes from what the gain and skew
loops leave in closed loop. The rest is the scatter of the taps. In a fixed
channel at the balance with 0.5 LSB rms noise, one window's estimate of the
alternating mode on the target input averages -33.4 codes for sub-ADC 0,
where kappa u_0 is -31, and spreads by 14.4 codes rms over 40 windows
(``test_estimate_scatter_of_one_window``). A run has only 64 bandwidth
windows, and the taps end up to 19 codes from kappa u_k. With 512 windows the first and eleventh sets
reach -79.8 and -76.8 dBc, but the thirteenth misses with -74.5 dBc, so 15 of
16 reach the target. On the large build's own 16 random sets (alias-free for
eight sub-ADCs) 14 reach it, and the other two reach -74.3 and -74.2 dBc.
``test_model_rule_over_random_spectra`` therefore fails in all three forms
and is listed in the known issues.

Hardware plan
~~~~~~~~~~~~~

The bandwidth window reuses the three lane multipliers of the adjacent
window: the taper weight, SQ_k, and the product R_k(m) of u_k[n] with the
sample m places later. Each bandwidth window has one partner lag m, and the
window reads m samples past its end. The adjacent window stands for lag 1.
A window of any lag gives the set's correlation rho_m. The product lags
(2, 3 and 4 on the small build, 2 and 3 on the large one) also give X_k(m)
and feed a step of the taps. The other lags up to 12 are set lags and only
refresh rho_m. No multiplier is added. Each lane needs a selector for its
partner among the next 12 samples, so the engine keeps three beats past the
window's end on the small build and two on the large one.

Bandwidth windows run only once the gain and skew loops of every running set
of the group are at their last gear. From then on a bandwidth window follows
every adjacent window, so the rotation is qualifier, squares, adjacent,
bandwidth. The windows for offset, gain and skew are the same as before, and
acquisition up to the last gears does not change. In TRACK each of the four
windows waits the tracking gap, so the enables stay high at most one cycle
in I. The skew loop then updates once in four windows instead of once in
three, which slows its tracking of drift by a third. The drift test at
-72 dBc was not run with bandwidth windows.

The lag runs once through the set lags and then through a cycle in which the
product lags are followed by one set lag, taken in turn.

===== ============ ========== ========================== ==================
build product lags set lags   cycle                      cycle length
===== ============ ========== ========================== ==================
small 2, 3, 4      5 to 12    2, 3, 4, h                 32 windows
large 2, 3         4 to 12    2, 3, h                    27 windows
===== ============ ========== ========================== ==================

Here h steps through the set lags, one per turn. No numerator is formed
until every lag from 1 to 12 has a value, which is the 11th bandwidth window
on both builds.

Step rule
~~~~~~~~~

A product-lag window forms the numerator of its own lag alone. With m that
lag, it is N_v = conj(g_m(v)) rhat_m(v), where rhat_m comes from the window's
X_k(m) and the X_k(1) of the adjacent window before it. In expected value
rhat_m(v) = g_m(v) times mode v of u - s/kappa, so one lag gives the right
sign and only its noise is larger. The gate adds the squared mode gains of
every product lag as each lag's own last window found them, and holds a
mode below 1/1024 as before.

A mode that passes the gate adds N_v and ``|g_m(v)|^2`` to two sums of its
own. It steps when the summed gain reaches (1/256)^2, on the sign of the
summed numerator, and both sums then clear. The bound is about a third of
what the target input's weaker mode gives over one window of each product
lag, so a weak input sums its numerators over several windows and its step
is less noisy. The table gives the expected product-lag windows per step at
the nominal channel (``test_weak_inputs_sum_over_windows_before_a_step``).

=========================================== =============== ===============
input                                       mode 1 windows  mode 2 windows
=========================================== =============== ===============
target set                                  0.32            1.08
0.1 fs at -1 dBFS, 0.3 fs 10 dB down        7.8             7.2
0.1 fs at -1 dBFS, 0.3 fs 13 dB down        24.8            30.7
five equal tones, 0.03 to 0.19 fs           12.0            9.7
=========================================== =============== ===============

The step is offered in the count cycle of the window that follows the
bandwidth window, which is a qualifier window and makes no offer of its own.
ENABLE falling, a change of the pair mode and a stop of the set (a relock or
an ADC reset of its channel) cancel a pending step. The sums, the stored
correlations and X_k(1) clear when the loops restart. The prototype has no
ENABLE, pair mode or relock, so this is not modelled yet.

A sub-ADC whose D_k is zero holds its tap in that update, and the zero counts
as a settle event. The re-centering still runs in that update
(``test_zero_direction_holds_the_tap``).

The spread gate is still taken from each window's own samples, as in the
prototype, and the prototype forms rho_1 and X_k(1) from every adjacent
window, frozen or not. Hardware would take the gate from the stored rho_1
and rho_2, at the cost of one multiply, and skip a frozen adjacent window.
Neither has been modelled.

The loop holds its taps in pair mode, and pair mode has no bandwidth target.
There the front ends sit at 1 fs of the merged rate, and with 1% mismatch the
ideal fit with one tap per sub-ADC leaves -66.5 dBc in the alternating
pattern of the merged order and -69.5 dBc with the pattern alternating
within each channel (-58.4 and -61.4 dBc with gain and delay alone), with
taps of +-108 codes (``test_pair_mode_ideal_reach``). A pair-mode rule would
also need its own rows, kappa and windows that read the partner channel.

Bit-exact form
~~~~~~~~~~~~~~

The rest of the rule is a fixed-point form of the floating-point one
(``dv/model/bandwidth_plan.py``, ``FixedRule``). Every product is exact. A
shift written >>> drops the bits below, every other shift rounds by adding
half first, and every value below is held (saturated) to its width. The
model counts each hold, and no value was held in any run below. The signs
are read from exact products, so no division is needed. The one
normalisation is a reciprocal of the 16-bit power p.

========================= =============== ===========================================
quantity                  format          formed as
========================= =============== ===========================================
sh, p, c                  as the skew     from C_0 and C_m of the window
                          rule
q                         19 u            floor((2^34 - 1) / p), from a 128-entry
                                          seed table, two Newton steps and a
                                          correction of at most two
rho_m                     Q1.17, 19 s     (c q) >> 17
fitted rows               Q.24, 27 s      generated table
spectral means            exact           sums of row times rho, moved by row times
                                          the change of rho at each refresh
X_k(m)                    70 s            2p R_k(m) - c (SQ_k + SQ_k+m)
t_k                       27 s            X_k(m) >>> (sh + 4)
v_k                       27 s            (t_k q) >> 19
x_k(m) = L X / (2 C_0^2)  Q.26, 27 s      (v_k q L) >> 20
A_1, A_m                  Q.17, 20 s      the means
lag terms, g, h           Q.23, 27 s      products with A_1 and A_m shifted by 17
g / kappa                 Q.23, 27 s      (g times 346368) >> 12
Y, residual               Q.26, 27 s
tap DFT                   Q.4, 20 s       1/sqrt(2) as 370728 / 2^19
gate                      exact           sum of (g >>> 7)^2 against 2^12
summed gain               exact           sum of (g >>> 7)^2 against 2^16
summed numerator          exact           sum of products (g >>> 7) times residual
========================= =============== ===========================================

The rows and the seeds are written by ``bandwidth_plan.py`` into
``dv/model/bandwidth_rows.txt``, and the RTL tables must be generated from
the same functions. ``test_reciprocal_is_exact_for_every_power`` runs the
Newton steps for every p, and ``test_row_table_matches_its_generator``
checks the committed table. Note that the means are moved by row times the
change of rho rather than formed again. Because every term is exact the
result is the same, and a window costs one multiply per row instead of 12.

Operations
~~~~~~~~~~

The counts below are on the shared 20 x 27 multiplier and 84-bit adder. A
wider product is split into port-sized pieces, one issue each. The cycles
come from a list schedule of the operation graph, with one issue per unit
and cycle, a multiplier latency of 4 and an adder latency of 5. The schedule
leaves out operand selection and holds, which we expect to fit in the
pipeline registers but have not designed. ``test_plan_operation_count``
measures every entry.

===== ========================== ========== ================= =======
build window                     multiplies adder operations  cycles
===== ========================== ========== ================= =======
small adjacent (share of a set)  43         44                91
small set lag (one set)          19         24                90
small product lag (one set)      95         84                179
small product lag (both sets)    190        168               221
large adjacent (share of a set)  64         63                92
large set lag (one set)          16         23                87
large product lag (one set)      196        167               243
large product lag (both sets)    392        334               412
===== ========================== ========== ================= =======

On the small build both sets of a group finish within the 256-cycle update.
On the large build they need 412 cycles. The step is due only in the count
cycle of the following window, and the arithmetic is idle while that window
accumulates, so the rule can run on into it. The update enable is then high
for 412 cycles, within the 496 that the tracking rate allows. No arithmetic
is added, and the set-level products need no decimation, because each set
lag takes a whole window on the lane multipliers. The price is fewer steps
per run. The adjacent window's share forms x_k(1) and rho_1 from the skew
rule's X_j, so 4L of its multiplies repeat products that the skew update
already forms. We have not checked how this share fits beside the gain and
skew updates in the RTL's own schedule.

Results of the plan
~~~~~~~~~~~~~~~~~~~

The closed-loop runs use the same inputs as the Results above, with the
floating-point and the bit-exact rule of the plan side by side. The two give
the same sign in every update unless the floating-point numerator lies
within 1% of its median size from zero, which the tests check. Where no sign
differs the runs are the same, so one reading serves both, and in every run
below no sign differed. ``make test`` runs every row
(``test_plan_in_closed_loop``, ``test_plan_over_random_spectra``,
``test_plan_on_weak_inputs`` and
``test_plan_leaves_the_single_tone_target_at_128_windows``).

================== ===== ============== ============== ============== ==============
input              build pattern        every product, plan, 128      plan, 256
                                        256 windows    windows (dBc)  windows (dBc)
                                        (dBc)
================== ===== ============== ============== ============== ==============
target set         small alternating    -77.9          -67.4          -70.9
target set         small random, 1      -75.1          -72.0          -75.1
target set         small random, 2      -73.2          -72.9          -72.6
target set         small random, 3      -74.2          -72.8          -75.4
16 random sets     small alternating    13 of 16                      11 of 16
large set          large alternating, 1 -75.8          -69.5          -73.7
large set          large random, 1      -74.6          -72.6          -78.5
================== ===== ============== ============== ============== ==============

The plan's figures hold for the floating-point and the bit-exact form alike.
The two large-build runs after 256 windows read -76.2 and -77.0 dBc with the
plain sum, because the gain and skew loops of the prototype then take
another path, and the plan's taps follow them.
The 16 random sets read -82.6 to -71.4 dBc. After 128 windows the loop has
had 11 to 15 bandwidth windows, which the first pass over the set lags takes
up, so the taps have hardly moved. With ``RSL_LONG=1`` the target input reads
-70.9 dBc after 512 windows and -74.2 dBc after 1,024.

The weak inputs pass both gates. Their taps stayed within 13 codes after 256
windows, and the images compare with the loop off as follows.

========================================= ============== ==============
input                                     plan (dBc)     loop off (dBc)
========================================= ============== ==============
0.1 fs at -1 dBFS, 0.3 fs 10 dB down      -76.5          -74.6
0.1 fs at -1 dBFS, 0.3 fs 13 dB down      -73.1          -74.3
five equal tones, 0.03 to 0.19 fs         -80.9          -79.0
========================================= ============== ==============

On the single tones of the acquisition target (0.02, 5/24 and 0.48 fs, small
build, 128 windows) the taps stayed at zero and the images read -96.9,
-89.6 and -88.5 dBc, against -95.7, -91.8 and -89.0 dBc with the loop off. On
one tone at 0.2475 or 0.26 fs the spread gate stopped every bandwidth window
for 400 windows, so neither form of the rule was reached
(``test_plan_holds_the_taps_on_one_tone``).

The plan does not meet the target. One run is a poor guide, because a small
change (for example whether a D_k that cancels holds its tap) sends the taps
on another path and moves the reading by 3 dB. The table therefore gives the
target input with the alternating pattern on four seeds after 256 windows, in
floating point (``test_plan_options_on_the_target_input``, the last four rows
with ``RSL_LONG=1``).

================================== ============================== ==========
rule                               worst image, seeds 1 to 4      mean
                                   (dBc)                          (dBc)
================================== ============================== ==========
plan                               -70.9, -71.9, -72.3, -71.1     -71.5
plan, without the wait for gears   -71.3, -71.6, -70.9, -70.9     -71.2
plan, without the summed steps     -71.1, -74.3, -73.3, -72.2     -72.7
plan, without either               -71.4, -72.0, -72.0, -73.3     -72.2
every product in every window      -75.3, -77.9, -73.4, -72.3     -74.7
================================== ============================== ==========

The two changes from the design review cost little on this input. One
partner lag per window costs about 3 dB, and even the rule with every
product misses on two of the four seeds. The loss is one of information
rather than arithmetic, since the bit-exact form takes the same steps. The
rule with every product reads three product lags in each of 64 windows,
while the plan reads one lag in each of about 30 product-lag windows. The
loop therefore needs more product-lag windows than the rotation gives it,
and how to find them without taking windows from the other loops is open.

What the rule does not cover
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In closed loop the rule meets the target on the target input with the
alternating pattern (-77.9 dBc) and in four of the seven runs of Results. It
misses with random seeds 2 and 3 and on the large build's set with the random
pattern, and on 3 of the 16 random sets of the small build and 2 of the large
build's 16 (see Results). Those misses are within 0.8 dB of the target
except seed 2 (-73.2 dBc), and one reading spreads by about +-3 dB. The
following are open:

* front ends of another shape than a single pole. The rule reads u through
  c(w), so a wrong shape biases the taps.
* a bit-exact form, its widths and roundings, and the cost of the set-level
  products. The Hardware plan above gives them for one partner lag per
  window, which does not meet the target yet.
* more bandwidth windows per run, or averaging the numerators over windows,
  to cut the scatter of the taps. Neither is in the prototype.
* tones on each other's image, which mislead every loop as before.

Spread gate
~~~~~~~~~~~

With one tone the taps and the gain trade off at that one frequency, so the
loop must not move. We measure the spread of the set's spectrum as::

    sigma = rho2 - (2 rho1^2 - 1)

where rho1 = sum ADJ_j / sum SQ_j of the adjacent window and
rho2 = sum L2_j / sum SQ_j of the lag-2 window. Each ratio is taken within
its own window, so a change of power between the windows cancels. Since
cos 2x = 2 cos^2 x - 1, sigma is twice the variance of cos(2 pi f/fs) over
the spectrum, so it is zero for one tone and at most 2. The target input
gives sigma = 0.99. Single tones at 0.02, 5/24, 0.2475, 0.26 and 0.48 fs give
less than 1/256 in the bit-exact windows with 0.5 LSB rms noise
(``test_cal_bandwidth.test_spread_of_one_tone`` and
``test_spread_of_many_tones``). A threshold of 1/16 separates the two with a
wide margin. A dead zone, if one is used, must scale with the power P^2 and
never with the mean lag-2 product C, which is near zero or negative for
many inputs (for one tone at 0.26 fs it is -0.99 of the power).

Bandwidth loop
~~~~~~~~~~~~~~

This section fixes how the sequencer runs the rule of the Hardware plan. It
replaces the plan where the two differ. The rule engine (``rsl_cal_bandwidth``,
one per group) runs between windows, as the gain and skew updates do, so no
step is left pending across a window boundary.

Enable and scope
   CAL_CTRL.TAP_EN turns the loop on for the group. It is 0 after reset, so
   the calibration then behaves as in the first release. The loop never runs
   in pair mode. There the taps keep the values that the sets loaded, and
   TAP_EN is ignored. TAP_EN, CAL_GEAR_TAP and CAL_TAP_CTRL are read at each
   window start with the other quantity enables, and the processing of a
   window uses the values read at its own start, including the choice of the
   tracking gap that follows it.

Rotation
   A set is ready when it runs, is not frozen (see Freeze), is not late and
   has its gain and skew loops at gear 3 (a disabled quantity counts as at
   gear 3). The loop is due when TAP_EN is set, the group is not in pair mode
   and at least one running set that is neither frozen nor late is ready,
   while every such set is ready. When the loop is due after the updates of
   an adjacent window, the rule engine runs the adjacent window's share for
   every ready set that updated from that window, and the next window is a
   bandwidth window. The rotation is then qualifier, squares, adjacent,
   bandwidth. When the start of a bandwidth window reads TAP_EN clear, or
   HOLD has cleared since the adjacent window, the window is a qualifier
   window instead. The partner lag of each bandwidth window follows the lag
   schedule of the Hardware plan. The schedule belongs to the group and
   restarts with the rule's state. A bandwidth window that is counted
   advances it, while one that is discarded or dropped does not.

Bandwidth window
   Every ready set that finished the window, holds a passing verdict and is
   not frozen or overloaded in it gives its SQ_k and R_k(m) to the rule. A
   set whose power total (the sum of its SQ_k) is below 2^15 is skipped, as
   if it had not taken part, because the reciprocal needs a 16-bit power.
   The same holds for the adjacent share. The rule refreshes rho_m and
   the means. For a product lag with every rho_j valid and an x_k(1) from an
   adjacent share since the rule's last clear, it then applies the spread
   gate and forms the numerators as in Step rule. The spread gate uses the
   stored rho_1 and rho_2 of the set::

       sigma = rho_2 - ((2 rho_1^2 + 2^16) >> 17) + 2^17     (Q1.17)

   and the numerators are formed only when sigma > SPREAD << 9. A window
   that fails the gate leaves the summed sums and the gate parts as they
   were. The bandwidth window makes no offset, gain or skew update.

Step
   A mode whose summed gain reaches the bound gives the signs of its summed
   numerator. The direction of sub-ADC k is
   D_k = sum over modes v of sign(re_v) cos(2 pi k v / L) - sign(im_v)
   sin(2 pi k v / L). The D_k of a set sum to zero exactly, so each tap steps
   by the sign of its own D_k, which is decided exactly (for L = 8 the
   values are a + b/sqrt(2) with integers a and b). With the step of the
   present tap gear, s_k + step formed at 13 bits and the set's total at 16
   bits::

       s_k += step * sign(D_k)            for every k of the set
       if |sum s_k| >= L * step:  s_k -= step * sign(sum s_k)
       s_k held within -CLAMP to +CLAMP

   A tap that the clamp holds raises CAL_IRQ_TAP_RANGE in the window's count
   cycle. This includes a tap that was already beyond CLAMP (a manual TAP or
   a lowered CLAMP), which the clamp pulls in at once. The new taps are
   offered with the set's present offsets and gains in the window's count
   cycle, to the channel of the set, when at least one tap changed.

Gears
   The tap gear of a set starts at 0 and takes its steps from CAL_GEAR_TAP.
   Settle events count on sign(D_k) as for the other quantities, but only in
   a window that steps (a window whose modes did not reach the bound leaves
   the counters alone). The tap gear shifts under CAL_REVERSALS.SHIFT in
   ACQUIRE and in TRACK alike, because the loop may start only after the set
   has converged, and a single tone holds it for long stretches. The taps
   take no part in convergence. CAL_STATUS.GEAR_TAP follows the rule of the
   other gear fields and reads 0 in pair mode and while TAP_EN is clear.

Restarts and discards
   The rule's state (every rho_j, the means, x_k(1), the gate parts, the
   summed sums and the lag schedule) and the tap gears, settle counters and
   last nonzero signs clear where the gears restart (the results of the first window after
   ENABLE rises or after a pair-mode change), when a window start reads
   TAP_EN clear, and when HOLD clears. A bandwidth window that is discarded
   or dropped makes no step. Each set's loop starts from the taps that the
   loops load with the offsets and gains, which are the committed manual
   TAP values (see Manual and calibrated taps in the interface
   specification). A pair-mode change therefore also returns the taps to
   the manual values.

Tracking rate
   While the loop is enabled and not in pair mode, the tracking gap after an
   adjacent window that makes the loop due, and after a bandwidth window, is
   (I - 1) * (2^w + 1536) cycles instead of
   (I - 1) * (2^w + 512), because the rule engine may keep the update
   enable high for up to 1,024 cycles more in that window. The enables
   therefore stay high at most one cycle in I. Other windows keep the old
   gap, so the skew loop tracks drift as fast as before apart from the
   fourth window in the rotation.

Timing
   The rule engine runs inside the processing of a window, so ENABLE
   falling or a pair-mode change drops the window while the rule runs, as
   it does during an update, and HOLD lets it finish. After an adjacent
   window the share is started in the cycle after the update datapath
   reports the last set done, first for set 0 and then for set 1, each in
   the cycle after the engine reports the one before it done. A set that
   takes no part is passed over in one cycle. In a bandwidth window the rule
   is started for the first set that finished the window in the cycle after
   the qualifier reports done. When
   it reports done, the tap pass of the update datapath starts in the next
   cycle, and set 1 follows in the cycle after the update datapath reports
   set 0 done. Either window is counted two cycles after the last report
   of the rule engine or the update datapath, and in that count cycle the
   new taps are offered and CAL_IRQ_TAP_RANGE fires with the window's other
   events. No window is requested while the engine is busy, which matters
   only after a dropped window, since the engine finishes its run and its
   result is ignored.

   Readiness is judged with the verdicts and overload flags as they stand
   after the window's updates. After an adjacent window the set states and
   late counts are taken as the count cycle will leave them, so a set that
   becomes late in that window no longer holds the loop back, while a
   bandwidth window takes them as they stand before its own count. The clear
   of the rule that a window start makes when it reads TAP_EN clear is made
   at every such start, in the cycle before the request, unless the pair
   mode changes in that cycle and the restart clears it. The clear when HOLD
   clears is made together with the other clears of leaving HOLD, at the
   end of a count cycle when a window is processed. CAL_STATUS.GEAR_TAP
   reads 0 while the TAP_EN that the sequencer sees is clear, which is the
   committed value rather than the copy of the last window. A bandwidth
   window in which no set takes part in the rule is counted and advances the
   lag schedule.

Known limits
   The spread gate reads the stored rho_2, which only a lag-2 window
   refreshes. When the input changes from many tones to one tone just after
   a lag-2 window, the next product-lag windows can still pass the gate and
   step up to twice with old sums. A set that stops (ADC reset or relock)
   keeps its part of the rule's state, so its first product-lag window after
   it runs again can step on sums from before the stop.

Results of the loop
~~~~~~~~~~~~~~~~~~~

The loop is built as specified above, and the figures below are its
closed-loop results. The model runs use the calibration model with the loop
(``test_cal_tap_loop_model``) and the RTL runs the top-level testbench
(``test_cal_tap_loop``), and ``make test`` runs both. Both run 256 windows
of 1,024 samples per sub-ADC from ENABLE, with the requirements' starting
errors and front ends at 2 fs with 1% mismatch. The RTL runs hold the sets in ACQUIRE with
CAL_REVERSALS.CONVERGE at 255, and the model and the testbench draw their
analog noise apart, so the two differ by about 1 dB. The ideal fit of gain,
delay and one tap leaves -78.1 dBc (alternating) and -81.4 dBc (random).

===== ============ ========================= ========================= ==========
build pattern      model, loop on (off), dBc RTL, loop on (off), dBc   target
===== ============ ========================= ========================= ==========
small alternating  -72.8 (-68.7)             -71.3 (-68.8)             -75 dBc
small random, 1    -74.3 (-70.0)             -76.1                     -75 dBc
small random, 2    -77.4 (-74.2)                                       -75 dBc
small random, 3    -76.6 (-73.7)                                       -75 dBc
large alternating  -75.6 (-70.0)             -73.7 (-70.5)             -75 dBc
large random, 1    -78.5 (-73.1)             -76.7                     -75 dBc
large random, 2    -76.9 (-70.7)                                       -75 dBc
large random, 3    -76.8 (-71.1)                                       -75 dBc
===== ============ ========================= ========================= ==========

The RTL's large-build runs and the loop-off runs of the multi-tone input run
only with ``RSL_LONG=1``, which ``make test TEST_ARGS=--long`` sets. The
loop becomes due at about window 69, once the gain and skew loops reach
gear 3, so a run has only 43 to 47 bandwidth windows and the taps are
still moving at window 256 (gears 1 and 2). The multi-tone target is therefore missed with the alternating pattern on both
builds. The RTL figures of the small build come from the sources with the rule engine's pipeline stages, which move each
bandwidth window's steps by a few cycles against the data, and the large-build figures from the sources before them
(not run again). These are the third
and fourth attempts at the target after the two of the plan, and the misses
are listed in ``dv/known_issues.txt``.

The other targets hold. Single tones at 0.02, 5/24 and 0.48 fs with the loop
on leave every spur at -84.9, -81.0 and -84.5 dBc after 128 windows in the
RTL (model -83.4, -85.6 and -85.4 dBc), and the taps stay at zero. One tone
at 0.2475 or 0.26 fs reaches TRACK with the loop on. The tests then allow
each tap to move by at most two steps of gear 3 over 1,000 TRACK windows in
the model and over 8 in the RTL (64 with ``RSL_LONG=1``), and both pass
(``test_cal_tap_loop_model.test_one_tone_in_track_holds_the_taps`` and
``test_cal_tap_loop.test_one_tone_holds_the_taps_in_track``). With the
loop on in TRACK on the target input, the
sequencer's five enables are high 3.82% of the cycles (one in 16 is 6.25%).
That count leaves out the rule engine's own arithmetic, whose busy time the
sequencer's checker bounds at 1,024 cycles per window. The skew-drift target
(-72 dBc under a slow programmed drift) was not run with the loop on. On the
target input the sets reach TRACK at window 164 with the loop and at 134
without it in the model. The rule engine takes 182 and 236 cycles for the
front half of a product-lag window for both sets, and 550 and 776 cycles with
the back half, on the small and large build (``dv/unit/bandwidth``).
