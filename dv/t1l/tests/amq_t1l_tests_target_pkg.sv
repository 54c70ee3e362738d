// T1L target tests

// Waive the file name check: the enable counter and the tests live in the package that names
// this file
// verilator lint_off DECLFILENAME

// Waive the unused check in this file: tests read whole register words for a field or two
// verilator lint_off UNUSEDSIGNAL

package amq_t1l_tests_target_pkg;

  import amq_t1l_pkg::*;
  import amq_t1l_plant_pkg::amq_t1l_plant;
  import amq_t1l_plant_pkg::plant_role_e;
  import amq_t1l_plant_pkg::PLANT_SLAVE;
  import amq_t1l_plant_pkg::PLANT_MASTER;
  import amq_t1l_plant_pkg::LEVEL_1V0;
  import amq_t1l_plant_pkg::LEVEL_2V4;
  import amq_t1l_env_pkg::*;
  import amq_plant_pkg::report_error;
  import amq_t1l_model_pkg::to_db;
  import amq_t1l_scoreboard_pkg::*;
  import amq_t1l_test_lib_pkg::*;

  // Targets besides those of the test library
  localparam real SER_TARGET = 1.0e-5;
  localparam real ECHO_COST_TARGET_DB = 0.5;
  localparam int UPDATE_SPACING = 16;

  // Silence before the SLAVE far end starts, and MASTER far-end start after tx_active
  localparam int QUIET_MIN_SYMBOLS = 256;
  localparam int QUIET_MAX_SYMBOLS = 2_048;
  localparam int FAR_START_MIN_SYMBOLS = 2_000;
  localparam int FAR_START_MAX_SYMBOLS = 20_000;

  // Run lengths in symbols
  //
  // The MSE window is 65,536 symbols after a settling time of 131,072 symbols in TRACK. The
  // settling time covers the slowest tracking loops, which update on one strobe in 16 with
  // steps of 2^-12. In the window the squared error has a relative spread of about 1.4 per
  // symbol, so its mean over 65,536 symbols is good to about 0.03 dB, well inside the 1 dB
  // and 0.5 dB margins, and the two halves of the window show any drift left.
  //
  // Tests run with +CONVERGED take instead the mean over the second half of 524,288 symbols
  // in TRACK, and fail unless the mean over the second half of 262,144 symbols lies within
  // 0.2 dB of it, so that a doubling of the time in TRACK no longer moves the figure. The
  // slowest loops wander by up to 0.3 dB between windows of 65,536 symbols, which is why
  // these windows are longer. With +TRACK_SYMBOLS=n they then stay in TRACK up to symbol n
  // and fail if the MSE of a later window of 262,144 symbols strays as far from it.
  localparam int LOCK_CHECK_SYMBOLS = 16_384;
  localparam int SETTLE_SYMBOLS = 131_072;
  localparam int MSE_WINDOW_SYMBOLS = 65_536;
  localparam int CONVERGED_SYMBOLS = 524_288;
  localparam real CONVERGED_CHANGE_DB = 0.2;
  localparam int SER_SYMBOLS = 2_000_000;
  localparam int POWER_SETTLE_SYMBOLS = 32_768;
  localparam int POWER_WINDOW_SYMBOLS = 65_536;
  localparam int PROGRESS_BLOCKS = 8;

  // Symbols allowed between rx_ready and the rise of tx_active
  localparam int TX_START_SYMBOLS = 4;

  // Counted coefficient enables; the EC and DFE enables also cover their tail gains
  localparam int ENABLES = 5;
  localparam int ENABLE_EC = 0;
  localparam int ENABLE_FFE = 1;
  localparam int ENABLE_DFE = 2;
  localparam int ENABLE_LEVEL = 3;
  localparam int ENABLE_OFFSET = 4;
  localparam string ENABLE_NAMES[ENABLES] = '{
      "EC and tail",
      "FFE",
      "DFE and tail",
      "level",
      "offset"
  };

  // One cycle of the design's enables, as the bound probe sees it
  typedef struct packed {
    logic adc_valid;
    state_e state;
    logic strobe;
    logic [ENABLES-1:0] enables;
  } enable_sample_t;

  // Frames with a coefficient update in TRACK
  //
  // A frame runs from the cycle after an adc_valid to the next adc_valid (slot 0 to slot 7).
  // Only whole frames spent in TRACK while armed count.
  class amq_t1l_update_counter;
    bit armed;
    longint frames;
    longint update_frames;
    longint strobe_frames;
    longint unstrobed_updates;
    longint closest;
    longint unknown_cycles;
    longint cycles_high[ENABLES];
    longint frames_with[ENABLES];
    longint lags[ENABLES][UPDATE_SPACING+1];
    local longint frame_index;
    local longint last_strobe;
    local longint last_update;
    local bit open;
    local bit whole;
    local int cycles;
    local bit strobe_seen;
    local logic [ENABLES-1:0] seen;

    function new();
      disarm();
    endfunction

    function void arm();
      armed = 1;
      frames = 0;
      update_frames = 0;
      strobe_frames = 0;
      unstrobed_updates = 0;
      closest = -1;
      unknown_cycles = 0;
      foreach (cycles_high[k]) cycles_high[k] = 0;
      foreach (frames_with[k]) frames_with[k] = 0;
      foreach (lags[k, lag]) lags[k][lag] = 0;
      frame_index = 0;
      last_strobe = -1;
      last_update = -1;
      open = 0;
    endfunction

    function void disarm();
      armed = 0;
      open  = 0;
    endfunction

    function void take(enable_sample_t sample);
      if (!armed) return;
      if ($isunknown(
              sample.adc_valid
          ) || $isunknown(
              sample.strobe
          ) || $isunknown(
              sample.enables
          ) || $isunknown(
              sample.state
          )) begin
        unknown_cycles++;
        whole = 0;
      end else if (open) begin
        if (sample.state != ST_TRACK) whole = 0;
        strobe_seen |= sample.strobe;
        seen |= sample.enables;
        for (int k = 0; k < ENABLES; k++) if (sample.enables[k]) cycles_high[k]++;
        cycles++;
      end
      if (sample.adc_valid === 1'b1) begin
        if (open) close_frame();
        open = 1;
        whole = 1;
        cycles = 0;
        strobe_seen = 0;
        seen = '0;
      end
    endfunction

    local function void close_frame();
      longint lag;
      frame_index++;
      if (!whole || cycles != FRAME_CYCLES) return;
      frames++;
      if (strobe_seen) begin
        strobe_frames++;
        last_strobe = frame_index;
      end
      if (seen == '0) return;
      update_frames++;
      if (!strobe_seen) unstrobed_updates++;

      // Record each enable and its distance in frames from the latest strobe, the last bin
      // also taking updates before the first strobe
      lag = last_strobe < 0 ? UPDATE_SPACING : frame_index - last_strobe;
      if (lag > UPDATE_SPACING) lag = UPDATE_SPACING;
      for (int k = 0; k < ENABLES; k++) begin
        if (!seen[k]) continue;
        frames_with[k]++;
        lags[k][lag]++;
      end
      if (last_update >= 0 && (closest < 0 || frame_index - last_update < closest))
        closest = frame_index - last_update;
      last_update = frame_index;
    endfunction
  endclass

  amq_t1l_update_counter updates = new();

  // Called by the bound probe at every rising edge with the cycle that ends there
  function automatic void take_enables(enable_sample_t sample);
    updates.take(sample);
  endfunction

  // Conditions of a test, read from its name
  typedef struct {
    string kind;
    plant_role_e role;
    string length;
    real ppm;
    real level_v;
    bit converged;
  } target_case_t;

  // Startup figures in symbols, -1 where the event did not come
  typedef struct {
    longint far_start;
    longint ready_symbols;
    longint echo_symbols;
    longint track_symbols;
    bit locked;
  } link_result_t;

  // MSE port over a window, its two halves, and the decisions checked in it
  typedef struct {
    real mse_db;
    real first_db;
    real second_db;
    real model_db;
    real mean_phase;
    longint checked;
    longint errors;
    bit lock_held;
  } window_result_t;

  // MSE port of a link in TRACK, with the two parts of its window or the two windows
  typedef struct {
    real mse_db;
    real first_db;
    real second_db;
    real model_db;
    real mean_phase;
    longint errors;
  } mse_result_t;

  task automatic run_test(string name, amq_t1l_env env, output bit found);
    target_case_t c;
    found = parse_name(name, c);
    if (!found) return;
    case (c.kind)
      "startup": startup(env, c);
      "mse": mse_bound(env, c);
      "echo": echo_cost(env, c);
      "ser": symbol_errors(env, c);
      "power": power(env, c);
      default: found = 0;
    endcase
  endtask

  // Split a name at its underscores
  function automatic void split(string name, ref string words[$]);
    int start = 0;
    words.delete();
    for (int i = 0; i <= name.len(); i++) begin
      if (i == name.len() || name[i] == "_") begin
        words.push_back(name.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  // Names: target_KIND_ROLE_LENGTH_PPM_LEVEL[_TAG], for example target_startup_slave_400m_m100_1v0_s2
  function automatic bit parse_name(string name, output target_case_t c);
    string words[$];
    split(name, words);
    c.kind = "";
    if (words.size() < 6 || words.size() > 7 || words[0] != "target") return 0;
    c.kind   = words[1];
    c.length = words[3];
    case (words[2])
      "slave":  c.role = PLANT_SLAVE;
      "master": c.role = PLANT_MASTER;
      default:  return 0;
    endcase
    case (words[4])
      "m100": c.ppm = -100.0;
      "0": c.ppm = 0.0;
      "p100": c.ppm = 100.0;
      default: return 0;
    endcase
    case (words[5])
      "1v0":   c.level_v = LEVEL_1V0;
      "2v4":   c.level_v = LEVEL_2V4;
      default: return 0;
    endcase
    if (c.role == PLANT_MASTER && c.ppm != 0.0) return 0;
    c.converged = $test$plusargs("CONVERGED");
    return 1;
  endfunction

  function automatic string describe(target_case_t c);
    return $sformatf(
        "%s, %s, %.0f ppm, far end %.1f Vpp",
        c.role == PLANT_MASTER ? "MASTER" : "SLAVE",
        c.length,
        c.ppm,
        2.0 * c.level_v
    );
  endfunction

  // Build the plant with the far end silent and the standard echo of the test library
  function automatic void build_line(amq_t1l_env env, target_case_t c);
    env.new_plant(c.role, {"t1l_cable_", c.length}, "t1l_echo_hybrid");
    set_levels(env.plant(), c.level_v);
    env.plant().far_end.set_ppm(c.ppm);
    env.plant().far_end_off();
  endfunction

  // Reset and bring a link up as a PCS would, timing each phase of the startup
  //
  // SLAVE: the far end starts after a silence, and the local transmitter starts when
  // rx_ready rises. MASTER: the local transmitter starts at once, so the block learns the
  // echo with the far end silent, and the far end starts later.
  task automatic start_link(amq_t1l_env env, target_case_t c, amq_t1l_monitor monitor,
                            output link_result_t result);
    amq_t1l_plant plant = env.plant();
    longint deadline;
    bit seen;
    result = '{
        far_start: -1,
        ready_symbols: -1,
        echo_symbols: -1,
        track_symbols: -1,
        locked: 0
    };

    // Reset with both transmitters off
    plant.local_off();
    plant.far_end_off();
    monitor.ready_rise = -1;
    monitor.lock_rise = -1;
    monitor.valid_rise = -1;
    monitor.tx_rise = -1;
    monitor.start_on_ready = c.role == PLANT_SLAVE;
    env.reset();

    if (c.role == PLANT_MASTER) begin
      logic [31:0] control;
      int far_delay = env.rng.range(FAR_START_MIN_SYMBOLS, FAR_START_MAX_SYMBOLS);

      // Take the MASTER role, then start the local transmitter alone
      env.read_ok(REG_CTRL, control);
      env.write_ok(REG_CTRL, control | 32'h2);
      plant.local_on();
      env.wait_symbols(2);
      if (monitor.tx_rise < 0) begin
        env.error("tx_active did not rise");
        return;
      end
      env.note($sformatf("local transmitter on, far end in %0d symbols", far_delay));
      env.wait_symbols(far_delay);
      result.far_start = env.cycle();
      plant.far_end_on();
      env.note("far end on");

      // Reach TRACK from the far end's start
      wait_lock(env, longint'(TRACK_TARGET) * FRAME_CYCLES, seen);
      if (monitor.valid_rise >= 0)
        result.echo_symbols = (monitor.valid_rise - monitor.tx_rise) / FRAME_CYCLES;
      if (!seen) return;
      result.track_symbols = (monitor.lock_rise - result.far_start) / FRAME_CYCLES;
    end else begin
      // Start the far end after a silence
      env.wait_symbols(env.rng.range(QUIET_MIN_SYMBOLS, QUIET_MAX_SYMBOLS));
      result.far_start = env.cycle();
      plant.far_end_on();
      env.note("far end on");

      // Reach rx_ready from the far end's start
      wait_ready(env, longint'(READY_TARGET) * FRAME_CYCLES, seen);
      if (!seen) return;
      result.ready_symbols = (monitor.ready_rise - result.far_start) / FRAME_CYCLES;
      env.note($sformatf("rx_ready after %0d symbols", result.ready_symbols));

      // Reach TRACK from the rise of tx_active
      env.wait_symbols(TX_START_SYMBOLS);
      if (monitor.tx_rise < 0) begin
        env.error("tx_active did not rise after rx_ready");
        return;
      end
      deadline = monitor.tx_rise + longint'(TRACK_TARGET) * FRAME_CYCLES;
      wait_lock(env, deadline - env.cycle(), seen);
      if (!seen) return;
      result.track_symbols = (monitor.lock_rise - monitor.tx_rise) / FRAME_CYCLES;
    end
    result.locked = 1;
    env.note($sformatf("lock after %0d symbols", result.track_symbols));
  endtask

  // Fail on a missed startup target, with the figures measured
  function automatic bit check_link(amq_t1l_env env, target_case_t c, link_result_t result);
    bit good = 1;
    if (c.role == PLANT_SLAVE && result.ready_symbols < 0) begin
      env.error($sformatf("no rx_ready within %0d symbols of the far end's start", READY_TARGET));
      good = 0;
    end else if (!result.locked) begin
      env.error($sformatf(
                "no lock within %0d symbols of %s",
                TRACK_TARGET,
                c.role == PLANT_SLAVE ? "tx_active" : "the far end's start"
                ));
      good = 0;
    end
    if (c.role == PLANT_MASTER && result.echo_symbols < 0) begin
      env.error("no TRAIN after ECHO");
      good = 0;
    end else if (c.role == PLANT_MASTER && result.echo_symbols > MASTER_ECHO_TARGET) begin
      env.error($sformatf(
                "ECHO lasted %0d symbols, more than %0d", result.echo_symbols, MASTER_ECHO_TARGET));
      good = 0;
    end
    return good;
  endfunction

  // Measure the MSE port and count decision errors over a window in TRACK
  task automatic measure_window(amq_t1l_env env, amq_t1l_monitor monitor, int symbols,
                                output window_result_t result);
    int falls = monitor.lock_falls;
    real first_sum;
    longint first_count;
    monitor.start_measuring();
    for (int block = 0; block < PROGRESS_BLOCKS; block++) begin
      env.wait_symbols(symbols / PROGRESS_BLOCKS);
      if (block == PROGRESS_BLOCKS / 2 - 1) begin
        first_sum   = monitor.mse_sum;
        first_count = monitor.mse_count;
      end
      env.note($sformatf(
               "%0d decisions checked, %0d errors, MSE port %.2f dB",
               monitor.board.checked,
               monitor.board.symbol_errors,
               monitor.port_mse_db()
               ));
    end
    monitor.stop_measuring();
    result.mse_db = monitor.port_mse_db();
    result.first_db = first_count > 0 ? mse_port_db(first_sum / real'(first_count)) : 0.0;
    result.second_db = monitor.mse_count > first_count ?
        mse_port_db((monitor.mse_sum - first_sum) / real'(monitor.mse_count - first_count)) : 0.0;
    result.model_db = monitor.model.measured_mse_db();
    result.mean_phase = monitor.mean_phase();
    result.checked = monitor.board.checked;
    result.errors = monitor.board.symbol_errors;
    result.lock_held = monitor.lock_falls == falls && env.dut.lock === 1'b1;
    monitor.board.report("window");
    if (monitor.mse_count < longint'(symbols) * 9 / 10)
      env.error($sformatf("only %0d MSE samples in the window", monitor.mse_count));
    if (result.checked < longint'(symbols) * 9 / 10)
      env.error($sformatf("only %0d decisions checked in the window", result.checked));
    if (!result.lock_held) env.error("lock fell in the window");
  endtask

  // Wait in TRACK, failing if lock falls
  task automatic settle(amq_t1l_env env, amq_t1l_monitor monitor, int symbols);
    int falls = monitor.lock_falls;
    env.note($sformatf("settling for %0d symbols in TRACK", symbols));
    for (int block = 0; block < PROGRESS_BLOCKS; block++) begin
      env.wait_symbols(symbols / PROGRESS_BLOCKS);
      env.note($sformatf("MSE port %.2f dB", mse_port_db(real'(env.dut.mse))));
    end
    if (monitor.lock_falls != falls) env.error("lock fell while settling");
  endtask

  // Stay in TRACK and measure the MSE port in the way the test asks for
  task automatic measure_mse(amq_t1l_env env, target_case_t c, amq_t1l_monitor monitor,
                             output mse_result_t result);
    window_result_t window;
    if (c.converged) begin
      converge(env, monitor, result);
      return;
    end
    settle(env, monitor, SETTLE_SYMBOLS);
    measure_window(env, monitor, MSE_WINDOW_SYMBOLS, window);
    result.mse_db = window.mse_db;
    result.first_db = window.first_db;
    result.second_db = window.second_db;
    result.model_db = window.model_db;
    result.mean_phase = window.mean_phase;
    result.errors = window.errors;
  endtask

  // Stay in TRACK and measure the converged MSE, failing if it still moves
  task automatic converge(amq_t1l_env env, amq_t1l_monitor monitor, output mse_result_t result);
    window_result_t earlier;
    window_result_t later;
    int track_symbols;
    settle(env, monitor, CONVERGED_SYMBOLS / 4);
    env.note($sformatf(
             "MSE over TRACK symbols %0d to %0d", CONVERGED_SYMBOLS / 4, CONVERGED_SYMBOLS / 2));
    measure_window(env, monitor, CONVERGED_SYMBOLS / 4, earlier);
    env.note($sformatf("MSE over TRACK symbols %0d to %0d", CONVERGED_SYMBOLS / 2, CONVERGED_SYMBOLS
             ));
    measure_window(env, monitor, CONVERGED_SYMBOLS / 2, later);
    result.mse_db = later.mse_db;
    result.first_db = earlier.mse_db;
    result.second_db = later.mse_db;
    result.model_db = later.model_db;
    result.mean_phase = later.mean_phase;
    result.errors = earlier.errors + later.errors;
    if (later.mse_db - earlier.mse_db > CONVERGED_CHANGE_DB ||
        earlier.mse_db - later.mse_db > CONVERGED_CHANGE_DB)
      env.error($sformatf(
                "MSE %.2f dB over the second half of %0d symbols in TRACK and %.2f dB over the second half of %0d, more than %.1f dB apart, so it has not converged",
                later.mse_db,
                CONVERGED_SYMBOLS,
                earlier.mse_db,
                CONVERGED_SYMBOLS / 2,
                CONVERGED_CHANGE_DB
                ));
    if ($value$plusargs("TRACK_SYMBOLS=%d", track_symbols) && track_symbols > CONVERGED_SYMBOLS)
      hold(env, monitor, track_symbols, result);
  endtask

  // Stay in TRACK up to the given symbol and check that the converged MSE holds
  //
  // Each later window of 262,144 symbols, the length of the converged measure, must lie within
  // the same 0.2 dB of the converged MSE. The means over 65,536 symbols are logged too, because
  // a rise can last less than a window.
  task automatic hold(amq_t1l_env env, amq_t1l_monitor monitor, int track_symbols,
                      inout mse_result_t result);
    int falls = monitor.lock_falls;
    int windows = (track_symbols - CONVERGED_SYMBOLS) / MSE_WINDOW_SYMBOLS;
    int per_check = CONVERGED_SYMBOLS / 2 / MSE_WINDOW_SYMBOLS;
    longint first = CONVERGED_SYMBOLS;
    real check_sum = 0.0;
    longint check_count = 0;
    int logged = 0;
    real lowest_db = 0.0;
    real highest_db = 0.0;
    env.note($sformatf("holding TRACK up to symbol %0d",
                       first + longint'(windows) * MSE_WINDOW_SYMBOLS));
    monitor.start_measuring();
    for (int window = 0; window < windows; window++) begin
      real sum_before = monitor.mse_sum;
      longint count_before = monitor.mse_count;
      longint start = first + longint'(window) * MSE_WINDOW_SYMBOLS;
      real mean_db;
      env.wait_symbols(MSE_WINDOW_SYMBOLS);

      // Log the short window
      if (monitor.mse_count - count_before < longint'(MSE_WINDOW_SYMBOLS) * 9 / 10) begin
        env.error($sformatf("only %0d MSE samples over TRACK symbols %0d to %0d",
                            monitor.mse_count - count_before, start, start + MSE_WINDOW_SYMBOLS));
        continue;
      end
      mean_db = mse_port_db((monitor.mse_sum - sum_before) /
                            real'(monitor.mse_count - count_before));
      if (logged == 0 || mean_db < lowest_db) lowest_db = mean_db;
      if (logged == 0 || mean_db > highest_db) highest_db = mean_db;
      logged++;
      env.note($sformatf("MSE port %.2f dB over TRACK symbols %0d to %0d", mean_db, start,
                         start + MSE_WINDOW_SYMBOLS));

      // Check each long window against the converged MSE
      check_sum += monitor.mse_sum - sum_before;
      check_count += monitor.mse_count - count_before;
      if ((window + 1) % per_check == 0 && check_count > 0) begin
        real check_db = mse_port_db(check_sum / real'(check_count));
        longint check_start = start + MSE_WINDOW_SYMBOLS - CONVERGED_SYMBOLS / 2;
        if (check_db - result.mse_db > CONVERGED_CHANGE_DB ||
            result.mse_db - check_db > CONVERGED_CHANGE_DB)
          env.error($sformatf(
                    "MSE %.2f dB over TRACK symbols %0d to %0d, more than %.1f dB from the converged %.2f dB, so it does not hold",
                    check_db,
                    check_start,
                    check_start + CONVERGED_SYMBOLS / 2,
                    CONVERGED_CHANGE_DB,
                    result.mse_db
                    ));
        check_sum = 0.0;
        check_count = 0;
      end
    end
    monitor.stop_measuring();
    monitor.board.report("hold");
    result.errors += monitor.board.symbol_errors;
    env.note($sformatf(
             "hold figures: means over 65,536 symbols %.2f to %.2f dB from the converged MSE, %0d errors in %0d decisions",
             lowest_db - result.mse_db,
             highest_db - result.mse_db,
             monitor.board.symbol_errors,
             monitor.board.checked
             ));
    if (monitor.lock_falls != falls || env.dut.lock !== 1'b1)
      env.error("lock fell while holding TRACK");
  endtask

  // Bound at the sampling phase the target names
  function automatic real bound_for(amq_t1l_env env, target_case_t c, amq_t1l_bound bound,
                                    output int phase);
    if (c.role == PLANT_SLAVE) begin
      phase = bound.best_phase;
      return bound.best_db;
    end
    phase = env.plant().master_bound_phase(int'(env.dut.pi_code));
    return bound.by_phase[phase];
  endfunction

  // Startup on one corner: rx_ready and TRACK (SLAVE), or ECHO and TRACK (MASTER), then a
  // window of decisions with no error
  task automatic startup(amq_t1l_env env, target_case_t c);
    amq_t1l_monitor monitor;
    link_result_t   link;
    window_result_t window;
    build_line(env, c);
    monitor = start_monitor(env);
    env.note($sformatf("startup, %s", describe(c)));
    start_link(env, c, monitor, link);
    if (!check_link(env, c, link)) return;
    env.wait_cycles(LATENCY);
    measure_window(env, monitor, LOCK_CHECK_SYMBOLS, window);
    if (window.errors != 0)
      env.error($sformatf("%0d decision errors in %0d after lock", window.errors, window.checked));
    if (c.role == PLANT_SLAVE)
      env.note($sformatf(
               "figures: rx_ready %0d symbols after the far end, TRACK %0d symbols after tx_active, %0d errors in %0d decisions",
               link.ready_symbols,
               link.track_symbols,
               window.errors,
               window.checked
               ));
    else
      env.note($sformatf(
               "figures: ECHO %0d symbols, TRACK %0d symbols after the far end, %0d errors in %0d decisions",
               link.echo_symbols,
               link.track_symbols,
               window.errors,
               window.checked
               ));
  endtask

  // Converged MSE against the MMSE bound of the same cable and level
  task automatic mse_bound(amq_t1l_env env, target_case_t c);
    amq_t1l_monitor monitor;
    amq_t1l_bound bound;
    link_result_t link;
    mse_result_t result;
    real bound_db;
    int phase;
    build_line(env, c);
    bound   = new(env.plant().cases_dir, c.length, c.level_v);
    monitor = start_monitor(env);
    env.note($sformatf("converged MSE, %s", describe(c)));
    start_link(env, c, monitor, link);
    if (!check_link(env, c, link)) return;
    measure_mse(env, c, monitor, result);
    bound_db = bound_for(env, c, bound, phase);
    env.note($sformatf(
             "figures: MSE %.2f dB (parts %.2f and %.2f dB), bound %.2f dB at phase %0d, excess %.2f dB, reference model %.2f dB, mean phase %.1f, %0d errors",
             result.mse_db,
             result.first_db,
             result.second_db,
             bound_db,
             phase,
             result.mse_db - bound_db,
             result.model_db,
             result.mean_phase,
             result.errors
             ));
    if (!bound.loaded) env.error("no bound to compare with");
    if (result.mse_db > bound_db + BOUND_MARGIN_DB || result.second_db > bound_db + BOUND_MARGIN_DB)
      env.error($sformatf(
                "converged MSE %.2f dB (second part %.2f dB) is more than %.1f dB over the bound %.2f dB",
                result.mse_db,
                result.second_db,
                BOUND_MARGIN_DB,
                bound_db
                ));
  endtask

  // Converged MSE with the echo 12 dB over the far end and without it, on one seed
  //
  // The run without the echo comes first. The block is then reset and the link brought up
  // again on the same cable with the echo set, so both runs see the same channel and noise.
  task automatic echo_cost(amq_t1l_env env, target_case_t c);
    amq_t1l_monitor monitor;
    link_result_t link;
    mse_result_t quiet;
    mse_result_t loud;
    amq_t1l_plant plant;
    amq_t1l_bound bound;
    real bound_db;
    real gain;
    int phase;
    build_line(env, c);
    plant = env.plant();
    bound = new(plant.cases_dir, c.length, c.level_v);
    plant.set_echo_ratio_db(ECHO_OVER_FAR_DB);
    gain = plant.echo.gain;
    plant.echo_off();
    monitor = start_monitor(env);
    env.note($sformatf("echo cost, %s, echo gain %.3f", describe(c), gain));

    // Without the echo
    env.note("link without the echo");
    start_link(env, c, monitor, link);
    if (!check_link(env, c, link)) return;
    measure_mse(env, c, monitor, quiet);
    bound_db = bound_for(env, c, bound, phase);
    env.note($sformatf(
             "MSE without the echo %.2f dB (parts %.2f and %.2f dB), bound %.2f dB at phase %0d",
             quiet.mse_db,
             quiet.first_db,
             quiet.second_db,
             bound_db,
             phase
             ));

    // With the echo, after a reset
    env.note($sformatf("link with the echo %.0f dB over the far end", ECHO_OVER_FAR_DB));
    plant.echo.gain = gain;
    start_link(env, c, monitor, link);
    if (!check_link(env, c, link)) return;
    measure_mse(env, c, monitor, loud);

    env.note($sformatf(
             "figures: MSE %.2f dB with the echo, %.2f dB without, cost %.2f dB, excess without the echo %.2f dB (parts with the echo %.2f and %.2f dB)",
             loud.mse_db,
             quiet.mse_db,
             loud.mse_db - quiet.mse_db,
             quiet.mse_db - bound_db,
             loud.first_db,
             loud.second_db
             ));

    // The run without the echo is the reference only if it converged as the bound allows
    if (!bound.loaded) env.error("no bound to compare with");
    if (quiet.mse_db > bound_db + BOUND_MARGIN_DB)
      env.error($sformatf(
                "the run without the echo ends %.2f dB over the bound, so it gives no reference for the echo cost",
                quiet.mse_db - bound_db
                ));
    if (loud.mse_db - quiet.mse_db > ECHO_COST_TARGET_DB)
      env.error($sformatf(
                "the echo costs %.2f dB of MSE, more than %.1f dB",
                loud.mse_db - quiet.mse_db,
                ECHO_COST_TARGET_DB
                ));
  endtask

  // Symbol errors over 2,000,000 decisions from lock on
  task automatic symbol_errors(amq_t1l_env env, target_case_t c);
    amq_t1l_monitor monitor;
    link_result_t link;
    int falls;
    longint limit;
    real rate;
    build_line(env, c);
    monitor = start_monitor(env);
    env.note($sformatf("symbol error rate, %s", describe(c)));
    start_link(env, c, monitor, link);
    if (!check_link(env, c, link)) return;

    // Count from the first decision after lock; the reference model is not needed here
    env.wait_cycles(LATENCY);
    monitor.feeding = 0;
    falls = monitor.lock_falls;
    monitor.board.clear();
    monitor.board.start();
    limit = env.cycle() + 2 * longint'(SER_SYMBOLS) * FRAME_CYCLES;
    while (monitor.board.checked < longint'(SER_SYMBOLS) && env.cycle() < limit) begin
      env.wait_symbols(SER_SYMBOLS / 20);
      env.note($sformatf(
               "%0d decisions checked, %0d errors, MSE port %.2f dB",
               monitor.board.checked,
               monitor.board.symbol_errors,
               mse_port_db(
                   real'(env.dut.mse)
               )
               ));
    end
    monitor.board.stop();
    monitor.board.report("SER");
    rate = monitor.board.error_rate();
    env.note($sformatf(
             "figures: %0d errors in %0d decisions, SER %.2e, lock fell %0d times",
             monitor.board.symbol_errors,
             monitor.board.checked,
             rate,
             monitor.lock_falls - falls
             ));
    if (monitor.board.checked < longint'(SER_SYMBOLS))
      env.error($sformatf("only %0d decisions checked", monitor.board.checked));
    if (rate >= SER_TARGET) env.error($sformatf("SER %.2e is not below %.0e", rate, SER_TARGET));
  endtask

  // Coefficient enables in a converged TRACK: at most one symbol in 16 carries an update
  task automatic power(amq_t1l_env env, target_case_t c);
    amq_t1l_monitor monitor;
    link_result_t link;
    window_result_t window;
    longint allowed;
    build_line(env, c);
    monitor = start_monitor(env);
    env.note($sformatf("coefficient updates in TRACK, %s", describe(c)));
    start_link(env, c, monitor, link);
    if (!check_link(env, c, link)) return;
    settle(env, monitor, POWER_SETTLE_SYMBOLS);

    // Count the enables over the window
    updates.arm();
    measure_window(env, monitor, POWER_WINDOW_SYMBOLS, window);
    updates.disarm();
    for (int k = 0; k < ENABLES; k++) begin
      string spread = "";
      for (int lag = 0; lag <= UPDATE_SPACING; lag++)
      if (updates.lags[k][lag] != 0)
        spread = {
          spread,
          $sformatf(" %s%0d:%0d", lag == UPDATE_SPACING ? ">=" : "", lag, updates.lags[k][lag])
        };
      env.note($sformatf(
               "%s enable: high in %0d frames, %.3f cycles per symbol, frames after the strobe%s",
               ENABLE_NAMES[k],
               updates.frames_with[k],
               updates.frames > 0 ? real'(updates.cycles_high[k]) / real'(updates.frames) : 0.0,
               spread
               ));
    end
    allowed = (updates.frames + UPDATE_SPACING - 1) / UPDATE_SPACING;
    env.note($sformatf(
             "figures: %0d of %0d symbols carry an update (one in %.1f), closest two %0d symbols apart, %0d strobes, %0d updates off the strobe",
             updates.update_frames,
             updates.frames,
             updates.update_frames > 0 ? real'(updates.frames) / real'(updates.update_frames) : 0.0,
             updates.closest,
             updates.strobe_frames,
             updates.unstrobed_updates
             ));
    if (updates.unknown_cycles != 0)
      env.error($sformatf("an enable was unknown in %0d cycles", updates.unknown_cycles));
    if (updates.frames < longint'(POWER_WINDOW_SYMBOLS) * 9 / 10)
      env.error($sformatf("only %0d whole frames counted in TRACK", updates.frames));
    if (updates.update_frames == 0) env.error("no coefficient update in TRACK");
    if (updates.update_frames > allowed)
      env.error($sformatf(
                "%0d symbols of %0d carry an update, more than one in %0d",
                updates.update_frames,
                updates.frames,
                UPDATE_SPACING
                ));
    if (updates.closest >= 0 && updates.closest < UPDATE_SPACING)
      env.error($sformatf(
                "two updates %0d symbols apart, closer than %0d", updates.closest, UPDATE_SPACING));
    if (window.errors != 0)
      env.error($sformatf("%0d decision errors in the window", window.errors));
  endtask

endpackage
