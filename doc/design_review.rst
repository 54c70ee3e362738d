Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults that they could
show. A second reading of the plan against the requirements added the cases
S1 to S5, and a second review round after the first measurements added the
rows from R15 on. A review of the changes of a later round, which worked cases
through the changed rules of the specification, added R23 to R30. Every fault
below was fixed in the design unless its row says why not, and the last column
names the test or run that covers it. A case whose covering test does not pass
yet is in the known-issues list of the README.

.. list-table::
   :header-rows: 1
   :widths: 5 8 35 35 17

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R1
     - high
     - A reset in mid-traffic loads ``pi_code`` with 0 at once, so one period of the block's own clock shrinks by up to 4 ns. A restart that clears the phase does the same.
     - ``pi_code`` moves one code per cycle in every mode. Reset walks it to 0 and a 64-stage shift register forces 0; the minimum reset width is 65 cycles. Restart keeps the phase.
     - ``top/reset_mid_traffic``, ``top/loops_reset_track``, the timing proof of ``make formal``
   * - R2
     - high
     - Two tones at the full symbol level flag a quarter to half of the symbols as erased under a fixed threshold, and the cells and the scan starve.
     - Erasure needs \|e\| above an absolute threshold and above a multiple of a slow running RMS of e.
     - ``top/tone_am_bursts``, ``top/loops_bursts``
   * - R3
     - high
     - Before cancellation a quarter of the decisions are wrong, so a decision-directed cell cannot pull in from half a bin, and the equalizer adapts on wrong decisions.
     - A cell in pull-in adapts from the canceller output v(n) once its weight shows a tone, and in BLIND throughout. FFE, DFE and level freeze while any cell pulls in.
     - ``top/tone_target_10m``, ``top/tone_target_100m``, ``top/tone_from_start``
   * - R4
     - high
     - A cable swap leaves the cells subtracting weights fitted to the old equalizer, and a weight frozen in BLIND keeps reporting lock.
     - A preset load, IDLE and AGC zero every weight and drop lock. Lock is reported only while tracking.
     - ``top/tone_cable_swap``, ``top/tone_removed``, the tone cell proof of ``make formal``
   * - R5
     - high
     - A second tone close to a tracked one stays masked, two cells end on one tone after a crossing, and a cell whose tone vanishes before lock is never freed.
     - No mask around locked cells, a duplicate rule and a pull-in timeout.
     - ``top/tone_crossing``, ``top/tone_close``, ``top/tone_removed``
   * - R6
     - medium
     - With a rectangular dwell a tone halfway between bins leaks into the bin two away and is handed to a second cell.
     - Hann window before the Goertzel lanes, scan paused while a cell pulls in.
     - ``top/tone_half_bin_m200``, ``top/tone_half_bin_p200``
   * - R7
     - high
     - A PGA step in TRACK puts the level, taps, BLW and weights 11 % off, and tones bias the AGC.
     - In TRACK the AGC steps only on clipping or a large level change, and every step is undone digitally.
     - ``top/loops_pga_step``, ``top/loops_amplitude_step``
   * - R8
     - high
     - A long run at one level splits its DC between the BLW estimate, the DFE and the level, and a 0 symbol lands on the threshold when the run ends.
     - FFE, DFE and level freeze during a flagged run and its hold-off, so the BLW estimate takes the DC alone.
     - ``top/loops_long_run_10m``, ``top/loops_long_run_100m``
   * - R9
     - medium
     - A long timing hold at BLIND entry slides 0.8 UI at 200 ppm.
     - The hold is programmable and short, and the frequency register keeps turning the phase during it.
     - ``top/startup_100m_m200``, ``top/startup_100m_p200``
   * - R10
     - medium
     - A constant detector bias moves the lock point with the gain and the transmit amplitude.
     - The bias is beta · x(n) a(n), proportional to the signal, with beta per preset.
     - ``top/startup_1m_p200_amp105``, ``top/startup_100m_m200_amp95``
   * - R11
     - medium
     - One failed prune check restores all taps until a retrain that never comes.
     - A failed step restores only its own taps and ends the policy, so the taps of the steps that passed stay pruned. A pull-in, an AGC step or a timing hold pauses the policy and restarts the window in progress.
     - ``top/power_tone_check``
   * - R12
     - medium
     - In TRACK the level and the slow BLW update on most symbols.
     - Both update on the update strobe in TRACK.
     - ``top/power_10m`` (level and BLW update counts)
   * - R13
     - medium
     - An update in flight in the LMS pipeline lands after a preset load or a freeze and write, and overwrites the new coefficient.
     - Load, freeze and software write squash every update in flight.
     - ``ffe_lms/squash``
   * - R14
     - medium
     - On a pulled cable the AGC raises its gain and amplified noise passes a fixed energy threshold.
     - The signal detect threshold is referred to the line by the gain code.
     - ``top/loops_swap_100m_10m``, ``top/loops_swap_10m_100m``
   * - S1
     - high
     - On a dead cable that still picks up two cancelled tones, every decision is 0, the MSE looks excellent and lock stays. Tones alone can reach TRACK from IDLE.
     - A window of decisions with too few +1 and -1 symbols is signal loss, and TRAIN and TRACK need a normal density.
     - ``top/loops_dead_cable_tones``, ``top/loops_dead_cable_tones_early``
   * - S2
     - high
     - In a 1,024-symbol run the bias term beta · x(n) a(n) gives a large false timing error on every symbol and the phase walks a quarter of a symbol.
     - Timing ignores its detector, bias included, while a run is flagged and through its hold-off. The frequency register keeps turning the phase.
     - ``top/loops_long_run_10m``, ``top/loops_long_run_100m`` (PI movement during the run)
   * - S3
     - medium
     - Inverter bursts every 2,600 symbols void every prune check, so a bad prune is never undone.
     - Bursts do not void the window. Erased and guarded symbols are left out and the window extends until it holds enough clean symbols.
     - ``top/power_burst_check``
   * - S4
     - medium
     - Two tones crossing stay within the duplicate distance for longer than the duplicate dwell, and the weaker cell frees itself although its tone is present.
     - Two cells that locked apart before they met wait 16 times the duplicate dwell.
     - ``top/tone_crossing``
   * - S5
     - medium
     - Lock hysteresis reports lock for a fading tone below the detection threshold.
     - A retention flag keeps the cell on the tone, and lock is reported only while \|w\|² is at or above the detection threshold.
     - ``top/tone_lock_invariant``, the tone cell proof of ``make formal``

