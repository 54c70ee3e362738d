T1L receiver design notes
=========================

These notes describe how the T1L receiver (``amq_t1l``) is built. What you see
at the ports and registers is specified in the T1L interface specification.

Front end
---------

The front end (``amq_t1l_fe``) captures each ADC sample, removes the offset,
applies the digital gain that undoes the PGA steps made after AGC settling,
subtracts the echo estimate and broadcasts x_c(n) on ``sample``. It also
drives ``pga_gain`` and measures the far-end level at the line.

==========================  ============================================================
Module                      Contents
==========================  ============================================================
``amq_t1l_fe``              input register, slot counter and frame check, offset loop,
                            digital gain, echo subtraction
``amq_t1l_fe_agc``          ``pga_gain``, AGC windows and steps, reference code, the
                            delay line that tags each sample with its gain code
``amq_t1l_fe_level``        line level and signal detect
``amq_t1l_fe_log2``         base-2 logarithm of a window sum
``amq_t1l_fe_gain_table``   10^(d/20) in U4.12 for d = -8 to +23 dB
==========================  ============================================================

Frame schedule
~~~~~~~~~~~~~~

An ``adc_valid`` is accepted while the slot counter is unaligned, or in
slot 7. The accepting edge captures the ADC code c(n), the local symbol (0
while ``tx_active`` is low) and the gain tag of the sample, and sets the slot
counter to 0. Every later stage runs only while ``sample.aligned`` is high.

==========  ==================================================================
Slot        Work on sample n
==========  ==================================================================
0           centered(n) = 2 c(n) - round(2 o) is registered, the digital
            gain of the sample is looked up and registered, the offset
            estimate o updates, the AGC window takes \|c(n)\|
1           x(n) = sat14(floor((centered(n) g(n) + 2^11) / 2^12)) is
            registered, a clip pulses ``SAT_FE_GAIN`` in slot 2
2           x_c(n) = sat14(x(n) - echo(n)) is registered, a clip pulses
            ``SAT_EC_SUB`` in slot 3
3           ``sample.x_c`` holds x_c(n) until slot 2 of the next frame and
            ``sample.x_valid`` is high, \|x_c(n)\| is referred to the line
4           the line window takes the referred sample
==========  ==================================================================

The frame check compares ``adc_valid`` with slot 7 of an aligned counter. An
early ``adc_valid`` is itself the frame error, so its sample is dropped and
the next ``adc_valid`` realigns the counter. ``sample.frame_error`` is the
registered error, one cycle after the slot in which it was found. The counter
keeps counting while unaligned, so the timing recovery keeps its frame tick
when the ADC stops.

Offset loop
~~~~~~~~~~~

The estimate o is held in ADC codes with 24 fraction bits and moves toward
each code by a shift of ``OFFSET_CFG``::

    o <- o + floor((c(n) 2^24 - o) / 2^OFFSET_CFG)

It never passes the code, so it needs no saturation. It updates in every
aligned frame outside TRACK and in the frames of ``ctrl.strobe`` in TRACK.
The enable is ``offset_update`` in ``amq_t1l_fe``. ``ctrl.flush`` clears o.

Gain code and compensation
~~~~~~~~~~~~~~~~~~~~~~~~~~

The AGC takes the current code as the reference R when ``ctrl.agc_mode``
leaves ``AGC_ACQUIRE``, and compensation is on from the next cycle until
``ctrl.flush`` or the next return to ``AGC_ACQUIRE``. ``GAIN_PHASE`` shows
R - ``pga_gain`` while compensation is on and 0 otherwise.

A 16-stage delay line carries {compensation on, code} from ``pga_gain``, so
the accepting edge of sample n takes the code that ``pga_gain`` held 16 cycles
before its ``adc_valid``, which is the code the sample was taken at. A stage
loads only in the cycle after the stage before it changed, so the line is
clock-gated between steps. The gain of the sample is then::

    g(n) = round(4096 10^((R - code(n)) / 20))   if the tag has compensation on
    g(n) = 4096                                    otherwise

This makes the compensation exact from the first sample taken at a new code,
sample n + 3 for a change in frame n, whatever slot the change is made in.
A flush clears the compensation bit all along the line and in the captured
tag, so every sample whose slot 0 is at or after the flush has unity gain.

AGC
~~~

The AGC measures over a window of 2^``AGC_CFG.WINDOW`` samples, and only
samples taken at the present code count, which skips the two samples still in
flight after a step. The window restarts on every code change, every change
of ``ctrl.agc_mode`` and every flush. At the end of a window the level error
is formed in the log domain::

    error = 20 log10(AGC_TARGET / mean |c|)   dB, in 1/1024 dB

``AGC_CFG.DEADBAND`` is in quarter dB. The modes step as follows.

==================  ===================================================================
Mode                Step after a window
==================  ===================================================================
``AGC_HOLD``        none
``AGC_ACQUIRE``     outside the dead band, the error rounded to whole dB, at least 1
                    dB and at most 8 dB, so a level 30 dB off takes four steps
``AGC_CLIP``        down 1 dB if more than ``AGC_CFG.CLIP`` codes were 511 or -512;
                    up 1 dB if none was, the error is above the dead band and the
                    code is below R
==================  ===================================================================

``ctrl.agc_settled`` rises once max(``AGC_CFG.SETTLE``, 1) consecutive
windows fall inside the dead band in ``AGC_ACQUIRE``, and drops when the mode
changes. A window whose step is refused entirely at code 0 or 31 counts as
inside the band, so the AGC settles at the end of its range on a link that
needs more. With ``CTRL.AGC_EN`` = 0 no step is made, the back-off included, and
every window counts as settled, so a startup goes on at the held code.

``ctrl.backoff`` steps the code down by ``BACKOFF`` dB in the next cycle and
takes precedence over a window step in the same cycle. Every step is bounded
to codes 0 to 31 and, while compensation is on, to R - 23 to R + 8, the
range of the table. A step that meets a bound stops there and pulses
``regbus.ev_agc_limit``, so a 1 dB step at a bound is refused and a larger one
is shortened. With a dead band below 2 (0.5 dB), a 1 dB step can cross the
band and the AGC may not settle.

Line level and signal detect
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each x_c(n) is referred to the line by its own total gain G(n) in dB, which
is R - 16 while its tag has compensation on and code(n) - 16 otherwise. The
gain table is read at 7 - G, which keeps the index inside the table, and the
7 dB it adds is taken out in the constant below::

    u(n) = round(\|x_c(n)\| gain_table(7 - G(n)) / 2^8)
    S    = sum of u over a window of 4,096 samples
    LINE_LEVEL = clamp(round(4 (163.536 - 6.0206 log2 S)), 0, 255)   quarter dB

Windows are counted in ``sample.x_valid`` from reset and are never restarted,
because the referral makes every sample comparable. log2 is the leading one
plus the fraction f of the 8 bits below it, bent by 89/256 f (1 - f), which
is within 0.008 (0.05 dB) of the true value. ``ctrl.signal_present`` is
``LINE_LEVEL`` <= ``SD_THRESHOLD``, evaluated at the end of each window (every
546 us). The level reads 255 until the first window ends and for a silent
window, and 0 for a mean above 1 V.

The unit test (suite ``t1l_fe``, test ``line`` of ``make test``) finds every
window within 0.2 dB of the exact line-referred mean of its samples, from
8 dB to 62 dB below 1 V and across AGC steps and a back-off, and successive
windows of a steady noisy PAM-3 signal within 0.15 dB of each other.

Formats
~~~~~~~

==========================  =========  =============================================
Quantity                    Bits       Format
==========================  =========  =============================================
offset estimate o           34         s9.24 ADC codes
centered, x, x_c            14         s3.10
digital gain g              16         U4.12
AGC window sum              25         ADC codes
line sample u               22         \|x_c\| LSB times 2^4 10^(7/20) 10^(-G/20)
line window sum S           34
log2 of a sum               8 + 5, 6   8 fraction bits
==========================  =========  =============================================

Echo canceller
--------------

The echo canceller (``amq_t1l_ec``) models the echo path as 64 taps on the
local transmit symbols, delayed by the bulk delay D (``EC_DELAY``), and a
first-order tail section for the slow coupling tail beyond the last tap. A
multiply by a ternary symbol is an add, a subtract or nothing, so the filter
and the update run on eight add/subtract lanes without multipliers.

