// Burst erasure detector

module amq_dfe_erasure
  import amq_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              init,
    input  eq_t               error,
    input  logic [  EQ_W-2:0] erase_abs,
    input  logic [       3:0] erase_ratio,
    input  logic [       7:0] erase_guard,
    output logic              erase,
    output logic              adapt_ok,
    output logic [2*EQ_W-2:0] error_squared
);

  localparam int SQUARE_W = 2 * EQ_W - 1;
  localparam int MEAN_FRAC = 10;  // time constant of 1,024 symbols
  localparam int MEAN_W = SQUARE_W + MEAN_FRAC;
  localparam int RATIO_SQUARED_W = 8;
  localparam int THRESHOLD_W = SQUARE_W + RATIO_SQUARED_W;

  // The running mean of e^2 starts at 2^-4 full scale squared, the worst
  // error of a correct decision at the nominal level 0.5. That keeps every
  // symbol of an unconverged equalizer from being erased while the mean settles.
  localparam logic [MEAN_W-1:0] MEAN_START = MEAN_W'(1) << (2 * EQ_FRAC - 4 + MEAN_FRAC);

  logic        [           EQ_W-1:0] magnitude;
  logic        [       SQUARE_W-1:0] square_now;
  logic        [RATIO_SQUARED_W-1:0] ratio_squared;
  logic        [         MEAN_W-1:0] mean_accumulator;
  logic        [       SQUARE_W-1:0] mean_square;
  logic        [    THRESHOLD_W-1:0] threshold;
  logic                              over_absolute;
  logic                              over_relative;
  logic                              erase_now;
  logic signed [           MEAN_W:0] mean_difference;
  logic signed [           MEAN_W:0] mean_step;
  logic        [                7:0] guard_count;
  logic                              guard_enable;

  // Square and magnitude of the error
  assign square_now = SQUARE_W'(error * error);
  assign magnitude  = error[EQ_W-1] ? EQ_W'(-error) : EQ_W'(error);

  // Register the squared ratio so that one multiply remains in the loop
  always_ff @(posedge clk) begin
    if (!rst_n) ratio_squared <= '0;
    else ratio_squared <= erase_ratio * erase_ratio;
  end

  // Compare against both thresholds
  assign mean_square = mean_accumulator[MEAN_W-1:MEAN_FRAC];
  assign threshold = ratio_squared * mean_square;
  assign over_absolute = magnitude > EQ_W'(erase_abs);
  assign over_relative = THRESHOLD_W'(square_now) > threshold;
  assign erase_now = over_absolute && over_relative;

  // Track the mean square on kept symbols only
  assign mean_difference = $signed(
      {1'b0, square_now, MEAN_FRAC'(0)}
  ) - $signed(
      {1'b0, mean_accumulator}
  );
  assign mean_step = mean_difference >>> MEAN_FRAC;

  always_ff @(posedge clk) begin
    if (!rst_n) mean_accumulator <= MEAN_START;
    else if (init) mean_accumulator <= MEAN_START;
    else if (!erase_now) mean_accumulator <= MEAN_W'($signed({1'b0, mean_accumulator}) + mean_step);
  end

  // Count the guard window after the last erasure
  assign guard_enable = init || erase_now || (guard_count != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) guard_count <= '0;
    else if (guard_enable) begin
      if (init) guard_count <= '0;
      else if (erase_now) guard_count <= erase_guard;
      else guard_count <= guard_count - 8'd1;
    end
  end

  // Register the flags and the square with the broadcast
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      erase         <= 1'b0;
      adapt_ok      <= 1'b1;
      error_squared <= '0;
    end else begin
      erase         <= erase_now;
      adapt_ok      <= !erase_now && (guard_count == '0);
      error_squared <= square_now;
    end
  end

endmodule
