// Shared Goertzel power unit

module amq_acq_power
  import amq_pkg::*;
#(
    parameter int LANE_W = 24,
    parameter int LANE_FRAC = 10,
    parameter int COEF_LANE_W = 16,
    parameter int COEF_LANE_FRAC = 14,
    parameter int TAG_W = 8,
    parameter int POWER_FRAC = 8
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                flush,
    input  logic                                capture,
    input  logic        [            TAG_W-1:0] capture_tag,
    input  logic signed [      COEF_LANE_W-1:0] coef       [ACQ_LANES],
    input  logic signed [           LANE_W-1:0] state1     [ACQ_LANES],
    input  logic signed [           LANE_W-1:0] state2     [ACQ_LANES],
    output logic                                power_valid,
    output logic        [      ACQ_POWER_W-1:0] power,
    output logic        [$clog2(ACQ_LANES)-1:0] power_lane,
    output logic        [            TAG_W-1:0] power_tag,
    output logic                                clip
);

  localparam int LANE_INDEX_W = $clog2(ACQ_LANES);
  localparam int SQUARE_W = 2 * LANE_W;
  localparam int SCALED_W = COEF_LANE_W + LANE_W - COEF_LANE_FRAC;
  localparam int CROSS_W = SCALED_W + LANE_W;
  localparam int TOTAL_W = CROSS_W + 1;
  localparam int DROP = 2 * LANE_FRAC - POWER_FRAC;
  localparam logic [TOTAL_W-1:0] POWER_MAX = TOTAL_W'({ACQ_POWER_W{1'b1}});

  logic signed [ COEF_LANE_W-1:0] held_coef     [ACQ_LANES];
  logic signed [      LANE_W-1:0] held_state1   [ACQ_LANES];
  logic signed [      LANE_W-1:0] held_state2   [ACQ_LANES];
  logic        [       TAG_W-1:0] held_tag;
  logic                           busy;
  logic        [LANE_INDEX_W-1:0] lane;

  logic                           square_valid;
  logic        [LANE_INDEX_W-1:0] square_lane;
  logic        [       TAG_W-1:0] square_tag;
  logic signed [    SQUARE_W-1:0] square1;
  logic signed [    SQUARE_W-1:0] square2;
  logic signed [    SCALED_W-1:0] scaled1;
  logic signed [      LANE_W-1:0] square_state2;

  logic                           cross_valid;
  logic        [LANE_INDEX_W-1:0] cross_lane;
  logic        [       TAG_W-1:0] cross_tag;
  logic signed [     TOTAL_W-1:0] squares;
  logic signed [     CROSS_W-1:0] cross_term;

  logic signed [     TOTAL_W-1:0] difference;
  logic        [     TOTAL_W-1:0] magnitude;
  logic                           high;

  // Hold the lane states of the finished dwell while the next one runs
  always_ff @(posedge clk) begin
    if (capture) begin
      held_coef   <= coef;
      held_state1 <= state1;
      held_state2 <= state2;
      held_tag    <= capture_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      busy <= 1'b0;
      lane <= '0;
    end else if (capture) begin
      busy <= 1'b1;
      lane <= '0;
    end else if (busy) begin
      busy <= lane != LANE_INDEX_W'(ACQ_LANES - 1);
      lane <= lane + 1'b1;
    end
  end

  // Squares and c s(N-1)
  always_ff @(posedge clk) begin
    if (!rst_n || flush) square_valid <= 1'b0;
    else if (busy || square_valid) square_valid <= busy;
  end

  always_ff @(posedge clk) begin
    if (busy) begin
      square_lane <= lane;
      square_tag <= held_tag;
      square1 <= held_state1[lane] * held_state1[lane];
      square2 <= held_state2[lane] * held_state2[lane];
      scaled1       <= SCALED_W'((held_coef[lane] * held_state1[lane] +
          ((COEF_LANE_W + LANE_W)'(1) <<< (COEF_LANE_FRAC - 1))) >>> COEF_LANE_FRAC);
      square_state2 <= held_state2[lane];
    end
  end

  // Cross term c s(N-1) s(N-2)
  always_ff @(posedge clk) begin
    if (!rst_n || flush) cross_valid <= 1'b0;
    else if (square_valid || cross_valid) cross_valid <= square_valid;
  end

  always_ff @(posedge clk) begin
    if (square_valid) begin
      cross_lane <= square_lane;
      cross_tag  <= square_tag;
      squares    <= TOTAL_W'(square1) + TOTAL_W'(square2);
      cross_term <= scaled1 * square_state2;
    end
  end

  // |X|^2 = s1^2 + s2^2 - c s1 s2, never negative, saturated to the power word
  assign difference = squares - TOTAL_W'(cross_term);
  assign magnitude = difference < 0 ? '0 : difference >> DROP;
  assign high = magnitude > POWER_MAX;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) power_valid <= 1'b0;
    else if (cross_valid || power_valid) power_valid <= cross_valid;
  end

  always_ff @(posedge clk) begin
    if (cross_valid) begin
      power      <= high ? {ACQ_POWER_W{1'b1}} : magnitude[ACQ_POWER_W-1:0];
      power_lane <= cross_lane;
      power_tag  <= cross_tag;
    end
  end

  assign clip = cross_valid && high;

endmodule
