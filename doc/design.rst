Amlune-EQ design
================

Amlune-EQ equalizes and slices the receive signal of one 100BASE-TX port. The
data path runs one symbol per cycle on the recovered symbol clock and never
stalls. A sample enters from the ADC, is conditioned in the front end, filtered
by the feed-forward equalizer (FFE), cleaned of narrowband tones, and sliced
with decision feedback. The decision leaves the block 12 cycles after its main
sample entered, whatever the state of the loops around the path.

::

              +--------+   +---------+   +---------+   +-------------------+
  adc_data -->| amq_fe |-->| amq_ffe |-->| amq_rfi |-->| amq_dfe           |--> dec_valid
              | offset |   | 16 taps |   | 2 tone  |   | 10 taps, slicer,  |    dec_symbol
  pga_gain <--| AGC    |   |         |   | cells   |   | error, MSE, MLT-3 |    dec_bit
              | BLW    |   +---------+   +---------+   +-------------------+
              +--------+        ^             ^             |
                   |            +-------------+----- decision broadcast
                   v                                        |
              +--------+                  +---------+   +---------+
  pi_code  <--| amq_tr |                  | amq_acq |   | amq_seq |
              +--------+                  +---------+   +---------+
                                                             |
  APB4 <------------------------------------------------> amq_regs

Units
-----

=========  ================================================================
Unit       Contents
=========  ================================================================
amq_fe     ADC input register, offset removal, AGC driving ``pga_gain``,
           signal detect, gain compensation, baseline wander (BLW) stage
amq_ffe    16-tap transposed FFE with per-tap power-down and preset load
amq_rfi    canceller stage and two tone cells
amq_dfe    10-tap DFE, adaptive-threshold slicer, error, erasure, MSE,
           MLT-3 decoding
amq_tr     Mueller-Müller detector, second-order loop, phase-step limiter
amq_acq    64-bin Goertzel scan that hands tones to free cells
amq_seq    state machine, gears, update strobe, power policy
amq_regs   APB4 slave, interrupts, shadow capture
=========  ================================================================

The top, ``amq_eq``, has flat ports and instantiates each unit once. The units
talk through SystemVerilog interfaces with modports: the conditioned sample
stream (``amq_sample_if``), the equalized stream (``amq_eq_if``, FFE to
canceller and canceller to DFE), the decision broadcast (``amq_dec_if``), the
sequencer's control bus (``amq_ctrl_if``), the acquisition-to-cell bus
(``amq_cell_if``) and the register bus (``amq_reg_if``). Every width and format
is defined in ``amq_pkg``.

Data path
---------

The front end registers the ADC code, subtracts the offset and BLW estimates,
applies the gain compensation, and saturates to the 12-bit conditioned sample.
It takes four cycles. The gain compensation is a constant table of inverse PGA
steps. It is 1 until the first lock, and afterwards undoes every AGC step from
exactly the first sample taken at the new gain.

The FFE is in transposed form. Every tap multiplies the current sample, and a
registered chain of partial sums adds the products, so the longest path is one
multiply and one add for any number of taps. The cursor is tap 3. Its
coefficient is held after a preset load and is the gain reference of the
equalizer, while the slicer level adapts. A pruned tap has its multiplier input
gated and its product register cleared and held, and its coefficient is kept
for the next unprune. The chain still carries the sum, so the latency does not
change.

The canceller stage subtracts the tone cells' estimates from the FFE output at
one fixed register stage. A free cell contributes exactly zero.

The DFE sums taps 2 to 10 one cycle ahead from registered decisions by adding
or subtracting each coefficient. Tap 1 closes the loop with the slicer in a
single cycle. The slicer compares y(n) with plus and minus half the level A.
The error e(n) = y(n) - A a(n) is registered, and with it the decision, the
slicer input, the erasure flag and the level form the decision broadcast that
feeds every loop.

Latency
-------

=====================  ======  ==========================================
Stage                  Cycles  Registers
=====================  ======  ==========================================
Front end              4       input, subtraction, gain, output
FFE look-ahead         3       precursor taps 0 to 2
FFE                    2       product, output
Canceller              1       canceller output
Slicer and output      2       decision, output
Total L                12
=====================  ======  ==========================================

The broadcast follows one cycle after the decision ports, so an adaptive loop
receives the error of a symbol 9 cycles after that symbol's main sample left
the front end.

Loops
-----