Second round
------------

The plan was changed for the misses measured on the first implementation, and
a reviewer with no part in the changes worked cases through them. The rows
below cover those changes. R16 replaces S4, and S7 extends S5.

.. list-table::
   :header-rows: 1
   :widths: 5 8 35 35 17

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R15
     - high
     - Far end unplugged with two tones keyed: the cells cancel them, every decision is 0, the MSE looks good and an all-zero stream breaks no MLT-3 rule, so the link reaches and holds TRACK. A loss dwell shorter than tone acquisition would also drop a live link while a radio is acquired.
     - TRAIN and TRACK are entered only after a window with a normal share of outer decisions and few MLT-3 order violations. Bad windows that add up to ``LOSS_DWELL`` (reset 81,920 symbols, longer than tone acquisition and the alarm dwell) in TRAIN, TRACK or MANUAL are signal loss.
     - ``top/loops_dead_cable_tones``, ``top/loops_dead_cable_tones_early``, ``top/loops_dead_cable_tones_uncancelled``, ``top/loops_tones_live_100m``
   * - L1
     - high
     - Dead cable with uncancelled tones: the equalizer adapts until the sliced tones keep the MLT-3 order, the windows turn good and the MSE alarm retrains first. BLIND never hands over, but signal detect stays high on the tones, so the sequencer cycles through BLIND and AGC with no signal loss. Heavy noise on a live link breaks the order as often, so the violation count alone cannot tell the two apart.
     - A round of four classes in BLIND that ends without a handover while the last activity window is bad is signal loss, at most ``ALARM_DWELL`` + 4 · ``BLIND_TIMEOUT`` + 1 symbols (262,145 with the reset values) after the MSE rises in TRACK. IDLE then waits for ``LOSS_HOLDOFF`` symbols of signal detect (reset 65,536) before AGC, and a drop of signal detect ends the wait. A noisy live link hands over within its round and still only retrains.
     - ``top/loops_dead_cable_tones_uncancelled``, ``top/loops_dead_cable_tones_early``, ``top/retrain_noise_10m``, ``top/loops_swap_100m_10m``, ``top/loops_tones_live_100m``, sequencer proof
   * - B1
     - high
     - 100 m at -200 ppm and 95 % amplitude: in BLIND many decisions are wrong, the phase slips and the frequency register follows the slips, sometimes to the wrong sign, so every class times out and the link does not lock within 250,000 symbols.
     - The frequency register integrates in BLIND only while the MSE is below ``MSE_HANDOVER``. Otherwise the proportional path carries the offset as a phase lag. The startup schedule of four classes fits the budget with 39,198 symbols to spare.
     - ``top/startup_100m_*`` at ±200 ppm and 95 % and 105 % amplitude, five seeds each
   * - R19
     - medium
     - A failed prune step restores only its own taps while the live taps keep what they took over from them. On 100 m the restored link's excess MSE is about 15 times that of the failed step, which breaks the accuracy target and can trip a retrain that repeats the same step.
     - After a failed step the re-adapt and settle parts of the window run once more with the restored taps, and then the policy ends.
     - ``top/power_failed_step_10m``, ``top/power_failed_step_100m``
   * - S6
     - medium
     - The FFE engine writes two cycles after the error while the DFE, level and slow BLW write in the cycle of the error, so one strobe enables coefficient registers in two cycles and the cycles with any enable come to 0.109 per cycle against the limit of 1/16.
     - The DFE, level and slow BLW updates carry their operands two cycles and write in the FFE engine's cycle, with the same squash rules.
     - ``top/power_10m``, ``top/power_10m_quiet`` (cycles with any coefficient enable)
   * - R16
     - high
     - Two tones locked 0.82 bin apart never count as held apart, so when they cross the weaker cell is freed again and again for 6 ms. Two tones 2 MHz apart, one unkeyed at the crossing: the two cells split the remaining tone and stay exempt forever, so a third tone finds no cell.
     - The duplicate rule keeps no history. The distance is the beat that one cell's weight follows to 25 dB at the tracking step (293 LSB, 2.19 kHz), so the cell it frees leaves nothing uncancelled. The dwell (16,384 symbols) outlasts a crossing at 20 kHz/ms each way and clears a true duplicate in time for a new tone. Farther apart both cells stay, and a cell without a tone is released by its weight.
     - ``top/tone_crossing``, ``top/tone_crossing_s2``
   * - S7
     - high
     - A tone removed while its cell is in pull-in: the weight, adapting from v(n) at the pull-in step, reaches the detection threshold on noise alone, the cell enters tracking and reports lock with no tone present.
     - Lock rests on tracking-gear evidence only. The retention flag needs 4,096 consecutive tracking updates at or above the threshold, over which any carried-over weight decays by e^-16, and the threshold stands 12 dB over the tracking weight's noise floor. A pull-in waits with a zero weight while a long run is flagged, and a cell whose word falls below a quarter bin, the band of the baseline-wander loop, is freed.
     - ``top/tone_removed``, ``top/tone_lock_invariant``, ``rfi_cell/pullin_noise``, ``rfi_cell/weak``, the tone cell proof of ``make formal``
   * - R17
     - high
     - The floor is a mean over bins that includes the tones, so two -6 dB tones stand at most 11.8 dB above it, while the error of a 1.5 dB far-end amplitude step has the MLT-3 spectrum and exceeds that in one bin in about 44 % of scans. No floor ratio admits the tones and rejects the step.
     - The peak is taken on the raw powers and compared whitened, by a constant table of the inverse MLT-3 spectrum capped at unity gain, with the mean of the other bins less the peak's two neighbours, and it must stand 6 dB over the lower of the bins two away. A scan in which e(n) · a(n) or e(n) · a(n - 1) has one sign on most symbols is void, because its error follows the decisions.
     - ``top/loops_amplitude_step``, ``top/tone_target_10m``, ``top/tone_target_100m``
   * - R18
     - high
     - At the 200 kHz transformer corner an error-driven BLW loop needs about 800 kHz of bandwidth to hold a long run's wander away from the slicer threshold, and at that bandwidth it takes in a tone near 0.7 MHz, so the cells lock near DC where no tone is.
     - The wander is predicted from the decisions through a first-order low-pass at the programmed corner, times an adaptive gain, plus an adaptive trim. Both adapt far below the tone band, the prediction starts in TRAIN, and in TRACK the gain and trim update on the strobe only, runs included.
     - ``top/tone_near_dc``, ``top/loops_long_run_10m``, ``top/loops_long_run_100m``, ``top/blw_bound``
   * - R20
     - high
     - A decision whose error passes A/4 enters the BLW low-pass as 0. After a -3 dB far-end amplitude step in TRACK on 10 m the error of every outer decision passes A/4 until the level follows, the low-pass takes the right decisions as 0, the predicted wander collapses and 382 decisions are wrong (72 after a -1.5 dB step on 100 m).
     - Each outer decision is judged after a mean of the level error over 2^6 outer decisions has been taken out. An amplitude step moves every outer error the same way against its sign and the mean absorbs it within about 10 decisions, while the wrong decisions under a tone have errors of both signs and stay out.
     - ``top/loops_amplitude_step_10m_m3``, ``top/loops_amplitude_step_100m_m1p5``, ``top/loops_amplitude_recovery_100m_m1p5``, ``top/tone_removed``, ``top/tone_am_bursts``, ``top/tone_removed_tracking``. A -1.5 dB step on 100 m is outside the operating conditions of the specification and still makes 6 decisions wrong until the DFE taps follow.
   * - R21
     - high
     - Two tones crossing at 20 kHz/ms each way, both cells locked. Closer than twice the weight's bandwidth (77.7 kHz) each weight follows the other tone's beat at more than -7 dB, and the tracking PLL, whose natural frequency is close to that bandwidth, reads the beat as phase error. The PLLs trade the tones, and outside the crossing window a tone is left 12 to 23 dB down, with decision errors on some seeds.
     - Between ``RFI_DUP_DIST`` and ``RFI_CROSS.DISTANCE`` (77.7 kHz) both tracking cells run a crossing gear: PLL shifts 4 larger than in tracking, and the frequency turned every symbol by the drift that each cell learned in tracking while the other cell was far. Each cell stays on its own tone. Within ``RFI_DUP_DIST`` the tracking gear returns, so a cell whose tone was removed at the crossing joins the other one and the duplicate rule frees it.
     - ``top/tone_cross_*``, ``top/tone_cross_unkey``, the tone cell proof of ``make formal``
   * - R22
     - high
     - Two tones that cross at 5 kHz/ms between them, or one still and one at 20 kHz/ms, stay within ``RFI_DUP_DIST`` far longer than ``RFI_DUP_DWELL``, so the duplicate rule frees a cell mid-crossing. The remaining weight cannot follow both tones once they separate, and 7 to 9,695 decisions are wrong until a scan hands the second tone back. At 20 kHz/ms each way the two narrow PLLs read each other's beat near the centre and merge, with the same result.
     - Each cell measures the slope of its word over 2^16 tracking symbols. Two tracking cells with valid slopes coast from ``RFI_CROSS.DISTANCE``/4 apart until they are ``RFI_CROSS.DISTANCE``/2 apart, and a coasting cell holds its PLL and turns its frequency by its slope. The duplicate rule waits for a predicted travel of 4 · ``RFI_DUP_DIST`` (at most 16 dwells), and the release count holds within 4 · ``RFI_DUP_DIST``. A tone removed at the crossing is released by its weight, later than the duplicate dwell.
     - ``top/tone_cross_*``, ``top/tone_crossing``, ``top/tone_duplicate``. A crossing at 5 kHz/ms is outside the operating conditions of the specification, and two of its seeds (``top/tone_cross_slow_s4``, ``_s5``) still miss the crossing check.
   * - R23
     - high
     - Two uncancelled tones 6 dB under the signal (2.5 and 5.0 MHz), or one at 4 MHz at the 200 kHz corner, and a 1,024-symbol run at +1. The tones break the run's flag into pieces of 1 to 29 cycles that come back every 30 to 50 cycles, never 32 cycles long, so every rise after the first is taken as a tone swing and nearly all of the run goes unreported while the equalizer adapts on it. A slow mean of the decisions over 2^7 symbols does not separate the cases, because a 0.6 MHz tone just after keying holds it at up to 0.41 and the run at 0.45 to 0.6.
     - A rise is a swing only while a decision of the level opposite to the flag's sign has been made in the last 128 valid symbols, and the swing ends when the flag is set while no such decision has been made. A run of one level never shows the opposite level under tones 6 dB down, and live data under the low tones shows it within 80 symbols of every flag.
     - ``top/tone_track_run_two``, ``top/tone_track_run_one_c200k``, ``top/tone_track_low_*``
   * - R24
     - medium
     - A tone whose flags come back slightly more than 4 · ``RUN_HOLDOFF`` after the last flag. The swing window was measured from the drop of the flag, while the scan needs the hold-off, ``ACQ_REST`` and its dwells after it (3,072 plus the hold-off at the reset values), so every such flag was reported and dropped the scan in progress.
     - The window runs for 4 · ``RUN_HOLDOFF`` cycles from the end of the hold-off, reported or not, and the specification requires ``ACQ_REST`` plus the scan to be below 4 · ``RUN_HOLDOFF``.
     - ``top/tone_track_low_*`` and ``top/loops_long_run_*`` still pass. No test sets a flag gap between four and five hold-offs.
   * - R25
     - medium
     - A weak tone (\|w\|² of 40 LSB, a quarter to half a bin off) handed to a cell with ``RFI_REL_DWELL`` at 45 or less. The release count ran from the first symbol of the pull-in, when w = 0, and the weight first passes ``RFI_REL_THR`` only after 46 to 88 symbols, so the cell was freed before it could grow and the tone was handed over again on every scan. A dwell of 0 freed every handover at once.
     - The release count of a pull-in starts at its 512th symbol, counted from the handover or the end of the last pause, a dwell of 0 acts as 1, and the specification requires ``RFI_REL_THR`` at or below ``RFI_DET_THR``.
     - ``rfi_cell/weak_short_dwell``
   * - R26
     - medium
     - An empty pull-in after the turn to v(n), or one handed a fold bin while a -6 dB tone is still uncancelled. Its weight sits near ``RFI_REL_THR`` on the noise of v(n), so the release rule almost never frees it, and the stray rule or the pull-in timeout ends it after 2,100 to 16,384 symbols.
     - None in the design. Skipping the symbols with \|e\| of A/4 or more before the turn kept a -6 dB tone 0.4 bin off from growing its weight within 16,384 symbols, and a release against ``RFI_DET_THR`` after the turn frees almost no empty pull-in either. The specification states what holds. Such a pull-in adds only its small weight to v(n), so the decisions stay right.
     - ``top/tone_track_removed_30mk*``, in the known-issues list of the README
   * - R27
     - medium
     - T1L: a ``FREEZE`` write, then a software tap write accepted in the next frame while an update from an earlier strobe is still in flight. If only updates that land in the access phase of the freeze were dropped, the late update would overwrite the written tap.
     - No fault. An update that lands after the access phase meets ``CTRL.FREEZE`` at 1 and is dropped as well, so the freeze drops the update in flight as the specification states. This round added the access phase itself.
     - ``t1l/meet_equalizer_request``, ``t1l/plan_meet_freeze_update``, ``t1l/plan_meet_restart_update``
   * - R28
     - low
     - The bound of the settled link left out the cycle of each prune step and the cycle in which its timing hold starts, so the policy could end up to 10 symbols after the stated 180,364.
     - The bound counts both cycles per step (180,374 with the reset values).
     - The specification, section Settled link. No test measures the bound itself.
   * - R29
     - low
     - T1L preset scale at a mean of exactly 135.75 or 271.5: the words "nearest power of two" and the stated range disagree at the edges.
     - The specification gives the comparisons that decide s, which are those of the design.
     - The specification, section Equalizer
   * - R30
     - low
     - After saturated samples the wider MSE average can hold the port at 0xFFFF for up to 532 symbols longer than before, four times in a BLIND round.
     - None needed. The 2,128 symbols fit in the 39,198 that the startup schedule leaves.
     - ``top/startup_*``

