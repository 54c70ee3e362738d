// Amlune-EQ tone corner-case tests

// Waive the file name check: the classes live in the package that names this file
// verilator lint_off DECLFILENAME

// Waive the unused check in this file: tests read whole register words for a field or two
// verilator lint_off UNUSEDSIGNAL

package amq_tests_tone_corner_pkg;

  import amq_pkg::*;
  import amq_plant_pkg::*;
  import amq_env_pkg::*;
  import amq_model_pkg::*;
  import amq_test_lib_pkg::*;
  import amq_tests_tone_pkg::*;

  localparam int POINT = 1000;
  localparam int PRINT_EVERY = 8;
  localparam int KINK_SETTLE = 8192;
  localparam real CROSS_GAP = 240.0e3;
  localparam int CROSS_AFTER = 16384;
  localparam int CROSS_TAIL = 8000;
  localparam int CROSS_LIMIT = 4_600_000;
  localparam int NOISE_SYMBOLS = 120_000;
  localparam int EMPTY_SYMBOLS = 60_000;
  localparam int BURSTS = 12;
  localparam int BURST_SYMBOLS = 1536;
  localparam int BURST_SPACING = 6144;
  localparam int RUN_SYMBOLS = 1024;
  localparam int RUN_SPACING = 8192;
  localparam int WEAK_POWER = 40;
  localparam real DRIFT_SLOW = 2.5e6;
  localparam real DRIFT_WIDE = 100.0e6;
  localparam real QUARTER_HZ = SYMBOL_HZ / 4.0;

  // Registers that this package writes, by offset so that the tests build on every map
  localparam logic [APB_ADDR_W-1:0] ACQ_DET_THR_OFFSET = 12'h2E4;

  class tone_corner_bench extends tone_bench;
    bit runs_on;
    int runs_injected;

    function new(amq_env test_env);
      super.new(test_env);
      runs_on = 0;
      runs_injected = 0;
    endfunction

    // Change the drift or the amplitude of a keyed tone from two samples on, with continuous
    // phase
    function void redrift(int k, real drift, real new_amplitude = -1.0);
      tone_track entry = meter.tracks[k];
      tone old = entry.source_at(env.plant.clock.now_ns);
      real switch_ns = env.plant.clock.now_ns + 1.5 * SYMBOL_NS;
      tone fresh;
      if (new_amplitude < 0.0) new_amplitude = old.amplitude;
      fresh = env.plant.add_tone(new_amplitude, old.frequency(switch_ns), drift, switch_ns,
                                 old.off_ns);
      fresh.phase_rad = old.phase(switch_ns);
      old.off_ns = switch_ns;
      entry.source = old;
      entry.next_source = fresh;
      entry.switch_ns = switch_ns;
      env.note($sformatf(
               "tone %0d now drifts %.1f kHz per ms at %.4f MHz, amplitude %.4f",
               k,
               drift / 1.0e6,
               fresh.frequency_hz / 1.0e6,
               new_amplitude
               ));
    endfunction

    // Frequency of tone k now
    function real hz_now(int k);
      real now_ns = env.plant.clock.now_ns;
      return meter.tracks[k].source_at(now_ns).frequency(now_ns);
    endfunction

    function int release_count();
      return meter.releases[0] + meter.releases[1];
    endfunction

    function int rise_count();
      return meter.lock_rises[0].size() + meter.lock_rises[1].size();
    endfunction

    task read_field(logic [APB_ADDR_W-1:0] address, output int value);
      logic [31:0] data;
      read_ok(env, address, data);
      value = int'(data);
    endtask

    // No tone lock at all, and no acquired interrupt
    function void expect_no_lock(string what);
      env.note($sformatf(
               "%s: %0d handovers, %0d releases, %0d lock rises",
               what,
               meter.handovers[0] + meter.handovers[1],
               release_count(),
               rise_count()
               ));
      if (rise_count() != 0)
        env.error($sformatf("%s: a cell reported lock %0d times", what, rise_count()));
      for (int c = 0; c < CELLS; c++) begin
        if (irq_seen[IRQ_ACQUIRED[c]] != 0)
          env.error($sformatf("%s: TONE%0d_ACQUIRED set", what, c));
      end
    endfunction

    // Wait with progress lines
    task wait_reported(int count);
      longint stop = env.cycle() + longint'(count);
      while (env.cycle() < stop) begin
        int left = int'(stop - env.cycle());
        wait_polled((left < 4 * WINDOW) ? left : 4 * WINDOW);
        report();
      end
    endtask

    // Absolute scan threshold at zero and back, in the design and the scan model
    task open_scan();
      write_ok(env, ACQ_DET_THR_OFFSET, 0);
      meter.scan.threshold = 0.0;
    endtask

    task close_scan();
      write_ok(env, ACQ_DET_THR_OFFSET, int'(CFG_RESET.acq_det_thr));
      meter.scan.threshold = real'(CFG_RESET.acq_det_thr) / 256.0;
    endtask

    // Lock evidence

    task removed_pullin();
      bit ready;
      start("10m", 0.0, ready);
      if (!ready) return;
      removed_in_pullin();
    endtask

    task removed_tracking();
      bit ready;
      start("10m", 0.0, ready);
      if (!ready) return;
      removed_in_tracking();
    endtask

    // Noise alone on the 100 m cable
    task noise_100m();
      bit ready;
      start("100m", 0.0, ready);
      if (!ready) return;
      onset = env.cycle();
      wait_reported(NOISE_SYMBOLS);
      expect_no_lock("noise only");
    endtask

    // Every scan hands its largest bin over, with no tone on the line
    task empty_handover();
      bit ready;
      int handovers;
      start("10m", 0.0, ready);
      if (!ready) return;
      onset = env.cycle();
      open_scan();
      env.note("ACQ_DET_THR 0: the scan hands over noise peaks");
      wait_reported(EMPTY_SYMBOLS);
      close_scan();
      handovers = meter.handovers[0] + meter.handovers[1];
      if (handovers == 0) env.error("no handover on an empty line, the case was not reached");
      wait_reported(int'(CFG_RESET.rfi_pullin_timeout) + REMOVE_GRACE);
      expect_no_lock("empty handovers");
    endtask

    // Short bursts of a tone, each gone before a cell can confirm it
    task burst_handover();
      bit ready;
      int handovers;
      start("10m", 0.0, ready);
      if (!ready) return;
      onset = env.cycle();
      for (int i = 0; i < BURSTS; i++) begin
        void'(key(amplitude, 17.3e6 + real'(i) * 0.61e6, DRIFT_SPEC, real'(BURST_SYMBOLS) * SYMBOL_NS));
        wait_polled(BURST_SPACING);
        if (i % 4 == 3) report();
      end
      wait_reported(int'(CFG_RESET.rfi_pullin_timeout) + REMOVE_GRACE);
      handovers = meter.handovers[0] + meter.handovers[1];
      if (handovers == 0) env.error("no handover of a tone burst, the case was not reached");
      expect_no_lock($sformatf("%0d bursts of %0d symbols", BURSTS, BURST_SYMBOLS));
    endtask

    // A tone 1 dB above RFI_DET_THR at a bin centre
    task weak_tone();
      bit ready;
      real hz = 12.0 * BIN_HZ;
      real line;
      longint keyed;
      int which = -1;
      start("10m", 0.0, ready);
      if (!ready) return;
      refresh_coefficients();
      line = line_amplitude($sqrt(real'(WEAK_POWER) / POWER_SCALE), hz);
      void'(key(line, hz, DRIFT_SPEC));
      keyed = onset;
      env.note($sformatf("|w|^2 of %0d expected at the slicer", WEAK_POWER));
      while (which < 0 && env.cycle() - keyed < longint'(TARGET_SYMBOLS)) begin
        wait_polled(IRQ_POLL);
        for (int c = 0; c < CELLS; c++) if (meter.lock_rises[c].size() > 0) which = c;
        if ((env.cycle() - keyed) % (4 * WINDOW) < IRQ_POLL) report();
      end
      report();
      if (which < 0) begin
        env.error($sformatf("the weak tone was not locked within %0d symbols", TARGET_SYMBOLS));
        return;
      end
      env.note($sformatf(
               "cell %0d locked %0d symbols after keying at |w|^2 %0d",
               which,
               meter.lock_rises[which][0] - keyed,
               meter.rise_power[which][0]
               ));
    endtask

    // Near-DC tone with long runs

    // Long runs at alternating levels until stopped
    task inject_runs();
      int level = 1;
      runs_on = 1;
      while (runs_on) begin
        env.plant.tx.inject_run(env.plant.tx.symbols_sent() + 64, RUN_SYMBOLS, level);
        runs_injected++;
        level = -level;
        env.wait_cycles(RUN_SPACING);
      end
    endtask

    task near_dc_case(real hz, real corner, string cable_length);
      bit ready;
      start(cable_length, 0.0, ready, corner);
      if (!ready) return;
      write_ok(env, REG_BLW_CORNER, blw_corner_setting(corner));
      void'(key(amplitude, hz, DRIFT_SPEC));
      fork
        inject_runs();
      join_none
      env.note($sformatf("runs of %0d symbols every %0d symbols", RUN_SYMBOLS, RUN_SPACING));
      measure_deadline();
      expect_link_held();
      expect_clean_after();
      runs_on = 0;
      env.note($sformatf("%0d runs injected, %0d sent", runs_injected, env.plant.tx.runs_sent));
      if (env.plant.tx.runs_sent < 5) env.error("fewer than five long runs were sent");
    endtask

    // Crossing tones

    // Suppression of both tones at 1,000-symbol points, outside the crossing window
    //
    // The tones are keyed apart and approach each other at 100 kHz/ms each until they are close
    // to the window, where the drifts of the case are set. The window lasts while the tones are
    // closer than 2^-W_TRACK / (2 pi) cycles per symbol, twice the tracking weight's bandwidth,
    // and for 16,384 symbols after. Points are checked from 40,000 symbols after keying and
    // 8,192 symbols after the drifts of the case are set, because the approach is faster than
    // any requirement. Both cells share the tones near the window, so each tone's suppression
    // is taken against the residual of both, which bounds it from below. Decisions are checked
    // from the first point to the end, the window included.
    task crossing_run(string tag, real centre, real start_gap, real final_low, real final_high,
                      bit unkey_at_crossing = 0, bit keep_cells = 0);
      bit ready;
      int mu;
      real window_hz;
      real switch_gap;
      real gap;
      longint keyed;
      longint check_from;
      longint window_end = -1;
      bit switched = 0;
      bit crossed = 0;
      bit both_locked = 0;
      int points = 0;
      int failed = 0;
      int releases_before = -1;
      real worst = 99.0;

      start("10m", 0.0, ready);
      if (!ready) return;
      read_field(REG_MU_RFI, mu);
      window_hz = (2.0 ** (-((mu >> 8) & 31))) / TWO_PI * SYMBOL_HZ;
      switch_gap = window_hz + (final_low - final_high) * real'(KINK_SETTLE + 16 * POINT) *
          SYMBOL_NS * 1.0e-9;
      env.note($sformatf(
               "%s: crossing window %.2f kHz (W_TRACK %0d), drifts %.1f and %.1f kHz per ms from %.2f kHz apart",
               tag,
               window_hz / 1.0e3,
               (mu >> 8) & 31,
               final_low / 1.0e6,
               final_high / 1.0e6,
               switch_gap / 1.0e3
               ));

      void'(key(amplitude, centre - start_gap / 2.0, DRIFT_WIDE));
      void'(key(amplitude, centre + start_gap / 2.0, -DRIFT_WIDE));
      keyed = onset;
      check_from = keyed + longint'(CROSS_LIMIT);

      while (env.cycle() - keyed < longint'(CROSS_LIMIT)) begin
        real db[2];
        bit in_window;
        meter.clear();
        run_metered(POINT);
        gap = hz_now(1) - hz_now(0);
        for (int k = 0; k < 2; k++) begin
          db[k] = (meter.total_left <= 0.0) ? 99.0 : to_db(meter.tone_sum[k] / meter.total_left);
        end
        if (env.dut.tone0_lock === 1'b1 && env.dut.tone1_lock === 1'b1) both_locked = 1;

        // Set the drifts of the case near the window
        if (!switched && gap <= switch_gap) begin
          switched = 1;
          redrift(0, final_low);
          redrift(1, final_high);
          check_from = env.cycle() + longint'(KINK_SETTLE);
          if (check_from < keyed + longint'(TARGET_SYMBOLS)) check_from = keyed + longint'(TARGET_SYMBOLS);
          env.note($sformatf("%s: both cells locked during the approach: %0b", tag, both_locked));
          if (!both_locked) env.error($sformatf("%s: both cells were not locked before the crossing", tag));
        end

        // Unkey the upper tone where the two meet
        if (unkey_at_crossing && !crossed && gap <= 0.0) begin
          unkey(meter.tracks[1].source_at(env.plant.clock.now_ns));
          env.note($sformatf("%s: tone 1 unkeyed at the crossing", tag));
          meter.checking = 0;
          return;
        end
        if (!crossed && gap <= -window_hz) begin
          crossed = 1;
          window_end = env.cycle() + longint'(CROSS_AFTER);
        end

        // Check the point
        in_window = (gap < window_hz && !crossed) || (crossed && env.cycle() < window_end);
        if (env.cycle() >= check_from && releases_before < 0) begin
          releases_before = release_count();
          meter.start_decisions();
        end
        if (env.cycle() - longint'(POINT) >= check_from && !in_window) begin
          points++;
          for (int k = 0; k < 2; k++) begin
            if (db[k] < worst) worst = db[k];
            if (db[k] < SUPPRESSION_DB) begin
              failed++;
              if (failed <= 4)
                env.error($sformatf(
                          "%s: tone %0d suppressed by %.1f dB at %.2f kHz apart, %0d symbols after keying",
                          tag,
                          k,
                          db[k],
                          gap / 1.0e3,
                          env.cycle() - keyed
                          ));
            end
          end
        end
        if ((env.cycle() - keyed) % (8 * POINT) < POINT)
          env.note($sformatf(
                   "%s: %.2f kHz apart, %0d symbols after keying: %.1f and %.1f dB%s%s",
                   tag,
                   gap / 1.0e3,
                   env.cycle() - keyed,
                   db[0],
                   db[1],
                   in_window ? " (crossing window)" : "",
                   (env.cycle() - longint'(POINT) >= check_from) ? "" : " (not checked)"
                   ));
        if (window_end >= 0 && env.cycle() >= window_end + longint'(CROSS_TAIL)) break;
      end

      // Verdict
      env.note($sformatf(
               "%s: %0d points checked outside the window, %0d tone values under %.0f dB, worst %.1f dB",
               tag,
               points,
               failed,
               SUPPRESSION_DB,
               worst
               ));
      if (window_end < 0 || env.cycle() < window_end + longint'(CROSS_TAIL))
        env.error($sformatf("%s: the tones did not cross within %0d symbols", tag, CROSS_LIMIT));
      if (points == 0) env.error($sformatf("%s: no point was checked", tag));
      meter.checking = 0;
      expect_clean_decisions("from the first point on");
      if (keep_cells && releases_before >= 0 && release_count() != releases_before)
        env.error($sformatf(
                  "%s: %0d cell releases while both tones were on",
                  tag,
                  release_count() - releases_before
                  ));
      expect_link_held();
    endtask

    // One tone unkeyed at the crossing, then a new tone keyed elsewhere
    task cross_unkey();
      int dwell;
      int release_dwell;
      int which;
      real wait_symbols;
      crossing_run("unkey", 15.0e6, CROSS_GAP, DRIFT_SPEC, -DRIFT_SPEC, 1);
      if (meter.tracks.size() < 2) return;
      read_field(REG_RFI_DUP_DWELL, dwell);
      read_field(REG_RFI_REL_DWELL, release_dwell);
      wait_symbols = real'(dwell) + real'(release_dwell) + real'(WINDOW);
      env.note($sformatf(
               "waiting RFI_DUP_DWELL %0d + RFI_REL_DWELL %0d + %0d symbols", dwell, release_dwell, WINDOW));
      wait_reported(int'(wait_symbols));

      // Key the next tone whether or not the cell left without a tone is free
      // yet. It coasts through the centre and is freed only once its weight
      // has decayed, later than RFI_DUP_DWELL, so the new tone's own target
      // decides whether it came free in time.
      env.note($sformatf("%0d cells busy with one tone left", busy_cells()));
      void'(key(amplitude, 27.3e6, -DRIFT_SPEC));
      while (env.cycle() - onset < longint'(TARGET_SYMBOLS - WINDOW)) measure();
      measure(int'(longint'(TARGET_SYMBOLS) - (env.cycle() - onset)));
      expect_suppression(0, SUPPRESSION_DB, "for the tone left from the crossing");
      expect_suppression(2, SUPPRESSION_DB, "for the new tone, 40,000 symbols after keying");
      which = meter.nearest_cell(meter.tone_word(2, env.cycle() - 1));
      if (which < 0) env.error("the new tone has no cell");
      else env.note($sformatf("the new tone is held by cell %0d", which));
      expect_link_held();
    endtask

    // One tone handed to both cells
    //
    // The tone steps up by 6 dB while the locked cell's weight is held nearly still by a
    // tracking step shift of 16, so the scan sees half the tone and hands it to the free cell.
    // The step shift returns to its reset value once the second cell has the tone.
    task duplicate();
      localparam int DUP_DWELL = 16384;
      localparam logic [31:0] MU_RFI_SLOW = 32'h0010_1005;
      localparam logic [31:0] MU_RFI_RESET = 32'h0010_0805;
      bit ready;
      int which = -1;
      int second = -1;
      int handovers[CELLS];
      longint deadline;
      longint formed;
      int releases;
      start("10m", 0.0, ready);
      if (!ready) return;
      void'(key(amplitude / 2.0, 17.3e6, 0.0));
      deadline = env.cycle() + longint'(TARGET_SYMBOLS);
      while (which < 0 && env.cycle() < deadline) begin
        wait_polled(IRQ_POLL);
        for (int c = 0; c < CELLS; c++) if (meter.last_port_lock[c]) which = c;
      end
      if (which < 0) begin
        env.error("no cell locked to the tone");
        return;
      end
      measure();

      // Hand the same tone to the free cell
      write_ok(env, REG_RFI_DUP_DWELL, DUP_DWELL);
      write_ok(env, REG_MU_RFI, MU_RFI_SLOW);
      for (int c = 0; c < CELLS; c++) handovers[c] = meter.handovers[c];
      redrift(0, 0.0, amplitude);
      deadline = env.cycle() + longint'(TARGET_SYMBOLS);
      while (second < 0 && env.cycle() < deadline) begin
        env.wait_cycles(16);
        for (int c = 0; c < CELLS; c++) if (meter.handovers[c] != handovers[c]) second = c;
      end
      write_ok(env, REG_MU_RFI, MU_RFI_RESET);
      if (second < 0) begin
        env.error("no second handover, the duplicate was not formed");
        return;
      end
      env.wait_cycles(4);
      formed = env.cycle();
      env.note($sformatf(
               "cell %0d handed word 0x%06h, cell %0d holds 0x%06h",
               second,
               probe_freq[cell_slot(second)],
               which,
               probe_freq[cell_slot(which)]
               ));
      if (magnitude(real'(probe_freq[cell_slot(second)] - probe_freq[cell_slot(which)])) >
          WORD_SCALE / 128.0)
        env.error("the second handover is more than one bin from the tone, no duplicate formed");

      // One of the two is freed, and the tone stays cancelled
      releases = release_count();
      deadline = formed + longint'(DUP_DWELL) + longint'(CFG_RESET.rfi_pullin_timeout) +
          longint'(CFG_RESET.rfi_rel_dwell) + longint'(WINDOW);
      while (release_count() == releases && env.cycle() < deadline) begin
        wait_polled(IRQ_POLL);
      end
      if (release_count() == releases) begin
        env.error($sformatf("the duplicate was not cleared within %0d symbols", deadline - formed));
        return;
      end
      env.note($sformatf("duplicate cleared %0d symbols after the handover", env.cycle() - formed));
      measure();
      measure();
      expect_suppression(0, SUPPRESSION_DB, "after the duplicate");
      if (busy_cells() != 1) env.error($sformatf("%0d cells busy with one tone", busy_cells()));
      expect_link_held();
    endtask

    // Targets

    // Interference target with the far end offset or a tone at a quarter of the symbol rate
    task target_case(string cable_length, real offset_ppm, real first_hz, real second_hz);
      bit ready;
      start(cable_length, offset_ppm, ready);
      if (!ready) return;
      void'(key(amplitude, first_hz, DRIFT_SPEC));
      void'(key(amplitude, second_hz, -DRIFT_SPEC));
      measure_deadline();
      expect_link_held();
      expect_clean_after();
    endtask

    // Name of a near-DC case: tone_dc_<kHz>k_c<corner kHz>k_<length>
    function bit near_dc_name(string name, output real hz, output real corner, output string len);
      int khz;
      int corner_khz;
      int first = -1;
      int second = -1;
      if (name.len() < 8 || name.substr(0, 7) != "tone_dc_") return 0;
      for (int i = 8; i < name.len(); i++) begin
        if (name[i] == "_") begin
          if (first < 0) first = i;
          else if (second < 0) second = i;
        end
      end
      if (first < 0 || second < 0) return 0;
      khz = name.substr(8, first - 2).atoi();
      corner_khz = name.substr(first + 2, second - 2).atoi();
      len = name.substr(second + 1, name.len() - 1);
      hz = real'(khz) * 1.0e3;
      corner = real'(corner_khz) * 1.0e3;
      return khz > 0 && corner_khz > 0;
    endfunction

    task run_corner(string name, output bit found);
      real hz;
      real corner;
      string len;
      found = 1;
      case (name)
        "tone_removed_pullin": removed_pullin();
        "tone_removed_tracking": removed_tracking();
        "tone_noise_100m": noise_100m();
        "tone_empty_handover": empty_handover();
        "tone_burst_handover": burst_handover();
        "tone_weak": weak_tone();
        "tone_cross_fast": crossing_run("fast", 15.0e6, CROSS_GAP, DRIFT_SPEC, -DRIFT_SPEC, 0, 1);
        "tone_cross_slow": crossing_run("slow", 15.0e6, CROSS_GAP, DRIFT_SLOW, -DRIFT_SLOW);
        "tone_cross_still_up": crossing_run("still, other up", 15.0e6, CROSS_GAP, DRIFT_SPEC, 0.0);
        "tone_cross_still_down": crossing_run("still, other down", 15.0e6, CROSS_GAP, 0.0, -DRIFT_SPEC);
        "tone_cross_wide": crossing_run("0.8 bin", 15.0e6, 0.8 * BIN_HZ, DRIFT_SPEC, -DRIFT_SPEC);
        "tone_cross_unkey": cross_unkey();
        "tone_duplicate": duplicate();
        "tone_start_10m_one": from_start_case("10m", 1);
        "tone_start_10m_two": from_start_case("10m", 2);
        "tone_start_100m_one": from_start_case("100m", 1);
        "tone_start_100m_two": from_start_case("100m", 2);
        "tone_target_10m_quarter": target_case("10m", 0.0, QUARTER_HZ - 3.0e3, 9.3e6);
        "tone_target_100m_quarter": target_case("100m", 0.0, QUARTER_HZ - 3.0e3, 9.3e6);
        "tone_target_10m_m200": target_case("10m", -200.0, 20.5 * BIN_HZ * (1.0 - 200.0e-6), 9.3e6);
        "tone_target_10m_p200": target_case("10m", 200.0, 20.5 * BIN_HZ * (1.0 + 200.0e-6), 9.3e6);
        "tone_target_100m_m200":
        target_case("100m", -200.0, 20.5 * BIN_HZ * (1.0 - 200.0e-6), 9.3e6);
        "tone_target_100m_p200":
        target_case("100m", 200.0, 20.5 * BIN_HZ * (1.0 + 200.0e-6), 9.3e6);
        default: begin
          found = near_dc_name(name, hz, corner, len);
          if (found) near_dc_case(hz, corner, len);
        end
      endcase
    endtask
  endclass

  // Test names and their runs, with the same _s<seed> rule as the other tone tests
  task automatic run(string name, amq_env env, output bit found);
    tone_corner_bench bench;
    logic [31:0] flags;
    string base = name;
    int cut = name.len();
    while (cut > 0 && name[cut-1] >= "0" && name[cut-1] <= "9") cut--;
    if (cut >= 2 && cut < name.len() && name.substr(cut - 2, cut - 1) == "_s")
      base = name.substr(0, cut - 3);
    bench = new(env);
    bench.run_corner(base, found);
    if (!found) return;
    if (bench.meter != null) env.note(bench.meter.scan.summary());
    read_ok(env, REG_SAT_FLAGS, flags);
    env.note($sformatf("SAT_FLAGS 0x%03h at the end", flags[SAT_W-1:0]));
  endtask

endpackage
