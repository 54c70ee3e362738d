// Amlune-EQ line plant

// The package holds one class per model.
/* verilator lint_off DECLFILENAME */
// Tests read the public fields, and ring and table indices use only their low bits.
/* verilator lint_off UNUSEDSIGNAL */

package amq_plant_pkg;

  import amq_pkg::*;

  localparam real SYMBOL_NS = 8.0;
  localparam int PI_CODES = 2 ** PI_W;
  localparam real PI_STEP_NS = SYMBOL_NS / PI_CODES;
  localparam real TWO_PI = 6.283185307179586;
  localparam int PGA_CODES = 2 ** PGA_W;
  localparam int ADC_MAX = 2 ** (ADC_W - 1) - 1;
  localparam int ADC_MIN = -(2 ** (ADC_W - 1));
  localparam real ADC_SCALE = 2.0 ** (ADC_W - 1);

  // Ring depths, powers of two
  localparam int SYMBOL_HISTORY = 16384;
  localparam int SAMPLE_HISTORY = 8192;
  localparam longint SYMBOL_MASK = longint'(SYMBOL_HISTORY) - 1;
  localparam longint SAMPLE_MASK = longint'(SAMPLE_HISTORY) - 1;
  localparam int LINE_HISTORY = 512;
  localparam longint LINE_MASK = longint'(LINE_HISTORY) - 1;
  localparam int PULSE_POINTS_MAX = 32768;

  // 4B5B code groups, sent left bit first
  localparam bit [4:0] CODE_IDLE = 5'b11111;
  localparam bit [4:0] CODE_J = 5'b11000;
  localparam bit [4:0] CODE_K = 5'b10001;
  localparam bit [4:0] CODE_T = 5'b01101;
  localparam bit [4:0] CODE_R = 5'b00111;
  localparam bit [4:0] CODE_DATA[16] = '{
      5'b11110,
      5'b01001,
      5'b10100,
      5'b10101,
      5'b01010,
      5'b01011,
      5'b01110,
      5'b01111,
      5'b10010,
      5'b10011,
      5'b10110,
      5'b10111,
      5'b11010,
      5'b11011,
      5'b11100,
      5'b11101
  };
  localparam int PREAMBLE_OCTETS = 7;

  int unsigned error_count;

  // Count and print one error
  function automatic void report_error(string message);
    error_count++;
`ifdef VERILATOR
    // Print instead of calling $error, because Verilator stops at the first $error unless
    // given +verilator+error+limit. The testbench fails the test at the end.
    $display("%%Error: %s", message);
`else
    $error("%s", message);
