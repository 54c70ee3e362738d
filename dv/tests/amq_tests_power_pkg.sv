// Amlune-EQ power and register tests

// Waive the file name check: the package shares this file with its probe and the probe binding
// verilator lint_off DECLFILENAME

// Waive the unused check in this file: tests read whole register words for a field or two
// verilator lint_off UNUSEDSIGNAL

package amq_tests_power_pkg;

  import amq_pkg::*;
  import amq_plant_pkg::*;
  import amq_env_pkg::*;
  import amq_model_pkg::*;
  import amq_reg_model_pkg::*;
  import amq_scoreboard_pkg::*;
  import amq_test_lib_pkg::*;

  // Run lengths in symbols
  localparam int TRACK_TIMEOUT = 250_000;
  localparam int MEASURE_SYMBOLS = 32_768;
  localparam int SEGMENT_SYMBOLS = 6_000;
  localparam int TONE_TIMEOUT = 60_000;
  localparam longint RING = 16;
  localparam longint IRQ_RING = 1024;

  // Power targets
  localparam longint UPDATE_SPACING = 16;

  // Power target runs: the policy with the reset values takes well under this from TRACK, and
  // the decisions are checked over a million symbols after it ends
  localparam int POLICY_TIMEOUT = 400_000;
  localparam int TARGET_SYMBOLS = 1_048_576;
  localparam int LONG_REPORT_SYMBOLS = 131_072;

  // Strobes in a row spaced more than one symbol apart that show the decimation in force,
  // and the distances from a strobe that the enable report tells apart
  localparam int DECIMATED_STROBES = 4;
  localparam int STROBE_LAGS = 17;

  // 100 m figures with the policy ended, and the bursts that the policy must outlast
  localparam int POLICY_CONVERGE = 250_000;
  localparam int ACCURACY_100M_SYMBOLS = 100_000;
  localparam int SER_100M_SYMBOLS = 2_000_000;
  localparam int BURST_SPACING = 2_600;
  localparam int BURST_RUN_SYMBOLS = 2_000_000;
  localparam real POLICY_BURST_AMPLITUDE = 2.0;

  // Tone that fails a step: 18 dB below the received signal, with acquisition off so that no
  // cell takes it and pauses the policy
  localparam real FAIL_TONE_DB = -18.0;
  localparam real FAIL_TONE_HZ = 9.7e6;
  localparam int FAIL_TONE_MARGIN = 256;
  localparam int MSE_REFERENCE_SYMBOLS = 4_096;
  localparam int MSE_RECOVERY_SYMBOLS = 4_096;

  // Registers of the stepwise policy, by address, because their fields differ between maps
  localparam logic [APB_ADDR_W-1:0] PRUNE_GUARD_ADDRESS = 12'h268;
  localparam logic [APB_ADDR_W-1:0] PRUNE_READAPT_ADDRESS = 12'h26C;
  localparam logic [APB_ADDR_W-1:0] PRUNE_SETTLE_ADDRESS = 12'h270;
  localparam logic [EQ_TAPS-1:0] ALL_LIVE = '1;

  // Shortened policy for the window tests, and a threshold that suits the gain code at which
  // the AGC settles on the 10 m cable
  localparam int QUICK_SETTLE = 8_192;
  localparam int QUICK_THRESHOLD = 32'h0001_0506;

  // Line and interference
  localparam real BIN_HZ = 125.0e6 / 128.0;
  localparam real TONE_AMPLITUDE = 0.25;

  localparam logic [31:0] CLASS_FORCED_0 = 32'h010C_0A08;
  localparam logic [31:0] IRQ_ALL = 32'h0000_03FF;
  localparam logic [31:0] GUARD_NONE = 32'h0001_0000;
  localparam logic [31:0] GUARD_WIDEST = 32'h0001_FFFF;

  // One cycle of the design's enables and ports, taken by the bound probe
  typedef struct packed {
    state_e state;
    tap_mask_t live_mask;
    logic [FFE_TAPS-1:0] ffe_live;
    logic strobe;
    logic [FFE_TAPS-1:0] ffe_update;
    logic [DFE_TAPS-1:0] dfe_update;
    logic level_update;
    logic blw_update;
    logic [CELLS-1:0] weight_update;
    logic prune_pass;
    logic policy_done;
    logic check_end;
    logic check_fail;
    logic [CELLS-1:0] cell_pullin;
    logic agc_step;
    logic excluded;
    logic hold;
    logic irq;
    mse_t mse;
    freq_t tone0_freq;
    freq_t tone1_freq;
    logic [FFE_TAPS-1:0][COEF_W-1:0] ffe_coef;
    logic [DFE_TAPS-1:0][DFE_W-1:0] dfe_coef;
    level_t level;
  } probe_t;

  function automatic int ones(logic [63:0] value);
    int count = 0;
    for (int i = 0; i < 64; i++) count += int'(value[i]);
    return count;
  endfunction

  // Counters on the design's tap and update enables
  class amq_power_meter;
    amq_env env;
    probe_t last;
    bit seen;

    // Rates over a measurement
    bit counting;
    longint cycles;
    longint strobes;
    longint ffe_updates;
    longint dfe_updates;
    longint level_updates;
    longint blw_updates;
    longint any_updates;
    longint live_sum;
    int live_most;
    int live_least;
    longint mask_mismatches;

    // Prune policy events since the latest clear
    int passes;
    int checks;
    int fails;
    longint pass_cycle;
    longint check_cycle;
    tap_mask_t mask_before_pass;
    tap_mask_t mask_after_pass;
    int pullins;
    longint pullin_start;
    longint pullin_end;
    int agc_steps;
    longint void_cycle;
    longint excluded_since_void;
    longint window_length;
    longint window_excluded;
    int idle_entries;
    longint idle_cycle;

    // Decimation in force, and the live mask around a failed check and a TRACK exit
    longint last_strobe;
    int spaced_strobes;
    longint decimated_cycle;
    bit decimated_at_check;
    tap_mask_t mask_after_fail;
    longint fail_cycle;
    longint track_exit;
    tap_mask_t mask_after_exit;

    // Enables by their distance from the latest strobe: FFE, DFE, level and BLW
    longint lag_counts[4][STROBE_LAGS];

    // Tone cell weight changes, from the tone probes
    longint weight_changes;
    int weight_last[CELLS][2];

    // Latest cycles, for capture and race checks
    probe_t ring[RING];
    longint ring_cycle[RING];
    bit irq_ring[IRQ_RING];
    longint irq_ring_cycle[IRQ_RING];

    function new(amq_env test_env);
      env = test_env;
      seen = 0;
      counting = 0;
      foreach (ring_cycle[i]) ring_cycle[i] = -1;
      foreach (irq_ring_cycle[i]) irq_ring_cycle[i] = -1;
      clear_counts();
      clear_events();
    endfunction

    function void clear_counts();
      cycles = 0;
      strobes = 0;
      ffe_updates = 0;
      dfe_updates = 0;
      level_updates = 0;
      blw_updates = 0;
      any_updates = 0;
      live_sum = 0;
      live_most = 0;
      live_least = EQ_TAPS;
      mask_mismatches = 0;
      weight_changes = 0;
      foreach (lag_counts[i, k]) lag_counts[i][k] = 0;
    endfunction

    function void clear_events();
      passes = 0;
      checks = 0;
      fails = 0;
      pass_cycle = -1;
      check_cycle = -1;
      pullins = 0;
      pullin_start = -1;
      pullin_end = -1;
      agc_steps = 0;
      void_cycle = -1;
      excluded_since_void = 0;
      window_length = 0;
      window_excluded = 0;
      idle_entries = 0;
      idle_cycle = -1;
      last_strobe = -1;
      spaced_strobes = 0;
      decimated_cycle = -1;
      decimated_at_check = 0;
      fail_cycle = -1;
      track_exit = -1;
    endfunction

    // Take the enables of the cycle that just ended
    function void take(probe_t sample);
      longint cycle = env.cycle() - 1;
      int live = ones(64'(sample.live_mask));
      int slot = int'(cycle % RING);
      int irq_slot = int'(cycle % IRQ_RING);

      if (cycle < 0) return;
      ring[slot] = sample;
      ring_cycle[slot] = cycle;
      irq_ring[irq_slot] = (sample.irq === 1'b1);
      irq_ring_cycle[irq_slot] = cycle;

      if (counting) begin
        cycles++;
        strobes += longint'(sample.strobe);
        ffe_updates += longint'(sample.ffe_update != '0);
        dfe_updates += longint'(sample.dfe_update != '0);
        level_updates += longint'(sample.level_update);
        blw_updates += longint'(sample.blw_update);
        any_updates += longint'((sample.ffe_update != '0) || (sample.dfe_update != '0) ||
                                sample.level_update || sample.blw_update);
        weight_changes += longint'(weights_changed());
        live_sum += longint'(live);
        if (live > live_most) live_most = live;
        if (live < live_least) live_least = live;
        if (sample.ffe_live != sample.live_mask[FFE_TAPS-1:0]) mask_mismatches++;
      end

      // Follow the prune pass, its check window and what voids it
      if (sample.prune_pass) begin
        passes++;
        pass_cycle = cycle;
        mask_before_pass = sample.live_mask;
      end
      if (seen && last.prune_pass) mask_after_pass = sample.live_mask;
      if (sample.cell_pullin != '0 && (!seen || last.cell_pullin == '0)) begin
        pullins++;
        pullin_start = cycle;
      end
      if (sample.cell_pullin == '0 && seen && last.cell_pullin != '0) pullin_end = cycle;
      if (sample.agc_step) agc_steps++;
      if (sample.prune_pass || sample.cell_pullin != '0 || sample.agc_step || sample.hold) begin
        void_cycle = cycle;
        excluded_since_void = 0;
      end else if (sample.excluded) begin
        excluded_since_void++;
      end
      if (sample.check_end) begin
        checks++;
        fails += int'(sample.check_fail);
        check_cycle = cycle;
        window_length = cycle - void_cycle;
        window_excluded = excluded_since_void;
      end
      if (sample.state == ST_IDLE && (!seen || last.state != ST_IDLE)) begin
        idle_entries++;
        idle_cycle = cycle;
      end

      // Follow the strobe spacing in TRACK, and the live mask after a failed check and after
      // leaving TRACK
      if (sample.state != ST_TRACK) begin
        spaced_strobes = 0;
        decimated_cycle = -1;
      end else if (sample.strobe) begin
        if (last_strobe >= 0 && cycle - last_strobe > 1) spaced_strobes++;
        else spaced_strobes = 0;
        if (spaced_strobes == DECIMATED_STROBES && decimated_cycle < 0) decimated_cycle = cycle;
        last_strobe = cycle;
      end
      if (counting) count_lags(cycle, sample);
      if (sample.check_end) decimated_at_check = (spaced_strobes > 0);
      if (sample.check_end && sample.check_fail) fail_cycle = cycle;
      if (seen && last.check_end && last.check_fail) mask_after_fail = sample.live_mask;
      if (seen && last.state == ST_TRACK && sample.state != ST_TRACK) track_exit = cycle;
      if (cycle == track_exit + 1) mask_after_exit = sample.live_mask;

      last = sample;
      seen = 1;
    endfunction

    // File each enable under its distance from the latest strobe
    local function void count_lags(longint cycle, probe_t sample);
      int lag = (last_strobe < 0) ? STROBE_LAGS - 1 : int'(cycle - last_strobe);
      bit enables[4];
      if (lag > STROBE_LAGS - 1 || lag < 0) lag = STROBE_LAGS - 1;
      enables = '{sample.ffe_update != '0, sample.dfe_update != '0, sample.level_update,
                  sample.blw_update};
      foreach (enables[i]) if (enables[i]) lag_counts[i][lag]++;
    endfunction

    // Enables of one loop by strobe distance, for the report
    function string lag_text(int loop);
      string text = "";
      for (int k = 0; k < STROBE_LAGS; k++)
        if (lag_counts[loop][k] != 0) text = {text, $sformatf(" %0d:%0d", k, lag_counts[loop][k])};
      return (text == "") ? " none" : text;
    endfunction

    // The policy has settled after its checks
    //
    // A design that decimates during its check windows ends the policy at the first passing
    // check. One that keeps decimation 1 until the policy ends shows the end by the decimated
    // strobe after the latest check.
    function bit policy_settled();
      if (checks == 0) return 0;
      if (decimated_at_check) return checks > fails;
      return decimated_cycle > check_cycle;
    endfunction

    // Either tone cell's weight changed since the previous cycle
    local function bit weights_changed();
      bit changed = 0;
      int now[2];
      for (int c = 0; c < CELLS; c++) begin
        now = '{amq_tests_tone_pkg::probe_weight_re[c], amq_tests_tone_pkg::probe_weight_im[c]};
        if (now != weight_last[c]) changed = 1;
        weight_last[c] = now;
      end
      return changed;
    endfunction

    // Enables of a past cycle, if still held
    function bit recall(longint cycle, output probe_t sample);
      int slot = int'(cycle % RING);
      sample = ring[slot];
      return ring_cycle[slot] == cycle;
    endfunction

    // The irq port in a past cycle, or -1 once it has left the ring
    function int irq_at(longint cycle);
      int slot = int'(cycle % IRQ_RING);
      if (irq_ring_cycle[slot] != cycle) return -1;
      return int'(irq_ring[slot]);
    endfunction

    function int live_now();
      return ones(64'(last.live_mask));
    endfunction

    function real rate(longint count);
      return (cycles == 0) ? 0.0 : real'(count) / real'(cycles);
    endfunction
  endclass

  amq_power_meter meter;
  bit watching_reset;

  // Called by the probe at every rising edge
  function automatic void probe_take(probe_t sample);
    if (meter != null) meter.take(sample);
  endfunction


  // The tests are class methods, so that the simulator compiles each one once instead of
  // expanding every call in place
  class amq_power_tests;

    // Shared steps

    static function amq_mmse_file load_bound(amq_env env, string tag);
      amq_mmse_file solution = new();
      if (!solution.load(env.case_file({"mmse_", tag}))) begin
        env.error($sformatf("no MMSE solution mmse_%s", tag));
        return null;
      end
      return solution;
    endfunction

    // Connect the 10 m cable with the noise of its MMSE solution
    static function amq_mmse_file line_10m(amq_env env, real ppm = 0.0, string noise_level = "std");
      amq_mmse_file solution;
      if (!setup_line(env, "10m", ppm)) return null;
      solution = load_bound(env, {"10m_", noise_level});
      if (solution == null) return null;
      env.plant.awgn.sigma = solution.sigma;
      env.note($sformatf(
               "noise sigma %.4f V, MMSE bound %.2f dB", solution.sigma, solution.eq_mse_db));
      return solution;
    endfunction

    // Start the probe and the scoreboard process
    static task start_probe(amq_env env, output amq_monitor monitor);
      amq_monitor started = new(env);
      monitor = started;
      meter   = new(env);
      fork
        started.run();
      join_none
    endtask

    // Print the adapted taps
    static function void note_taps(amq_env env);
      string text = "FFE";
      for (int k = 0; k < EQ_TAPS; k++) begin
        if (k == FFE_TAPS) text = {text, ", DFE"};
        text = {text, $sformatf(" %0d", tap_value(meter.last, k))};
      end
      env.note($sformatf("%s, level %0d", text, meter.last.level));
    endfunction

    // Wait for TRACK and report where the link settled
    static task wait_track(amq_env env, output bit locked, input int timeout = TRACK_TIMEOUT);
      longint start = env.cycle();
      logic [31:0] status;
      real mse_now;
      wait_state(env, ST_TRACK, timeout, locked);
      if (!locked) return;
      read_ok(env, REG_STATUS, status);
      mse_now = mse_db(env);
      env.note($sformatf(
               "TRACK after %0d symbols, class %0d, pga_gain %0d, pi_code %0d, MSE %.2f dB",
               env.cycle() - start,
               status[9:8],
               env.dut.pga_gain,
               env.dut.pi_code,
               mse_now
               ));
      note_taps(env);
    endtask

    // Reset, program the shortened policy and reach TRACK
    static task link_quick(amq_env env, int window, int backoff, int threshold, output bit locked);
      env.reset(RESET_CYCLES);
      write_ok(env, REG_PRESET_CLASS, CLASS_FORCED_0);
      write_ok(env, REG_SETTLE_DWELL, QUICK_SETTLE);
      write_ok(env, REG_PRUNE_WINDOW, window);
      write_ok(env, REG_PRUNE_SETTLE, backoff);
      write_ok(env, REG_PRUNE_THR, threshold);
      env.note($sformatf(
               "class 0 forced, settle %0d, window %0d, back-off %0d, threshold %0d",
               QUICK_SETTLE,
               window,
               backoff,
               threshold
               ));
      wait_track(env, locked);
    endtask

    // Class that the settled gain code selects at the reset boundaries
    // Check decisions against truth over a run of symbols
    static task check_segment(amq_env env, amq_monitor monitor, int symbols, string tag,
                              longint allowed_errors = 0);
      amq_scoreboard board = monitor.board;
      int step;
      board.clear();
      board.start();
      for (int done = 0; done < symbols; done += step) begin
        step = (symbols - done < LONG_REPORT_SYMBOLS) ? symbols - done : LONG_REPORT_SYMBOLS;
        env.wait_cycles(step);
        if (symbols > LONG_REPORT_SYMBOLS)
          env.note($sformatf(
                   "%s: %0d decisions, %0d errors, MSE %.2f dB", tag, board.checked, board.errors(),
                   mse_db(env)));
      end
      board.stop();
      board.report(tag);
      if (board.checked < longint'(symbols) - 64)
        env.error($sformatf("%s: %0d of %0d decisions valid", tag, board.checked, symbols));
      if (board.errors() > allowed_errors)
        env.error($sformatf(
                  "%s: %0d decision errors, %0d allowed, first at %s",
                  tag,
                  board.errors(),
                  allowed_errors,
                  board.first_error
                  ));
      if (!board.latency_exact()) env.error($sformatf("%s: latency is not exactly L", tag));
    endtask

    static function real mse_db(amq_env env);
      return to_db(real'(env.dut.mse) / (2.0 ** MSE_FRAC));
    endfunction

    // Wait for the next prune pass
    static task wait_pass(amq_env env, int count, int timeout, output bit seen);
      longint start = env.cycle();
      real mse_now;
      seen = 0;
      while (env.cycle() - start < longint'(timeout)) begin
        env.wait_cycles(1);
        if (meter.passes >= count) begin
          seen = 1;
          env.wait_cycles(2);
          mse_now = mse_db(env);
          env.note($sformatf(
                   "prune pass %0d: mask 0x%07h, %0d live taps, MSE %.2f dB",
                   count,
                   meter.last.live_mask,
                   meter.live_now(),
                   mse_now
                   ));
          return;
        end
      end
      env.error($sformatf("no prune pass %0d within %0d symbols", count, timeout));
    endtask

    // Wait for the end of a check window
    static task wait_check(amq_env env, int count, int timeout, output bit seen);
      longint start = env.cycle();
      real mse_now;
      int fails_before = meter.fails;
      seen = 0;
      while (env.cycle() - start < longint'(timeout)) begin
        env.wait_cycles(1);
        if (meter.checks >= count) begin
          seen = 1;
          mse_now = mse_db(env);
          env.note($sformatf(
                   "check %0d %s after a window of %0d symbols with %0d excluded, MSE %.2f dB",
                   count,
                   meter.fails > fails_before ? "failed" : "passed",
                   meter.window_length,
                   meter.window_excluded,
                   mse_now
                   ));
          return;
        end
      end
      env.error($sformatf("no end of check window %0d within %0d symbols", count, timeout));
    endtask

    // Wait until the prune policy has settled after its checks, or give up
    static task wait_policy(amq_env env, int timeout, output bit done);
      longint start = env.cycle();
      done = 0;
      while (env.cycle() - start < longint'(timeout)) begin
        env.wait_cycles(STATE_POLL);
        if (meter.last.state != ST_TRACK) begin
          env.error($sformatf("left TRACK, state %0d", meter.last.state));
          return;
        end
        if (meter.policy_settled()) begin
          done = 1;
          env.note($sformatf(
                   "prune policy done: %0d passes, %0d checks, %0d failed, %0d live taps, mask 0x%07h",
                   meter.passes,
                   meter.checks,
                   meter.fails,
                   meter.live_now(),
                   meter.last.live_mask
                   ));
          return;
        end
      end
      env.error($sformatf(
                "no passing prune check within %0d symbols: %0d passes, %0d checks, %0d failed",
                timeout,
                meter.passes,
                meter.checks,
                meter.fails
                ));
    endtask

    // Wait for a passing check after a failed one, or for the decimated strobe that follows the
    // second settle part when a failed step ends the policy
    static task wait_retry_or_end(amq_env env, int timeout, output bit done);
      longint start = env.cycle();
      done = 0;
      while (env.cycle() - start < longint'(timeout)) begin
        env.wait_cycles(STATE_POLL);
        if (meter.checks > meter.fails || meter.decimated_cycle > meter.fail_cycle) begin
          done = 1;
          env.note($sformatf(
                   "policy settled: %0d passes, %0d checks, %0d failed, %0d live taps",
                   meter.passes,
                   meter.checks,
                   meter.fails,
                   meter.live_now()
                   ));
          return;
        end
      end
      env.error($sformatf(
                "neither a passing check nor the end of the policy within %0d symbols", timeout));
    endtask

    // Count live taps and update enables over a run, and check the targets
    //
    // The rate target is taken per loop: each of the FFE, DFE, level and BLW enables may be high
    // on one symbol in 16, and so may the update strobe. The loops land the update of one strobe
    // in different cycles of their pipelines, so the cycles with any enable are reported only.
    static task measure_power(amq_env env, amq_monitor monitor, int symbols, string tag,
                              bit check_live = 1, bit check_cycles = 0);
      logic [31:0] mask;
      real rates[6];
      longint limit;

      meter.clear_counts();
      meter.counting = 1;
      check_segment(env, monitor, symbols, tag);
      meter.counting = 0;

      env.note($sformatf(
               "%s: live taps %0d to %0d (mean %.2f) over %0d symbols, mask 0x%07h",
               tag,
               meter.live_least,
               meter.live_most,
               real'(meter.live_sum) / real'(meter.cycles),
               meter.cycles,
               meter.last.live_mask
               ));
      rates = '{
          meter.rate(meter.strobes),
          meter.rate(meter.ffe_updates),
          meter.rate(meter.dfe_updates),
          meter.rate(meter.level_updates),
          meter.rate(meter.blw_updates),
          meter.rate(meter.any_updates)
      };
      env.note($sformatf(
               "%s: enables per symbol: strobe %.5f, FFE %.5f, DFE %.5f, level %.5f, BLW %.5f, any loop %.5f",
               tag,
               rates[0],
               rates[1],
               rates[2],
               rates[3],
               rates[4],
               rates[5]
               ));

      // Live taps, from the design's mask and over the register port
      if (check_live && meter.live_most > LIVE_TAPS_MAX)
        env.error($sformatf(
                  "%s: %0d live taps, at most %0d allowed", tag, meter.live_most, LIVE_TAPS_MAX));
      read_ok(env, REG_TAP_MASK, mask);
      if (mask[EQ_TAPS-1:0] != meter.last.live_mask)
        env.error($sformatf("TAP_MASK 0x%07h, live mask 0x%07h", mask, meter.last.live_mask));
      if (meter.mask_mismatches != 0)
        env.error($sformatf(
                  "FFE tap enables differ from the live mask on %0d symbols", meter.mask_mismatches
                  ));

      // One symbol in 16 at most
      limit = (meter.cycles + UPDATE_SPACING - 1) / UPDATE_SPACING;
      if (meter.strobes > limit) env.error($sformatf("%s: update strobe too often", tag));
      if (meter.ffe_updates > limit) env.error($sformatf("%s: FFE updates too often", tag));
      if (meter.dfe_updates > limit) env.error($sformatf("%s: DFE updates too often", tag));
      if (meter.level_updates > limit) env.error($sformatf("%s: level updates too often", tag));
      if (meter.blw_updates > limit) env.error($sformatf("%s: BLW updates too often", tag));

      // Cycles with any coefficient enable of the equalizer path, beside the tone cells
      env.note($sformatf(
               "%s: cycles with an FFE, DFE, level or BLW enable %.5f (limit %.5f), tone cell weight changes %.5f",
               tag,
               meter.rate(meter.any_updates),
               1.0 / real'(UPDATE_SPACING),
               meter.rate(meter.weight_changes)
               ));
      env.note($sformatf(
               "%s: enables by cycles after the strobe (the last column %0d or more): FFE%s, DFE%s, level%s, BLW%s",
               tag,
               STROBE_LAGS - 1,
               meter.lag_text(0),
               meter.lag_text(1),
               meter.lag_text(2),
               meter.lag_text(3)
               ));
      if (check_cycles && meter.any_updates > limit)
        env.error($sformatf(
                  "%s: %0d cycles with a coefficient enable in %0d, more than one in %0d",
                  tag,
                  meter.any_updates,
                  meter.cycles,
                  UPDATE_SPACING
                  ));
    endtask

    // Threshold of the latest pass, from the first one and the failed checks before it
    static function int pass_threshold(int first, int step_shift);
      int threshold = first;
      for (int fail = 0; fail < meter.fails; fail++) threshold -= threshold >> step_shift;
      return threshold;
    endfunction

    // Expected live taps from the MMSE solution at the adapted cursor and level
    //
    // The cursor is held after the preset load, so the FFE taps scale with it, and the DFE taps
    // scale with the level. Taps within a factor of 1.5 of the threshold are left out, because
    // noise in the adapted value decides them. The solution holds for its own equilibrium phase
    // only, so a difference is reported and does not fail the test.
    static task compare_prune_set(amq_env env, amq_mmse_file solution, int threshold);
      logic [31:0] level_word;
      real level;
      real cursor;
      real size;
      int expected_live = 0;
      int marginal = 0;
      int differ = 0;
      bit live;

      read_ok(env, REG_LEVEL, level_word);
      level  = real'(level_word[LEVEL_W-1:0]) / (2.0 ** LEVEL_FRAC);
      cursor = real'($signed(meter.last.ffe_coef[FFE_CURSOR]));
      note_taps(env);
      for (int k = 0; k < EQ_TAPS; k++) begin
        if (k == FFE_CURSOR) begin
          expected_live++;
          continue;
        end
        if (k < FFE_TAPS) size = magnitude(solution.ffe[k] / solution.ffe[FFE_CURSOR] * cursor);
        else size = 2.0 * magnitude(solution.dfe[k-FFE_TAPS] * level * (2.0 ** DFE_FRAC));
        live = meter.last.live_mask[k];
        if (size >= 1.5 * real'(threshold)) begin
          expected_live++;
          if (!live) begin
            differ++;
            env.note($sformatf("tap %0d pruned, MMSE magnitude %.1f", k, size));
          end
        end else if (size * 1.5 < real'(threshold)) begin
          if (live) begin
            differ++;
            env.note($sformatf("tap %0d live, MMSE magnitude %.1f", k, size));
          end
        end else begin
          marginal++;
        end
      end
      env.note($sformatf(
               "MMSE solution at cursor %.0f and level %.3f: %0d taps live, %0d near the threshold of %0d",
               cursor,
               level,
               expected_live,
               marginal,
               threshold
               ));
      if (differ != 0)
        env.note($sformatf("%0d taps pruned against the MMSE solution's magnitudes", differ));
    endtask

    // Power target on the 10 m cable at the reset configuration
    //
    // The live taps and the enables are counted over a million symbols after the policy ends,
    // with every decision checked.
    static task power_10m(amq_env env, string noise_level = "std", real ppm = 0.0);
      amq_monitor monitor;
      amq_mmse_file solution;
      logic [31:0] status;
      bit locked;
      bit done;
      int gain;
      int class_expected;

      env.note($sformatf(
               "power target, 10m cable, %s noise, %.0f ppm, reset configuration", noise_level, ppm));
      solution = line_10m(env, ppm, noise_level);
      if (solution == null) return;
      start_probe(env, monitor);

      env.reset(RESET_CYCLES);
      wait_track(env, locked);
      if (!locked) return;
      meter.clear_events();

      // The class must follow the gain code the AGC settled at
      read_ok(env, REG_STATUS, status);
      gain = int'(env.dut.pga_gain);
      class_expected = expected_class(gain);
      if (int'(status[9:8]) != class_expected)
        env.error($sformatf(
                  "class %0d loaded at gain code %0d, class %0d expected",
                  status[9:8],
                  gain,
                  class_expected
                  ));

      wait_policy_end(env, POLICY_TIMEOUT, done);
      if (!done) return;
      note_taps(env);
      measure_power(env, monitor, TARGET_SYMBOLS, $sformatf("power_10m_%s", noise_level), 1, 1);
    endtask

    // Wait for the end of the prune policy, which the decimated update strobe shows
    static task wait_policy_end(amq_env env, int timeout, output bit done);
      longint start = env.cycle();
      longint next_report = start + longint'(REPORT_SYMBOLS);
      done = 0;
      while (env.cycle() - start < longint'(timeout)) begin
        env.wait_cycles(STATE_POLL);
        if (meter.last.state != ST_TRACK) begin
          env.error($sformatf("left TRACK, state %0d", meter.last.state));
          return;
        end
        if (meter.decimated_cycle >= 0) begin
          done = 1;
          env.note($sformatf(
                   "prune policy ended %0d symbols after TRACK: %0d steps, %0d checks, %0d failed, %0d live taps, mask 0x%07h, MSE %.2f dB",
                   meter.decimated_cycle - start,
                   meter.passes,
                   meter.checks,
                   meter.fails,
                   meter.live_now(),
                   meter.last.live_mask,
                   mse_db(env)
                   ));
          return;
        end
        if (env.cycle() >= next_report) begin
          env.note($sformatf(
                   "policy running: %0d steps, %0d checks, %0d failed, %0d live taps, MSE %.2f dB",
                   meter.passes,
                   meter.checks,
                   meter.fails,
                   meter.live_now(),
                   mse_db(env)
                   ));
          next_report += longint'(REPORT_SYMBOLS);
        end
      end
      env.error($sformatf(
                "prune policy not ended within %0d symbols: %0d steps, %0d checks, %0d failed",
                timeout,
                meter.passes,
                meter.checks,
                meter.fails
                ));
    endtask

    // Accuracy or SER on 100 m with the reset configuration, measured after the policy ends
    static task power_100m(amq_env env, bit ser);
      amq_tests_startup_pkg::line_t line;
      int symbols = ser ? SER_100M_SYMBOLS : ACCURACY_100M_SYMBOLS;

      env.note($sformatf(
               "%s on 100m with pruning and decimation at their reset configuration",
               ser ? "SER" : "accuracy"
               ));
      meter = new(env);
      line = ser ? amq_tests_startup_pkg::amq_startup_tests::standard_line("100m", 200.0) :
          amq_tests_startup_pkg::amq_startup_tests::standard_line("100m", 0.0, 1.0, 0.0);
      amq_tests_startup_pkg::amq_startup_tests::accuracy(env, line, symbols, ser, POLICY_CONVERGE);
      env.note($sformatf(
               "policy: %0d steps, %0d checks, %0d failed, %0d live taps at the end, decimation from cycle %0d",
               meter.passes,
               meter.checks,
               meter.fails,
               meter.live_now(),
               meter.decimated_cycle
               ));
      if (meter.decimated_cycle < 0 || meter.decimated_cycle > env.cycle() - longint'(symbols))
        env.error("the prune policy had not ended when the measurement started");
    endtask

    // A step that fails its check restores its taps, and the MSE returns to its reference
    //
    // A tone keyed in the measure part of the first step's window forces the failure. Tone
    // acquisition is off, so that no cell takes the tone and pauses the policy, and the tone is
    // removed at the end of the window.
    static task failed_step(amq_env env, string length);
      amq_monitor monitor;
      amq_mmse_file solution;
      tone interferer;
      logic [31:0] guard_word;
      logic [31:0] readapt;
      logic [31:0] settle;
      logic [31:0] hold;
      longint pass_cycle;
      longint key_at;
      longint ended;
      real reference;
      real recovered;
      real guard;
      real power;
      real amplitude;
      bit locked;
      bit seen;
      bit done;

      env.note($sformatf("failed prune step, %s cable", length));
      if (length == "10m") begin
        solution = line_10m(env);
        if (solution == null) return;
      end else if (!setup_line(env, length, 0.0)) begin
        return;
      end
      start_probe(env, monitor);
      env.reset(RESET_CYCLES);
      write_ok(env, REG_CTRL, CTRL_RESET_VALUE & ~CTRL_ACQ_EN);
      wait_track(env, locked);
      if (!locked) return;
      meter.clear_events();
      read_ok(env, PRUNE_GUARD_ADDRESS, guard_word);
      read_ok(env, PRUNE_READAPT_ADDRESS, readapt);
      read_ok(env, PRUNE_SETTLE_ADDRESS, settle);
      read_ok(env, REG_TR_HOLD, hold);
      guard = real'(guard_word[15:0]) / (2.0 ** MSE_FRAC);

      // First step, with the reference from the MSE port before it
      wait_pass(env, 1, POLICY_TIMEOUT, seen);
      if (!seen) return;
      pass_cycle = meter.pass_cycle;
      reference = 10.0 ** (monitor.mse_db(pass_cycle - longint'(MSE_REFERENCE_SYMBOLS),
                                          pass_cycle - 1) / 10.0);
      env.note($sformatf(
               "first step: mask 0x%07h to 0x%07h, reference %.2f dB, guard %0d LSB",
               meter.mask_before_pass,
               meter.mask_after_pass,
               to_db(reference),
               guard_word[15:0]
               ));

      // Key the tone once the re-adapt and settle parts are over
      key_at = pass_cycle + longint'(hold[15:0]) + longint'(readapt[19:0]) +
          longint'(settle[19:0]) + longint'(FAIL_TONE_MARGIN);
      while (env.cycle() < key_at && meter.checks == 0) env.wait_cycles(16);
      if (meter.checks != 0) begin
        env.error($sformatf(
                  "the step's check ended %0d symbols after the step, before its measure part",
                  meter.check_cycle - pass_cycle
                  ));
        return;
      end
      power = line_power_recent(env, MSE_REFERENCE_SYMBOLS);
      amplitude = $sqrt(2.0 * power * (10.0 ** (FAIL_TONE_DB / 10.0)));
      interferer = env.plant.add_tone(amplitude, FAIL_TONE_HZ, 0.0, env.plant.clock.now_ns);
      env.note($sformatf(
               "tone of %.4f V keyed %0d symbols after the step", amplitude, env.cycle() - pass_cycle
               ));

      // The check must fail and restore exactly the step's taps
      wait_check(env, 1, POLICY_TIMEOUT, seen);
      interferer.off_ns = env.plant.clock.now_ns;
      if (!seen) return;
      env.wait_cycles(2);
      if (meter.fails != 1) begin
        env.error("the step passed its check with the tone present");
        return;
      end
      env.note($sformatf(
               "check failed %0d symbols after the step, mask 0x%07h after it",
               meter.fail_cycle - pass_cycle,
               meter.mask_after_fail
               ));
      if (meter.mask_after_fail != meter.mask_before_pass)
        env.error($sformatf(
                  "mask 0x%07h after the failed check, 0x%07h before the step",
                  meter.mask_after_fail,
                  meter.mask_before_pass
                  ));

      // The policy ends after the second re-adapt and settle parts, which must bring the MSE back
      // to within the guard of the reference. It is taken over the end of the settle part,
      // before the decimation applies.
      wait_policy_end(env, POLICY_TIMEOUT, done);
      if (!done) return;
      ended = meter.decimated_cycle - longint'(DECIMATED_STROBES) * UPDATE_SPACING;
      recovered = 10.0 ** (monitor.mse_db(ended - longint'(MSE_REFERENCE_SYMBOLS), ended - 1) / 10.0);
      env.note($sformatf(
               "end of the second settle part: MSE %.2f dB, reference %.2f dB, limit %.2f dB, %0d steps, mask 0x%07h",
               to_db(recovered),
               to_db(reference),
               to_db(reference + guard),
               meter.passes,
               meter.last.live_mask
               ));

      // Report the MSE once the decimation applies
      for (int waited = 0; waited < MSE_RECOVERY_SYMBOLS; waited += 1024) begin
        env.wait_cycles(1024);
        env.note($sformatf(
                 "%0d symbols after the policy: MSE port %.2f dB over the last 1,024, %0d live taps",
                 waited + 1024,
                 monitor.mse_db(monitor.latest - 1023, monitor.latest),
                 meter.live_now()
                 ));
      end
      if (recovered > reference + guard)
        env.error($sformatf(
                  "MSE %.2f dB after the failed step, above the reference %.2f dB plus the guard",
                  to_db(recovered),
                  to_db(reference)
                  ));
      if (meter.passes != 1 || meter.last.live_mask != meter.mask_before_pass)
        env.error("the policy went on after the failed step");
      check_segment(env, monitor, SEGMENT_SYMBOLS, "after the failed step");
    endtask

    // Line-referred mean square of the latest ADC samples
    static function real line_power_recent(amq_env env, int span);
      real sum = 0.0;
      real value;
      for (longint c = env.cycle() - longint'(span); c < env.cycle(); c++) begin
        value = real'(env.plant.sample_code(c)) / ADC_SCALE / env.plant.sample_gain(c);
        sum += value * value;
      end
      return sum / real'(span);
    endfunction

    // A burst every 2,600 symbols from TRACK on must not keep the policy from ending
    static task burst_policy(amq_env env);
      amq_monitor monitor;
      amq_mmse_file solution;
      burst bursts;
      logic [31:0] events;
      longint start;
      bit locked;
      bit done;

      env.note("prune policy under a burst every 2,600 symbols, 10m cable");
      solution = line_10m(env);
      if (solution == null) return;
      start_probe(env, monitor);
      env.reset(RESET_CYCLES);
      wait_track(env, locked);
      if (!locked) return;
      meter.clear_events();
      write_ok(env, REG_IRQ_STATUS, 32'hFFFF_FFFF);

      bursts = env.plant.add_burst(POLICY_BURST_AMPLITUDE, 1.0e9 / (real'(BURST_SPACING) * SYMBOL_NS),
                                   40.0, 30.0e6, env.plant.clock.now_ns + 100.0 * SYMBOL_NS);
      start = env.cycle();
      env.note($sformatf("bursts of %.1f V every %0d symbols", POLICY_BURST_AMPLITUDE, BURST_SPACING
               ));
      wait_policy_end(env, BURST_RUN_SYMBOLS, done);
      while (env.cycle() - start < longint'(BURST_RUN_SYMBOLS) && meter.last.state == ST_TRACK) begin
        env.wait_cycles(LONG_REPORT_SYMBOLS);
        env.note($sformatf(
                 "%0d symbols of bursts, %0d live taps, MSE %.2f dB",
                 env.cycle() - start,
                 meter.live_now(),
                 mse_db(env)
                 ));
      end
      bursts.off_ns = env.plant.clock.now_ns;
      read_ok(env, REG_IRQ_STATUS, events);
      env.note($sformatf(
               "%0d symbols of bursts: %0d steps, %0d checks, %0d failed, %0d AGC steps, %0d live taps, IRQ_STATUS 0x%03h",
               env.cycle() - start,
               meter.passes,
               meter.checks,
               meter.fails,
               meter.agc_steps,
               meter.live_now(),
               events[IRQ_W-1:0]
               ));
      if (meter.last.state != ST_TRACK || events[IRQ_RETRAIN] || events[IRQ_SIGNAL_LOST])
        env.error("TRACK left during the bursts");
    endtask

    // Retrain and cable swap make every tap live again
    static task unprune(amq_env env, bit swap);
      amq_monitor monitor;
      amq_mmse_file solution;
      logic [31:0] mask;
      longint left_cycle;
      bit locked;
      bit done;

      env.note($sformatf("taps unpruned by a %s, 10m cable", swap ? "cable swap" : "retrain"));
      solution = line_10m(env);
      if (solution == null) return;
      start_probe(env, monitor);
      env.reset(RESET_CYCLES);
      write_ok(env, REG_ALARM_DWELL, 4_096);
      wait_track(env, locked);
      if (!locked) return;
      meter.clear_events();
      wait_policy_end(env, POLICY_TIMEOUT, done);
      if (!done) return;
      if (meter.live_now() == EQ_TAPS) begin
        env.error("no tap pruned, so unpruning cannot be seen");
        return;
      end

      // Leave TRACK
      if (swap) begin
        env.plant.channel.disconnect();
        env.note("cable pulled");
      end else begin
        write_ok(env, REG_MSE_ALARM, 32'h0);
        env.note("MSE_ALARM lowered to 0");
      end
      left_cycle = env.cycle();
      while (meter.track_exit < left_cycle && env.cycle() - left_cycle < POLICY_TIMEOUT)
        env.wait_cycles(16);
      if (meter.track_exit < left_cycle) begin
        env.error("TRACK not left");
        return;
      end
      read_ok(env, REG_TAP_MASK, mask);
      env.note($sformatf(
               "TRACK left for state %0d, mask 0x%07h the cycle after, TAP_MASK 0x%07h",
               meter.last.state,
               meter.mask_after_exit,
               mask[EQ_TAPS-1:0]
               ));
      if (meter.mask_after_exit != ALL_LIVE || mask[EQ_TAPS-1:0] != ALL_LIVE)
        env.error("taps still pruned after leaving TRACK");

      // Relink on the other cable, or after the alarm, with every tap live until the policy
      if (swap) begin
        env.wait_cycles(2_048);
        if (!env.plant.channel.load(env.cable_file("cable_100m"))) return;
        env.plant.awgn.sigma = SIGMA_STANDARD;
        env.note("100m cable plugged");
      end else begin
        write_ok(env, REG_MSE_ALARM, 32'(CFG_RESET.mse_alarm));
      end
      wait_track(env, locked);
      if (!locked) return;
      read_ok(env, REG_TAP_MASK, mask);
      if (mask[EQ_TAPS-1:0] != ALL_LIVE)
        env.error($sformatf("TAP_MASK 0x%07h at the new TRACK entry", mask[EQ_TAPS-1:0]));
      check_segment(env, monitor, SEGMENT_SYMBOLS, "relinked");
    endtask

    // Power on the 10 m cable with class 0 forced and a threshold for the settled gain
    static task power_10m_thr(amq_env env);
      amq_monitor monitor;
      amq_mmse_file solution;
      bit locked;
      bit done;

      env.note("power, 10m cable, class 0 and a prune threshold of 48");
      solution = line_10m(env);
      if (solution == null) return;
      start_probe(env, monitor);

      env.reset(RESET_CYCLES);
      write_ok(env, REG_PRESET_CLASS, CLASS_FORCED_0);
      write_ok(env, REG_PRUNE_THR, QUICK_THRESHOLD);
      wait_track(env, locked);
      if (!locked) return;
      meter.clear_events();

      wait_policy(env, 32_768 + 3 * 65_536 + 2 * 131_072, done);
      if (!done) return;
      compare_prune_set(env, solution, pass_threshold(QUICK_THRESHOLD, 1));
      measure_power(env, monitor, MEASURE_SYMBOLS, "power_10m_thr");
    endtask

    // A radio keyed during the prune check voids the window, and the pass still prunes
    static task power_tone_check(amq_env env);
      localparam int WINDOW = 32_768;
      amq_monitor monitor;
      amq_mmse_file solution;
      bit locked;
      bit seen;
      bit done;
      longint keyed;

      env.note("tone keyed during the prune check window, 10m cable");
      solution = line_10m(env);
      if (solution == null) return;
      start_probe(env, monitor);
      link_quick(env, WINDOW, 16_384, QUICK_THRESHOLD, locked);
      if (!locked) return;
      meter.clear_events();

      // Key the tone inside the first check window
      wait_pass(env, 1, 2 * QUICK_SETTLE, seen);
      if (!seen) return;
      env.wait_cycles(2048);
      if (meter.checks != 0) env.error("check ended before the tone was keyed");
      keyed = env.cycle();
      void'(env.plant.add_tone(TONE_AMPLITUDE, 24.0 * BIN_HZ, 0.0, env.plant.clock.now_ns));
      env.note($sformatf("tone of %.2f V keyed at %.3f MHz", TONE_AMPLITUDE, 24.0 * BIN_HZ / 1.0e6
               ));

      // The pull-in must void the window, which then runs in full after it
      wait_check(env, 1, WINDOW + TONE_TIMEOUT, seen);
      if (!seen) return;
      env.note($sformatf(
               "pull-in from symbol %0d to %0d after keying, check at %0d",
               meter.pullin_start - keyed,
               meter.pullin_end - keyed,
               meter.check_cycle - keyed
               ));
      if (meter.pullins == 0 || meter.pullin_start < keyed) begin
        env.error("no tone cell pull-in inside the check window");
      end else begin
        if (meter.pullin_end < 0 || meter.pullin_end > meter.check_cycle)
          env.error("check ended while the cell was still in pull-in");
        else if (meter.check_cycle - meter.pullin_end + 1 < longint'(WINDOW))
          env.error($sformatf(
                    "check ended %0d symbols after the pull-in, the window is %0d",
                    meter.check_cycle - meter.pullin_end + 1,
                    WINDOW
                    ));
      end

      // Whatever the outcome, the policy must end with taps pruned
      wait_policy(env, 4 * (WINDOW + 16_384), done);
      if (meter.live_now() == EQ_TAPS) env.error("every tap still live after the tone");
      if (!done) return;
      measure_power(env, monitor, 16_384, "power_tone_check", 0);
    endtask

    // Bursts during the check window stretch it and never void it
    static task power_burst_check(amq_env env);
      localparam int WINDOW = 16_384;
      localparam real EDGE_RATE = 40.0e3;
      localparam real BURST_AMPLITUDE = 5.0;
      localparam int ERRORS_PER_EDGE = 4;
      localparam int SETTLE_PART = 1;
      amq_monitor monitor;
      amq_mmse_file solution;
      burst bursts;
      longint expected;
      bit locked;
      bit seen;
      real first_ns;
      real period_ns;
      real check_ns;
      longint edges;
      longint clean;
      bit segment_done;
      int allowed_errors;

      env.note("inverter bursts during the prune check window, 10m cable");
      solution = line_10m(env);
      if (solution == null) return;
      start_probe(env, monitor);
      link_quick(env, WINDOW, SETTLE_PART, QUICK_THRESHOLD, locked);
      if (!locked) return;

      // Clipped burst samples must not step the AGC, which would void the window, and the
      // widest guard keeps the outcome of the check on the window alone
      write_ok(env, REG_AGC_CLIP, 64);
      write_ok(env, REG_PRUNE_GUARD, GUARD_WIDEST);
      meter.clear_events();
      wait_pass(env, 1, 2 * QUICK_SETTLE, seen);
      if (!seen) return;
      while (meter.last.hold) env.wait_cycles(1);

      // Start the bursts once the window runs
      first_ns = env.plant.clock.now_ns + 1000.0 * SYMBOL_NS;
      period_ns = 1.0e9 / EDGE_RATE;
      bursts = env.plant.add_burst(BURST_AMPLITUDE, EDGE_RATE, 40.0, 30.0e6, first_ns);
      env.note($sformatf(
               "bursts of %.1f V every %.0f symbols", BURST_AMPLITUDE, period_ns / SYMBOL_NS));

      segment_done   = 0;
      allowed_errors = (WINDOW / int'(period_ns / SYMBOL_NS) + 2) * ERRORS_PER_EDGE;
      fork
        begin
          check_segment(env, monitor, WINDOW, "bursts", longint'(allowed_errors));
          segment_done = 1;
        end
      join_none
      wait_check(env, 1, 2 * WINDOW, seen);
      bursts.off_ns = env.plant.clock.now_ns;
      while (!segment_done) env.wait_cycles(1);
      if (!seen) return;

      // Every edge in the window must have excluded symbols, and exactly the clean ones count
      check_ns = env.plant.sample_time(meter.check_cycle);
      edges = longint'($floor((check_ns - first_ns) / period_ns)) + 1;
      clean = meter.window_length - meter.window_excluded;
      env.note($sformatf(
               "window of %0d symbols: %0d excluded, %0d clean, %0d burst edges",
               meter.window_length,
               meter.window_excluded,
               clean,
               edges
               ));
      if (meter.window_excluded < edges)
        env.error($sformatf("%0d symbols excluded for %0d burst edges", meter.window_excluded, edges
                  ));
      // A window at decimation 1 runs its settle and measure parts after the re-adapt part, and
      // the widest guard sets the shortest measure part
      expected = longint'(WINDOW);
      if (!meter.decimated_at_check) expected += longint'(SETTLE_PART + 2 ** int'(GUARD_WIDEST[19:16]));
      if (clean < expected - 1 || clean > expected + 1)
        env.error($sformatf("check after %0d clean symbols, the window is %0d", clean, expected));
      if (meter.fails != 0) env.error("check failed with the widest guard");
      if (meter.live_now() > LIVE_TAPS_MAX)
        env.error($sformatf("%0d live taps after the check", meter.live_now()));
    endtask

    // Exact latency before a prune pass, after it, after a failed check and after a passing one
    static task latency_prune(amq_env env);
      localparam int WINDOW = 8_192;
      localparam int AGGRESSIVE = 32'h0001_0303;
      amq_monitor monitor;
      amq_mmse_file solution;
      bit locked;
      bit seen;
      bit done;

      env.note("latency in every pruning state, 10m cable");
      solution = line_10m(env);
      if (solution == null) return;
      start_probe(env, monitor);
      link_quick(env, WINDOW, WINDOW, AGGRESSIVE, locked);
      if (!locked) return;
      meter.clear_events();

      // Fail the first check on any MSE rise, and pass the retry
      write_ok(env, REG_PRUNE_GUARD, GUARD_NONE);

      // All taps live during the settle dwell
      check_segment(env, monitor, SEGMENT_SYMBOLS, "all live");
      if (meter.passes != 0 || meter.live_now() != EQ_TAPS)
        env.error($sformatf("%0d live taps before the settle dwell ended", meter.live_now()));

      // A pass that prunes nearly everything, and the failed check that restores it
      wait_pass(env, 1, 2 * QUICK_SETTLE, seen);
      if (!seen) return;
      check_segment(env, monitor, SEGMENT_SYMBOLS, "first pass");
      wait_check(env, 1, 2 * WINDOW, seen);
      if (!seen) return;
      write_ok(env, REG_PRUNE_GUARD, GUARD_WIDEST);
      if (meter.fails == 0) begin
        env.error("the pass passed its check with no guard, so no restore was seen");
      end else begin
        if (meter.live_now() != EQ_TAPS)
          env.error($sformatf("%0d live taps after the failed check", meter.live_now()));
        check_segment(env, monitor, SEGMENT_SYMBOLS, "restored");
      end

      // Retries until a check passes, or the end of the policy after the failed step
      wait_retry_or_end(env, 8 * 3 * WINDOW, done);
      if (!done) return;
      check_segment(env, monitor, SEGMENT_SYMBOLS, "final pass");
    endtask

    // Register map: reset values, fields, access types and unmapped addresses
    static task reg_map(amq_env env);
      amq_reg_model regs = new();
      amq_reg_info info;
      amq_mmse_file solution;
      logic [31:0] data;
      logic [31:0] pattern;
      int mapped_count = 0;
      int unmapped_count = 0;

      env.plant.channel.disconnect();
      env.note("register map, line silent");
      env.reset(RESET_CYCLES);

      // Reset values the register model leaves to hardware
      read_ok(env, REG_LEVEL, data);
      if (data !== 32'd512) env.error($sformatf("LEVEL 0x%08h after reset, 512 expected", data));
      read_ok(env, REG_TAP_MASK, data);
      if (data !== 32'h03FF_FFFF) env.error($sformatf("TAP_MASK 0x%08h after reset", data));
      solution = load_bound(env, "10m_std");
      read_ok(env, REG_BETA, data);
      if (solution != null && data !== solution.beta_q)
        env.error($sformatf("BETA %0d after reset, %0d expected for class 0", data, solution.beta_q
                  ));
      foreach (regs.registers[i])
        model_read(env, regs, regs.registers[i].address, regs.registers[i].reset_known, data);
      env.note($sformatf("%0d registers at their reset values", regs.registers.size()));

      // Walk a one and a zero through every writable field
      foreach (regs.registers[i]) begin
        info = regs.registers[i];
        if (info.access != ACCESS_RW) continue;
        for (int bit_index = 0; bit_index < 32; bit_index++) begin
          pattern = 32'h1 << bit_index;
          if (info.address == REG_CTRL) pattern &= ~CTRL_RESTART;
          model_write(env, regs, info.address, pattern, 4'hF);
          model_read(env, regs, info.address, 0, data);
          model_write(env, regs, info.address, ~pattern & ~CTRL_RESTART, 4'hF);
          model_read(env, regs, info.address, 0, data);
        end
        model_write(env, regs, info.address, info.reset_value, 4'hF);
      end
      env.note("walking ones and zeros through every RW register");

      // Action bits read 0 and write-1-to-clear bits stay clear with no event
      model_write(env, regs, REG_CTRL, CTRL_RESET_VALUE | CTRL_RESTART, 4'hF);
      model_read(env, regs, REG_CTRL, 1, data);
      model_write(env, regs, REG_SHADOW_CTRL, 32'hFFFF_FFFF, 4'hF);
      model_read(env, regs, REG_SHADOW_CTRL, 1, data);
      model_write(env, regs, REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'hF);
      model_read(env, regs, REG_IRQ_STATUS, 0, data);

      // Read-only registers refuse writes, with or without strobes
      foreach (regs.registers[i]) begin
        info = regs.registers[i];
        if (info.access != ACCESS_RO) continue;
        model_write(env, regs, info.address, 32'hFFFF_FFFF, 4'hF);
        model_write(env, regs, info.address, 32'h0, 4'h0);
      end

      // Every word address, with the low address bits and protection set on alternate words
      for (int word = 0; word < 1024; word++) begin
        logic [APB_ADDR_W-1:0] address = APB_ADDR_W'(word * 4);
        env.apb.prot = 3'(word);
        if (regs.mapped(address)) begin
          mapped_count++;
          info = regs.lookup(address);
          model_read(env, regs, address | APB_ADDR_W'(word % 4), 0, data);
        end else begin
          unmapped_count++;
          model_read(env, regs, address | APB_ADDR_W'(word % 4), 0, data);
          model_write(env, regs, address, 32'hFFFF_FFFF, 4'hF);
          model_write(env, regs, address, 32'h0, 4'h0);
        end
      end
      env.apb.prot = 3'b000;
      env.note($sformatf("%0d mapped and %0d unmapped word addresses", mapped_count, unmapped_count
               ));

      // Nothing moved
      foreach (regs.registers[i]) model_read(env, regs, regs.registers[i].address, 0, data);
    endtask

    // Interrupt clear meeting the event on the same bit
    //
    // The AGC, held at code 0 by a clipping signal, asks for a step down at the end of every
    // window, so AGC_LIMIT events come exactly one window apart. The irq port shows the status
    // two cycles after an event, which places the event cycle without looking inside.
    static task reg_w1c_race(amq_env env);
      localparam int WINDOW_LOG = 6;
      localparam int PERIOD = 2 ** WINDOW_LOG;
      localparam logic [31:0] LIMIT_BIT = 32'h1 << IRQ_AGC_LIMIT;
      amq_monitor monitor;
      logic [31:0] data;
      logic err;
      longint rise;
      longint event_cycle;
      longint target;
      int offsets[3] = '{0, -1, 1};

      env.note("W1C race on AGC_LIMIT, AGC held at code 0 by clipping");
      if (!setup_line(env, "10m", 0.0)) return;
      env.plant.tx.amplitude = 8.0;
      start_probe(env, monitor);
      env.reset(RESET_CYCLES);
      write_ok(env, REG_AGC_CLIP, 0);
      write_ok(env, REG_AGC_WINDOW, 32'h40 | WINDOW_LOG);
      write_ok(env, REG_ACTIVITY, 32'h0000_0800);
      write_ok(env, REG_IRQ_ENABLE, LIMIT_BIT);
      write_ok(env, REG_CTRL, CTRL_RESET_VALUE | CTRL_MANUAL);

      // Wait for the gain to reach code 0
      for (int poll = 0; poll < 200 && env.dut.pga_gain != 0; poll++) env.wait_cycles(STATE_POLL);
      if (env.dut.pga_gain != 0) begin
        env.error($sformatf(
                  "pga_gain %0d, the clipping signal did not reach code 0", env.dut.pga_gain));
        return;
      end
      env.wait_cycles(4 * PERIOD);

      // Place the events: clear, then find the next rise of irq, twice
      rise = -1;
      for (int round = 0; round < 2; round++) begin
        longint previous = rise;
        write_ok(env, REG_IRQ_STATUS, LIMIT_BIT);
        rise = -1;
        for (int wait_count = 0; wait_count < 4 * PERIOD && rise < 0; wait_count++) begin
          env.wait_cycles(1);
          if (meter.irq_at(env.cycle() - 2) == 1 && meter.irq_at(env.cycle() - 3) == 0)
            rise = env.cycle() - 2;
        end
        if (rise < 0) begin
          env.error("AGC_LIMIT not raised again after a clear");
          return;
        end
        if (previous >= 0 && (rise - previous) % longint'(PERIOD) != 0)
          env.error(
              $sformatf(
              "AGC_LIMIT rises %0d cycles apart, not a multiple of %0d", rise - previous, PERIOD));
      end
      event_cycle = rise - 2;
      env.note($sformatf("AGC_LIMIT event in cycle %0d, every %0d cycles", event_cycle, PERIOD));

      // Clear in the event cycle, one before and one after
      foreach (offsets[i]) begin
        int low_cycles = 0;
        target = event_cycle + longint'(PERIOD) * ((env.cycle() - event_cycle) / longint'(PERIOD) + 2) +
            longint'(offsets[i]);
        env.apb.start_cycle = target - 1;
        env.apb.write(REG_IRQ_STATUS, LIMIT_BIT, 4'hF, err);
        if (err !== 1'b0) env.error("clear of AGC_LIMIT failed");
        if (env.apb.done_cycle != target)
          env.error($sformatf("clear in cycle %0d, %0d asked", env.apb.done_cycle, target));
        env.wait_cycles(PERIOD + 2);
        for (longint c = target + 1; c <= target + longint'(PERIOD); c++) begin
          low_cycles += int'(meter.irq_at(c) == 0);
        end
        env.note($sformatf(
                 "clear %0d cycles from the event: irq low for %0d cycles", offsets[i], low_cycles
                 ));
        case (offsets[i])
          0: if (low_cycles != 0) env.error("the clear beat an event in the same cycle");
          -1:
          if (low_cycles != 1) env.error("a clear one cycle early did not drop irq for one cycle");
          default: if (low_cycles != PERIOD - 1) env.error("a clear one cycle late did not hold");
        endcase
      end
      read_ok(env, REG_IRQ_STATUS, data);
      if (!data[IRQ_AGC_LIMIT]) env.error("AGC_LIMIT clear after the last event");
    endtask

    // Shadow capture meeting coefficient updates takes the values from before them
    static task reg_shadow_race(amq_env env);
      localparam int CAPTURES_MAX = 48;
      amq_monitor monitor;
      probe_t earlier;
      probe_t later;
      logic [31:0] data;
      logic err;
      bit ready;
      longint target;
      int met_ffe = 0;
      int met_dfe = 0;
      int met_level = 0;

      env.note("shadow capture against coefficient updates in BLIND");
      if (line_10m(env) == null) return;
      start_probe(env, monitor);
      env.reset(RESET_CYCLES);

      // Shadows read 0 until the first capture
      read_ok(env, REG_SHADOW_LEVEL, data);
      if (data !== '0) env.error($sformatf("SHADOW_LEVEL 0x%08h before any capture", data));
      read_ok(env, REG_SHADOW_FFE + 12'(4 * FFE_CURSOR), data);
      if (data !== '0) env.error($sformatf("SHADOW_FFE3 0x%08h before any capture", data));

      // Stay in BLIND, where every symbol updates, with steps large enough that most updates
      // change the visible coefficient
      write_ok(env, REG_BLIND_TIMEOUT, 32'h000F_FFFF);
      write_ok(env, REG_HANDOVER_DWELL, 32'h000F_FFFF);
      write_ok(env, REG_MU_FFE, 32'h0000_0D04);
      write_ok(env, REG_MU_DFE, 32'h0000_0D03);
      write_ok(env, REG_MU_LEVEL, 32'h0000_0D03);
      wait_state(env, ST_BLIND, STATE_TIMEOUT, ready);
      if (!ready) return;
      env.wait_cycles(512);

      for (int capture = 0; capture < CAPTURES_MAX; capture++) begin
        target = env.cycle() + 4;
        env.apb.start_cycle = target - 1;
        env.apb.write(REG_SHADOW_CTRL, 32'h1, 4'hF, err);
        if (err !== 1'b0 || env.apb.done_cycle != target) env.error("capture write misplaced");
        env.wait_cycles(2);
        if (!meter.recall(target, earlier) || !meter.recall(target + 1, later)) begin
          env.error("capture cycle left the probe ring");
          return;
        end

        // Every shadow holds the value of the capture cycle
        for (int k = 0; k < EQ_TAPS; k++) begin
          int shadow;
          int value_before;
          int value_after;
          read_ok(env, shadow_address(k), data);
          shadow = int'(data);
          value_before = tap_value(earlier, k);
          value_after = tap_value(later, k);
          if (shadow != value_before)
            env.error($sformatf(
                      "tap %0d shadow %0d, %0d before the edge and %0d after",
                      k,
                      shadow,
                      value_before,
                      value_after
                      ));
        end
        read_ok(env, REG_SHADOW_LEVEL, data);
        if (data !== 32'(earlier.level))
          env.error($sformatf(
                    "SHADOW_LEVEL %0d, level %0d before the edge and %0d after",
                    data,
                    earlier.level,
                    later.level
                    ));
        read_ok(env, REG_SHADOW_MSE, data);
        if (data !== 32'(earlier.mse))
          env.error($sformatf("SHADOW_MSE %0d, mse %0d in the capture cycle", data, earlier.mse));
        read_ok(env, REG_SHADOW_TONE0_FREQ, data);
        if (data !== 32'(earlier.tone0_freq)) env.error("SHADOW_TONE0_FREQ differs from the port");

        // Count the captures that met an update which changed a value
        if (earlier.ffe_update != '0 && earlier.ffe_coef != later.ffe_coef) met_ffe++;
        if (earlier.dfe_update != '0 && earlier.dfe_coef != later.dfe_coef) met_dfe++;
        if (earlier.level_update && earlier.level != later.level) met_level++;
        if (met_ffe >= 2 && met_dfe >= 2 && met_level >= 2) break;
      end
      env.note($sformatf(
               "captures met %0d FFE, %0d DFE and %0d level updates", met_ffe, met_dfe, met_level));
      if (met_ffe == 0 || met_dfe == 0 || met_level == 0)
        env.error("no capture met an update of every kind");
    endtask

    // Tap writes accepted while frozen and in the fixed states, refused while adapting
    static task reg_tap_write(amq_env env);
      amq_monitor monitor;
      amq_reg_model regs = new();
      logic [31:0] status;
      logic [31:0] data;
      bit ready;

      env.note("tap writes by state and freeze");
      if (line_10m(env) == null) return;
      start_probe(env, monitor);
      env.plant.channel.disconnect();
      env.reset(RESET_CYCLES);

      // IDLE and AGC accept
      tap_write_in_state(env, regs, ST_IDLE, 5, 'h0123);
      tap_write_in_state(env, regs, ST_IDLE, TAP_DFE_BASE + 1, 'h0F5);
      tap_write_in_state(env, regs, ST_IDLE, TAP_LEVEL, 'h300);
      tap_write_in_state(env, regs, ST_IDLE, TAP_BETA, 'h055);
      model_write(env, regs, REG_AGC_WINDOW, 32'hF8, 4'hF);
      env.plant.channel.connect();
      wait_state(env, ST_AGC, STATE_TIMEOUT, ready);
      if (!ready) return;
      tap_write_in_state(env, regs, ST_AGC, 7, -'h0456);
      model_write(env, regs, REG_AGC_WINDOW, 32'h48, 4'hF);

      // BLIND refuses, freeze accepts and holds every coefficient
      wait_state(env, ST_BLIND, STATE_TIMEOUT, ready);
      if (!ready) return;
      tap_write_in_state(env, regs, ST_BLIND, 9, 'h0077);
      model_write(env, regs, REG_CTRL, CTRL_RESET_VALUE | CTRL_FREEZE, 4'hF);
      tap_write_in_state(env, regs, ST_BLIND, 9, 'h0077);
      check_frozen(env);
      model_write(env, regs, REG_CTRL, CTRL_RESET_VALUE, 4'hF);

      // TRACK refuses, freeze accepts
      wait_track(env, ready);
      if (!ready) return;
      tap_write_in_state(env, regs, ST_TRACK, 12, -'h0030);
      model_write(env, regs, REG_CTRL, CTRL_RESET_VALUE | CTRL_FREEZE, 4'hF);
      tap_write_in_state(env, regs, ST_TRACK, TAP_DFE_BASE, 'h02D);
      check_frozen(env);

      // MANUAL accepts
      model_write(env, regs, REG_CTRL, CTRL_RESET_VALUE | CTRL_MANUAL | CTRL_RESTART, 4'hF);
      wait_state(env, ST_MANUAL, STATE_TIMEOUT, ready);
      if (!ready) return;
      tap_write_in_state(env, regs, ST_MANUAL, 0, 'h0011);
      read_ok(env, REG_STATUS, status);
      if (!status[13]) env.error("TAP_WRITE_OK low in MANUAL");
    endtask

    // One tap write in a state, its response against the model and its value in the shadows
    static task tap_write_in_state(amq_env env, amq_reg_model regs, state_e state, int index,
                                   int value);
      logic [31:0] status;
      logic [31:0] data;
      logic [31:0] expected;
      bit allowed;

      read_ok(env, REG_STATUS, status);
      if (status[2:0] != state) begin
        env.error($sformatf("state %0d instead of %s before a tap write", status[2:0], state.name()
                  ));
        return;
      end
      allowed = regs.tap_write_allowed(int'(state));
      if (status[13] !== allowed)
        env.error($sformatf(
                  "TAP_WRITE_OK %0b in %s, %0b expected", status[13], state.name(), allowed));
      model_write(env, regs, REG_TAP_WRITE, tap_word(index, value), 4'hF, allowed);
      model_read(env, regs, REG_TAP_WRITE, 0, data);
      if (!allowed) return;

      // Read the written value back through the shadows or the status registers
      write_ok(env, REG_SHADOW_CTRL, 32'h1);
      if (index < FFE_TAPS) begin
        read_ok(env, REG_SHADOW_FFE + 12'(4 * index), data);
        expected = sign_extend(value, COEF_W);
      end else if (index < TAP_LEVEL) begin
        read_ok(env, REG_SHADOW_DFE + 12'(4 * (index - TAP_DFE_BASE)), data);
        expected = sign_extend(value, DFE_W);
      end else if (index == TAP_LEVEL) begin
        read_ok(env, REG_LEVEL, data);
        expected = value & 32'h1FFF;
      end else begin
        read_ok(env, REG_BETA, data);
        expected = value & 32'h03FF;
      end
      env.note($sformatf(
               "tap write %0d = %0d in %s reads back %0d", index, value, state.name(), $signed(data)
               ));
      if (data !== expected)
        env.error($sformatf(
                  "tap %0d reads %0d after a write of %0d", index, $signed(data), $signed(expected)
                  ));
    endtask

    // No coefficient moves while frozen
    static task check_frozen(amq_env env);
      probe_t first = meter.last;
      env.wait_cycles(2048);
      if (meter.last.ffe_coef != first.ffe_coef || meter.last.dfe_coef != first.dfe_coef ||
          meter.last.level != first.level)
        env.error("coefficients moved under freeze");
    endtask

    // Read IRQ_STATUS and check irq in the access phase against the enabled bits it returns
    static task read_irq(amq_env env, logic [31:0] enable, output logic [31:0] status);
      logic err;
      logic irq;
      env.apb.read(REG_IRQ_STATUS, status, err);
      irq = env.dut.irq;
      if (err !== 1'b0) env.error("IRQ_STATUS read failed");
      if (irq !== |(status & enable))
        env.error($sformatf(
                  "irq %0b with IRQ_STATUS 0x%03h and IRQ_ENABLE 0x%03h", irq, status, enable));
    endtask

    // Expect some status bits set and others clear
    static task expect_irq(amq_env env, logic [31:0] enable, logic [31:0] set_bits,
                           logic [31:0] clear_bits, string tag);
      logic [31:0] status;
      read_irq(env, enable, status);
      env.note($sformatf("%s: IRQ_STATUS 0x%03h, irq %0b", tag, status, env.dut.irq));
      if ((status & set_bits) != set_bits)
        env.error($sformatf("%s: bits 0x%03h not set", tag, set_bits & ~status));
      if ((status & clear_bits) != 0)
        env.error($sformatf("%s: bits 0x%03h set", tag, status & clear_bits));
    endtask

    // Lock, retrain, signal loss, saturation and AGC limit interrupts
    static task irq_link(amq_env env);
      amq_monitor monitor;
      logic [31:0] status;
      logic [31:0] enable;
      bit ready;

      env.note("interrupts of the link, 10m cable");
      if (line_10m(env) == null) return;
      start_probe(env, monitor);
      env.reset(RESET_CYCLES);
      enable = IRQ_ALL;
      write_ok(env, REG_IRQ_ENABLE, enable);
      expect_irq(env, enable, 0, 32'h0FF, "after reset");

      // Lock gained
      wait_track(env, ready);
      if (!ready) return;
      expect_irq(env, enable, 32'h001, 32'h0FE, "lock");
      write_ok(env, REG_IRQ_STATUS, IRQ_ALL);

      // Retrain on an alarm threshold that every MSE passes
      write_ok(env, REG_ALARM_DWELL, 256);
      write_ok(env, REG_MSE_ALARM, 1);
      wait_state(env, ST_BLIND, 4096, ready);
      write_ok(env, REG_MSE_ALARM, 8250);
      expect_irq(env, enable, 32'h00A, 32'h004, "retrain");
      write_ok(env, REG_IRQ_STATUS, IRQ_ALL);
      wait_track(env, ready);
      if (!ready) return;
      expect_irq(env, enable, 32'h001, 32'h00E, "lock again");

      // Masking: only SIGNAL_LOST enabled, still clear
      write_ok(env, REG_IRQ_STATUS, IRQ_ALL);
      enable = 32'h1 << IRQ_SIGNAL_LOST;
      write_ok(env, REG_IRQ_ENABLE, enable);
      expect_irq(env, enable, 0, 32'h00F, "masked");

      // Signal loss from TRACK
      env.plant.channel.disconnect();
      wait_state(env, ST_IDLE, STATE_TIMEOUT, ready);
      expect_irq(env, enable, 32'h006, 32'h009, "signal loss");
      if (env.dut.irq !== 1'b1) env.error("irq low with SIGNAL_LOST enabled and set");

      // AGC limit on an unreachable target
      enable = IRQ_ALL;
      write_ok(env, REG_IRQ_ENABLE, enable);
      write_ok(env, REG_IRQ_STATUS, IRQ_ALL);
      write_ok(env, REG_AGC_TARGET, 255);
      write_ok(env, REG_AGC_CLIP, 255);
      env.plant.tx.amplitude = 0.2;
      env.plant.channel.connect();
      for (int poll = 0; poll < 200; poll++) begin
        read_irq(env, enable, status);
        if (status[IRQ_AGC_LIMIT]) break;
        env.wait_cycles(STATE_POLL);
      end
      expect_irq(env, enable, 32'h1 << IRQ_AGC_LIMIT, 0, "AGC limit");

      // Saturation from full-scale taps under freeze
      write_ok(env, REG_AGC_TARGET, 32);
      write_ok(env, REG_AGC_CLIP, 4);
      env.plant.tx.amplitude = 1.0;
      write_ok(env, REG_CTRL, CTRL_RESET_VALUE | CTRL_FREEZE);
      for (int k = 0; k < FFE_TAPS; k++) write_ok(env, REG_TAP_WRITE, tap_word(k, 'h1FFF));
      env.wait_cycles(256);
      expect_irq(env, enable, 32'h1 << IRQ_SATURATION, 0, "saturation");

      // Each set bit alone drives irq
      read_irq(env, enable, status);
      for (int bit_index = 0; bit_index < IRQ_W; bit_index++) begin
        enable = 32'h1 << bit_index;
        write_ok(env, REG_IRQ_ENABLE, enable);
        read_irq(env, enable, status);
      end
    endtask

    // Tone acquired and lost, per cell
    static task irq_tones(amq_env env);
      amq_monitor monitor;
      tone tones[2];
      logic [31:0] data;
      logic [31:0] enable = 32'h0F0;
      real tone_bins[2] = '{20.0, 44.0};
      bit ready;

      env.note("tone interrupts of both cells, 10m cable");
      if (line_10m(env) == null) return;
      start_probe(env, monitor);
      env.reset(RESET_CYCLES);
      write_ok(env, REG_IRQ_ENABLE, enable);
      wait_track(env, ready);
      if (!ready) return;

      // Key one tone per cell
      for (int cell_index = 0; cell_index < CELLS; cell_index++) begin
        tones[cell_index] = env.plant.add_tone(TONE_AMPLITUDE, tone_bins[cell_index] * BIN_HZ, 0.0,
                                               env.plant.clock.now_ns);
        wait_tone_status(env, 8 * cell_index, 1, ready);
        if (!ready) return;
        expect_irq(env, enable, 32'h1 << (IRQ_TONE0_ACQUIRED + 2 * cell_index), 32'h0A0, $sformatf(
                   "cell %0d acquired", cell_index));
      end

      // Remove them in turn
      for (int cell_index = 0; cell_index < CELLS; cell_index++) begin
        tones[cell_index].off_ns = env.plant.clock.now_ns;
        wait_tone_status(env, 8 * cell_index, 0, ready);
        if (!ready) return;
        expect_irq(env, enable, 32'h1 << (IRQ_TONE0_LOST + 2 * cell_index),
                   (cell_index == 0) ? 32'h080 : 32'h000, $sformatf("cell %0d lost", cell_index));
      end
    endtask

    // Poll a TONE_STATUS bit
    static task wait_tone_status(amq_env env, int bit_index, bit value, output bit reached);
      logic [31:0] data;
      longint start = env.cycle();
      reached = 0;
      while (env.cycle() - start < longint'(TONE_TIMEOUT)) begin
        read_ok(env, REG_TONE_STATUS, data);
        if (data[bit_index] == value) begin
          reached = 1;
          env.note($sformatf("TONE_STATUS 0x%05h after %0d symbols", data, env.cycle() - start));
          return;
        end
        env.wait_cycles(STATE_POLL);
      end
      env.error($sformatf(
                "TONE_STATUS bit %0d not %0b within %0d symbols", bit_index, value, TONE_TIMEOUT));
    endtask

    // Reset alone in TRACK, an access in the first cycle after it, and relink
    static task reset_track(amq_env env);
      amq_monitor monitor;
      amq_reg_model regs = new();
      logic [31:0] data;
      logic err;
      bit ready;

      env.note("reset in mid-traffic from TRACK, 10m cable, +100 ppm");
      if (line_10m(env, 100.0) == null) return;
      start_probe(env, monitor);
      env.reset(RESET_CYCLES);
      wait_track(env, ready);
      if (!ready) return;
      check_segment(env, monitor, SEGMENT_SYMBOLS, "before reset");
      write_ok(env, REG_MSE_LOCK, 3000);
      write_ok(env, REG_IRQ_ENABLE, IRQ_ALL);

      // Reset with traffic running, watching the ports meanwhile
      env.note($sformatf("reset at pi_code %0d", env.dut.pi_code));
      watching_reset = 1;
      fork
        watch_reset(env);
      join_none
      env.reset(RESET_MIN_CYCLES);
      watching_reset = 0;
      if (env.dut.pi_code !== '0) env.error($sformatf("pi_code %0d after reset", env.dut.pi_code));

      // Write in the first cycle after reset, then read everything back
      env.apb.write(REG_IRQ_ENABLE, 32'h0000_0011, 4'hF, err);
      if (env.apb.setup_cycle != env.dut.reset_release)
        env.error("write did not start in the first cycle after reset");
      if (err !== 1'b0) env.error("write in the first cycle after reset failed");
      void'(regs.predict_write(REG_IRQ_ENABLE, 32'h0000_0011, 4'hF));
      foreach (regs.registers[i]) model_read(env, regs, regs.registers[i].address, 0, data);
      read_ok(env, REG_LEVEL, data);
      if (data !== 32'd512) env.error($sformatf("LEVEL %0d after reset", data));

      // Relink
      wait_track(env, ready);
      if (!ready) return;
      check_segment(env, monitor, SEGMENT_SYMBOLS, "after reset");
    endtask

    // Ports while rst_n is low, from the second cycle of reset on
    static task watch_reset(amq_env env);
      int cycles_low = 0;
      while (watching_reset) begin
        @(posedge env.dut.clk);
        if (env.dut.rst_n !== 1'b0) continue;
        cycles_low++;
        if (cycles_low < 3) continue;
        if (env.apb.pready !== 1'b0 || env.apb.pslverr !== 1'b0) env.error("APB ready in reset");
        if (env.dut.dec_valid !== 1'b0 || env.dut.lock !== 1'b0 || env.dut.irq !== 1'b0)
          env.error("dec_valid, lock or irq high in reset");
        if (env.dut.tone0_lock !== 1'b0 || env.dut.tone1_lock !== 1'b0)
          env.error("tone lock high in reset");
        if (env.dut.pga_gain !== 5'(PGA_RESET))
          env.error($sformatf("pga_gain %0d in reset", env.dut.pga_gain));
      end
    endtask

    // Software restart in TRACK, a write in the first cycle after it, and relink
    static task restart_track(amq_env env);
      amq_monitor monitor;
      amq_reg_model regs = new();
      logic [31:0] data;
      logic [31:0] kept[EQ_TAPS];
      logic err;
      bit ready;
      int pi_before;
      longint restart_cycle;

      env.note("software restart in mid-traffic from TRACK, 10m cable, +100 ppm");
      if (line_10m(env, 100.0) == null) return;
      start_probe(env, monitor);
      env.reset(RESET_CYCLES);
      model_write(env, regs, REG_MSE_LOCK, 3000, 4'hF);
      model_write(env, regs, REG_ACQ_REST, 2048, 4'hF);
      model_write(env, regs, REG_IRQ_ENABLE, 32'h0000_0003, 4'hF);
      wait_track(env, ready);
      if (!ready) return;
      check_segment(env, monitor, SEGMENT_SYMBOLS, "before restart");

      // Freeze and capture the taps, so that the restart must keep exactly these
      model_write(env, regs, REG_CTRL, CTRL_RESET_VALUE | CTRL_FREEZE, 4'hF);
      write_ok(env, REG_SHADOW_CTRL, 32'h1);
      for (int k = 0; k < EQ_TAPS; k++) read_ok(env, shadow_address(k), kept[k]);

      // Restart, and write a threshold in the first cycle after it
      pi_before = int'(env.dut.pi_code);
      model_write(env, regs, REG_CTRL, CTRL_RESET_VALUE | CTRL_FREEZE | CTRL_RESTART, 4'hF);
      restart_cycle = env.apb.done_cycle;
      env.apb.write(REG_MSE_HANDOVER, 32'd6000, 4'hF, err);
      if (env.apb.setup_cycle != restart_cycle + 1)
        env.error("write did not start in the first cycle after the restart");
      if (err !== 1'b0) env.error("write in the first cycle after the restart failed");
      void'(regs.predict_write(REG_MSE_HANDOVER, 32'd6000, 4'hF));
      model_read(env, regs, REG_MSE_HANDOVER, 1, data);

      // Back in IDLE with the adaptive state cleared, the configuration and the phase kept
      if (meter.idle_cycle <= restart_cycle || meter.idle_cycle > restart_cycle + 4)
        env.error("the restart did not enter IDLE");
      read_ok(env, REG_LEVEL, data);
      if (data !== 32'd512) env.error($sformatf("LEVEL %0d after the restart", data));
      read_ok(env, REG_MSE, data);
      if (data !== 32'hFFFF) env.error($sformatf("MSE 0x%04h after the restart", data));
      if (magnitude(real'(((int'(env.dut.pi_code) - pi_before + 192) % 128) - 64)) > 2.0)
        env.error($sformatf("pi_code moved from %0d to %0d", pi_before, env.dut.pi_code));
      write_ok(env, REG_SHADOW_CTRL, 32'h1);
      for (int k = 0; k < EQ_TAPS; k++) begin
        read_ok(env, shadow_address(k), data);
        if (data !== kept[k])
          env.error($sformatf(
                    "tap %0d %0d after the restart, %0d before", k, $signed(data), $signed(kept[k])
                    ));
      end
      foreach (regs.registers[i]) model_read(env, regs, regs.registers[i].address, 0, data);

      // Relink
      model_write(env, regs, REG_CTRL, CTRL_RESET_VALUE, 4'hF);
      wait_track(env, ready);
      if (!ready) return;
      check_segment(env, monitor, SEGMENT_SYMBOLS, "after restart");
    endtask

    // Coefficient of a tap in the shadow's sign-extended form
    static function int tap_value(probe_t sample, int tap);
      if (tap < FFE_TAPS) return int'($signed(sample.ffe_coef[tap]));
      return int'($signed(sample.dfe_coef[tap-FFE_TAPS]));
    endfunction

    static function logic [APB_ADDR_W-1:0] shadow_address(int tap);
      if (tap < FFE_TAPS) return REG_SHADOW_FFE + APB_ADDR_W'(4 * tap);
      return REG_SHADOW_DFE + APB_ADDR_W'(4 * (tap - FFE_TAPS));
    endfunction

    // Random register traffic and link events on a fixed seed
    static task random_mix(amq_env env, int seed);
      localparam int EPISODES = 14;
      localparam int QUIET_SYMBOLS = 4096;
      localparam int RECOVER_TIMEOUT = 120_000;
      string cables[4] = '{"10m", "5m", "20m", "1m"};
      amq_rng rng = new(64'(seed) * 64'h2545_F491_4F6C_DD1D);
      amq_monitor monitor;
      amq_reg_model regs = new();
      amq_reg_info info;
      tone radio;
      burst bursts;
      logic [31:0] data;
      real ppm;
      bit ready;
      int action;

      ppm = real'(rng.range(-150, 150));
      env.note($sformatf("random register traffic and link events, seed %0d, %.0f ppm", seed, ppm));
      if (line_10m(env, ppm) == null) return;
      start_probe(env, monitor);
      env.reset(RESET_CYCLES);

      // Shorter dwells, so that events settle within the run
      model_write(env, regs, REG_ALARM_DWELL, 8192, 4'hF);
      model_write(env, regs, REG_SETTLE_DWELL, QUICK_SETTLE, 4'hF);
      model_write(env, regs, REG_PRUNE_WINDOW, 16_384, 4'hF);
      model_write(env, regs, REG_PRUNE_SETTLE, 16_384, 4'hF);
      model_write(env, regs, REG_IRQ_ENABLE, IRQ_ALL, 4'hF);
      wait_track(env, ready);
      if (!ready) return;

      for (int episode = 0; episode < EPISODES; episode++) begin
        action = rng.range(0, 7);
        case (action)
          // Reads of random registers
          0: begin
            env.note($sformatf("episode %0d: register reads", episode));
            for (int i = 0; i < 24; i++) begin
              info = regs.registers[rng.range(0, regs.registers.size()-1)];
              model_read(env, regs, info.address, 0, data);
            end
          end
          // Legal threshold writes
          1: begin
            env.note($sformatf("episode %0d: threshold writes", episode));
            random_thresholds(env, regs, rng);
          end
          // Freeze for a while
          2: begin
            env.note($sformatf("episode %0d: freeze", episode));
            model_write(env, regs, REG_CTRL, CTRL_RESET_VALUE | CTRL_FREEZE, 4'hF);
            read_ok(env, REG_STATUS, data);
            if (!data[13]) env.error("TAP_WRITE_OK low under freeze");
            check_frozen(env);
            model_write(env, regs, REG_CTRL, CTRL_RESET_VALUE, 4'hF);
          end
          // Software restart
          3: begin
            env.note($sformatf("episode %0d: restart", episode));
            model_write(env, regs, REG_CTRL, CTRL_RESET_VALUE | CTRL_RESTART, 4'hF);
            model_read(env, regs, REG_CTRL, 1, data);
          end
          // Cable swap
          4: begin
            string length = cables[rng.range(0, 3)];
            env.note($sformatf("episode %0d: cable swapped for %s", episode, length));
            if (!env.plant.channel.load(env.cable_file({"cable_", length}))) return;
          end
          // Radio keyed, and later released
          5: begin
            if (radio == null) begin
              real bin = real'(rng.range(6, 58));
              env.note($sformatf("episode %0d: tone keyed in bin %.0f", episode, bin));
              radio = env.plant.add_tone(TONE_AMPLITUDE, bin * BIN_HZ, 0.0, env.plant.clock.now_ns);
            end else begin
              env.note($sformatf("episode %0d: tone released", episode));
              radio.off_ns = env.plant.clock.now_ns;
              radio = null;
            end
          end
          // Bursts for a while
          6: begin
            env.note($sformatf("episode %0d: bursts", episode));
            bursts = env.plant.add_burst(2.0, 20.0e3, 40.0, 30.0e6, env.plant.clock.now_ns);
            env.wait_cycles(20_000);
            bursts.off_ns = env.plant.clock.now_ns;
          end
          // Shadow capture of the live taps
          default: begin
            env.note($sformatf("episode %0d: shadow capture", episode));
            capture_and_compare(env);
          end
        endcase

        // Recover, then the link must carry clean traffic
        wait_settled(env, RECOVER_TIMEOUT, ready);
        if (!ready) return;
        check_segment(env, monitor, QUIET_SYMBOLS, $sformatf("episode %0d", episode));
        model_read(env, regs, REG_IRQ_ENABLE, 1, data);
        read_irq(env, IRQ_ALL, data);
      end
      foreach (regs.registers[i]) model_read(env, regs, regs.registers[i].address, 0, data);
    endtask

    // Write a few thresholds with legal values
    static task random_thresholds(amq_env env, amq_reg_model regs, amq_rng rng);
      localparam logic [APB_ADDR_W-1:0] ADDRESSES[8] = '{
          REG_MSE_ALARM,
          REG_MSE_LOCK,
          REG_PRUNE_THR,
          REG_DECIM,
          REG_RFI_DET_THR,
          REG_ACQ_REST,
          REG_ERASE_ABS,
          REG_TR_LIMIT
      };
      localparam int LOWEST[8] = '{8250, 2000, 16, 8, 24, 512, 400, 8};
      localparam int HIGHEST[8] = '{12000, 2621, 64, 32, 48, 2048, 800, 32};
      logic [31:0] data;
      for (int i = 0; i < 4; i++) begin
        int choice = rng.range(0, 7);
        int value = rng.range(LOWEST[choice], HIGHEST[choice]);
        model_write(env, regs, ADDRESSES[choice], value, 4'hF);
        model_read(env, regs, ADDRESSES[choice], 1, data);
      end
    endtask

    // Capture the taps and compare them with the probe at the capture cycle
    static task capture_and_compare(amq_env env);
      probe_t earlier;
      logic [31:0] data;
      logic err;
      longint target = env.cycle() + 3;
      env.apb.start_cycle = target - 1;
      env.apb.write(REG_SHADOW_CTRL, 32'h1, 4'hF, err);
      env.wait_cycles(2);
      if (err !== 1'b0 || !meter.recall(target, earlier)) begin
        env.error("capture write failed or left the probe ring");
        return;
      end
      for (int k = 0; k < EQ_TAPS; k++) begin
        read_ok(env, shadow_address(k), data);
        if (data !== tap_value(earlier, k))
          env.error($sformatf(
                    "tap %0d shadow %0d, %0d in the capture cycle",
                    k,
                    $signed(
                        data
                    ),
                    tap_value(
                        earlier, k
                    )
                    ));
      end
    endtask

    // TRACK with no cell in pull-in for a while
    static task wait_settled(amq_env env, int timeout, output bit settled);
      longint start = env.cycle();
      longint calm = -1;
      settled = 0;
      while (env.cycle() - start < longint'(timeout)) begin
        env.wait_cycles(STATE_POLL);
        if (meter.last.state != ST_TRACK || meter.last.cell_pullin != '0 || meter.last.hold)
          calm = -1;
        else if (calm < 0) calm = env.cycle();
        if (calm >= 0 && env.cycle() - calm >= 4096) begin
          settled = 1;
          return;
        end
      end
      env.error($sformatf(
                "link not settled in TRACK within %0d symbols, state %0d", timeout, meter.last.state
                ));
    endtask
  endclass

  // Test names and their runs
  task automatic run(string name, amq_env env, output bit found);
    found = 1'b1;
    case (seedless(name))
      "power_10m": amq_power_tests::power_10m(env);
      "power_10m_thr": amq_power_tests::power_10m_thr(env);
      "power_10m_quiet": amq_power_tests::power_10m(env, "quiet");
      "power_10m_m200": amq_power_tests::power_10m(env, "std", -200.0);
      "power_10m_p200": amq_power_tests::power_10m(env, "std", 200.0);
      "power_10m_quiet_m200": amq_power_tests::power_10m(env, "quiet", -200.0);
      "power_10m_quiet_p200": amq_power_tests::power_10m(env, "quiet", 200.0);
      "power_accuracy_100m": amq_power_tests::power_100m(env, 0);
      "power_ser_100m": amq_power_tests::power_100m(env, 1);
      "power_failed_step_10m": amq_power_tests::failed_step(env, "10m");
      "power_failed_step_100m": amq_power_tests::failed_step(env, "100m");
      "power_burst_policy": amq_power_tests::burst_policy(env);
      "power_unprune_retrain": amq_power_tests::unprune(env, 0);
      "power_unprune_swap": amq_power_tests::unprune(env, 1);
      "power_tone_check": amq_power_tests::power_tone_check(env);
      "power_burst_check": amq_power_tests::power_burst_check(env);
      "latency_prune": amq_power_tests::latency_prune(env);
      "reg_map": amq_power_tests::reg_map(env);
      "reg_w1c_race": amq_power_tests::reg_w1c_race(env);
      "reg_shadow_race": amq_power_tests::reg_shadow_race(env);
      "reg_tap_write": amq_power_tests::reg_tap_write(env);
      "irq_link": amq_power_tests::irq_link(env);
      "irq_tones": amq_power_tests::irq_tones(env);
      "reset_track": amq_power_tests::reset_track(env);
      "restart_track": amq_power_tests::restart_track(env);
      "random_mix_1": amq_power_tests::random_mix(env, 1);
      "random_mix_2": amq_power_tests::random_mix(env, 2);
      "random_mix_3": amq_power_tests::random_mix(env, 3);
      default: found = 1'b0;
    endcase
  endtask

endpackage