Automatic gain control
    The AGC measures the mean magnitude and the clipped samples over a window
    and steps ``pga_gain`` by one code per window toward its target. Once the
    link has locked it steps only on clipping or on a large change of the
    slicer level, and each of those steps is compensated digitally.

Offset and baseline wander
    Offset removal is a slow running mean of the samples. The BLW estimator
    predicts the wander from the decisions: a first-order low-pass at the
    transformer corner, built from two shifts, times a gain, plus a trim. Only
    the gain and the trim adapt from the slicer error, the gain by the sign of
    the low-pass state, and both loops stay far below the lowest tone that a
    cell takes, so a tone near 0.7 MHz is left to the cells. The prediction
    starts in TRAIN, because in BLIND the decisions are often wrong and a
    prediction from them would push the slicer further the same way. For the
    same reason a decision with a large error enters the low-pass as zero, so
    the wrong decisions under an uncancelled tone leave no line near DC for
    acquisition to take. The error is judged after a short mean of the outer
    decisions' level error has been taken out. A far-end amplitude step moves
    every outer error the same way and the mean absorbs it, while a tone
    splits the signs and leaves the mean near zero. The low-pass is a filter state that moves on every symbol, while the gain and
    trim registers share one enable, ``blw_update``, which in the slow gear is
    high in the same cycle as the FFE engine's write of the same strobe. The
    fast gear runs in BLIND and TRAIN only, and in TRACK the gain and trim
    update on the strobe alone, runs included, because the prediction follows
    a run by itself. The slow gain step grows with the strobe spacing in
    powers of two, so the gain keeps converging in TRACK at the rate it had
    in TRAIN, and a tone near DC meets long runs with a settled gain. A long run of one level freezes the other equalizer
    loops. The run detector must not take the swings of an uncancelled tone
    below about 2 MHz for runs. Such a tone pushes the decisions to one side
    for a few symbols in every period, and with the hold-off reloaded on every
    flag the equalizer and the scan would stay held until the MSE alarm
    retrains the link. A tone 6 dB below the signal turns no -1 decision into
    +1, so a run under such tones never shows the opposite outer level, while
    the same tones on live data show it within a tone period. A short flag
    that comes back within four hold-offs of the end of the last hold-off,
    with no flag of 32 cycles in that time and a decision of the opposite
    level in the last 128 symbols, is therefore a swing, and it ends the
    report. The flag's length and spacing alone cannot decide this, because
    uncancelled tones also break a real run into short flags. The window
    starts where the scan restarts its rest, so a scan and its rest that are
    shorter than four hold-offs finish before a tone that raises the flag
    only now and then is reported again. The corner register must match the
    transformer. At a corner twice the programmed one the prediction misses
    part of a long run's wander, and the tone cells lose 10 dB or more of
    their suppression across the run.

Timing recovery
    The Mueller-Müller detector works on the conditioned samples before the
    FFE, so that the timing equilibrium depends on the channel only and the
    adaptive FFE cannot drift against it. Its bias term beta x(n) a(n) scales
    with the signal amplitude, so the lock point does not move with the gain.
    A second-order loop drives the phase interpolator by at most one code per
    update and per cycle. In BLIND the frequency register is frozen and the
    proportional path carries the far-end offset as a small phase lag, because
    the wrong decisions of an unfitted preset make the phase slip and an
    integrator would follow the slips, sometimes to the wrong sign. Each
    register adds its step at full width and saturates the sum.

    In the tracking gear the detector skips every symbol whose own error or
    the error of the symbol before is 3A/8 or more. A tone that no cell
    cancels yet makes many decisions wrong, and on 100 m their detector
    outputs carried the phase half a symbol or more from its lock point before
    the cells locked. A decision is wrong only where the disturbance exceeds
    A/2, and its error is then A less the disturbance, so the limit drops
    every wrong decision whose disturbance is below 5A/8. It keeps right
    decisions with errors up to 3A/8, which a weak tone or a settling pull-in
    gives. The safe test of the tone cells, A/4, would also drop about a sixth
    of the symbols of a 10 m link while a weak tone pulls in, and the marginal
    pull-in of such a tone can then lose it. The loop keeps running on the
    remaining symbols, so the frequency register goes on following the far
    end. A timing hold for as long as the MSE is high would not do this,
    because soon after TRACK the frequency register can still be about 10 ppm
    off, and the phase then drifts through a hold of tens of thousands of
    symbols. The test looks at e, which holds the noise of the sample itself,
    so a test that dropped many symbols could bias z. On a settled link it
    drops none in the first 200,000 symbols of TRACK from 1 m to 100 m, so the
    lock point is that of the plain detector. The acquisition gear keeps every
    symbol, because it must pull the phase in from anywhere, and far from the
    lock point most errors exceed the limit.

    The detector slope after the AGC is lowest on the shortest cables of
    class 0, about 3.4e-4 to 4.4e-4 of full scale per code on 1 m and 5 m
    against 8e-4 to 1.4e-3 elsewhere. The tracking shifts are chosen for
    that slope: with ``KP_TRACK`` 8 and ``KI_TRACK`` 19 the loop has a
    damping of about 0.6 on 1 m and 1.0 on 100 m. With ``KP_TRACK`` 9 it
    was 0.35 on 1 m with a period of about 74,000 symbols, so the 5 to 10 ppm
    of frequency error left at the end of TRAIN swung the phase 4 to 5 codes
    off the detector zero for tens of thousands of symbols after lock. The
    frequency register has 32 fractional bits, so the integral step of the
    tracking gear is not rounded. Rounding it half up had added a constant
    frequency step that the loop could only cancel with a phase offset of
    about 0.7 codes on 1 m.

