Amlune-EQ interface specification
=================================

Amlune-EQ is the receive DSP of one 100BASE-TX port. It takes one 8-bit ADC
sample per symbol, steers the programmable gain amplifier (PGA) and the phase
interpolator (PI) of the analog front end, and delivers one ternary decision and
its MLT-3 decoded bit per symbol at a fixed latency. Software reaches it through
an APB4 slave on the same clock. This document states what you see at the ports
and registers, with enough detail to verify the block from it.

Clock
-----

The block has one clock, ``clk``, at the 125 MBd symbol rate. It is the recovered
symbol clock. The analog front end rotates its 125 MHz reference with the PI,
which the block steers through ``pi_code``, and the ADC samples on the same
rising edge. Every cycle therefore carries exactly one far-end symbol, and a
far-end frequency offset shows up as a steady ramp of ``pi_code`` (200 ppm is
0.0256 codes per symbol). There is no second clock and no clock crossing.

``pi_code`` has 128 steps per symbol, so one step moves the sampling edge by
62.5 ps. Raising ``pi_code`` by one code delays the next rising edge by 62.5 ps,
and lowering it advances the edge by the same amount. The code wraps modulo 128.
Because a code change stretches or shortens one clock period, ``pi_code``
changes by at most one code (modulo 128) from one cycle to the next in every
mode, reset included. The timing constraints add 62.5 ps to the setup
uncertainty of the 8 ns clock for this reason.

Ports
-----

All outputs except ``mse`` are driven by registers, and ``mse`` comes from a
register through the rounding logic. All inputs are sampled on the rising edge
of ``clk``.

==============  =====  =====  ========================================================
Port            Width  Dir    Description
==============  =====  =====  ========================================================
``clk``         1      in     Recovered symbol clock, 125 MHz
``rst_n``       1      in     Synchronous reset, active low
``adc_data``    8      in     ADC sample, two's complement, one per cycle
``pga_gain``    5      out    PGA gain code, gain in dB = code - 12
``pi_code``     7      out    PI phase code, 62.5 ps per code
``dec_valid``   1      out    ``dec_symbol`` and ``dec_bit`` carry a valid decision
``dec_symbol``  2      out    Ternary decision, two's complement (+1 = 01, 0 = 00, -1 = 11)
``dec_bit``     1      out    MLT-3 decoded bit, 1 when the symbol differs from the previous one
``lock``        1      out    Decision-directed lock, high exactly in the TRACK state
``mse``         16     out    Slicer MSE estimate, see Number formats
``tone0_freq``  24     out    Frequency word of tone cell 0
``tone0_lock``  1      out    Tone cell 0 reports lock
``tone1_freq``  24     out    Frequency word of tone cell 1
``tone1_lock``  1      out    Tone cell 1 reports lock
``irq``         1      out    OR of the enabled interrupt status bits
``paddr``       12     in     APB byte address, bits 1:0 ignored
``psel``        1      in     APB select
``penable``     1      in     APB enable
``pwrite``      1      in     APB write
``pwdata``      32     in     APB write data
``pstrb``       4      in     APB byte strobes
``pprot``       3      in     APB protection, accepted and ignored
``prdata``      32     out    APB read data
``pready``      1      out    APB ready, low in reset, high otherwise
``pslverr``     1      out    APB error response
==============  =====  =====  ========================================================

``dec_symbol`` never takes the value 10. The tone ports change only when the
cells run (see Tone cells).

Number formats
--------------

A format sI.F is a two's complement number with I integer bits besides the sign
and F fractional bits. UI.F is unsigned. Values are in units of the ADC full
scale, so the ADC code c stands for c/128.

==================  =====  =======  ===================================================
Quantity            Bits   Format   Notes
==================  =====  =======  ===================================================
ADC sample          8      s0.7     code c is c/128
Conditioned sample  12     s2.9     front-end output x(n), the ADC code enters as c·4
FFE coefficient     14     s2.11
Equalized value     14     s3.10    FFE output, canceller output v(n), slicer input y(n),
                                    error e(n), tone estimates
DFE coefficient     12     s1.10
Level A             13     U3.10    amplitude of the +1 symbol at the slicer
MSE                 16     U-2.18   ``mse`` = E[e²]/A² · 2^18, saturating at 0xFFFF
Beta                10     U1.9     timing detector bias factor
Tone frequency      24     U0.24    cycles per symbol, 7.45 Hz per LSB at 125 MBd
Tone weight         16     s3.12    each of the real and imaginary parts
Tone power          16     U4.12    \|w\|², the scale of the tone thresholds
==================  =====  =======  ===================================================

Every narrowing saturates to the largest magnitude of the target format and
sets the matching sticky bit of ``SAT_FLAGS``. The MSE estimate is the one
exception: it saturates at 0xFFFF without a flag, because it starts there. Nothing wraps, except the PI code
and the tone phase accumulators, which are angles.

Latency
-------

Cycle i is the clock period that follows rising edge i. The value on
``adc_data`` in cycle i is captured at the end of cycle i. The decision for the
symbol whose main sample is that value appears on ``dec_valid``,
``dec_symbol`` and ``dec_bit`` in cycle i + L, with

    L = 12 cycles.

The main sample of a symbol is the one that the FFE cursor tap (tap 3)
multiplies. L holds in every state, gear, pruning state and tone cell state,
because none of them adds or removes a register on the path. It splits as
follows, which is informative only: front end 4, FFE look-ahead of the three
precursor taps 3, FFE 2, canceller stage 1, slicer and output register 2.

Inside the block, the decision, its error and its erasure flag reach every
adaptive loop one cycle later (cycle i + 13).

Analog front-end models
-----------------------

The testbench implements these models, and the block is designed for them.

PGA
    Gain in dB = ``pga_gain`` - 12, so codes 0 to 31 span -12 dB to +19 dB in
    1 dB steps. A code that appears on ``pga_gain`` in cycle k applies to the
    ADC samples presented in cycle k + 4 and later (PGA latency 4 cycles).

ADC
    ``adc_data`` = clamp(round(128 · v), -128, 127), where v is the PGA output
    in full-scale units. The value presented in cycle i is the sample taken at
    rising edge i. The codes 127 and -128 count as clipped.

PI and clock
    Rising edge i + 1 comes 8 ns after edge i, plus the signed change of
    ``pi_code`` between the two edges (modulo 128, in -64 to 63) times 62.5 ps.
    A simulator can keep a uniform 8 ns clock and carry the physical edge times
    as real numbers, because the block has a single clock.

Line
    The far-end transmitter sends MLT-3 levels -1, 0 and +1 (normalized line
    amplitude 1) at 125 MBd with an offset of up to ±200 ppm and an amplitude
    tolerance of ±5 %. The line transformer is a first-order high-pass with a
    corner between 50 kHz and 200 kHz (100 kHz nominal, 200 kHz is the worst
    corner). The longest
    run of one level that a frame can hold is 1,024 symbols.

Operating conditions
--------------------

The block is built for the line of Analog front-end models and for the
conditions below, and the targets of the requirements hold within them.
Outside them the block recovers by itself. Its decisions are right again
within the number of symbols given here, or the MSE alarm retrains the link
when the alarm count reaches ``ALARM_DWELL`` (see Operating states). After
such a retrain the link locks again within the 250,000 symbols of the startup
budget (see Startup schedule), every decision is right from lock on, and no
second retrain follows.

Far-end amplitude in TRACK
    The level, the DFE taps and the mean level error of the BLW estimator
    follow a change of the far-end amplitude. The decisions stay right if the
    eye is still open by 4.3 times the RMS slicer error σ_e (an error rate of
    1e-5) before any loop has followed. For a change by the factor r, with D
    the sum of the DFE tap magnitudes and A the level, that holds while

        \|1 - r\| · D + max(1 - r, 0) · A  <=  A/2 - 4.3 · σ_e

    The MMSE solutions that ``make gen-check`` regenerates give these limits
    with the standard line noise:

    =====  =====  ========  =======  ========
    Cable  D / A  MSE       Falling  Rising
    =====  =====  ========  =======  ========
    1 m    0.05   -34.7 dB  -4.5 dB  +20.1 dB
    10 m   0.19   -33.9 dB  -3.7 dB  +10.1 dB
    50 m   0.80   -29.5 dB  -1.9 dB  +3.2 dB
    100 m  1.59   -23.9 dB  -0.8 dB  +1.2 dB
    =====  =====  ========  =======  ========

    A larger change makes decisions wrong until the DFE taps have followed it.
    Each tap takes one update in 10 symbols, half of them on a decision of 0,
    so the taps follow at the tracking step with a time constant of
    10 · 2^(``MU_DFE.TRACK`` + 1) symbols (163,840 with the reset value), and
    the decisions are right again within three time constants (491,520
    symbols), unless the MSE alarm retrains the link first. The re-adapt parts
    of the prune policy, at the acquisition step, shorten this.

Tone frequency
    A cell acquires a tone between half a bin and 63.5 bins (0.49 MHz to
    62.0 MHz), where the scan hands over a word within half a bin of the tone
    (see Tone acquisition). A tone from 62.0 MHz to half the symbol rate is
    handed over, if at all, as the top bin or a bin far from it. A pull-in
    from the top bin can reach it, but no cell is sure to cancel it. The
    decisions that it makes wrong are right again within the 40,000 symbols of
    the interference target, or the MSE alarm retrains the link, which then
    locks again with the tone present.

Crossing tones
    The crossing gear holds two crossing tones at relative sweeps of 20 kHz/ms
    and more (see Crossing gear). The tests cover relative sweeps of 20, 40
    and 200 kHz/ms on the 10 m cable, and 5 kHz/ms below that range. At
    5 kHz/ms a coast lasts about 1.5 million symbols, and the error of the
    measured slopes can carry the words off their tones over it. Such a
    crossing can cost a few decisions inside the crossing window or leave a
    tone a little short of 25 dB near it. From the end of the crossing window
    both tones are suppressed by 25 dB again and every decision is right,
    with no retrain.

Recovered clock under tones
    While the cells acquire tones within the interference target, the
    recovered clock does not slip by a symbol, because the tracking gear of
    the timing detector skips the symbols that an uncancelled tone makes
    wrong (see Timing recovery). A tone that no cell takes, such as one from
    62.0 MHz to half the symbol rate or one present with ``CTRL.ACQ_EN`` at
    0, can still carry the sampling phase a whole symbol within 40,000
    symbols, which drops or doubles one symbol and moves the receive timing
    against the far end by a symbol.

Operating states
----------------

The sequencer has six states. ``STATUS.STATE`` shows the state with the codes
given here.

======  ========  ===================================================================
Code    State     Behaviour
======  ========  ===================================================================
0       IDLE      Waits for signal detect. Decisions invalid, tone cells free.
1       AGC       The AGC steps at full rate. Equalizer and timing idle.
2       BLIND     Preset for the cable class loaded, timing in its acquisition gear,
                  equalizer, level and BLW adapt in the acquisition gear at every
                  symbol on the slicer's own decisions.
3       TRAIN     Decision-directed, acquisition gear, ``dec_valid`` high.
4       TRACK     ``lock`` high, tracking gear. After the settle dwell the prune
                  policy runs, and the tracking decimation applies once it ends.
5       MANUAL    Software-loaded taps and level, no equalizer adaptation. Timing in
                  its acquisition gear (``STATUS.GEAR`` 0) and AGC run.
                  ``dec_valid`` high.
======  ========  ===================================================================

``dec_valid`` is high for the symbols decided while the state is TRAIN, TRACK
or MANUAL. The delay from a state change to the first symbol with the new
``dec_valid`` is the same for every transition. ``dec_symbol`` and ``dec_bit``
show the slicer output even while ``dec_valid`` is low.

Transitions:

===================  ================================================================
From, to             Condition
===================  ================================================================
any, IDLE            ``CTRL.ENABLE`` is 0, a software restart, or signal loss. The
                     adaptive state is re-initialized, the configuration is kept.
IDLE, AGC            Signal detect and ``CTRL.ENABLE``. After a signal loss by the
                     activity check or a failed round, signal detect must also have
                     held for ``LOSS_HOLDOFF`` symbols.
AGC, BLIND           The AGC has settled and ``CTRL.MANUAL`` is 0. The preset of the
                     cable class is loaded and the timing hold starts.
AGC, MANUAL          The AGC has settled and ``CTRL.MANUAL`` is 1.
BLIND, TRAIN         MSE below ``MSE_HANDOVER`` for ``HANDOVER_DWELL`` symbols, and the
                     last complete activity window good.
BLIND, BLIND         ``BLIND_TIMEOUT`` symbols without handover: the next class
                     (modulo 4) is loaded and the timing hold starts.
BLIND, AGC           All four classes of the round have timed out, and the last
                     complete activity window is good.
BLIND, IDLE          All four classes of the round have timed out, and the last
                     complete activity window is bad. This is signal loss.
TRAIN, TRACK         MSE below ``MSE_LOCK`` for ``LOCK_DWELL`` symbols, and the last
                     complete activity window good. The timing hold starts.
TRACK, BLIND         Retrain: the alarm count reaches ``ALARM_DWELL``. All taps are
                     unpruned, decimation returns to 1, the preset is loaded and
                     the timing hold starts.
MANUAL, IDLE         ``CTRL.MANUAL`` cleared.
===================  ================================================================