`endif
  endfunction

  // Random source, one per model
  //
  // A private splitmix64 keeps every model on its own seed, independent of the order in which
  // the models draw, and gives the same sequence in every simulator.
  class amq_rng;
    local longint unsigned state;

    function new(longint unsigned seed = 1);
      state = seed;
    endfunction

    function longint unsigned next64();
      longint unsigned z;
      state += 64'h9E37_79B9_7F4A_7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    // Draw an integer in lo..hi
    function int range(int lo, int hi);
      longint unsigned span;
      if (hi <= lo) return lo;
      span = unsigned'(longint'(hi) - longint'(lo) + 1);
      return int'(longint'(lo) + longint'(next64() % span));
    endfunction

    // Draw a real in (0, 1]
    function real uniform();
      return (real'(next64() >> 11) + 1.0) / 9007199254740992.0;
    endfunction
  endclass

  // Derive a model seed from the plant seed
  function automatic longint unsigned derive_seed(longint unsigned seed, int unsigned stream);
    amq_rng mix;
    mix = new(seed ^ (64'(stream) * 64'hD1B5_4A32_D192_ED03));
    return mix.next64();
  endfunction

  // 100BASE-TX scrambler, x^11 + x^9 + 1
  class scrambler;
    local bit [10:0] state;

    function new(int unsigned seed = 32'h7FF);
      load(seed);
    endfunction

    // Load a nonzero state
    function void load(int unsigned seed);
      state = seed[10:0];
      if (state == '0) state = 11'h001;
    endfunction

    function bit scramble(bit plain);
      bit key;
      key   = state[10] ^ state[8];
      state = {state[9:0], key};
      return plain ^ key;
    endfunction
  endclass

  // Far-end transmitter
  class transmitter;
    typedef enum int {
      TX_GAP,
      TX_J,
      TX_K,
      TX_FRAME,
      TX_T,
      TX_R
    } tx_state_e;

    // Configuration
    real amplitude = 1.0;
    bit frames_on = 1'b1;
    int frame_min_octets = 64;
    int frame_max_octets = 1518;
    int gap_min_octets = 12;
    int gap_max_octets = 96;

    // Statistics
    longint frames_sent;
    longint runs_sent;

    // Symbol record, indexed by symbol number modulo SYMBOL_HISTORY
    local byte levels[SYMBOL_HISTORY];
    local real times[SYMBOL_HISTORY];
    local longint next_index;

    // Time base
    local real ppm_offset;
    local real period_ns;
    local longint anchor_index;
    local real anchor_ns;

    // Encoder state
    local amq_rng rng;
    local scrambler scram;
    local tx_state_e state;
    local int gap_left;
    local int nibbles_left;
    local int nibble_count;
    local bit [7:0] octet;
    local bit [4:0] group;
    local int group_bits;
    local int mlt_phase;

    // Unbalanced run injection
    local longint run_at;
    local int run_length;
    local int run_level;
    local int run_left;
    local bit run_pending;
    local bit run_exit;

    function new(longint unsigned seed = 1);
      rng = new(seed);
      scram = new(unsigned'(rng.range(1, 2047)));
      ppm_offset = 0.0;
      period_ns = SYMBOL_NS;
      anchor_index = 0;
      anchor_ns = 0.0;
      next_index = 0;
      state = TX_GAP;
      gap_left = 2 * rng.range(gap_min_octets, gap_max_octets);
      mlt_phase = 0;
      run_at = -1;
    endfunction

    // Set the far-end start time, before the first symbol
    function void set_start(real time_ns);
      if (next_index != 0) begin
        report_error("transmitter start time set after the first symbol");
        return;
      end
      anchor_ns = time_ns;
    endfunction

    // Set the far-end frequency offset from the next symbol on
    function void set_ppm(real offset_ppm);
      anchor_ns = symbol_time(next_index);
      anchor_index = next_index;
      ppm_offset = offset_ppm;
      period_ns = SYMBOL_NS / (1.0 + offset_ppm * 1.0e-6);
    endfunction

    function real ppm();
      return ppm_offset;
    endfunction

    function real period();
      return period_ns;
    endfunction

    // Hold one level for a run of symbols
    //
    // From symbol at_symbol on, the line steps through MLT-3 onto the requested level (+1, 0
    // or -1), holds it for exactly length symbols and steps off. The code-group stream and the
    // scrambler pause meanwhile.
    function void inject_run(longint at_symbol, int length, int held_level = 1);
      if (length <= 0) begin
        report_error("a run needs a positive length");
        return;
      end
      run_at = at_symbol;
      run_length = length;
      run_level = (held_level > 0) ? 1 : (held_level < 0) ? -1 : 0;
      run_left = 0;
      run_pending = 1'b1;
    endfunction

    // Launch time of a symbol
    function real symbol_time(longint index);
      if (index < next_index && index >= next_index - longint'(SYMBOL_HISTORY) && index >= 0)
        return times[slot(index)];
      return anchor_ns + real'(index - anchor_index) * period_ns;
    endfunction

    // Level of a recorded symbol, 0 before the start
    function int level(longint index);
      if (index < 0) return 0;
      if (index >= next_index || index < next_index - longint'(SYMBOL_HISTORY)) begin
        report_error($sformatf("symbol %0d is not in the transmit record", index));
        return 0;
      end
      return int'(levels[slot(index)]);
    endfunction

    function longint symbols_sent();
      return next_index;
    endfunction

    // Ring position of a symbol
    local function int slot(longint index);
      return int'(index & SYMBOL_MASK);
    endfunction

    // Index of the symbol whose time slot holds time_ns, and the position in it (0 to 1)
    function longint index_at(real time_ns, output real position);
      real symbols;
      real whole;
      symbols = (time_ns - anchor_ns) / period_ns;
      whole = $floor(symbols);
      position = symbols - whole;
      return anchor_index + longint'(whole);
    endfunction

    // Generate every symbol launched up to time_ns
    function void run_until(real time_ns);
      while (anchor_ns + real'(next_index - anchor_index) * period_ns <= time_ns) begin
        send_symbol();
      end
    endfunction

    local function void send_symbol();
      times[slot(next_index)]  = anchor_ns + real'(next_index - anchor_index) * period_ns;
      levels[slot(next_index)] = byte'(next_level());
      next_index++;
    endfunction

    local function int next_level();
      // Step onto the run level, hold it, and step off
      //
      // The steps on and off are forced so that the run is exactly run_length symbols long.
      if (run_pending && next_index >= run_at) begin
        mlt_phase = (mlt_phase + 1) % 4;
        if (mlt_level() == run_level) begin
          run_pending = 1'b0;
          run_left = run_length - 1;
          run_exit = 1'b1;
          runs_sent++;
        end
        return mlt_level();
      end
      if (run_left > 0) begin
        run_left--;
        return mlt_level();
      end
      if (run_exit) begin
        run_exit  = 1'b0;
        mlt_phase = (mlt_phase + 1) % 4;
        return mlt_level();
      end

      // Scramble the next code-group bit
      if (group_bits == 0) begin
        group = next_group();
        group_bits = 5;
      end
      group_bits--;
      if (scram.scramble(group[group_bits])) mlt_phase = (mlt_phase + 1) % 4;
      return mlt_level();
    endfunction

    local function int mlt_level();
      case (mlt_phase)
        1: return 1;
        3: return -1;
        default: return 0;
      endcase
    endfunction

    local function bit [4:0] next_group();
      case (state)
        TX_J: begin
          state = TX_K;
          return CODE_J;
        end
        TX_K: begin
          state = TX_FRAME;
          nibbles_left = 2 * (PREAMBLE_OCTETS + rng.range(frame_min_octets, frame_max_octets));
          nibble_count = 0;
          return CODE_K;
        end
        TX_FRAME: begin
          nibbles_left--;
          if (nibbles_left == 0) state = TX_T;
          return CODE_DATA[next_nibble()];
        end
        TX_T: begin
          state = TX_R;
          return CODE_T;
        end
        TX_R: begin
          state = TX_GAP;
          gap_left = 2 * rng.range(gap_min_octets, gap_max_octets);
          frames_sent++;
          return CODE_R;
        end
        default: begin
          if (gap_left > 0) gap_left--;
          if (gap_left == 0 && frames_on) state = TX_J;
          return CODE_IDLE;
        end
      endcase
    endfunction

    // Preamble and SFD, then random octets, low nibble first
    local function int next_nibble();
      int nibble;
      if (nibble_count % 2 == 0) begin
        if (nibble_count < 2 * (PREAMBLE_OCTETS - 1)) octet = 8'h55;
        else if (nibble_count < 2 * PREAMBLE_OCTETS) octet = 8'hD5;
        else octet = 8'(rng.next64());
        nibble = int'(octet[3:0]);
      end else begin
        nibble = int'(octet[7:4]);
      end
      nibble_count++;
      return nibble;
    endfunction
  endclass

  // Cable pulse response
  class cable;
    string file_name;
    bit connected;
    int oversample;
    int points;
    real zero_index;
    real peak_index;

    // Fixed arrays, because dynamic arrays and handles read in the per-sample loop tripled
    // the run time in Verilator
    local real pulse[PULSE_POINTS_MAX];
    local real slope[PULSE_POINTS_MAX];
    local real points_per_ns;
    local real lead_ns;

    // Symbols on the line, indexed by symbol number modulo LINE_HISTORY
    local byte line_levels[LINE_HISTORY];
    local real line_times[LINE_HISTORY];
    local longint line_next;

    function new();
      connected = 1'b0;
      oversample = 1;
      points = 0;
      zero_index = 0.0;
      peak_index = 0.0;
      points_per_ns = 1.0 / SYMBOL_NS;
      line_next = 0;
    endfunction

    // Load a pulse file and connect the cable
    function bit load(string path);
      int fd;
      int count;
      int header_os;
      int header_points;
      real header_zero;
      real header_peak;
      bit peak_given;
      string text;
      string keyword;
      real value;
      int largest;

      fd = $fopen(path, "r");
      if (fd == 0) begin
        report_error($sformatf("cannot open cable file %s", path));
        return 1'b0;
      end

      // Read comments up to the OS N T0 line
      header_os = 0;
      header_points = 0;
      peak_given = 1'b0;
      while (header_os == 0) begin
        if ($fgets(text, fd) == 0) break;
        if (text.len() == 0) continue;
        if (text[0] == "#") begin
          if (!peak_given) peak_given = find_peak(text, header_peak);
        end else if (text.len() > 1) begin
          // Accept the line with or without its OS keyword
          count = $sscanf(text, "%d %d %f", header_os, header_points, header_zero);
          if (count != 3) begin
            count = $sscanf(text, "%s %d %d %f", keyword, header_os, header_points, header_zero);
            count = (count == 4) ? 3 : 0;
          end
          if (count != 3 || header_os <= 0 || header_points < 2 ||
              header_points > PULSE_POINTS_MAX ||
              header_points / header_os > LINE_HISTORY / 2) begin
            report_error($sformatf("%s: bad header line '%s'", path, text));
            $fclose(fd);
            return 1'b0;
          end
        end
      end
      if (header_os == 0) begin
        report_error($sformatf("%s: no OS N T0 line", path));
        $fclose(fd);
        return 1'b0;
      end

      // Read the points
      largest = 0;
      for (int i = 0; i < header_points; i++) begin
        if ($fgets(text, fd) == 0 || $sscanf(text, "%f", value) != 1) begin
          report_error($sformatf("%s: %0d points instead of %0d", path, i, header_points));
          $fclose(fd);
          return 1'b0;
        end
        pulse[i] = value;
        if (magnitude(value) > magnitude(pulse[largest])) largest = i;
      end
      $fclose(fd);

      // Precompute the interpolation slopes
      for (int i = 0; i < header_points - 1; i++) slope[i] = pulse[i+1] - pulse[i];
      slope[header_points-1] = 0.0;

      file_name = path;
      oversample = header_os;
      points = header_points;
      zero_index = header_zero;
      points_per_ns = real'(header_os) / SYMBOL_NS;
      lead_ns = header_zero / points_per_ns;

      // Take the header peak unless it disagrees with the largest point
      if (peak_given && magnitude(header_peak - real'(largest)) <= 0.5 * real'(header_os)) begin
        peak_index = header_peak;
      end else if (peak_given) begin
        $display("cable %s: header peak %0.1f is off, using point %0d", path, header_peak, largest);
        peak_index = real'(largest);
      end else begin
        $display("cable %s: no peak in the header, using point %0d", path, largest);
        peak_index = real'(largest);
      end
      connected = 1'b1;
      $display("cable %s: %0d points at %0d per symbol, t=0 at %0.1f, peak %0.1f (%0.3f ns)", path,
               header_points, header_os, header_zero, peak_index, peak_ns());
      return 1'b1;
    endfunction

    local function real magnitude(real value);
      return (value < 0.0) ? -value : value;
    endfunction

    // First number after the word peak in a comment line
    local function bit find_peak(string text, output real peak);
      string lower;
      int start;
      lower = text.tolower();
      peak  = 0.0;
      start = -1;
      for (int i = 0; i + 4 <= lower.len(); i++) begin
        if (lower.substr(i, i + 3) == "peak") begin
          start = i + 4;
          break;
        end
      end
      if (start < 0) return 1'b0;
      for (int i = start; i < lower.len(); i++) begin
        if (lower[i] >= "0" && lower[i] <= "9") begin
          return $sscanf(lower.substr(i, lower.len() - 1), "%f", peak) == 1;
        end
      end
      return 1'b0;
    endfunction

    function void disconnect();
      connected = 1'b0;
    endfunction

    function void connect();
      if (points == 0) report_error("cable connected with no pulse loaded");
      else connected = 1'b1;
    endfunction

    // Peak time after the symbol launch
    function real peak_ns();
      return (peak_index - zero_index) / points_per_ns;
    endfunction

    // Time before the launch at which the pulse starts
    function real lead();
      return lead_ns;
    endfunction

    // Pulse value at a time after the launch
    function real pulse_at(real offset_ns);
      real position;
      int  i;
      position = offset_ns * points_per_ns + zero_index;
      if (points == 0 || position < 0.0 || position > real'(points - 1)) return 0.0;
      i = $rtoi(position);
      return pulse[i] + (position - real'(i)) * slope[i];
    endfunction

    // Put the transmitter's new symbols on the line
    function void take(transmitter tx);
      int slot;
      while (line_next < tx.symbols_sent()) begin
        slot = int'(line_next & LINE_MASK);
        line_levels[slot] = byte'(tx.level(line_next));
        line_times[slot] = tx.symbol_time(line_next);
        line_next++;
      end
    endfunction

    // Received waveform at time_ns, summed over the symbols in the pulse span
    function real received(real time_ns);
      real sum;
      real position;
      real last;
      longint index;
      longint oldest;
      int slot;
      int i;
      if (!connected) return 0.0;
      sum = 0.0;
      last = real'(points - 1);
      oldest = line_next - longint'(LINE_HISTORY) + 1;
      if (oldest < 0) oldest = 0;
      for (index = line_next - 1; index >= oldest; index--) begin
        slot = int'(index & LINE_MASK);
        position = (time_ns - line_times[slot]) * points_per_ns + zero_index;
        if (position > last) break;
        if (line_levels[slot] != 0 && position >= 0.0) begin
          i = $rtoi(position);
          sum += real'(line_levels[slot]) * (pulse[i] + (position - real'(i)) * slope[i]);
        end
      end
      return sum;
    endfunction
  endclass

  // Line transformer, first-order high-pass
  //
  // Discretized on the actual sample times: y(i) = a(i) * y(i-1) + x(i) - x(i-1), with
  // a(i) = exp(-2 pi fc (t(i) - t(i-1))). This is exact for an input that steps at the sample
  // times. For a smooth input the droop it adds is off by about pi fc T (0.5% at 200 kHz).
  class transformer;
    local real corner;
    local real decay[3];
    local real last_in;
    local real last_out;

    function new(real hz = 0.0);
      set_corner(hz);
    endfunction

    // Set the corner frequency, 0 for none
    function void set_corner(real hz);
      corner = hz;
      for (int step = -1; step <= 1; step++) begin
        decay[step+1] = $exp(-TWO_PI * hz * (SYMBOL_NS + real'(step) * PI_STEP_NS) * 1.0e-9);
      end
    endfunction

    function real corner_hz();
      return corner;
    endfunction

    function real filter(real value, real interval_ns, int step);
      real a;
      if (corner <= 0.0) return value;
      if (step >= -1 && step <= 1) a = decay[step+1];
      else a = $exp(-TWO_PI * corner * interval_ns * 1.0e-9);
      last_out = a * last_out + value - last_in;
      last_in  = value;
      return last_out;
    endfunction
  endclass

  // White Gaussian noise, Box-Muller
  class noise;
    real sigma;

    local amq_rng rng;
    local bit have_spare;
    local real spare;

    function new(longint unsigned seed = 1, real sigma_v = 0.0);
      rng   = new(seed);
      sigma = sigma_v;
    endfunction

    function real draw();
      real radius;
      real angle;
      if (sigma == 0.0) return 0.0;
      if (have_spare) begin
        have_spare = 1'b0;
        return sigma * spare;
      end
      radius = $sqrt(-2.0 * $ln(rng.uniform()));
      angle = TWO_PI * rng.uniform();
      spare = radius * $sin(angle);
      have_spare = 1'b1;
      return sigma * radius * $cos(angle);
    endfunction
  endclass

  // Drifting, amplitude-modulated tone
  class tone;
    real amplitude;
    real frequency_hz;
    real drift_hz_per_s;
    real phase_rad;
    real am_depth;
    real am_rate_hz;
    real on_ns;
    real off_ns;

    function new(real amplitude_v, real start_hz, real drift = 0.0, real start_ns = 0.0,
                 real stop_ns = 1.0e30);
      amplitude = amplitude_v;
      frequency_hz = start_hz;
      drift_hz_per_s = drift;
      phase_rad = 0.0;
      am_depth = 0.0;
      am_rate_hz = 0.0;
      on_ns = start_ns;
      off_ns = stop_ns;
    endfunction

    function bit active(real time_ns);
      return time_ns >= on_ns && time_ns < off_ns;
    endfunction

    // Phase in radians, counted from on_ns
    function real phase(real time_ns);
      real seconds;
      seconds = (time_ns - on_ns) * 1.0e-9;
      return phase_rad + TWO_PI * seconds * (frequency_hz + 0.5 * drift_hz_per_s * seconds);
    endfunction

    function real frequency(real time_ns);
      return frequency_hz + drift_hz_per_s * (time_ns - on_ns) * 1.0e-9;
    endfunction

    function real envelope(real time_ns);
      if (am_depth == 0.0) return amplitude;
      return amplitude * (1.0 + am_depth * $sin(TWO_PI * am_rate_hz * (time_ns - on_ns) * 1.0e-9));
    endfunction

    function real value(real time_ns);
      if (!active(time_ns)) return 0.0;
      return envelope(time_ns) * $cos(phase(time_ns));
    endfunction
  endclass

  // Impulsive bursts at inverter switching edges
  class burst;
    real amplitude;
    real rate_hz;
    real length_ns;
    real ring_hz;
    real decay_ns;
    real first_ns;
    real off_ns;
    bit  alternate;

    function new(real amplitude_v, real edges_per_s, real length = 40.0, real ring = 30.0e6,
                 real start_ns = 0.0);
      amplitude = amplitude_v;
      rate_hz = edges_per_s;
      length_ns = length;
      ring_hz = ring;
      decay_ns = length / 3.0;
      first_ns = start_ns;
      off_ns = 1.0e30;
      alternate = 1'b1;
    endfunction

    // Damped oscillation after each edge, sign alternating with the edge direction
    function real value(real time_ns);
      real period_ns;
      real edge_count;
      real since;
      real envelope;
      if (rate_hz <= 0.0 || time_ns < first_ns || time_ns >= off_ns) return 0.0;
      period_ns = 1.0e9 / rate_hz;
      edge_count = $floor((time_ns - first_ns) / period_ns);
      since = time_ns - first_ns - edge_count * period_ns;
      if (since >= length_ns) return 0.0;
      envelope = amplitude * $exp(-since / decay_ns);
      if (alternate && longint'(edge_count) % 2 == 1) envelope = -envelope;
      return envelope * $sin(TWO_PI * ring_hz * since * 1.0e-9);
    endfunction
  endclass

  // PGA and ADC
  class pga_adc;
    local real gain_table[PGA_CODES];
    local int codes[PGA_LAT];
    local int last_known;
    local bit seen;

    // Gain applied to the latest sample
    real gain;
    int gain_code;

    function new();
      for (int code = 0; code < PGA_CODES; code++) begin
        gain_table[code] = 10.0 ** (real'(code - PGA_ZERO_DB) / 20.0);
      end
      last_known = PGA_RESET;
      for (int k = 0; k < PGA_LAT; k++) codes[k] = PGA_RESET;
      gain = gain_table[PGA_RESET];
      gain_code = PGA_RESET;
    endfunction

    function real gain_of(int code);
      return gain_table[code];
    endfunction

    // Convert one sample
    //
    // The port code is the value of the cycle before this sample's. It applies PGA_LAT - 1
    // calls later, to the sample PGA_LAT cycles after the cycle that showed it.
    function int convert(real line_v, int port_code);
      real scaled;
      if (port_code >= 0 && port_code < PGA_CODES) begin
        last_known = port_code;
        seen = 1'b1;
      end else if (seen) begin
        report_error("pga_gain unknown after reset");
        seen = 1'b0;
      end
      for (int k = PGA_LAT - 1; k > 0; k--) codes[k] = codes[k-1];
      codes[0] = last_known;
      gain_code = codes[PGA_LAT-1];
      gain = gain_table[gain_code];

      // Quantize
      scaled = ADC_SCALE * gain * line_v;
      if (scaled >= real'(ADC_MAX)) return ADC_MAX;
      if (scaled <= real'(ADC_MIN)) return ADC_MIN;
      return int'(scaled);
    endfunction
  endclass

  // Receiver clock, physical edge times
  class timebase;
    real now_ns;
    real interval_ns;
    longint edge_count;
    int step;
    int code;
    bit known;

    function new();
      now_ns = 0.0;
      interval_ns = SYMBOL_NS;
      edge_count = -1;
      step = 0;
      code = 0;
      known = 1'b0;
    endfunction

    // Place the next edge from the pi_code seen at it, -1 when unknown
    function void advance(int pi_code);
      string text;
      step = 0;
      if (pi_code >= 0) begin
        if (known) begin
          step = ((pi_code - code + PI_CODES + PI_CODES / 2) % PI_CODES) - PI_CODES / 2;
          if (step > 1 || step < -1) begin
            text = $sformatf("pi_code stepped from %0d to %0d", code, pi_code);
            report_error($sformatf("%s before edge %0d", text, edge_count + 1));
          end
        end
        code  = pi_code;
        known = 1'b1;
      end else if (known) begin
        report_error($sformatf("pi_code unknown before edge %0d", edge_count + 1));
        known = 1'b0;
      end
      interval_ns = SYMBOL_NS + real'(step) * PI_STEP_NS;
      if (edge_count >= 0) now_ns += interval_ns;
      edge_count++;
    endfunction
  endclass

  // Truth of every sample, indexed by the cycle that presents it on adc_data
  class truth;
    local longint indices[SAMPLE_HISTORY];
    local real phases[SAMPLE_HISTORY];
    local real times[SAMPLE_HISTORY];
    local real tones[SAMPLE_HISTORY];
    local real gains[SAMPLE_HISTORY];
    local byte levels[SAMPLE_HISTORY];
    local byte bits[SAMPLE_HISTORY];
    local shortint codes[SAMPLE_HISTORY];
    local longint newest;

    function new();
      newest = -1;
    endfunction

    function void record(longint cycle, longint symbol_index, real symbol_phase, int symbol_level,
                         int bit_value, real edge_ns, real tone_v, real gain_value, int adc_code);
      int slot;
      slot = int'(cycle & SAMPLE_MASK);
      indices[slot] = symbol_index;
      phases[slot] = symbol_phase;
      levels[slot] = byte'(symbol_level);
      bits[slot] = byte'(bit_value);
      times[slot] = edge_ns;
      tones[slot] = tone_v;
      gains[slot] = gain_value;
      codes[slot] = shortint'(adc_code);
      newest = cycle;
    endfunction

    function int slot_of(longint cycle);
      if (cycle > newest || cycle <= newest - longint'(SAMPLE_HISTORY) || cycle < 0) begin
        report_error($sformatf("no truth for cycle %0d (newest %0d)", cycle, newest));
        return 0;
      end
      return int'(cycle & SAMPLE_MASK);
    endfunction

    function longint index(longint cycle);
      return indices[slot_of(cycle)];
    endfunction

    function real phase(longint cycle);
      return phases[slot_of(cycle)];
    endfunction

    function int level(longint cycle);
      return int'(levels[slot_of(cycle)]);
    endfunction

    function int mlt_bit(longint cycle);
      return int'(bits[slot_of(cycle)]);
    endfunction

    function real time_ns(longint cycle);
      return times[slot_of(cycle)];
    endfunction

    function real tone_value(longint cycle);
      return tones[slot_of(cycle)];
    endfunction

    function real gain(longint cycle);
      return gains[slot_of(cycle)];
    endfunction

    function int code(longint cycle);
      return int'(codes[slot_of(cycle)]);
    endfunction
  endclass

  // ADC codes that stand in for the line, for tests that drive the port directly
  virtual class code_source;
    pure virtual function int next(longint at_cycle);
  endclass

  // Whole plant, stepped once per receiver cycle
  class amq_plant;
    transmitter tx;
    cable channel;
    transformer magnetics;
    noise awgn;
    tone tones[$];
    burst bursts[$];
    code_source codes;
    pga_adc adc;
    timebase clock;
    truth record;

    // Cycle of the latest sample
    longint cycle;

    local transformer tone_magnetics;
    local longint unsigned seed;

    function new(longint unsigned seed_value = 1);
      seed = seed_value;
      tx = new(derive_seed(seed_value, 1));
      channel = new();
      magnetics = new();
      tone_magnetics = new();
      awgn = new(derive_seed(seed_value, 2));
      adc = new();
      clock = new();
      record = new();
      cycle = -1;
    endfunction

    function longint unsigned plant_seed();
      return seed;
    endfunction

    // Set the transformer corner, 0 for none
    function void set_transformer(real corner_hz);
      magnetics.set_corner(corner_hz);
      tone_magnetics.set_corner(corner_hz);
    endfunction

    function tone add_tone(real amplitude_v, real start_hz, real drift_hz_per_s = 0.0,
                           real on_ns = 0.0, real off_ns = 1.0e30);
      tone added;
      added = new(amplitude_v, start_hz, drift_hz_per_s, on_ns, off_ns);
      tones.push_back(added);
      return added;
    endfunction

    function burst add_burst(real amplitude_v, real edges_per_s, real length_ns = 40.0,
                             real ring_hz = 30.0e6, real first_ns = 0.0);
      burst added;
      added = new(amplitude_v, edges_per_s, length_ns, ring_hz, first_ns);
      bursts.push_back(added);
      return added;
    endfunction

    // Produce the ADC code for the next cycle
    //
    // Both codes are the port values of the cycle before the sample's, as seen at the edge
    // that starts it, or -1 when unknown.
    function int step(int pga_code, int pi_code);
      real now;
      real signal;
      real tone_sum;
      real other;
      real line_v;
      real tone_v;
      real position;
      longint index;
      int level;
      int code;

      // Place the edge
      clock.advance(pi_code);
      now = clock.now_ns;
      cycle++;

      // Line signal
      tx.run_until(now + channel.lead() + SYMBOL_NS);
      channel.take(tx);
      signal   = tx.amplitude * channel.received(now);

      // Interference
      tone_sum = 0.0;
      foreach (tones[k]) tone_sum += tones[k].value(now);
      other = 0.0;
      foreach (bursts[k]) other += bursts[k].value(now);

      // Transformer, noise, PGA and ADC
      line_v = magnetics.filter(signal + tone_sum + other, clock.interval_ns, clock.step) +
          awgn.draw();
      tone_v = tone_magnetics.filter(tone_sum, clock.interval_ns, clock.step);
      code = adc.convert(line_v, pga_code);
      if (codes != null) code = codes.next(cycle);

      // Truth symbol and phase
      index = tx.index_at(now - channel.peak_ns() + 0.5 * tx.period(), position);
      level = tx.level(index);
      record.record(cycle, index, PI_CODES * position, level, int'(level != tx.level(index - 1)),
                    now, tone_v, adc.gain, code);
      return code;
    endfunction

    // Truth for the sample presented in a cycle
    function longint truth_index(longint at_cycle);
      return record.index(at_cycle);
    endfunction

    function int truth_symbol(longint at_cycle);
      return record.level(at_cycle);
    endfunction

    function int truth_bit(longint at_cycle);
      return record.mlt_bit(at_cycle);
    endfunction

    function real truth_phase(longint at_cycle);
      return record.phase(at_cycle);
    endfunction

    function real sample_time(longint at_cycle);
      return record.time_ns(at_cycle);
    endfunction

    function real sample_gain(longint at_cycle);
      return record.gain(at_cycle);
    endfunction

    function int sample_code(longint at_cycle);
      return record.code(at_cycle);
    endfunction

    // Known tone component after the transformer, in line volts
    function real tone_line(longint at_cycle);
      return record.tone_value(at_cycle);
    endfunction

    // Known tone component at the ADC, in codes before rounding
    function real tone_adc(longint at_cycle);
      return ADC_SCALE * record.gain(at_cycle) * record.tone_value(at_cycle);
    endfunction
  endclass

endpackage

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