In this section s(n) is the transmit symbol of frame n (``sample.tx_symbol``,
0 while ``tx_active`` is low), r(n) = s(n - D), and h_k is tap k. Each tap is
held in a 26-bit accumulator H_k in s3.22. The tap value h_k, which the filter
uses and the readback shows, is H_k with its 10 lowest bits dropped.

===========================  ==========================================================
Module                       Contents
===========================  ==========================================================
``amq_t1l_ec``               step, update control, final sum, estimate register, the
                             tail section (``amq_tail``)
``amq_t1l_ec_history``       transmit history, bulk delay, delayed history, the
                             ``history_full`` counter
``amq_t1l_ec_regressor``     FFE-filtered symbols, their signs and the low-pass of the
                             signs for the decision-directed gear
``amq_t1l_ec_lane``          one lane, eight instances: eight taps, one filter adder and
                             one update adder
===========================  ==========================================================

Frame schedule
~~~~~~~~~~~~~~

Every activity of the canceller is tied to ``sample.slot`` and stops while
``sample.aligned`` is low. Lane l handles tap 8s + l in slot s, so slot s
holds the group of taps 8s to 8s + 7 for the filter and for the update.

==============  ======================================================================
Slot            Activity in frame n
==============  ======================================================================
0               The transmit and delayed histories shift, so r(n) enters. The
                estimate echo(n) is formed and registered. The update of the frame is
                decided, its step is formed from the error, and taps 0 to 7 are
                updated.
0 to 7          Lane l adds tap 8s + l into its partial sum for echo(n + 1) and
                updates the same tap. The filter reads a tap in the cycle that
                updates it, so it sees the value from before the update.
1               The tail gain is updated.
1 to 7, then 0  The filtered symbol v(n) is summed, FFE taps 2p and 2p + 1 in slot
                p + 1 and taps 14 and 15 in slot 0 of frame n + 1. Its sign enters
                the sign history at the end of that slot 0.
7               The tail state takes r(n + 1 - 64).
==============  ======================================================================

==========================================  =============================================
Signal                                      When
==========================================  =============================================
``sample.tx_symbol``, ``sample.tx_active``  read in slot 0
``sample.x_c``                              read in slot 0 (step) and slot 1 (tail),
                                            both x_c(n - 1)
``decision.valid``, ``decision.error``      read in slot 0 (step) and slot 1 (tail),
                                            both e(n - 6)
``decision.mse``                            read in slot 0, against ``MSE_EC``
``ctrl.strobe``, ``ec_every``, ``ec_dd``    read in slot 0
``ctrl.adapt_ec``, ``flush``, ``ec_clear``  read in every cycle, as are the ``CTRL`` bits
                                            and ``regbus.update_stop``
``equalized.coef``                          taps 2p and 2p + 1 read in slot p + 1, taps
                                            14 and 15 in slot 0
``echo.estimate``                           echo(n) registered at the end of slot 0 of
                                            frame n, held from slot 1 to slot 0 of
                                            frame n + 1
``ctrl.history_full``                       from slot 1, see Enables
==========================================  =============================================

Estimate
~~~~~~~~

The estimate is summed in units of 2^-12 and rounded to s3.10::

    S(n)     = sum over k = 0..63 of h_k r(n - k)  +  T(n)
    echo(n)  = sat14(floor((S(n) + 2) / 4))
    T(n)     = sat16(floor(G t(n) / 2^18))

The taps h_k are the values at the end of frame n - 2, because the lanes sum
taps 1 to 63 during frame n - 1 from symbols already known, and tap 0 is
read into a register in slot 0 of frame n - 1 and multiplied by r(n) when it
arrives in slot 0 of frame n. G is the tail gain (s3.12) at the end of frame
n - 1. The tail state t(n) (s1.18) is the low-pass of the symbols that leave
the last tap, with P = ``TAIL_POLE.EC``::

    t(n) = t(n - 1) + floor((r(n - 64) 2^18 - t(n - 1)) / 2^P)

The same schedule holds for every D, including D = 0, where r(n) = s(n) is
known only in slot 0 of frame n. ``CTRL.TAIL_EN`` = 0 leaves T out of the sum,
and ``CTRL.EC_EN`` = 0 makes the estimate register load 0, so the estimate for
every later sample is 0. A clipped estimate sets ``SAT_EC_COEF``, and a clipped
T sets ``SAT_TAIL``.

Updates
~~~~~~~

The update of frame f uses one error for all 64 taps and the tail gain. The
error is scaled to the accumulator LSB (2^-22) and shifted by the step μ with
rounding half up. A μ above 26 acts as 26 and gives a step of 0::

    d = floor((X + 2^(μ-1)) / 2^μ)      (d = X for μ = 0)
    H_k <- sat26(H_k + q_k d)

================  ==============================  ===================================
                  Direct gear (``ec_dd`` = 0)     Decision-directed gear (``ec_dd`` = 1)
================  ==============================  ===================================
Error             x_c(f - 1), X = x_c 2^12        e(f - 6), X = e 2^10
Step μ            ``MU_EC.DIRECT``                ``MU_EC.DD``, ``MU_EC.TRACK`` in TRACK
Regressor q_k     r(f - 1 - k)                    σ(f - 3 - k)
Tail regressor R  t(f - 1)                        w(f)
================  ==============================  ===================================

Here x_c and e are the integer codes of their formats (s3.10 and s3.12). In the
decision-directed gear the error has passed through the FFE. The broadcast in
frame f carries the symbol whose main sample is x_c(m), m = f - 6, and the
gradient of e(m) for tap k is the FFE output of the delayed symbols,
u_k(m) = v(m + 3 - k), with::

    v(i)  = sum over j = 0..15 of c_j r(i - j)
    σ(i)  = sign(v(i))                  (+1, 0 or -1)

v is summed exactly in 20 bits from the live FFE taps c_j, two per slot as the
schedule shows. Only its sign is kept, in a history of 66 entries, so the
regressor has a delay of 3 + k frames against the error and the precision of
one ternary symbol. The tail regressor w is the same low-pass as t, run on the
signs that leave the sign history::

    w(f) = w(f - 1) + floor((σ(f - 67) 2^18 - w(f - 1)) / 2^P)

The tail gain accumulator (s3.22) is updated in slot 1 by the tail section,
with E the error in s3.12 (x_c 4 in the direct gear) and μ_t = ``MU_TAIL.EC``::

    G_acc <- sat26(G_acc + floor(E R / 2^(8 + μ_t)))

A clipped tap sets ``SAT_EC_COEF`` and a clipped tail gain sets ``SAT_TAIL``.

Enables
~~~~~~~

The signal ``coef_update`` in ``amq_t1l_ec`` is the coefficient enable. It is
high in exactly the cycles that update taps: slots 0 to 7 of an update frame,
one group of taps per slot. The tail gain is updated when ``coef_update`` is
high in slot 1 and ``CTRL.TAIL_EN`` is set. Software writes and clears are not
counted in ``coef_update``.

An update frame starts in slot 0 when all of these hold:

* ``ctrl.strobe`` or ``ctrl.ec_every``;
* ``ctrl.adapt_ec``, ``sample.tx_active`` and ``CTRL.EC_EN`` high, and
  ``CTRL.FREEZE`` low;
* in the decision-directed gear, ``decision.valid`` with ``decision.mse``
  below ``MSE_EC``;
* no squash in the same cycle.

A squash is ``ctrl.flush``, ``ctrl.ec_clear``, an accepted tap write to index
0 to 63 or 96, ``regbus.update_stop``, a frame error, or ``sample.aligned``
low. The update goes on in slots 1 to 7 while the second item holds and no
squash comes. Once it stops, the rest of the frame is dropped, also in the
cycle of the squash. The gear and the step are taken in slot 0 and kept for
the frame. ``tx_active`` falling therefore freezes the canceller with its taps
kept.

An update is in flight from the cycle its error arrives. In the direct gear
the error x_c(f - 1) is registered at the end of slot 2 of frame f - 1, so a
squash or ``CTRL.FREEZE`` in any cycle from that slot 2 on also drops the whole
update of frame f. Reset and a low ``sample.aligned`` act in the same way, so
the first direct-gear update after either falls in the second aligned frame. In
the decision-directed gear the error arrives with the broadcast in slot 0 of
frame f and is used at once.

