// Slicer MSE estimator

module amq_dfe_mse
  import amq_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                init,
    input  logic                hold,
    input  logic                sample_ok,
    input  logic   [2*EQ_W-2:0] error_squared,
    input  level_t              level,
    input  logic   [       3:0] shift,
    output mse_t                mse,
    output logic                saturation
);

  localparam int SQUARE_W = 2 * EQ_W - 1;
  localparam int INDEX_W = 7;
  localparam int RECIPROCAL_W = 16;
  localparam int EXPONENT_W = $clog2(LEVEL_W);
  localparam int PRODUCT_W = SQUARE_W + RECIPROCAL_W;
  localparam int SQUARE_FRAC = 8;
  localparam int HEADROOM = 3;
  localparam int ESTIMATE_W = MSE_W + HEADROOM + SQUARE_FRAC;
  localparam int SCALED_W = PRODUCT_W + 2 + SQUARE_FRAC;
  localparam int ACCUMULATOR_FRAC = 16;
  localparam int ACCUMULATOR_W = MSE_W + HEADROOM + ACCUMULATOR_FRAC;
  localparam int ROUNDED_W = MSE_W + HEADROOM + 1;
  localparam logic [ACCUMULATOR_W-1:0] ACCUMULATOR_START = {
    HEADROOM'(0), {MSE_W{1'b1}}, ACCUMULATOR_FRAC'(0)
  };

  // Entry j approximates 2^16 / m^2 over the mantissa bin m in
  // [1 + j/128, 1 + (j+1)/128). It is round(2^31 / ((128+j)^2 + (129+j)^2)),
  // which balances the relative error at both bin edges to below 0.78 %.
  // verilog_format: off
  localparam logic [RECIPROCAL_W-1:0] RECIPROCAL[2**INDEX_W] = '{
      16'd65026, 16'd64026, 16'd63048, 16'd62093, 16'd61159, 16'd60246, 16'd59354, 16'd58481,
      16'd57627, 16'd56792, 16'd55975, 16'd55175, 16'd54393, 16'd53627, 16'd52877, 16'd52142,
      16'd51423, 16'd50719, 16'd50029, 16'd49353, 16'd48690, 16'd48041, 16'd47405, 16'd46781,
      16'd46170, 16'd45570, 16'd44982, 16'd44405, 16'd43840, 16'd43285, 16'd42740, 16'd42206,
      16'd41682, 16'd41167, 16'd40662, 16'd40166, 16'd39679, 16'd39201, 16'd38732, 16'd38271,
      16'd37818, 16'd37373, 16'd36936, 16'd36506, 16'd36084, 16'd35670, 16'd35262, 16'd34861,
      16'd34467, 16'd34080, 16'd33699, 16'd33325, 16'd32957, 16'd32594, 16'd32238, 16'd31888,
      16'd31543, 16'd31204, 16'd30870, 16'd30542, 16'd30219, 16'd29900, 16'd29587, 16'd29279,
      16'd28976, 16'd28677, 16'd28383, 16'd28093, 16'd27808, 16'd27527, 16'd27251, 16'd26978,
      16'd26710, 16'd26445, 16'd26185, 16'd25928, 16'd25675, 16'd25426, 16'd25180, 16'd24938,
      16'd24699, 16'd24464, 16'd24232, 16'd24004, 16'd23778, 16'd23556, 16'd23337, 16'd23121,
      16'd22908, 16'd22698, 16'd22490, 16'd22286, 16'd22084, 16'd21885, 16'd21689, 16'd21495,
      16'd21304, 16'd21116, 16'd20930, 16'd20746, 16'd20565, 16'd20386, 16'd20210, 16'd20035,
      16'd19863, 16'd19694, 16'd19526, 16'd19360, 16'd19197, 16'd19036, 16'd18876, 16'd18719,
      16'd18564, 16'd18410, 16'd18259, 16'd18109, 16'd17961, 16'd17815, 16'd17671, 16'd17529,
      16'd17388, 16'd17249, 16'd17111, 16'd16975, 16'd16841, 16'd16709, 16'd16578, 16'd16448
  };
  // verilog_format: on

  logic        [   EXPONENT_W-1:0] exponent;
  logic        [      LEVEL_W-1:0] mantissa;
  logic        [      INDEX_W-1:0] index;
  logic                            stage_enable;

  logic                            square_valid;
  logic        [     SQUARE_W-1:0] square_held;
  logic        [ RECIPROCAL_W-1:0] reciprocal_held;
  logic        [   EXPONENT_W-1:0] exponent_held;
  logic                            level_zero_held;

  logic        [    PRODUCT_W-1:0] product;
  logic        [     SCALED_W-1:0] scaled;
  logic                            sample_valid;
  logic                            sample_clip;
  logic        [   ESTIMATE_W-1:0] sample;

  logic signed [  ACCUMULATOR_W:0] difference;
  logic signed [  ACCUMULATOR_W:0] step;
  logic        [ACCUMULATOR_W-1:0] accumulator;
  logic        [    ROUNDED_W-1:0] rounded;

  // Normalize the level to its leading one
  always_comb begin
    exponent = '0;
    for (int b = 0; b < LEVEL_W; b++) begin
      if (level[b]) exponent = EXPONENT_W'(b);
    end
  end

  assign mantissa = level << (EXPONENT_W'(LEVEL_W - 1) - exponent);
  assign index    = INDEX_W'(mantissa >> (LEVEL_W - 1 - INDEX_W));

  // Capture the square and the reciprocal of a kept symbol
  assign stage_enable = sample_ok && !hold && !init;

  always_ff @(posedge clk) begin
    if (!rst_n) square_valid <= 1'b0;
    else square_valid <= stage_enable;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      square_held     <= '0;
      reciprocal_held <= '0;
      exponent_held   <= '0;
      level_zero_held <= 1'b0;
    end else if (stage_enable) begin
      square_held     <= error_squared;
      reciprocal_held <= RECIPROCAL[index];
      exponent_held   <= exponent;
      level_zero_held <= (level == '0);
    end
  end

  // Scale e^2 by 2^18 / A^2, where A = m 2^(p-10) and the table holds 2^16 / m^2.
  // The sample keeps a fraction, because at a low MSE it is only a few LSB and
  // truncating each sample would bias the average down.
  assign product = square_held * reciprocal_held;
  assign scaled  = {product, 2'b00, SQUARE_FRAC'(0)} >> {exponent_held, 1'b0};

  always_ff @(posedge clk) begin
    if (!rst_n) sample_valid <= 1'b0;
    else sample_valid <= square_valid && !hold && !init;
  end

  // Narrow the sample, a zero level reads as the largest value
  //
  // The sample keeps three bits above the port range, so that errors beyond A/2 still count
  // in full while the average is in the range of the port.
  assign sample_clip = level_zero_held || (scaled > SCALED_W'({ESTIMATE_W{1'b1}}));

  always_ff @(posedge clk) begin
    if (!rst_n) sample <= '0;
    else if (square_valid) begin
      if (sample_clip) sample <= '1;
      else sample <= scaled[ESTIMATE_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) saturation <= 1'b0;
    else saturation <= square_valid && sample_clip;
  end

  // Leaky average, held at the port's top value in IDLE and AGC
  assign difference = $signed({1'b0, sample, (ACCUMULATOR_FRAC - SQUARE_FRAC)'(0)}) -
      $signed({1'b0, accumulator});
  assign step = difference >>> shift;

  always_ff @(posedge clk) begin
    if (!rst_n) accumulator <= ACCUMULATOR_START;
    else if (init || hold) accumulator <= ACCUMULATOR_START;
    else if (sample_valid) accumulator <= ACCUMULATOR_W'($signed({1'b0, accumulator}) + step);
  end

  // Round to the port format, saturating at 0xFFFF without a flag
  assign rounded = {1'b0, accumulator[ACCUMULATOR_W-1:ACCUMULATOR_FRAC]} +
      ROUNDED_W'(accumulator[ACCUMULATOR_FRAC-1]);
  assign mse = (rounded[ROUNDED_W-1:MSE_W] != '0) ? '1 : rounded[MSE_W-1:0];

endmodule