Equalizer adaptation
    One LMS engine with one multiplier serves all FFE taps in round-robin
    order. DFE taps update by adding or subtracting the scaled error. Updates
    happen on the sequencer's update strobe, once per symbol during startup and
    the prune policy and once every 16 symbols after. The FFE engine needs two
    cycles from the error to its write, so the DFE, level and slow BLW updates
    carry their operands two cycles further and write in the same cycle. The
    power target counts cycles with any coefficient enable, which therefore
    stays at one in 16.

Power policy
    After the settle dwell in TRACK the policy prunes taps in steps of rising
    threshold. Each threshold is a fraction of the cursor, applied by shift:
    FFE taps against the cursor coefficient and DFE taps against the level,
    which is the cursor's amplitude at the slicer, so one setting serves every
    preset gain. A step prunes every live tap below its threshold, lets the
    remaining taps take over at the acquisition step, settles them at the
    tracking step, and compares the mean MSE with a reference and a guard.
    Averaging over 4,096 symbols keeps the estimate's own noise well below the
    guard. The reference only falls from step to step, so the steps together
    cannot cost more than one guard. A failed step restores its taps and runs
    the re-adapt and settle parts once more, because the live taps have moved to
    cover the pruned ones and would otherwise leave the link worse than before
    the step. The guard is absolute in MSE units, so it allows a large relative
    rise on a short cable, where the MSE is far below what the slicer needs,
    and a small one on 100 m.

