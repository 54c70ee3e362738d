// FFE LMS engine

module amq_ffe_lms
  import amq_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // conditioned sample and broadcast error
    input  sample_t                     sample,
    input  logic                        error_usable,
    input  eq_t                         error,
    // sequencer and software control
    input  logic                        strobe,
    input  logic                        adapt,
    input  gear_e                       gear,
    input  logic        [  SHIFT_W-1:0] mu_acq,
    input  logic        [  SHIFT_W-1:0] mu_track,
    input  logic                        freeze,
    input  logic                        load,
    input  logic                        write,
    input  logic                        init,
    input  logic        [ FFE_TAPS-1:0] tap_live,
    // coefficient bank
    input  logic signed [FFE_ACC_W-1:0] acc         [FFE_TAPS],
    output logic        [ FFE_TAPS-1:0] update,
    output logic signed [FFE_ACC_W-1:0] update_acc,
    output logic                        clip
);

  localparam int TAP_SELECT_W = $clog2(FFE_TAPS);

  // The error of a symbol arrives ERROR_DELAY cycles after its main sample,
  // and tap k multiplies the sample FFE_CURSOR - k cycles after the main one.
  localparam int AGE_MIN = ERROR_DELAY - FFE_CURSOR;
  localparam int AGE_MAX = AGE_MIN + FFE_TAPS - 1;
  localparam int FILL_W = $clog2(AGE_MAX + 1);

  // Lift e x from its LSB of 2^-(EQ_FRAC + SAMPLE_FRAC) to the accumulator
  // LSB of 2^-(COEF_FRAC + FFE_ACC_EXT)
  localparam int PRODUCT_W = EQ_W + SAMPLE_W;
  localparam int LIFT = COEF_FRAC + FFE_ACC_EXT - EQ_FRAC - SAMPLE_FRAC;
  localparam int STEP_W = PRODUCT_W + LIFT;
  localparam int SUM_W = STEP_W + 2;

  localparam logic signed [SUM_W-1:0] ACC_MAX = SUM_W'({1'b0, {(FFE_ACC_W - 1) {1'b1}}});
  localparam logic signed [SUM_W-1:0] ACC_MIN = -ACC_MAX - 1;

  logic                           flush;
  logic        [      FILL_W-1:0] fill;
  logic                           warm;
  logic                           history_write;

  logic        [    FFE_TAPS-1:0] candidate;
  logic        [    FFE_TAPS-1:0] after_last;
  logic        [TAP_SELECT_W-1:0] last_tap;
  logic        [TAP_SELECT_W-1:0] next_tap;
  logic                           request;
  logic                           issue;
  sample_t                        regressor;

  logic                           issue_valid;
  logic        [TAP_SELECT_W-1:0] issue_tap;
  eq_t                            issue_error;
  sample_t                        issue_regressor;
  logic        [     SHIFT_W-1:0] issue_shift;

  logic                           multiply_keep;
  logic                           product_valid;
  logic        [TAP_SELECT_W-1:0] product_tap;
  logic signed [   PRODUCT_W-1:0] product;
  logic        [     SHIFT_W-1:0] product_shift;

  logic                           land;
  logic signed [       SUM_W-1:0] step_twice;
  logic signed [       SUM_W-1:0] step;
  logic signed [       SUM_W-1:0] acc_sum;
  logic                           acc_high;
  logic                           acc_low;

  function automatic logic [TAP_SELECT_W-1:0] lowest_tap(input logic [FFE_TAPS-1:0] bits);
    lowest_tap = '0;
    for (int k = FFE_TAPS - 1; k >= 0; k--) begin
      if (bits[k]) lowest_tap = TAP_SELECT_W'(k);
    end
  endfunction

  // Flush on every event that makes the pipeline or the history stale
  assign flush = load || write || init || freeze || !adapt;

  // Count clean cycles since the last flush. An error arriving in cycle T is
  // built from the products of cycles T - AGE_MAX to T - AGE_MIN, which are
  // also its regressors, so updates wait until AGE_MAX cycles have passed:
  // the error then used the current coefficients only, and the history holds
  // every regressor.
  always_ff @(posedge clk) begin
    if (!rst_n) fill <= '0;
    else if (flush) begin
      if (fill != '0) fill <= '0;
    end else if (!warm) fill <= fill + FILL_W'(1);
  end

  assign warm = fill == FILL_W'(AGE_MAX);

  // Write one history entry per symbol while adapting
  assign history_write = adapt && !freeze;

  amq_ffe_history #(
      .AGE_MIN(AGE_MIN)
  ) u_history (
      .clk         (clk),
      .rst_n       (rst_n),
      .write       (history_write),
      .write_sample(sample),
      .read        (request),
      .read_tap    (next_tap),
      .read_sample (regressor)
  );

  // Pick the next live tap after the last one, skipping the cursor
  assign candidate = tap_live & ~(FFE_TAPS'(1) << FFE_CURSOR);
  assign after_last = candidate & ((~FFE_TAPS'(0) << last_tap) << 1);
  assign next_tap = (after_last != '0) ? lowest_tap(after_last) : lowest_tap(candidate);

  assign request = strobe && error_usable && warm && !flush;
  assign issue = request && (candidate != '0);

  // Restart the round robin at tap 0 on a preset load and on init
  always_ff @(posedge clk) begin
    if (!rst_n) last_tap <= TAP_SELECT_W'(FFE_TAPS - 1);
    else if (load || init) last_tap <= TAP_SELECT_W'(FFE_TAPS - 1);
    else if (issue) last_tap <= next_tap;
  end

  // Register the issued update
  always_ff @(posedge clk) begin
    if (!rst_n) issue_valid <= 1'b0;
    else if (issue || issue_valid) issue_valid <= issue;
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      issue_tap       <= next_tap;
      issue_error     <= error;
      issue_regressor <= regressor;
      issue_shift     <= (gear == GEAR_TRACK) ? mu_track : mu_acq;
    end
  end

  // Multiply, dropping the update on a flush or a prune of its tap
  assign multiply_keep = issue_valid && !flush && tap_live[issue_tap];

  always_ff @(posedge clk) begin
    if (!rst_n) product_valid <= 1'b0;
    else if (multiply_keep || product_valid) product_valid <= multiply_keep;
  end

  always_ff @(posedge clk) begin
    if (multiply_keep) begin
      product_tap   <= issue_tap;
      product       <= PRODUCT_W'(issue_error) * PRODUCT_W'(issue_regressor);
      product_shift <= issue_shift;
    end
  end

  // Land the update unless a flush or a prune of its tap drops it
  assign land = product_valid && !flush && tap_live[product_tap];

  // Scale by 2^-mu and round half up. Shifting twice the step keeps the
  // rounding bit as the LSB, so the rounding is one increment.
  assign step_twice = (SUM_W'(product) <<< (LIFT + 1)) >>> product_shift;
  assign step = (step_twice + 1) >>> 1;

  // Descend the gradient, c_k -= 2^-mu e x, and saturate
  assign acc_sum = SUM_W'(acc[product_tap]) - step;
  assign acc_high = acc_sum > ACC_MAX;
  assign acc_low = acc_sum < ACC_MIN;

  always_comb begin
    if (acc_high) update_acc = ACC_MAX[FFE_ACC_W-1:0];
    else if (acc_low) update_acc = ACC_MIN[FFE_ACC_W-1:0];
    else update_acc = acc_sum[FFE_ACC_W-1:0];
  end

  assign update = land ? (FFE_TAPS'(1) << product_tap) : '0;

  // Flag a clip in the cycle that the clipped value shows
  always_ff @(posedge clk) begin
    if (!rst_n) clip <= 1'b0;
    else if (clip || land) clip <= land && (acc_high || acc_low);
  end

endmodule
