// Tone canceller stage

module amq_rfi
  import amq_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
           amq_eq_if.sink               eq_in,
           amq_eq_if.source             eq_out,
           amq_dec_if.sink              dec,
           amq_ctrl_if.rfi              ctrl,
           amq_reg_if.rfi               regbus,
           amq_cell_if.rfi              cells,
    output logic            [NCO_W-1:0] tone0_freq,
    output logic                        tone0_lock,
    output logic            [NCO_W-1:0] tone1_freq,
    output logic                        tone1_lock
);

  // v(n) waits for the broadcast of the same symbol
  localparam int CANCELLER_DELAY = BCAST_LAT - (FE_LAT + FFE_CURSOR + FFE_LAT + RFI_LAT);
  localparam int SUM_W = EQ_W + 2;
  localparam eq_t EQ_MAX = {1'b0, {(EQ_W - 1) {1'b1}}};
  localparam eq_t EQ_MIN = {1'b1, {(EQ_W - 1) {1'b0}}};

  logic                      hold;
  logic                      blind;
  logic                      free_all;
  eq_t                       estimate        [            CELLS];
  freq_t                     freq_word       [            CELLS];
  weight_t                   weight_re       [            CELLS];
  weight_t                   weight_im       [            CELLS];
  logic        [POWER_W-1:0] power           [            CELLS];
  logic        [  CELLS-1:0] busy;
  logic        [  CELLS-1:0] pullin;
  logic        [  CELLS-1:0] freezing;
  logic        [  CELLS-1:0] track;
  logic        [  CELLS-1:0] running;
  logic        [  CELLS-1:0] lock;
  logic        [  CELLS-1:0] acquired;
  logic        [  CELLS-1:0] lost;
  logic        [  CELLS-1:0] cell_clip;
  logic        [  CELLS-1:0] duplicate;
  logic                      pair_near;
  logic                      pair_merged;
  logic                      pair_coast;
  logic                      pair_shared;
  logic signed [SLOPE_W-1:0] slope_rate      [            CELLS];
  logic        [  CELLS-1:0] slope_valid;

  logic signed [  SUM_W-1:0] canceller_sum;
  logic                      canceller_high;
  logic                      canceller_low;
  eq_t                       canceller_value;
  eq_t                       canceller_delay [CANCELLER_DELAY-1];
  logic        [  CELLS-1:0] shadow;
  eq_t                       excluded        [            CELLS];
  eq_t                       excluded_delay  [            CELLS] [CANCELLER_DELAY-1];
  logic signed [  SUM_W-1:0] view_sum        [            CELLS];
  logic        [  CELLS-1:0] view_high;
  logic        [  CELLS-1:0] view_low;
  eq_t                       view_value      [            CELLS];
  eq_t                       canceller_view  [            CELLS];

  // Cell controls from the sequencer
  assign hold = (ctrl.state == ST_IDLE) || (ctrl.state == ST_AGC);
  assign blind = ctrl.state == ST_BLIND;
  assign free_all = ctrl.cells_free || !regbus.cfg.rfi_en;

  // A cell that pulls in during BLIND works beside the path. Its estimate is
  // kept out of v(n), because the noise of a pull-in weight on a spurious
  // peak would hold the blind start above its MSE threshold.
  assign shadow = blind ? pullin : '0;

  // Subtract the estimates in the path and saturate
  assign canceller_sum  = SUM_W'(eq_in.data) - (shadow[0] ? '0 : SUM_W'(estimate[0])) -
      (shadow[1] ? '0 : SUM_W'(estimate[1]));
  assign canceller_high = canceller_sum > SUM_W'(EQ_MAX);
  assign canceller_low = canceller_sum < SUM_W'(EQ_MIN);

  always_comb begin
    if (canceller_high) canceller_value = EQ_MAX;
    else if (canceller_low) canceller_value = EQ_MIN;
    else canceller_value = canceller_sum[EQ_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) eq_out.data <= '0;
    else eq_out.data <= canceller_value;
  end

  // Register each estimate kept out of v(n)
  always_ff @(posedge clk) begin
    for (int n = 0; n < CELLS; n++) begin
      if (!rst_n) excluded[n] <= '0;
      else excluded[n] <= shadow[n] ? estimate[n] : '0;
    end
  end

  // Reset the delay lines, because a cell's view of v(n) feeds the saturation flag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < CANCELLER_DELAY - 1; k++) canceller_delay[k] <= '0;
      for (int n = 0; n < CELLS; n++)
      for (int k = 0; k < CANCELLER_DELAY - 1; k++) excluded_delay[n][k] <= '0;
    end else if (|running) begin
      canceller_delay[0] <= eq_out.data;
      for (int k = 1; k < CANCELLER_DELAY - 1; k++) canceller_delay[k] <= canceller_delay[k-1];
      for (int n = 0; n < CELLS; n++) begin
        excluded_delay[n][0] <= excluded[n];
        for (int k = 1; k < CANCELLER_DELAY - 1; k++)
        excluded_delay[n][k] <= excluded_delay[n][k-1];
      end
    end
  end

  // Each cell sees v(n) less its own estimate where that was kept out
  for (genvar index = 0; index < CELLS; index++) begin : g_view
    assign view_sum[index] = SUM_W'(canceller_delay[CANCELLER_DELAY-2]) -
        SUM_W'(excluded_delay[index][CANCELLER_DELAY-2]);
    assign view_high[index] = view_sum[index] > SUM_W'(EQ_MAX);
    assign view_low[index] = view_sum[index] < SUM_W'(EQ_MIN);

    always_comb begin
      if (view_high[index]) view_value[index] = EQ_MAX;
      else if (view_low[index]) view_value[index] = EQ_MIN;
      else view_value[index] = view_sum[index][EQ_W-1:0];
    end

    always_ff @(posedge clk) begin
      if (running[index]) canceller_view[index] <= view_value[index];
    end
  end

  // Tone cells
  for (genvar index = 0; index < CELLS; index++) begin : g_cell
    amq_rfi_cell u_cell (
        .clk          (clk),
        .rst_n        (rst_n),
        .cfg          (regbus.cfg),
        .free_all     (free_all),
        .hold         (hold),
        .blind        (blind),
        .preset_load  (ctrl.preset_load),
        .handover     (cells.handover && (cells.handover_cell == index)),
        .handover_freq(cells.handover_freq),
        .duplicate    (duplicate[index]),
        .pair_near    (pair_near),
        .pair_merged  (pair_merged),
        .pair_coast   (pair_coast),
        .pair_shared  (pair_shared),
        .canceller_out(canceller_view[index]),
        .slicer_error (dec.error),
        .level        (dec.level),
        .adapt_ok     (dec.adapt_ok),
        .run_active   (ctrl.run_active),
        .estimate     (estimate[index]),
        .freq_word    (freq_word[index]),
        .weight_re    (weight_re[index]),
        .weight_im    (weight_im[index]),
        .power        (power[index]),
        .busy         (busy[index]),
        .pullin       (pullin[index]),
        .freezing     (freezing[index]),
        .track        (track[index]),
        .lock         (lock[index]),
        .acquired     (acquired[index]),
        .lost         (lost[index]),
        .clip         (cell_clip[index]),
        .slope_rate   (slope_rate[index]),
        .slope_valid  (slope_valid[index])
    );

    assign regbus.tone_freq[index]      = freq_word[index];
    assign regbus.tone_weight_re[index] = weight_re[index];
    assign regbus.tone_weight_im[index] = weight_im[index];
  end

  assign running = pullin | track;

  // Duplicate rule
  amq_rfi_pair u_pair (
      .clk        (clk),
      .rst_n      (rst_n),
      .dup_dist   (regbus.cfg.rfi_dup_dist),
      .dup_dwell  (regbus.cfg.rfi_dup_dwell),
      .cross_dist (regbus.cfg.rfi_cross_dist),
      .running    (running),
      .track      (track),
      .freq_word  (freq_word),
      .power      (power),
      .slope_rate (slope_rate),
      .slope_valid(slope_valid),
      .duplicate  (duplicate),
      .pair_near  (pair_near),
      .pair_merged(pair_merged),
      .pair_coast (pair_coast),
      .pair_shared(pair_shared)
  );

  // Pull-ins in BLIND never freeze the equalizer. The error of a preset that
  // does not fit the cable yet shows spurious peaks, and freezing on each of
  // their handovers would stall the blind start.
  assign ctrl.cell_pullin        = blind ? '0 : freezing;

  // Status
  assign cells.cell_free         = ~busy;
  assign regbus.tone_lock        = lock;
  assign regbus.tone_busy        = busy;
  assign regbus.tone_track       = track;
  assign regbus.ev_tone_acquired = acquired;
  assign regbus.ev_tone_lost     = lost;
  assign tone0_freq              = freq_word[0];
  assign tone0_lock              = lock[0];
  assign tone1_freq              = freq_word[1];
  assign tone1_lock              = lock[1];

  always_ff @(posedge clk) begin
    if (!rst_n) regbus.sat_rfi <= 1'b0;
    else
      regbus.sat_rfi <= (|cell_clip) || canceller_high || canceller_low ||
          (|(running & (view_high | view_low)));
  end

endmodule