Tone cancellation
    Each tone cell runs a numerically controlled oscillator, a leaky complex
    LMS weight and a second-order PLL. The acquisition scan finds tones in the
    slicer error with eight Goertzel lanes and hands them to free cells. It
    whitens each bin by a constant table of the inverse MLT-3 spectrum and
    compares the peak with the mean of the other bins, leaving out the peak's
    neighbours, and with the bins two away, so that error from a misadjusted
    level or equalizer is not taken for a tone. A scan in which the error
    follows the decisions (a far-end amplitude step) or the front end reports a
    long run hands over nothing. A cell pulls in at a large step. In TRAIN
    and TRACK it adapts from the slicer error wherever the decision is safe,
    as the tracking gear does, until its weight first reaches the detection
    threshold. A spurious handover with no other tone uncancelled therefore
    leaves a weight near zero that adds nothing to the slicer input. The
    release count waits for the first settle window, because every pull-in
    weight starts from zero and a weak tone needs up to a hundred symbols to
    pass the release threshold. The cell is then released once its weight has
    stayed below that threshold for the release dwell, long before the pull-in
    timeout, so the scan can hand it a real tone sooner. An uncancelled tone
    makes many slicer errors large, and the canceller output taken there can
    carry an empty weight to the detection threshold. After that turn the
    weight sits near the release threshold, and the stray rule or the timeout
    ends the pull-in. A weight that shows a tone turns to the canceller output for the rest of the
    pull-in, because while a second tone is uncancelled many decisions are
    wrong, and the slicer error folds and holds products of the tones. A cell
    that turned back to the slicer error could grow on such a product and
    reach its tracking gear with no tone on the line. During the blind start
    the pull-in adapts from the canceller output throughout. That output is
    noisy enough to reach the detection threshold with no tone present, so a
    cell reports lock only after its weight has held above the threshold at
    the tracking step for a confirmation dwell. The threshold sits 12 dB over
    the tracking weight's noise floor. Two cells are duplicates only while
    their frequencies are closer than the beat that one weight follows to
    25 dB, so the cell freed by that rule leaves nothing uncancelled. Two tones in one bin can make the scan hand over the
    neighbouring bin, beyond the second tone, and the pull-in then runs on
    onto the tone that the other cell tracks. A pull-in that stays within the
    crossing distance of a tracking cell for 2,048 symbols is therefore freed
    before its large step splits that tone between the two weights. Two
    tracking cells closer than twice the weight's bandwidth share both tones,
    and each weight follows the other tone's beat. Their
    PLLs then narrow to a quarter of their tracking bandwidth and turn the
    frequency by the drift each learned in tracking, so that neither reads
    the other tone's beat as its own phase error. Closer than about 19 kHz
    even the narrow loop would read the beat, so cells that have measured the
    slope of their words hold their PLLs and coast through the centre on that
    slope. The slope is the change of the word over 65,536 tracking symbols,
    taken from the second such block on, and far steadier than the drift.
    The duplicate rule leaves such a pair alone until the slopes say that the
    words should have passed, because freeing a cell in a slow crossing
    leaves the second tone uncancelled while the tones separate. A cell whose
    tone was removed at the crossing coasts on and is released once its
    weight has decayed. A pull-in pauses while the front end reports a long run, and it
    freezes the equalizer for a bounded time only. During the blind start a
    pull-in runs beside the path, so a spurious peak costs the equalizer
    neither time nor noise. The scan waits for such a pull-in to end, because
    its tone stays in the error meanwhile and would be handed to the other
    cell as well. A cell whose frequency falls below a quarter bin
    is freed, because the residual wander of the baseline loop would
    otherwise hold it there.

Sequencer
---------

=======  =================================================================
State    Behaviour
=======  =================================================================
IDLE     waits for signal detect, decisions invalid
AGC      AGC at full rate, equalizer and timing idle
BLIND    cable-class preset, acquisition gear, adaptation on every symbol
TRAIN    decision-directed, decisions valid
TRACK    lock, tracking gear, prune policy and decimation after a settle dwell
MANUAL   software taps, timing and AGC running, decisions valid
=======  =================================================================

Signal loss, a software restart or clearing ``CTRL.ENABLE`` returns every state
to IDLE. Besides signal detect, the sequencer watches the decisions in
windows: a live line gives about one half of +1 and -1 decisions, in MLT-3
order. The DFE flags every decision that breaks the order (``amq_dfe_order``).
A window with too few outer decisions or too many violations is bad. TRAIN and
TRACK are entered only after a good window, and bad windows that add up to
the loss dwell in TRAIN or TRACK are signal loss. This catches a dead cable
whose tones the cells cancel (all decisions 0). The loss dwell outlasts the
acquisition of a radio keyed next to a live link and the MSE alarm dwell, so a
noisy live link retrains instead of dropping, and a dead cable with
uncancelled tones can leave TRACK by the same retrain. The window check then
keeps tones alone out of TRAIN. A stream of outer decisions only is bad too,
because the loops can turn tones alone into one held level.

A retrain follows the MSE alarm, and a broken link does not always hold its
MSE above the threshold. After a swap to a much shorter cable the timing
detector keeps the bias of the old preset, finds no lock point and turns the
phase through the whole symbol, so the MSE dips below the alarm each time the
phase passes the good region. The alarm count therefore runs on through dips
from the first symbol above the threshold, and only a clean stretch of
``ALARM_RELEASE`` symbols clears it.

Signal detect stays high on tones, so the sequencer also needs a way out of
BLIND. A round of four classes that ends without a handover while the last
window is bad is signal loss. A noisy live link hands over within its round,
and a live link whose MSE misses the threshold still gives good windows and
goes back to AGC. After a loss that signal detect did not see, IDLE waits for
the loss hold-off before it starts again, so tones alone do not restart the
AGC at once. A drop of signal detect ends the wait, because that is a cable
being changed. The conditions of each
transition are given in the interface
specification, section Operating states.

Reset
-----

The reset is synchronous. It does not load ``pi_code`` with 0 at once, because
a jump of the interpolator would shorten one period of the clock that the
block itself runs on. Instead the code walks to 0 one step per cycle, and a
64-stage shift register that fills during reset forces 0 at the end. Hold
``rst_n`` low for at least 65 cycles. The shift register has no reset, so after
power-up it may already read full and force the code to 0 in one step. That
can happen only in the first 64 cycles of the first reset, so hold the
power-up reset for at least 128 cycles, and every register is reset again
after the shortened period.