A dwell counts consecutive symbols for which the condition holds, and the
transition is taken at the end of the Nth such symbol. A dwell or timeout of 0
acts as 1. The counters restart on every state entry and every preset load.
``lock`` and the state events change in the first cycle of the new state. A
retrain takes its class from the current gain code and starts a new round of
four classes. The cable
class is 0 when the settled gain code is below ``PRESET_CLASS.GAIN1``, 1 below
``GAIN2``, 2 below ``GAIN3`` and 3 otherwise, unless ``PRESET_CLASS.FORCE``
selects ``PRESET_CLASS.CLASS``.

The retrain uses an alarm count in place of a plain dwell. The count starts
with the first symbol of TRACK whose MSE is above ``MSE_ALARM`` and then
counts every symbol, whatever its MSE. It returns to 0 at the end of the
``ALARM_RELEASE``-th consecutive symbol with the MSE at or below
``MSE_ALARM``, which is not counted, and on every state entry and preset
load. The retrain is taken at the end of the symbol that brings the count to
``ALARM_DWELL``. In both registers a value of 0 acts as 1, and an
``ALARM_RELEASE`` of 1 makes the count a plain dwell. A retrain therefore
comes at most ``ALARM_DWELL`` symbols after the MSE first rises above
``MSE_ALARM`` in TRACK, unless the MSE stays at or below it for
``ALARM_RELEASE`` consecutive symbols in between.

The release lets short dips of the MSE pass, because a link can be broken
while its MSE falls below the alarm for a while. A cable swapped for a much
shorter one in TRACK leaves the timing detector with the bias of the old
preset and no lock point, so the loop turns the phase. The turn builds up to
the full slew of the limiter, a whole symbol every 128 · ``TR_LIMIT.INTERVAL``
symbols (2,048 with the reset value). About 8 % of the decisions are then wrong, the
MSE averages just above ``MSE_ALARM``, and it dips below for up to about
2,500 symbols whenever the phase passes the good region. The reset value of
``ALARM_RELEASE`` is twice that turn, and a link that has cancelled a new
radio or recovered in any other way stays below the alarm long enough to
clear the count.

FFE, DFE and level updates run in BLIND, TRAIN and TRACK, and stop while
``CTRL.FREEZE`` is 1, while a long run is reported (see Run detector), and
while a tone cell's pull-in freezes them (see Tone cells). The timing hold starts on
every preset load, on entry into TRACK and on every prune step that powers a tap
down.

The sequencer also checks that the decisions look like a live MLT-3 line,
because a dead cable that still picks up tones can give a good MSE. Cancelled
tones leave decisions of 0 only, and uncancelled tones mostly give outer
decisions in an order that MLT-3 never produces. The DFE checks the order of the decisions
on the broadcast. A decision is an order violation when it is +1 or -1 and
either the previous decision is the opposite level, or the previous decision
is 0 and the last nonzero decision before it is the same level. The previous
and the last nonzero decision are forgotten whenever the broadcast is not
valid, so the first outer decision after that is never a violation. A run
held at any level, 0 included, has no violation.

The valid symbols of the broadcast are counted in back-to-back windows of
``ACTIVITY.DWELL`` symbols, which restart in IDLE and AGC. A window is good
when it holds at least ``ACTIVITY.MINIMUM`` and at most ``ACTIVITY_MAX``
decisions of +1 or -1 and at most ``ORDER_LIMIT`` order violations, and bad
otherwise. The maximum rejects a stream of outer decisions only, which the
equalizer and the BLW estimate can make of tones alone (a DC offset that holds
every decision at one level), while a frame with the longest run at +1 or -1
still leaves about a quarter of the window at 0. The reset window of 2,048
symbols is twice the longest run of one level, so a run of 0 leaves at least
half of every window to the normal share of outer decisions (about one half).
BLIND to TRAIN and TRAIN to TRACK need the last complete window to be good.

The bad windows since the last good one are added up in symbols. When that sum
reaches ``LOSS_DWELL`` at the end of a bad window in TRAIN, TRACK or MANUAL,
that is signal loss. A good window restarts the sum at 0, and so do IDLE and
AGC. With a window W = ``ACTIVITY.DWELL`` and a dwell D = ``LOSS_DWELL``
(both 0 act as 1), signal loss therefore comes at most
W · (1 + ceil(D / W)) + 16 symbols after the far end stops in TRAIN, TRACK or
MANUAL while tones keep signal detect up, which is 83,984 symbols with the
reset values. Cancelled tones on a dead cable are caught this way.

The reset value of ``LOSS_DWELL`` (81,920 symbols) is longer than the
acquisition of two tones (40,000 symbols), because a radio keyed next to a
live link makes about a quarter of the decisions wrong until its cell locks.
It is also longer than ``ALARM_DWELL`` plus the rise of the MSE estimate,
because heavy noise on a live link breaks the order as often as uncancelled
tones do, and such a link must retrain rather than drop. Note that the equalizer can adapt to uncancelled tones until
their sliced waveform keeps the MLT-3 order (a slow sinusoid passes through 0
between its outer levels), so the order check alone does not always catch them
in TRACK. Such a dead cable leaves TRACK by the retrain instead, within
``ALARM_DWELL`` symbols of the MSE estimate rising above ``MSE_ALARM``.

A round is the run of up to four classes in BLIND that starts on entry from AGC
or at a retrain. Tones alone never hand over, because the cells cancel them
(decisions of 0 only), or the preset's decisions break the order, or the MSE
stays above ``MSE_HANDOVER``. When the fourth class times out and the last
complete activity window is bad, the round has failed on a line without MLT-3
signal, and that is signal loss. A live line whose MSE misses the handover
threshold still gives good windows, so its round returns to AGC as before.
Every round ends within 4 · ``BLIND_TIMEOUT`` symbols, so a dead cable with
uncancelled tones gives signal loss at most
``ALARM_DWELL`` + 4 · ``BLIND_TIMEOUT`` + 1 symbols after the MSE estimate
rises above ``MSE_ALARM`` in TRACK, which is 262,145 symbols with the reset
values. From IDLE, tones alone give signal loss at the end of the first round,
at most 4 · ``BLIND_TIMEOUT`` symbols after AGC has settled (196,608 symbols).
A live line reaches TRAIN within its first round (see Startup schedule), so
the rule never drops a line that meets the startup target.

Signal detect stays high on the tones, so IDLE would start the next round at
once. After a signal loss by the activity check or a failed round, IDLE
therefore enters AGC only once signal detect has held for ``LOSS_HOLDOFF``
consecutive symbols (reset value 65,536, a value of 0 acts as 1). A drop of
signal detect, a software restart or ``CTRL.ENABLE`` at 0 ends the wait, so
a new cable plugged in starts at once. With tones alone, the sequencer
therefore repeats IDLE, AGC and one round, and raises ``SIGNAL_LOST`` at the
end of each round, at most every 65,536 + 6,002 + 196,608 = 268,146 symbols
with the reset values. A far end that starts while tones alone hold signal
detect gives no new signal detect, so the startup target does not apply to it.
It may meet the end of a round and the hold-off before a new round starts, and
``lock`` then follows at most 196,608 + 65,536 + 210,802 = 472,946 symbols after
it starts, with the reset values.

The update strobe marks the symbols on which coefficients may update. It comes
on every symbol outside TRACK, during the first ``SETTLE_DWELL`` symbols of
TRACK and while the prune policy runs. After that it comes on one symbol in
``DECIM.DECIM`` (a value of 0 acts as 1): the symbols after the settle dwell
are counted from 0, and the strobe comes on those whose count is a multiple of
``DECIM.DECIM``. With ``CTRL.PRUNE_EN`` at 0 the decimation applies from the
end of the settle dwell. The symbols of TRACK are counted from its entry,
so a ``SETTLE_DWELL`` written in TRACK is compared with that count. A value
below it keeps the decimation, and a larger value brings the strobe back on
every symbol until TRACK reaches it. The sequencer counts the symbols of a
state only in BLIND and TRACK, and holds the count in the other states.

Every coefficient write that a strobe causes lands in one clock cycle. If the
decision broadcast brings the strobe symbol in cycle T, the FFE tap, the DFE
tap, the level and the slow-gear BLW estimate are written at the end of cycle
T + 2 (see FFE adaptation, DFE and level adaptation and Front end). In TRACK
after the policy has ended, the coefficient registers of the equalizer path
are therefore enabled in at most one cycle in ``DECIM.DECIM``.

The equalizer gear selects the step sizes of the FFE, DFE and level. It is the
acquisition gear outside TRACK and in the re-adapt parts of the prune policy,
and the tracking gear elsewhere in TRACK. ``STATUS.GEAR`` shows the gear of
the timing loop, which the prune policy does not change.

Startup schedule
~~~~~~~~~~~~~~~~

From signal detect, the AGC steps at most 19 times from its reset code and then
needs ``AGC_WINDOW.SETTLE`` windows without a step, at most 23 windows of 256
symbols and six samples after each step (6,002 symbols) with the reset values.
Each class then gets up to ``BLIND_TIMEOUT`` symbols of BLIND, and TRAIN takes at least ``LOCK_DWELL``
symbols. The class of the settled gain code is tried first. In the worst case
the fourth class hands over at the end of its timeout, which gives
6,002 + 4 · 49,152 + 8,192 = 210,802 symbols from signal detect to ``lock``
with the reset values, against the budget of 250,000 symbols. The remaining
39,198 symbols cover TRAIN beyond its dwell. After the fourth class the
sequencer returns to AGC for a new round, or to IDLE when the last activity
window is bad.

Settled link
~~~~~~~~~~~~

Once the prune policy has ended, the sampling phase and the slicer MSE of a
link on the line of Analog front-end models stay within the tolerances below.
They hold for the channel that the timing detector and the equalizer see: the
cable through the transformer high-pass, less the droop of the symbols 15 or
more before the sample, which the BLW estimate predicts from their decisions
(see Baseline wander correction). With the five thresholds of the reset values
the policy has ended at the latest ``SETTLE_DWELL`` + 2^``AVERAGE`` + 5 ·
(``READAPT`` + ``SETTLE`` + 2^``AVERAGE`` + ``TR_HOLD.LENGTH`` + 2) + ``READAPT``
+ ``SETTLE`` symbols after the entry into TRACK (180,374), unless a pause
restarts a window of the policy. The 2 are the cycle of the step and the cycle
in which its timing hold starts.

Phase
    The mean sampling phase over a window of N symbols lies within 3σ of the
    stable zero of the detector S-curve E[z](τ) for the preset's beta, with

        σ² = σz² / K² · min(2 · B, 1 / N),   B = Kp / 4 + Ki / (4 · Kp)

    where K is the slope of the S-curve at the zero and σz the standard
    deviation of z there, both in full-scale units at the ADC, and
    Kp = 2^(6 - ``KP_TRACK``) · K and Ki = 2^(3 - ``KI_TRACK``) · K are the
    gains of the tracking loop per symbol. The loop passes the detector noise
    to the phase within its noise bandwidth B. With the reset values and the
    line noise of 0.0155, 3σ over 10,000 symbols is 1.1 to 1.3 codes on 1 m to
    10 m, 1.5 codes on 50 m and 3.3 codes on 100 m.

MSE
    The slicer MSE over the window, normalized to A², is at most

        (J(τ) · (1 + M) + Q) · (1 + 3 · sqrt(2 / N)) + ``PRUNE_GUARD.GUARD`` · 2^-18

    J(τ) is the MMSE bound of the 16/10-tap FFE/DFE at the settled phase τ,
    with the line noise and the ADC quantization at the settled gain code.
    M = (2^-``MU_FFE.TRACK`` · 15 · Px + 2^-``MU_DFE.TRACK`` · 10 / 2 +
    2^-``MU_LEVEL.TRACK`` / 2) / 2 is the excess of the LMS loops at the tracking
    step, where Px is the power of the conditioned sample. Q = (15 · Px ·
    2^-22 / 3 + 16 · 2^-20 / 12 + 5 · 2^-20 / 3 + 2^-20 / 6) / A² is the
    resolution of the FFE coefficients, the products, the DFE taps and the
    level. The factor covers the spread of a mean of N squared errors, and the
    guard the taps that the policy has powered down.

Front end
---------

Offset removal subtracts a slow running mean of the samples. It is frozen in
IDLE and while the BLW estimator runs in its fast gear.

The AGC works on windows of 2^``AGC_WINDOW.WINDOW`` symbols. At the end of a
window it compares the mean of \|``adc_data``\| with ``AGC_TARGET`` and counts
the clipped samples. The mean is the window's sum shifted right by
``AGC_WINDOW.WINDOW``, so it is truncated to whole codes, against ``AGC_TARGET``
and in signal detect alike. In the AGC state it steps ``pga_gain`` by one code
per window: down when the clip count exceeds ``AGC_CLIP.LIMIT`` or the mean
exceeds the target by more than ``AGC_DEADBAND.ACQ``, up when the mean is below
the target by more than ``AGC_DEADBAND.ACQ``. Windows run back to back, and the
first one starts with the value on ``adc_data`` in the last cycle of reset,
which the edge that ends reset captures. A new ``AGC_WINDOW.WINDOW`` takes
effect from the next window, so the window in progress ends at its old size. The
decision on a window changes ``pga_gain`` three cycles after the window's last
sample was on ``adc_data``. After a step, the next window starts with the first
sample taken at the new gain, so the six samples in between are left out. The
AGC has settled after ``AGC_WINDOW.SETTLE`` consecutive windows without a step.
A step that would pass code 0 or 31 is not taken and raises the ``AGC_LIMIT``
interrupt.

