// Tone acquisition scan

module amq_acq
  import amq_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          amq_dec_if.sink dec,
          amq_ctrl_if.acq ctrl,
          amq_reg_if.acq  regbus,
          amq_cell_if.acq cells
);

  typedef enum logic [1:0] {
    ACQ_OFF    = 2'd0,
    ACQ_REST   = 2'd1,
    ACQ_SCAN   = 2'd2,
    ACQ_DECIDE = 2'd3
  } acq_state_e;

  localparam int INDEX_W = $clog2(ACQ_DWELL);
  localparam int LANE_INDEX_W = $clog2(ACQ_LANES);
  localparam int BIN_W = $clog2(ACQ_BINS);
  localparam int GROUP_W = BIN_W - LANE_INDEX_W;
  localparam int REPEAT_W = 7;
  localparam int TAG_W = GROUP_W + 2;
  localparam int LANE_W = 24;
  localparam int LANE_FRAC = 10;
  localparam int COEF_LANE_W = 16;
  localparam int COEF_LANE_FRAC = 14;
  localparam int FLOOR_SUM_W = ACQ_POWER_W + BIN_W;
  localparam int RATIO_W = FLOOR_SUM_W + 16;
  localparam int CELL_INDEX_W = $clog2(CELLS);

  // Goertzel coefficients 2 cos(2 pi k / 128), s1.14. Bin 0 would need 2.0
  // and is never run, so its entry is clamped.
  localparam logic signed [COEF_LANE_W-1:0] GOERTZEL_COEF[ACQ_BINS] = '{
      16'sd32767,
      16'sd32729,
      16'sd32610,
      16'sd32413,
      16'sd32138,
      16'sd31786,
      16'sd31357,
      16'sd30853,
      16'sd30274,
      16'sd29622,
      16'sd28899,
      16'sd28106,
      16'sd27246,
      16'sd26320,
      16'sd25330,
      16'sd24279,
      16'sd23170,
      16'sd22006,
      16'sd20788,
      16'sd19520,
      16'sd18205,
      16'sd16846,
      16'sd15447,
      16'sd14010,
      16'sd12540,
      16'sd11039,
      16'sd9512,
      16'sd7962,
      16'sd6393,
      16'sd4808,
      16'sd3212,
      16'sd1608,
      16'sd0,
      -16'sd1608,
      -16'sd3212,
      -16'sd4808,
      -16'sd6393,
      -16'sd7962,
      -16'sd9512,
      -16'sd11039,
      -16'sd12540,
      -16'sd14010,
      -16'sd15447,
      -16'sd16846,
      -16'sd18205,
      -16'sd19520,
      -16'sd20788,
      -16'sd22006,
      -16'sd23170,
      -16'sd24279,
      -16'sd25330,
      -16'sd26320,
      -16'sd27246,
      -16'sd28106,
      -16'sd28899,
      -16'sd29622,
      -16'sd30274,
      -16'sd30853,
      -16'sd31357,
      -16'sd31786,
      -16'sd32138,
      -16'sd32413,
      -16'sd32610,
      -16'sd32729
  };

  acq_state_e                     state;
  acq_state_e                     state_next;
  logic                           scan_allowed;
  logic                           pulling;
  logic                           pulling_beside;
  logic                           start_scan;
  logic                           abort_scan;
  logic                           rest_clear;
  logic        [            15:0] rest_count;
  logic                           rest_done;

  logic        [             2:0] scan_average;
  logic                           feeding;
  logic                           feed;
  logic        [     INDEX_W-1:0] sample_index;
  logic        [     GROUP_W-1:0] group;
  logic        [    REPEAT_W-1:0] repetition;
  logic        [    REPEAT_W-1:0] repetition_last;
  logic        [       TAG_W-1:0] feed_tag;

  logic signed [        EQ_W+1:0] error_wide;
  logic signed [        EQ_W+1:0] safe_limit;
  logic                           decision_safe;
  eq_t                            scan_input;
  eq_t                            sample;
  logic                           sample_valid;
  logic                           sample_first;
  logic                           sample_last;
  logic        [       TAG_W-1:0] sample_tag;
  logic        [     GROUP_W-1:0] sample_group;

  logic signed [ COEF_LANE_W-1:0] lane_coef       [ACQ_LANES];
  logic signed [      LANE_W-1:0] lane_state1     [ACQ_LANES];
  logic signed [      LANE_W-1:0] lane_state2     [ACQ_LANES];
  logic        [   ACQ_LANES-1:0] lane_clip;

  logic                           capture;
  logic        [       TAG_W-1:0] capture_tag;
  logic                           power_valid;
  logic        [ ACQ_POWER_W-1:0] power;
  logic        [LANE_INDEX_W-1:0] power_lane;
  logic        [       TAG_W-1:0] power_tag;
  logic                           power_clip;

  logic                           peak_done;
  logic        [ ACQ_POWER_W-1:0] peak;
  logic        [       BIN_W-1:0] peak_bin;
  logic        [ FLOOR_SUM_W-1:0] floor_sum;
  logic        [     RATIO_W-1:0] peak_scaled;
  logic        [     RATIO_W-1:0] floor_scaled;
  logic                           found;

  // Scan permission
  assign scan_allowed = regbus.cfg.acq_en && !ctrl.init && (|cells.cell_free) &&
      ((ctrl.state == ST_BLIND) || (ctrl.state == ST_TRAIN) || (ctrl.state == ST_TRACK));
  // Pause also for a pull-in in BLIND, which runs beside the path without
  // freezing the equalizer. Its tone stays in the error meanwhile, and a
  // scan would hand the same tone to the other cell.
  assign pulling_beside = (ctrl.state == ST_BLIND) && |(regbus.tone_busy & ~regbus.tone_track);
  assign pulling = (|ctrl.cell_pullin) || pulling_beside || ctrl.run_active;
  assign rest_done = rest_count >= regbus.cfg.acq_rest;

  always_comb begin
    state_next = state;
    start_scan = 1'b0;
    abort_scan = 1'b0;
    rest_clear = 1'b0;
    case (state)
      ACQ_OFF: begin
        if (scan_allowed && !pulling) begin
          state_next = ACQ_REST;
          rest_clear = 1'b1;
        end
      end
      ACQ_REST: begin
        if (!scan_allowed) begin
          state_next = ACQ_OFF;
        end else if (pulling) begin
          rest_clear = 1'b1;
        end else if (rest_done) begin
          state_next = ACQ_SCAN;
          start_scan = 1'b1;
        end
      end
      ACQ_SCAN: begin
        if (!scan_allowed) begin
          state_next = ACQ_OFF;
          abort_scan = 1'b1;
        end else if (pulling) begin
          state_next = ACQ_REST;
          abort_scan = 1'b1;
          rest_clear = 1'b1;
        end else if (peak_done) begin
          state_next = ACQ_DECIDE;
        end
      end
      default: begin
        state_next = ACQ_REST;
        rest_clear = 1'b1;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) state <= ACQ_OFF;
    else state <= state_next;
  end

  // Rest between scans
  always_ff @(posedge clk) begin
    if (!rst_n) rest_count <= '0;
    else if (rest_clear) rest_count <= '0;
    else if (state == ACQ_REST && !rest_done) rest_count <= rest_count + 1'b1;
  end

  // Step through the dwells: eight groups, each repeated 2^ACQ_CFG.AVERAGE times
  assign feed = (state == ACQ_SCAN) && feeding && !abort_scan;
  assign repetition_last = REPEAT_W'((1 << scan_average) - 1);
  assign feed_tag = {group, repetition == '0, repetition == repetition_last};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      feeding      <= 1'b0;
      scan_average <= '0;
      sample_index <= '0;
      group        <= '0;
      repetition   <= '0;
    end else if (start_scan) begin
      feeding      <= 1'b1;
      scan_average <= regbus.cfg.acq_avg;
      sample_index <= '0;
      group        <= '0;
      repetition   <= '0;
    end else if (abort_scan) begin
      feeding <= 1'b0;
    end else if (feed) begin
      sample_index <= sample_index + 1'b1;
      if (&sample_index) begin
        if (repetition == repetition_last) begin
          repetition <= '0;
          group      <= group + 1'b1;
          feeding    <= !(&group);
        end else begin
          repetition <= repetition + 1'b1;
        end
      end
    end
  end

  localparam int GUARD_W = $clog2(ACQ_DWELL * ACQ_BINS / ACQ_LANES) + REPEAT_W + 2;
  localparam int GUARD_SCALED_W = GUARD_W + 7;

  logic                             scan_usable;
  eq_t                              scan_error;
  symbol_t                          scan_symbol;
  symbol_t                          scan_previous;
  logic        [               1:0] guard_use;
  logic        [               1:0] guard_same;
  logic signed [       GUARD_W-1:0] guard_sum      [2];
  logic        [       GUARD_W-1:0] guard_count    [2];
  logic        [       GUARD_W-1:0] guard_magnitude[2];
  logic        [GUARD_SCALED_W-1:0] guard_scaled   [2];
  logic        [               1:0] guard_within;
  logic                             guard_ok;
  logic        [   ACQ_POWER_W-1:0] peak_power;
  logic        [         BIN_W-1:0] floor_count;
  logic                             white_clip;
  logic                             peak_line;

  // Scan the slicer error. Where |e| reaches a quarter level the decision may
  // be wrong and e folds a strong tone into harmonics, so the slicer input
  // of that symbol is taken, which holds the tone unfolded. Compare 4 |e| with
  // the level, because the level shifted right would lose the fraction of A/4.
  assign error_wide = (EQ_W + 2)'(dec.error) <<< 2;
  assign safe_limit = $signed((EQ_W + 2)'(dec.level));
  assign decision_safe = (error_wide < safe_limit) && (error_wide > -safe_limit);

  always_ff @(posedge clk) begin
    if (start_scan || state == ACQ_SCAN) begin
      scan_input <= decision_safe ? dec.error : dec.slicer_in;
      scan_usable <= dec.adapt_ok;
      scan_error <= dec.error;
      scan_symbol <= dec.symbol;
      scan_previous <= scan_symbol;
    end
  end

  // Level guard: count the signs of e(n) a(n) and e(n) a(n-1) over the fed
  // symbols. A level error or DFE taps left over from an amplitude step give
  // them one sign, a tone splits them.
  assign guard_use[0]  = feed && scan_usable && (scan_symbol != SYM_ZERO);
  assign guard_use[1]  = feed && scan_usable && (scan_previous != SYM_ZERO);
  assign guard_same[0] = (scan_error > 0) == (scan_symbol == SYM_POS);
  assign guard_same[1] = (scan_error > 0) == (scan_previous == SYM_POS);

  for (genvar lag = 0; lag < 2; lag++) begin : g_guard
    always_ff @(posedge clk) begin
      if (!rst_n || start_scan) begin
        guard_sum[lag]   <= '0;
        guard_count[lag] <= '0;
      end else if (guard_use[lag]) begin
        if (scan_error != 0)
          guard_sum[lag] <= guard_same[lag] ? guard_sum[lag] + 1'b1 : guard_sum[lag] - 1'b1;
        guard_count[lag] <= guard_count[lag] + 1'b1;
      end
    end

    assign guard_magnitude[lag] = guard_sum[lag][GUARD_W-1] ? -guard_sum[lag] : guard_sum[lag];
    assign guard_scaled[lag] = GUARD_SCALED_W'(guard_magnitude[lag]) << regbus.cfg.acq_level_guard;
    assign guard_within[lag] = guard_scaled[lag] <= GUARD_SCALED_W'(guard_count[lag]);
  end

  assign guard_ok = &guard_within;

  // Windowed error
  amq_acq_window #(
      .TAG_W(TAG_W)
  ) u_window (
      .clk         (clk),
      .rst_n       (rst_n),
      .feed        (feed),
      .error       (scan_input),
      .adapt_ok    (scan_usable),
      .index       (sample_index),
      .tag_in      (feed_tag),
      .sample      (sample),
      .sample_valid(sample_valid),
      .sample_first(sample_first),
      .sample_last (sample_last),
      .tag_out     (sample_tag)
  );

  assign sample_group = sample_tag[TAG_W-1-:GROUP_W];

  // Goertzel lanes, lane j runs bin 8 g + j. Bin 0 is only cleared.
  for (genvar j = 0; j < ACQ_LANES; j++) begin : g_lane
    logic bin_zero;

    assign bin_zero = (sample_group == '0) && (j == 0);

    amq_acq_lane #(
        .LANE_W        (LANE_W),
        .LANE_FRAC     (LANE_FRAC),
        .COEF_LANE_W   (COEF_LANE_W),
        .COEF_LANE_FRAC(COEF_LANE_FRAC)
    ) u_lane (
        .clk       (clk),
        .enable    (sample_valid && (!bin_zero || sample_first)),
        .start     (sample_first),
        .start_coef(GOERTZEL_COEF[{sample_group, LANE_INDEX_W'(j)}]),
        .sample    (bin_zero ? '0 : sample),
        .coef      (lane_coef[j]),
        .state1    (lane_state1[j]),
        .state2    (lane_state2[j]),
        .clip      (lane_clip[j])
    );
  end

  // Capture the lanes once the last sample of a dwell is in
  always_ff @(posedge clk) begin
    if (!rst_n || start_scan || abort_scan) capture <= 1'b0;
    else capture <= sample_valid && sample_last && (state == ACQ_SCAN);
  end

  always_ff @(posedge clk) begin
    if (sample_valid && sample_last) capture_tag <= sample_tag;
  end

  amq_acq_power #(
      .LANE_W        (LANE_W),
      .LANE_FRAC     (LANE_FRAC),
      .COEF_LANE_W   (COEF_LANE_W),
      .COEF_LANE_FRAC(COEF_LANE_FRAC),
      .TAG_W         (TAG_W)
  ) u_power (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (start_scan || abort_scan),
      .capture    (capture),
      .capture_tag(capture_tag),
      .coef       (lane_coef),
      .state1     (lane_state1),
      .state2     (lane_state2),
      .power_valid(power_valid),
      .power      (power),
      .power_lane (power_lane),
      .power_tag  (power_tag),
      .clip       (power_clip)
  );

  // Running peak and floor over the scan
  amq_acq_peak #(
      .GROUP_W    (GROUP_W),
      .FLOOR_SUM_W(FLOOR_SUM_W)
  ) u_peak (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (start_scan),
      .average_shift(scan_average),
      .power_valid  (power_valid),
      .power        (power),
      .power_lane   (power_lane),
      .power_group  (power_tag[TAG_W-1-:GROUP_W]),
      .power_first  (power_tag[1]),
      .power_last   (power_tag[0]),
      .power_final  (&power_tag[TAG_W-1-:GROUP_W]),
      .done         (peak_done),
      .peak         (peak),
      .peak_power   (peak_power),
      .peak_bin     (peak_bin),
      .floor_sum    (floor_sum),
      .floor_count  (floor_count),
      .line         (peak_line),
      .clip         (white_clip)
  );

  // Raw peak above the threshold, whitened peak above the floor mean times
  // FLOOR_RATIO / 4 and shaped like a line, and no level error
  assign peak_scaled = RATIO_W'(peak) * RATIO_W'({floor_count, 2'b00});
  assign floor_scaled = RATIO_W'(floor_sum) * RATIO_W'(regbus.cfg.acq_floor_ratio);
  assign found = (peak_power > regbus.cfg.acq_det_thr) && (peak_scaled > floor_scaled) &&
      peak_line && guard_ok;

  // Hand the peak to the lowest-numbered free cell
  always_ff @(posedge clk) begin
    if (!rst_n) cells.handover <= 1'b0;
    else cells.handover <= (state == ACQ_DECIDE) && found && scan_allowed && !pulling;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cells.handover_cell <= '0;
      cells.handover_freq <= '0;
    end else if ((state == ACQ_DECIDE) && found && scan_allowed && !pulling) begin
      cells.handover_cell <= cells.cell_free[0] ? '0 : CELL_INDEX_W'(1);
      cells.handover_freq <= freq_t'(peak_bin) << ACQ_FREQ_SHIFT;
    end
  end

  // Status
  assign regbus.acq_busy = (state == ACQ_SCAN) || (state == ACQ_DECIDE);

  always_ff @(posedge clk) begin
    if (!rst_n) regbus.sat_acq <= 1'b0;
    else regbus.sat_acq <= (|lane_clip) || power_clip || white_clip;
  end

endmodule