Tone verification
-----------------

Every top-level test runs a tone lock monitor that reads the plant and the
ports, never the cells' state. It fails any cycle in which ``tone0_lock`` or
``tone1_lock`` is high while the plant's tones cannot hold that cell's weight
at ``RFI_DET_THR``. A tone of line amplitude e at frequency f is taken to reach
the slicer with amplitude 0.5 · e · \|T(f)\| · \|F(f)\|, where 0.5 is the
reference slicer level, T the transformer high-pass and F the FFE of the MMSE
solution for the plant's cable. The tracking weight holds a tone that rotates
at Ω rad per symbol against the cell's word at β / sqrt(Ω² + β²) of its
amplitude, with β = 2^-(W_TRACK+1), and without a tone it decays by (1 - β) per
symbol. The monitor sums these amplitudes over the tones, lets the sum decay no
faster than the weight, and allows lock while 4096 times its square is within
6 dB of ``RFI_DET_THR``. The 6 dB cover the slicer level's spread around its
reference within the AGC dead band and one gain code, and the equalizer's
distance from its MMSE taps.

The tone corner cases run on several seeds each:

=============================  ==============================================  ==========================================
Tests                          Stimulus                                        Pass condition
=============================  ==============================================  ==========================================
``tone_removed_pullin``,       -6 dB tone removed when a cell takes it, or     no lock after the removal, cell freed
``tone_removed_tracking``      once its cell reports lock
``tone_empty_handover``        ``ACQ_DET_THR`` at 0, so the scan hands over    no lock
                               noise peaks
``tone_burst_handover``        twelve 1,536-symbol bursts of a tone            no lock
``tone_noise_100m``            line noise alone on 100 m, 120,000 symbols      no lock
``tone_weak``                  tone at \|w\|² of 40 LSB at a bin centre        lock within 40,000 symbols
``tone_dc_<f>_c<fc>_<cable>``  -6 dB tone at 0.5, 0.7 or 1.0 MHz, 20 kHz/ms,   25 dB within 40,000 symbols, then no
                               transformer corner 100 or 200 kHz with          decision error over 8,192 symbols
                               ``BLW_CORNER`` set to it, a 1,024-symbol run
                               every 8,192 symbols
``tone_cross_*``               two -6 dB tones crossing at 20 kHz/ms each      25 dB for each tone at every
                               way, one still and the other at 20 kHz/ms,      1,000-symbol point outside the crossing
                               5 kHz/ms between them, or from 0.8 bin apart    window, no decision error
``tone_cross_unkey``           one tone removed at the crossing, a new tone    the new tone reaches 25 dB within
                               keyed after the duplicate and release dwells    40,000 symbols
``tone_duplicate``             a tone stepped up while its cell's weight is    one cell freed, tone still at 25 dB
                               held, so the scan hands it to the free cell
``tone_start_<cable>_<n>``     one or two tones from link start, 10 m, 100 m   TRACK within 250,000 symbols of signal
                                                                               detect, then 25 dB
``tone_target_*``              the interference target, also at a quarter of   25 dB for each tone within 40,000
                               the symbol rate and halfway between bins at     symbols
                               ±200 ppm
``tone_track_run_*``           cells and scan off, -6 dB tones at 2.5 and      ``STATUS.RUN_FLAG`` set at every poll
                               5.0 MHz, or one at 4 MHz with a 200 kHz         from the 256th symbol of the run to its
                               corner, then a 1,024-symbol run at +1 in TRACK  end, taps and level unchanged
=============================  ==============================================  ==========================================

The crossing window is the one that the interface specification states: it
lasts while the tones are closer than 2^-W_TRACK/(2π) cycles per symbol and
for 16,384 symbols after. The tones are keyed 240 kHz apart (0.8 bin for
``tone_cross_wide``) and approach each other at 100 kHz/ms each, faster than
any requirement, until they near the window. Points are therefore checked from
40,000 symbols after keying and 8,192 symbols after the drifts of the case are
set. Near the window both cells share both tones, so each tone's suppression is
taken against the residual of both. Only the crossing at 20 kHz/ms each way
must keep both cells throughout.

Recovery outside the operating conditions
-----------------------------------------

