// Amlune-EQ tone lock monitor

// The package is named for its use, the class for its object.
/* verilator lint_off DECLFILENAME */
package amq_tone_lock_pkg;

  import amq_pkg::*;
  import amq_preset_pkg::*;
  import amq_plant_pkg::*;
  import amq_env_pkg::*;
  import amq_model_pkg::*;
  import amq_reg_model_pkg::*;

  localparam real SYMBOL_HZ = 125.0e6;
  localparam real WORD_SCALE = 16777216.0;
  localparam real POWER_SCALE = 4096.0;
  localparam int RESPONSE_POINTS = 256;
  localparam int REPORT_LIMIT = 4;
  localparam real SIGMA_PRESET = 0.0155;

  // Margin on the expected |w|^2, 6 dB
  //
  // The slicer level is taken at its reference value. The AGC settles anywhere in its
  // acquisition dead band (3 codes on a target of 18, -1.6 to +1.3 dB) and one gain code
  // (1 dB) beyond, so the true level is within 3 dB of the reference, and the margin is twice
  // that to cover the equalizer's distance from its MMSE taps.
  localparam real MARGIN = 4.0;

  // Cells must not report lock without a tone of the plant behind them
  //
  // For each cell the monitor keeps the tone amplitude that the cell's weight can hold at most,
  // from the plant's tones alone, and fails a cycle in which the cell reports lock while
  // 4096 * amplitude^2 * MARGIN is below RFI_DET_THR (|w|^2 = round(4096 a^2) for a tone of
  // amplitude a at the slicer).
  //
  // Above the detection threshold: a tone of line amplitude e(t) (its envelope) at f reaches
  // the slicer with a = A_ref * e(t) * |T(f)| * |F(f)|. A_ref is the reference slicer level
  // (the preset level, 0.5), T the plant's transformer high-pass and F the FFE of the MMSE
  // solution for the plant's cable, which maps line volts to units of the level.
  //
  // Near: a tone that rotates at Omega rad per symbol against the cell's word (either sideband
  // of the real tone) is held by the tracking weight at |H| = beta / sqrt(Omega^2 + beta^2),
  // with beta = 2^-(W_TRACK+1), the tracking weight's own step. The sum of a * |H| over the
  // tones bounds the weight.
  //
  // Hold: without a tone the tracking weight decays by (1 - beta) per update, so the bound
  // decays no faster than that from its last value.
  class amq_tone_lock_monitor;
    amq_env env;

    // Configuration seen on the APB port
    int det_threshold;
    int w_track;
    local int det_reset;
    local int w_track_reset;

    // FFE magnitude of the cable's MMSE solution, 0 to half the symbol rate
    local string solved_cable;
    local bit solved;
    local real response[RESPONSE_POINTS+1];

    // Amplitude bound per cell
    real bound[CELLS];

    // Statistics
    longint locked_cycles[CELLS];
    longint violations;
    real closest_db;

    function new(amq_env test_env);
      amq_reg_model regs = new();
      env = test_env;
      det_reset = int'(regs.lookup(REG_RFI_DET_THR).reset_value[15:0]);
      w_track_reset = int'(regs.lookup(REG_MU_RFI).reset_value[12:8]);
      det_threshold = det_reset;
      w_track = w_track_reset;
      solved_cable = "";
      solved = 0;
      violations = 0;
      closest_db = 99.0;
      foreach (bound[c]) begin
        bound[c] = 0.0;
        locked_cycles[c] = 0;
      end
    endfunction

    task run();
      forever begin
        @(posedge env.dut.clk);
        step(env.cycle() - 1);
      end
    endtask

    function void step(longint cycle);
      bit lock_port[CELLS];
      int word_port[CELLS];

      follow_config();
      follow_cable();

      lock_port[0] = (env.dut.tone0_lock === 1'b1);
      lock_port[1] = (env.dut.tone1_lock === 1'b1);
      word_port[0] = $isunknown(env.dut.tone0_freq) ? 0 : int'(env.dut.tone0_freq);
      word_port[1] = $isunknown(env.dut.tone1_freq) ? 0 : int'(env.dut.tone1_freq);

      for (int c = 0; c < CELLS; c++) begin
        real held = held_amplitude(word_port[c]);
        real decayed = bound[c] * (1.0 - beta());
        bound[c] = (held > decayed) ? held : decayed;
        if (lock_port[c]) check(cycle, c, word_port[c]);
      end
    endfunction

    local function real beta();
      return 2.0 ** (-(w_track + 1));
    endfunction

    // Take writes to RFI_DET_THR and MU_RFI, and their reset values in reset
    local function void follow_config();
      logic [31:0] mask;
      if (env.dut.rst_n !== 1'b1) begin
        det_threshold = det_reset;
        w_track = w_track_reset;
        return;
      end
      if (env.apb.psel !== 1'b1 || env.apb.penable !== 1'b1 || env.apb.pwrite !== 1'b1 ||
          env.apb.pready !== 1'b1 || env.apb.pslverr !== 1'b0)
        return;
      mask = strobe_mask(env.apb.pstrb);
      if (env.apb.paddr == REG_RFI_DET_THR) begin
        det_threshold = int'((32'(det_threshold) & ~mask | env.apb.pwdata & mask) & 32'hFFFF);
      end else if (env.apb.paddr == REG_MU_RFI && mask[8]) begin
        w_track = int'(env.apb.pwdata[12:8]);
      end
    endfunction

    // Solve the equalizer again when the plant loads another cable
    local function void follow_cable();
      amq_pulse pulse;
      amq_mmse_solver solver;
      real h[];
      real noise_var;
      if (env.plant.channel.points == 0 || env.plant.channel.file_name == solved_cable) return;
      solved_cable = env.plant.channel.file_name;
      pulse = new();
      solved = pulse.load(solved_cable);
      if (!solved) return;

      // Solve at the standard line noise or more, the noise that the presets are derived at.
      // A quieter solution has less FFE gain at low frequencies than the preset that the
      // equalizer starts from.
      noise_var = env.plant.awgn.sigma * env.plant.awgn.sigma;
      if (noise_var < SIGMA_PRESET * SIGMA_PRESET) noise_var = SIGMA_PRESET * SIGMA_PRESET;
      noise_var += 1.0 / (12.0 * ADC_SCALE * ADC_SCALE);
      solver = new();
      pulse.channel(PHASES / 2, h);
      solver.solve_channel(h, noise_var);

      // Tabulate |F| over frequency
      for (int i = 0; i <= RESPONSE_POINTS; i++) begin
        real omega = TWO_PI * 0.5 * real'(i) / real'(RESPONSE_POINTS);
        real re = 0.0;
        real im = 0.0;
        for (int k = 0; k < FFE_TAPS; k++) begin
          re += solver.ffe[k] * $cos(omega * real'(k));
          im -= solver.ffe[k] * $sin(omega * real'(k));
        end
        response[i] = $sqrt(re * re + im * im);
      end
      env.note($sformatf(
               "tone lock monitor: equalizer of %s, |F| %.2f at 1 MHz, %.2f at 31 MHz",
               solved_cable,
               ffe_gain(1.0e6 / SYMBOL_HZ),
               ffe_gain(31.0e6 / SYMBOL_HZ)
               ));
    endfunction

    // |F| at a frequency in cycles per symbol, interpolated
    local function real ffe_gain(real cycles);
      real position;
      int i;
      cycles = fold(cycles);
      position = cycles * 2.0 * real'(RESPONSE_POINTS);
      i = $rtoi(position);
      if (i >= RESPONSE_POINTS) return response[RESPONSE_POINTS];
      return response[i] + (position - real'(i)) * (response[i+1] - response[i]);
    endfunction

    // Distance from 0 of a frequency in cycles per symbol, 0 to 0.5
    local function real fold(real cycles);
      real wrapped = cycles - $floor(cycles + 0.5);
      return (wrapped < 0.0) ? -wrapped : wrapped;
    endfunction

    // Tone amplitude at the slicer input, full scale
    local function real slicer_amplitude(tone source, real now_ns, real cycles);
      real hz = source.frequency(now_ns);
      real corner = env.plant.magnetics.corner_hz();
      real magnetics = 1.0;
      real envelope = source.envelope(now_ns);
      if (envelope < 0.0) envelope = -envelope;
      if (corner > 0.0) magnetics = hz / $sqrt(hz * hz + corner * corner);
      if (magnetics < 0.0) magnetics = -magnetics;
      return real'(PRESET_LEVEL[0]) / (2.0 ** LEVEL_FRAC) * envelope * magnetics * ffe_gain(cycles);
    endfunction

    // Largest weight amplitude that the plant's tones allow at a word
    local function real held_amplitude(int word);
      real now_ns = env.plant.clock.now_ns;
      real symbol_hz = SYMBOL_HZ * (1.0 + env.plant.tx.ppm() * 1.0e-6);
      real cell_cycles = real'(word) / WORD_SCALE;
      real sum = 0.0;
      if (!solved) return 0.0;
      foreach (env.plant.tones[k]) begin
        tone source = env.plant.tones[k];
        real cycles;
        real offset;
        real other;
        real omega;
        if (!source.active(now_ns)) continue;
        cycles = source.frequency(now_ns) / symbol_hz;
        offset = fold(cell_cycles - cycles);
        other  = fold(cell_cycles + cycles);
        omega  = TWO_PI * ((other < offset) ? other : offset);
        sum += slicer_amplitude(source, now_ns, cycles) * beta() / $sqrt(omega * omega + beta() * beta());
      end
      return sum;
    endfunction

    local function void check(longint cycle, int c, int word);
      real expected = POWER_SCALE * bound[c] * bound[c];
      real headroom_db = to_db((expected * MARGIN + 1.0e-30) / real'(det_threshold));
      locked_cycles[c]++;
      if (headroom_db < closest_db) closest_db = headroom_db;
      if (expected * MARGIN >= real'(det_threshold)) return;
      violations++;
      if (violations <= REPORT_LIMIT)
        env.error($sformatf(
                  "tone%0d_lock high at %.4f MHz with no tone of the plant near it: %s",
                  c,
                  real'(word) / WORD_SCALE * SYMBOL_HZ / 1.0e6,
                  solved ? $sformatf(
                      "|w|^2 of at most %.1f expected, RFI_DET_THR %0d", expected, det_threshold
                  ) : $sformatf(
                      "no equalizer solution for cable '%s'", solved_cable
                  )
                  ));
    endfunction

    function void summary();
      if (locked_cycles[0] + locked_cycles[1] == 0 && violations == 0) return;
      $display("tone lock monitor: %0d and %0d cycles with lock, %0d without a tone, least headroom %.1f dB",
               locked_cycles[0], locked_cycles[1], violations, closest_db);
    endfunction
  endclass

endpackage

/* verilator lint_on DECLFILENAME */
