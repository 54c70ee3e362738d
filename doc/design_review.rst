Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults that they could
show. A second reading of the plan against the requirements added the cases
S1 to S5. Every fault below was fixed in the design, and the last column names
the test or run that covers it. A case whose covering test does not pass yet
is in the known-issues list of the README.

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
     - A cell in pull-in adapts from the canceller output v(n). FFE, DFE and level freeze while any cell pulls in.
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
     - Only the pass's taps are restored and the pass is retried later with a lower threshold. A window with a pull-in, an AGC step or a timing hold is void.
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

The plan was changed after the first measurements, and a second reading of
the changed parts added the cases below.

.. list-table::
   :header-rows: 1
   :widths: 5 8 35 35 17

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R18
     - high
     - At the 200 kHz transformer corner an error-driven BLW loop needs about 800 kHz of bandwidth to hold a long run's wander away from the slicer threshold, and at that bandwidth it takes in a tone near 0.7 MHz, so the cells lock near DC where no tone is.
     - The wander is predicted from the decisions through a first-order low-pass at the programmed corner, times an adaptive gain, plus an adaptive trim. Both adapt far below the tone band, the prediction starts in TRAIN, and in TRACK the gain and trim update on the strobe only, runs included.
     - ``top/tone_near_dc``, ``top/loops_long_run_10m``, ``top/loops_long_run_100m``, ``top/blw_bound``
