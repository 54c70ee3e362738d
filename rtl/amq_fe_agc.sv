// Front-end AGC and signal detect

module amq_fe_agc
  import amq_pkg::*;
#(
    localparam int GAIN_W    = 12,  // U2.10 compensation factor
    localparam int GAIN_FRAC = 10
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // input register, slicer level and erasures
    input  logic signed [ ADC_W-1:0] adc_sample,
    input  level_t                   slicer_level,
    input  logic                     symbol_valid,
    input  logic                     symbol_erase,
    // sequencer
    input  logic                     agc_run,
    input  logic                     agc_track,
    input  logic                     init,
    // configuration
    input  logic                     agc_en,
    input  logic        [       7:0] agc_target,
    input  logic        [       7:0] agc_deadband,
    input  logic        [       7:0] agc_track_deadband,
    input  logic        [       3:0] agc_window,
    input  logic        [       3:0] agc_settle,
    input  logic        [       7:0] agc_clip_limit,
    input  logic        [      15:0] sd_threshold,
    input  logic        [      15:0] sd_dwell,
    // gain control and status
    output logic        [ PGA_W-1:0] pga_gain,
    output logic                     agc_step,
    output logic                     agc_limit,
    output logic                     agc_settled,
    output logic                     signal_detect,
    // compensation factor for the sample in the subtraction register
    output logic        [GAIN_W-1:0] gain_factor,
    output logic                     gain_unity
);

  localparam int MAGNITUDE_W = ADC_W;
  localparam int SHIFT_FIELD_W = 4;
  localparam int WINDOW_SHIFT_MAX = 15;
  localparam int COUNT_W = WINDOW_SHIFT_MAX;
  localparam int SUM_W = MAGNITUDE_W + WINDOW_SHIFT_MAX;
  localparam int CLIP_W = 9;
  localparam int MEAN_W = 8;
  localparam int DISCARD_W = 3;
  localparam int DELTA_W = 5;
  localparam int DELTA_LIMIT = 8;
  localparam int LINE_SCALE_W = 10;
  localparam int LINE_W = MEAN_W + LINE_SCALE_W;
  localparam int SPAN_W = 16;
  localparam int SETTLE_W = 4;
  localparam int BAND_UNIT = 64;
  localparam int BAND_FRAC = 6;
  localparam int BAND_W = 9;
  localparam int LEVEL_ADC_W = LEVEL_W + GAIN_W;
  localparam int LOCK_PRODUCT_W = LEVEL_W + BAND_W;
  localparam int BOUND_W = LOCK_PRODUCT_W + GAIN_FRAC - BAND_FRAC;

  // Cycles from the input register to the broadcast of the same symbol
  localparam int CLIP_DELAY = BCAST_LAT - 1;

  // Samples still taken at the old gain after the step decision
  localparam logic [DISCARD_W-1:0] DISCARD_AFTER_STEP = DISCARD_W'(PGA_LAT + 1);

  localparam logic [GAIN_W-1:0] GAIN_UNITY = GAIN_W'(1 << GAIN_FRAC);
  localparam logic signed [ADC_W-1:0] ADC_MAX_CODE = {1'b0, {(ADC_W - 1) {1'b1}}};
  localparam logic signed [ADC_W-1:0] ADC_MIN_CODE = {1'b1, {(ADC_W - 1) {1'b0}}};
  localparam logic [PGA_W-1:0] PGA_MAX_CODE = '1;

  typedef logic signed [DELTA_W-1:0] delta_t;

  // Look up the inverse PGA step, round(1024 * 10^(-delta/20))
  function automatic logic [GAIN_W-1:0] gain_table(input delta_t delta);
    logic [GAIN_W-1:0] gain;
    case (delta)
      -5'sd8:  gain = 12'd2572;
      -5'sd7:  gain = 12'd2292;
      -5'sd6:  gain = 12'd2043;
      -5'sd5:  gain = 12'd1821;
      -5'sd4:  gain = 12'd1623;
      -5'sd3:  gain = 12'd1446;
      -5'sd2:  gain = 12'd1289;
      -5'sd1:  gain = 12'd1149;
      5'sd1:   gain = 12'd913;
      5'sd2:   gain = 12'd813;
      5'sd3:   gain = 12'd725;
      5'sd4:   gain = 12'd646;
      5'sd5:   gain = 12'd576;
      5'sd6:   gain = 12'd513;
      5'sd7:   gain = 12'd457;
      5'sd8:   gain = 12'd408;
      default: gain = GAIN_UNITY;
    endcase
    return gain;
  endfunction

  // Look up the line referral, round(256 * 10^(-(code - 12)/20))
  function automatic logic [LINE_SCALE_W-1:0] line_scale(input logic [PGA_W-1:0] code);
    logic [LINE_SCALE_W-1:0] scale;
    case (code)
      5'd0:    scale = 10'd1019;
      5'd1:    scale = 10'd908;
      5'd2:    scale = 10'd810;
      5'd3:    scale = 10'd722;
      5'd4:    scale = 10'd643;
      5'd5:    scale = 10'd573;
      5'd6:    scale = 10'd511;
      5'd7:    scale = 10'd455;
      5'd8:    scale = 10'd406;
      5'd9:    scale = 10'd362;
      5'd10:   scale = 10'd322;
      5'd11:   scale = 10'd287;
      5'd12:   scale = 10'd256;
      5'd13:   scale = 10'd228;
      5'd14:   scale = 10'd203;
      5'd15:   scale = 10'd181;
      5'd16:   scale = 10'd162;
      5'd17:   scale = 10'd144;
      5'd18:   scale = 10'd128;
      5'd19:   scale = 10'd114;
      5'd20:   scale = 10'd102;
      5'd21:   scale = 10'd91;
      5'd22:   scale = 10'd81;
      5'd23:   scale = 10'd72;
      5'd24:   scale = 10'd64;
      5'd25:   scale = 10'd57;
      5'd26:   scale = 10'd51;
      5'd27:   scale = 10'd46;
      5'd28:   scale = 10'd41;
      5'd29:   scale = 10'd36;
      5'd30:   scale = 10'd32;
      default: scale = 10'd29;
    endcase
    return scale;
  endfunction

  // Clamp the gain change since lock to the table
  function automatic delta_t clamp_delta(input logic [PGA_W-1:0] code,
                                         input logic [PGA_W-1:0] reference);
    logic signed [PGA_W:0] difference;
    delta_t clamped;
    difference = $signed({1'b0, code}) - $signed({1'b0, reference});
    if (difference > (PGA_W + 1)'(DELTA_LIMIT)) clamped = DELTA_W'(DELTA_LIMIT);
    else if (difference < -(PGA_W + 1)'(DELTA_LIMIT)) clamped = -DELTA_W'(DELTA_LIMIT);
    else clamped = DELTA_W'(difference);
    return clamped;
  endfunction

  // Measure magnitude and clipping
  logic [MAGNITUDE_W-1:0] magnitude;
  logic clipped;

  assign magnitude = adc_sample[ADC_W-1] ? -adc_sample : adc_sample;
  assign clipped   = (adc_sample == ADC_MAX_CODE) || (adc_sample == ADC_MIN_CODE);

  // Accumulate the window
  logic [SHIFT_FIELD_W-1:0] window_shift;
  logic [COUNT_W-1:0] window_count;
  logic [SUM_W-1:0] window_sum;
  logic [CLIP_W-1:0] window_clips;
  logic [DISCARD_W-1:0] discard_count;
  logic [COUNT_W-1:0] window_final;
  logic [SUM_W-1:0] sum_next;
  logic [CLIP_W-1:0] clips_next;
  logic accumulate;
  logic in_window;
  logic window_last;
  logic step_now;

  assign window_final = {COUNT_W{1'b1}} >> (SHIFT_FIELD_W'(WINDOW_SHIFT_MAX) - window_shift);
  assign accumulate = (discard_count == '0);
  assign in_window = accumulate && !step_now;
  assign window_last = in_window && (window_count == window_final);
  assign sum_next = window_sum + SUM_W'(magnitude);

  // Discard the input register's reset value, so that the first window
  // starts with the sample captured at the edge that ends reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_shift <= CFG_RESET.agc_window;
      window_count <= '0;
      window_sum <= '0;
      discard_count <= DISCARD_W'(1);
    end else if (step_now) begin
      window_shift <= agc_window;
      window_count <= '0;
      window_sum <= '0;
      discard_count <= DISCARD_AFTER_STEP;
    end else if (!accumulate) begin
      discard_count <= discard_count - DISCARD_W'(1);
    end else if (window_last) begin
      window_shift <= agc_window;
      window_count <= '0;
      window_sum   <= '0;
    end else begin
      window_count <= window_count + COUNT_W'(1);
      window_sum   <= sum_next;
    end
  end

  // Delay the clip flags of window samples to the broadcast of their symbol.
  // A step flushes the line, because its samples were taken at the old gain.
  logic [CLIP_DELAY-1:0] clip_line;
  logic clip_counted;

  always_ff @(posedge clk) begin
    if (!rst_n || step_now) clip_line <= '0;
    else clip_line <= {clip_line[CLIP_DELAY-2:0], clipped && in_window};
  end

  // Count the clips of symbols that are not erased
  assign clip_counted = clip_line[CLIP_DELAY-1] && !(symbol_valid && symbol_erase);
  assign clips_next   = window_clips + CLIP_W'(clip_counted && (window_clips != '1));

  always_ff @(posedge clk) begin
    if (!rst_n || step_now || window_last) window_clips <= '0;
    else if (clip_counted) window_clips <= clips_next;
  end

  // Capture code and level at lock
  logic track_on;
  logic [PGA_W-1:0] lock_code;
  level_t lock_level;

  always_ff @(posedge clk) begin
    if (!rst_n) track_on <= 1'b0;
    else track_on <= agc_track;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_code  <= PGA_W'(PGA_RESET);
      lock_level <= '0;
    end else if (agc_track && !track_on) begin
      lock_code  <= pga_gain;
      lock_level <= slicer_level;
    end
  end

  // Register the window result and tracking operands
  logic result_valid;
  logic result_track;
  logic [MEAN_W-1:0] result_mean;
  logic [CLIP_W-1:0] result_clips;
  logic [SHIFT_FIELD_W-1:0] result_shift;
  level_t level_sample;
  logic [GAIN_W-1:0] level_factor;
  logic [BOUND_W-1:0] track_upper;
  logic [BOUND_W-1:0] track_lower;
  logic [BAND_W-1:0] band_upper;
  logic [BAND_W-1:0] band_lower;
  delta_t gain_delta;

  assign gain_delta = clamp_delta(pga_gain, lock_code);
  assign band_upper = BAND_W'(BAND_UNIT) + BAND_W'(agc_track_deadband);
  assign band_lower = (agc_track_deadband < 8'(BAND_UNIT)) ?
      BAND_W'(BAND_UNIT) - BAND_W'(agc_track_deadband) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) result_valid <= 1'b0;
    else result_valid <= window_last;
  end

  // The mean of a full window never exceeds 128, so it fits MEAN_W.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_track <= 1'b0;
      result_mean  <= '0;
      result_clips <= '0;
      result_shift <= '0;
      level_sample <= '0;
      level_factor <= GAIN_UNITY;
      track_upper  <= '0;
      track_lower  <= '0;
    end else if (window_last) begin
      result_track <= track_on;
      result_mean <= MEAN_W'(sum_next >> window_shift);
      result_clips <= clips_next;
      result_shift <= window_shift;
      level_sample <= slicer_level;
      level_factor <= gain_table(-gain_delta);
      track_upper <= {
        LOCK_PRODUCT_W'(lock_level) * LOCK_PRODUCT_W'(band_upper), (GAIN_FRAC - BAND_FRAC)'(0)
      };
      track_lower <= {
        LOCK_PRODUCT_W'(lock_level) * LOCK_PRODUCT_W'(band_lower), (GAIN_FRAC - BAND_FRAC)'(0)
      };
    end
  end

  // Decide the step
  logic normal_mode;
  logic track_mode;
  logic clip_over;
  logic mean_high;
  logic mean_low;
  logic [LEVEL_ADC_W-1:0] level_adc;
  logic level_high;
  logic level_low;
  logic want_down;
  logic want_up;
  logic down_blocked;
  logic up_blocked;
  logic limit_now;

  assign normal_mode = agc_en && agc_run && !agc_track;
  assign track_mode = agc_en && agc_track && track_on && result_track;
  assign clip_over = result_clips > CLIP_W'(agc_clip_limit);
  assign mean_high = {1'b0, result_mean} > ({1'b0, agc_target} + {1'b0, agc_deadband});
  assign mean_low = ({1'b0, result_mean} + {1'b0, agc_deadband}) < {1'b0, agc_target};
  assign level_adc = LEVEL_ADC_W'(level_sample) * LEVEL_ADC_W'(level_factor);
  assign level_high = BOUND_W'(level_adc) > track_upper;
  assign level_low = BOUND_W'(level_adc) < track_lower;

  assign want_down = result_valid &&
      ((normal_mode && (clip_over || mean_high)) || (track_mode && (clip_over || level_high)));
  assign want_up = result_valid && !want_down &&
      ((normal_mode && mean_low) || (track_mode && level_low));

  // Keep a tracking step inside the compensation table
  assign down_blocked = (pga_gain == '0) || (track_mode && (gain_delta == -DELTA_W'(DELTA_LIMIT)));
  assign up_blocked = (pga_gain == PGA_MAX_CODE) ||
      (track_mode && (gain_delta == DELTA_W'(DELTA_LIMIT)));
  assign step_now = (want_down && !down_blocked) || (want_up && !up_blocked);
  assign limit_now = (want_down && down_blocked) || (want_up && up_blocked);

  always_ff @(posedge clk) begin
    if (!rst_n) pga_gain <= PGA_W'(PGA_RESET);
    else if (step_now) pga_gain <= want_down ? pga_gain - PGA_W'(1) : pga_gain + PGA_W'(1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      agc_step  <= 1'b0;
      agc_limit <= 1'b0;
    end else begin
      agc_step  <= step_now;
      agc_limit <= limit_now;
    end
  end

  // Count settled windows
  logic [SETTLE_W-1:0] settle_count;
  logic [SETTLE_W-1:0] settle_next;

  assign settle_next = settle_count + SETTLE_W'(settle_count != '1);

  always_ff @(posedge clk) begin
    if (!rst_n || init || !agc_run || step_now) begin
      settle_count <= '0;
      agc_settled  <= 1'b0;
    end else if (result_valid) begin
      settle_count <= settle_next;
      agc_settled  <= settle_next >= agc_settle;
    end
  end

  // Compare the line-referred mean for signal detect
  logic [LINE_W-1:0] line_level;
  logic detect_valid;
  logic detect_above;
  logic [SHIFT_FIELD_W-1:0] detect_shift;
  logic [SPAN_W-1:0] below_span;
  logic [SPAN_W:0] span_sum;
  logic [SPAN_W-1:0] span_next;

  assign line_level = LINE_W'(result_mean) * LINE_W'(line_scale(pga_gain));
  assign span_sum   = {1'b0, below_span} + ((SPAN_W + 1)'(1) << detect_shift);
  assign span_next  = span_sum[SPAN_W] ? '1 : span_sum[SPAN_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) detect_valid <= 1'b0;
    else detect_valid <= result_valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      detect_above <= 1'b0;
      detect_shift <= '0;
    end else if (result_valid) begin
      detect_above <= line_level >= LINE_W'(sd_threshold);
      detect_shift <= result_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      signal_detect <= 1'b0;
      below_span <= '0;
    end else if (detect_valid) begin
      if (detect_above) begin
        signal_detect <= 1'b1;
        below_span <= '0;
      end else begin
        below_span <= span_next;
        if (span_next >= sd_dwell) signal_detect <= 1'b0;
      end
    end
  end

  // Delay the gain code to the sample in the input register
  logic [PGA_W-1:0] code_line [PGA_LAT+1];
  logic [PGA_LAT:0] step_line;

  always_ff @(posedge clk) begin
    if (!rst_n) step_line <= '0;
    else step_line <= {step_line[PGA_LAT-1:0], agc_step};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) code_line[0] <= PGA_W'(PGA_RESET);
    else if (agc_step) code_line[0] <= pga_gain;
  end

  for (genvar stage = 1; stage <= PGA_LAT; stage++) begin : g_code_line
    always_ff @(posedge clk) begin
      if (!rst_n) code_line[stage] <= PGA_W'(PGA_RESET);
      else if (step_line[stage-1]) code_line[stage] <= code_line[stage-1];
    end
  end

  // Reload the factor when the sample gain or tracking changes
  logic   factor_tracking;
  logic   factor_update;
  delta_t sample_delta;

  assign sample_delta  = clamp_delta(code_line[PGA_LAT], lock_code);
  assign factor_update = step_line[PGA_LAT] || (track_on != factor_tracking);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      factor_tracking <= 1'b0;
      gain_factor <= GAIN_UNITY;
      gain_unity <= 1'b1;
    end else if (factor_update) begin
      factor_tracking <= track_on;
      gain_factor <= track_on ? gain_table(sample_delta) : GAIN_UNITY;
      gain_unity <= !track_on || (sample_delta == '0);
    end
  end

endmodule
