// Amlune-EQ tone tests

// Waive the file name check: the probe module and its bind share the file with the package
// verilator lint_off DECLFILENAME

// Waive the unused check in this file: tests read whole register words for a field or two
// verilator lint_off UNUSEDSIGNAL

package amq_tests_tone_pkg;

  import amq_pkg::*;
  import amq_plant_pkg::*;
  import amq_env_pkg::*;
  import amq_model_pkg::*;
  import amq_test_lib_pkg::*;

  localparam real SYMBOL_HZ = 125.0e6;
  localparam real WORD_SCALE = 16777216.0;
  localparam real POWER_SCALE = 4096.0;
  localparam real DRIFT_SPEC = 20.0e6;  // 20 kHz per ms
  localparam real BIN_HZ = SYMBOL_HZ / 128.0;

  // Run lengths in symbols
  localparam int LINK_TIMEOUT = 300_000;
  localparam int STARTUP_BUDGET = 250_000;
  localparam int TARGET_SYMBOLS = 40_000;
  localparam int WINDOW = 4096;
  localparam int REFRESH = 512;
  localparam int KEY_DELAY = 1000;
  localparam int IRQ_POLL = 512;
  localparam int REMOVE_GRACE = 2048;

  localparam real SUPPRESSION_DB = 25.0;

  // The estimate of symbol n leaves the cell in the cycle that the FFE output of n reaches
  // the canceller
  localparam int EST_DELAY = FE_LAT + FFE_CURSOR + FFE_LAT;

  localparam int RING_W = 6;
  localparam int RING = 2 ** RING_W;
  localparam int MAX_TONES = 16;
  localparam int MAX_ERRORS = 4096;

  // Interrupt bits of each cell
  localparam int IRQ_ACQUIRED[CELLS] = '{IRQ_TONE0_ACQUIRED, IRQ_TONE1_ACQUIRED};
  localparam int IRQ_LOST[CELLS] = '{IRQ_TONE0_LOST, IRQ_TONE1_LOST};

  // Cell probes
  //
  // The bound probe modules copy each cell's outputs here in the middle of every cycle, so the
  // meter reads them at the next rising edge without a race.
  int probe_count = 0;
  string probe_path[CELLS];
  int probe_estimate[CELLS];
  int probe_freq[CELLS];
  int probe_weight_re[CELLS];
  int probe_weight_im[CELLS];
  int probe_power[CELLS];
  bit probe_busy[CELLS];
  bit probe_pullin[CELLS];
  bit probe_track[CELLS];
  bit probe_lock[CELLS];

  // Decision broadcast and acquisition scan, copied the same way
  bit probe_bcast_valid;
  int probe_slicer_in;
  int probe_error;
  bit probe_erase;
  bit probe_usable;
  int probe_level;
  bit probe_feed;
  bit probe_scan_busy;
  bit probe_handover;
  int probe_handover_cell;
  int probe_handover_freq;
  bit probe_cell_free[CELLS];

  function automatic void capture_broadcast(logic valid, eq_t slicer_in, eq_t error, logic erase,
                                            logic usable, level_t level);
    probe_bcast_valid = (valid === 1'b1);
    probe_slicer_in = int'(slicer_in);
    probe_error = int'(error);
    probe_erase = (erase === 1'b1);
    probe_usable = (usable === 1'b1);
    probe_level = int'(level);
  endfunction

  function automatic void capture_scan(logic feed, logic busy, logic handover, int handover_cell,
                                       freq_t handover_freq, logic [CELLS-1:0] cell_free);
    probe_feed = (feed === 1'b1);
    probe_scan_busy = (busy === 1'b1);
    probe_handover = (handover === 1'b1);
    probe_handover_cell = handover_cell;
    probe_handover_freq = int'(handover_freq);
    for (int c = 0; c < CELLS; c++) probe_cell_free[c] = (cell_free[c] === 1'b1);
  endfunction

  function automatic int register_cell(string path);
    int slot = probe_count;
    if (slot >= CELLS) begin
      report_error($sformatf("more than %0d tone cell probes (%s)", CELLS, path));
      return 0;
    end
    probe_path[slot] = path;
    probe_count++;
    return slot;
  endfunction

  function automatic void capture_cell(
      int slot, eq_t estimate, freq_t freq_word, weight_t weight_re, weight_t weight_im,
      logic [POWER_W-1:0] power, logic busy, logic pullin, logic track, logic lock);
    probe_estimate[slot] = int'(estimate);
    probe_freq[slot] = int'(freq_word);
    probe_weight_re[slot] = int'(weight_re);
    probe_weight_im[slot] = int'(weight_im);
    probe_power[slot] = int'(power);
    probe_busy[slot] = (busy === 1'b1);
    probe_pullin[slot] = (pullin === 1'b1);
    probe_track[slot] = (track === 1'b1);
    probe_lock[slot] = (lock === 1'b1);
  endfunction

  // Probe slot of a cell, as the instance paths sort in cell order
  function automatic int cell_slot(int cell_index);
    if (probe_count != CELLS) return cell_index;
    if (probe_path[1] < probe_path[0]) return 1 - cell_index;
    return cell_index;
  endfunction

  function automatic logic [RING_W-1:0] ring(longint cycle);
    return cycle[RING_W-1:0];
  endfunction

  // |w|^2 of a probed weight in the U4.12 power scale
  function automatic int weight_power(int slot);
    longint re = longint'(probe_weight_re[slot]);
    longint im = longint'(probe_weight_im[slot]);
    return int'((re * re + im * im) >> WEIGHT_FRAC);
  endfunction

  function automatic real word_of(real hz, real ppm);
    return hz / (SYMBOL_HZ * (1.0 + ppm * 1.0e-6)) * WORD_SCALE;
  endfunction

  function automatic real word_mhz(int word);
    return real'(word) / WORD_SCALE * SYMBOL_HZ / 1.0e6;
  endfunction

  // One plant tone with its own copy of the transformer
  class tone_track;
    tone source;
    tone next_source;
    real switch_ns;
    transformer magnetics;
    real x[RING];
    real line_value;

    function new(tone plant_tone, real corner_hz);
      source = plant_tone;
      next_source = null;
      switch_ns = 1.0e30;
      magnetics = new(corner_hz);
      foreach (x[i]) x[i] = 0.0;
      line_value = 0.0;
    endfunction

    // Plant tone that carries this track at a time, before or after a change of drift
    function tone source_at(real time_ns);
      if (next_source != null && time_ns >= switch_ns) return next_source;
      return source;
    endfunction
  endclass

  // Acquisition scan written from the specification
  //
  // Fed samples fill 128-symbol dwells of eight contiguous bins, each group repeated for
  // 2^ACQ_CFG.AVERAGE dwells, groups in increasing order. Guarded symbols enter as zero like
  // erased ones, as every adaptive loop skips them. Powers are truncated to U16.8 per dwell, and
  // whitened by the integer table, as the scan does. At the end of the scan the largest unmasked
  // bin is compared with the detection threshold and the floor. The design's own handover must
  // agree, except where two bins or a threshold are too close to call.
  class scan_model;
    localparam int DWELL = ACQ_DWELL;
    localparam int GROUPS = ACQ_BINS / ACQ_LANES;
    localparam int MAX_DWELLS = 8 * GROUPS;
    localparam real CLOSE_DB = 1.0;
    localparam int DECISION_CYCLES = 256;
    localparam real POWER_LSB = 256.0;
    localparam real POWER_TOP = 16777215.0;
    localparam real WHITEN_ONE = 4096.0;

    amq_env env;
    real window[DWELL];
    real cosine[DWELL];
    real bin_re[ACQ_BINS];
    real bin_im[ACQ_BINS];
    real dwell_power[MAX_DWELLS][ACQ_BINS];
    real power[ACQ_BINS];
    int average;
    real threshold;
    real floor_ratio;
    int guard_shift;
    real whiten[ACQ_BINS];
    real white[ACQ_BINS];
    real guard_sum;
    real guard_level;
    real lag_sum;
    real lag_level;
    int previous_decision;
    int held_decision;
    int held_error;
    int held_slicer_in;
    bit held_erase;
    bit held_usable;
    int held_level;
    int floor_count;
    int position;
    int dwell;
    bit running;
    bit last_busy;

    // Expected outcome of the last complete scan
    longint decided_cycle;
    bit pending;
    int best_bin;
    real best_power;
    real floor_sum;
    bit expected;
    bit unsure;
    bit candidates[ACQ_BINS];

    // Statistics
    int scans;
    int agreed;
    int unsure_scans;
    int handovers;
    int mismatches;

    function new(amq_env test_env);
      env = test_env;
      for (int m = 0; m < DWELL; m++) begin
        window[m] = 0.5 - 0.5 * $cos(TWO_PI * real'(m) / real'(DWELL));
        cosine[m] = $cos(TWO_PI * real'(m) / real'(DWELL));
      end
      average = 1 << int'(CFG_RESET.acq_avg);
      threshold = real'(CFG_RESET.acq_det_thr) / 256.0;
      floor_ratio = real'(CFG_RESET.acq_floor_ratio) / 4.0;
      guard_shift = int'(CFG_RESET.acq_level_guard);
      whiten_table();
      running = 0;
      last_busy = 0;
      pending = 0;
      scans = 0;
      agreed = 0;
      unsure_scans = 0;
      handovers = 0;
      mismatches = 0;
    endfunction

    // Inverse of the windowed MLT-3 bin power, normalized to its mean over bins 1 to 63
    local function void whiten_table();
      real expected_power[ACQ_BINS];
      real mean = 0.0;
      for (int k = 1; k < ACQ_BINS; k++) begin
        expected_power[k] = 0.0;
        for (int d = -(DWELL - 1); d < DWELL; d++) begin
          real lag_window = 0.0;
          for (int m = 0; m + (d < 0 ? -d : d) < DWELL; m++)
            lag_window += window[m] * window[m+(d<0 ? -d : d)];
          expected_power[k] += 2.0 ** (-real'(d < 0 ? -d : d) / 2.0) * $cos(TWO_PI * real'(d) / 8.0) *
              lag_window * $cos(TWO_PI * real'(k * d) / real'(DWELL));
        end
        mean += expected_power[k] / 63.0;
      end
      whiten[0] = 0.0;
      for (int k = 1; k < ACQ_BINS; k++) begin
        whiten[k] = $floor(WHITEN_ONE * mean / expected_power[k] + 0.5);
        if (whiten[k] > WHITEN_ONE) whiten[k] = WHITEN_ONE;
      end
    endfunction

    local function void restart();
      running = 1;
      guard_sum = 0.0;
      guard_level = 0.0;
      lag_sum = 0.0;
      lag_level = 0.0;
      position = 0;
      dwell = 0;
      foreach (bin_re[k]) begin
        bin_re[k] = 0.0;
        bin_im[k] = 0.0;
      end
    endfunction

    // Power in U16.8: truncated to the LSB and saturated
    local function real truncated(real value);
      real lsb = $floor(value * POWER_LSB);
      if (lsb > POWER_TOP) lsb = POWER_TOP;
      return lsb / POWER_LSB;
    endfunction

    // Scan power of every bin from the dwells of its own group, the sum shifted right by AVERAGE
    local function void scan_powers();
      for (int k = 0; k < ACQ_BINS; k++) begin
        int first = (k / ACQ_LANES) * average;
        real total = 0.0;
        for (int d = 0; d < average; d++) total += dwell_power[first+d][k] * POWER_LSB;
        power[k] = $floor(total / real'(average)) / POWER_LSB;
      end
    endfunction

    function void step(longint cycle);
      real x;
      real level;
      int decision = held_decision;
      int lag_decision = previous_decision;
      int error = held_error;
      int slicer_in = held_slicer_in;
      bit erase = held_erase;
      bit usable = held_usable;

      // The scan registers each broadcast before it feeds it, so a fed cycle takes the
      // broadcast of the cycle before, and the lag-1 guard the one before that
      level = real'(held_level);
      previous_decision = held_decision;
      held_decision = 0;
      if (probe_level > 0)
        held_decision = int'((real'(probe_slicer_in) - real'(probe_error)) / real'(probe_level));
      held_error = probe_error;
      held_slicer_in = probe_slicer_in;
      held_erase = probe_erase;
      held_usable = probe_usable;
      held_level = probe_level;

      // A scan starts when the scan goes busy and is dropped when it goes idle
      if (probe_scan_busy && !last_busy) restart();
      if (!probe_scan_busy) running = 0;
      last_busy = probe_scan_busy;
      check_design(cycle);
      if (!running || !probe_feed) return;

      // Sample of the scan: the error, or the slicer input for a large error
      if (!erase && usable) begin
        if (decision != 0) begin
          if (error != 0) guard_sum += (decision * error > 0) ? 1.0 : -1.0;
          guard_level += 1.0;
        end
        if (lag_decision != 0) begin
          if (error != 0) lag_sum += (lag_decision * error > 0) ? 1.0 : -1.0;
          lag_level += 1.0;
        end
      end
      if (erase || !usable) x = 0.0;
      else if (4.0 * magnitude(real'(error)) < level) x = real'(error) / 1024.0;
      else x = real'(slicer_in) / 1024.0;
      x *= window[position];

      // Every bin in every dwell, which costs little and keeps the group schedule in one place
      for (int k = 0; k < ACQ_BINS; k++) begin
        bin_re[k] += x * cosine[(k*position)%DWELL];
        bin_im[k] -= x * cosine[(k*position+DWELL-DWELL/4)%DWELL];
      end
      position++;
      if (position < DWELL) return;

      // End of a dwell
      for (int k = 0; k < ACQ_BINS; k++) begin
        dwell_power[dwell][k] = truncated(bin_re[k] * bin_re[k] + bin_im[k] * bin_im[k]);
        bin_re[k] = 0.0;
        bin_im[k] = 0.0;
      end
      position = 0;
      dwell++;
      if (dwell < GROUPS * average) return;
      decide(cycle);
      running = 0;
    endfunction

    local function int peak_of(ref real values[ACQ_BINS]);
      int best = 1;
      for (int k = 2; k < ACQ_BINS; k++) if (values[k] > values[best]) best = k;
      return best;
    endfunction

    // Two values closer than the model's accuracy: 1 dB, or two power LSBs for small values
    local function bit near(real a, real b);
      return magnitude(to_db(a) - to_db(b)) < CLOSE_DB || magnitude(a - b) <= 2.0 / POWER_LSB;
    endfunction

    // Outcome of the scan if bin k is its peak, and whether a test is too close to call
    local function void outcome(int k, output bit pass, output bit close);
      real sum = 0.0;
      int count = 0;
      real limit;
      real far = -1.0;
      real guard_error = magnitude(guard_sum) * real'(1 << guard_shift);
      real lag_error = magnitude(lag_sum) * real'(1 << guard_shift);
      for (int b = 1; b < ACQ_BINS; b++) begin
        if (b < k - 1 || b > k + 1) begin
          sum += white[b];
          count++;
        end
      end
      limit = sum * floor_ratio / real'(count);
      // Lower of the whitened bins two away from the peak, of those that exist
      if (k - 2 >= 1) far = white[k-2];
      if (k + 2 < ACQ_BINS && (far < 0.0 || white[k+2] < far)) far = white[k+2];
      pass = power[k] > threshold && white[k] > limit && white[k] > 4.0 * far &&
          guard_error <= guard_level && lag_error <= lag_level;
      close = near(power[k], threshold) || near(white[k], limit) || near(white[k], 4.0 * far) ||
          magnitude(to_db(guard_error) - to_db(guard_level)) < CLOSE_DB ||
          magnitude(to_db(lag_error) - to_db(lag_level)) < CLOSE_DB;
    endfunction

    // Peak, floor and the bins too close to the peak to tell apart. Where such a bin would
    // give another outcome, the scan is too close to call.
    local function void decide(longint cycle);
      scan_powers();
      foreach (white[k]) white[k] = truncated(power[k] * whiten[k] / WHITEN_ONE);
      best_bin = peak_of(power);
      best_power = power[best_bin];
      floor_sum = 0.0;
      floor_count = 0;
      for (int k = 1; k < ACQ_BINS; k++) begin
        if (k < best_bin - 1 || k > best_bin + 1) begin
          floor_sum += white[k];
          floor_count++;
        end
      end
      outcome(best_bin, expected, unsure);
      foreach (candidates[k]) begin
        bit pass;
        bit close;
        candidates[k] = k > 0 && near(power[k], best_power);
        if (candidates[k] && k != best_bin) begin
          outcome(k, pass, close);
          if (pass != expected) unsure = 1;
        end
      end
      decided_cycle = cycle;
      pending = 1;
      scans++;
    endfunction

    // The design decides within a few hundred cycles of the model
    local function void check_design(longint cycle);
      bit any_free = 0;
      int lowest_free = -1;
      int bin;
      for (int c = CELLS - 1; c >= 0; c--) begin
        if (probe_cell_free[c]) begin
          any_free = 1;
          lowest_free = c;
        end
      end
      if (probe_handover) begin
        handovers++;
        bin = probe_handover_freq >> ACQ_FREQ_SHIFT;
        if (probe_handover_cell != lowest_free)
          report(cycle, $sformatf(
                 "handover to cell %0d while cell %0d is free", probe_handover_cell, lowest_free));
        if (!pending) begin
          report(cycle, $sformatf("handover of bin %0d with no scan ended in the model", bin));
        end else begin
          if (!expected && !unsure)
            report(cycle, $sformatf(
                   "handover of bin %0d, model peak bin %0d at %.1f dB under a threshold",
                   bin,
                   best_bin,
                   worst_margin()
                   ));
          else if (!candidates[bin]) begin
            string ranking = "";
            for (int k = 1; k < ACQ_BINS; k++) begin
              if (power[k] * 4.0 >= best_power)
                ranking = {ranking, $sformatf(" %0d:%.2f", k, power[k])};
            end
            env.note({"model bins within 6 dB of the peak:", ranking});
            report(cycle, $sformatf(
                   "handover of bin %0d (%.2f), model peak bin %0d (%.2f)",
                   bin,
                   power[bin],
                   best_bin,
                   best_power
                   ));
          end else agreed++;
          if (unsure) unsure_scans++;
          pending = 0;
        end
      end else if (pending && cycle - decided_cycle > longint'(DECISION_CYCLES)) begin
        if (expected && !unsure && any_free)
          report(cycle, $sformatf(
                 "no handover, model peak bin %0d (%.2f, floor sum %.2f) over both thresholds by %.1f dB",
                 best_bin,
                 best_power,
                 floor_sum,
                 worst_margin()
                 ));
        else agreed++;
        if (unsure) unsure_scans++;
        pending = 0;
      end
    endfunction

    function real worst_margin();
      real floor_limit = floor_sum * floor_ratio / real'(floor_count);
      real margin = to_db(best_power) - to_db(threshold);
      if (to_db(white[best_bin]) - to_db(floor_limit) < margin)
        margin = to_db(white[best_bin]) - to_db(floor_limit);
      return margin;
    endfunction

    local function void report(longint cycle, string text);
      mismatches++;
      if (mismatches <= 4) env.error($sformatf("acquisition scan: %s", text));
    endfunction

    function string summary();
      return $sformatf(
          "%0d scans in the model, %0d handovers, %0d agreed, %0d too close to call, %0d mismatches",
          scans,
          handovers,
          agreed,
          unsure_scans,
          mismatches
      );
    endfunction
  endclass

  // Tone power at the slicer input, with and without cancellation
  //
  // Each plant tone runs through a copy of the transformer, is scaled to the conditioned sample
  // and filtered with the FFE taps that software reads back. That is the tone at the slicer
  // input without cancellation. Subtracting the estimate of the cell that follows the tone
  // gives the tone left with cancellation. Neither term holds line noise or data, so the ratio
  // measures the tone alone.
  class tone_meter;
    amq_env env;
    real ppm;
    tone_track tracks[$];
    scan_model scan;
    real coef[FFE_TAPS];
    real gain_ref;
    bit gain_held;
    bit last_lock;

    // Estimates of both cells and the reported locks, by cycle
    real est_cell[CELLS][RING];
    bit lock_history[CELLS][RING];

    // Window sums per tone and for all tones, the latter also at lags -1 and +1
    real tone_sum[MAX_TONES];
    real left_sum[MAX_TONES];
    real total_tone;
    real total_left;
    real lag_left[2];
    int symbols;

    // Cell events
    int handovers[CELLS];
    int releases[CELLS];
    longint last_handover[CELLS];
    longint last_release[CELLS];
    longint lock_rises[CELLS][$];
    longint lock_falls[CELLS][$];
    int rise_power[CELLS][$];
    int det_threshold;
    int invariant_errors;
    int port_mismatches;
    int power_errors;
    int power_now[CELLS];
    int power_last[CELLS];
    bit last_busy[CELLS];
    bit last_port_lock[CELLS];
    bit last_probe_lock[CELLS];
    int handover_word[CELLS];
    int handover_bins[$];
    int log_word[CELLS];

    // Receiver lock falls, and the first cycle after one with a zero weight in each cell
    longint receiver_falls[$];
    longint zeroed_at[CELLS];

    // Decisions against truth
    bit checking;
    longint checked;
    longint decision_errors;
    longint error_cycles[$];

    function new(amq_env test_env, real offset_ppm);
      env  = test_env;
      ppm  = offset_ppm;
      scan = new(env);
      foreach (coef[k]) coef[k] = 0.0;
      gain_ref = 1.0;
      gain_held = 0;
      last_lock = 0;
      det_threshold = int'(CFG_RESET.rfi_det_thr);
      invariant_errors = 0;
      port_mismatches = 0;
      power_errors = 0;
      for (int c = 0; c < CELLS; c++) begin
        handovers[c] = 0;
        releases[c] = 0;
        last_handover[c] = -1;
        last_release[c] = -1;
        last_busy[c] = 0;
        last_port_lock[c] = 0;
        last_probe_lock[c] = 0;
        handover_word[c] = 0;
        log_word[c] = 0;
        zeroed_at[c] = -1;
        power_now[c] = 0;
        power_last[c] = 0;
        for (int i = 0; i < RING; i++) begin
          est_cell[c][i] = 0.0;
          lock_history[c][i] = 0;
        end
      end
      checking = 0;
      checked = 0;
      decision_errors = 0;
      clear();
    endfunction

    function void clear();
      foreach (tone_sum[k]) begin
        tone_sum[k] = 0.0;
        left_sum[k] = 0.0;
      end
      total_tone = 0.0;
      total_left = 0.0;
      lag_left[0] = 0.0;
      lag_left[1] = 0.0;
      symbols = 0;
    endfunction

    // Key a tone in the plant and follow it
    function tone add(real amplitude, real hz, real drift, real on_ns, real off_ns);
      tone added = env.plant.add_tone(amplitude, hz, drift, on_ns, off_ns);
      tone_track entry = new(added, env.plant.magnetics.corner_hz());
      if (tracks.size() >= MAX_TONES) env.error("too many tones for the meter");
      tracks.push_back(entry);
      return added;
    endfunction

    task watch();
      forever begin
        @(posedge env.dut.clk);
        if (env.cycle() >= 1) follow_tones(env.cycle() - 1);
        if (env.dut.rst_n !== 1'b1) begin
          gain_held = 0;
          last_lock = 0;
        end else begin
          step(env.cycle() - 1);
        end
      end
    endtask

    // Busy cell nearest to a frequency word, -1 when none is within two bins
    function int nearest_cell(real word);
      int  best = -1;
      real best_distance = 2.0 * WORD_SCALE / 64.0;
      for (int c = 0; c < CELLS; c++) begin
        int  slot = cell_slot(c);
        real distance = magnitude(real'(probe_freq[slot]) - word);
        if (probe_busy[slot] && distance < best_distance) begin
          best = c;
          best_distance = distance;
        end
      end
      return best;
    endfunction

    function real tone_word(int k, longint at_cycle);
      real at_ns = env.plant.sample_time(at_cycle);
      return word_of(tracks[k].source_at(at_ns).frequency(at_ns), ppm);
    endfunction

    // Follow each tone through the transformer, checked against the plant's sum
    function void follow_tones(longint cycle);
      real interval = SYMBOL_NS;
      real sum_line = 0.0;
      real gain;
      int  edge_step;

      // Hold the gain of the first TRACK entry, as the front end compensates from there
      if (env.dut.lock === 1'b1 && !last_lock && !gain_held) begin
        gain_ref  = env.plant.sample_gain(cycle);
        gain_held = 1;
      end
      gain = gain_held ? gain_ref : env.plant.sample_gain(cycle);

      if (cycle >= 1) interval = env.plant.sample_time(cycle) - env.plant.sample_time(cycle - 1);
      edge_step = $rtoi((interval - SYMBOL_NS) / PI_STEP_NS + 8.5) - 8;
      foreach (tracks[k]) begin
        tone_track entry = tracks[k];
        real at_ns = env.plant.sample_time(cycle);
        entry.line_value = entry.magnetics.filter(entry.source_at(at_ns).value(at_ns), interval,
                                                  edge_step);
        entry.x[ring(cycle)] = entry.line_value * gain;
        sum_line += entry.line_value;
      end
      if (magnitude(sum_line - env.plant.tone_line(cycle)) > 1.0e-9) begin
        invariant_errors++;
        if (invariant_errors < 4)
          env.error($sformatf(
                    "meter tone %.6f, plant tone %.6f", sum_line, env.plant.tone_line(cycle)));
      end
    endfunction

    function void step(longint cycle);
      longint n;

      // Receiver lock edges, and the cell weights just after a fall
      if (env.dut.lock !== 1'b1 && last_lock) begin
        receiver_falls.push_back(cycle);
        for (int c = 0; c < CELLS; c++) zeroed_at[c] = -1;
      end
      last_lock = (env.dut.lock === 1'b1);
      if (receiver_falls.size() > 0 && cycle - receiver_falls[$] < 16) begin
        for (int c = 0; c < CELLS; c++) begin
          int slot = cell_slot(c);
          if (zeroed_at[c] < 0 && probe_weight_re[slot] == 0 && probe_weight_im[slot] == 0)
            zeroed_at[c] = cycle;
        end
      end

      for (int c = 0; c < CELLS; c++) begin
        est_cell[c][ring(cycle)] = real'(probe_estimate[cell_slot(c)]) / (2.0 ** EQ_FRAC);
      end
      check_cells(cycle);
      check_decision(cycle);
      scan.step(cycle);

      // Tone left for the symbol whose estimate came one cycle ago, with lags either side
      n = cycle - longint'(EST_DELAY) - 64'd1;
      if (n >= longint'(FFE_TAPS) && tracks.size() > 0) accumulate(n);
    endfunction

    local function void accumulate(longint n);
      real total;
      real estimate[3];
      int cell_index;

      total = 0.0;
      foreach (tracks[k]) begin
        real at_slicer = 0.0;
        real left;
        for (int j = 0; j < FFE_TAPS; j++) begin
          at_slicer += coef[j] * tracks[k].x[ring(n+longint'(FFE_CURSOR)-longint'(j))];
        end
        total += at_slicer;
        cell_index = nearest_cell(tone_word(k, n));
        left = at_slicer;
        if (cell_index >= 0) left -= est_cell[cell_index][ring(n+longint'(EST_DELAY))];
        tone_sum[k] += at_slicer * at_slicer;
        left_sum[k] += left * left;
      end
      for (int d = 0; d < 3; d++) begin
        estimate[d] = 0.0;
        for (int c = 0; c < CELLS; c++)
        estimate[d] += est_cell[c][ring(n+longint'(EST_DELAY)+longint'(d)-64'd1)];
      end
      total_tone += total * total;
      total_left += (total - estimate[1]) * (total - estimate[1]);
      lag_left[0] += (total - estimate[0]) * (total - estimate[0]);
      lag_left[1] += (total - estimate[2]) * (total - estimate[2]);
      symbols++;
    endfunction

    // Cell events and the lock invariant on the ports
    local function void check_cells(longint cycle);
      bit port_lock[CELLS];
      port_lock[0] = (env.dut.tone0_lock === 1'b1);
      port_lock[1] = (env.dut.tone1_lock === 1'b1);
      for (int c = 0; c < CELLS; c++) begin
        int slot = cell_slot(c);
        lock_history[c][ring(cycle)] = port_lock[c];
        if (log_word[c] > 0 && --log_word[c] == 0) begin
          handover_word[c] = probe_freq[slot];
          handover_bins.push_back(probe_freq[slot] >> ACQ_FREQ_SHIFT);
          env.note($sformatf(
                   "handover to cell %0d: word 0x%06h (%.4f MHz, bin %.2f)",
                   c,
                   probe_freq[slot],
                   word_mhz(
                       probe_freq[slot]
                   ),
                   real'(probe_freq[slot]) / 131072.0
                   ));
        end
        if (probe_busy[slot] && !last_busy[c]) begin
          handovers[c]++;
          last_handover[c] = cycle;
          log_word[c] = 2;
        end
        if (!probe_busy[slot] && last_busy[c])
          env.note($sformatf("cell %0d freed at %.4f MHz", c, word_mhz(probe_freq[slot])));
        if (!probe_busy[slot] && last_busy[c]) begin
          releases[c]++;
          last_release[c] = cycle;
        end
        if (port_lock[c] && !last_port_lock[c]) begin
          lock_rises[c].push_back(cycle);
          rise_power[c].push_back(probe_power[slot]);
        end
        if (!port_lock[c] && last_port_lock[c]) lock_falls[c].push_back(cycle);

        // The power output follows the weight within a cycle
        power_now[c] = weight_power(slot);
        if (probe_busy[slot] && magnitude(
                real'(probe_power[slot] - power_now[c])
            ) > 2.0 && magnitude(
                real'(probe_power[slot] - power_last[c])
            ) > 2.0) begin
          power_errors++;
          if (power_errors < 4)
            env.error($sformatf(
                      "cell %0d |w|^2 output %0d, weight (%0d, %0d) gives %0d",
                      c,
                      probe_power[slot],
                      probe_weight_re[slot],
                      probe_weight_im[slot],
                      power_now[c]
                      ));
        end
        power_last[c] = power_now[c];

        // A reported lock needs |w|^2 at the detection threshold
        if (port_lock[c] && probe_power[slot] < det_threshold) begin
          invariant_errors++;
          if (invariant_errors < 4)
            env.error($sformatf(
                      "tone%0d_lock high with |w|^2 %0d below RFI_DET_THR %0d",
                      c,
                      probe_power[slot],
                      det_threshold
                      ));
        end

        // The port follows the cell's own lock within a cycle
        if (port_lock[c] != probe_lock[slot] && port_lock[c] != last_probe_lock[c]) begin
          port_mismatches++;
          if (port_mismatches < 4)
            env.error($sformatf("tone%0d_lock %0b, cell lock %0b", c, port_lock[c], probe_lock[slot]
                      ));
        end
        last_busy[c] = probe_busy[slot];
        last_port_lock[c] = port_lock[c];
        last_probe_lock[c] = probe_lock[slot];
      end
    endfunction

    local function void check_decision(longint cycle);
      if (!checking || env.dut.dec_valid !== 1'b1) return;
      checked++;
      if (int'($signed(
              env.dut.dec_symbol
          )) != env.plant.truth_symbol(
              cycle - longint'(LATENCY)
          )) begin
        decision_errors++;
        if (error_cycles.size() < MAX_ERRORS) error_cycles.push_back(cycle);
      end
    endfunction

    function void start_decisions();
      checking = 1;
      checked = 0;
      decision_errors = 0;
      error_cycles.delete();
    endfunction

    function int edges_between(longint edges[$], longint first, longint last);
      int count = 0;
      foreach (edges[i]) if (edges[i] >= first && edges[i] <= last) count++;
      return count;
    endfunction

    function real suppression(int k);
      if (left_sum[k] <= 0.0) return 99.0;
      return to_db(tone_sum[k] / left_sum[k]);
    endfunction

    function real total_suppression();
      if (total_left <= 0.0) return 99.0;
      return to_db(total_tone / total_left);
    endfunction

    function real lag_suppression(int side);
      if (lag_left[side] <= 0.0) return 99.0;
      return to_db(total_tone / lag_left[side]);
    endfunction

    // Tone power at the slicer input without cancellation, dB of full scale
    function real tone_db(int k);
      if (symbols == 0) return -999.0;
      return to_db(tone_sum[k] / real'(symbols));
    endfunction
  endclass

  // Tests, as methods so that the simulators compile each step once
  class tone_bench;
    amq_env env;
    tone_meter meter;
    string length;
    real ppm;
    real amplitude;
    longint detect_cycle;
    longint track_cycle;
    longint onset;
    int irq_seen[IRQ_W];
    longint irq_read_cycle;
    tap_mask_t last_mask = '1;

    function new(amq_env test_env);
      env = test_env;
      foreach (irq_seen[i]) irq_seen[i] = 0;
      irq_read_cycle = 0;
    endfunction

    // Received signal power at the ADC input, from the cable pulse and the MLT-3 statistics
    function real signal_power();
      amq_pulse pulse = new();
      real h[];
      real sum = 0.0;
      int phases = 0;
      if (!pulse.load(env.cable_file({"cable_", length}))) begin
        env.error("cable file unreadable");
        return 0.0;
      end
      for (int tau = 0; tau < PHASES; tau += 8) begin
        pulse.channel(tau, h);
        foreach (h[i]) foreach (h[j]) sum += h[i] * h[j] * mlt3_autocorrelation(i - j);
        phases++;
      end
      return sum / real'(phases);
    endfunction

    // Connect the line, start the meter and size tones 6 dB under the signal
    function bit prepare(string cable_length, real offset_ppm,
                         real corner = TRANSFORMER_NOMINAL_HZ);
      real power;
      length = cable_length;
      ppm = offset_ppm;
      if (!setup_line(env, length, ppm, corner)) return 0;
      meter = new(env, ppm);
      power = signal_power();
      amplitude = $sqrt(power / 2.0);
      env.note($sformatf(
               "signal power %.4f at the ADC input (%.1f dB), tone amplitude %.4f",
               power,
               to_db(
                   power
               ),
               amplitude
               ));
      fork
        meter.watch();
      join_none
      return 1;
    endfunction

    // Reset and wait for TRACK
    task link_up();
      logic [31:0] status;
      logic [2:0] state = '1;
      longint reset_end;
      detect_cycle = -1;
      track_cycle  = -1;
      env.reset(RESET_CYCLES);
      reset_end = env.cycle();
      while (env.cycle() - reset_end < longint'(LINK_TIMEOUT)) begin
        read_ok(env, REG_STATUS, status);
        if (detect_cycle < 0 && status[5]) detect_cycle = env.cycle();
        if (status[2:0] != state) begin
          state = status[2:0];
          env.note($sformatf("state %0d, class %0d", state, status[9:8]));
        end
        if (status[2:0] == ST_TRACK) begin
          track_cycle = env.cycle();
          env.note($sformatf(
                   "TRACK %0d symbols after signal detect, STATUS 0x%04h, pga_gain %0d",
                   track_cycle - detect_cycle,
                   status[15:0],
                   env.dut.pga_gain
                   ));
          return;
        end
        env.wait_cycles(STATE_POLL);
      end
      env.error($sformatf("no TRACK within %0d symbols of reset", LINK_TIMEOUT));
    endtask

    task start(string cable_length, real offset_ppm, output bit ready,
               input real corner = TRANSFORMER_NOMINAL_HZ);
      ready = prepare(cable_length, offset_ppm, corner);
      if (!ready) return;
      link_up();
      ready = (track_cycle >= 0);
      if (ready) env.wait_cycles(KEY_DELAY);
    endtask

    // Key a tone two samples from now
    function tone key(real tone_amplitude, real hz, real drift, real duration_ns = 1.0e30);
      real on_ns = env.plant.clock.now_ns + 1.5 * SYMBOL_NS;
      onset = env.cycle() + 2;
      env.note($sformatf(
               "tone keyed: %.3f MHz, %.0f kHz per ms, amplitude %.4f",
               hz / 1.0e6,
               drift / 1.0e6,
               tone_amplitude
               ));
      return meter.add(tone_amplitude, hz, drift, on_ns, on_ns + duration_ns);
    endfunction

    // Read the FFE taps and the live mask through the shadow registers
    task refresh_coefficients();
      logic [31:0] mask;
      logic [31:0] data;
      real taps[FFE_TAPS];
      write_ok(env, REG_SHADOW_CTRL, 32'h1);
      read_ok(env, REG_TAP_MASK, mask);
      if (mask[EQ_TAPS-1:0] != last_mask) begin
        env.note($sformatf(
                 "TAP_MASK 0x%07h, %0d taps live", mask[EQ_TAPS-1:0], $countones(mask[EQ_TAPS-1:0])
                 ));
        last_mask = mask[EQ_TAPS-1:0];
      end
      for (int k = 0; k < FFE_TAPS; k++) begin
        read_ok(env, REG_SHADOW_FFE + APB_ADDR_W'(4 * k), data);
        taps[k] = mask[k] ? real'($signed(data[COEF_W-1:0])) / (2.0 ** COEF_FRAC) : 0.0;
      end
      meter.coef = taps;
    endtask

    // Run for a number of symbols with fresh taps in the meter
    task run_metered(int count);
      longint stop = env.cycle() + longint'(count);
      while (env.cycle() < stop) begin
        refresh_coefficients();
        poll_irq();
        if (stop - env.cycle() < longint'(REFRESH)) env.wait_cycles(int'(stop - env.cycle()));
        else env.wait_cycles(REFRESH);
      end
    endtask

    // Measure one window and print it
    task measure(int count = WINDOW);
      meter.clear();
      run_metered(count);
      report();
    endtask

    // Measure windows until a number of symbols after the onset
    task measure_until(int since_onset);
      while (env.cycle() - onset < longint'(since_onset)) begin
        int left = int'(longint'(since_onset) - (env.cycle() - onset));
        measure((left < WINDOW) ? WINDOW : ((left < 2 * WINDOW) ? left : WINDOW));
      end
    endtask

    function void report();
      string text = $sformatf("%0d symbols after onset:", env.cycle() - onset);
      foreach (meter.tracks[k]) begin
        text = {text, $sformatf(" tone %0d %.1f dB", k, meter.suppression(k))};
      end
      text = {
        text,
        $sformatf(
            " (all %.1f, lags -1 %.1f and +1 %.1f)",
            meter.total_suppression(),
            meter.lag_suppression(
                0
            ),
            meter.lag_suppression(
                1
            )
        )
      };
      for (int c = 0; c < CELLS; c++) begin
        int slot = cell_slot(c);
        text = {
          text,
          $sformatf(
              " | cell %0d %s%s %.4f MHz |w|^2 %0d (weight %0d)",
              c,
              probe_busy[slot] ? (probe_pullin[slot] ? "pull-in" : "busy") : "free",
              probe_lock[slot] ? " lock" : "",
              word_mhz(
                  probe_freq[slot]
              ),
              probe_power[slot],
              weight_power(
                  slot
              )
          )
        };
      end
      env.note(text);
      check_ports();
    endfunction

    // Frequency ports against the cells
    function void check_ports();
      int port_word[CELLS];
      port_word[0] = int'(env.dut.tone0_freq);
      port_word[1] = int'(env.dut.tone1_freq);
      for (int c = 0; c < CELLS; c++) begin
        int slot = cell_slot(c);
        if (probe_busy[slot] && magnitude(real'(port_word[c] - probe_freq[slot])) > 64.0)
          env.error($sformatf(
                    "tone%0d_freq 0x%06h, cell word 0x%06h", c, port_word[c], probe_freq[slot]));
      end
    endfunction

    function void expect_suppression(int k, real least_db, string what);
      env.note($sformatf(
               "tone %0d suppressed by %.1f dB %s (tone at the slicer %.1f dBFS)",
               k,
               meter.suppression(
                   k
               ),
               what,
               meter.tone_db(
                   k
               )
               ));
      if (meter.suppression(k) < least_db)
        env.error($sformatf(
                  "tone %0d suppressed by %.1f dB %s, %.1f dB needed",
                  k,
                  meter.suppression(
                      k
                  ),
                  what,
                  least_db
                  ));
    endfunction

    // Read and clear the interrupt status, and check the tone bits against the lock edges
    task poll_irq();
      logic [31:0] status;
      longint previous = irq_read_cycle;
      read_ok(env, REG_IRQ_STATUS, status);
      irq_read_cycle = env.apb.done_cycle;
      for (int i = 0; i < IRQ_W; i++) if (status[i]) irq_seen[i]++;
      for (int c = 0; c < CELLS; c++) begin
        int rises_sure = meter.edges_between(meter.lock_rises[c], previous - 1, irq_read_cycle - 3);
        int rises_any = meter.edges_between(meter.lock_rises[c], previous - 3, irq_read_cycle + 1);
        int falls_sure = meter.edges_between(meter.lock_falls[c], previous - 1, irq_read_cycle - 3);
        int falls_any = meter.edges_between(meter.lock_falls[c], previous - 3, irq_read_cycle + 1);
        if (rises_sure > 0 && !status[IRQ_ACQUIRED[c]])
          env.error($sformatf("tone%0d_lock rose, TONE%0d_ACQUIRED not set", c, c));
        if (status[IRQ_ACQUIRED[c]] && rises_any == 0)
          env.error($sformatf("TONE%0d_ACQUIRED set without a rise of tone%0d_lock", c, c));
        if (falls_sure > 0 && !status[IRQ_LOST[c]])
          env.error($sformatf("tone%0d_lock fell, TONE%0d_LOST not set", c, c));
        if (status[IRQ_LOST[c]] && falls_any == 0)
          env.error($sformatf("TONE%0d_LOST set without a fall of tone%0d_lock", c, c));
      end
      if (status != '0) write_ok(env, REG_IRQ_STATUS, status);
    endtask

    // Wait with the interrupt status polled
    task wait_polled(int count);
      longint stop = env.cycle() + longint'(count);
      while (env.cycle() < stop) begin
        poll_irq();
        if (stop - env.cycle() < longint'(IRQ_POLL)) env.wait_cycles(int'(stop - env.cycle()));
        else env.wait_cycles(IRQ_POLL);
      end
    endtask

    function int busy_cells();
      int count = 0;
      for (int c = 0; c < CELLS; c++) if (probe_busy[c]) count++;
      return count;
    endfunction

    function void expect_clean_decisions(string what);
      env.note($sformatf("%0d decisions %s, %0d errors", meter.checked, what, meter.decision_errors
               ));
      if (meter.checked < 1000)
        env.error($sformatf("only %0d valid decisions %s", meter.checked, what));
      if (meter.decision_errors != 0)
        env.error($sformatf(
                  "%0d decision errors %s, first in cycle %0d",
                  meter.decision_errors,
                  what,
                  meter.error_cycles[0]
                  ));
    endfunction

    // Tone amplitude on the line that gives an amplitude at the slicer input
    function real line_amplitude(real at_slicer, real hz);
      real re = 0.0;
      real im = 0.0;
      real omega = TWO_PI * hz / (SYMBOL_HZ * (1.0 + ppm * 1.0e-6));
      for (int j = 0; j < FFE_TAPS; j++) begin
        re += meter.coef[j] * $cos(omega * real'(j));
        im -= meter.coef[j] * $sin(omega * real'(j));
      end
      return at_slicer / ($sqrt(re * re + im * im) * env.plant.adc.gain_of(int'(env.dut.pga_gain)));
    endfunction

    // Link problems that no tone test may show
    function void expect_link_held();
      if (irq_seen[IRQ_LOCK_LOST] != 0 || irq_seen[IRQ_RETRAIN] != 0 || env.dut.lock !== 1'b1)
        env.error($sformatf(
                  "link lost with tones on: LOCK_LOST %0d, RETRAIN %0d, lock %0b",
                  irq_seen[IRQ_LOCK_LOST],
                  irq_seen[IRQ_RETRAIN],
                  env.dut.lock
                  ));
    endfunction

    // Measure to the deadline, then check the suppression of every tone
    task measure_deadline(int deadline = TARGET_SYMBOLS);
      real first_db[MAX_TONES];
      foreach (first_db[k]) first_db[k] = -1.0;
      while (env.cycle() - onset < longint'(deadline) - longint'(WINDOW)) begin
        measure();
        foreach (meter.tracks[k]) begin
          if (first_db[k] < 0.0 && meter.suppression(k) >= SUPPRESSION_DB)
            first_db[k] = real'(env.cycle() - onset);
        end
      end
      measure(int'(longint'(deadline) - (env.cycle() - onset)));
      foreach (meter.tracks[k]) begin
        expect_suppression(k, SUPPRESSION_DB, $sformatf(
                           "in the window ending %0d symbols after onset", env.cycle() - onset));
        env.note($sformatf(
                 "tone %0d: first window at %.0f dB or more ended %0.f symbols after onset",
                 k,
                 SUPPRESSION_DB,
                 first_db[k]
                 ));
      end
    endtask

    // Hold the suppression for two more windows with clean decisions
    task expect_clean_after();
      meter.start_decisions();
      measure(2 * WINDOW);
      meter.checking = 0;
      foreach (meter.tracks[k]) expect_suppression(k, SUPPRESSION_DB, "afterwards");
      expect_clean_decisions("after cancellation");
    endtask

    // Interference target: two drifting tones 6 dB under the signal, keyed in TRACK
    task target();
      bit ready;
      start(length, 0.0, ready);
      if (!ready) return;
      void'(key(amplitude, 9.3e6, DRIFT_SPEC));
      void'(key(amplitude, 21.7e6, -DRIFT_SPEC));
      measure_deadline();
      expect_link_held();
      expect_clean_after();
    endtask

    // One tone near a quarter of the symbol rate
    task quarter_rate();
      bit ready;
      start("10m", 0.0, ready);
      if (!ready) return;
      void'(key(amplitude, 31.1e6, DRIFT_SPEC));
      measure_deadline();
      expect_link_held();
      expect_clean_after();
    endtask

    // One tone near DC at the worst transformer corner, then a long run at one level
    task near_dc();
      localparam int RUN_SYMBOLS = 1024;
      bit ready;
      int releases;
      longint run_start;
      start("10m", 0.0, ready, 200.0e3);
      if (!ready) return;
      write_ok(env, REG_BLW_CORNER, BLW_CORNER_WORST);
      void'(key(amplitude, 0.7e6, DRIFT_SPEC));
      measure_deadline();
      expect_link_held();

      // Long run while the cell holds the tone
      releases = meter.releases[0] + meter.releases[1];
      meter.start_decisions();
      run_start = env.plant.tx.symbols_sent() + 64;
      env.plant.tx.inject_run(run_start, RUN_SYMBOLS, 1);
      env.note($sformatf("run of %0d symbols at +1 from symbol %0d", RUN_SYMBOLS, run_start));
      measure(2 * WINDOW);
      meter.checking = 0;
      if (env.plant.tx.runs_sent != 1) env.error("the long run was not sent");
      foreach (meter.tracks[k]) expect_suppression(k, SUPPRESSION_DB, "across the run");
      expect_clean_decisions("across the run");
      expect_link_held();
      if (meter.releases[0] + meter.releases[1] != releases)
        env.error("a cell was freed during the run");
    endtask

    // Two tones sweeping through each other
    //
    // They close at 200 kHz per ms and stay within RFI_DUP_DIST of each other for about 2,700
    // symbols, far less than RFI_DUP_DWELL, so no cell may be freed during the crossing.
    task crossing();
      localparam real SWEEP = 100.0e6;
      localparam real START_GAP = 150.0e3;
      localparam real CENTRE = 15.0e6;
      localparam real CLEAR_GAP = 100.0e3;
      localparam real RETAIN_GAP = 16.0 * 512.0 * SYMBOL_HZ / WORD_SCALE;
      bit  ready;
      real gap;
      int  releases_before;
      bit  both_locked = 0;
      tone low;
      tone high;
      start("10m", 0.0, ready);
      if (!ready) return;
      low  = key(amplitude, CENTRE - START_GAP / 2.0, SWEEP);
      high = key(amplitude, CENTRE + START_GAP / 2.0, -SWEEP);

      // Both tones locked before they come within the crossing distance
      do begin
        measure();
        gap = high.frequency(env.plant.clock.now_ns) - low.frequency(env.plant.clock.now_ns);
        if (env.dut.tone0_lock === 1'b1 && env.dut.tone1_lock === 1'b1) both_locked = 1;
      end while (gap > RETAIN_GAP + 10.0e3 && !both_locked);
      env.note($sformatf("tones %.1f kHz apart, both cells locked: %0b", gap / 1.0e3, both_locked));
      if (!both_locked) env.error("both cells were not locked before the crossing");

      // Through the crossing and apart again, with no cell freed
      releases_before = meter.releases[0] + meter.releases[1];
      do begin
        measure();
        gap = high.frequency(env.plant.clock.now_ns) - low.frequency(env.plant.clock.now_ns);
      end while (gap > -CLEAR_GAP);
      if (meter.releases[0] + meter.releases[1] != releases_before)
        env.error($sformatf(
                  "%0d cell releases while both tones were on",
                  meter.releases[0] + meter.releases[1] - releases_before
                  ));
      measure();
      foreach (meter.tracks[k]) expect_suppression(k, SUPPRESSION_DB, "after the crossing");
      expect_link_held();
    endtask

    // Two tones 0.5 MHz apart
    task close_tones();
      bit ready;
      start("10m", 0.0, ready);
      if (!ready) return;
      void'(key(amplitude, 14.2e6, DRIFT_SPEC));
      void'(key(amplitude, 14.7e6, -DRIFT_SPEC));
      measure_deadline();
      if (busy_cells() != 2) env.error("the second of two close tones has no cell");
      expect_link_held();
      expect_clean_after();
    endtask

    // One tone halfway between bins 20 and 21 of the far-end clock, which must be handed over once
    //
    // A scan that was running when the tone was keyed may also hand over a bin far from the tone.
    // The scan model checks every handover, so only bins 19 to 22 are counted here.
    task half_bin(real offset_ppm);
      bit ready;
      int count;
      int tone_count = 0;
      int first;
      start("10m", offset_ppm, ready);
      if (!ready) return;
      first = meter.handover_bins.size();
      void'(key(amplitude, 20.5 * BIN_HZ * (1.0 + offset_ppm * 1.0e-6), 0.0));
      measure_deadline();
      count = meter.handovers[0] + meter.handovers[1];
      for (int i = first; i < meter.handover_bins.size(); i++)
        if (meter.handover_bins[i] inside {[19 : 22]}) tone_count++;
      env.note($sformatf(
               "%0d handovers in %0d symbols, %0d of them to bins 19 to 22",
               count,
               env.cycle() - onset,
               tone_count
               ));
      if (tone_count != 1)
        env.error($sformatf("%0d handovers of bins 19 to 22 for one tone, 1 expected", tone_count));
      expect_link_held();
    endtask

    // Link start with one or two tones on from the first sample
    task from_start_case(string cable_length, int count);
      real hz[2] = '{17.3e6, 9.3e6};
      real drift[2] = '{DRIFT_SPEC, -DRIFT_SPEC};
      if (!prepare(cable_length, 0.0)) return;
      for (int k = 0; k < count; k++) begin
        void'(meter.add(amplitude, hz[k], drift[k], 0.0, 1.0e30));
        env.note($sformatf("tone keyed from the start: %.1f MHz, amplitude %.4f", hz[k] / 1.0e6,
                           amplitude));
      end
      onset = 0;
      link_up();
      if (track_cycle < 0) return;
      env.note($sformatf(
               "startup with %0d %s: %0d symbols from signal detect to TRACK",
               count,
               count == 1 ? "tone" : "tones",
               track_cycle - detect_cycle
               ));
      if (track_cycle - detect_cycle > longint'(STARTUP_BUDGET))
        env.error($sformatf(
                  "TRACK %0d symbols after signal detect, budget %0d",
                  track_cycle - detect_cycle,
                  STARTUP_BUDGET
                  ));
      measure();
      measure();
      foreach (meter.tracks[k]) expect_suppression(k, SUPPRESSION_DB, "after startup");
      expect_link_held();
      expect_clean_after();
    endtask

    // Wait until the meter has seen a handover, or a number of symbols
    task wait_handover(int timeout, output int which);
      longint stop = env.cycle() + longint'(timeout);
      int handovers_before[CELLS];
      which = -1;
      for (int c = 0; c < CELLS; c++) handovers_before[c] = meter.handovers[c];
      while (env.cycle() < stop && which < 0) begin
        env.wait_cycles(1);
        for (int c = 0; c < CELLS; c++) if (meter.handovers[c] != handovers_before[c]) which = c;
      end
    endtask

    // Stop a tone from the next sample on
    function void unkey(tone radio);
      radio.off_ns = env.plant.clock.now_ns + 1.5 * SYMBOL_NS;
    endfunction

    // A tone removed during pull-in, and one removed while its cell is locked
    task removed();
      bit ready;
      start("10m", 0.0, ready);
      if (!ready) return;
      removed_in_pullin();
      removed_in_tracking();
    endtask

    // Remove the tone as soon as a cell takes it
    task removed_in_pullin();
      int which;
      int rises;
      longint removal;
      longint deadline;
      tone radio;
      radio = key(amplitude, 17.3e6, DRIFT_SPEC);
      wait_handover(TARGET_SYMBOLS, which);
      if (which < 0) begin
        env.error("no cell took the tone");
        return;
      end
      unkey(radio);
      removal = env.cycle() + 2;
      env.note($sformatf(
               "tone removed with cell %0d in %s",
               which,
               probe_pullin[cell_slot(
                   which
               )] ? "pull-in" : "tracking"
               ));
      if (!probe_pullin[cell_slot(which)]) env.error("the cell left pull-in at once");
      rises = meter.lock_rises[which].size();
      deadline = meter.last_handover[which] + longint'(CFG_RESET.rfi_pullin_timeout) +
          longint'(REMOVE_GRACE);
      while (probe_busy[cell_slot(which)] && env.cycle() < deadline) wait_polled(IRQ_POLL);
      env.note($sformatf(
               "cell %0d freed %0d symbols after the handover, %0d after removal",
               which,
               meter.last_release[which] - meter.last_handover[which],
               meter.last_release[which] - removal
               ));
      if (probe_busy[cell_slot(which)])
        env.error($sformatf(
                  "cell %0d still busy %0d symbols after the handover",
                  which,
                  env.cycle() - meter.last_handover[which]
                  ));
      if (meter.lock_rises[which].size() != rises)
        env.error($sformatf(
                  "cell %0d reported lock in cycle %0d (|w|^2 %0d) after its tone was removed in pull-in",
                  which,
                  meter.lock_rises[which][$],
                  meter.rise_power[which][$]
                  ));
    endtask

    // Remove the tone once its cell reports lock
    task removed_in_tracking();
      int which;
      int rises;
      longint removal;
      longint deadline;
      tone radio;
      radio = key(amplitude, 17.3e6, DRIFT_SPEC);
      deadline = env.cycle() + longint'(TARGET_SYMBOLS);
      which = -1;
      while (which < 0 && env.cycle() < deadline) begin
        int nearest;
        wait_polled(64);
        nearest = meter.nearest_cell(meter.tone_word(meter.tracks.size() - 1, env.cycle() - 1));
        if (nearest >= 0 && meter.last_port_lock[nearest]) which = nearest;
      end
      if (which < 0) begin
        env.error("no cell locked to the second tone");
        return;
      end
      wait_polled(WINDOW);
      unkey(radio);
      removal = env.cycle() + 2;
      rises   = meter.lock_rises[which].size();
      env.note($sformatf(
               "tone removed with cell %0d locked, |w|^2 %0d", which, probe_power[cell_slot(which)]
               ));
      wait_polled(REMOVE_GRACE);
      if (meter.last_port_lock[which])
        env.error($sformatf("tone%0d_lock still high %0d symbols after removal", which, REMOVE_GRACE
                  ));
      else
        env.note($sformatf(
                 "tone%0d_lock fell %0d symbols after removal",
                 which,
                 meter.lock_falls[which][$] - removal
                 ));
      wait_polled(int'(CFG_RESET.rfi_rel_dwell) + 2 * REMOVE_GRACE);
      if (probe_busy[cell_slot(which)]) env.error($sformatf("cell %0d not freed", which));
      else
        env.note(
            $sformatf(
            "cell %0d freed %0d symbols after removal", which, meter.last_release[which] - removal
            ));
      if (meter.lock_rises[which].size() != rises)
        env.error($sformatf("cell %0d reported lock again without the tone", which));
      if (irq_seen[IRQ_LOST[which]] == 0) env.error($sformatf("no TONE%0d_LOST interrupt", which));
    endtask

    // Amplitude-modulated tones with inverter bursts
    task am_bursts();
      localparam real BURST_RATE = 20.0e3;
      localparam real BURST_NS = 40.0;
      localparam int BURST_SPAN = 48;
      bit   ready;
      tone  first;
      tone  second;
      burst inverter;
      int   near_burst = 0;
      int   releases;
      start("10m", 0.0, ready);
      if (!ready) return;
      first = key(amplitude, 9.3e6, DRIFT_SPEC);
      first.am_depth = 0.5;
      first.am_rate_hz = 2.0e3;
      second = key(amplitude, 21.7e6, -DRIFT_SPEC);
      second.am_depth = 0.5;
      second.am_rate_hz = 3.0e3;
      inverter = env.plant.add_burst(4.0 * amplitude, BURST_RATE, BURST_NS, 30.0e6,
                                     env.plant.clock.now_ns + 100.0);
      env.note($sformatf(
               "AM depth 0.5 at 2 and 3 kHz, bursts of %.2f at %.0f kHz",
               4.0 * amplitude,
               BURST_RATE / 1.0e3
               ));
      measure_deadline();
      expect_link_held();

      // Decision errors only right after a burst edge
      releases = meter.releases[0] + meter.releases[1];
      meter.start_decisions();
      measure(2 * WINDOW);
      meter.checking = 0;
      foreach (meter.error_cycles[i]) begin
        real since = env.plant.sample_time(
            meter.error_cycles[i] - longint'(LATENCY)
        ) - inverter.first_ns;
        real period = 1.0e9 / BURST_RATE;
        since -= $floor(since / period) * period;
        if (since < BURST_NS + real'(BURST_SPAN) * SYMBOL_NS) near_burst++;
      end
      env.note($sformatf(
               "%0d decisions, %0d errors, %0d of them within %0d symbols of a burst",
               meter.checked,
               meter.decision_errors,
               near_burst,
               BURST_SPAN
               ));
      if (meter.decision_errors != longint'(near_burst))
        env.error(
            $sformatf(
            "%0d decision errors away from the bursts", meter.decision_errors - longint'(near_burst)
            ));
      foreach (meter.tracks[k]) expect_suppression(k, SUPPRESSION_DB, "with bursts");
      if (meter.releases[0] + meter.releases[1] != releases)
        env.error("a cell was freed while both tones were held");
    endtask

    // Cable swapped from 100 m to 10 m while a cell is locked
    task cable_swap();
      localparam int ALARM = 8192;
      bit ready;
      int which = -1;
      int word_before[CELLS];
      longint deadline;
      longint exit_cycle;
      logic [31:0] flags;
      start("100m", 0.0, ready);
      if (!ready) return;
      void'(key(amplitude, 17.3e6, DRIFT_SPEC));
      measure_deadline();

      // Shorten the alarm dwell to save symbols, since only the retrain of the swap matters
      // here. It is shortened after the tone is cancelled, because the alarm count runs through
      // the acquisition and a dwell shorter than it would retrain on the radio.
      write_ok(env, REG_ALARM_DWELL, ALARM);

      // Swap the cable without a break in the signal
      for (int c = 0; c < CELLS; c++) word_before[c] = probe_freq[cell_slot(c)];
      if (!env.plant.channel.load(env.cable_file("cable_10m"))) return;
      env.note("cable swapped to 10 m");
      env.wait_cycles(2 * WINDOW);
      read_ok(env, REG_SAT_FLAGS, flags);
      env.note($sformatf("SAT_FLAGS 0x%03h %0d symbols after the swap", flags[SAT_W-1:0], 2 * WINDOW
               ));

      // Wait for the retrain and look at the cells around it
      deadline = env.cycle() + 100_000;
      while (env.dut.lock === 1'b1 && env.cycle() < deadline) env.wait_cycles(1);
      if (env.dut.lock === 1'b1) begin
        env.error("no retrain within 100,000 symbols of the swap");
        return;
      end
      env.wait_cycles(16);
      exit_cycle = meter.receiver_falls[$];
      for (int c = 0; c < CELLS; c++) begin
        int slot = cell_slot(c);
        longint fall = meter.lock_falls[c].size() > 0 ? meter.lock_falls[c][$] : -1;
        env.note($sformatf(
                 "cell %0d after the retrain in cycle %0d: %s, word 0x%06h (0x%06h before), weight zero from cycle %0d, tone%0d_lock fell in cycle %0d",
                 c,
                 exit_cycle,
                 probe_busy[slot] ? "busy" : "free",
                 probe_freq[slot],
                 word_before[c],
                 meter.zeroed_at[c],
                 c,
                 fall
                 ));
        if (probe_busy[slot] && meter.zeroed_at[c] < 0)
          env.error($sformatf("cell %0d weight not zeroed at the retrain", c));
        if (meter.last_port_lock[c]) env.error($sformatf("tone%0d_lock high after the retrain", c));
      end

      // Relink on 10 m and cancel again
      deadline = env.cycle() + 200_000;
      while (env.dut.lock !== 1'b1 && env.cycle() < deadline) env.wait_cycles(STATE_POLL);
      if (env.dut.lock !== 1'b1) begin
        env.error("no TRACK on the 10 m cable within 200,000 symbols of the retrain");
        return;
      end
      env.note($sformatf("TRACK again %0d symbols after the retrain", env.cycle() - exit_cycle));
      onset = env.cycle();
      measure_deadline();
    endtask

    // Shadow |w|^2 of a cell in the U4.12 power scale
    function int shadow_power(logic [31:0] word);
      longint re = longint'($signed(word[15:0]));
      longint im = longint'($signed(word[31:16]));
      return int'((re * re + im * im) >> WEIGHT_FRAC);
    endfunction

    // A tone that fades below RFI_DET_THR must show no lock meanwhile
    task lock_invariant();
      localparam int POWER_HIGH = 112;
      localparam int POWER_LOW = 20;
      localparam real HZ = 12.3e6;
      localparam int CHECKS = 300;
      localparam int SPACING = 256;
      bit ready;
      real high;
      real low;
      tone radio;
      logic [31:0] data;
      int seen_low_locked = 0;
      int seen_low = 0;
      int falls;
      int rises;
      int tracker;
      start("10m", 0.0, ready);
      if (!ready) return;
      refresh_coefficients();
      high = line_amplitude($sqrt(real'(POWER_HIGH) / POWER_SCALE), HZ);
      low = line_amplitude($sqrt(real'(POWER_LOW) / POWER_SCALE), HZ);
      radio = key((high + low) / 2.0, HZ, DRIFT_SPEC);
      radio.am_depth = (high - low) / (high + low);
      radio.am_rate_hz = 4.0e3;
      env.note($sformatf(
               "AM depth %.3f at 4 kHz, |w|^2 from about %0d to %0d",
               radio.am_depth,
               POWER_LOW,
               POWER_HIGH
               ));

      // Shadow weight and reported lock, captured in one cycle
      for (int i = 0; i < CHECKS; i++) begin
        longint captured;
        write_ok(env, REG_SHADOW_CTRL, 32'h1);
        captured = env.apb.done_cycle;
        for (int c = 0; c < CELLS; c++) begin
          int power;
          bit lock_then;
          read_ok(env, (c == 0) ? REG_SHADOW_TONE0_W : REG_SHADOW_TONE1_W, data);
          power = shadow_power(data);
          lock_then = meter.lock_history[c][ring(captured)];
          if (probe_busy[cell_slot(c)] && power < meter.det_threshold) begin
            seen_low++;
            if (lock_then) seen_low_locked++;
          end
          if (lock_then && power < meter.det_threshold - 1)
            env.error($sformatf(
                      "cell %0d: shadow |w|^2 %0d under RFI_DET_THR with lock reported", c, power));
        end
        if (i % 4 == 0) poll_irq();
        if (i % 16 == 0) report();
        env.wait_cycles(SPACING);
      end

      // The cell kept the tone through every fade and reported lock again after it
      falls = meter.lock_falls[0].size() + meter.lock_falls[1].size();
      rises = meter.lock_rises[0].size() + meter.lock_rises[1].size();
      env.note($sformatf(
               "%0d captures below RFI_DET_THR, %0d with lock; %0d lock rises, %0d falls, %0d releases",
               seen_low,
               seen_low_locked,
               rises,
               falls,
               meter.releases[0] + meter.releases[1]
               ));
      if (seen_low == 0) env.error("the tone never faded below RFI_DET_THR");
      if (falls < 2 || rises < 3) env.error("lock did not follow the fades");
      tracker = (meter.lock_rises[1].size() > 0 &&
                 (meter.lock_rises[0].size() == 0 || meter.lock_rises[1][0] < meter.lock_rises[0][0])) ? 1 : 0;
      if (meter.releases[tracker] != 0)
        env.error($sformatf("cell %0d, which tracked the tone, was freed in a fade", tracker));
      for (int c = 0; c < CELLS; c++) begin
        for (int i = 0; i < meter.rise_power[c].size(); i++)
        if (meter.rise_power[c][i] * 8 < meter.det_threshold * 9)
          env.error(
              $sformatf(
              "cell %0d lock rose at |w|^2 %0d, under 9/8 of RFI_DET_THR", c, meter.rise_power[c][i]
              ));
      end
      for (int c = 0; c < CELLS; c++) begin
        if (meter.lock_rises[c].size() > 0 && irq_seen[IRQ_ACQUIRED[c]] == 0)
          env.error($sformatf("no TONE%0d_ACQUIRED interrupt", c));
      end
    endtask

    // A name ending in _s and a number is the same test on another seed
    task run_test(string name);
      logic [31:0] flags;
      int cut = name.len();
      while (cut > 0 && name[cut-1] >= "0" && name[cut-1] <= "9") cut--;
      if (cut >= 2 && cut < name.len() && name.substr(cut - 2, cut - 1) == "_s")
        name = name.substr(0, cut - 3);
      run_named(name);
      if (meter != null) env.note(meter.scan.summary());
      read_ok(env, REG_SAT_FLAGS, flags);
      env.note($sformatf("SAT_FLAGS 0x%03h at the end", flags[SAT_W-1:0]));
    endtask

    task run_named(string name);
      case (name)
        "tone_target_10m": begin
          length = "10m";
          target();
        end
        "tone_target_100m": begin
          length = "100m";
          target();
        end
        "tone_quarter_rate": quarter_rate();
        "tone_near_dc": near_dc();
        "tone_crossing": crossing();
        "tone_close": close_tones();
        "tone_half_bin_m200": half_bin(-200.0);
        "tone_half_bin_p200": half_bin(200.0);
        "tone_from_start": from_start_case("100m", 1);
        "tone_removed": removed();
        "tone_am_bursts": am_bursts();
        "tone_cable_swap": cable_swap();
        "tone_lock_invariant": lock_invariant();
        default: env.error($sformatf("unknown tone test %s", name));
      endcase
    endtask
  endclass

  // Test names and their runs
  task automatic run(string name, amq_env env, output bit found);
    tone_bench bench;
    found = (name.len() > 5 && name.substr(0, 4) == "tone_");
    if (!found) return;
    bench = new(env);
    bench.run_test(name);
  endtask

endpackage