``ctrl.history_full`` counts frames with ``sample.tx_active`` high (counted at
the end of slot 0, cleared by a frame with it low, saturating at 127) and is
high while the count is at least 64 + D. With ``tx_active`` first high in frame
a, it rises in slot 1 of frame a + 63 + D, the first estimate whose 64 taps all
see transmitted symbols.

Software access
~~~~~~~~~~~~~~~

A tap write to index k (0 to 63) sets H_k to the value times 2^10 at the end of
its cycle, and index 96 does the same to the tail gain. ``ctrl.ec_clear`` zeroes
every tap and the tail gain, and wins over a tap write in the same cycle.
``ctrl.flush`` only drops the update in flight. Neither touches the transmit
history, the tail state or the sign history, because they follow the symbols
on the line and not the adaptation. Only reset clears them.

Choices
~~~~~~~

The decision-directed gear multiplies by the sign of the filtered symbol. The
regressor of every tap is a delayed copy of one filtered symbol per frame, so
two adders serve it, and the sign lets the update reuse the add/subtract lanes
of the direct gear. At the optimum the error carries no transmit symbol, so the
sign regressor settles on the same taps as the full one, only more slowly.

The decision-directed gear stands still on a broadcast whose MSE is not below
``MSE_EC``. The converged flag outlives a preset retry in TRAIN, and the new
preset starts with a closed eye and an MSE of 0xFFFF. Without the check the
gear took the errors of wrong decisions for echo, and the residual echo grew
until the MSE could no longer reach ``MSE_LOCK`` with any preset. The flag still
selects the gear, so the canceller resumes as soon as the eye opens again.

The step is taken from the error of the previous sample in slot 0, and not from
x_c(n) in slot 3, so that an update lies within the frame whose strobe allowed
it. In TRACK the coefficient enables then fall on one frame in ``DECIM``.

``EC_DELAY`` acts on the symbols entering the delayed history, so after a
change the history holds both delays for 64 frames. Change it in IDLE or with
the canceller stopped.

The reset value of ``MU_EC.DIRECT`` is 10. The direct gear leaves a residual
echo of μ 64 (2/3) / 2 of the far-end power, which the 1,000 m FFE raises by
about 1.4 against A². At a shift of 9 that share of the MSE alone is near
-12.5 dB, too close to ``MSE_EC`` for the converged flag to set. At 10 it is
near -15.5 dB, and the echo still falls by about 46 dB within ``ECHO_MIN``.

The reset value of ``MU_TAIL.EC`` is 5. The tail regressor is a low-pass of the
symbols whose power is about 2^-6.6 at the reset pole, so a shift of 10 would
give the tail gain a time constant near 97,000 symbols.

Feed-forward equalizer
----------------------

The feed-forward equalizer (``amq_t1l_ffe``) is a 16-tap direct-form filter on
the echo-cancelled samples, with its cursor at tap 3. Two multipliers compute
the filter over the frame and two more serve a delayed LMS update. The cursor
tap is set by a preset or a tap write and never adapts, because the slicer
level is the gain reference.

In this section x(n) is x_c(n) (``sample.x_c``, s3.10), c_j is tap j (s3.12)
and e(m) is the slicer error of the symbol whose main sample is x(m). Each tap
is held in a 28-bit accumulator C_j in s3.24, and c_j is C_j with its 12
lowest bits dropped. E, X and P below are the integer codes of their formats.

========================  ================================================================
Module                    Contents
========================  ================================================================
``amq_t1l_ffe``           sample history, coefficient accumulators, tap writes, preset
                          load, squash, step scale (``amq_t1l_dfe_scale``)
``amq_t1l_ffe_filter``    filter pass with two multipliers and two lane accumulators,
                          output rounding
``amq_t1l_ffe_lms``       update pass with two multipliers, step, saturation, settle
                          count, tracking tap
========================  ================================================================

Frame schedule
~~~~~~~~~~~~~~

The history has 18 entries and shifts at the end of slot 3, when
``sample.x_valid`` is high. From slot 4 of frame n to slot 3 of frame n + 1,
entry i holds x(n - i). The filter reads entries 0 to 15, and entries 16 and
17 serve only the update. Lane 0 handles taps 0 to 7 and lane 1 taps 8 to 15,
so a pair k is taps k and k + 8.

==========================  ==============================================================
Frame and slot              Activity
==========================  ==============================================================
Slot 4 of n to 3 of n + 1   Filter for f(n): pair k = (3 - s) mod 8 is multiplied in slot
                            s, pair 7 first. The products are registered and added into
                            the lane sums one cycle later.
Slot 5 of n + 1             The lane sums are joined, rounded, saturated and registered.
Slot 6 of n + 1             ``equalized.f_valid`` is high and f(n) is shown, held until
                            the next output.
Slot 0 of k                 A strobe starts the update pass of frame k and latches its
                            error, step and gear for slots 1 to 7.
Slot 0 to 7 of k            Update: pair k' = 7 - s is multiplied and written in slot s,
                            pair 7 first, so the last write falls in slot 7 of the strobe
                            frame.
==========================  ==============================================================

Both passes take the pairs in the same order. The update pass of frame k
writes each pair after the filter pass of f(k - 1) has read it and before the
filter pass of f(k) reads it, so every f(n) uses one set of taps, the one left
by the update pass of frame n.

=================================  =======================================================
Signal                             When
=================================  =======================================================
``sample.x_c``, ``x_valid``        written into the history at the end of slot 3
``sample.aligned``                 every cycle, low stops both passes
``decision.valid``, ``error``      slot 0
``ctrl.strobe``, ``ctrl.gear``     slot 0
``ctrl.adapt_ffe``                 every cycle, as are ``ctrl.preset_load``,
                                   ``ctrl.flush``, ``CTRL.FREEZE``,
                                   ``regbus.update_stop`` and ``regbus.tap_write``
``equalized.f``, ``f_valid``       registered at the end of slot 5, strobe in slot 6 while
                                   ``sample.aligned`` is high
``equalized.coef``                 the live taps c_j, also on ``regbus.ffe_coef``
=================================  =======================================================

Filter
~~~~~~

The products are exact and summed in 34 bits, then rounded half up to s3.12::

    f(n) = sat16(floor((sum over j = 0..15 of c_j x(n - j) + 2^9) / 2^10))

``equalized.f_valid`` is high only if at least 16 samples have entered the
history since ``sample.aligned`` last rose, so every output comes from a full
history. A clipped f(n) pulses ``regbus.sat_ffe[0]`` (``SAT_FFE_OUT``) in
slot 6. The strobe and the clip pulse are registered at the end of slot 5 and
then gated with ``sample.aligned``, so a frame error that drops alignment in
slot 6 itself also drops the output of that frame.

Updates
~~~~~~~

The pass of frame k uses the error of the broadcast in slot 0 of frame k,
e(m) with m = k - 6. The regressor of tap j is the sample that the tap
multiplied for that symbol, x(m + 3 - j) = x(k - 3 - j), read from history
entry j + 2 in slots 0 to 3 and entry j + 3 from slot 4 on::

    P    = E X
    D    = floor((floor(8 P / 2^μ) + 1) / 2)
    C_j <- sat28(C_j - D)

This is c_j <- c_j - 2^-μ e x, rounded half up at the accumulator LSB. The
step shift is taken in slot 0 and follows the preset scale s of the last
preset load::

    μ = min(max(M - 2 s, 0), 31)

M is ``MU_FFE.TRAIN`` in the acquisition gear and ``MU_FFE.TRACK`` in the
tracking gear. s (-3 to 3) is measured as in the decision unit (see Preset load
and software access in the next section) by a second ``amq_t1l_dfe_scale`` on
the same samples, latched at ``ctrl.preset_load`` and 0 after reset. A tap
write and ``ctrl.flush`` keep it. A clipped accumulator pulses
``regbus.sat_ffe[1]`` (``SAT_FFE_COEF``) in the cycle after its write.

In the acquisition gear the pass updates every tap but the cursor, 15 taps in
16 multiplier slots. In the tracking gear it updates one tap, taken round robin
over 0, 1, 2, 4, 5 up to 15 and back to 0. The round robin restarts at tap 0
on a preset load and on ``ctrl.flush``, and moves on only when a pass starts.

Enables and squash
~~~~~~~~~~~~~~~~~~

The signal ``coef_update`` in ``amq_t1l_ffe`` is the coefficient enable. Bit j
is high in exactly the cycle that writes C_j from the update pass, always in
slots 0 to 7 of the strobe frame. Loads and tap writes are not counted. A pass starts in slot 0 when all of these hold:

