// DFE coefficient and level bank

module amq_dfe_coef
  import amq_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // preset load, every tap and the level at once
    input  logic                        load,
    input  logic      [    CLASS_W-1:0] load_class,
    // level back to its start value
    input  logic                        init,
    // software write, one tap or the level
    input  logic                        write,
    input  logic      [TAP_INDEX_W-1:0] write_index,
    input  logic      [    LEVEL_W-1:0] write_data,
    // adaptation, requested with the decision broadcast and written two cycles later
    input  logic                        tap_request,
    input  logic                        level_request,
    input  logic                        tap_permission,
    input  logic                        level_permission,
    input  logic      [   DFE_TAPS-1:0] live,
    input  gear_e                       gear,
    input  logic      [    SHIFT_W-1:0] mu_dfe_acq,
    input  logic      [    SHIFT_W-1:0] mu_dfe_track,
    input  logic      [    SHIFT_W-1:0] mu_level_acq,
    input  logic      [    SHIFT_W-1:0] mu_level_track,
    input  eq_t                         error,
    input  symbol_t                     symbol,
    input  symbol_t                     past_symbol   [DFE_TAPS],
    output dfe_coef_t                   coef          [DFE_TAPS],
    output level_t                      level,
    output logic                        saturation
);

  // Both accumulators carry 12 bits below the value that the slicer sees, so a
  // tracking step of 2^-13 still moves them on an error of a few LSB.
  localparam int FRACTION_W = 12;

  localparam int TAP_ACC_W = DFE_W + FRACTION_W;  // s1.22
  localparam int TAP_SCALED_W = EQ_W + FRACTION_W;
  localparam int TAP_SUM_W = TAP_SCALED_W + 2;

  localparam int LEVEL_ACC_W = LEVEL_W + FRACTION_W;  // U3.22
  localparam int LEVEL_ERROR_W = EQ_W + 1;
  localparam int LEVEL_SCALED_W = LEVEL_ERROR_W + FRACTION_W;
  localparam int LEVEL_SUM_W = LEVEL_ACC_W + 3;

  localparam logic signed [TAP_SUM_W-1:0] TAP_HIGH = TAP_SUM_W'(2 ** (TAP_ACC_W - 1) - 1);
  localparam logic signed [TAP_SUM_W-1:0] TAP_LOW = -TAP_SUM_W'(2 ** (TAP_ACC_W - 1));

  localparam level_t LEVEL_START = level_t'(1 << (LEVEL_FRAC - 1));

  // Floor of the level at 1/16 full scale, an eighth of the start value. Without
  // signal the level would follow the noise toward zero, closing the dead zone of
  // the zero symbol and blowing up the MSE normalization by A^2.
  localparam level_t LEVEL_MIN = level_t'(1 << (LEVEL_FRAC - 4));

  localparam logic signed [LEVEL_SUM_W-1:0] LEVEL_HIGH = LEVEL_SUM_W'(2 ** LEVEL_ACC_W - 1);
  localparam logic signed [LEVEL_SUM_W-1:0] LEVEL_LOW = LEVEL_SUM_W'({LEVEL_MIN, FRACTION_W'(0)});

  logic signed [     TAP_ACC_W-1:0] tap_acc         [DFE_TAPS];
  logic        [      DFE_TAPS-1:0] write_hit;
  logic                             squash;
  logic        [      DFE_TAPS-1:0] served;
  logic        [      DFE_TAPS-1:0] after_last;
  logic        [      DFE_TAPS-1:0] next_pool;
  logic        [      DFE_TAPS-1:0] tap_select;
  logic                             tap_issue;
  symbol_t                          tap_symbol;
  logic                             tap_carry;

  logic                             tap_valid       [1:2];
  logic        [      DFE_TAPS-1:0] tap_chosen      [1:2];
  logic                             tap_negative    [1:2];
  eq_t                              tap_error       [1:2];
  logic        [       SHIFT_W-1:0] tap_shift       [1:2];
  logic                             tap_keep;
  logic                             tap_land;
  logic        [      DFE_TAPS-1:0] tap_update;

  eq_t                              tap_error_used;
  logic signed [  TAP_SCALED_W-1:0] tap_scaled;
  logic signed [     TAP_ACC_W-1:0] tap_selected;
  logic signed [     TAP_SUM_W-1:0] tap_sum;
  logic                             tap_clip;
  logic signed [     TAP_ACC_W-1:0] tap_result;

  logic        [   LEVEL_ACC_W-1:0] level_acc;
  logic                             level_write_hit;
  logic                             level_issue;
  logic                             level_valid     [1:2];
  logic                             level_negative  [1:2];
  eq_t                              level_error_held[1:2];
  logic        [       SHIFT_W-1:0] level_shift     [1:2];
  logic                             level_keep;
  logic                             level_land;
  logic                             level_update;
  logic                             level_enable;
  logic signed [ LEVEL_ERROR_W-1:0] level_error;
  logic signed [LEVEL_SCALED_W-1:0] level_scaled;
  logic signed [   LEVEL_SUM_W-1:0] level_sum;
  logic                             level_clip;
  logic        [   LEVEL_ACC_W-1:0] level_result;
  logic        [   LEVEL_ACC_W-1:0] level_next;

  logic                             clip_now;

  // Decode software writes
  for (genvar k = 0; k < DFE_TAPS; k++) begin : g_write
    assign write_hit[k] = write && (write_index == TAP_INDEX_W'(TAP_DFE_BASE + k));
  end

  assign level_write_hit = write && (write_index == TAP_INDEX_W'(TAP_LEVEL));

  // Drop updates in flight on the events that flush the FFE engine
  assign squash = load || write || init;

  // Pick the lowest live tap above the last one served, wrapping to the lowest
  // live tap. The served mask holds the last tap and every tap below it.
  assign after_last = live & ~served;
  assign next_pool = (after_last != '0) ? after_last : live;
  assign tap_select = next_pool & (~next_pool + DFE_TAPS'(1));
  assign tap_issue = tap_request && (live != '0);

  // Start the order at tap 1 after reset, a preset load and a restart
  always_ff @(posedge clk) begin
    if (!rst_n) served <= '1;
    else if (load || init) served <= '1;
    else if (tap_issue) served <= tap_select | (tap_select - DFE_TAPS'(1));
  end

  // Take the decision of the chosen tap. A zero decision leaves the tap as it
  // is, so only a nonzero one is carried to the write cycle.
  always_comb begin
    tap_symbol = SYM_ZERO;
    for (int k = 0; k < DFE_TAPS; k++) begin
      if (tap_select[k] && tap_issue) tap_symbol = tap_symbol | past_symbol[k];
    end
  end

  assign tap_carry = tap_issue && (tap_symbol != SYM_ZERO) && !squash;

  // Carry the tap update two cycles, to the write cycle of the FFE engine
  assign tap_keep = tap_valid[1] && tap_permission && !squash && ((tap_chosen[1] & live) != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_valid[1] <= 1'b0;
      tap_valid[2] <= 1'b0;
    end else begin
      if (tap_carry || tap_valid[1]) tap_valid[1] <= tap_carry;
      if (tap_keep || tap_valid[2]) tap_valid[2] <= tap_keep;
    end
  end

  always_ff @(posedge clk) begin
    if (tap_carry) begin
      tap_chosen[1]   <= tap_select;
      tap_negative[1] <= tap_symbol == SYM_NEG;
      tap_error[1]    <= error;
      tap_shift[1]    <= (gear == GEAR_TRACK) ? mu_dfe_track : mu_dfe_acq;
    end
    if (tap_keep) begin
      tap_chosen[2]   <= tap_chosen[1];
      tap_negative[2] <= tap_negative[1];
      tap_error[2]    <= tap_error[1];
      tap_shift[2]    <= tap_shift[1];
    end
  end

  assign tap_land = tap_valid[2] && tap_permission && !squash && ((tap_chosen[2] & live) != '0);

  // Fetch the chosen tap. The operands read zero between updates, so the
  // shifter and the adder stay quiet.
  always_comb begin
    tap_selected = '0;
    for (int k = 0; k < DFE_TAPS; k++) begin
      if (tap_chosen[2][k] && tap_land) tap_selected = tap_selected | tap_acc[k];
    end
  end

  assign tap_error_used = tap_land ? tap_error[2] : '0;
  assign tap_scaled = $signed({tap_error_used, FRACTION_W'(0)}) >>> tap_shift[2];

  // Add or subtract by the decision, then saturate
  always_comb begin
    if (tap_negative[2]) tap_sum = TAP_SUM_W'(tap_selected) - TAP_SUM_W'(tap_scaled);
    else tap_sum = TAP_SUM_W'(tap_selected) + TAP_SUM_W'(tap_scaled);
  end

  assign tap_clip = (tap_sum > TAP_HIGH) || (tap_sum < TAP_LOW);

  always_comb begin
    if (tap_sum > TAP_HIGH) tap_result = TAP_ACC_W'(TAP_HIGH);
    else if (tap_sum < TAP_LOW) tap_result = TAP_ACC_W'(TAP_LOW);
    else tap_result = TAP_ACC_W'(tap_sum);
  end

  for (genvar k = 0; k < DFE_TAPS; k++) begin : g_tap
    logic                        acc_enable;
    logic signed [TAP_ACC_W-1:0] acc_next;

    assign tap_update[k] = tap_land && tap_chosen[2][k];
    assign acc_enable = load || write_hit[k] || tap_update[k];

    // Select by priority: load, then write, then update. A load or a write
    // clears the fraction.
    always_comb begin
      if (load) acc_next = {amq_preset_pkg::PRESET_DFE[load_class][k], FRACTION_W'(0)};
      else if (write_hit[k]) acc_next = {write_data[DFE_W-1:0], FRACTION_W'(0)};
      else acc_next = tap_result;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) tap_acc[k] <= '0;
      else if (acc_enable) tap_acc[k] <= acc_next;
    end

    // Truncate to the tap
    assign coef[k] = tap_acc[k][TAP_ACC_W-1-:DFE_W];
  end

  // Carry the level update, a(n) e(n) = |y| - A on a +-1 decision, to the same write cycle
  assign level_issue = level_request && (symbol != SYM_ZERO) && !squash;
  assign level_keep = level_valid[1] && level_permission && !squash;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_valid[1] <= 1'b0;
      level_valid[2] <= 1'b0;
    end else begin
      if (level_issue || level_valid[1]) level_valid[1] <= level_issue;
      if (level_keep || level_valid[2]) level_valid[2] <= level_keep;
    end
  end

  always_ff @(posedge clk) begin
    if (level_issue) begin
      level_negative[1]   <= symbol == SYM_NEG;
      level_error_held[1] <= error;
      level_shift[1]      <= (gear == GEAR_TRACK) ? mu_level_track : mu_level_acq;
    end
    if (level_keep) begin
      level_negative[2]   <= level_negative[1];
      level_error_held[2] <= level_error_held[1];
      level_shift[2]      <= level_shift[1];
    end
  end

  assign level_land = level_valid[2] && level_permission && !squash;

  always_comb begin
    if (!level_land) level_error = '0;
    else if (level_negative[2]) level_error = -LEVEL_ERROR_W'(level_error_held[2]);
    else level_error = LEVEL_ERROR_W'(level_error_held[2]);
  end

  assign level_scaled = $signed({level_error, FRACTION_W'(0)}) >>> level_shift[2];
  assign level_sum = $signed({3'b000, level_acc}) + LEVEL_SUM_W'(level_scaled);

  // Saturate to U3.10 and keep the floor
  assign level_clip = (level_sum > LEVEL_HIGH) || (level_sum < LEVEL_LOW);

  always_comb begin
    if (level_sum > LEVEL_HIGH) level_result = LEVEL_ACC_W'(LEVEL_HIGH);
    else if (level_sum < LEVEL_LOW) level_result = LEVEL_ACC_W'(LEVEL_LOW);
    else level_result = LEVEL_ACC_W'(level_sum);
  end

  // Select by priority: load, write, init, then update. A write that meets a
  // restart completes, so it ranks above init.
  assign level_update = level_land;
  assign level_enable = load || level_write_hit || init || level_update;

  always_comb begin
    if (load) level_next = {amq_preset_pkg::PRESET_LEVEL[load_class], FRACTION_W'(0)};
    else if (level_write_hit) level_next = {write_data, FRACTION_W'(0)};
    else if (init) level_next = {LEVEL_START, FRACTION_W'(0)};
    else level_next = level_result;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) level_acc <= {LEVEL_START, FRACTION_W'(0)};
    else if (level_enable) level_acc <= level_next;
  end

  assign level = level_acc[LEVEL_ACC_W-1-:LEVEL_W];

  // Flag a clipped update one cycle later
  assign clip_now = ((tap_update != '0) && tap_clip) || (level_update && level_clip);

  always_ff @(posedge clk) begin
    if (!rst_n) saturation <= 1'b0;
    else if (saturation || clip_now) saturation <= clip_now;
  end

endmodule
