// Floating-point tone cell model

package rfi_cell_model_pkg;

  typedef enum int {
    MODEL_FREE,
    MODEL_WAIT,
    MODEL_PULLIN,
    MODEL_TRACK
  } model_state_e;

  localparam real TWO_PI = 6.283185307179586;

  class rfi_cell_model;
    // Configuration: step and gain shifts, thresholds on |w|^2, the phase limit in radians
    int mu_pullin;
    int mu_track;
    int leak;
    int kp_pullin;
    int ki_pullin;
    int kp_track;
    int ki_track;
    real det_thr;
    real rel_thr;
    int rel_dwell;
    int pullin_timeout;
    int confirm;
    real phase_thr;

    // Fixed rules of the cell
    int settle_window = 512;
    real settle_dist = 1.0 / 8192.0;
    real norm_floor = 1.0 / 256.0;
    real average_time = 256.0;

    model_state_e state;
    real phase;
    real freq;
    real w_re;
    real w_im;
    real average;
    int dwell;
    int faint;
    int age;
    real window_freq;
    bit settled;
    bit broken;
    bit seen;
    int evidence;
    bit held;
    bit lock;

    function new();
      clear();
    endfunction

    function void configure(int mu_shifts[2], int leak_shift, int pll_shifts[4], real thresholds[2],
                            int dwells[3], real phase_limit);
      mu_pullin = mu_shifts[0];
      mu_track = mu_shifts[1];
      leak = leak_shift;
      kp_pullin = pll_shifts[0];
      ki_pullin = pll_shifts[1];
      kp_track = pll_shifts[2];
      ki_track = pll_shifts[3];
      det_thr = thresholds[0];
      rel_thr = thresholds[1];
      rel_dwell = dwells[0];
      pullin_timeout = dwells[1];
      confirm = dwells[2];
      phase_thr = phase_limit;
    endfunction

    function void clear();
      state = MODEL_FREE;
      phase = 0.0;
      freq = 0.0;
      w_re = 0.0;
      w_im = 0.0;
      average = 0.0;
      dwell = 0;
      faint = 0;
      age = 0;
      window_freq = 0.0;
      settled = 0;
      broken = 0;
      seen = 0;
      evidence = 0;
      held = 0;
      lock = 0;
    endfunction

    function real power();
      return w_re * w_re + w_im * w_im;
    endfunction

    function bit running();
      return state == MODEL_PULLIN || state == MODEL_TRACK;
    endfunction

    // Power of two at or below |w|^2, never below the floor
    function real norm();
      real level = power();
      real scale = 1.0;
      if (level < norm_floor) level = norm_floor;
      while (scale > level) scale = scale / 2.0;
      while (scale * 2.0 <= level) scale = scale * 2.0;
      return scale;
    endfunction

    function void start_pullin();
      state = MODEL_PULLIN;
      dwell = 0;
      faint = 0;
      age = 0;
      settled = 0;
      broken = 0;
      seen = 0;
      window_freq = freq;
      average = 0.0;
      evidence = 0;
      held = 0;
      lock = 0;
    endfunction

    function void release_cell();
      state = MODEL_FREE;
      w_re  = 0.0;
      w_im  = 0.0;
      held  = 0;
      lock  = 0;
    endfunction

    function void handover(real word_freq);
      if (state != MODEL_FREE) return;
      freq = word_freq;
      start_pullin();
    endfunction

    // A preset load zeroes the weight and restarts pull-in
    function void preset_load();
      if (!running()) return;
      w_re = 0.0;
      w_im = 0.0;
      start_pullin();
    endfunction

    // The IDLE and AGC states zero the weight and park the cell
    function void hold(bit active);
      if (active && running()) begin
        w_re  = 0.0;
        w_im  = 0.0;
        held  = 0;
        lock  = 0;
        state = MODEL_WAIT;
      end else if (!active && state == MODEL_WAIT) begin
        start_pullin();
      end
    endfunction

    function real estimate();
      if (!running()) return 0.0;
      return w_re * $cos(TWO_PI * phase) - w_im * $sin(TWO_PI * phase);
    endfunction

    // One symbol, with the canceller output, the slicer error and the level.
    // The tracking gear takes e(n) where the decision is safe, |e| < A/4, and
    // v(n) elsewhere. So does a pull-in outside BLIND until |w|^2 first reaches
    // the detection threshold, and v(n) from there on, with the settle window
    // restarted at the turn. A pull-in in BLIND takes v(n) less its own estimate. A
    // reported run pauses a pull-in and voids the lock evidence of a tracking
    // cell.
    function void step(real canceller_out, real slicer_error, real level, bit run_flag = 0,
                       bit blind = 0);
      real err;
      real g_re;
      real g_im;
      real detector;
      real step_size;
      bit  safe;
      bit  gated;
      if (!running()) return;
      if (state == MODEL_PULLIN && run_flag) begin
        faint = 0;
        age = 0;
        phase = phase + freq;
        phase = phase - $floor(phase);
        return;
      end

      detector = 0.0;
      safe = slicer_error < level / 4.0 && -slicer_error < level / 4.0;
      gated = state == MODEL_PULLIN && !blind && !seen;
      begin : update
        if ((state == MODEL_TRACK || gated) && safe) err = slicer_error;
        else err = canceller_out;
        g_re = err * $cos(TWO_PI * phase);
        g_im = -err * $sin(TWO_PI * phase);
        detector = (w_re * g_im - w_im * g_re) / norm();

        step_size = 2.0 ** (-((state == MODEL_TRACK) ? mu_track : mu_pullin));
        w_re = w_re * (1.0 - 2.0 ** (-leak)) + step_size * g_re;
        w_im = w_im * (1.0 - 2.0 ** (-leak)) + step_size * g_im;

        freq = freq + detector * 2.0 ** (-((state == MODEL_TRACK) ? ki_track : ki_pullin));
        if (freq < 0.0) freq = 0.0;
        if (freq > 0.5) freq = 0.5;
        average = average + (detector - average) / average_time;
      end
      phase = phase + freq + detector * 2.0 ** (-((state == MODEL_TRACK) ? kp_track : kp_pullin));
      phase = phase - $floor(phase);
      if (state == MODEL_PULLIN && !blind && !seen && power() >= det_thr) begin
        seen   = 1;
        broken = 1;
      end
      bookkeeping(run_flag);
    endfunction

    // Gear, release and lock rules, once per symbol
    function void bookkeeping(bit run_flag);
      real theta;
      if (state == MODEL_PULLIN) begin
        dwell++;
        age++;
        if (power() >= rel_thr) faint = 0;
        else if (age >= settle_window) faint++;
        if (dwell % settle_window == 0) begin
          settled = !broken && (freq - window_freq <= settle_dist) &&
              (window_freq - freq <= settle_dist);
          broken = 0;
          window_freq = freq;
        end
        if (dwell >= pullin_timeout || (faint > 0 && faint >= rel_dwell)) begin
          release_cell();
        end else if (settled && power() >= det_thr) begin
          state = MODEL_TRACK;
          dwell = 0;
          evidence = 0;
        end
      end else begin
        theta = 2.0 * average * norm() / power();
        evidence = (power() >= det_thr && !run_flag) ? evidence + 1 : 0;
        if (power() < det_thr) held = 0;
        if (!held && evidence >= confirm && theta <= phase_thr && -theta <= phase_thr) held = 1;
        dwell = (power() < rel_thr) ? dwell + 1 : 0;
        if (dwell > 0 && dwell >= rel_dwell) release_cell();
      end
      if (!(held && state == MODEL_TRACK && power() >= det_thr)) lock = 0;
      else if (power() >= det_thr * 1.125) lock = 1;
    endfunction
  endclass

endpackage