* ``ctrl.strobe`` and ``decision.valid`` are high;
* no squash in that cycle;
* three slot-0 cycles have passed since the last squash.

A squash is ``ctrl.preset_load``, ``ctrl.flush``, ``CTRL.FREEZE``,
``regbus.update_stop``, ``ctrl.adapt_ffe`` low, ``sample.aligned`` low, or any
accepted tap write, whatever its index, because a DFE tap or the level changes
the error as well. It drops the rest of the pass, blocks a write in its own
cycle and restarts the count of three frames. After a squash in frame k the
first pass starts in slot 0 of frame k + 4. Its error then comes from a filter pass
and a slicer that saw only the coefficients that followed the squash, so no
update is built on taps that are gone.

Software access
~~~~~~~~~~~~~~~

A tap write to index 64 + j sets C_j to the value times 2^12, the cursor
included. A preset load sets all 16 taps from the row of
``ctrl.preset_class`` and wins over a write in the same cycle, and a write wins
over an update. ``ctrl.flush`` keeps the taps and the history.

Presets
~~~~~~~

The preset table ``rtl/amq_t1l_preset_pkg.sv`` is generated by
``dv/tests/cases/gen_t1l_presets.py`` from the T1L cable models and rerun by
``make gen-check``. A row holds the 16 FFE taps, the 16 DFE taps, the level A
and the timing bias beta of one class. The FFE and the DFE section use it at
``ctrl.preset_load``, and the timing unit reads beta.

The sequencer picks the class from the far-end line level after echo
cancellation, so a class holds every cable whose line level lies in its range
at either transmit level, and a 1.0 Vpp cable shares a class with a longer
2.4 Vpp cable. The generator works on the nominal cables from 1 m to 1,000 m in
steps of 25 m at both levels, each scaled to a mean magnitude of 96 ADC codes
(the AGC target), with the standard noise and the 4B3T statistics.

* Beta sets where the timing detector settles. For each class it is chosen so
  that the worst 16/16-tap bound over the class cables, taken at their settled
  phases, is least, with no cable settling more than 48 of 128 phase steps
  from its own best phase.
* The taps are the 16/16-tap FFE/DFE that minimizes the summed MSE of the class
  cables at those phases, with correct past decisions and A = 0.5.
* A class must also serve the cables within 0.5 dB of line level outside its
  range, the accuracy of the line level.
* The thresholds keep the worst preset MSE of any cable within 0.1 dB of the
  least possible and, among such splits, make the class worsts summed in power
  least. The generator checks that ``CFG_RESET`` holds them.

=====  =====================  =====  =================
Class  Line level (dB below   Beta   Worst preset MSE
       1 V)
=====  =====================  =====  =================
0      under 11.50            0.178  -19.26 dB
1      11.50 to 16.50         0.396  -19.18 dB
2      16.50 to 24.75         0.592  -19.80 dB
3      24.75 and more         0.672  -19.86 dB
=====  =====================  =====  =================

The figures are the ones that the generator prints in ``make gen-check``
(``build/gen/t1l_presets.log``). ``python3 gen_t1l_presets.py --study`` in
``dv/tests/cases`` prints, for every cable and the two model variants, the
class, the settled phase, the preset MSE and the loss of the bound at the
settled phase against the best phase.

Choices
~~~~~~~

The presets hold DFE taps. A linear preset with the DFE taps at zero opens the
eye as well, but the way from it to the joint optimum runs along a very flat
valley of the MSE, in which the FFE hands the long cable tail over to the DFE,
and on long cables the LMS would need far more symbols than the startup allows.

The history holds two more samples than the filter needs, so the regressors of
the error, which arrives six frames after its main sample, are still in it.
Copying the regressors out would cost more flops than the two extra entries.

The filter and the update take their pairs in the same order, so each output
sees one coefficient set without a second bank. The cost is that an update
written in frame k first shows in f(k), a delay of six frames against the error
it came from, which the step sizes in use tolerate.

The step follows the preset scale because a far end 2^-s below the presets'
level shrinks both e and x by 2^-s, so e x and with it the rate of the update
fall by 4^-s. In the MASTER role on 1,000 m the far end reaches the FFE about
12 dB low, and without the scale the FFE would adapt 24 dB more slowly than the
steps were chosen for. The scale is measured again in the FFE rather than
passed over from the decision unit, because the units share no signal for it.

The update multiplies and writes a pair in the same cycle. The error arrives in
slot 0, and the eight pairs must be written by slot 7 so that every write of a
strobe falls in the strobe's own frame, which the power target counts. The
multiply, the step shift and the 28-bit subtract fit one cycle at 60 MHz.

Decision feedback equalizer and slicer
--------------------------------------

The decision unit (``amq_t1l_dfe``) subtracts 16 DFE taps on past decisions and
a far-end tail estimate from the FFE output, slices at ±A/2 and forms the
error. It adapts the DFE taps, the level A and the tail gain, estimates the
MSE, counts the decision activity, and drives the decision ports and the
decision broadcast.

In this section symbol m is the symbol whose main sample is x_c(m), so its FFE
output is f(m + 3). a(m) is its decision, y(m) the slicer input and e(m) the
error. d_k is DFE tap k (k = 1 to 16, s3.12), held in a 26-bit accumulator
D_k in s3.22. The level A (U4.12) is held in a 26-bit accumulator in U4.22,
the tail gain G (s3.12) in the tail section's 26-bit accumulator, and the tail
state t is s1.18. E is the integer code of an error in s3.12.

========================  ================================================================
Module                    Contents
========================  ================================================================
``amq_t1l_dfe``           decision history, slicer input, slicer, error, update control,
                          ports, broadcast, preset scaling, the tail section
                          (``amq_tail``)
``amq_t1l_dfe_taps``      tap accumulators and their update, sum lanes for taps 2 to 16
``amq_t1l_dfe_level``     level accumulator
``amq_t1l_dfe_scale``     mean of \|x_c\| and the scale of a preset load
``amq_t1l_dfe_mse``       MSE estimate
``amq_t1l_dfe_activity``  activity window
========================  ================================================================

Frame schedule
~~~~~~~~~~~~~~

The decision register and the 16 entries behind it shift at the end of slot 7.
A symbol is decided in slot 7 of frame m + 4, one cycle after its FFE output,
and the eight cycles from there to the ports are a plain delay.

========================  ================================================================
Slot                      Activity for symbol m
========================  ================================================================
0 to 7 of frame m + 3     Sum pass. Lane 0 adds tap s + 1 (s = 1 to 7) and lane 1 adds tap
                          s + 9 in slot s. The sum P(m) of taps 2 to 16 and the value of
                          tap 1 are registered at the end of slot 7.
7 of frame m + 3          The tail state takes a(m - 17).
6 of frame m + 4          f(m + 3) arrives.
7 of frame m + 4          y(m), a(m) and e(m) are formed and registered with the level
                          used.
0 of frame m + 5          The MSE estimate normalizes e(m).
1 and 2 of frame m + 5    The average takes it, and the MSE register follows.
7 of frame m + 5          ``dec_valid`` and ``dec_symbol`` show a(m).
0 of frame m + 6          The broadcast carries a(m), e(m), the level, the MSE after e(m)
                          and ``activity_low``.
========================  ================================================================

An update frame k writes all taps, the level and the tail gain at the end of
slot 7 of frame k, from the error e(k - 5) held since the end of slot 7 of
frame k - 1. The write falls between two sum passes, so each symbol sees one
set of taps, the one left by the update of frame m + 2.

=================================  =======================================================
Signal                             When
=================================  =======================================================
``equalized.f``, ``f_valid``       strobe read in slot 6, f read in slot 7
``sample.x_c``, ``x_valid``        the scale measurement, in slot 3
``sample.aligned``                 every cycle, low stops the unit
``ctrl.strobe``                    slot 0
``ctrl.gear``                      slot 7, for the steps
``ctrl.dec_enable``                slot 6
``ctrl.adapt_dfe``                 every cycle, as are ``ctrl.preset_load``,
                                   ``ctrl.preset_class``, ``ctrl.flush``, ``CTRL.FREEZE``,
                                   ``regbus.update_stop`` and ``regbus.tap_write``
``dec_valid``, ``dec_symbol``      registered at the end of slot 6, strobe in slot 7 while
                                   ``sample.aligned`` is high