Changes from measured cases
---------------------------

The rules below were changed for a case that a test measured on the
implementation. They were not part of a review round.

.. list-table::
   :header-rows: 1
   :widths: 5 8 35 35 17

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - A1
     - high
     - Cable swapped from 100 m to 10 m in TRACK with a locked cell. The timing detector keeps the bias of the 100 m preset, finds no lock point and slews the phase through a symbol about every 2,000 symbols, so about 8 % of the decisions are wrong. The MSE averages just above ``MSE_ALARM`` but falls below it for up to about 2,500 symbols on every turn, so a dwell of consecutive symbols never completes. No retrain came within 100,000 symbols on 7 of 9 seeds.
     - The alarm count starts at the first symbol above ``MSE_ALARM`` and runs on through dips. Only ``ALARM_RELEASE`` consecutive symbols at or below the threshold (reset 4,096) return it to 0, so a retrain comes at most ``ALARM_DWELL`` symbols after the first rise unless the link recovers.
     - ``top/tone_cable_swap`` and ``_s2`` to ``_s9``, ``top/retrain_alarm_10m``, ``top/retrain_noise_10m``, sequencer proof

Open points of the baseline-wander section
------------------------------------------

Writing the reference model of the baseline-wander estimator from the
specification left the points below open. Each is answered in the
specification, section Baseline wander correction, unless another section is
named, and the model (``amq_blw_model``) follows the answer.
``top/blw_model`` and ``top/blw_model_100m`` compare the model with the design
in every cycle and read ``BLW_GAIN`` and ``BLW_TRIM`` against it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 45 10

   * - Id
     - Open point
     - Answer
     - Covered by
   * - Q1
     - The values of M and N after reset and re-initialization, and b in the cycle of a re-initialization.
     - M = 0 and N restarts as after a strobe symbol. The estimate formed in the cycle of the re-initialization still uses the old t.
     - ``top/blw_model``
   * - Q2
     - Which events re-initialize the estimator, in which cycle, and what happens to gain and trim updates in flight.
     - The end of the first cycle of IDLE, or of the cycle after the access phase of a restart written in IDLE. Every update in flight is dropped.
     - ``top/blw_model`` for the dropped updates. The model takes the cycle of the re-initialization from the sequencer and checks only that it falls in IDLE, and the run writes no restart in IDLE.
   * - Q3
     - The order of the updates of one symbol: which s and M its test and gain step take, and what two updates in flight do to each other.
     - Both take s and M as held in the cycle of the broadcast, which move at its end. A write adds its step to the g and t held in its write cycle, so updates in flight add up.
     - ``top/blw_model``
   * - Q4
     - Whether a preset load (class change or retrain) resets the estimator or drops its updates, as the table of requests that meet says of every update in flight.
     - Neither. A preset load leaves s, g, t, M and N alone and a BLW update in flight lands. The table of requests that meet drops only the equalizer updates and lets a BLW gain or trim update land.
     - ``top/blw_model``
   * - Q5
     - Whether ``CTRL.FREEZE``, a long run, a tone pull-in or a tap write stop the estimator, and what happens to an update in flight when ``CTRL.BLW_EN`` clears or the state leaves BLIND, TRAIN and TRACK.
     - None of them stops it. The state, ``CTRL.BLW_EN`` and the fields are those of the cycle of the broadcast, and an update taken there lands.
     - ``top/blw_model``
   * - Q6
     - How N counts a strobe on an invalid symbol and symbols on which the estimator does not run.
     - N counts valid symbols only, whether or not the estimator runs, and only a valid strobe symbol restarts it.
     - ``top/blw_model``
   * - Q7
     - Saturation of s and M, and the rounding of the gain step at large shifts.
     - s and M cannot leave their ranges. For a gain shift of 26 and above the step is not rounded, and its value is stated.
     - ``top/blw_model``
   * - Q8
     - The cycle in which a clipped write or a clipped estimate sets ``SAT_FLAGS`` bit 7.
     - One cycle after a clipped write, also when a re-initialization drops the write, and two cycles after the cycle whose values form a clipped estimate.
     - ``top/blw_model`` for clipped writes. Neither run clips the estimate.
   * - Q9
     - When ``BLW_GAIN`` and ``BLW_TRIM`` sample g and t. The section said the access phase, the APB section the setup phase.
     - The setup phase, like every register.
     - ``top/blw_model``, ``top/blw_registers``