A test whose stimulus lies outside the operating conditions of the
specification has a twin on the same seed that checks only that the link
recovers. The decisions must be right from a stated number of symbols after
the event with no retrain, or one retrain must follow when the alarm count
reaches ``ALARM_DWELL``, the link must lock again within 250,000 symbols, and
the next ``ALARM_DWELL`` symbols must hold no wrong decision and no second
retrain. Either way the alarm count of the MSE port must be 0 at the end.

===================================  ======================================  ======================================
Tests                                Event                                   Decisions right again within
===================================  ======================================  ======================================
``loops_amplitude_recovery_100m_*``  far-end amplitude step of +3, -3 and    491,520 symbols, three time constants
                                     -1.5 dB in TRACK on 100 m               of the DFE taps at the tracking step
``nyquist_tone_recovery``            tone at 62.45 MHz in TRACK on 10 m      40,000 symbols, the acquisition time
                                                                             of the interference target
===================================  ======================================  ======================================

Reset, register and scan verification
-------------------------------------

The reference model carries two sets of rules that the tests apply at the
ports and registers. The reset rules follow every output in every cycle of a
reset: the held values, the walk of ``pi_code`` toward 0 along the shorter way,
a code of 0 from the 65th cycle of reset, and at most one jump to 0 within the
first 64 cycles of the first reset after power-up. The scan rules follow
``STATUS`` and ``TONE_STATUS``, read back to back every four cycles. While a
cell pulls in during BLIND the scan must not run, and in TRAIN and TRACK a
pull-in holds it for its first ``RFI_FREEZE`` symbols only. Because a held
scan is dropped, every handover must come at least one whole scan
(1,024 · 2^``ACQ_CFG.AVERAGE`` symbols) after the scan was last held.

=========================  ================================================  ==========================================
Tests                      Stimulus                                          Pass condition
=========================  ================================================  ==========================================
``reset_power_up``         128-cycle reset from time zero with traffic, two  reset rules hold, the writes do not land,
                           writes held in reset, a 65-cycle reset in BLIND   first access after each reset completes
``reset_mid_traffic``      65-cycle reset, the shortest allowed, in MANUAL   reset rules hold, the walk covers the
                           at +200 ppm with ``pi_code`` 32 to 96             distance to 0, decisions before and after
``reg_map``                a pattern in every RW register, address bits      register model on every read, no alias
                           1:0 set, byte strobes, unmapped neighbours
``scan_pause_blind``,      one or two -6 dB tones from link start on 10 m,   scan rules hold, and at least one checked
``scan_pause_blind_two``   ``MSE_HANDOVER`` at 0 to hold BLIND, in the       handover and one BLIND pull-in are seen
                           ``_held`` variants every pull-in held to its
                           timeout by an unreachable ``RFI_DET_THR``
``scan_pause_track``       two -6 dB tones keyed in TRACK on 10 m, every     scan rules hold, and at least one checked
                           pull-in held to its timeout                       handover in TRAIN or TRACK is seen
``blw_registers``          10 m link start, ``CTRL.BLW_EN`` cleared in       ``BLW_GAIN`` at 0x1000 before TRAIN,
                           TRACK, software restart                           ``BLW_FAST`` only in BLIND and TRAIN, g and
                                                                             t held, reset values after the restart
``blw_retrain_hold``       10 m link, retrain from TRACK with                ``BLW_GAIN`` unchanged and ``BLW_FAST`` set
                           ``MSE_HANDOVER`` at 0, 40,000 symbols of BLIND    through BLIND
``blw_model``,             10 m and 100 m link start, gain shifts of 26 to   s, g, t, M, b and the saturation flag
``blw_model_100m``         31, other corners, ``BLW_EN`` and ``FREEZE`` in   equal the BLW model in every cycle,
                           TRACK, a retrain, every step shift at 0 with      ``BLW_GAIN`` and ``BLW_TRIM`` equal its g
                           long runs, restarts                               and t at the setup phase of every read
=========================  ================================================  ==========================================

The BLW model (``amq_blw_model`` in the reference model package) is written
from the specification's section on baseline wander correction. A probe bound
into the top feeds it the decision broadcast, the state, the strobe, the
re-initialization and the configuration of every cycle.

The Verilator runs of ``reset_power_up`` start from random register values on
three seeds. ``pi_code`` still starts at 0 there and is unknown in the
four-state simulator, so the walk is checked on the later reset, and the
power-up jump is left to the formal proof.