``decision``                       registered at the end of slot 7, strobe in slot 0 while
                                   ``sample.aligned`` is high
``mse``, ``regbus.mse``            the MSE register
=================================  =======================================================

Slicer
~~~~~~

::

    P(m) = sum over k = 2..16 of d_k a(m - k)
    y(m) = sat16(f(m + 3) - P(m) - d_1 a(m - 1) - T(m))
    a(m) = +1 if 2 y(m) > A, -1 if 2 y(m) < -A, 0 otherwise
    e(m) = sat16(y(m) - A a(m))

A is the level held in slot 7 of frame m + 4. The comparison of 2y with A is
exact, so a slicer input on a threshold decides 0. The tail estimate is the
gain times the low-pass of the decisions that leave the last tap, with
P_t = ``TAIL_POLE.DFE``::

    t(m) = t(m - 1) + floor((a(m - 17) 2^18 - t(m - 1)) / 2^P_t)
    T(m) = sat16(floor(G t(m) / 2^18))

``CTRL.TAIL_EN`` = 0 leaves T out and stops the gain. A clipped y or e pulses
``regbus.sat_dfe[0]`` (``SAT_DFE_OUT``) in slot 0. A decision is valid when
its f(m + 3) came with ``equalized.f_valid``. Only valid decisions reach the
ports, the broadcast, the MSE and the activity count, in every state. A cycle
with ``sample.aligned`` low clears the note of a fresh FFE output and the
validity of the held decision, and it masks ``dec_valid`` and
``decision.valid``, which are registered and then gated with
``sample.aligned``. A decision from before a frame error therefore never
reaches the ports or the broadcast after the counter realigns, where its
latency would no longer be 48 cycles.

``ctrl.flush`` clears the validity of the held decision and of one made in its
own cycle, and it drops the broadcast registered or shown in its cycle. No
decision from before a restart or another return to IDLE therefore reaches the
MSE or an adaptive loop after the re-initialization. The activity count still
takes such a decision, because it describes the line.

Updates
~~~~~~~

The update of frame k uses n = k - 5, its error E = e(n) and the decisions
a(n - j). Each step is scaled to the accumulator LSB (2^-22) and rounded half
up::

    S(μ)   = floor((floor(E 2^11 / 2^μ) + 1) / 2)
    D_j   <- sat26(D_j + a(n - j) S(μ_d))                 j = 1..16
    A_acc <- min(max(A_acc + a(n) S(μ_l), 0), 2^26 - 1)   if a(n) is not 0
    G_acc <- sat26(G_acc + floor(E t(n) / 2^(8 + μ_t)))

The steps are ``MU_DFE``, ``MU_LEVEL`` and ``MU_TAIL`` (DFE fields), the
``TRAIN`` fields in the acquisition gear and the ``TRACK`` fields in the
tracking gear. The tail regressor t(n) is a copy of the state that formed
y(n). A clipped tap or level pulses ``regbus.sat_dfe[1]`` (``SAT_DFE_COEF``),
and the tail section pulses ``regbus.sat_dfe[2]`` (``SAT_TAIL``).

Enables and squash
~~~~~~~~~~~~~~~~~~

The signal ``coef_update`` in ``amq_t1l_dfe`` is the coefficient enable. It is
high in slot 7 of an update frame and writes the 16 taps and, with
``CTRL.TAIL_EN``, the tail gain. ``level_update`` is ``coef_update`` with a(n)
not 0 and writes the level. A frame is an update frame when all of these hold:

* ``ctrl.strobe`` in slot 0, with no squash in that cycle and three slot-0
  cycles since the last squash, as in the FFE;
* no squash from slot 0 to slot 7;
* decision n is valid.

A squash is ``ctrl.preset_load``, ``ctrl.flush``, ``CTRL.FREEZE``,
``regbus.update_stop``, ``ctrl.adapt_dfe`` low or any accepted tap write.

MSE estimate
~~~~~~~~~~~~

Each error is normalized by the level it was decided with, without a divide.
With p the position of the leading one of A and i the seven bits below it::

    R_i = round(2^23 / (257 + 2 i))                       i = 0..127
    n   = min(floor(4 |E| R_i / 2^p), 2^18 - 1)           2^18 - 1 if A = 0
    M  <- M + floor((n^2 - M) / 2^S)                      S = MSE_CFG.SHIFT
    MSE = min(floor((M + 2^15) / 2^16), 0xFFFF)

n is \|e\|/A times 2^17, so n^2 is the MSE sample with 16 fractional bits,
and M is its leaky average over about 2^S symbols. M starts at 0xFFFF times
2^16 after reset, ``ctrl.flush`` and a preset load. R_i is the reciprocal of
the middle of its mantissa bin, within 0.39 % over the bin, so the estimate is
within 0.04 dB of mean(e^2)/A^2 · 2^18 from -30 dB to -6 dB, apart from the
spread of the average itself. A single error counts up to \|e\| = 2A, 12 dB
above the ceiling of the register, so clipping does not bias the average below
-6 dB.

Activity
~~~~~~~~

The activity counter counts the nonzero decisions in a window of
2^``ACTIVITY.WINDOW`` valid decisions, saturating at 4,095. At the last
decision of a window ``activity_low`` takes the result of count <
``ACTIVITY.MIN``. It is high from reset until the first window has closed,
and ``ctrl.flush`` leaves it alone, because it describes the line and not the
adaptation. A smaller window closes the current one at once.

Preset load and software access
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A preset load sets the DFE taps and A from the row of ``ctrl.preset_class``,
multiplied by 2^-s (rounded half up and saturated, a clip pulsing
``SAT_DFE_COEF``), clears the tail gain and state and restarts the MSE. The
scale s (-3 to 3) is the power of two nearest to 192 / mean \|x_c\|, where the
mean is a leaky average over 256 symbols and 192 is the mean (96 ADC codes) at
which the presets were derived (``PRESET_MEAN``). The boundaries lie half an
octave apart from it, with 181/256 for 1/√2. In the SLAVE role the AGC keeps s
at 0.

A tap write to index 80 + k - 1 sets D_k to the value times 2^10, index 97
the tail gain and index 98 the level. A load wins over a write and a write over
an update. ``ctrl.flush`` returns the level to 0 and restarts the MSE, and it
keeps the taps and the tail gain until the next preset load.

Choices
~~~~~~~

The decision falls in slot 7 of frame m + 4, the cycle after the FFE output,
and not in slot 6 of frame m + 5 just before the ports. The previous decision
is then known for a whole frame before it is needed, so taps 2 to 16 are summed
by two add/subtract lanes during the frame before, tap 1 is added in the
decision cycle, and the MSE and the broadcast get the rest of the frame.

The update uses the unit's own newest error, e(k - 5), and not the broadcast
e(k - 6). It then lands in the strobe frame and between two sum passes, which
keeps every symbol on one set of taps without a second bank.

The preset scale exists for the MASTER role. There the AGC settles on the echo,
so on 1,000 m the far end reaches the FFE about 12 dB below the AGC target.
With the level of the table every decision would be 0, and the level, which
adapts only on ±1 decisions, would never recover. Scaling A and the DFE taps
by a power of two leaves the level within 3 dB of the truth, which the level
loop then takes up. The FFE taps are not scaled, because their format has no
room for 12 dB more and the cursor has to stay the gain reference.

Timing recovery
---------------

The timing recovery (``amq_t1l_tr``) runs a Mueller-Muller detector on x_c
and the decision broadcast. In the SLAVE role a second-order loop steers
``pi_code``, and in the MASTER role ``pi_code`` steps toward
``MASTER_PHASE``. The detector runs in both roles, and its mean is read in
``TR_MEAN``.

============================  ==========================================================
Module                        Contents
============================  ==========================================================
``amq_t1l_tr``                role and gear selection, beta, hold counter, hop, MASTER
                              retry move
``amq_t1l_tr_detector``       x_c history, detector output z, detector mean
``amq_t1l_tr_loop``           proportional and integral steps, lead, frequency
``amq_t1l_tr_phase``          ``pi_code`` register, step spacing, reset walk and force,
                              MASTER steps and dwell
============================  ==========================================================

The role is ``CTRL.ROLE`` in IDLE and ``ctrl.role`` in every other state, so
a MASTER phase is approached from reset on without waiting for a link.

Frame schedule
~~~~~~~~~~~~~~