T1L receiver
------------

The plan of the T1L receiver was reviewed in the same way before its design
work, by a reviewer who had no part in it and read the requirements, the T1L
plan and the parts of the Amlune-EQ plan that it borrows. Every fault below was
fixed in the plan before the RTL was written. A case whose covering test does
not pass yet is in the known-issues list of the README.

.. list-table::
   :header-rows: 1
   :widths: 5 8 35 35 17

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - T1
     - high
     - SLAVE on 1,000 m. The 12 dB gain back-off at the start of ECHO comes before the first lock, so nothing undoes it. The far-end symbols fall to a quarter of the level against thresholds at half of it, almost every decision is 0, and the link is declared lost and restarts into the same back-off. A second rise of ``tx_active`` backs off again.
     - Every PGA step from the end of AGC settling until IDLE, the back-off included, is undone by a digital gain from the first sample at the new code. The back-off comes once per link, the digital gain returns to unity in IDLE, and after settling the AGC steps both ways on clipping.
     - ``t1l/t1_backoff_slave_1m``, ``t1l/t1_backoff_slave_1000m``, ``t1l/t1_tx_toggle_slave_1000m``, ``t1l_fe`` unit suite
   * - T2
     - high
     - SLAVE. ``tx_active`` drops 2,000 symbols into ECHO with the echo still 8.5 dB over the far end. Without the echo the MSE dwell grants the decision-directed gear and TRACK. When ``tx_active`` returns the eye is closed, the slicer error carries no echo gradient, the alarm retrains into TRAIN with the taps kept, and TRAIN never ends.
     - The canceller keeps a converged flag, set only by the MSE dwell while ``tx_active`` is high with a full transmit history. The direct gear runs whenever the flag is clear. IDLE, an ECHO restart and every retrain clear it with the taps kept, and ``tx_active`` falling in ECHO returns to TRAIN.
     - ``t1l/t2_tx_drop_echo_raise_train``, ``t1l/t2_tx_drop_echo_raise_track``, ``t1l/t2_retrain_cable_swap``
   * - T3
     - high
     - MASTER in TRACK on 1,000 m. A software write moves the phase register by 16 codes at once, so the ADC moves against the DAC and the echo is left between +6 and -1 dB of the far end, which closes the eye. One code alone leaves it 17 to 25 dB under the far end.
     - A phase write is applied one code at a time, and each step is followed by a dwell of ``PHASE_DWELL`` symbols in which the canceller adapts on every symbol and the MSE alarm is held.
     - ``t1l/t3_master_phase_write_1000m_1v0``, ``_2v4``
   * - T4
     - medium
     - The 16-tap FFE on two multipliers uses all 16 slots of the frame, so no slot is left to update 15 taps every symbol in TRAIN. A third multiplier leaves seven products short per frame and doubles the training time.
     - Two multipliers for the filter and two for the update, as a delayed LMS that updates every free tap on every symbol in TRAIN.
     - ``t1l_ffe`` unit suite, ``t1l/t4_ffe_schedule``, ``make synth``
   * - T5
     - medium
     - SLAVE reset in mid-traffic at ``pi_code`` 64 held for 65 cycles. At one code per frame the walk covers 8 codes, then a 64-cycle force jumps 56 codes (58 ns) on the clock that also drives the transmit DAC.
     - A force timer of 512 cycles, a minimum reset of 513 cycles, the power-up exception scaled alike, and a proof of at most one code per frame, reset included.
     - ``t1l/t5_reset_slave_pi64``, ``t1l/reset_min_width_pi64``, the timing proof of ``make formal``