The clip count leaves out a clipped sample whose symbol the decision
broadcast marks valid and erased. Because that mark comes 13 cycles after the
sample was on ``adc_data``, each window counts the clips of the samples 12
positions before its own, which is the same number of samples. Samples that
no window contains (the six after a step, the reset value of the input
register) and samples taken before the last step are never counted, so the
first window after a step counts 12 samples fewer.

From the first entry into TRACK or MANUAL until the next IDLE or AGC state, the
AGC is in tracking behaviour. It steps only down on a clip count above the
limit, or when the slicer level referred to the ADC leaves a band of
±``AGC_DEADBAND.TRACK``/64 around its value at entry. Each such step is undone
by a digital gain at a fixed front-end stage, applied from exactly the first
sample taken at the new gain, so the equalizer and every loop downstream see no
step. A step that would take ``pga_gain`` more than 8 codes away from its
value at the entry into tracking behaviour is not taken and raises the
``AGC_LIMIT`` interrupt. Outside tracking behaviour, and with ``CTRL.AGC_EN`` at
0 in any state,
the AGC holds its code.

Signal detect refers the window's mean magnitude to the line by the gain code,
so that a raised gain cannot fake a signal. It asserts at the end of the first
window in which mean · 256 · 10^(-(``pga_gain`` - 12)/20) is at least
``SD_THRESHOLD``, and deasserts once consecutive windows below the threshold
span at least ``SD_DWELL`` symbols. A run held at 0 for the longest run of
1,024 symbols can make up to five windows of 256 symbols read low, because the
windows at its edges are only partly filled, so the reset value of 2,048
symbols is longer than those 1,280. Signal loss is the deassertion in any state
other than IDLE.

Baseline wander correction
~~~~~~~~~~~~~~~~~~~~~~~~~~

The line transformer removes the low-pass part of the line signal at its
corner, so the wander that it leaves on a sample is the decisions' low-pass at
the corner times the DC gain from the line to the ADC. The BLW estimator
predicts it from the decisions instead of integrating the error, because an
error-driven loop fast enough for a long run at the 200 kHz corner would also
cancel a tone near 0.7 MHz. The estimate

    b = t - g · s

is subtracted from the sample at the second register stage of the front end,
ahead of the gain compensation. s is a first-order low-pass of the decisions
at the corner that ``BLW_CORNER`` sets, g is an adaptive gain and t an adaptive
trim. A positive error means that the sample was too high, so b grows. The
prediction g · s is formed only in TRAIN and TRACK, and b = t in every other
state. In BLIND the decisions come from a preset that does not fit the channel
yet, and a prediction from wrong decisions would feed back on them.

The estimator runs while the state is BLIND, TRAIN or TRACK and ``CTRL.BLW_EN``
is 1. Otherwise s, g, t and M hold and b is still subtracted. ``CTRL.FREEZE``, a
long run, a tone pull-in, a preset load and a software tap write do not stop
it. Every rule below takes the state, ``CTRL.BLW_EN``, ``BLW_CORNER`` and
``MU_BLW`` as they are in the cycle in which the decision broadcast brings the
symbol, not as they were when the symbol was decided.

Reset sets s = 0, g = 0.5, t = 0 and M = 0, restarts the count N (see Gain and
trim) and gives b = 0. Every re-initialization of the adaptive state does the
same at the end of the first cycle of IDLE, or at the end of the cycle after
the access phase of a software restart written in IDLE, and drops every gain
and trim update still in flight. The estimate formed in that cycle still uses
the old t, so b is 0 for the value on ``adc_data`` two cycles after the
re-initialization and later. A preset load changes none of s, g, t, M and N
and drops no update of the estimator.

===========  ======  ======  ======================================================
Quantity     Bits    Format  Role
===========  ======  ======  ======================================================
s            24      s1.22   filter state, moves on every valid symbol
g            25      s2.22   gain coefficient, full-scale units per decision level
t            29      s0.28   trim coefficient, full-scale units
M            21      s10.10  2^6 times the mean level error m of the outer decisions
N            8       U8.0    valid symbols since the last valid strobe symbol
b            12      s2.9    estimate as subtracted, the sample format
===========  ======  ======  ======================================================

s and M need no saturation. A shift field of 0 drops its term and every other
shift is at least 1, so s moves toward its target and never passes it by more
than one LSB, and \|M\| stays below 2^6 times the largest error plus 2^6.

Filter state
    In every cycle in which the decision broadcast is valid and the estimator
    runs, with d = a(n) · 2^22 - s in units of 2^-22,

        s = s + floor(d · 2^-A) + floor(d · 2^-B)

    where A and B are ``BLW_CORNER.SHIFT_A`` and ``BLW_CORNER.SHIFT_B`` and a
    field of 0 drops its term. Erased and guarded symbols are included, because
    the line carried them all. A decision that is likely wrong enters as
    a(n) = 0. An uncancelled tone makes many decisions wrong, and their
    low-pass would otherwise leave a line near DC in the error, which
    acquisition would take for a tone in bin 1 and which would pull a cell
    toward DC. A decision counts as likely wrong when

        4 · \|e - a(n) · m\| >= A

    where A is the level of the broadcast and m is the mean level error of
    the outer decisions, as held in the cycle of the broadcast. The
    estimator keeps M = 2^6 · m in units of 2^-10, 0 after reset and
    re-initialization. For every symbol with a(n) = ±1 that it uses (see
    Gain and trim), M = M + a(n) · e - floor(M · 2^-6), and
    m = floor(M · 2^-6). A far-end amplitude step shifts the error of every
    outer decision by the same amount against its sign, and m takes up a
    -3 dB step (0.29 A) within about 10 outer decisions, so the right
    decisions of a link whose level still lags stay in the prediction. The
    errors of the decisions that a tone makes wrong take both signs at each
    level, and a tone that the data does not follow moves m by about
    2^-3.5 (0.09) of its amplitude, so those decisions are still left out.
    s and M move at the end of the cycle of the broadcast, so the gain step
    and the test of the same symbol take them as they were before its update.
    The pole 1 - 2^-A - 2^-B sits at
    fc = -ln(1 - 2^-A - 2^-B) · 125 MHz / 2π. The reset fields 8 and 10 give
    97 kHz, the nearest to the nominal 100 kHz, and 7 and 9 give 195 kHz for
    the 200 kHz corner. s is a filter state, not a coefficient. It moves on
    every valid symbol, and the update count of the power target leaves it
    out.

Gain and trim
    The estimator uses a symbol when the decision broadcast marks it valid and
    neither erased nor guarded, and the estimator runs. In its fast gear it
    updates g and t on every used symbol, and in its slow gear only on used
    symbols that carry the update strobe. The fast gear applies in BLIND and
    TRAIN, and the slow gear in TRACK, runs and the re-adapt parts of the
    prune policy included, so that in TRACK every gain and trim write belongs
    to a strobe. ``STATUS.BLW_FAST`` shows the
    fast gear. With e the error in units of 2^-10 taken in the cycle T of the
    broadcast, and s the filter state held in cycle T,

        g = sat(g - sgn(s) · round(e · 2^(12 - MU_G)))     in units of 2^-22

        t = sat(t + round(e · 2^(18 - ``MU_BLW.TRIM``)))    in units of 2^-28

    where MU_G is ``MU_BLW.GAIN_FAST`` in the fast gear and
    max(``MU_BLW.GAIN_SLOW`` - L, 0) in the slow gear, for the gear in T,
    and sgn(0) = 0. L = floor(log2(N)), where N counts the valid symbols
    after the previous valid strobe symbol up to and including the symbol of
    T, and saturates at 255. Reset and re-initialization count as a strobe
    symbol. In TRACK
    after the prune policy N equals ``DECIM.DECIM``, so the gain loop keeps
    its bandwidth in symbols within a factor of 2 while it updates once per
    strobe. The gain step is 0 in BLIND and when 4 · \|e\| is at
    least the level A of the broadcast. Such a decision is either wrong,
    and the low-pass of wrong decisions correlates with their errors, or
    its error comes from a level that has not yet followed the far end,
    which also correlates with s. m is not taken out here. t takes every
    used symbol.
    round() goes to the nearest integer, halves up, and sat() limits g to
    [-4, 4 - 2^-22] and t to [-1, 1 - 2^-28]. For MU_G of 26 and above the
    gain step is not rounded: it is -1 at 26 for every error, and
    floor(e · 2^(12 - MU_G)) above 26, which is -1 for a negative error and 0
    otherwise, before the sign of s is applied. The trim step is rounded for
    every shift. Both writes land at the end of cycle T + 2, the same cycle as
    the FFE engine's write of the same strobe, and add the step to the g and t
    held in T + 2, so updates in flight add up. An update taken in T lands
    even when the estimator stops in T + 1 or T + 2, and only a
    re-initialization drops it. N counts whether or not the estimator
    runs. The correlation uses
    the sign of s, so that g converges on ordinary data in TRAIN and early
    TRACK, where \|s\| is a few hundredths, and moves no faster than the gain
    step during a long run, where \|s\| approaches 1. The prediction follows a
    run by itself, so a run needs no faster gear.