==========  ====================================================================
Slot        Work in frame k
==========  ====================================================================
0           the broadcast brings a(m), m = k - 6, and z(m) is registered
1           the proportional and integral steps are formed from z(m)
2           the loop tick: the lead and the frequency update, and ``pi_code``
            may step one code, in both roles
3           x_c(k) enters the history
==========  ====================================================================

Detector
~~~~~~~~

In slot 0 of frame k the history holds x_c(k - 1) to x_c(k - 7), so::

    z(m) = x_c(m) a(m - 1) - x_c(m - 1) a(m) - a(m) round(beta x_c(m) / 2^9)

with beta in U1.9 and z in s5.10 (17 bits, full-scale units). The terms stay
under 8, 8 and 16, so z needs no saturation. A decision is used only when the
broadcast before it came exactly 8 cycles earlier and seven samples have
entered the history since ``sample.aligned`` last rose. beta loads from
``PRESETS[ctrl.preset_class].beta`` on ``ctrl.preset_load`` and resets to the
class 0 entry. A positive z means the sample is early, and the loop raises
``pi_code`` for it.

``TR_MEAN`` is a leaky mean of z with a leak of 2^-10 per decision (time
constant 1,024 symbols), read in s0.15 full-scale units and saturating. It
updates on every used decision in every state and role, and ``ctrl.flush``
clears it. Because beta scales with the signal, the zero of the mean is the
lock point of the loop at any gain.

SLAVE loop
~~~~~~~~~~

The loop runs in TRAIN, ECHO and TRACK with ``CTRL.TR_EN`` = 1, and in IDLE
and AGC it keeps its phase and frequency. At each tick::

    lead      <- sat(lead + f + [p] - step)           p = z 2^(6 - kp) codes
    f         <- sat(f + [i])                          i = z 2^(3 - ki) codes/symbol

The bracketed terms apply only when the detector is used: in TRAIN, ECHO and
TRACK, outside a hold, with a z formed in this frame. kp and ki are the
``TR_GAIN`` shifts of the gear (acquisition in TRAIN and ECHO, tracking in
TRACK), each product rounded half up. The hold is ``ctrl.tr_hold`` or the
``TR_HOLD`` frames after a preset load or a change of ``ctrl.gear``. In SLAVE
ECHO the sequencer holds the loop until the echo canceller's converged flag is
set, and the detector is used from then on. In a hold the frequency keeps
turning the phase.

A mean of the frequency register, with a leak of 2^-9 per detector update, is
kept beside it, and the first tick of every hold loads the register with that
mean. The register carries the detector noise, which in the acquisition gear
on a long cable is many ppm, and ECHO holds the phase for thousands of
symbols, so a hold started from a single noisy value would drift. The leak is
short because ECHO can start about 4,200 symbols after the preset load, while
the acquisition gear needs about 3,000 symbols to settle the frequency (a
detector slope of about 0.002 per code gives a natural frequency of 1.4e-3
per symbol with the reset shifts). A longer mean would still lag the settling
frequency when the hold starts. On a long cable the detector noise limits the
estimate at that point whichever leak is used, so the phase drifts by a few
codes in ECHO before the flag releases the hold.

The frequency integrates only while the slicer MSE of the broadcast
(``decision.mse``) is below ``MSE_LOCK``, and its mean updates with it. With
wrong decisions the two Mueller-Muller terms average to zero but the bias
term does not, so z is negative on average at every phase. An integrating
loop would wind the frequency to its bound, and a phase turning that fast
slips through the lock point faster than the proportional path can hold it.
The proportional path keeps running, so the phase moves on until the
decisions are right and the integrator starts from a phase near the lock
point.

After 4,096 frames of TRAIN with the detector in use and the MSE above
``MSE_LOCK``, the loop hops: ``pi_code`` steps up 64 codes, one per frame,
with the detector ignored, and the count starts again. The loop and the
adapting equalizer can settle together about half a symbol from the lock
point, with z averaging zero and the MSE high, and no detector update
leads out of that state. Half a symbol lands near the lock point, and a
second hop returns if it does not. A preset load, a flush or leaving TRAIN
ends a hop.

The lead is the loop phase ahead of ``pi_code``, with 24 fraction bits and a
range of 16 codes each way. The limiter raises ``pi_code`` when the lead is
half a code or more and lowers it when the lead is below minus half a code,
and the same tick takes the step out of the lead. The frequency f has 32
fraction bits and is bounded to 2^-5 codes per symbol (244 ppm), and it stops
integrating toward a lead held at its bound. A clipped step, frequency, lead or
mean pulses ``SAT_TR``. ``ctrl.flush`` clears the lead and keeps f,
``pi_code`` and beta.

The scales 6 and 3 keep the loop narrow with the reset shifts, because the
detector works before the FFE, where the intersymbol interference of a long
cable makes its noise many times its slope per code. The unit test (suite
``t1l_tr``, tests ``slave`` and ``slave_minus`` of ``make test``) locks from
0.4 symbol off within 3,000 symbols, holds the detector zero within 0.2 code
(0.5 code rms) at +-100 ppm, and turns the phase at the far-end rate in a
hold. With the MSE held above ``MSE_LOCK`` the same tests see the frequency
stand still while the phase follows, and in TRAIN a hop of 64 codes 4,096
frames later.

MASTER phase
~~~~~~~~~~~~

At each tick with no dwell running, ``pi_code`` steps one code toward
``MASTER_PHASE``, up when the register is higher and down when it is lower,
so a MASTER step never crosses the wrap between 127 and 0. Because
``adc_valid`` stays on ``clk``, a step across the wrap would sample one
far-end symbol twice or skip one.

In TRAIN and TRACK each step starts a dwell of max(``PHASE_DWELL``, 1)
frames, and ``ctrl.phase_busy`` is high from the step to the end of the dwell.
The next step comes at the tick after the dwell ends, so a write of
``MASTER_PHASE`` during a dwell takes effect then. Leaving TRAIN and TRACK ends
a dwell at once. ``regbus.ev_phase_done`` pulses one cycle after a dwell ends
with ``pi_code`` at ``MASTER_PHASE``, or after a step without a dwell that
reaches it. ``CTRL.TR_EN`` does not stop the MASTER steps.

On a MASTER preset retry the steps head for the code 64 from ``MASTER_PHASE``
instead (``MASTER_PHASE`` - 64 from codes 64 and above, + 64 below), and the
next retry turns them back. The register ``master_half`` selects the target,
toggles on a ``ctrl.preset_load`` whose state and previous state are both
TRAIN, and clears on ``ctrl.flush``. While ``master_moving`` is high, from the
retry until ``pi_code`` reaches the new target or TRAIN ends, the steps take no
dwell and ``regbus.ev_phase_done`` is masked. A MASTER run whose far-end cursor
lies about half a symbol from the fixed FFE cursor settles in TRAIN at a high
MSE from every preset, and the same run locks with the phase half a symbol
away, so a retry that only changes the preset fails again. The sequencer
clears the converged flag with the retry, and the echo canceller follows the
changed echo path in its direct gear while the equalizer trains.

Phase code and reset
~~~~~~~~~~~~~~~~~~~~

``pi_code`` is one register in ``amq_t1l_tr_phase``. A spacing counter counts
the cycles since it last moved, and a move is allowed only once 8 cycles have
passed. Loop and MASTER steps are made at the tick, so they come once per
frame, and the counter keeps that true when the slot counter realigns.

In reset the same counter times the walk: ``pi_code`` steps toward 0 as soon
as the spacing allows, codes 64 and above going up. From code 64 with a step
in the cycle before reset, the walk reaches 0 at the 512th reset cycle.

The force timer is a 512-stage fill register that shifts in ones while
``rst_n`` is low and clears in the first cycle after reset. When its last
stage is set, ``pi_code`` is forced to 0 and the spacing counter restarts. A
fill is used rather than a counter because it ends known after 512 cycles from
an unknown start, in simulation and in a netlist started from X, where a
counter would stay unknown. Its 512 flops load only in reset and in the one
clearing cycle. The fill, the spacing counter and ``pi_code`` during reset have
no reset of their own, because they must run while ``rst_n`` is low.

The loop has no coefficient updated on ``ctrl.strobe``. The frequency
register's enable is ``freq_enable`` in ``amq_t1l_tr_loop``, and it updates
once per frame in TRAIN and TRACK, in both gears.

Sequencer
---------

