// Amlune-EQ tone tests keyed in TRACK

// Waive the file name check: the classes live in the package that names this file
// verilator lint_off DECLFILENAME

// Waive the unused check in this file: tests read whole register words for a field or two
// verilator lint_off UNUSEDSIGNAL

package amq_tests_tone_track_pkg;

  import amq_pkg::*;
  import amq_plant_pkg::*;
  import amq_env_pkg::*;
  import amq_model_pkg::*;
  import amq_test_lib_pkg::*;
  import amq_tests_tone_pkg::*;
  import amq_tests_tone_corner_pkg::*;
  import amq_tests_loops_pkg::*;

  // Symbols from the entry into TRACK to the keying
  localparam int TRACK_DWELL = 11_000;

  // Symbols watched after a tone is removed
  localparam int REMOVED_WATCH = 40_000;

  // Move of the window-mean sampling phase, in symbols, that counts as a whole-symbol slip
  localparam real SLIP_SYMBOLS = 0.75;

  // Frequency ranges of the drawn two-tone cases
  localparam real DRAW_LOW_MIN = 1.0e6;
  localparam real DRAW_LOW_MAX = 29.0e6;
  localparam real DRAW_HIGH_MIN = 32.0e6;
  localparam real DRAW_HIGH_MAX = 60.0e6;
  localparam int unsigned DRAW_STREAM = 11;

  // Long run under uncancelled tones
  localparam logic [31:0] CTRL_TONES_OFF = 32'h0000_0018;
  localparam int RUN_LENGTH = 1024;
  localparam int RUN_SETTLED = 256;
  localparam int RUN_POLL = 16;
  localparam int UNCANCELLED_DWELL = 4096;

  class tone_track_bench extends tone_corner_bench;
    real level;

    // Unwrapped sampling phase against the far-end pulse peak, in symbols
    bit phase_on;
    longint phase_offset;
    real phase_sum;
    longint phase_count;
    real phase_low;
    real phase_high;
    real phase_before;
    real phase_worst;
    bit slip_check;
    int slips;

    function new(amq_env test_env);
      super.new(test_env);
      phase_on = 0;
      phase_offset = 0;
      phase_count = 0;
      slip_check = 0;
      slips = 0;
    endfunction

    // Follow the sampling phase every cycle
    task follow_phase();
      forever begin
        longint cycle;
        real position;
        real phase;
        @(posedge env.dut.clk);
        cycle = env.cycle() - 1;
        if (!phase_on || cycle < 1) continue;
        position = env.plant.truth_phase(cycle) / real'(PI_CODES);
        phase = real'(env.plant.truth_index(cycle) - cycle - phase_offset) + position - 0.5;
        phase_sum += phase;
        phase_count++;
        if (phase < phase_low) phase_low = phase;
        if (phase > phase_high) phase_high = phase;
      end
    endtask

    function void start_phase();
      longint cycle = env.cycle() - 1;
      phase_offset = env.plant.truth_index(cycle) - cycle;
      phase_on = 1;
      clear_phase();
    endfunction

    function void clear_phase();
      phase_sum = 0.0;
      phase_count = 0;
      phase_low = 1.0e9;
      phase_high = -1.0e9;
    endfunction

    function real mean_phase();
      return (phase_count > 0) ? phase_sum / real'(phase_count) : 0.0;
    endfunction

    // Reach TRACK and wait TRACK_DWELL symbols with the interrupts polled
    task start_settled(string cable_length, real offset_ppm, output bit ready);
      logic [31:0] data;
      ready = prepare(cable_length, offset_ppm);
      if (!ready) return;
      fork
        follow_phase();
      join_none
      link_up();
      ready = (track_cycle >= 0);
      if (!ready) return;
      wait_polled(TRACK_DWELL - WINDOW);
      start_phase();
      wait_polled(WINDOW);
      phase_before = mean_phase();
      refresh_coefficients();
      read_ok(env, REG_LEVEL, data);
      level = real'(data[LEVEL_W-1:0]) / (2.0 ** LEVEL_FRAC);
      env.note($sformatf(
               "%0d symbols in TRACK: level %.4f, MSE port %.2f dB, sampling phase %.3f symbol from the pulse peak",
               env.cycle() - track_cycle,
               level,
               mse_port_db(
                   real'(env.dut.mse)
               ),
               phase_before
               ));
    endtask

    // Line amplitude of a tone that reaches the slicer at a given amplitude, through the
    // transformer, the gain held since TRACK and the FFE taps read back
    function real line_for_slicer(real at_slicer, real hz);
      real re = 0.0;
      real im = 0.0;
      real omega = TWO_PI * hz / (SYMBOL_HZ * (1.0 + ppm * 1.0e-6));
      real corner = env.plant.magnetics.corner_hz();
      real magnetics = hz / $sqrt(hz * hz + corner * corner);
      for (int j = 0; j < FFE_TAPS; j++) begin
        re += meter.coef[j] * $cos(omega * real'(j));
        im -= meter.coef[j] * $sin(omega * real'(j));
      end
      return at_slicer / ($sqrt(re * re + im * im) * meter.gain_ref * magnetics);
    endfunction

    // Key a tone at half the level at the slicer, 6 dB under the signal
    function tone key_half_level(real hz, real drift);
      real line = line_for_slicer(level / 2.0, hz);
      env.note($sformatf(
               "tone at %.3f MHz sized to %.4f at the slicer (%.1f dBFS)",
               hz / 1.0e6,
               level / 2.0,
               to_db(
                   level * level / 8.0
               )
               ));
      return key(line, hz, drift);
    endfunction

    // Both cells, without the suppression of a removed tone
    function void note_cells(longint since);
      string text = $sformatf("%0d symbols after the removal:", env.cycle() - since);
      for (int c = 0; c < CELLS; c++) begin
        int slot = cell_slot(c);
        text = {
          text,
          $sformatf(
              " | cell %0d %s%s %.4f MHz |w|^2 %0d",
              c,
              probe_busy[slot] ? (probe_pullin[slot] ? "pull-in" : "busy") : "free",
              probe_lock[slot] ? " lock" : "",
              word_mhz(
                  probe_freq[slot]
              ),
              probe_power[slot]
          )
        };
      end
      env.note(text);
      check_ports();
    endfunction

    // Sequencer and scan state, for the window notes
    task note_status();
      logic [31:0] status;
      logic [31:0] tones;
      read_ok(env, REG_STATUS, status);
      read_ok(env, REG_TONE_STATUS, tones);
      env.note($sformatf(
               "STATUS 0x%04h (RUN_FLAG %0b), TONE_STATUS 0x%05h (ACQ_BUSY %0b), MSE port %.2f dB, %0d decision errors in the count%s",
               status[15:0],
               status[STATUS_RUN_FLAG],
               tones[16:0],
               tones[16],
               mse_port_db(
                   real'(env.dut.mse)
               ),
               meter.decision_errors,
               phase_on ? $sformatf(
                   ", sampling phase %.3f symbol (%.3f to %.3f)",
                   mean_phase(),
                   phase_low,
                   phase_high
               ) : ""
               ));
    endtask

    // Close a window with the sequencer state and the slip check
    task close_window();
      real moved;
      note_status();
      if (!phase_on || phase_count == 0) return;
      moved = mean_phase() - phase_before;
      if (magnitude(moved) > magnitude(phase_worst)) phase_worst = moved;
      if (slip_check && magnitude(moved) >= SLIP_SYMBOLS) begin
        slips++;
        if (slips == 1)
          env.error($sformatf(
                    "whole-symbol slip: window-mean sampling phase %.3f symbol, %.3f before keying",
                    mean_phase(),
                    phase_before
                    ));
      end
      clear_phase();
    endtask

    // Measure to the deadline with the state of every window, then check every tone
    task watched_deadline();
      real first_db[MAX_TONES];
      foreach (first_db[k]) first_db[k] = -1.0;
      phase_worst = 0.0;
      meter.start_decisions();
      while (env.cycle() - onset < longint'(TARGET_SYMBOLS) - longint'(WINDOW)) begin
        measure();
        close_window();
        foreach (meter.tracks[k]) begin
          if (first_db[k] < 0.0 && meter.suppression(k) >= SUPPRESSION_DB)
            first_db[k] = real'(env.cycle() - onset);
        end
      end
      measure(int'(longint'(TARGET_SYMBOLS) - (env.cycle() - onset)));
      close_window();
      env.note($sformatf(
               "%0d of %0d decisions wrong in the %0d symbols after keying",
               meter.decision_errors,
               meter.checked,
               TARGET_SYMBOLS
               ));
      meter.checking = 0;
      foreach (meter.tracks[k]) begin
        expect_suppression(k, SUPPRESSION_DB, $sformatf(
                           "in the window ending %0d symbols after onset", env.cycle() - onset));
        env.note($sformatf(
                 "tone %0d: first window at %.0f dB or more ended %.0f symbols after onset",
                 k,
                 SUPPRESSION_DB,
                 first_db[k]
                 ));
      end
    endtask

    // A locked cell within two bins of every tone
    function void expect_cells_on_tones();
      foreach (meter.tracks[k]) begin
        int which = meter.nearest_cell(meter.tone_word(k, env.cycle() - 1));
        if (which < 0) begin
          env.error($sformatf("no cell on tone %0d", k));
          continue;
        end
        env.note($sformatf(
                 "tone %0d held by cell %0d at %.4f MHz, lock %0b",
                 k,
                 which,
                 word_mhz(
                     probe_freq[cell_slot(which)]
                 ),
                 meter.last_port_lock[which]
                 ));
        if (!meter.last_port_lock[which])
          env.error($sformatf("cell %0d on tone %0d does not report lock", which, k));
      end
    endfunction

    // Two windows after the deadline with every decision right, and the slip check through them
    task clean_after_watched();
      meter.start_decisions();
      measure(WINDOW);
      close_window();
      measure(WINDOW);
      close_window();
      meter.checking = 0;
      foreach (meter.tracks[k]) expect_suppression(k, SUPPRESSION_DB, "afterwards");
      expect_clean_decisions("after cancellation");
    endtask

    function void phase_verdict();
      env.note($sformatf(
               "sampling phase %.3f symbol from the pulse peak before keying, largest window-mean move %.3f symbol, %0d windows past %.2f symbol",
               phase_before,
               phase_worst,
               slips,
               SLIP_SYMBOLS
               ));
    endfunction

    // One tone below about 2 MHz keyed in TRACK on 10 m at +200 ppm
    task low_tone(real hz);
      bit ready;
      start_settled("10m", 200.0, ready);
      if (!ready) return;
      void'(key_half_level(hz, DRIFT_SPEC));
      watched_deadline();
      expect_cells_on_tones();
      expect_link_held();
      clean_after_watched();
      expect_link_held();
    endtask

    // Decisions after a locked tone is removed on the 30 m loss-variant cable at -100 ppm
    //
    // The transient of the removal lasts while the tracking weight decays from |w|^2 P to
    // RFI_REL_THR, 2^W_TRACK * ln(P / RFI_REL_THR) updates at the tracking step, and the
    // release dwell that frees the cell after it. Every decision after that must be right.
    task removed_spurious();
      bit ready;
      tone radio;
      int which;
      int power;
      int mu;
      int release_threshold;
      int release_dwell;
      int transient;
      int late_errors = 0;
      int handovers_before;
      longint removal;
      longint first_late = -1;
      longint last_late = -1;
      start_settled("30m_ks115d80", -100.0, ready);
      if (!ready) return;
      radio = key_half_level(27.7e6, DRIFT_SPEC);
      watched_deadline();
      expect_link_held();
      which = meter.nearest_cell(meter.tone_word(0, env.cycle() - 1));
      if (which < 0 || !meter.last_port_lock[which]) begin
        env.error("no cell locked on the tone within 40,000 symbols, the removal was not reached");
        return;
      end

      // Bound the removal transient from the release rule
      read_field(REG_MU_RFI, mu);
      read_field(REG_RFI_REL_THR, release_threshold);
      read_field(REG_RFI_REL_DWELL, release_dwell);
      power = probe_power[cell_slot(which)];
      transient = release_dwell;
      if (power > release_threshold)
        transient += int'($ceil((2.0 ** ((mu >> 8) & 31)) * $ln(real'(power) / real'(release_threshold))));

      // Remove the tone and check the decisions to REMOVED_WATCH symbols after it
      handovers_before = meter.handovers[0] + meter.handovers[1];
      unkey(radio);
      removal = env.cycle() + 2;
      env.note($sformatf(
               "tone removed with cell %0d locked at |w|^2 %0d: transient bound %0d symbols (W_TRACK %0d, RFI_REL_THR %0d, RFI_REL_DWELL %0d)",
               which,
               power,
               transient,
               (mu >> 8) & 31,
               release_threshold,
               release_dwell
               ));
      meter.start_decisions();
      while (env.cycle() - removal < longint'(REMOVED_WATCH)) begin
        int left = int'(longint'(REMOVED_WATCH) - (env.cycle() - removal));
        wait_polled((left < WINDOW) ? left : WINDOW);
        note_cells(removal);
        note_status();
      end
      meter.checking = 0;

      // Judge the decisions after the transient
      foreach (meter.error_cycles[i]) begin
        longint sample = meter.error_cycles[i] - longint'(LATENCY);
        if (sample < removal + longint'(transient)) continue;
        late_errors++;
        if (first_late < 0) first_late = sample - removal;
        last_late = sample - removal;
      end
      env.note($sformatf(
               "%0d decisions after the removal, %0d wrong, %0d of them after the transient (from %0d to %0d symbols after the removal); cell %0d %s, %0d handovers since",
               meter.checked,
               meter.decision_errors,
               late_errors,
               first_late,
               last_late,
               which,
               probe_busy[cell_slot(
                   which
               )] ? "still busy" : $sformatf(
                   "freed %0d symbols after the removal", meter.last_release[which] - removal
               ),
               meter.handovers[0] + meter.handovers[1] - handovers_before
               ));
      if (meter.checked < longint'(REMOVED_WATCH) - 64)
        env.error($sformatf("only %0d valid decisions after the removal", meter.checked));
      if (meter.decision_errors >= MAX_ERRORS)
        env.error($sformatf("%0d decision errors, more than the record holds", meter.decision_errors));
      if (late_errors != 0)
        env.error($sformatf(
                  "%0d decision errors after the removal transient, the first %0d symbols after the removal",
                  late_errors,
                  first_late
                  ));
      expect_link_held();
    endtask

    // Two tones keyed at once on 100 m at +200 ppm, one falling and one rising
    task two_tones(real low_hz, real high_hz);
      bit ready;
      slip_check = 1;
      start_settled("100m", 200.0, ready);
      if (!ready) return;
      void'(key_half_level(low_hz, -DRIFT_SPEC));
      void'(key_half_level(high_hz, DRIFT_SPEC));
      watched_deadline();
      expect_cells_on_tones();
      expect_link_held();
      clean_after_watched();
      expect_link_held();
      phase_verdict();
    endtask

    // Two tones drawn from the plant seed, one in each range
    task two_tones_drawn();
      amq_rng draw = new(derive_seed(env.plant.plant_seed(), DRAW_STREAM));
      real low_hz = DRAW_LOW_MIN + (DRAW_LOW_MAX - DRAW_LOW_MIN) * draw.uniform();
      real high_hz = DRAW_HIGH_MIN + (DRAW_HIGH_MAX - DRAW_HIGH_MIN) * draw.uniform();
      env.note($sformatf("drawn tones: %.3f and %.3f MHz", low_hz / 1.0e6, high_hz / 1.0e6));
      two_tones(low_hz, high_hz);
    endtask

    // A 1,024-symbol run at +1 under uncancelled tones 6 dB below the signal
    //
    // The tone cells and the scan are off, so the tones stay on the decisions and break the
    // run's flag into short pieces. Tones 6 dB down turn no +1 into -1, so the flag is
    // one-sided from the 128th symbol of the run on, no rise after that is a swing, and the
    // gaps of the flag inside the run are far shorter than the hold-off. From RUN_SETTLED
    // symbols into the run to its end, STATUS.RUN_FLAG must therefore read 1 at every poll,
    // and the taps and the level must not move.
    task run_under_tones(real corner, real first_hz, real second_hz);
      bit ready;
      logic [31:0] status;
      taps_t early;
      taps_t late;
      longint at_symbol;
      longint run_start = -1;
      int polls = 0;
      int clear_polls = 0;
      longint first_clear = -1;
      ready = prepare("10m", 0.0, corner);
      if (!ready) return;
      fork
        follow_phase();
      join_none
      link_up();
      if (track_cycle < 0) return;
      write_ok(env, REG_BLW_CORNER, blw_corner_setting(corner));
      wait_polled(TRACK_DWELL);
      refresh_coefficients();
      read_ok(env, REG_LEVEL, status);
      level = real'(status[LEVEL_W-1:0]) / (2.0 ** LEVEL_FRAC);

      // Key the tones with the cells and the scan off
      write_ok(env, REG_CTRL, CTRL_RESET_VALUE & ~CTRL_TONES_OFF);
      env.note("CTRL.RFI_EN and CTRL.ACQ_EN cleared");
      void'(key_half_level(first_hz, 0.0));
      if (second_hz > 0.0) void'(key_half_level(second_hz, 0.0));
      env.wait_cycles(UNCANCELLED_DWELL);
      note_status();

      // Inject the run and find its first held symbol at the ADC
      at_symbol = env.plant.tx.symbols_sent() + 16;
      env.plant.tx.inject_run(at_symbol, RUN_LENGTH, 1);
      while (run_start < 0) begin
        env.wait_cycles(1);
        if (env.plant.truth_index(env.cycle() - 1) >= at_symbol &&
            env.plant.truth_symbol(env.cycle() - 1) == 1)
          run_start = env.cycle() - 1;
      end
      env.note($sformatf("run of %0d symbols at +1 from cycle %0d", RUN_LENGTH, run_start));

      // Poll the flag from RUN_SETTLED symbols on to the end of the run
      env.wait_cycles(RUN_SETTLED);
      amq_loops_tests::capture_taps(env, early);
      while (env.cycle() - run_start < longint'(RUN_LENGTH)) begin
        read_ok(env, REG_STATUS, status);
        polls++;
        if (!status[STATUS_RUN_FLAG]) begin
          clear_polls++;
          if (first_clear < 0) first_clear = env.apb.setup_cycle - run_start;
        end
        env.wait_cycles(RUN_POLL);
      end
      amq_loops_tests::capture_taps(env, late);
      env.note($sformatf(
               "RUN_FLAG clear at %0d of %0d polls from symbol %0d of the run to its end",
               clear_polls,
               polls,
               RUN_SETTLED
               ));
      if (clear_polls != 0)
        env.error($sformatf(
                  "the run was not reported at %0d of %0d polls, the first %0d symbols into it",
                  clear_polls,
                  polls,
                  first_clear
                  ));
      if (!amq_loops_tests::same_taps(early, late))
        env.error("taps or level changed inside the run");
      if (env.plant.tx.runs_sent != 1) env.error("the long run was not sent");
      note_status();
    endtask

    // Name of a low-tone case: tone_track_low_<kHz>k
    function bit low_tone_name(string name, output real hz);
      string prefix = "tone_track_low_";
      int khz;
      if (name.len() <= prefix.len() + 1 || name.substr(0, prefix.len() - 1) != prefix) return 0;
      if (name[name.len()-1] != "k") return 0;
      khz = name.substr(prefix.len(), name.len() - 2).atoi();
      hz = real'(khz) * 1.0e3;
      return khz > 0;
    endfunction

    task run_track(string name, output bit found);
      real hz;
      found = 1;
      case (name)
        "tone_track_removed_30mk": removed_spurious();
        "tone_track_two_100m": two_tones(13.25e6, 32.03e6);
        "tone_track_two_100m_draw": two_tones_drawn();
        "tone_track_run_two": run_under_tones(TRANSFORMER_NOMINAL_HZ, 2.5e6, 5.0e6);
        "tone_track_run_one_c200k": run_under_tones(200.0e3, 4.0e6, 0.0);
        default: begin
          found = low_tone_name(name, hz);
          if (found) low_tone(hz);
        end
      endcase
    endtask
  endclass

  // Test names and their runs, with the same _s<seed> rule as the other tone tests
  task automatic run(string name, amq_env env, output bit found);
    tone_track_bench bench;
    logic [31:0] flags;
    string base = seedless(name);
    found = (base.len() > 11 && base.substr(0, 10) == "tone_track_");
    if (!found) return;
    bench = new(env);
    bench.run_track(base, found);
    if (!found) return;
    if (bench.meter != null) env.note(bench.meter.scan.summary());
    read_ok(env, REG_SAT_FLAGS, flags);
    env.note($sformatf("SAT_FLAGS 0x%03h at the end", flags[SAT_W-1:0]));
  endtask

endpackage