Estimate
    In every cycle j the estimator forms p = floor(g / 2^11) · floor(s / 2^12)
    while the state is TRAIN or TRACK and p = 0 otherwise, and
    t' = floor(t / 2^7), both in units of 2^-21, and

        b = sat(floor((t' - p) / 2^12 + 1/2))              in units of 2^-9

    where sat() limits b to the sample range [-4, 4 - 2^-9]. The b formed from
    the values held in cycle j is
    subtracted from the value that was on ``adc_data`` in cycle j + 1. A
    decision broadcast in cycle T therefore first moves b for the value on
    ``adc_data`` in cycle T + 2, and a gain or trim update from the error of
    cycle T first acts on the value of cycle T + 4.

Saturation flag
    ``SAT_FLAGS`` bit 7 is set at the end of cycle T + 3 when the gain or the
    trim write of cycle T + 2 clips, also when a re-initialization in T + 2
    drops that write, and at the end of cycle j + 2 when the b formed from the
    values of cycle j clips. A clipped b sets the bit in every such cycle.

The gain and trim loops close through the FFE, so their loop gain per update
is (2^-MU_G · \|s\| + 2^-``MU_BLW.TRIM``) · G_FFE, where G_FFE is the FFE's DC
gain, the sum of its coefficients. The presets have G_FFE between 1.29 (100 m)
and 1.72 (10 m). From an update to the first error that it changes takes
about 17 cycles, so the loops are stable while that loop gain stays below
0.07. With the reset steps that holds for G_FFE up to 14. With updates N
symbols apart, the updates between one update and the first error that it
changes fall to D = ceil(17 / N) - 1, and the bound rises to
2 · sin(π / (4 · D + 2)). At ``DECIM.DECIM`` = 16 that is 1, against a gain
loop gain of at most 2^-4 · G_FFE (0.11 at 10 m) with the reset steps. The
bound is tightest for N of 128 or more (D = 0, L = 7), so the gain loop is
stable at every ``DECIM.DECIM`` while ``MU_BLW.GAIN_SLOW`` exceeds
6 + log2(G_FFE), which the reset value 8 meets for every preset. In the fast gear the bandwidth of the
gain loop during a long run, where \|s\| is close to 1, is
2^-MU_G · G_FFE · 125 MHz / 2π (134 kHz at 10 m with the reset steps), and the
trim loop's is 2^-``MU_BLW.TRIM`` · G_FFE · 125 MHz / 2π (33 kHz). In the slow
gear the gain loop's is 2^L / N times the fast gear's with equal shifts (the
same at ``DECIM.DECIM`` = 16), and the trim loop's is smaller by N. Both stay well below the lowest tone
that a cell takes (0.5 MHz). The gain g settles at the DC gain
from the line to the sample, about the PGA gain in linear units on the
testbench's cable models.

Set ``BLW_CORNER`` to the corner of the transformer in use. Its reset value
is the nominal corner. ``BLW_GAIN`` and ``BLW_TRIM`` read back the top 16 bits
of g and t (truncated) as held in the setup phase of the read, like every
register (see APB port). An update that lands at the end of the setup phase is
seen by the next read.

Run detector
~~~~~~~~~~~~

The run detector keeps a running mean r of the decisions, with 24 fractional
bits, 0 after reset and re-initialization. For every symbol that the broadcast
marks valid, r = r + floor((a(n) - r) · 2^(24 - ``RUN_CFG.SHIFT``)) · 2^-24. A
run is flagged from the second cycle after the broadcast of a symbol that
leaves \|r\| > ``RUN_CFG.THRESHOLD``/256, for as long as that holds. After the
flag drops, the run is reported for exactly ``RUN_HOLDOFF`` more cycles (the
value when the flag rose), unless a tone swing ends the report.
``STATUS.RUN_FLAG`` shows the reported run. While a run is reported, FFE, DFE
and level updates are frozen and timing recovery ignores its detector. The BLW
estimator keeps its gear.

An uncancelled tone below about 2 MHz pushes the decisions to one side for a
few symbols in each of its periods. It raises the flag again and again, and
the reloaded hold-off would keep a run reported for as long as the tone
lasts, with the equalizer frozen and the scan held. The detector therefore
takes some rises of the flag as tone swings, which report no run. It uses
the following terms:

- A flag that stays set for 32 cycles is a long flag.
- The hold-off of a flag runs whether or not the run is reported.
- The swing window is open for 4 · ``RUN_HOLDOFF`` cycles after the last
  cycle in which the flag is set or its hold-off runs. It uses the current
  value of the register in every cycle.
- The flag is one-sided when no decision of the level opposite to the sign of
  r (-1 for r > 0, +1 for r < 0) has been made in the last 128 valid symbols,
  counting the symbol that set it.

A rise of the flag is a tone swing when the flag has been clear for more than
16 cycles before it, the swing window is open, no long flag has ended within
the last 4 · ``RUN_HOLDOFF`` cycles and the flag is not one-sided. From a
swing on, no run is reported until one of the following happens, after which
the pending flag or hold-off is reported as usual:

- The flag has been set for 32 cycles. The run is reported from its 33rd
  cycle, which for a flag of exactly 32 cycles is the first cycle of its
  hold-off.
- The flag is set while it is one-sided.
- The swing window closes with the flag clear and no hold-off running.

Other rises neither start nor end a swing. Reset and every
re-initialization clear r, the flag, the hold-off and the swing, close the
swing window, restart the symbol counts of both outer levels at 0 and forget
every long flag, so the first rise after them is reported. The counts of the flag
and of the window are in cycles, and the 128 symbols of the one-sided test
are valid symbols. With ``RUN_HOLDOFF`` at 0 the window never opens, and no
rise is a swing.

The limits come from the patterns that raise the flag. A tone 6 dB below the
signal turns no -1 decision into +1, so a run of one level under one or two
such tones never shows the opposite level, while the same tones on live
data leave a decision of each outer level within about 80 symbols of every
flag from 0.6 MHz up. The flag alone cannot tell the two apart, because
uncancelled tones break a run into flags of a few to 30 cycles that come
back every 30 to 50 cycles. A run is therefore reported from the first flag
after its first 128 symbols at the latest, and the gaps of its flag are far
shorter than the hold-off. A run without tones holds the flag from about its 16th symbol
to its end, and so does wander that the BLW estimator leaves (with a wrong
``BLW_CORNER``, for example) for tens of cycles at a time. One long flag keeps
every flag of the next four hold-offs reported. A wrong decision inside a run
clears the flag for a few cycles only.

The window starts at the end of the hold-off because the scan restarts its
rest only once a report ends. A tone whose flags come back later than the
window has reported a run again, and that drops a scan in progress. You must
therefore keep ``ACQ_REST`` plus the scan (1,024 · 2^``ACQ_CFG.AVERAGE``
symbols) below 4 · ``RUN_HOLDOFF``, so that a tone that raises the flag once
per scan holds the scan at its first flag only. The reset values give
3,072 against 4,096 cycles.

Power policy
------------

After ``SETTLE_DWELL`` symbols in TRACK, while ``CTRL.PRUNE_EN`` is 1, the
prune policy powers down the taps that the link does not need, in steps of
rising threshold. It runs once per TRACK entry, and the update strobe stays at
decimation 1 until it ends.

Thresholds are fractions of the cursor, applied by shift. For FFE tap k the
magnitude \|c_k\| in 2^-11 is compared with a threshold derived from the
cursor magnitude \|c_3\|, and for DFE tap k the magnitude \|d_k\| in 2^-10 is
compared with one derived from the level A in 2^-10, the slicer amplitude of
the cursor. With R standing for \|c_3\| or A, the first step uses
R >> ``PRUNE_THR.START`` with R taken in the cycle in which the policy starts.
After each step that passes, the threshold t becomes
min(t + (t >> ``PRUNE_THR.STEP``), R >> ``PRUNE_THR.CEILING``), with R taken
in the cycle of that decision. The policy ends after a passing step whose FFE
threshold was at or above R >> ``PRUNE_THR.CEILING``, or when a step finds no
tap. The reset values give 1/128, 3/256, 9/512, 27/1,024 and 1/32 of
the cursor.

The policy first measures a reference, the mean of the ``mse`` port over
2^``PRUNE_GUARD.AVERAGE`` counted symbols, which counts from the symbol of the
cycle after the one in which the policy starts. A step then powers down, in one
cycle, every live non-cursor tap below its threshold. ``TAP_MASK`` changes in
the next cycle and the timing hold starts. The step is taken in the cycle after
the last counted symbol of the reference or measure part, or, if a pause holds
it, in the first cycle after the pause. From the next cycle the re-adapt
part's gear and strobe apply, and its count starts once the timing hold that
the step starts has ended. The check window of the step follows in three parts, each of a count of counted symbols:

==================  ==============================  ===============================
Part                Length                          Equalizer
==================  ==============================  ===============================
re-adapt            ``PRUNE_WINDOW.READAPT``        acquisition gear, decimation 1
settle              ``PRUNE_SETTLE.SETTLE``         tracking gear, decimation 1
measure             2^``PRUNE_GUARD.AVERAGE``       tracking gear, decimation 1
==================  ==============================  ===============================

A part length of 0 acts as 1. At the end of the measure part the mean of the ``mse`` port over that part is
compared with the reference plus ``PRUNE_GUARD.GUARD``. If it is not above,
the step passes, the reference becomes the lower of the reference and that
mean, and the next step starts at once with the raised threshold. If it is
above, the step fails. Its taps are live again from the next symbol, the
re-adapt and settle parts run once more so that the live taps give back what
they took over, and the policy ends.

A counted symbol is one that the decision broadcast marks valid, neither
erased nor guarded, outside a pause. Erased and guarded symbols are left out
of the means and the part extends by their count. A tone cell in pull-in (a
handover puts the cell in pull-in in the next cycle), an AGC step or a timing
hold pauses the policy. No step starts during a pause, and a window or
reference measure in progress starts again from its first part once the pause
ends.

A pruned tap stays pruned until the policy is reset. Leaving TRACK (a retrain,
which loads the preset, or signal loss) and clearing ``CTRL.PRUNE_EN`` make
every tap live again at once and reset the policy. When an equalizer engine
takes an update for a tap in the cycle of the step that prunes the tap, the
prune wins and the update is dropped.

Equalizer and slicer
--------------------

The FFE has 16 taps with the cursor at tap 3. Each product c_k · x is rounded
half up to 2^-10, and the sum of the 16 rounded products saturates to s3.10.
The DFE has 10 taps on the past decisions. The slicer input is

    y(n) = v(n) - sum over k = 1..10 of d_k · a(n-k)

where v(n) is the canceller output and a(n) the decision. The slicer decides
+1 when y > A/2, -1 when y < -A/2 and 0 otherwise, with A/2 = floor(A/2) in the
LSB of the equalized format. The error is e(n) = y(n) - A · a(n).

A pruned tap contributes exactly zero and keeps its coefficient, and pruning
never changes the arithmetic on live taps. The cursor tap is never pruned.
``TAP_MASK`` shows the live taps.

The MSE estimate averages e²/A² with a time constant of 2^``MSE_CFG.SHIFT``
symbols, over symbols that are not erased or guarded. It reads 0xFFFF after
reset, in IDLE and in AGC, where the average is held at that value. The
estimator loads its capture of e² and of the reciprocal of A² only for symbols
that enter the average, so in IDLE and AGC it holds them. Each sample e²/A²
keeps 8 fractional bits below the port LSB and saturates just below 2 (2^19 LSB
of the port), which sets ``SAT_FLAGS`` bit 4. A level of 0 gives that largest
sample too. The average keeps 16 fractional bits over the range of the sample,
and the port value is the average rounded to the nearest LSB. The estimate is
checked against a floating-point leaky average of e²/A² with the same time
constant, taken from the slicer values: averaged over a window of 16 time
constants, the two agree within ±0.5 dB while the port reads between 64 and
0x8000 (-36 dB to -9 dB). Below 64 the port's own resolution approaches the
tolerance.

A symbol is erased when \|e\| exceeds both ``ERASE_ABS`` and ``ERASE_CFG.RATIO``
times the running RMS of e (time constant 1,024 symbols, over non-erased
symbols). The running mean of e² starts at 0.0625 (full scale squared) after
reset and restart, and runs in every state. Note that an ``ERASE_ABS`` below
the normal error would erase ordinary symbols and hide them from the MSE. Every adaptive loop skips an erased symbol and the
``ERASE_CFG.GUARD`` symbols after it.

FFE adaptation
--------------

One LMS engine with one multiplier serves the FFE. Let T be the cycle in which
the decision broadcast brings the error e of a symbol. The error is usable when
the update strobe, the equalizer permission, and the broadcast's valid and
usable flags are all high in T, and at least one non-cursor FFE tap is live.
For a usable error the engine takes the next live tap after the last one it
updated, in ascending order with wrap, skipping the cursor, and starting again
at tap 0 after reset, a preset load or a restart. Tap k is updated as

    acc_k = sat(acc_k - floor(e · x · 2^(4 - MU) + 1/2))

where acc_k is a 26-bit accumulator in units of 2^-23, x is the sample that
was on the conditioned sample stream 6 + k cycles before T (which is
x(n + 3 - k) of the symbol n of the error), and MU is ``MU_FFE.ACQ`` or
``MU_FFE.TRACK`` for the equalizer gear in T. The coefficient is the top 14 bits of the
accumulator (truncated), and a load or a write clears the 12 bits below it. A
clipped accumulator sets ``SAT_FLAGS`` bit 2.

The update lands at the end of cycle T + 2, the write cycle of every
coefficient of the same strobe, so the coefficient reads back and acts from
T + 3. A preset load, an accepted tap write of any index (DFE taps
and the level also change the error), a restart, ``CTRL.FREEZE`` or the
equalizer permission going low flushes the engine: an update is dropped if the
flush comes in T + 1 or T + 2, and no error is taken for the 21 cycles after a
flush, so the first update after a flush in cycle P lands at the end of
P + 24. An update is dropped too if a prune step takes its tap in T or T + 1.
If the step comes in T + 2, the update lands at the end of that cycle, while
the tap is still live, and the pruned tap keeps it.

DFE and level adaptation
------------------------

The rules below are stated per cycle t. The decision broadcast of cycle t
carries symbol n with its decision a(n), its error e(n), and its valid and
usable flags. a(n-k) is the decision k symbols earlier, the one that tap k fed
back for symbol n.

A DFE tap adapts in cycle t when the update strobe and the equalizer
permission are high in cycle t, the broadcast is valid and usable (neither
erased nor guarded), and at least one DFE tap is live. Exactly one tap is
chosen: the lowest-numbered live tap above the last tap chosen, or the
lowest-numbered live tap when none is above it. After reset, a preset load and
a software restart, the next tap chosen is the lowest-numbered live tap. A tap
takes its turn even when a(n-k) is 0, which leaves it unchanged.

Each DFE tap has a 24-bit accumulator D in s1.22. The tap is the top 12 bits
of D (truncated). An update adds a(n-k) · floor(e · 2^(12 - MU)) in units of
2^-22, where e is the error in units of 2^-10 and MU is ``MU_DFE.ACQ`` or
``MU_DFE.TRACK`` for the equalizer gear in cycle t. The sum saturates at -2^23 and 2^23 - 1.

The level adapts in cycle t when the broadcast is valid and usable, the level
permission is high, a(n) is +1 or -1, and either the state is not TRACK or the
update strobe is high. Its 25-bit accumulator L in U3.22 gains
floor(a(n) · e · 2^(12 - MU)) with MU from ``MU_LEVEL`` by the same rule
(a(n) · e(n) is \|y(n)\| - A). The sum is held between 64 · 2^12 and
2^25 - 1, so an update never leaves A below 0.0625 (64 LSB). The level is the
top 13 bits of L. A load or write may still set a smaller level.

Both steps are per update and are not scaled by ``DECIM``.

The update of cycle t is computed and written in cycle t + 2, from the
register values of that cycle, together with the FFE update of the same
strobe. It is dropped if a preset load, a software tap write of any index, a
restart or the permission going low comes in cycle t + 1 or t + 2, and a tap
update is also dropped if a prune step takes its tap in t or t + 1. If the
step comes in t + 2, the update lands at the end of that cycle, while the tap
is still live, and the pruned tap keeps it. A clipped tap or
level update, the floor included, sets ``SAT_FLAGS`` bit 5 one cycle after it
is written.

A preset load sets D = preset · 2^12 for every tap and L = preset · 2^12, and
drops the update written in that cycle. A software write sets the written tap
or the level the same way. A restart sets L = 512 · 2^12 unless a load or a
write to the level meets it.

An update is in the registers from cycle t + 3. The slicer uses a new level
for the decision made in cycle t + 3, new taps 1 and 2 from cycle t + 4, and
new taps 3 to 10 from cycle t + 5. A decision made in cycle c is on the
decision ports in cycle c + 2 and on the broadcast in cycle c + 3, so the
updated level acts from symbol n + 6, taps 1 and 2 from symbol n + 7 and taps
3 to 10 from symbol n + 8.

Timing recovery
---------------

The Mueller-Müller detector works on the conditioned samples before the FFE
with the decisions:

    z(n) = x(n) a(n-1) - x(n-1) a(n) - a(n) · round(beta · x(n))

in full-scale units. The bias factor beta comes with every preset and can be
written by software.

In the tracking gear the detector takes symbol n only if both \|e(n)\| and
\|e(n-1)\| are below 3A/8, with e and A as the decision broadcast carries them
and 3A/8 formed as A/4 + A/8, each term rounded down to the LSB of e. A tone
that no cell cancels yet makes many decisions wrong, and their detector
outputs would otherwise carry the phase away from its lock point, by half a
symbol or more on 100 m. On a settled link the error stays far below 3A/8,
so the lock point and the tolerances of the Settled link are those of the
plain detector.

The decision of the symbol whose main sample is captured in cycle i reaches
the loops in cycle b = i + 13. The timing loop uses that symbol only if the
broadcast marks it usable (BLIND, TRAIN, TRACK and MANUAL), it is neither
erased nor guarded, in the tracking gear it passes the error test above (the
broadcasts of cycles b - 1 and b), and in every cycle from b - 10 to b + 2 the
loop runs and neither the timing hold (``STATUS.TIMING_HOLD``) nor the run flag
(``STATUS.RUN_FLAG``, a reported long run) is set. Its update
reaches the phase and frequency registers at the end of cycle b + 2. A symbol
that is not used, its beta term included, changes neither register, because
in a long run the bias term would otherwise drive the phase away.

A second-order loop with a phase and a frequency register drives
``pi_code``. For every used symbol the frequency register gains
round(z · 2^(3 - KI)) codes per symbol and the phase register gains
round(z · 2^(6 - KP)) codes plus the frequency, where KP and KI are the fields
of ``TR_GAIN`` for the current gear. In every other cycle in which the loop
runs, the frequency alone turns the phase. A positive z therefore delays the
sampling edge. The frequency register counts in units of 2^-32 code per
symbol, so the integral step is exact for KI up to 24, and above that it is
rounded half up. Each step is taken at full width and the sum of the register
and its step saturates, so a step from one bound toward the other that is
larger than the range ends exactly at the other bound. The frequency register
saturates at ±1/16 code per symbol (about ±488 ppm). ``SAT_FLAGS`` bit 6 is set
when the frequency saturates, and when a single phase step exceeds ±8 codes or
a single frequency step exceeds ±1/16 code per symbol. Such a step sets the flag
once the detector has formed it, even if the loop stops (a restart) or a hold
or the run flag starts before it lands and the symbol is not used.

In BLIND the frequency register integrates only in cycles in which the MSE
estimate is below ``MSE_HANDOVER``. In the other BLIND cycles the integral
step is dropped and the proportional step alone is added to the phase. The BLIND
decisions come from a preset that does not fit the channel yet, and on a long
cable many of them are wrong, so the phase slips, and an integrator would
follow the slips away from the true offset. The frequency that the register
holds keeps turning the phase, and the proportional path carries the rest of
the far-end offset as a phase lag of a few codes. Once the MSE is below the
handover threshold the decisions are mostly right, and the integrator starts
in time to settle before TRACK. TRAIN, TRACK and MANUAL run the full loop. The frequency register is 0 after reset and keeps its value
through a retrain, a software restart and signal loss.

``pi_code`` follows the phase register by one code at a time, at most once
every ``TR_LIMIT.INTERVAL`` symbols (0 acts as 1). The phase register keeps the
remainder, so no phase is lost. Its lead over ``pi_code`` is limited to ±8
codes (the sum of lead, frequency, proportional step and applied PI step
saturates there), and while it is at the limit the frequency register does not
integrate further in that direction, so a large initial error cannot wind the
loop up.

A timing hold of ``TR_HOLD.LENGTH`` symbols starts on every gear change,
preset load and prune step. During a hold the detector is ignored and the
frequency register keeps turning the phase. The loop runs in BLIND, TRAIN,
TRACK and MANUAL while ``CTRL.TR_EN`` is 1, and holds phase, frequency and
``pi_code`` otherwise. A software restart keeps the phase and the frequency.

Tone cells
----------

Two tone cells sit between the FFE and the slicer. Each runs a 24-bit
numerically controlled oscillator (NCO) whose word is the tone frequency in
cycles per symbol (``tone0_freq``, ``tone1_freq``), a complex weight w and a
second-order PLL. The canceller output is v(n) = FFE output - est0 - est1,
with est = Re{w · exp(jφ(n))}, saturated to s3.10 at the fixed canceller stage
(see below for a cell that pulls in during BLIND). A free cell contributes
exactly zero, has every enable off and reports no lock. Its frequency port
keeps its last word (0 after reset).

A cell starts in its pull-in gear when the acquisition scan hands it a word. It
moves to its tracking gear once its word has moved less than 2^11 LSB over a
window of 512 symbols and \|w\|² is at least ``RFI_DET_THR``. In tracking the
weight and the PLL adapt from e(n) when \|e(n)\| < A/4, and from v(n)
otherwise, because a large error is likely a wrong decision. A pull-in in TRAIN
and TRACK adapts the same way until \|w\|² first reaches ``RFI_DET_THR``.
From then to the end of the pull-in it adapts from v(n), which stays unbiased
however many decisions the uncancelled tones make wrong and holds none of the
products that wrong decisions fold into e(n). That turn restarts the settle
window. A pull-in in BLIND adapts from v(n) throughout (see below).

A cell in either gear whose \|w\|² stays below ``RFI_REL_THR`` for
``RFI_REL_DWELL`` consecutive symbols is freed (the release rule). A pull-in
weight starts from zero, so in pull-in the count starts with the 512th symbol
after the handover or after the end of the last pause. The earliest release of
a pull-in is therefore in its (511 + ``RFI_REL_DWELL``)th symbol. A value of 0
in ``RFI_REL_DWELL`` acts as 1. You must keep ``RFI_REL_THR`` at or below
``RFI_DET_THR``. Otherwise a weight between the two thresholds can move a
cell to its tracking gear and hold its lock while the release count runs, and
the relations of the thresholds given below do not hold.

The weight update is w ← w (1 - 2^-LEAK) + 2^-MU · g(n) with
g(n) = err(n) · exp(-jφ(n)). The PLL phase detector D = Im{g(n) · w*} is
formed with the weight w that g(n) updates, and it is normalized by the power
of two at or below max(\|w\|², 2^-8) of that same weight, with \|w\|² rounded
down to the tone power format. D has the format s8.20. Because \|g(n)\| is at
most 8, \|D\| stays below 182 and never saturates. D steps the phase by
D · 2^-KP cycles and the frequency by D · 2^-KI cycles per symbol, with KP and
KI from ``RFI_PLL`` for the gear. A detector is discarded when a pause starts,
or the weight is zeroed by a preset load, a park or a release, in the cycle of
its weight update or in the cycle after it. Such a detector steers no PLL and
does not enter the lock average.

A cell in pull-in whose word moves more than one bin (2^17 LSB) away from the
word it was handed is freed, because the scan hands over a word within half a
bin of a real tone, and a word that strays farther follows noise.

A cell in pull-in whose word stays closer than ``RFI_CROSS.DISTANCE`` to the
word of the other cell, while that cell is in its tracking gear, for 2,048
consecutive symbols is freed. The distance is taken as for the crossing gear
(see Crossing gear). Two tones in one bin interfere within a dwell, so the
scan can hand over the neighbouring bin, more than half a bin from the second
tone. The pull-in can then run past that tone onto the one that the other
cell holds. Its large step would split that tone between the two weights and
leave the second tone uncancelled. A pull-in that starts near the tracking
cell and heads for a tone of its own leaves that distance within a few
hundred symbols, and the freed cell is available to the next scan.

A running cell whose word falls below a quarter bin (2^15 LSB, 244 kHz) is
freed in either gear. That band belongs to offset removal and the BLW loop,
and their residual wander would otherwise hold a cell there.

While the front end reports a long run (``STATUS.RUN_FLAG``), a cell in
pull-in holds its weight at zero, does not steer its PLL, and ends no settle
window. It keeps its word and PLL integrator and resumes its pull-in from a
zero weight once the flag clears. A pause restarts the release count of the
pull-in and its wait for the 512th symbol. Its pull-in timeout and freeze
count on, so a run flag that does not clear cannot hold a cell. A handover during a run starts the pull-in in that
paused condition. A cell in tracking keeps adapting during a run.

In BLIND a cell in pull-in works beside the path. Its estimate is kept out of
v(n), and its own weight and PLL adapt from v(n) less its own estimate, on
every symbol, because the decisions of the blind start cannot be trusted. The
estimate enters v(n) once the cell reaches its tracking gear or the state
leaves BLIND. This keeps the noise of a pull-in weight on a spurious peak out
of the blind start, whose MSE must fall below its handover threshold.

In TRAIN and TRACK each pull-in freezes the FFE, DFE and level updates for at
most ``RFI_FREEZE`` symbols of pull-in. After that the cell continues its
pull-in until it settles or times out, and the equalizer adapts again. In
BLIND a pull-in never freezes the equalizer, because the error of a preset
that does not fit the cable yet shows spurious peaks that the scan hands over.
The freeze flag is what the sequencer sees as "a cell in pull-in". The
acquisition scan sees it too, and in BLIND every pull-in (see Tone
acquisition).

Lock
~~~~

A cell reports lock only while all of the following hold: its retention flag
is set, it is in its tracking gear with its weight adapting (not in IDLE or
AGC), and \|w\|² is at or above ``RFI_DET_THR`` at that moment. Lock rests on
evidence from the tracking gear alone, because a pull-in weight that adapts
from v(n) at its large step can reach ``RFI_DET_THR`` on noise alone.

The retention flag is set when the weight, adapting at the tracking step, has
stayed at or above ``RFI_DET_THR`` for ``RFI_CONFIRM`` consecutive tracking
updates and the phase test passes: 2 · avg(Im{g · w*})/\|w\|² over 256 updates
within ``RFI_PHASE_THR`` (in 2^-12 rad). An update with \|w\|² below
``RFI_DET_THR``, a reported run, and every return to pull-in
restart the count. The flag clears when \|w\|² drops below ``RFI_DET_THR`` and
on every return to pull-in, so a weight that rises again must be confirmed
again. The reported lock rises while the flag is set and \|w\|² reaches 9/8 of
``RFI_DET_THR``, and falls as soon as \|w\|² drops below ``RFI_DET_THR``. In
the tracking gear the release rule frees the cell once its tone is gone (see
Crossing gear for cells that coast), and a cell still in pull-in after
``RFI_PULLIN_TIMEOUT`` symbols of pull-in is freed.

The reset values follow from the weight's noise floor at the tracking step.
Without a tone the tracking weight is driven by the gradient's noise alone,
and its mean \|w\|² is N = 2^-W_TRACK · P, where P is the mean square of
err(n). The largest P occurs when every update takes v(n), and with no tone
left v(n) carries the signal alone, P = A²/2. At the reference level A = 0.5
(the reset value of ``LEVEL``) and W_TRACK = 8, N = 2^-12, which is 2 LSB of
\|w\|². ``RFI_DET_THR`` is set 12 dB above that floor, at 32 LSB. Such a weight
is a complex Gaussian variable whose \|w\|² exceeds 16 times its mean with a
probability of e^-16 at any one time. The detection threshold corresponds to
a tone 15 dB below the signal at the reference level.

Without a tone, \|w\|² decays in tracking by the factor (1 - 2^-(W_TRACK+1))²
per update, which is e^-16 over 2^(W_TRACK+4) updates. ``RFI_CONFIRM`` is set
to that count (4,096), so a weight carried over from pull-in at the full
range of \|w\|² (65,535 LSB) falls below ``RFI_DET_THR`` within the dwell
and the flag cannot be set without a tone.

A tone 1 dB above ``RFI_DET_THR`` (\|w\|² of 40 LSB, above the 9/8 needed for
the lock to rise) is locked within 40,000 symbols of its keying at the reset
settings when the word handed over is within a quarter bin of it.

The same thresholds serve the release rule in pull-in. A pull-in weight follows
a tone that rotates at Ω rad per symbol against the cell's word at
β / sqrt(Ω² + β²) of its amplitude, with β = 2^-(W_PULLIN+1), and it needs
about 1/β symbols to get there. Within a quarter bin that is at least 0.79, so
a tone at ``RFI_DET_THR`` holds the weight at 0.62 of that threshold (20 LSB)
or more once the count starts, and a tone 6 dB below the signal holds it above
70 LSB from half a bin away.

Outside BLIND, with no other tone uncancelled, a pull-in without a tone takes
e(n) on nearly every symbol. Its mean \|w\|² of 2^-W_PULLIN · P is a few LSB at
most while the MSE is below ``MSE_HANDOVER``, far below ``RFI_REL_THR``, so the
cell is freed soon after the count starts. While a tone 6 dB below the signal
is uncancelled, \|e\| reaches A/4 on about two thirds of the symbols, and the
v(n) that the pull-in takes there holds its weight near 13 LSB. Such a weight
can reach ``RFI_DET_THR`` and turn to v(n).

After the turn, and in BLIND, a weight without a tone has a mean \|w\|² of
2^-W_PULLIN · A²/2, which is 16 LSB at the reference level, as much as
``RFI_REL_THR``. The release rule then seldom frees the cell, and the stray
rule or the pull-in timeout ends its pull-in. The weight of a weak tone carries
the same noise, so with ``RFI_REL_DWELL`` at a few tens of symbols the rule can
free a pull-in on a tone at ``RFI_DET_THR``, and the tone is acquired from a
later handover.

Duplicates and crossing tones
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When both cells run and their words stay within ``RFI_DUP_DIST`` of each
other for ``RFI_DUP_DWELL`` consecutive symbols, the cell with the smaller
\|w\|² is freed (cell 1 on a tie). Two cells that are passing each other
(see Crossing gear) are exempt for as long as their slopes say that the words
are still crossing. For such a pair the rule also waits until the sum of
\|c0 - c1\| over the symbols within ``RFI_DUP_DIST`` reaches 4 ·
``RFI_DUP_DIST``, or until 16 · ``RFI_DUP_DWELL`` symbols have passed, where
c0 and c1 are the slopes of the two words. Both counts restart whenever the
words are farther apart than ``RFI_DUP_DIST``.

The distance is the beat that one cell's weight follows at the tracking step
with at most 25 dB of residual. A component of e(n) that rotates at Ω rad per
symbol against the cell's oscillator is left by the tracking weight at
\|1 - H\| = Ω / sqrt(Ω² + 2^-2(W_TRACK+1)). A residual of 25 dB (0.0562)
gives Ω = 0.0563 · 2^-(W_TRACK+1), which is 293 LSB of the frequency word
(2.19 kHz) at W_TRACK = 8. Two cells this close on one tone share it, and
the cell that stays cancels it to 25 dB, so freeing the weaker cell loses
nothing. Farther apart both cells stay, whether they hold two tones or one of
them holds no tone. A cell without a tone of its own sees only the residual
that the other cell leaves, so its weight decays and it is freed by the
release rule.

``RFI_DUP_DWELL`` (reset value 16,384 symbols) is short enough that two cells
on one tone, for example one tone handed to both, are resolved and the freed
cell can take a new tone within the 40,000-symbol target. A cell that was
just handed a tone has no slope yet, so such a pair is never exempt. Two
tones that cross at 5 kHz/ms between them stay within ``RFI_DUP_DIST`` of
each other for about 110,000 symbols. Freeing a cell there would leave the
second tone uncancelled as the tones separate, until a scan and a pull-in
hand it back, and decisions would be wrong meanwhile. Passing cells coast
apart by exactly their slopes, so their words leave ``RFI_DUP_DIST`` after a
predicted travel of 2 · ``RFI_DUP_DIST`` at most. The factor of two above
that covers the error of the slopes. Two cells on one tone have nearly equal
slopes and would wait for the 16 dwells.

Crossing gear
~~~~~~~~~~~~~

While both cells are in their tracking gear and their words are less than
``RFI_CROSS.DISTANCE`` apart but more than ``RFI_DUP_DIST``, both run in the
crossing gear unless they coast. The weight adapts as in tracking. The PLL
steps the phase by D · 2^-KP and the frequency by D · 2^-KI cycles per symbol,
with KP and KI from ``RFI_CROSS_PLL``, and the frequency also turns by the
cell's drift d in every symbol that the cell runs. At ``RFI_DUP_DIST`` or
closer the cells run their tracking gear unless they coast.

The drift is the average frequency step of the cell's PLL. Each tracking
update with the frequency step s sets d ← d + 2^-DRIFT · (s - d), and each
crossing gear update sets d ← d + 2^-DRIFT · s, with DRIFT from
``RFI_CROSS_PLL``. The step s is the PLL's own frequency step of that update,
without d. The drift holds while both cells track with their words closer
than ``RFI_CROSS.DISTANCE`` outside the crossing gear. It is 0 after reset, a
handover clears it, and nothing else changes it: pull-in updates, a preset
load, IDLE and AGC, a release and the duplicate rule leave it as it is. In
every cycle of the crossing gear the frequency register gains d, erased and
guarded symbols included, because d is a rate and not an update.

The frequency register holds the 24-bit word and 16 bits of fraction below
it, and the drift is a signed value with 32 bits of fraction below the word's
LSB. Each scaling by a power of two is an arithmetic right shift, which
floors. The word stays between 0 and 2^23 (half a cycle per symbol), and an
update that would leave that range is clamped there and sets ``SAT_FLAGS``
bit 3. The drift saturates at its own range, which no tone reaches, and sets
no flag. With ``DRIFT`` at 0 a tracking update sets d to its step.

The distance of two cells is the absolute difference of their 24-bit words,
taken without wrap, and the duplicate rule uses the same distance, where
within means at most ``RFI_DUP_DIST``. With ``RFI_CROSS.DISTANCE`` at or below
``RFI_DUP_DIST`` the crossing gear never runs. The crossing gear and the
coast are modes of the tracking gear: ``TONEn_TRACK`` reads 1, and lock,
retention, release and the phase test treat their updates as tracking
updates, except for the release count of coasting cells below. No register
shows the two modes, so a test infers them from the words.

Each cell also measures the slope c of its word, as the change of its
frequency register over a block of 2^16 symbols in its tracking gear. The
first block after the cell enters its tracking gear holds the PLL's settling
and is discarded, so the slope is valid from the end of the second block.
Whenever the cell leaves its tracking gear the slope becomes invalid and the
blocks start again. The slope is far steadier than the drift, which follows
the PLL's own jitter over only 2^DRIFT updates.

Two cells in their tracking gear with valid slopes are passing each other
while the duplicate rule exempts them. They coast once their words are
closer than ``RFI_CROSS.DISTANCE``/4 (2,607 LSB or 19.4 kHz at the reset
value), and they go on coasting until the words are
``RFI_CROSS.DISTANCE``/2 apart or the pair stops passing. A coasting cell holds its PLL, so it takes no phase or frequency
step and its drift holds, and its frequency turns by its slope c in every
symbol. Its weight adapts as in tracking. While the coasting words are
within 4 · ``RFI_DUP_DIST`` of each other, a symbol with \|w\|² below
``RFI_REL_THR`` does not count toward the release dwell.

The verdicts on the distance between the words are registered, so they take
effect in the second cycle after the words change. The verdicts on the gears
take effect in the cycle after the gears change.

Two cells closer than ``RFI_CROSS.DISTANCE`` share both tones. Each weight
follows the other tone's beat with β / sqrt(Ω² + β²) of its amplitude,
β = 2^-(W_TRACK+1), which is more than -7 dB, and the tracking PLL, whose
natural frequency sqrt(π · 2^-KI_TRACK) is 1.7·10^-3 rad per symbol, close to
β, reads that beat as phase error. Without the crossing gear the cells trade
tones and can come out between them. The narrow PLL of the crossing gear
holds each cell on its own tone down to about 15 kHz. Closer than that the
beat comes within a few times the narrow loop's natural frequency at -1 dB
or more, the loop reads it, and the drifts and the words wander until the
cells merge. Coasting carries each word through the centre on its slope
instead, with an error of a few hundred LSB at 20 kHz/ms, the slowest sweep
of the operating conditions, which the weight absorbs. Within
4 · ``RFI_DUP_DIST`` the two regressors are nearly the same, the split of the
tones between the weights is free, and one weight can fall below
``RFI_REL_THR`` while the pair cancels both tones. The reset values follow
from these bandwidths:

- ``RFI_CROSS.DISTANCE`` is 2^(24-W_TRACK)/(2π) = 10,430 LSB (77.7 kHz), twice
  the weight's bandwidth, where the other tone's beat is 7 dB below the
  weight's own tone.
- KP and KI are those of the tracking gear plus 4. The natural frequency falls
  to 4.3·10^-4 rad per symbol, under a quarter of β, and the proportional
  path to 1/16, so the PLL passes little of the other tone's beat.
- DRIFT is 12. In tracking the average spans 4,096 updates, seven times the
  tracking PLL's time constant (578 symbols), so it does not follow the
  PLL's own transients. In the crossing gear the drift integrates the narrow
  loop's correction, which removes a drift error with the time constant
  2^DRIFT, 1.8 times the narrow loop's own (2,300 symbols), so the loop stays
  damped.

Two tones 6 dB below the signal that cross at a relative sweep of at least
20 kHz/ms, the drift of the interference target, each held by a locked cell
before they come within ``RFI_CROSS.DISTANCE``, are each suppressed by at least
25 dB outside the crossing window, and no decision is wrong, inside the window
or outside it.
Inside the window both weights share both tones, and the suppression may dip
below 25 dB for a while after the tones meet. The window lasts while the
tones are closer than twice the tracking weight's bandwidth, 2^-W_TRACK/(2π)
cycles per symbol (77.7 kHz at W_TRACK = 8), and for a fixed 16,384 symbols
after they leave that distance. A crossing at a slower sweep is outside the
operating conditions (see Operating conditions). When one of two passing
tones is removed at the crossing, its cell coasts on and is freed by the
release rule once its weight has decayed, which takes longer than
``RFI_DUP_DWELL``.

Other events
~~~~~~~~~~~~

A preset load zeroes every weight and restarts pull-in, keeping the word and
the PLL integrator. In IDLE and AGC every running cell holds its weight at
zero and reports no lock. Signal loss and ``CTRL.RFI_EN`` at 0 free both
cells. The weight, frequency and \|w\|² scales are those of Number formats: a
tone of amplitude a (full scale) at the slicer gives \|w\|² = round(4096 · a²).

Tone acquisition
----------------

The scan works on the slicer error, taking e(n) when \|e(n)\| < A/4 and the
slicer input y(n) otherwise. Erased and guarded symbols enter as zero. A
periodic Hann window (peak 1) precedes eight Goertzel lanes, each of which runs
one bin k at k · 125 MHz / 128 for a dwell of 128 symbols, so eight dwells cover
the 64 bins. Each group of eight bins is repeated for 2^``ACQ_CFG.AVERAGE``
dwells. In each dwell the power of a bin, \|sum of h(m) · x(m) ·
exp(-j2πkm/128)\|², is truncated to U16.8 and saturated. The power p(k) is the
sum of these powers over the repeated dwells shifted right by
``ACQ_CFG.AVERAGE``, so a tone of amplitude a at a bin centre gives 1024 · a².
The window and the lanes round in fixed point, which moves p(k) from the value
computed exactly on the same samples by less than two LSB or 0.1 dB, whichever
is larger.

Error from a misadjusted level or equalizer has the spectrum of the MLT-3
symbols, which peaks near bin 16 at about 3 times its mean. Each power is
therefore whitened by a constant table before it is compared with the floor:
q(k) = floor(p(k) · W(k) / 4096), saturated to U16.8, with

    W(k) = min(4096, round(4096 · Pmean / P(k))),   k = 1 to 63,

where P(k) is the expected windowed bin power of scrambled MLT-3 symbols,
P(k) = sum over d from -127 to 127 of 2^(-\|d\|/2) · cos(πd/4) · c(d) ·
cos(2πkd/128), c(d) is the autocorrelation of the Hann window at lag d, and
Pmean is the mean of P(k) over bins 1 to 63. W ranges from 1346 (bin 16) to
4096 (bins 27 to 63). MLT-3 error is flattened to at most its mean, while a
tone keeps its line. The table never raises a bin, because the weak upper bins
hold harmonics of the folded tones and the noise that the FFE lifts on long
cables.

Bin 0 is always masked. The peak is the bin k* from 1 to 63 with the largest
p(k), the lowest such bin on a tie. It is taken before whitening, so that a
harmonic of a folded tone in an upper bin never outranks the tone itself. The
floor F is the sum of q(k) over bins 1 to 63 other than k* and its neighbours
k* - 1 and k* + 1, and n is the number of bins in that sum (60, or 61 when k*
is 1 or 63). At the end of a scan, k* is
handed to the lowest-numbered free cell as the word k* · 2^17 if all of these
hold:

* p(k*) exceeds ``ACQ_DET_THR``;
* 4 · n · q(k*) exceeds F · ``ACQ_CFG.FLOOR_RATIO``, so the whitened peak
  stands above the mean of the floor bins by the ratio in quarters;
* q(k*) exceeds 4 times the smaller of q(k* - 2) and q(k* + 2), counting only
  those of the two that lie in bins 1 to 63, so the peak is a line and not a
  broadband rise (a tone leaves the bins two away at least 14 dB under its
  peak, and a second tone two bins away does not hide the first);
* the error does not follow the decisions: \|S\| · 2^``ACQ_CFG.LEVEL_GUARD`` is
  at most N, where N is the number of fed symbols with a(n) = ±1 that are
  neither erased nor guarded, and S is the number of those with
  e(n) · a(n) > 0 minus the number with e(n) · a(n) < 0;
* the same holds with the previous decision a(n - 1) in place of a(n), where
  a(n - 1) is the decision of the symbol broadcast just before n, erased or not.

A far-end amplitude step or a level that has not settled gives e(n) · a(n) one
sign on nearly every such symbol, and DFE taps fitted to the old amplitude do
the same to e(n) · a(n - 1), while a tone splits the signs. At most one
handover happens per scan, and only a cell that is free at the start of the
cycle can take it.

A scan that is running when a tone is keyed sees the tone in its later dwells
only. Its peak can then lie in a bin far from the tone, which holds a product
of the error that the tone's wrong decisions fold, and that bin is handed over
when it passes the tests above. The cell finds no tone there and is freed by
the release rule, the stray rule or the pull-in timeout (see Tone cells), and a
later scan hands over the tone itself. One tone can therefore take more than
one handover, but only one of them is within two bins of the tone.

The scan restarts after a rest of ``ACQ_REST`` symbols. It pauses while any cell
is in pull-in or ``STATUS.RUN_FLAG`` is set, and a scan in progress is dropped
when either begins, so the DC of a long run is never taken for a tone in bin 1.
After its first flag, the flags that an uncancelled tone below about 2 MHz
raises are tone swings, which end a reported run (see Run detector), so such
a tone does not hold the scan.
The scan idles with its enables off while both cells are busy, while
``CTRL.ACQ_EN`` is 0, and outside BLIND, TRAIN and TRACK. In TRAIN and TRACK a
cell in pull-in counts here only while its pull-in freezes the equalizer (see
Tone cells). In BLIND it counts for as long as it pulls in, because its
estimate is kept out of v(n) until it tracks, and a scan would meanwhile find
the same tone and hand it to the other cell.

A pause stops the scan at the end of its first cycle, and a pause or an idle
period restarts the rest, so the next scan starts after ``ACQ_REST``
consecutive cycles without a pause. ``TONE_STATUS.ACQ_BUSY`` reads 1 while a
scan collects its dwells or decides, and 0 while the scan rests, pauses or
idles.

The reset values follow from these statistics. Before cancellation, the
symbols that enter as y(n) add the data to the scan, whose whitened spectrum is
flat. A -6 dB tone near bin 16 then stands only about 3 times above the floor
mean, so ``FLOOR_RATIO`` is 12 (3.0). Flat error reaches that ratio in most
scans (the largest of 60 whitened powers, each the mean of two exponential
variables, exceeds r times their mean with a chance of about
60 · e^(-2r) · (1 + 2r)), so flat error is kept out by the absolute threshold
and by the level guard. A level error of 1.5 dB or more gives \|S\| / N above
0.97 at the line noise of 100 m, while one or two tones of up to 0.8 A at the
slicer give at most 0.3, so ``LEVEL_GUARD`` is 1 (one half). Once the level
loop has taken the error below the line noise, the error power is far below
``ACQ_DET_THR``.

Reset
-----

``rst_n`` is synchronous and active low. Hold it low for at least 65 cycles,
and for at least 128 cycles after power-up. While it is low:

* ``pready``, ``dec_valid``, ``lock``, ``irq`` and the tone lock ports are low,
  and ``pslverr`` is low;
* ``pga_gain`` holds its reset value 12 (0 dB) from the first rising edge in
  reset;
* ``pi_code`` walks toward 0 by one code per cycle along the shorter way
  (codes 64 and above step up through 127), and is forced to 0 after 64 cycles
  of reset (a shift register that fills during reset), so it reads 0 once the
  minimum reset width has passed;
* every other output and every register shows its reset value from the first
  rising edge in reset (``prdata`` is 0, ``mse`` is 0xFFFF, ``tone0_freq`` and
  ``tone1_freq`` are 0).

Counting the rising edges at which ``rst_n`` is sampled low from 1, the shift
register is full after edge 64, and ``pi_code`` reads 0 in the cycle after
edge 65 and until reset ends. The shift register empties at the first rising
edge at which ``rst_n`` is sampled high, so every later reset starts with it
empty, even after a single cycle out of reset.

The shift register has no reset of its own. After power-up it can hold any
pattern, and if it already reads full, ``pi_code`` is forced from an unknown
code to 0 in one step. That jump is the one exception to the one-code rule. It
can happen only during the first reset after power-up, at most once, and no
later than the 64th cycle of that reset. Hold the first reset after power-up
for at least 128 cycles, so that reset stays asserted for at least 64 cycles
after the jump and every register takes its reset value again after the
shortened clock period. Every later reset walks the code, because 64 cycles of
walking reach 0 from any code before the shift register is full.

Reset ends at the first rising edge at which ``rst_n`` is sampled high. From
that edge ``pready`` is high, so an APB transfer whose setup phase is in the
first cycle after reset completes normally. The sequencer starts in IDLE.

A transfer whose setup phase falls in reset waits in its access phase, because
``pready`` is low, and completes in the first cycle after reset. Its setup
phase was never decoded, so it returns read data 0 and no error, and a write in
it takes effect like an accepted write of the same address and strobes. Start
transfers after reset has ended to avoid this.

A software restart (``CTRL.RESTART``) returns the sequencer to IDLE and
re-initializes the adaptive state (level, MSE, BLW filter state, gain and
trim, offset estimate, tone cells, counters). It keeps every register of the APB map, the coefficients
until the next preset load, the PI phase and the timing frequency.
The sequencer is in IDLE from the cycle after the access phase of the
restart write, and the adaptive state is re-initialized at the end of that
cycle. A read whose setup phase falls in that cycle therefore returns the
value from before the restart, and reads from the next transfer on return the
re-initialized values. After a write that clears ``CTRL.ENABLE``, or clears
``CTRL.MANUAL`` in MANUAL, the sequencer is in IDLE from the second cycle
after the access phase.

APB port
--------

The APB4 slave has zero wait states: ``pready`` is high whenever ``rst_n`` is
high. Read data and the error response are valid in the access phase, and
the read data are the values held in the setup phase.
A write takes effect at the end of its access phase. The byte strobes select
the bytes of a write, a W1C register clears only in strobed bytes, and an
action bit takes effect only if its byte is strobed. A write with all strobes
low to a writable register changes nothing and completes without error, while
such a write to a read-only or unmapped address still gets ``PSLVERR``. The
``TAP_WRITE`` action sits in byte 2 (the index): a write without that strobe
does nothing and gets no error, in any state, and the value bytes that are not
strobed keep the last accepted write. ``prdata`` keeps the last read data
between reads. ``pprot`` is ignored.

Error cases
~~~~~~~~~~~

=======================================================  ===============================
Case                                                     Outcome
=======================================================  ===============================
Read or write of an unmapped address                     ``pslverr`` high, no change,
                                                         read data 0
Write to a read-only register                            ``pslverr`` high, no change
``TAP_WRITE`` while the equalizer adapts                 ``pslverr`` high, no change
``TAP_WRITE`` with an index above 27                     ``pslverr`` high, no change
Write to unlisted bits of a mapped register              ignored, no error
Read of write-only or action bits                        0
A narrowing saturates                                    value clipped, ``SAT_FLAGS``
                                                         bit set, ``SATURATION``
                                                         interrupt status set
=======================================================  ===============================

The equalizer adapts, and ``TAP_WRITE`` is refused, in BLIND, TRAIN and TRACK
unless ``CTRL.FREEZE`` is 1. ``STATUS.TAP_WRITE_OK`` shows whether a tap write
would be accepted. The decision uses the value of that bit in the setup phase.

Register map
~~~~~~~~~~~~

Access types: RW read and write, RO read only, W1C write 1 to clear, WO write
only (reads 0), A action (a write triggers it, the bit reads 0). Offsets are byte
addresses. Every unlisted offset is unmapped.

======  =====================  ======  ================================================
Offset  Name                   Access  Contents
======  =====================  ======  ================================================
0x000   ID                     RO      0x414D5101
0x004   CTRL                   RW, A   control bits, restart
0x010   STATUS                 RO      state and flags
0x014   MSE                    RO      [15:0] MSE estimate, as the ``mse`` port
0x018   GAIN_PHASE             RO      [4:0] ``pga_gain``, [14:8] ``pi_code``
0x01C   LEVEL                  RO      [12:0] level A, 512 after reset
0x020   TAP_MASK               RO      [25:0] live taps, FFE 0..15 then DFE 1..10,
                                       all live after reset
0x024   TONE_STATUS            RO      tone cell and scan flags
0x028   TONE0_FREQ             RO      [23:0] frequency word of cell 0
0x02C   TONE1_FREQ             RO      [23:0] frequency word of cell 1
0x030   SAT_FLAGS              W1C     [8:0] sticky saturation flags
0x034   IRQ_STATUS             W1C     [9:0] interrupt status
0x038   IRQ_ENABLE             RW      [9:0] interrupt enables
0x03C   BETA                   RO      [9:0] timing bias factor in use, the class 0
                                       preset value after reset
0x040   TAP_WRITE              RW, A   software tap write
0x080   SHADOW_CTRL            A       [0] CAPTURE
0x084   SHADOW_LEVEL           RO      [12:0] captured level
0x088   SHADOW_MSE             RO      [15:0] captured MSE
0x08C   SHADOW_TONE0_FREQ      RO      [23:0] captured frequency of cell 0
0x090   SHADOW_TONE0_W         RO      [15:0] real, [31:16] imaginary weight of cell 0
0x094   SHADOW_TONE1_FREQ      RO      [23:0] captured frequency of cell 1
0x098   SHADOW_TONE1_W         RO      [15:0] real, [31:16] imaginary weight of cell 1
0x0C0   SHADOW_FFE[0..15]      RO      FFE tap k at 0x0C0 + 4k, sign-extended
0x100   SHADOW_DFE[1..10]      RO      DFE tap k at 0x100 + 4(k-1), sign-extended
0x200   MU_FFE                 RW      FFE step shifts
0x204   MU_DFE                 RW      DFE step shifts
0x208   MU_LEVEL               RW      level step shifts
0x20C   MU_BLW                 RW      BLW gain and trim step shifts
0x210   MU_RFI                 RW      tone weight steps and leak
0x214   TR_GAIN                RW      timing loop gains
0x218   RFI_PLL                RW      tone PLL gains
0x21C   DECIM                  RW      [7:0] tracking decimation
0x220   TR_LIMIT               RW      [7:0] PI step interval in symbols
0x224   TR_HOLD                RW      [15:0] timing hold length in symbols
0x228   OFFSET_CFG             RW      [4:0] offset removal step shift
0x240   MSE_HANDOVER           RW      [15:0] BLIND to TRAIN threshold
0x244   MSE_LOCK               RW      [15:0] TRAIN to TRACK threshold
0x248   MSE_ALARM              RW      [15:0] retrain threshold
0x24C   MSE_CFG                RW      [3:0] MSE time constant shift
0x250   HANDOVER_DWELL         RW      [19:0] symbols
0x254   LOCK_DWELL             RW      [19:0] symbols
0x258   ALARM_DWELL            RW      [19:0] symbols
0x25C   BLIND_TIMEOUT          RW      [19:0] symbols
0x260   SETTLE_DWELL           RW      [19:0] symbols
0x264   PRUNE_THR              RW      prune threshold fractions as shifts
0x268   PRUNE_GUARD            RW      prune guard and MSE averaging
0x26C   PRUNE_WINDOW           RW      [19:0] re-adapt part in symbols
0x270   PRUNE_SETTLE           RW      [19:0] settle part in symbols
0x274   PRESET_CLASS           RW      cable class selection
0x278   ACTIVITY               RW      decision activity check
0x280   AGC_TARGET             RW      [7:0] target mean magnitude in ADC codes
0x284   AGC_DEADBAND           RW      AGC dead bands
0x288   AGC_WINDOW             RW      AGC window and settle count
0x28C   AGC_CLIP               RW      [7:0] clip count limit per window
0x290   SD_THRESHOLD           RW      [15:0] signal detect threshold
0x294   SD_DWELL               RW      [15:0] signal loss dwell in symbols
0x2A0   ERASE_ABS              RW      [12:0] absolute erasure threshold, EQ LSB
0x2A4   ERASE_CFG              RW      erasure ratio and guard
0x2AC   RUN_CFG                RW      run detector threshold and window
0x2B0   RUN_HOLDOFF            RW      [15:0] run hold-off in symbols
0x2C0   RFI_DET_THR            RW      [15:0] tone detection threshold on \|w\|²
0x2C4   RFI_REL_THR            RW      [15:0] tone release threshold on \|w\|²
0x2C8   RFI_REL_DWELL          RW      [15:0] release dwell in symbols
0x2CC   RFI_PULLIN_TIMEOUT     RW      [19:0] pull-in timeout in symbols
0x2D0   RFI_DUP_DIST           RW      [15:0] duplicate distance, frequency LSB
0x2D4   RFI_DUP_DWELL          RW      [19:0] duplicate dwell in symbols
0x2D8   RFI_PHASE_THR          RW      [11:0] phase error limit for lock
0x2E0   ACQ_CFG                RW      scan averaging, floor ratio and level guard
0x2E4   ACQ_DET_THR            RW      [23:0] absolute detection threshold
0x2EC   ACQ_REST               RW      [15:0] rest between scans in symbols
0x320   ORDER_LIMIT            RW      [11:0] MLT-3 order violations per window
0x324   LOSS_DWELL             RW      [19:0] signal loss dwell in symbols
0x328   ACTIVITY_MAX           RW      [11:0] most outer decisions per window
0x330   LOSS_HOLDOFF           RW      [19:0] IDLE wait after signal loss, in symbols
0x340   ALARM_RELEASE          RW      [19:0] symbols at or below the alarm that clear
                                       the alarm count
0x360   RFI_CONFIRM            RW      [19:0] lock confirmation in tracking updates
0x364   RFI_FREEZE             RW      [19:0] equalizer freeze per pull-in, symbols
0x368   RFI_CROSS              RW      [15:0] crossing gear distance, frequency LSB
0x36C   RFI_CROSS_PLL          RW      crossing gear PLL gains and drift average
0x3A0   BLW_CORNER             RW      BLW low-pass corner as two shifts
0x3A4   BLW_GAIN               RO      [15:0] BLW gain g, s2.13, 0x1000 after reset
0x3A8   BLW_TRIM               RO      [15:0] BLW trim t, s0.15, 0 after reset
======  =====================  ======  ================================================

Fields
~~~~~~

Bits not listed read 0 and ignore writes.

====================  ======  ===============  =======  ====================================
Register              Bits    Field            Reset    Meaning
====================  ======  ===============  =======  ====================================
CTRL                  0       ENABLE           1        0 holds the sequencer in IDLE
CTRL                  1       MANUAL           0        fixed taps: AGC leads to MANUAL
CTRL                  2       FREEZE           0        stops FFE, DFE and level updates
CTRL                  3       ACQ_EN           1        tone acquisition scan enable
CTRL                  4       RFI_EN           1        tone cells enable
CTRL                  5       PRUNE_EN         1        prune policy enable
CTRL                  6       BLW_EN           1        BLW estimator enable
CTRL                  7       TR_EN            1        timing loop enable
CTRL                  8       AGC_EN           1        AGC enable, 0 holds ``pga_gain``
CTRL                  16      RESTART          0        A: software restart
STATUS                2:0     STATE            0        sequencer state
STATUS                4       LOCK             0        as the ``lock`` port
STATUS                5       SIGNAL_DETECT    0        signal detect
STATUS                6       DEC_VALID        0        decisions valid in this state
STATUS                7       GEAR             0        0 acquisition, 1 tracking
STATUS                9:8     CABLE_CLASS      0        class of the last preset load
STATUS                10      RUN_FLAG         0        long run reported
STATUS                11      TIMING_HOLD      0        timing hold active
STATUS                12      BLW_FAST         0        BLW estimator in its fast gear
STATUS                13      TAP_WRITE_OK     1        a tap write would be accepted
TONE_STATUS           0       TONE0_LOCK       0        cell 0 reports lock
TONE_STATUS           1       TONE0_BUSY       0        cell 0 is not free
TONE_STATUS           2       TONE0_TRACK      0        cell 0 in its tracking gear
TONE_STATUS           8       TONE1_LOCK       0        cell 1 reports lock
TONE_STATUS           9       TONE1_BUSY       0        cell 1 is not free
TONE_STATUS           10      TONE1_TRACK      0        cell 1 in its tracking gear
TONE_STATUS           16      ACQ_BUSY         0        acquisition scan running
TAP_WRITE             20:16   INDEX            0        0-15 FFE tap, 16-25 DFE tap 1-10,
                                                        26 level A, 27 beta
TAP_WRITE             13:0    VALUE            0        value in the target's format, low
                                                        bits used for narrower targets
MU_FFE                4:0     ACQ              9        step shift, acquisition gear
MU_FFE                12:8    TRACK            13       step shift, tracking gear
MU_DFE                4:0     ACQ              9
MU_DFE                12:8    TRACK            13
MU_LEVEL              4:0     ACQ              9
MU_LEVEL              12:8    TRACK            13
MU_BLW                4:0     GAIN_FAST        8        gain step shift, fast gear
MU_BLW                12:8    GAIN_SLOW        8        gain step shift, slow gear
MU_BLW                20:16   TRIM             10       trim step shift, both gears
MU_RFI                4:0     W_PULLIN         5        weight step shift, pull-in gear
MU_RFI                12:8    W_TRACK          8        weight step shift, tracking gear
MU_RFI                20:16   LEAK             16       weight leak shift
TR_GAIN               4:0     KP_ACQ           6        proportional shift, acquisition
TR_GAIN               12:8    KI_ACQ           14       integral shift, acquisition
TR_GAIN               20:16   KP_TRACK         8        proportional shift, tracking
TR_GAIN               28:24   KI_TRACK         19       integral shift, tracking
RFI_PLL               4:0     KP_PULLIN        10
RFI_PLL               12:8    KI_PULLIN        17
RFI_PLL               20:16   KP_TRACK         12
RFI_PLL               28:24   KI_TRACK         20
DECIM                 7:0     DECIM            16       tracking decimation
TR_LIMIT              7:0     INTERVAL         16       symbols between PI steps
TR_HOLD               15:0    LENGTH           28       hold length, L + 16
OFFSET_CFG            4:0     SHIFT            16       offset removal step shift
MSE_HANDOVER          15:0    THRESHOLD        6554     -16 dB
MSE_LOCK              15:0    THRESHOLD        2621     -20 dB
MSE_ALARM             15:0    THRESHOLD        8250     -15 dB
MSE_CFG               3:0     SHIFT            8        256-symbol time constant
HANDOVER_DWELL        19:0    DWELL            4096
LOCK_DWELL            19:0    DWELL            8192
ALARM_DWELL           19:0    DWELL            65536
BLIND_TIMEOUT         19:0    TIMEOUT          49152
SETTLE_DWELL          19:0    DWELL            32768
PRUNE_THR             3:0     START            7        first threshold R >> START
PRUNE_THR             11:8    CEILING          5        last threshold R >> CEILING
PRUNE_THR             19:16   STEP             1        threshold raised by t >> STEP
PRUNE_GUARD           15:0    GUARD            128      MSE rise that fails a step
PRUNE_GUARD           19:16   AVERAGE          12       MSE mean over 2^AVERAGE symbols
PRUNE_WINDOW          19:0    READAPT          16384    re-adapt part
PRUNE_SETTLE          19:0    SETTLE           4096     settle part
PRESET_CLASS          4:0     GAIN1            4        class boundaries on the gain code
PRESET_CLASS          12:8    GAIN2            6
PRESET_CLASS          20:16   GAIN3            7
PRESET_CLASS          24      FORCE            0        use CLASS instead of the gain code
PRESET_CLASS          29:28   CLASS            0
ACTIVITY              15:0    DWELL            2048     activity window in symbols
ACTIVITY              27:16   MINIMUM          256      fewest +1 and -1 decisions in a good
                                                        window
AGC_TARGET            7:0     TARGET           18       mean \|adc\| target in codes
AGC_DEADBAND          7:0     ACQ              3        in codes
AGC_DEADBAND          15:8    TRACK            10       in 1/64 of the level at entry
AGC_WINDOW            3:0     WINDOW           8        window of 2^WINDOW symbols
AGC_WINDOW            7:4     SETTLE           4        windows without a step
AGC_CLIP              7:0     LIMIT            4        clipped samples per window
SD_THRESHOLD          15:0    THRESHOLD        1024     line-referred mean, 1/256 code
SD_DWELL              15:0    DWELL            2048     symbols
ERASE_ABS             12:0    THRESHOLD        512      0.5 full scale
ERASE_CFG             3:0     RATIO            6        multiple of the running RMS
ERASE_CFG             15:8    GUARD            8        symbols after an erasure
RUN_CFG               7:0     THRESHOLD        224      \|running mean\| in 1/256
RUN_CFG               11:8    SHIFT            3        running mean over 2^SHIFT symbols
RUN_HOLDOFF           15:0    HOLDOFF          1024     symbols
RFI_DET_THR           15:0    THRESHOLD        32       \|w\|² in U4.12
RFI_REL_THR           15:0    THRESHOLD        16       \|w\|² in U4.12
RFI_REL_DWELL         15:0    DWELL            2048
RFI_PULLIN_TIMEOUT    19:0    TIMEOUT          16384
RFI_DUP_DIST          15:0    DISTANCE         293      beat followed to 25 dB at W_TRACK 8
RFI_DUP_DWELL         19:0    DWELL            16384
RFI_PHASE_THR         11:0    THRESHOLD        256
ACQ_CFG               2:0     AVERAGE          1        scans averaged, 2^AVERAGE
ACQ_CFG               9:4     FLOOR_RATIO      12       whitened peak over floor mean, in 1/4
ACQ_CFG               14:12   LEVEL_GUARD      1        void a scan at \|S\|/N above 2^-LEVEL_GUARD
ACQ_DET_THR           23:0    THRESHOLD        2048     U16.8 bin power
ACQ_REST              15:0    REST             1024     symbols between scans
ORDER_LIMIT           11:0    LIMIT            64       most order violations in a good
                                                        window
LOSS_DWELL            19:0    DWELL            81920    bad windows before signal loss, in
                                                        symbols
ACTIVITY_MAX          11:0    MAXIMUM          1792     most +1 and -1 decisions in a good
                                                        window
LOSS_HOLDOFF          19:0    HOLDOFF          65536    symbols of signal detect that IDLE
                                                        waits after a signal loss by the
                                                        activity check or a failed round
ALARM_RELEASE         19:0    RELEASE          4096     consecutive symbols with the MSE at
                                                        or below ``MSE_ALARM`` that return
                                                        the alarm count to 0
RFI_CONFIRM           19:0    DWELL            4096     tracking updates at or above RFI_DET_THR
RFI_FREEZE            19:0    LENGTH           8192     symbols of pull-in that freeze the equalizer
RFI_CROSS             15:0    DISTANCE         10430    word distance of the crossing gear
RFI_CROSS_PLL         4:0     KP               16       proportional shift, crossing gear
RFI_CROSS_PLL         12:8    KI               24       integral shift, crossing gear
RFI_CROSS_PLL         20:16   DRIFT            12       drift average over 2^DRIFT updates
BLW_CORNER            4:0     SHIFT_A          8        first low-pass term, 0 drops it
BLW_CORNER            12:8    SHIFT_B          10       second low-pass term, 0 drops it
====================  ======  ===============  =======  ====================================

Interrupts
~~~~~~~~~~

``IRQ_STATUS`` bits are set by events and cleared by writing 1. ``IRQ_ENABLE``
resets to 0. The
``SATURATION`` bit is set in every cycle with a saturation, not only when a
``SAT_FLAGS`` bit first becomes set. An event in the
same cycle as the clear of its bit wins, so the bit stays set. ``irq`` is high
one cycle after any bit is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``, so in
the access phase of a read, ``irq`` equals the OR of the enabled status bits
that the read returns.

===  ==============  =====================================================
Bit  Name            Event
===  ==============  =====================================================
0    LOCK_GAINED     entry into TRACK
1    LOCK_LOST       exit from TRACK
2    SIGNAL_LOST     signal loss sends a state other than IDLE to IDLE
3    RETRAIN         TRACK to BLIND on the MSE alarm
4    TONE0_ACQUIRED  cell 0 starts to report lock
5    TONE0_LOST      cell 0 stops reporting lock
6    TONE1_ACQUIRED  cell 1 starts to report lock
7    TONE1_LOST      cell 1 stops reporting lock
8    SATURATION      any narrowing saturates
9    AGC_LIMIT       the AGC wants to step past code 0 or 31, or more than
                     8 codes away from its code at entry into tracking
===  ==============  =====================================================

``SAT_FLAGS`` holds one sticky bit per group: 0 front end, 1 FFE output,
2 FFE coefficients, 3 canceller, 4 slicer, error and MSE sample, 5 DFE
coefficients and level, 6 timing frequency, 7 BLW gain, trim and estimate,
8 tone acquisition.

Software tap write
~~~~~~~~~~~~~~~~~~

A write to ``TAP_WRITE`` loads one coefficient, the level or beta. It is
accepted in IDLE, AGC and MANUAL, and in any state while ``CTRL.FREEZE`` is 1.
The register takes the value at the end of the access phase, and it is read
back from the next cycle (W). The slicer uses a new level from the decision
made in cycle W, DFE taps 1 and 2 from cycle W + 1 and DFE taps 3 to 10 from
cycle W + 2, because the DFE sums its far taps ahead. An FFE tap acts on the
products of the samples on the conditioned sample stream from cycle W, which
were on ``adc_data`` from cycle W - 4. A later preset load overwrites the value.
Reading ``TAP_WRITE`` returns the last accepted write.

Shadow capture
~~~~~~~~~~~~~~

Writing 1 to ``SHADOW_CTRL.CAPTURE`` copies all 26 taps, both cells'
frequency and weight, the level and the MSE into the shadow registers at the
end of the access phase, in one cycle. The shadow registers hold the values from
before any update that lands at the same edge. They keep them until the next
capture, and read 0 after reset.

Requests that meet
------------------

Where two requests meet on one resource in the same cycle, the outcome is:

=================================================  ==========================================
Requests                                           Outcome
=================================================  ==========================================
Shadow capture and a coefficient update            capture takes the value before the update
Preset load and an update strobe                   load wins, the FFE, DFE and level updates
                                                   and those still in flight are dropped, and
                                                   a BLW gain or trim update lands
Preset load and a software tap write               load wins, the write is lost
Prune step and an update taken in that cycle       prune wins, the update is dropped if the
                                                   step prunes its tap
Tone handover and a cell release                   only a cell free at the start of the cycle
                                                   can take the handover
Interrupt clear and a new event on the same bit    event wins, the bit stays set
Software restart and an APB write                  the write completes
Software restart and signal loss                   IDLE, one ``SIGNAL_LOST`` event, and
                                                   the ``LOSS_HOLDOFF`` wait after a loss by
                                                   the activity check or a failed round
Freeze and an update in flight                     an FFE, DFE or level update is dropped,
                                                   a BLW gain or trim update lands
Software tap write and an FFE update in flight     the update is dropped
Re-initialization and a BLW update in flight       the update is dropped
``CTRL.BLW_EN`` at 0 and a BLW update in flight    the update lands
=================================================  ==========================================