The sequencer (``amq_t1l_seq``) holds the state, the role in use, the echo
canceller converged flag and a few link flags, and counts every dwell and
timeout in symbols with five copies of one counter leaf
(``amq_t1l_seq_dwell``). It decides once per frame, at the frame end (slot 7
with ``sample.aligned`` high), so every state change lands on a frame
boundary, and the pulses it registers at that edge (preset load, echo clear,
back-off) fall in slot 0 together with the update strobe. Three requests act
in any cycle and take the state to IDLE at the next edge: ``CTRL.ENABLE`` = 0,
``CTRL.RESTART`` and a frame error. A frame error in IDLE keeps the state
there, so a link never starts in the frame that broke the spacing. Without
``adc_valid`` there is no frame end, so nothing else moves the state.

Frame schedule
~~~~~~~~~~~~~~

The decision broadcast arrives in slot 0. The sequencer notes it in
``decided`` and compares the MSE of that broadcast with the thresholds at the
frame end of the same frame. A frame end without a broadcast in its frame
fails every MSE condition, so it restarts every MSE dwell. The level inputs
(``signal_present``, ``history_full``, ``phase_busy``, ``activity_low``,
``tx_active``) are sampled at the frame end. ``agc_settled`` is caught in any
cycle while the AGC acquires, because the front end may show it between frame
ends.

=====================  =================================================================
Signal                 Value
=====================  =================================================================
``ctrl.strobe``        slot 0 of every aligned frame outside TRACK, and in TRACK of the
                       first frame and then of every ``DECIM``-th frame (0 acts as 1)
``ctrl.adapt_ffe``,    TRAIN, TRACK, and SLAVE ECHO once the flag is set, never with
``ctrl.adapt_dfe``     ``CTRL.FREEZE``
``ctrl.adapt_ec``      TRAIN, TRACK, SLAVE ECHO, and MASTER ECHO after its AGC part,
                       never with ``CTRL.FREEZE`` or ``CTRL.EC_EN`` = 0
``ctrl.ec_dd``         the converged flag
``ctrl.ec_every``      ``ctrl.phase_busy`` in TRAIN or TRACK
``ctrl.tr_hold``       IDLE, AGC, MASTER ECHO, and SLAVE ECHO until the flag is set
``ctrl.dec_enable``    TRAIN and TRACK
``ctrl.gear``          tracking in TRACK, acquisition elsewhere
``ctrl.agc_mode``      HOLD in IDLE, ACQUIRE in AGC and in MASTER ECHO until the AGC
                       has settled, CLIP elsewhere
``ctrl.preset_load``   slot 0 of the first TRAIN frame after AGC, MASTER ECHO or a
                       retrain, and of every retry
``ctrl.flush``         first cycle of IDLE, and the cycle after a restart in IDLE
``ctrl.ec_clear``      slot 0 after an ECHO restart
``ctrl.backoff``       slot 0 of the first SLAVE ECHO frame of a link
``ctrl.role``          ``CTRL.ROLE``, loaded in every IDLE cycle and held outside IDLE
=====================  =================================================================

``ctrl.tr_hold`` covers the states without valid decisions, apart from SLAVE
ECHO once the flag is set. There the equalizer adapts again, and a hold
through the rest of ECHO would let a frequency error of a few ppm walk the
phase by several codes. The hold of
``TR_HOLD`` symbols after a preset load or a gear change is counted by the
timing unit, which sees ``ctrl.preset_load`` and ``ctrl.gear`` itself.

The sequencer writes no coefficient. The power counter of the testbench counts
``ctrl.strobe`` together with the write enable of each adaptive unit.

Counters
~~~~~~~~

Each counter adds one at a frame end that meets its condition and returns to 0
at one that does not. It completes its dwell at the frame end at which it
reaches the limit (a limit of 0 acts as 1) and saturates at 2^20 - 1.

=============  ==============================================  ==================  ==========================
Counter        Condition at the frame end                      Limit               Cleared by
=============  ==============================================  ==================  ==========================
ready          broadcast, MSE below ``MSE_READY``, TRAIN or    ``READY_DWELL``     IDLE entry
               TRACK, ``rx_ready`` low
quality        TRAIN: broadcast, MSE below ``MSE_LOCK``, flag  ``LOCK_DWELL``      state change, preset load
               set or ``tx_active`` low. SLAVE ECHO: the
               same with the flag set. TRACK: broadcast, MSE   ``ALARM_DWELL``
               above ``MSE_ALARM``, ``phase_busy`` low
echo           broadcast, MSE below ``MSE_EC``, ``tx_active``  ``EC_DWELL``        IDLE entry, ECHO restart,
               and ``history_full`` high, flag clear, in                           retrain, MASTER preset
               TRAIN, TRACK or SLAVE ECHO                                          retry
state timer    every AGC, TRAIN and ECHO frame. The AGC part   ``TRAIN_TIMEOUT``,  state change, preset load,
               of MASTER ECHO counts to ``TRAIN_TIMEOUT``,     ``ECHO_TIMEOUT``,   ECHO restart, flag set in
               the rest of it to ``ECHO_MIN``                  ``ECHO_MIN``        ECHO, end of the AGC part
loss           signal detect low, or ``activity_low`` in       ``LOSS_DWELL``      IDLE entry
               TRAIN, ECHO or TRACK, never in IDLE or MASTER
               ECHO
=============  ==============================================  ==================  ==========================

The lock and the alarm dwells share one counter, because they never run in
the same state. The alarm count returns to 0 at every frame end in a phase
dwell, so the alarm after a MASTER phase step always needs ``ALARM_DWELL``
fresh symbols.

Choices
~~~~~~~

A SLAVE retrain with the transmitter on stays in TRAIN and runs the echo
canceller's direct gear beside the training, as the retrain rule asks. The
sequencer therefore enters ECHO from TRAIN or TRACK only outside a retrain
(the ``retraining`` flag, set by the alarm and cleared by TRACK or IDLE).
Without this exception a retrain would go straight on to ECHO and freeze the
equalizer.

In MASTER ECHO the far end is silent by design, so neither signal detect nor
the decision activity counts toward signal loss there, and the MSE does not
feed the converged flag. ``tx_active`` falling in MASTER ECHO returns to IDLE
without a ``SIGNAL_LOST`` event, so that the AGC part runs again on the echo
when the transmitter restarts.

A SLAVE ECHO that has set the flag but does not reach TRACK within
``ECHO_TIMEOUT`` symbols of the flag returns to TRAIN with the flag kept. The
TRAIN timeout and the remaining preset retries then bound the link, so the
startup never waits without a limit once the far end is present.

``CTRL.AGC_EN`` = 0 counts as a settled AGC, so a held gain code does not stop
the startup in AGC or in the AGC part of MASTER ECHO.

An AGC that has not settled within ``TRAIN_TIMEOUT`` symbols, in AGC or in the
AGC part of MASTER ECHO, is signal loss. Without this bound a level that keeps
the AGC stepping would hold SLAVE AGC until the signal detect drops, and MASTER
ECHO for ever, because signal loss is not counted there. The limit of TRAIN is
reused because it already sizes the longest wait for one adaptive loop, and
settling normally takes a few windows of 256 symbols. After the loss the link
starts again from IDLE with the AGC acquiring afresh.

A retry steps the preset class modulo four on purpose, so the retries walk the
classes cyclically from the class that the line level chose.

A MASTER preset retry also clears the converged flag, because the timing unit
moves the sampling phase half a symbol with it and the echo path changes. With
the flag kept, the decision-directed gear would stand still on the closed eye
and never follow. A SLAVE retry keeps the flag, since its echo path is fixed
relative to ``clk``.

Bounds
~~~~~~

The formal proof and the bound checker ``amq_t1l_seq_checker`` use these
bounds, with regular ``adc_valid``.

=============================================  ============================================
Cause                                          Bound
=============================================  ============================================
Frame error, restart, ``CTRL.ENABLE`` = 0      IDLE from the next cycle
Signal loss condition held                     IDLE at most 8 · max(``LOSS_DWELL``, 1)
                                               cycles after the condition becomes true
                                               (131,072 cycles at the reset value)
AGC acquiring, in AGC or MASTER ECHO           IDLE or the next state at most
                                               8 · max(``TRAIN_TIMEOUT``, 1) cycles after
                                               the acquire mode starts (327,680 cycles)
MSE above ``MSE_ALARM`` in every broadcast     TRAIN (or IDLE) at most
in TRACK, outside a phase dwell                8 · max(``ALARM_DWELL``, 1) cycles after the
                                               first such broadcast (131,072 cycles)
