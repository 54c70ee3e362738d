// T1L tests where two requests meet

// Waive the file name check: the record class and the tests live in the package that names
// this file
// verilator lint_off DECLFILENAME

// Waive the unused check in this file: tests read whole register words for a field or two
// verilator lint_off UNUSEDSIGNAL

package amq_t1l_tests_meet_pkg;

  import amq_t1l_pkg::*;
  import amq_t1l_plant_pkg::PLANT_SLAVE;
  import amq_t1l_plant_pkg::PLANT_MASTER;
  import amq_t1l_plant_pkg::LEVEL_2V4;
  import amq_t1l_env_pkg::*;
  import amq_t1l_test_lib_pkg::*;
  import amq_t1l_tests_corner_pkg::corner_watch;
  import amq_t1l_tests_corner_pkg::start_slave;
  import amq_t1l_tests_corner_pkg::bring_up;
  import amq_t1l_tests_corner_pkg::wait_polled;
  import amq_t1l_tests_corner_pkg::symbol_cycles;

  // Cycles of port history kept
  localparam int RING = 1 << 16;
  localparam longint RING_MASK = longint'(RING - 1);

  // CTRL and STATUS fields
  localparam logic [31:0] CTRL_AGC_EN = 32'h0000_0010;
  localparam logic [31:0] CTRL_TAIL_EN = 32'h0000_0040;
  localparam int STATUS_ROLE = 3;
  localparam int STATUS_LOCK = 5;
  localparam int STATUS_RX_READY = 6;
  localparam int STATUS_SIGNAL_DETECT = 8;
  localparam int STATUS_PHASE_BUSY = 11;
  localparam int STATUS_TAP_WRITE_OK = 12;

  // Interrupt status and sticky bits
  localparam logic [31:0] IRQ_MASK_SATURATION = 32'(1 << IRQ_SATURATION);
  localparam logic [31:0] IRQ_MASK_PHASE_DONE = 32'(1 << IRQ_PHASE_DONE);
  localparam logic [31:0] STICKY_MASK_DFE_OUT = 32'(1 << SAT_DFE_OUT);

  // Fast steps, so that each update moves the readback of its coefficients
  localparam int MU_FAST_FFE = 4;
  localparam int MU_FAST_DFE = 6;
  localparam int MU_FAST_EC = 6;
  localparam int MU_FAST_TAIL = 0;

  // Dwells held at their top value, so that a test stays in its state
  localparam logic [31:0] DWELL_MAX = 32'h000F_FFFF;

  // Strobe search and trials of the capture tests
  localparam int TRAIN_SETTLE_FRAMES = 16;
  localparam int MSE_WATCH_FRAMES = 32;
  localparam int STROBE_SEARCH_FRAMES = 64;
  localparam int TRACK_TRIALS = 16;
  localparam int CAPTURE_ROUNDS = 6;
  localparam int FFE_ORDER = FFE_TAPS - 1;

  // Preset retries
  localparam int RETRY_TIMEOUT = 96;
  localparam int AGC_WAIT_SYMBOLS = 20_000;
  localparam int STATE_WAIT_FRAMES = 12_000;
  localparam int LOAD_QUIET_FRAMES = 4;
  localparam int RESUME_FRAMES = 24;
  localparam int BEFORE_LOAD_FRAMES = 20;

  // Saturation events
  localparam logic [15:0] DFE_MOST_NEGATIVE = 16'h8000;
  localparam logic [15:0] FFE_UNITY = 16'h1000;
  localparam int SATURATION_SETTLE_SYMBOLS = 64;
  localparam int EVENT_KINDS = 6;
  localparam int EVENT_TRIALS = 3 * EVENT_KINDS;

  // Restart
  localparam int IDLE_HOLD_SYMBOLS = 4400;
  localparam int RESTART_IDLE_SYMBOLS = 256;
  localparam int RESTART_READS = 8;
  localparam int RESTART_TRACK_SYMBOLS = 512;
  localparam logic [15:0] MSE_RESTART = 16'hFFFF;
  localparam int DEPARTURES_LISTED = 4;
  localparam int RESTART_SETTLE_SYMBOLS = 1024;
  localparam int RESTART_HOLD_SYMBOLS = 512;
  localparam int MEET_REQUEST_TRIALS = 4;
  localparam int MSE_UNSET = 16'hFFFF;

  // MASTER phase
  localparam int MASTER_PHASE_DEFAULT = 64;
  localparam int SHORT_DWELL = 16;
  localparam int MASTER_TRAIN_SYMBOLS = 40_000;
  localparam int PHASE_WAIT_FRAMES = 400;
  localparam int WRAP_WAIT_FRAMES = 80 * (SHORT_DWELL + 1);

  // AGC_CFG.SETTLE at its top value, which holds AGC for fifteen windows
  localparam logic [31:0] AGC_SETTLE_MAX = 32'h000F_0000;

  // Port values of every cycle, taken between the edges
  class meet_ports;
    amq_t1l_env env;

    // Latest adc_valid cycle, and every step of pi_code
    longint adc_cycle;
    longint pi_cycles[$];
    int pi_from[$];
    int pi_to[$];

    local bit lock_at[RING];
    local bit ready_at[RING];
    local bit irq_at[RING];
    local int mse_at[RING];
    local int last_pi;

    function new(amq_t1l_env test_env);
      env = test_env;
      adc_cycle = -1;
      last_pi = -1;
    endfunction

    function void start();
      fork
        run();
      join_none
    endfunction

    local task run();
      forever begin
        @(negedge env.dut.clk);
        take(env.cycle());
      end
    endtask

    local function void take(longint cycle);
      int entry = int'(cycle & RING_MASK);
      int pi = $isunknown(env.dut.pi_code) ? -1 : int'(env.dut.pi_code);
      lock_at[entry]  = env.dut.lock === 1'b1;
      ready_at[entry] = env.dut.rx_ready === 1'b1;
      irq_at[entry]   = env.dut.irq === 1'b1;
      mse_at[entry]   = $isunknown(env.dut.mse) ? -1 : int'(env.dut.mse);
      if (pi >= 0 && last_pi >= 0 && pi != last_pi) begin
        pi_cycles.push_back(cycle);
        pi_from.push_back(last_pi);
        pi_to.push_back(pi);
      end
      last_pi = pi;
      if (env.dut.adc_valid === 1'b1) adc_cycle = cycle;
    endfunction

    local function int entry_of(longint cycle);
      if (cycle >= env.cycle() || cycle < env.cycle() - RING_MASK)
        env.error($sformatf("port record of cycle %0d asked in cycle %0d", cycle, env.cycle()));
      return int'(cycle & RING_MASK);
    endfunction

    function bit lock(longint cycle);
      return lock_at[entry_of(cycle)];
    endfunction

    function bit ready(longint cycle);
      return ready_at[entry_of(cycle)];
    endfunction

    function bit irq(longint cycle);
      return irq_at[entry_of(cycle)];
    endfunction

    function int mse(longint cycle);
      return mse_at[entry_of(cycle)];
    endfunction

    // First slot 0 cycle at or after a cycle, from the latest adc_valid
    function longint slot0_from(longint cycle);
      longint offset = (cycle - adc_cycle - 1) % FRAME_CYCLES;
      if (offset < 0) offset += FRAME_CYCLES;
      return offset == 0 ? cycle : cycle + FRAME_CYCLES - offset;
    endfunction

    // Slot 0 of a frame that starts at least some cycles from now
    function longint frame_after(int cycles);
      return slot0_from(env.cycle() + longint'(cycles));
    endfunction

    function void clear_steps();
      pi_cycles.delete();
      pi_from.delete();
      pi_to.delete();
    endfunction
  endclass

  function automatic meet_ports start_ports(amq_t1l_env env);
    meet_ports ports = new(env);
    ports.start();
    return ports;
  endfunction

  // Transfers placed in a setup cycle
  //
  // A transfer called too late for its cycle is an error, because the outcome under test
  // depends on the exact cycle.
  task automatic placed(amq_t1l_env env, longint setup, bit is_write,
                        logic [APB_ADDR_W-1:0] address, logic [31:0] data,
                        output logic [31:0] rdata, output logic err);
    if (env.cycle() > setup)
      env.error(
          $sformatf(
          "transfer to 0x%03h placed in cycle %0d, called in cycle %0d", address, setup, env.cycle()
          ));
    env.apb.start_cycle = setup;
    env.apb.transfer(is_write, address, data, 4'hF, rdata, err);
    if (env.apb.setup_cycle != setup)
      env.error($sformatf(
                "transfer to 0x%03h set up in cycle %0d, placed in %0d",
                address,
                env.apb.setup_cycle,
                setup
                ));
  endtask

  task automatic placed_write(amq_t1l_env env, longint setup, logic [APB_ADDR_W-1:0] address,
                              logic [31:0] data);
    logic [31:0] unused_data;
    logic err;
    placed(env, setup, 1'b1, address, data, unused_data, err);
    if (err !== 1'b0) env.error($sformatf("write of 0x%03h: PSLVERR %b", address, err));
  endtask

  task automatic placed_read(amq_t1l_env env, longint setup, logic [APB_ADDR_W-1:0] address,
                             output logic [31:0] data);
    logic err;
    placed(env, setup, 1'b0, address, '0, data, err);
    if (err !== 1'b0) env.error($sformatf("read of 0x%03h: PSLVERR %b", address, err));
  endtask

  // Capture whose access phase is in a given cycle
  task automatic capture_at(amq_t1l_env env, longint access);
    placed_write(env, access - 1, REG_SHADOW_CTRL, 32'h1);
  endtask

  // Read shadow values through TAP_INDEX and TAP_DATA, back to back
  task automatic read_shadow(amq_t1l_env env, int indices[$], output int values[$]);
    logic [31:0] data;
    values.delete();
    foreach (indices[k]) begin
      env.write_ok(REG_TAP_INDEX, 32'(indices[k]));
      env.read_ok(REG_TAP_DATA, data);
      values.push_back(int'(data));
    end
  endtask

  task automatic tap_write(amq_t1l_env env, longint setup, int index, logic [15:0] value,
                           output logic err);
    logic [31:0] unused_data;
    placed(env, setup, 1'b1, REG_TAP_WRITE, {9'd0, 7'(index), value}, unused_data, err);
  endtask

  function automatic string tap_name(int index);
    if (index < TAP_FFE_BASE) return $sformatf("EC tap %0d", index);
    if (index < TAP_DFE_BASE) return $sformatf("FFE tap %0d", index - TAP_FFE_BASE);
    if (index < TAP_EC_TAIL) return $sformatf("DFE tap %0d", index - TAP_DFE_BASE + 1);
    if (index == TAP_EC_TAIL) return "EC tail gain";
    if (index == TAP_DFE_TAIL) return "DFE tail gain";
    if (index == TAP_LEVEL) return "level";
    return "MSE";
  endfunction

  // Indices of the FFE and DFE taps, the far-end tail gain and the level
  function automatic void equalizer_indices(output int indices[$]);
    indices.delete();
    for (int index = TAP_FFE_BASE; index < TAP_EC_TAIL; index++) indices.push_back(index);
    indices.push_back(TAP_DFE_TAIL);
    indices.push_back(TAP_LEVEL);
  endfunction

  // Value of a preset row at a tap index, at a scale of 1
  function automatic int preset_value(int cable_class, int index);
    amq_t1l_preset_pkg::preset_t row = amq_t1l_preset_pkg::PRESETS[cable_class];
    if (index >= TAP_FFE_BASE && index < TAP_DFE_BASE)
      return int'($signed(row.ffe[index-TAP_FFE_BASE]));
    if (index >= TAP_DFE_BASE && index < TAP_EC_TAIL)
      return int'($signed(row.dfe[index-TAP_DFE_BASE]));
    if (index == TAP_LEVEL) return int'(row.level);
    return 0;
  endfunction

  // Slot of the frame in which an update of a coefficient lands at the end of the cycle
  //
  // The FFE writes tap pair k (taps k and k + 8) in slot 7 - k, the echo canceller its
  // tap group s (taps 8s to 8s + 7) in slot s and its tail gain in slot 1, and the
  // decision unit its taps, tail gain and level in slot 7.
  function automatic int update_slot(int index);
    if (index < TAP_FFE_BASE) return index / EC_LANES;
    if (index < TAP_DFE_BASE) return SLOT_LAST - (index - TAP_FFE_BASE) % EC_LANES;
    if (index == TAP_EC_TAIL) return 1;
    return SLOT_LAST;
  endfunction

  // Step shifts fast enough to move every readback, in the gear of a state
  task automatic fast_steps(amq_t1l_env env, bit tracking);
    logic [31:0] data;
    int shift = tracking ? 8 : 0;
    env.read_ok(REG_MU_FFE, data);
    env.write_ok(REG_MU_FFE,
                 (data & ~(32'h1F << shift)) | (32'(tracking ? 0 : MU_FAST_FFE) << shift));
    env.read_ok(REG_MU_DFE, data);
    env.write_ok(REG_MU_DFE, (data & ~(32'h1F << shift)) | (32'(MU_FAST_DFE) << shift));
    env.read_ok(REG_MU_LEVEL, data);
    env.write_ok(REG_MU_LEVEL, (data & ~(32'h1F << shift)) | (32'(MU_FAST_DFE) << shift));
    env.read_ok(REG_MU_EC, data);
    env.write_ok(REG_MU_EC, (data & ~32'h1F) | 32'(MU_FAST_EC));
    env.read_ok(REG_MU_TAIL, data);
    env.write_ok(REG_MU_TAIL,
                 (data & ~(32'h1F << (shift + 8))) | (32'(MU_FAST_TAIL) << (shift + 8)));
  endtask

  // Poll STATUS in slot 2 of every frame until a state, or give up
  task automatic poll_state(amq_t1l_env env, meet_ports ports, state_e wanted, int frames,
                            output longint frame, output logic [31:0] status);
    frame = -1;
    for (int k = 0; k < frames; k++) begin
      longint start = ports.frame_after(2);
      placed_read(env, start + 2, REG_STATUS, status);
      if (status[2:0] == wanted) begin
        frame = start;
        return;
      end
    end
  endtask

  // Capture against update, one coefficient at a time
  //
  // The update of the coefficient lands at the end of cycle u. Capture B follows the
  // previous frame's update, capture C has its access phase in cycle u (kind 0) or in
  // u + 1 (kind 1), and capture A follows the update, so C must read as B in kind 0 and as
  // A in kind 1. The MSE is also compared with the mse port of C's access cycle.
  task automatic capture_trial(amq_t1l_env env, meet_ports ports, int index, longint u, bit kind,
                               output bit visible);
    string name = tap_name(index);
    longint meet_cycle = u + longint'(kind);
    logic [31:0] data;
    int earlier;
    int meeting;
    int later;
    int port;

    // Capture before, in and after the update
    placed_write(env, u - 9, REG_TAP_INDEX, 32'(index));
    capture_at(env, u - 6);
    placed_read(env, u - 5, REG_TAP_DATA, data);
    earlier = int'(data);
    capture_at(env, meet_cycle);
    placed_read(env, meet_cycle + 1, REG_TAP_DATA, data);
    meeting = int'(data);
    capture_at(env, meet_cycle + 4);
    placed_read(env, meet_cycle + 5, REG_TAP_DATA, data);
    later = int'(data);
    port = ports.mse(meet_cycle);

    // Compare
    visible = later != earlier;
    if (kind == 0 && meeting != earlier)
      env.error($sformatf(
                "%s captured in its update cycle reads %0d, before the update %0d, after %0d",
                name,
                meeting,
                earlier,
                later
                ));
    if (kind == 1 && meeting != later)
      env.error($sformatf(
                "%s captured the cycle after its update reads %0d, before %0d, after %0d",
                name,
                meeting,
                earlier,
                later
                ));
    if (index == TAP_MSE && port != meeting)
      env.error($sformatf(
                "MSE captured as %0d, the mse port held %0d in the capture cycle", meeting, port));
  endtask

  // Slot in which the mse port changes at the end of the cycle, over some frames
  task automatic mse_change_slot(amq_t1l_env env, meet_ports ports, output int slot);
    int count[FRAME_CYCLES];
    longint first = ports.frame_after(1);
    int best = 0;
    env.wait_cycles(int'(first - env.cycle()) + MSE_WATCH_FRAMES * FRAME_CYCLES + 1);
    foreach (count[s]) count[s] = 0;
    for (longint cycle = first; cycle < first + MSE_WATCH_FRAMES * FRAME_CYCLES; cycle++)
      if (ports.mse(cycle) != ports.mse(cycle + 1)) count[int'(cycle-first)%FRAME_CYCLES]++;
    foreach (count[s]) if (count[s] > count[best]) best = s;
    env.note($sformatf(
             "mse port changes at the end of slot %0d in %0d of %0d frames",
             best,
             count[best],
             MSE_WATCH_FRAMES
             ));
    if (count[best] == 0) env.error("the mse port did not change");
    slot = best;
  endtask

  // Trials over a list of coefficients in both kinds, until each has shown a moving update
  //
  // A trial whose coefficient did not move shows nothing, so it is repeated for a few
  // rounds. Every coefficient of a required group must have moved in both kinds.
  task automatic capture_trials(amq_t1l_env env, meet_ports ports, int indices[$], int mse_slot,
                                string group, bit required);
    bit [1:0] shown[int];
    int count[2] = '{0, 0};
    string missing = "";
    foreach (indices[k]) begin
      int index = indices[k];
      shown[index] = 2'b00;
    end
    for (int round = 0; round < CAPTURE_ROUNDS; round++) begin
      for (int kind = 0; kind < 2; kind++) begin
        foreach (indices[k]) begin
          int index = indices[k];
          int slot = index == TAP_MSE ? mse_slot : update_slot(index);
          longint u;
          bit visible;
          if (shown[index][kind]) continue;
          u = ports.frame_after(12) + longint'(slot);
          capture_trial(env, ports, index, u, kind[0], visible);
          if (visible) begin
            shown[index][kind] = 1'b1;
            count[kind]++;
          end
        end
      end
    end
    foreach (indices[k]) begin
      int index = indices[k];
      if (shown[index] != 2'b11) missing = {missing, " ", tap_name(index)};
    end
    env.note($sformatf(
             "%s: %0d shown in the update cycle, %0d in the cycle after, not moving:%s",
             group,
             count[0],
             count[1],
             missing == "" ? " none" : missing
             ));
    if (count[0] == 0 || count[1] == 0 || (required && missing != ""))
      env.error($sformatf("%s: updates too small to show the capture against them", group));
  endtask

  // Capture against update in TRAIN and in SLAVE ECHO
  task automatic capture_train(amq_t1l_env env);
    corner_watch watch;
    meet_ports ports;
    logic [31:0] status;
    longint frame;
    int mse_slot;
    int ffe[$];
    int dfe[$];
    int others[$];
    int echo[$];
    bit seen;
    start_slave(env, "100m", LEVEL_2V4, 0.0, 1, watch);
    ports = start_ports(env);
    env.write_ok(REG_LOCK_DWELL, DWELL_MAX);
    env.write_ok(REG_EC_DWELL, DWELL_MAX);
    fast_steps(env, 0);
    wait_polled(env, watch, ST_TRAIN, AGC_WAIT_SYMBOLS, seen);
    if (!seen) begin
      env.error("no TRAIN");
      return;
    end
    watch.paused = 1;
    env.wait_symbols(TRAIN_SETTLE_FRAMES);
    mse_change_slot(env, ports, mse_slot);

    // Every coefficient that updates in TRAIN
    for (int j = 0; j < FFE_TAPS; j++) if (j != FFE_CURSOR) ffe.push_back(TAP_FFE_BASE + j);
    for (int k = 0; k < DFE_TAPS; k++) dfe.push_back(TAP_DFE_BASE + k);
    others = '{TAP_LEVEL, TAP_MSE};
    capture_trials(env, ports, ffe, mse_slot, "FFE taps in TRAIN", 0);
    capture_trials(env, ports, dfe, mse_slot, "DFE taps in TRAIN", 0);
    capture_trials(env, ports, others, mse_slot, "level and MSE in TRAIN", 1);
    capture_trials(env, ports, '{TAP_DFE_TAIL}, mse_slot, "far-end tail gain in TRAIN", 0);
    placed_read(env, ports.frame_after(2), REG_STATUS, status);
    if (status[2:0] != ST_TRAIN)
      env.error($sformatf("state %0d after the TRAIN trials", status[2:0]));

    // The echo canceller's direct gear in SLAVE ECHO, one tap per group and the tail gain
    env.plant().local_on();
    poll_state(env, ports, ST_ECHO, STATE_WAIT_FRAMES, frame, status);
    if (frame < 0) begin
      env.error($sformatf("state %0d, no ECHO after the transmitter started", status[2:0]));
      return;
    end
    env.wait_symbols(TRAIN_SETTLE_FRAMES);
    for (int s = 0; s < FRAME_CYCLES; s++) echo.push_back(EC_LANES * s + (s * 3) % EC_LANES);
    echo.push_back(TAP_EC_TAIL);
    capture_trials(env, ports, echo, mse_slot, "echo canceller in ECHO", 0);
  endtask

  // Capture against update in TRACK, on the strobe of one frame in DECIM
  //
  // The strobe frame is found from the level, which moves only on a strobe. Each trial
  // reads a group of coefficients in three captures, B between strobes, C in the update
  // cycle (kind 0) or the cycle after (kind 1), and A before the next strobe.
  task automatic capture_track(amq_t1l_env env);
    corner_watch watch;
    meet_ports ports;
    logic [31:0] level;
    logic [31:0] previous;
    logic [31:0] decim_word;
    longint strobe_frame = -1;
    longint period;
    int dfe_group[$];
    int ffe_group[$];
    int order[$];
    longint ffe_last_frame = -1;
    int ffe_last_position = 0;
    int dfe_visible[2] = '{0, 0};
    int ffe_visible[2] = '{0, 0};
    bit ok;
    start_slave(env, "100m", LEVEL_2V4, 0.0, 0, watch);
    ports = start_ports(env);
    bring_up(env, watch, 0, ok);
    if (!ok) return;
    watch.paused = 1;
    env.write_ok(REG_ALARM_DWELL, DWELL_MAX);
    fast_steps(env, 1);
    env.read_ok(REG_DECIM, decim_word);
    period = longint'(decim_word[7:0]) * FRAME_CYCLES;
    env.note($sformatf("TRACK, DECIM %0d", decim_word[7:0]));

    // Find a strobe frame from a change of the level read in slot 3
    placed_read(env, ports.frame_after(4) + 3, REG_LEVEL, previous);
    for (int k = 0; k < STROBE_SEARCH_FRAMES && strobe_frame < 0; k++) begin
      longint start = ports.frame_after(4);
      placed_read(env, start + 3, REG_LEVEL, level);
      if (level != previous) strobe_frame = start - FRAME_CYCLES;
      previous = level;
    end
    if (strobe_frame < 0) begin
      env.error($sformatf("the level did not move in %0d frames of TRACK", STROBE_SEARCH_FRAMES));
      return;
    end

    for (int k = 0; k < DFE_TAPS; k++) dfe_group.push_back(TAP_DFE_BASE + k);
    dfe_group.push_back(TAP_DFE_TAIL);
    dfe_group.push_back(TAP_LEVEL);
    for (int j = 0; j < FFE_TAPS; j++) begin
      if (j == FFE_CURSOR) continue;
      ffe_group.push_back(TAP_FFE_BASE + j);
      order.push_back(j);
    end

    // Trials on strobes far enough apart that the reads of one trial end before the next
    for (int trial = 0; trial < TRACK_TRIALS; trial++) begin
      int group[$];
      int earlier[$];
      int meeting[$];
      int later[$];
      int changed[$];
      bit kind = trial[1];
      bit ffe_trial = trial[0];
      bit conclusive = 1;
      longint frame;
      longint meet_cycle;
      int slot = SLOT_LAST;
      int ffe_next = -1;

      // The next strobe frame with room for the first group before it
      frame = strobe_frame;
      while (frame - 4 * period / 5 < env.cycle() + 8) frame += period;

      // The FFE tap of this strobe, from the last one seen and the strobes since
      if (ffe_trial && ffe_last_frame >= 0) begin
        longint steps = (frame - ffe_last_frame) / period;
        int position = int'((longint'(ffe_last_position) + steps) % longint'(FFE_ORDER));
        ffe_next = order[position];
        slot = update_slot(TAP_FFE_BASE + ffe_next);
      end
      if (ffe_trial && ffe_next < 0) kind = 1;
      group = ffe_trial ? ffe_group : dfe_group;
      meet_cycle = frame + longint'(slot) + longint'(kind);

      capture_at(env, frame - 4 * period / 5);
      read_shadow(env, group, earlier);
      capture_at(env, meet_cycle);
      read_shadow(env, group, meeting);
      capture_at(env, frame + 4 * period / 5);
      read_shadow(env, group, later);
      foreach (group[k]) if (later[k] != earlier[k]) changed.push_back(group[k]);

      // One FFE tap per strobe, taken in turn
      if (ffe_trial && changed.size() > 1)
        env.error($sformatf("%0d FFE taps changed at one strobe in TRACK", changed.size()));
      if (ffe_trial && changed.size() == 1) begin
        foreach (order[k]) if (TAP_FFE_BASE + order[k] == changed[0]) ffe_last_position = k;
        ffe_last_frame = frame;
        if (ffe_next >= 0 && changed[0] != TAP_FFE_BASE + ffe_next) begin
          string name = tap_name(changed[0]);
          conclusive = 0;
          env.note(
              $sformatf(
              "%s moved where FFE tap %0d was expected, the trial shows nothing", name, ffe_next));
        end
      end

      // C reads as B in kind 0 and as A in kind 1
      foreach (group[k]) begin
        string name = tap_name(group[k]);
        if (!conclusive) break;
        if (kind == 0 && meeting[k] != earlier[k])
          env.error($sformatf(
                    "TRACK: %s captured in its update cycle reads %0d, before %0d, after %0d",
                    name,
                    meeting[k],
                    earlier[k],
                    later[k]
                    ));
        if (kind == 1 && meeting[k] != later[k])
          env.error($sformatf(
                    "TRACK: %s captured the cycle after its update reads %0d, before %0d, after %0d",
                    name,
                    meeting[k],
                    earlier[k],
                    later[k]
                    ));
      end
      if (conclusive && changed.size() > 0) begin
        if (ffe_trial) ffe_visible[kind]++;
        else dfe_visible[kind]++;
      end
      env.note($sformatf(
               "%s trial, kind %0d, capture in slot %0d: %0d of %0d values moved",
               ffe_trial ? "FFE" : "DFE",
               kind,
               slot,
               changed.size(),
               group.size()
               ));
      strobe_frame = frame;
    end
    env.note($sformatf(
             "moving updates shown: DFE %0d and %0d, FFE %0d and %0d (update cycle, cycle after)",
             dfe_visible[0],
             dfe_visible[1],
             ffe_visible[0],
             ffe_visible[1]
             ));
    if (dfe_visible[0] == 0 || dfe_visible[1] == 0 || ffe_visible[0] == 0 || ffe_visible[1] == 0)
      env.error("updates too small to show the capture against them in TRACK");
  endtask

  // SLAVE plant and port record without the state polls of the corner tests
  task automatic quiet_slave(amq_t1l_env env, output meet_ports ports);
    env.new_plant(PLANT_SLAVE, "t1l_cable_100m", "t1l_echo_hybrid");
    set_levels(env.plant(), LEVEL_2V4);
    ports = start_ports(env);
    env.note("SLAVE, 100m, far end 2.4 Vpp, standard echo, local transmitter off");
    env.reset();
  endtask

  // Poll STATUS in slot 2 of every frame until TRAIN is entered anew
  task automatic wait_train_entry(amq_t1l_env env, meet_ports ports, output longint entry,
                                  output int cable_class);
    logic [31:0] status;
    longint frame;
    entry = -1;
    cable_class = -1;
    poll_state(env, ports, ST_AGC, STATE_WAIT_FRAMES, frame, status);
    if (frame < 0) begin
      env.error($sformatf("state %0d, no AGC", status[2:0]));
      return;
    end
    poll_state(env, ports, ST_TRAIN, STATE_WAIT_FRAMES, frame, status);
    if (frame < 0) begin
      env.error($sformatf("state %0d, no TRAIN after AGC", status[2:0]));
      return;
    end
    entry = frame;
    cable_class = int'(status[17:16]);
    env.note($sformatf("TRAIN from cycle %0d, class %0d", entry, cable_class));
  endtask

  // Poll STATUS in slot 2 of every frame until the class changes, which is a preset retry
  task automatic wait_retry(amq_t1l_env env, meet_ports ports, int cable_class,
                            output longint retry);
    logic [31:0] status;
    retry = -1;
    for (int k = 0; k < STATE_WAIT_FRAMES; k++) begin
      longint start = ports.frame_after(2);
      placed_read(env, start + 2, REG_STATUS, status);
      if (status[2:0] != ST_TRAIN) begin
        env.error($sformatf("state %0d before the first retry", status[2:0]));
        return;
      end
      if (int'(status[17:16]) != cable_class) begin
        retry = start;
        return;
      end
    end
    env.error("no preset retry");
  endtask

  // The class is the expected one in slot 2 of the frame before a retry, and the next one
  // in slot 2 of the retry frame
  task automatic check_retry_frame(amq_t1l_env env, longint frame, int old_class, output bit ok);
    logic [31:0] before_status;
    logic [31:0] retry_status;
    placed_read(env, frame - FRAME_CYCLES + 2, REG_STATUS, before_status);
    placed_read(env, frame + 2, REG_STATUS, retry_status);
    ok = before_status[2:0] == ST_TRAIN && retry_status[2:0] == ST_TRAIN &&
        int'(before_status[17:16]) == old_class &&
        int'(retry_status[17:16]) == (old_class + 1) % CLASSES;
    if (!ok)
      env.error($sformatf(
                "retry frame at cycle %0d: state %0d class %0d before it, state %0d class %0d in it",
                frame,
                before_status[2:0],
                before_status[17:16],
                retry_status[2:0],
                retry_status[17:16]
                ));
  endtask

  // Start SLAVE TRAIN with short preset retries and no way to TRACK
  //
  // TRAIN_TIMEOUT also bounds the AGC, so it is shortened only once TRAIN has begun. Each
  // later retry follows the one before at the spacing of the first from the entry.
  task automatic start_retries(amq_t1l_env env, meet_ports ports, output longint first_retry,
                               output longint period, output int cable_class);
    longint entry;
    first_retry = -1;
    env.write_ok(REG_LOCK_DWELL, DWELL_MAX);
    wait_train_entry(env, ports, entry, cable_class);
    if (entry < 0) return;
    env.write_ok(REG_TRAIN_TIMEOUT, 32'(RETRY_TIMEOUT));
    wait_retry(env, ports, cable_class, first_retry);
    if (first_retry < 0) return;
    period = first_retry - entry;
    cable_class = (cable_class + 1) % CLASSES;
    env.note(
        $sformatf(
        "first retry %0d frames after TRAIN began, class %0d", period / FRAME_CYCLES, cable_class));
  endtask

  // Shadow values of the equalizer that differ from a preset row
  function automatic int row_differences(int cable_class, int indices[$], int values[$],
                                         output string listed);
    int count = 0;
    listed = "";
    foreach (indices[k]) begin
      int expected = preset_value(cable_class, indices[k]);
      if (values[k] == expected) continue;
      count++;
      if (count <= 4)
        listed = {
          listed, $sformatf(" %s %0d (row %0d)", tap_name(indices[k]), values[k], expected)
        };
    end
    return count;
  endfunction

  // A preset retry against the update strobe of its frame
  //
  // Before the retry the equalizer has moved off the last row. Four frames after it every
  // coefficient must still hold the new row, because the load dropped the update of its
  // own frame and every update in flight. Later the updates resume.
  task automatic load_against_strobe(amq_t1l_env env, longint frame, int old_class);
    int indices[$];
    int values[$];
    string listed;
    int count;
    int new_class = (old_class + 1) % CLASSES;
    bit ok;
    equalizer_indices(indices);
    capture_at(env, frame - BEFORE_LOAD_FRAMES * FRAME_CYCLES + 1);
    read_shadow(env, indices, values);
    count = row_differences(old_class, indices, values, listed);
    if (count == 0) env.error("no update moved the equalizer off its row before the retry");
    check_retry_frame(env, frame, old_class, ok);
    if (!ok) return;

    capture_at(env, frame + LOAD_QUIET_FRAMES * FRAME_CYCLES);
    read_shadow(env, indices, values);
    count = row_differences(new_class, indices, values, listed);
    if (count != 0)
      env.error($sformatf(
                "%0d values off the row of class %0d in slot 0 of the fourth frame after the load:%s",
                count,
                new_class,
                listed
                ));

    capture_at(env, frame + RESUME_FRAMES * FRAME_CYCLES);
    read_shadow(env, indices, values);
    count = row_differences(new_class, indices, values, listed);
    env.note($sformatf(
             "retry to class %0d: row held through the load, %0d values moved %0d frames later",
             new_class,
             count,
             RESUME_FRAMES
             ));
    if (count == 0) env.error("the updates did not resume after the load");
  endtask

  // Preset load against the update strobe, on the retries of a SLAVE TRAIN
  task automatic preset_strobe(amq_t1l_env env);
    meet_ports ports;
    longint first_retry;
    longint period;
    int cable_class;
    quiet_slave(env, ports);
    fast_steps(env, 0);
    start_retries(env, ports, first_retry, period, cable_class);
    if (first_retry < 0) return;
    for (int retry = 1; retry < 3; retry++) begin
      load_against_strobe(env, first_retry + longint'(retry) * period, cable_class);
      cable_class = (cable_class + 1) % CLASSES;
    end
  endtask

  // Value that differs from a preset row and from zero
  function automatic logic [15:0] distinct_value(amq_t1l_env env, int cable_class, int index);
    logic [15:0] value;
    do
    value = 16'(env.rng.range(1, 16'h3FFF));
    while (int'(value) == preset_value(
        cable_class, index
    ));
    return value;
  endfunction

  // Whether a preset load sets a coefficient
  function automatic bit loaded_by_preset(int index);
    return (index >= TAP_FFE_BASE && index < TAP_EC_TAIL) || index == TAP_DFE_TAIL ||
        index == TAP_LEVEL;
  endfunction

  function automatic int shadow_of(int index, logic [15:0] value);
    return index == TAP_LEVEL ? int'(value) : int'($signed(value));
  endfunction

  // A tap write in the cycle of a preset load, and one two cycles later
  //
  // The load wins over the first write when it sets that coefficient, and the write still
  // completes without error. The second write lands after the load and stays.
  task automatic write_against_load(amq_t1l_env env, longint frame, int old_class, int first,
                                    int second);
    int new_class = (old_class + 1) % CLASSES;
    string first_name = tap_name(first);
    string second_name = tap_name(second);
    logic [15:0] first_value = distinct_value(env, new_class, first);
    logic [15:0] second_value = distinct_value(env, new_class, second);
    logic [31:0] readback;
    logic err;
    int values[$];
    int pair[$];
    int expected;
    logic [31:0] before_status;
    logic [31:0] retry_status;

    placed_read(env, frame - FRAME_CYCLES + 2, REG_STATUS, before_status);
    tap_write(env, frame - 1, first, first_value, err);
    if (err !== 1'b0)
      env.error($sformatf("%s written in the load cycle: PSLVERR %b", first_name, err));
    tap_write(env, frame + 1, second, second_value, err);
    if (err !== 1'b0)
      env.error($sformatf("%s written after the load: PSLVERR %b", second_name, err));
    placed_read(env, frame + 3, REG_STATUS, retry_status);
    if (int'(before_status[17:16]) != old_class || int'(retry_status[17:16]) != new_class) begin
      env.error($sformatf(
                "retry frame at cycle %0d: class %0d before it, %0d after it, expected %0d and %0d",
                frame,
                before_status[17:16],
                retry_status[17:16],
                old_class,
                new_class
                ));
      return;
    end

    pair.push_back(first);
    pair.push_back(second);
    capture_at(env, frame + 2 * FRAME_CYCLES);
    read_shadow(env, pair, values);
    expected = loaded_by_preset(first) ? preset_value(new_class, first) :
        shadow_of(first, first_value);
    if (values[0] != expected)
      env.error($sformatf(
                "%s written in the load cycle reads %0d, expected %0d (written %0d)",
                first_name,
                values[0],
                expected,
                shadow_of(
                    first, first_value
                )
                ));
    if (values[1] != shadow_of(second, second_value))
      env.error($sformatf(
                "%s written two cycles after the load reads %0d, written %0d",
                second_name,
                values[1],
                shadow_of(
                    second, second_value
                )
                ));
    env.read_ok(REG_TAP_WRITE, readback);
    if (readback !== {9'd0, 7'(second), second_value})
      env.error($sformatf("TAP_WRITE reads 0x%08h after the writes", readback));
    env.note($sformatf(
             "load of class %0d: %s written with it reads %0d, %s written after it reads %0d",
             new_class,
             first_name,
             values[0],
             second_name,
             values[1]
             ));
  endtask

  // Tap writes against preset loads, with CTRL.FREEZE set in TRAIN
  task automatic preset_tap_write(amq_t1l_env env);
    meet_ports ports;
    longint first_retry;
    longint period;
    longint entry;
    int cable_class;
    logic [31:0] ctrl;
    int first[4] = '{TAP_FFE_BASE + 5, TAP_LEVEL, TAP_DFE_BASE + 3, TAP_DFE_TAIL};
    int second[4] = '{TAP_DFE_BASE + 3, TAP_FFE_BASE + 5, TAP_LEVEL, TAP_EC_BASE + 10};
    quiet_slave(env, ports);
    env.read_ok(REG_CTRL, ctrl);
    start_retries(env, ports, first_retry, period, cable_class);
    if (first_retry < 0) return;
    env.write_ok(REG_CTRL, ctrl | CTRL_FREEZE);

    // Two retries of the first link
    for (int retry = 1; retry < 3; retry++) begin
      write_against_load(env, first_retry + longint'(retry) * period, cable_class, first[retry-1],
                         second[retry-1]);
      cable_class = (cable_class + 1) % CLASSES;
    end

    // A second link after a restart, for the remaining pairs and an echo tap
    env.write_ok(REG_TRAIN_TIMEOUT, 32'(AGC_WAIT_SYMBOLS));
    env.write_ok(REG_CTRL, ctrl | CTRL_RESTART);
    wait_train_entry(env, ports, entry, cable_class);
    if (entry < 0) return;
    env.write_ok(REG_CTRL, ctrl | CTRL_FREEZE);
    env.write_ok(REG_TRAIN_TIMEOUT, 32'(RETRY_TIMEOUT));
    for (int retry = 1; retry < 4; retry++) begin
      int pair = retry < 3 ? retry + 1 : 0;
      if (retry == 3) begin
        write_against_load(env, entry + longint'(retry) * period, cable_class, TAP_EC_BASE + 10,
                           TAP_FFE_BASE + 12);
      end else begin
        write_against_load(env, entry + longint'(retry) * period, cable_class, first[pair],
                           second[pair]);
      end
      cable_class = (cable_class + 1) % CLASSES;
    end
  endtask

  // W1C clear against a new event of the same bit
  //
  // With the level at 0 and every DFE tap at its most negative value, the decisions lock
  // to one sign and the slicer input clips on every decision, so SAT_DFE_OUT fires once per
  // frame in a fixed slot. The slot is found from the irq port after a clear.
  task automatic find_event_slot(amq_t1l_env env, meet_ports ports, output int slot);
    int found = 0;
    slot = -1;
    for (int attempt = 0; attempt < 4 * EVENT_TRIALS && found < 3; attempt++) begin
      longint frame = ports.frame_after(4);
      longint access = frame + longint'(env.rng.range(0, SLOT_LAST));
      longint rise = -1;
      int event_slot;
      placed_write(env, access - 1, REG_IRQ_STATUS, IRQ_MASK_SATURATION);
      env.wait_cycles(3 * FRAME_CYCLES);
      if (ports.irq(access + 2)) continue;
      for (longint cycle = access + 3; cycle < access + 2 * FRAME_CYCLES && rise < 0; cycle++)
      if (ports.irq(cycle) && !ports.irq(cycle - 1)) rise = cycle;
      if (rise < 0) begin
        env.error("irq stayed low after the SATURATION clear");
        return;
      end
      event_slot = int'((rise - 2 - frame) % FRAME_CYCLES);
      if (slot >= 0 && event_slot != slot)
        env.error($sformatf("saturation in slot %0d and in slot %0d", slot, event_slot));
      slot = event_slot;
      found++;
    end
    if (found < 3) env.error("no clear fell outside the saturation cycle");
    env.note($sformatf("saturation sets its bits at the end of slot %0d", slot));
  endtask

  task automatic expect_bit(amq_t1l_env env, longint setup, logic [APB_ADDR_W-1:0] address,
                            logic [31:0] mask, bit expected, string what);
    logic [31:0] data;
    placed_read(env, setup, address, data);
    if (((data & mask) != 0) != expected)
      env.error($sformatf(
                "%s: %s reads 0x%08h in cycle %0d, bit expected %b",
                what,
                address == REG_IRQ_STATUS ? "IRQ_STATUS" : "STICKY_FLAGS",
                data,
                setup,
                expected
                ));
  endtask

  task automatic w1c_event(amq_t1l_env env);
    meet_ports ports;
    logic [31:0] ctrl;
    logic [31:0] data;
    int slot;
    quiet_slave(env, ports);
    env.read_ok(REG_CTRL, ctrl);
    env.write_ok(REG_CTRL, ctrl & ~CTRL_ENABLE);
    for (int k = 0; k < DFE_TAPS; k++)
      env.write_ok(REG_TAP_WRITE, {9'd0, 7'(TAP_DFE_BASE + k), DFE_MOST_NEGATIVE});
    env.write_ok(REG_TAP_WRITE, {9'd0, 7'(TAP_FFE_BASE + FFE_CURSOR), FFE_UNITY});
    env.wait_symbols(SATURATION_SETTLE_SYMBOLS);
    env.read_ok(REG_STICKY_FLAGS, data);
    if ((data & STICKY_MASK_DFE_OUT) == 0) begin
      env.error($sformatf("STICKY_FLAGS 0x%08h, the slicer does not clip", data));
      return;
    end
    env.write_ok(REG_IRQ_ENABLE, IRQ_MASK_SATURATION);
    find_event_slot(env, ports, slot);
    if (slot < 0) return;

    // Clears around the event cycle E, each followed by reads that show the outcome
    //
    // A clear in E itself comes after a clear of the other register two cycles before, so
    // that the other register shows that the event did happen in E.
    for (int trial = 0; trial < EVENT_TRIALS; trial++) begin
      longint event_cycle = ports.frame_after(6) + longint'(slot);
      logic [1:0] irq_pair;
      case (trial % EVENT_KINDS)
        0: begin
          placed_write(env, event_cycle - 2, REG_IRQ_STATUS, IRQ_MASK_SATURATION);
          expect_bit(env, event_cycle, REG_IRQ_STATUS, IRQ_MASK_SATURATION, 0,
                     "cleared the cycle before the event");
          expect_bit(env, event_cycle + 2, REG_IRQ_STATUS, IRQ_MASK_SATURATION, 1,
                     "set again by the event");
          irq_pair = {ports.irq(event_cycle + 1), ports.irq(event_cycle + 2)};
          if (irq_pair != 2'b01)
            env.error($sformatf("irq %b in the two cycles after the event, expected 01", irq_pair));
        end
        1: begin
          placed_write(env, event_cycle - 2, REG_STICKY_FLAGS, STICKY_MASK_DFE_OUT);
          expect_bit(env, event_cycle, REG_STICKY_FLAGS, STICKY_MASK_DFE_OUT, 0,
                     "cleared the cycle before the event");
          expect_bit(env, event_cycle + 2, REG_STICKY_FLAGS, STICKY_MASK_DFE_OUT, 1,
                     "set again by the event");
        end
        2: begin
          placed_write(env, event_cycle - 3, REG_STICKY_FLAGS, STICKY_MASK_DFE_OUT);
          placed_write(env, event_cycle - 1, REG_IRQ_STATUS, IRQ_MASK_SATURATION);
          expect_bit(env, event_cycle + 1, REG_STICKY_FLAGS, STICKY_MASK_DFE_OUT, 1,
                     "an event in the cycle of the IRQ_STATUS clear");
          expect_bit(env, event_cycle + 3, REG_IRQ_STATUS, IRQ_MASK_SATURATION, 1,
                     "IRQ_STATUS cleared in the event cycle");
          for (longint cycle = event_cycle + 1; cycle <= event_cycle + 3; cycle++)
          if (!ports.irq(cycle))
            env.error($sformatf("irq low in cycle %0d, the bit stays set", cycle));
        end
        3: begin
          placed_write(env, event_cycle - 3, REG_IRQ_STATUS, IRQ_MASK_SATURATION);
          placed_write(env, event_cycle - 1, REG_STICKY_FLAGS, STICKY_MASK_DFE_OUT);
          expect_bit(env, event_cycle + 1, REG_IRQ_STATUS, IRQ_MASK_SATURATION, 1,
                     "an event in the cycle of the STICKY_FLAGS clear");
          expect_bit(env, event_cycle + 3, REG_STICKY_FLAGS, STICKY_MASK_DFE_OUT, 1,
                     "STICKY_FLAGS cleared in the event cycle");
        end
        4: begin
          placed_write(env, event_cycle, REG_IRQ_STATUS, IRQ_MASK_SATURATION);
          expect_bit(env, event_cycle + 2, REG_IRQ_STATUS, IRQ_MASK_SATURATION, 0,
                     "cleared the cycle after the event");
        end
        default: begin
          placed_write(env, event_cycle, REG_STICKY_FLAGS, STICKY_MASK_DFE_OUT);
          expect_bit(env, event_cycle + 2, REG_STICKY_FLAGS, STICKY_MASK_DFE_OUT, 0,
                     "cleared the cycle after the event");
        end
      endcase
    end
    env.note($sformatf("%0d clears placed around the saturation cycle", EVENT_TRIALS));
  endtask

  // Restart written together with other CTRL bits
  //
  // From TRACK, a restart with ENABLE, AGC_EN and TAIL_EN cleared must put the sequencer in
  // IDLE from the cycle after its access phase and keep it there with the far end present.
  // Enabled again, the startup runs at the held gain code. A later restart with ROLE set
  // starts a MASTER link, which waits in IDLE for the transmitter and then enters ECHO.
  task automatic restart_ctrl(amq_t1l_env env);
    corner_watch watch;
    meet_ports ports;
    logic [31:0] ctrl;
    logic [31:0] status;
    logic [31:0] data;
    logic [31:0] gain_phase;
    logic [31:0] written;
    longint access;
    longint frame;
    logic [3:0] edges;
    bit ok;
    start_slave(env, "100m", LEVEL_2V4, 0.0, 1, watch);
    ports = start_ports(env);
    bring_up(env, watch, 0, ok);
    if (!ok) return;
    watch.paused = 1;
    env.wait_symbols(1);
    env.read_ok(REG_CTRL, ctrl);

    // A role written outside IDLE waits for the next exit from IDLE
    env.write_ok(REG_CTRL, ctrl | CTRL_ROLE_MASTER);
    env.wait_symbols(64);
    env.read_ok(REG_STATUS, status);
    if (status[2:0] != ST_TRACK || status[STATUS_ROLE] !== 1'b0)
      env.error(
          $sformatf(
          "state %0d, role %b after CTRL.ROLE was set in TRACK", status[2:0], status[STATUS_ROLE]));
    env.write_ok(REG_CTRL, ctrl);

    // Restart with the link disabled and two loops off
    written = ctrl & ~(CTRL_ENABLE | CTRL_AGC_EN | CTRL_TAIL_EN);
    env.read_ok(REG_GAIN_PHASE, gain_phase);
    placed_write(env, ports.frame_after(4) + 3, REG_CTRL, written | CTRL_RESTART);
    access = env.apb.access_cycle;
    placed_read(env, access + 1, REG_STATUS, status);
    if (status[2:0] != ST_IDLE || status[STATUS_LOCK] !== 1'b0 || status[STATUS_RX_READY] !== 1'b0)
      env.error($sformatf("STATUS 0x%08h in the cycle after the restart", status));
    edges = {
      ports.lock(access), ports.lock(access + 1), ports.ready(access), ports.ready(access + 1)
    };
    if (edges != 4'b1010)
      env.error($sformatf(
                "lock %b %b, rx_ready %b %b in the access cycle of the restart and the next",
                edges[3],
                edges[2],
                edges[1],
                edges[0]
                ));
    env.read_ok(REG_CTRL, data);
    if (data !== written) env.error($sformatf("CTRL reads 0x%08h, written 0x%08h", data, written));

    // Held in IDLE for longer than a signal detect window, with the far end present
    for (int k = 0; k < IDLE_HOLD_SYMBOLS / STATE_POLL; k++) begin
      env.wait_symbols(STATE_POLL);
      env.read_ok(REG_STATUS, status);
      if (status[2:0] != ST_IDLE) begin
        env.error($sformatf("state %0d with CTRL.ENABLE cleared by the restart", status[2:0]));
        break;
      end
    end
    if (status[STATUS_SIGNAL_DETECT] !== 1'b1) env.error("no signal detect while held in IDLE");

    // Enabled again, the startup keeps the gain code that the restart found
    env.write_ok(REG_CTRL, written | CTRL_ENABLE);
    wait_state(env, ST_TRAIN, AGC_WAIT_SYMBOLS, status);
    env.read_ok(REG_GAIN_PHASE, data);
    if (status[2:0] != ST_TRAIN)
      env.error($sformatf("state %0d, no TRAIN with AGC_EN cleared", status[2:0]));
    if (data[4:0] !== gain_phase[4:0])
      env.error(
          $sformatf(
          "pga %0d in TRAIN, %0d at the restart with AGC_EN cleared", data[4:0], gain_phase[4:0]));

    // Restart into the MASTER role
    placed_write(env, ports.frame_after(4) + 5, REG_CTRL, ctrl | CTRL_ROLE_MASTER | CTRL_RESTART);
    access = env.apb.access_cycle;
    placed_read(env, access + 1, REG_STATUS, status);
    if (status[2:0] != ST_IDLE)
      env.error($sformatf("state %0d in the cycle after the restart", status[2:0]));
    for (int k = 0; k < IDLE_HOLD_SYMBOLS / STATE_POLL; k++) begin
      env.wait_symbols(STATE_POLL);
      env.read_ok(REG_STATUS, status);
      if (status[2:0] != ST_IDLE) begin
        env.error($sformatf(
                  "state %0d after a restart into the MASTER role, transmitter off", status[2:0]));
        break;
      end
    end
    if (env.dut.pi_code !== 7'(MASTER_PHASE_DEFAULT))
      env.error(
          $sformatf(
          "pi_code %0d in MASTER IDLE, MASTER_PHASE %0d", env.dut.pi_code, MASTER_PHASE_DEFAULT));
    env.plant().local_on();
    poll_state(env, ports, ST_ECHO, STATE_WAIT_FRAMES, frame, status);
    if (frame < 0 || status[STATUS_ROLE] !== 1'b1)
      env.error($sformatf("STATUS 0x%08h after the transmitter started in the MASTER role", status
                ));
    else env.note("restart into the MASTER role: IDLE, then ECHO once the transmitter started");
  endtask

  // Record of the MASTER_PHASE writes by landing cycle
  class phase_writes;
    longint cycles[$];
    int values[$];

    function new(int reset_value);
      cycles.push_back(-1);
      values.push_back(reset_value);
    endfunction

    // Value held in a cycle, where a write lands at the end of its access phase
    function int held(longint cycle);
      int value = values[0];
      foreach (cycles[k]) if (cycles[k] < cycle) value = values[k];
      return value;
    endfunction
  endclass

  task automatic write_phase(amq_t1l_env env, phase_writes writes, longint setup, int value);
    if (setup < 0) env.write_ok(REG_MASTER_PHASE, 32'(value));
    else placed_write(env, setup, REG_MASTER_PHASE, 32'(value));
    writes.cycles.push_back(env.apb.access_cycle);
    writes.values.push_back(value);
  endtask

  // Check that every recorded step moves one code toward the value held in its cycle, never
  // across the wrap, and at least a dwell (or a frame without one) after the step before
  function automatic int check_steps(amq_t1l_env env, meet_ports ports, phase_writes writes,
                                     int dwell_frames);
    int faults = 0;
    foreach (ports.pi_cycles[k]) begin
      longint step_cycle = ports.pi_cycles[k] - 1;
      int from = ports.pi_from[k];
      int to = ports.pi_to[k];
      int target = writes.held(step_cycle);
      int wanted = target > from ? from + 1 : from - 1;
      string fault = "";
      if (to != wanted || target == from)
        fault = $sformatf("MASTER_PHASE %0d held in that cycle", target);
      if (k > 0 && ports.pi_cycles[k] - ports.pi_cycles[k-1] < longint'(dwell_frames) * FRAME_CYCLES)
        fault = {
          fault,
          $sformatf(" %0d cycles after the last step", ports.pi_cycles[k] - ports.pi_cycles[k-1])
        };
      if (fault != "") begin
        faults++;
        if (faults <= 4)
          env.error($sformatf(
                    "pi_code stepped from %0d to %0d at the end of cycle %0d: %s",
                    from,
                    to,
                    step_cycle,
                    fault
                    ));
      end
    end
    return faults;
  endfunction

  task automatic wait_phase(amq_t1l_env env, int code, int frames, output bit reached);
    reached = 0;
    for (int k = 0; k < frames && !reached; k++) begin
      env.wait_symbols(1);
      reached = env.dut.pi_code === 7'(code);
    end
    if (!reached) env.error($sformatf("pi_code %0d, did not reach %0d", env.dut.pi_code, code));
  endtask

  // Predicted cycle of the next step, placed so that a write lands at its edge
  function automatic longint next_step(meet_ports ports, int dwell_frames);
    return ports.pi_cycles[$] + longint'(dwell_frames + 1) * FRAME_CYCLES;
  endfunction

  // The step predicted for a cycle happened there, from and to the codes given
  function automatic void check_predicted(amq_t1l_env env, meet_ports ports, longint predicted,
                                          int from, int to);
    foreach (ports.pi_cycles[k])
    if (ports.pi_cycles[k] == predicted) begin
      if (ports.pi_from[k] != from || ports.pi_to[k] != to)
        env.error($sformatf(
                  "the step that a write met went from %0d to %0d, expected %0d to %0d",
                  ports.pi_from[k],
                  ports.pi_to[k],
                  from,
                  to
                  ));
      return;
    end
    env.error($sformatf("no step at cycle %0d, where the write was placed to meet one", predicted));
  endfunction

  // MASTER_PHASE written while a step or its dwell runs, in TRAIN
  //
  // The phase first heads up from 64. A write during the dwell of the second step turns
  // it down, but only after that dwell. A write whose access phase is the cycle of a later
  // step turns it up again after that step, which still goes down, and its dwell. Near the
  // wrap, a write during the dwell at code 3 toward 125 turns it up, never down across 0.
  task automatic master_phase_dwell(amq_t1l_env env);
    meet_ports ports;
    phase_writes writes = new(MASTER_PHASE_DEFAULT);
    logic [31:0] ctrl;
    logic [31:0] status;
    logic [31:0] irq;
    longint frame;
    longint predicted;
    bit reached;
    env.new_plant(PLANT_MASTER, "t1l_cable_100m", "t1l_echo_hybrid");
    set_levels(env.plant(), LEVEL_2V4);
    ports = start_ports(env);
    env.note("MASTER, 100m, far end 2.4 Vpp, standard echo");
    env.reset();
    env.write_ok(REG_ECHO_MIN, 32'd1);
    env.write_ok(REG_LOCK_DWELL, DWELL_MAX);
    env.write_ok(REG_PHASE_DWELL, 32'(SHORT_DWELL));
    env.read_ok(REG_CTRL, ctrl);
    env.write_ok(REG_CTRL, ctrl | CTRL_ROLE_MASTER);
    env.plant().local_on();
    wait_state(env, ST_TRAIN, MASTER_TRAIN_SYMBOLS, status);
    if (status[2:0] != ST_TRAIN) begin
      env.error($sformatf("state %0d, no MASTER TRAIN", status[2:0]));
      return;
    end
    if (env.dut.pi_code !== 7'(MASTER_PHASE_DEFAULT))
      env.error($sformatf("pi_code %0d in TRAIN", env.dut.pi_code));
    env.write_ok(REG_IRQ_STATUS, IRQ_MASK_PHASE_DONE);
    ports.clear_steps();

    // Up from 64, then down from the middle of the second dwell
    write_phase(env, writes, -1, MASTER_PHASE_DEFAULT + 6);
    wait_phase(env, MASTER_PHASE_DEFAULT + 2, PHASE_WAIT_FRAMES, reached);
    if (!reached) return;
    env.wait_symbols(SHORT_DWELL / 2);
    env.read_ok(REG_STATUS, status);
    if (status[STATUS_PHASE_BUSY] !== 1'b1) env.error("STATUS.PHASE_BUSY low in a dwell");
    write_phase(env, writes, -1, MASTER_PHASE_DEFAULT - 4);

    // A write in the cycle of a step down turns the phase up after that step's dwell
    wait_phase(env, MASTER_PHASE_DEFAULT, PHASE_WAIT_FRAMES, reached);
    if (!reached) return;
    predicted = next_step(ports, SHORT_DWELL);
    write_phase(env, writes, predicted - 2, MASTER_PHASE_DEFAULT + 1);
    wait_phase(env, MASTER_PHASE_DEFAULT + 1, PHASE_WAIT_FRAMES, reached);
    if (!reached) return;
    check_predicted(env, ports, predicted, MASTER_PHASE_DEFAULT, MASTER_PHASE_DEFAULT - 1);

    // PHASE_DONE only once the last dwell has ended
    env.wait_symbols(SHORT_DWELL / 2);
    env.read_ok(REG_IRQ_STATUS, irq);
    if ((irq & IRQ_MASK_PHASE_DONE) != 0) env.error("PHASE_DONE set before the last dwell ended");
    env.wait_symbols(SHORT_DWELL);
    env.read_ok(REG_IRQ_STATUS, irq);
    env.read_ok(REG_STATUS, status);
    if ((irq & IRQ_MASK_PHASE_DONE) == 0) env.error("PHASE_DONE not set after the last dwell");
    if (status[STATUS_PHASE_BUSY] !== 1'b0)
      env.error("STATUS.PHASE_BUSY high after the last dwell");

    // Down toward the wrap, then turned up from the middle of a dwell near it
    write_phase(env, writes, -1, 2);
    wait_phase(env, 3, WRAP_WAIT_FRAMES, reached);
    if (!reached) return;
    env.wait_symbols(SHORT_DWELL / 2);
    write_phase(env, writes, -1, PI_CODES - 3);
    wait_phase(env, 5, PHASE_WAIT_FRAMES, reached);
    if (!reached) return;
    env.read_ok(REG_STATUS, status);
    if (status[2:0] != ST_TRAIN && status[2:0] != ST_TRACK)
      env.error($sformatf(
                "state %0d at the end, the dwells did not all run in TRAIN or TRACK", status[2:0]));
    env.note($sformatf("%0d steps checked, dwell %0d symbols", ports.pi_cycles.size(), SHORT_DWELL
             ));
    void'(check_steps(env, ports, writes, SHORT_DWELL));
  endtask

  // MASTER_PHASE writes in IDLE, where the phase steps once per frame with no dwell
  //
  // The phase never crosses the wrap between 127 and 0. From 2 it climbs to 125, from 126
  // it falls to 1, and from 1 it climbs to 127. Writes in the cycle of a step reverse it.
  task automatic master_phase_wrap(amq_t1l_env env);
    meet_ports ports;
    phase_writes writes = new(MASTER_PHASE_DEFAULT);
    logic [31:0] ctrl;
    longint predicted;
    bit reached;
    env.new_plant(PLANT_MASTER, "t1l_cable_100m", "t1l_echo_hybrid");
    set_levels(env.plant(), LEVEL_2V4);
    env.plant().far_end_off();
    ports = start_ports(env);
    env.note("MASTER in IDLE, transmitter off");
    env.reset();
    env.read_ok(REG_CTRL, ctrl);
    write_phase(env, writes, -1, 2);
    env.write_ok(REG_CTRL, ctrl | CTRL_ROLE_MASTER);
    wait_phase(env, 2, PHASE_WAIT_FRAMES, reached);
    if (!reached) return;
    env.wait_symbols(2);

    // Up the long way, reversed in the cycle of the step to 61
    write_phase(env, writes, -1, PI_CODES - 3);
    wait_phase(env, 59, PHASE_WAIT_FRAMES, reached);
    if (!reached) return;
    predicted = next_step(ports, 0);
    write_phase(env, writes, predicted - 2, 20);
    wait_phase(env, 20, PHASE_WAIT_FRAMES, reached);
    if (!reached) return;
    check_predicted(env, ports, predicted, 59, 60);
    write_phase(env, writes, -1, PI_CODES - 2);
    wait_phase(env, PI_CODES - 2, PHASE_WAIT_FRAMES, reached);
    if (!reached) return;
    env.wait_symbols(2);

    // Down the long way, then up the long way to the top code
    write_phase(env, writes, -1, 1);
    wait_phase(env, 1, PHASE_WAIT_FRAMES, reached);
    if (!reached) return;
    env.wait_symbols(2);
    write_phase(env, writes, -1, PI_CODES - 1);
    wait_phase(env, PI_CODES - 1, PHASE_WAIT_FRAMES, reached);
    if (!reached) return;
    env.wait_symbols(4);
    if (ports.pi_to[$] != PI_CODES - 1) env.error("the phase moved past its target");
    env.note($sformatf("%0d steps checked", ports.pi_cycles.size()));
    void'(check_steps(env, ports, writes, 1));
  endtask

  // Tap writes refused while adaptation runs and accepted with CTRL.FREEZE or in IDLE
  task automatic write_all(amq_t1l_env env, int indices[$], logic [15:0] values[$], bit refused);
    foreach (indices[k]) begin
      logic err;
      env.write(REG_TAP_WRITE, {9'd0, 7'(indices[k]), values[k]}, err);
      if (err !== refused)
        env.error($sformatf(
                  "%s written: PSLVERR %b, expected %b", tap_name(indices[k]), err, refused));
    end
  endtask

  task automatic capture_all(amq_t1l_env env, int indices[$], output int values[$]);
    env.write_ok(REG_SHADOW_CTRL, 32'h1);
    read_shadow(env, indices, values);
  endtask

  // Shadow values against the values written to the same indices
  task automatic expect_written(amq_t1l_env env, int indices[$], logic [15:0] written[$],
                                int values[$], string label);
    foreach (indices[k]) begin
      string name = tap_name(indices[k]);
      int expected = shadow_of(indices[k], written[k]);
      if (values[k] != expected)
        env.error($sformatf("%s: %s reads %0d, written %0d", label, name, values[k], expected));
    end
  endtask

  function automatic void new_values(amq_t1l_env env, int count, output logic [15:0] values[$]);
    values.delete();
    repeat (count) values.push_back(16'(env.rng.range(1, 16'hFFFF)));
  endfunction

  // A tap write whose setup phase is the last IDLE cycle
  //
  // With CTRL.ENABLE cleared and the far end present, setting ENABLE again leaves IDLE at a
  // frame end. The first round finds that frame end from STATUS, the next two read STATUS
  // in the last IDLE cycle and in the first AGC cycle, and the last two place a tap write
  // in each, which is accepted and then refused.
  task automatic idle_exit_write(amq_t1l_env env, meet_ports ports, logic [31:0] ctrl);
    logic [31:0] status;
    logic [31:0] data;
    longint last_idle = -1;
    longint offset;
    logic err;
    for (int round = 0; round < 5; round++) begin
      longint frame;
      int index = TAP_EC_BASE + 20 + round;
      string name = tap_name(index);
      logic [15:0] value = 16'(env.rng.range(1, 16'h7FFF));
      env.write_ok(REG_CTRL, ctrl & ~CTRL_ENABLE);
      env.wait_symbols(4);
      frame = ports.frame_after(4);
      placed_write(env, frame - 1, REG_CTRL, ctrl);
      case (round)
        0: begin
          for (
              longint setup = frame + 1;
              setup < frame + 4 * FRAME_CYCLES && last_idle < 0;
              setup += 2
          ) begin
            placed_read(env, setup, REG_STATUS, status);
            if (status[2:0] != ST_IDLE) last_idle = setup - 2;
          end
          if (last_idle < 0 || status[2:0] != ST_AGC) begin
            env.error($sformatf("state %0d within four frames of CTRL.ENABLE", status[2:0]));
            return;
          end
          if (ports.slot0_from(last_idle + 1) == last_idle + 1) offset = last_idle - frame;
          else offset = last_idle + 1 - frame;
          env.note($sformatf("IDLE ends at the end of cycle %0d after the ENABLE write", offset));
        end
        1, 2: begin
          placed_read(env, frame + offset + longint'(round - 1), REG_STATUS, status);
          if (status[2:0] != (round == 1 ? ST_IDLE : ST_AGC))
            env.error($sformatf(
                      "state %0d in cycle %0d after the ENABLE write",
                      status[2:0],
                      offset + longint'(round - 1)
                      ));
        end
        default: begin
          int shadow[$];
          int one[$];
          one.push_back(index);
          tap_write(env, frame + offset + longint'(round - 3), index, value, err);
          if (err !== (round == 4))
            env.error($sformatf(
                      "tap write set up %s: PSLVERR %b",
                      round == 3 ? "in the last IDLE cycle" : "in the first AGC cycle",
                      err
                      ));
          capture_all(env, one, shadow);
          if ((shadow[0] == shadow_of(index, value)) != (round == 3))
            env.error($sformatf(
                      "%s reads %0d after a write of %0d %s",
                      name,
                      shadow[0],
                      shadow_of(
                          index, value
                      ),
                      round == 3 ? "accepted" : "refused"
                      ));
        end
      endcase
    end
    env.write_ok(REG_CTRL, ctrl);
  endtask

  task automatic tap_write_states(amq_t1l_env env);
    meet_ports ports;
    int kinds[$] = '{
        TAP_EC_BASE + 5,
        TAP_FFE_BASE + 7,
        TAP_DFE_BASE + 2,
        TAP_EC_TAIL,
        TAP_DFE_TAIL,
        TAP_LEVEL
    };
    int every[$];
    int first[$];
    int second[$];
    logic [15:0] values[$];
    logic [31:0] ctrl;
    logic [31:0] status;
    logic [31:0] agc_cfg;
    logic [31:0] last_write;
    logic [31:0] data;
    longint frame;
    for (int index = 0; index < TAP_LEVEL + 1; index++) every.push_back(index);
    quiet_slave(env, ports);
    env.read_ok(REG_CTRL, ctrl);
    env.read_ok(REG_AGC_CFG, agc_cfg);
    env.write_ok(REG_AGC_CFG, agc_cfg | AGC_SETTLE_MAX);

    // Accepted in IDLE
    new_values(env, kinds.size(), values);
    write_all(env, kinds, values, 0);
    capture_all(env, kinds, first);
    expect_written(env, kinds, values, first, "IDLE");
    env.read_ok(REG_TAP_WRITE, last_write);

    // Refused in AGC, where no coefficient moves
    poll_state(env, ports, ST_AGC, STATE_WAIT_FRAMES, frame, status);
    if (frame < 0 || status[STATUS_TAP_WRITE_OK] !== 1'b0) begin
      env.error($sformatf("STATUS 0x%08h, no AGC or TAP_WRITE_OK set in it", status));
      return;
    end
    capture_all(env, every, first);
    new_values(env, kinds.size(), values);
    write_all(env, kinds, values, 1);
    capture_all(env, every, second);
    foreach (every[k]) begin
      string name = tap_name(every[k]);
      if (first[k] != second[k])
        env.error($sformatf(
                  "AGC: %s moved from %0d to %0d across refused writes", name, first[k], second[k]
                  ));
    end
    env.read_ok(REG_TAP_WRITE, data);
    if (data !== last_write)
      env.error($sformatf("TAP_WRITE reads 0x%08h after refused writes", data));

    // Accepted in AGC with CTRL.FREEZE
    env.write_ok(REG_CTRL, ctrl | CTRL_FREEZE);
    new_values(env, kinds.size(), values);
    write_all(env, kinds, values, 0);
    capture_all(env, kinds, first);
    expect_written(env, kinds, values, first, "AGC with FREEZE");
    env.read_ok(REG_STATUS, status);
    if (status[2:0] != ST_AGC)
      env.error($sformatf("state %0d, AGC ended during the check", status[2:0]));
    env.read_ok(REG_TAP_WRITE, last_write);
    env.write_ok(REG_CTRL, ctrl);
    env.write_ok(REG_AGC_CFG, agc_cfg);

    // Refused in TRAIN, with the echo taps untouched
    poll_state(env, ports, ST_TRAIN, STATE_WAIT_FRAMES, frame, status);
    if (frame < 0) begin
      env.error($sformatf("state %0d, no TRAIN", status[2:0]));
      return;
    end
    env.wait_symbols(TRAIN_SETTLE_FRAMES);
    capture_all(env, kinds, first);
    values.delete();
    foreach (kinds[k]) values.push_back(16'(first[k]) ^ 16'h2AAA);
    write_all(env, kinds, values, 1);
    capture_all(env, kinds, second);
    foreach (kinds[k]) begin
      string name = tap_name(kinds[k]);
      int refused = shadow_of(kinds[k], values[k]);
      bit echo = kinds[k] < TAP_FFE_BASE || kinds[k] == TAP_EC_TAIL;
      if (second[k] == refused || (echo && second[k] != first[k]))
        env.error($sformatf(
                  "TRAIN: %s reads %0d after a refused write of %0d, %0d before",
                  name,
                  second[k],
                  refused,
                  first[k]
                  ));
    end
    env.read_ok(REG_TAP_WRITE, data);
    if (data !== last_write)
      env.error($sformatf("TAP_WRITE reads 0x%08h after refused writes", data));

    // Accepted and held in TRAIN with CTRL.FREEZE
    env.write_ok(REG_CTRL, ctrl | CTRL_FREEZE);
    new_values(env, kinds.size(), values);
    write_all(env, kinds, values, 0);
    env.wait_symbols(TRAIN_SETTLE_FRAMES);
    capture_all(env, kinds, first);
    expect_written(env, kinds, values, first, "TRAIN with FREEZE");
    env.read_ok(REG_STATUS, status);
    if (status[2:0] != ST_TRAIN)
      env.error($sformatf("state %0d, TRAIN ended during the check", status[2:0]));
    env.write_ok(REG_CTRL, ctrl);
    env.note("tap writes in IDLE, AGC and TRAIN checked");
    idle_exit_write(env, ports, ctrl);
  endtask


  // Freeze and restart against the equalizer updates in TRAIN
  //
  // A capture has its access phase two cycles before the request, and a second capture
  // follows the request. Coefficients that land between the two may move, and those that
  // land in the request's own cycle must keep their value: the DFE taps, the far-end tail
  // gain and the level in slot 7, and FFE taps k and k + 8 in slot 7 - k. A restart returns
  // the level to 0, so the level is compared only against a freeze.
  task automatic equalizer_meets_request(amq_t1l_env env);
    corner_watch watch;
    meet_ports ports;
    logic [31:0] ctrl;
    logic [31:0] status;
    longint frame;
    int indices[$];
    int request_slots[2] = '{SLOT_LAST, SLOT_LAST - 1};
    int conclusive = 0;
    bit seen;
    start_slave(env, "100m", LEVEL_2V4, 0.0, 0, watch);
    ports = start_ports(env);
    env.write_ok(REG_LOCK_DWELL, DWELL_MAX);
    fast_steps(env, 0);
    wait_polled(env, watch, ST_TRAIN, AGC_WAIT_SYMBOLS, seen);
    if (!seen) begin
      env.error("no TRAIN");
      return;
    end
    watch.paused = 1;
    env.read_ok(REG_CTRL, ctrl);
    equalizer_indices(indices);

    for (int trial = 0; trial < 2 * MEET_REQUEST_TRIALS; trial++) begin
      bit by_restart = trial % 2 == 1;
      int slot = request_slots[(trial/2)%2];
      string request = by_restart ? "restart" : "freeze";
      int first[$];
      int second[$];
      int between = 0;
      int same = 0;
      longint request_cycle;

      // Back in TRAIN with every update running
      poll_state(env, ports, ST_TRAIN, STATE_WAIT_FRAMES, frame, status);
      if (frame < 0) begin
        env.error($sformatf("state %0d, no TRAIN for trial %0d", status[2:0], trial));
        return;
      end
      env.wait_symbols(TRAIN_SETTLE_FRAMES);

      // Capture, the request two cycles later, and a second capture
      request_cycle = ports.frame_after(6) + longint'(slot);
      capture_at(env, request_cycle - 2);
      placed_write(env, request_cycle - 1, REG_CTRL,
                   ctrl | (by_restart ? CTRL_RESTART : CTRL_FREEZE));
      read_shadow(env, indices, first);
      env.write_ok(REG_SHADOW_CTRL, 32'h1);
      read_shadow(env, indices, second);
      if (!by_restart) env.write_ok(REG_CTRL, ctrl);

      // Compare by landing slot
      foreach (indices[k]) begin
        int landing = update_slot(indices[k]);
        if (by_restart && indices[k] == TAP_LEVEL) continue;
        if (second[k] == first[k]) continue;
        if (landing == slot - 1 || landing == slot - 2) between++;
        else if (landing == slot) begin
          same++;
          env.error($sformatf(
                    "%s in slot %0d: %s moved from %0d to %0d, its update lands in that cycle",
                    request,
                    slot,
                    tap_name(
                        indices[k]
                    ),
                    first[k],
                    second[k]
                    ));
        end else
          env.error($sformatf(
                    "%s in slot %0d: %s moved, it lands in slot %0d",
                    request,
                    slot,
                    tap_name(
                        indices[k]
                    ),
                    landing
                    ));
      end
      env.note($sformatf(
               "%s in slot %0d: %0d coefficients moved before the request, %0d in its cycle",
               request,
               slot,
               between,
               same
               ));
      if (between != 0) conclusive++;
    end
    if (conclusive < MEET_REQUEST_TRIALS)
      env.error($sformatf("only %0d trials with an update before the request", conclusive));
  endtask

  // MSE across a restart in each slot of a frame
  //
  // From TRACK, a restart returns the sequencer to IDLE, and the MSE must read 0xFFFF from
  // then until the preset load of the next TRAIN, whichever slot holds the access phase. The
  // mse port follows the estimator through two registers, so the check starts one frame after
  // the access phase and ends at the last STATUS read that still shows IDLE or AGC. Slot 7
  // comes first, once with ENABLE kept and once with it cleared for a while in IDLE.
  task automatic restart_mse(amq_t1l_env env);
    corner_watch watch;
    meet_ports ports;
    logic [31:0] ctrl;
    logic [31:0] status;
    int slots[$] = '{SLOT_LAST, SLOT_LAST, 0, 1, 2, 3, 4, 5, 6};
    bit ok;
    start_slave(env, "100m", LEVEL_2V4, 0.0, 0, watch);
    ports = start_ports(env);
    bring_up(env, watch, 0, ok);
    if (!ok) return;
    watch.paused = 1;
    env.wait_symbols(1);
    env.read_ok(REG_CTRL, ctrl);

    foreach (slots[k]) begin
      bit held = k == 1;
      bit holding = held;
      logic [31:0] written = held ? ctrl & ~CTRL_ENABLE : ctrl;
      longint access;
      longint checked;
      longint hold_end;
      int settled;
      int cycles = 0;
      int wrong = 0;
      int wrong_value = -1;
      longint wrong_cycle = -1;
      bit seen;

      // Settle in TRACK
      if (k > 0) begin
        wait_lock(env, longint'(TRACK_TARGET) * FRAME_CYCLES, seen);
        if (!seen) begin
          env.error($sformatf("no lock within %0d symbols after the restart", TRACK_TARGET));
          return;
        end
      end
      env.wait_symbols(RESTART_SETTLE_SYMBOLS);
      env.read_ok(REG_STATUS, status);
      if (status[2:0] != ST_TRACK) begin
        env.error($sformatf("state %0d before the restart in slot %0d", status[2:0], slots[k]));
        return;
      end

      // Restart with its access phase in the slot
      placed_write(env, ports.frame_after(4) + slots[k] - 1, REG_CTRL, written | CTRL_RESTART);
      access  = env.apb.access_cycle;
      settled = ports.mse(access);
      if (settled < 0 || settled >= MSE_UNSET)
        env.error($sformatf("MSE 0x%04h in the access cycle, no estimate to restart", settled));
      checked  = access + FRAME_CYCLES - 1;
      hold_end = access + longint'(RESTART_HOLD_SYMBOLS) * FRAME_CYCLES;

      // Poll STATUS once per frame and check every cycle up to a read in IDLE or AGC
      for (int frame = 0; frame < STATE_WAIT_FRAMES; frame++) begin
        longint setup = ports.frame_after(2) + 2;
        if (holding && setup > hold_end) begin
          env.write_ok(REG_CTRL, ctrl);
          holding = 0;
          continue;
        end
        placed_read(env, setup, REG_STATUS, status);
        if (status[2:0] != ST_IDLE && status[2:0] != ST_AGC) break;
        if (holding && status[2:0] != ST_IDLE)
          env.error($sformatf("state %0d with CTRL.ENABLE cleared by the restart", status[2:0]));
        for (longint cycle = checked + 1; cycle <= setup; cycle++) begin
          int value = ports.mse(cycle);
          cycles++;
          if (value != MSE_UNSET) begin
            if (wrong == 0) begin
              wrong_cycle = cycle;
              wrong_value = value;
            end
            wrong++;
          end
        end
        checked = setup;
      end
      if (status[2:0] != ST_TRAIN) begin
        env.error($sformatf(
                  "state %0d after the restart in slot %0d, no TRAIN", status[2:0], slots[k]));
        return;
      end
      env.note($sformatf(
               "restart in slot %0d%s: MSE 0x%04h before, %0d cycles of IDLE and AGC checked, %0d not 0xFFFF",
               slots[k],
               held ? " with ENABLE cleared" : "",
               settled,
               cycles,
               wrong
               ));
      if (cycles < FRAME_CYCLES) env.error($sformatf("only %0d cycles checked", cycles));
      if (wrong != 0)
        env.error($sformatf(
                  "restart in slot %0d: MSE 0x%04h from %0d cycles after the access phase, 0xFFFF until the preset load",
                  slots[k],
                  wrong_value,
                  wrong_cycle - access
                  ));
    end
  endtask

  // Cycles in which the mse port differs from 0xFFFF, from a given cycle on
  class mse_hold;
    amq_t1l_env env;
    longint from;
    longint cycles[$];
    int values[$];

    function new(amq_t1l_env test_env, longint first);
      env  = test_env;
      from = first;
    endfunction

    function void start();
      fork
        run();
      join_none
    endfunction

    local task run();
      forever begin
        @(negedge env.dut.clk);
        if (env.cycle() < from) continue;
        if ($isunknown(env.dut.mse) || env.dut.mse !== MSE_RESTART) begin
          cycles.push_back(env.cycle());
          values.push_back($isunknown(env.dut.mse) ? -1 : int'(env.dut.mse));
        end
      end
    endtask

    // First cycle at 0xFFFF
    function longint first_restart();
      longint cycle = from;
      foreach (cycles[k]) begin
        if (cycles[k] != cycle) break;
        cycle++;
      end
      return cycle;
    endfunction

    // Departures between two cycles, listed by cycles after the access phase and value
    function int departures(longint start, longint stop, output string listing);
      int count = 0;
      listing = "";
      foreach (cycles[k]) begin
        if (cycles[k] <= start || cycles[k] >= stop) continue;
        if (count < DEPARTURES_LISTED)
          listing = {listing, $sformatf(" +%0d:0x%04h", cycles[k] - from + 1, values[k])};
        count++;
      end
      return count;
    endfunction
  endclass

  // One restart from TRACK with its access phase in a given slot
  //
  // The level is 0 from every return to IDLE until the next preset load, so the MSE, which
  // is e^2 over A^2, must read 0xFFFF on the port and in the register for the whole of IDLE
  // and AGC. An MSE update in flight when the restart lands must be dropped. The cycle of
  // the re-initialization is not tied to the cycle in which STATUS shows IDLE, so the port
  // may keep its old value for a few cycles, but it must reach 0xFFFF within the frame that
  // follows the access phase and then stay there.
  task automatic restart_in_slot(amq_t1l_env env, meet_ports ports, logic [31:0] ctrl, int slot,
                                 bit enable, output bit failed);
    string trial = $sformatf("restart in slot %0d, ENABLE %0b", slot, enable);
    logic [31:0] written = enable ? ctrl : ctrl & ~CTRL_ENABLE;
    logic [31:0] status;
    logic [31:0] data;
    longint setup = ports.frame_after(4) + longint'(slot) - 1;
    longint access = setup + 1;
    longint train = -1;
    longint restart;
    string listing;
    int bad_reads = 0;
    int departures;
    bit agc_seen = 0;
    mse_hold hold;
    failed = 0;

    // Restart in the slot, then read STATUS and MSE back to back
    hold   = new(env, access + 1);
    hold.start();
    placed_write(env, setup, REG_CTRL, written | CTRL_RESTART);
    if (int'(access - ports.slot0_from(access - SLOT_LAST)) != slot)
      env.error($sformatf("%s: access phase in cycle %0d is not in slot %0d", trial, access, slot));
    placed_read(env, access + 1, REG_STATUS, status);
    if (status[2:0] != ST_IDLE)
      env.error($sformatf("%s: state %0d in the cycle after the access phase", trial, status[2:0]));
    for (int k = 0; k < RESTART_READS; k++) begin
      env.read_ok(REG_MSE, data);
      if (env.apb.setup_cycle > access + FRAME_CYCLES && data[15:0] !== MSE_RESTART) bad_reads++;
    end

    // Hold IDLE with the link disabled, then enable it
    if (!enable) begin
      for (int k = 0; k < RESTART_IDLE_SYMBOLS / STATE_POLL; k++) begin
        env.wait_symbols(STATE_POLL);
        env.read_ok(REG_STATUS, status);
        if (status[2:0] != ST_IDLE)
          env.error($sformatf("%s: state %0d, IDLE expected", trial, status[2:0]));
        env.read_ok(REG_MSE, data);
        if (data[15:0] !== MSE_RESTART) bad_reads++;
      end
      env.write_ok(REG_CTRL, ctrl);
    end

    // Poll STATUS in slot 2 and MSE in slot 4 of every frame until TRAIN
    for (int k = 0; k < STATE_WAIT_FRAMES; k++) begin
      longint frame = ports.frame_after(2);
      placed_read(env, frame + 2, REG_STATUS, status);
      if (status[2:0] == ST_TRAIN) begin
        train = frame;
        break;
      end
      if (status[2:0] == ST_AGC) agc_seen = 1;
      placed_read(env, frame + 4, REG_MSE, data);
      if (data[15:0] !== MSE_RESTART) bad_reads++;
    end
    if (train < 0) begin
      env.error($sformatf("%s: state %0d, no TRAIN", trial, status[2:0]));
      failed = 1;
      return;
    end
    if (!agc_seen) env.error($sformatf("%s: TRAIN without AGC", trial));

    // Compare the port from the re-initialization to the preset load
    restart = hold.first_restart();
    departures = hold.departures(restart, train, listing);
    env.note($sformatf(
             "%s: mse port at 0xFFFF %0d cycles after the access phase, TRAIN after %0d, port off 0xFFFF in %0d cycles between, MSE register in %0d reads",
             trial,
             restart - access,
             train - access,
             departures,
             bad_reads
             ));
    if (restart > access + FRAME_CYCLES) begin
      env.error($sformatf(
                "%s: mse port not at 0xFFFF until %0d cycles after the access phase",
                trial,
                restart - access
                ));
      failed = 1;
    end
    if (departures != 0) begin
      env.error($sformatf(
                "%s: mse port left 0xFFFF before the preset load in %0d cycles (cycles after the access phase and value:%s)",
                trial,
                departures,
                listing
                ));
      failed = 1;
    end
    if (bad_reads != 0) begin
      env.error($sformatf(
                "%s: MSE register off 0xFFFF in %0d reads in IDLE and AGC", trial, bad_reads));
      failed = 1;
    end
  endtask

  // Restart in every slot of a frame, the MSE held at 0xFFFF until the preset load
  task automatic restart_slots_mse(amq_t1l_env env);
    corner_watch watch;
    meet_ports ports;
    logic [31:0] ctrl;
    int slots[$] = '{7, 7, 0, 0, 1, 1, 2, 2, 3, 3, 4, 4, 5, 5, 6, 6};
    bit enables[$] = '{0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1};
    string failing = "";
    bit seen;
    bit ok;
    start_slave(env, "100m", LEVEL_2V4, 0.0, 0, watch);
    ports = start_ports(env);
    bring_up(env, watch, 0, ok);
    if (!ok) return;
    watch.paused = 1;
    env.wait_symbols(1);
    env.read_ok(REG_CTRL, ctrl);

    foreach (slots[k]) begin
      bit failed;

      // Restart from TRACK with the MSE updating
      env.wait_symbols(RESTART_TRACK_SYMBOLS);
      if (env.dut.lock !== 1'b1) begin
        env.error($sformatf("no lock before the restart in slot %0d", slots[k]));
        return;
      end
      restart_in_slot(env, ports, ctrl, slots[k], enables[k], failed);
      if (failed) failing = {failing, $sformatf(" %0d/%0b", slots[k], enables[k])};

      // Lock again for the next trial
      wait_lock(env, symbol_cycles(TRACK_TARGET), seen);
      if (!seen) begin
        env.error($sformatf(
                  "no lock within %0d symbols after the restart in slot %0d", TRACK_TARGET, slots[k]
                  ));
        return;
      end
    end
    env.note(
        $sformatf(
        "restarts that left the MSE off 0xFFFF (slot/ENABLE):%s", failing == "" ? " none" : failing
        ));
  endtask


  task automatic run_test(string name, amq_t1l_env env, output bit found);
    found = 1;
    case (name)
      "meet_capture_train": capture_train(env);
      "meet_capture_track": capture_track(env);
      "meet_preset_strobe": preset_strobe(env);
      "meet_preset_tap_write": preset_tap_write(env);
      "meet_w1c_event": w1c_event(env);
      "meet_restart_ctrl": restart_ctrl(env);
      "meet_master_phase_dwell": master_phase_dwell(env);
      "meet_master_phase_wrap": master_phase_wrap(env);
      "meet_tap_write_states": tap_write_states(env);
      "meet_restart_mse": restart_mse(env);
      "meet_equalizer_request": equalizer_meets_request(env);
      "meet_restart_slots_mse": restart_slots_mse(env);
      default: found = 0;
    endcase
  endtask

endpackage