=============================================  ============================================

Startup schedule
~~~~~~~~~~~~~~~~

With the reset values of every dwell and timeout, the phases of the startup
take the symbols below. How long the AGC takes to settle depends on the front
end, and the sequencer only bounds it.

======  =====================  ==============================  =======  ========================
Role    Phase                  Leaves when                     Fastest  Limit
======  =====================  ==============================  =======  ========================
SLAVE   AGC                    the AGC has settled             512      40,960, then signal loss
SLAVE   TRAIN to ``rx_ready``  4,096 broadcasts below          4,096    163,840 (four presets),
                               ``MSE_READY``                            then signal loss
SLAVE   ECHO to the flag       64 symbols of history, then     4,160    131,072 (two timeouts),
                               4,096 below ``MSE_EC``                   then signal loss
SLAVE   ECHO to TRACK          8,192 below ``MSE_LOCK`` after  8,192    65,536 after the flag,
                               the flag                                 then TRAIN
MASTER  ECHO, AGC part         the AGC has settled             512      40,960, then signal loss
MASTER  ECHO, direct gear      8,192 symbols after the AGC     8,192    none, waits for the far
                               part, and far-end detect                 end
MASTER  TRAIN to the flag      4,096 below ``MSE_EC``          4,096    as TRAIN to TRACK
MASTER  TRAIN to TRACK         8,192 below ``MSE_LOCK`` with   8,192    163,840 from TRAIN
                               the flag                                 entry, then signal loss
======  =====================  ==============================  =======  ========================

In the SLAVE role the fastest path from the rise of ``tx_active`` to TRACK is
12,352 symbols. The worst case before TRACK or a fall-back is 196,607 symbols:
at most 131,071 without the flag and 65,536 after it, after which the
sequencer returns to TRAIN or declares signal loss. In the MASTER role the
fastest path from the far-end detect to TRACK is 12,288 symbols, and the worst
case before TRACK or signal loss is 163,840 symbols.

Register file
-------------

The register file (``amq_t1l_regs``) takes the APB phases from the shared leaf
``amq_apb_slave`` and decodes the word address in ``amq_t1l_regs_map``, a
combinational block that returns the read word, the next configuration and
the action requests of the addressed register. The configuration is one
register of type ``cfg_t`` with the reset value ``CFG_RESET``, so a new field
needs a line in the package, a place in the map and a line in the register
header ``sw/amq_t1l_regs.h``, whose reset values follow ``CFG_RESET``.

Transfer schedule
~~~~~~~~~~~~~~~~~

Every output of the block comes from a register, so the map is decoded in the
setup phase and ``prdata`` and ``pslverr`` are registered at its end. A write
lands at the end of the access phase, and the register bus pulses
(``regbus.restart``, ``regbus.tap_write``, ``regbus.update_stop``) and the
shadow capture are high in that access cycle, so the units act at the same edge
as the registers.

``regbus.update_stop`` marks an accepted write that sets ``CTRL.FREEZE`` or
``CTRL.RESTART``. Every adaptive unit counts it as a squash, because the new
``CTRL.FREEZE`` and the sequencer's flush act only from the next cycle, and an
update that lands at the end of the access phase must be dropped as well.

===============  ===============================================================
Phase            Action
===============  ===============================================================
Setup            map decoded from the address, the strobes and the write data;
                 error and read word registered at the end of the cycle
Access           response from the registers; an accepted write updates the
                 addressed register and pulses its action at the end of the cycle
===============  ===============================================================

Read data are therefore the values held in the setup phase, and the decision
on a ``TAP_WRITE`` uses ``STATUS.TAP_WRITE_OK`` of the setup phase. That is
safe, because the only state changes that can drop ``TAP_WRITE_OK`` at the end
of a setup phase are IDLE to AGC and IDLE to ECHO, and no coefficient adapts
in the first cycle of either.

A transfer whose setup phase fell in reset completes in the first cycle after
reset with read data 0, no error and no effect, because ``setup_seen`` records
that no setup phase was decoded.

Flags, interrupts and shadow
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The shared leaf ``amq_regs_sticky`` of Amlune-EQ's register file holds ``STICKY_FLAGS`` (two instances, the saturation
bits and the frame error) and ``IRQ_STATUS``. A set in the same cycle as a
clear of the same bit wins. The saturation vectors of the register bus map to
``STICKY_FLAGS`` bits as follows, element 0 first.

=====================  ==============================
Register bus           ``STICKY_FLAGS`` bits
=====================  ==============================
``sat_fe``             0 FE_GAIN, 1 EC_SUB
``sat_ec``             2 EC_COEF, 7 TAIL
``sat_ffe``            3 FFE_OUT, 4 FFE_COEF
``sat_dfe``            5 DFE_OUT, 6 DFE_COEF, 7 TAIL
``sat_tr``             8 TR
=====================  ==============================

``amq_t1l_regs_shadow`` keeps one 16-bit word per tap index, 100 words in
flops behind one enable, laid out in the order of the tap index space. The
capture copies the register outputs of the units, which still hold the values
from before any update at the same edge. ``TAP_DATA`` reads the word at
``TAP_INDEX`` through a plain multiplexer, sign-extended except the level and
the MSE. An index above 99 reads 0.

``TAP_WRITE`` keeps the last accepted write for readback. The register bus
carries the merged index and value of the write in progress together with the
``regbus.tap_write`` pulse, so a unit takes the value in the access cycle.

Shared leaves
-------------

Three small leaves are shared by several units, and ``amq_sat`` and
``amq_apb_slave`` are used by Amlune-EQ as well. Each is one file in both file
lists, so a change reaches every user at once.

==================  ==============================================================
Module              Contents
==================  ==============================================================
``amq_sat``         saturating narrowing of a signed value, with a clip flag
``amq_tail``        first-order tail section: low-pass of the symbols, adaptive
                    gain and estimate, used by the echo canceller and the DFE
``amq_apb_slave``   APB4 phases: ready, access strobes, word address and byte mask
==================  ==============================================================

Saturation
~~~~~~~~~~

``amq_sat`` is combinational. It passes a value that fits in ``OUT_W`` signed
bits and otherwise returns the nearest end of the range with ``clipped`` high.
The flag is raw, so each user qualifies it with the cycle in which the result
is used before it reaches ``regbus.sat_*``.

Tail section
~~~~~~~~~~~~

``amq_tail`` predicts a slow exponential tail from the symbols that leave the
last tap of its user. The state t (s1.18) is a low-pass of the symbol a, taken
when ``advance`` is high, with the pole 1 - 2^-P (P = ``pole_shift``)::

    t <- t + floor((a 2^18 - t) / 2^P)

The state stays within one symbol, so the sum needs no saturation. The gain G
is held in a 26-bit accumulator in s3.22, and ``gain`` shows its 16 upper
bits (s3.12). With E the integer code of the error in the user's format
(``OUT_W`` and ``OUT_FRAC``, s3.12 for both users) and R the code of the
regressor (s1.18), an update adds::

    G_acc <- sat26(G_acc + floor(E R / 2^(8 + μ)))

when ``OUT_FRAC`` is 12. The regressor is an input, because each user aligns
its own copy of the state with the error it uses. The estimate is
G t rounded down to ``OUT_FRAC`` fractional bits and saturated to ``OUT_W`` bits.

=================  ============================================================
Port               Action
=================  ============================================================
``clear``          zeroes the state and the gain at the end of the cycle, like
                   reset, and wins over a write and an update
``gain_write``     loads ``gain_value`` times 2^10, and wins over ``update``
``update``         adds the step above
``saturated``      a clipped gain in an update cycle, or a clipped estimate in
                   any cycle
=================  ============================================================

The echo canceller advances the section on the symbols r(n - 64) and never
clears it, because its state follows the transmitted symbols and not the
adaptation. The DFE advances it on the decisions a(m - 17) and clears it on a
preset load. Their sections give the regressor and the enable each one uses.

APB phases
~~~~~~~~~~

``amq_apb_slave`` registers ``rst_n`` into ``pready``, so no transfer is
accepted in reset and an access in the first cycle after reset completes. The
access phase is ``psel``, ``penable`` and ``pready`` together. The leaf also
clears the byte offset of ``paddr`` and expands ``pstrb`` into a bit mask and
the masked write data. The register file adds the map, the error response and
every register.
