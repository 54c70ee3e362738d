// Goertzel lane

module amq_acq_lane
  import amq_pkg::*;
#(
    parameter int LANE_W = 24,
    parameter int LANE_FRAC = 10,
    parameter int COEF_LANE_W = 16,
    parameter int COEF_LANE_FRAC = 14
) (
    input  logic                          clk,
    input  logic                          enable,
    input  logic                          start,
    input  logic signed [COEF_LANE_W-1:0] start_coef,
    input  eq_t                           sample,
    output logic signed [COEF_LANE_W-1:0] coef,
    output logic signed [     LANE_W-1:0] state1,
    output logic signed [     LANE_W-1:0] state2,
    output logic                          clip
);

  localparam int PRODUCT_W = COEF_LANE_W + LANE_W;
  localparam int SUM_W = PRODUCT_W + 2;
  localparam int SCALED_W = SUM_W - COEF_LANE_FRAC;
  localparam int ALIGN = COEF_LANE_FRAC + LANE_FRAC - EQ_FRAC;
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (COEF_LANE_FRAC - 1);
  localparam logic signed [SCALED_W-1:0] LANE_MAX = SCALED_W'({1'b0, {(LANE_W - 1) {1'b1}}});
  localparam logic signed [SCALED_W-1:0] LANE_MIN = -LANE_MAX - 1;

  logic signed [   SUM_W-1:0] sum_full;
  logic signed [SCALED_W-1:0] sum;
  logic signed [  LANE_W-1:0] state_next;

  // s(n) = x(n) + c s(n-1) - s(n-2), closed in one cycle. The addends are
  // aligned to the product, so they join its adder tree.
  assign sum_full = SUM_W'(coef) * SUM_W'(state1) + (SUM_W'(sample) <<< ALIGN) -
      (SUM_W'(state2) <<< COEF_LANE_FRAC) + ROUND_HALF;
  assign sum = SCALED_W'(sum_full >>> COEF_LANE_FRAC);

  always_comb begin
    if (sum > LANE_MAX) state_next = LANE_MAX[LANE_W-1:0];
    else if (sum < LANE_MIN) state_next = LANE_MIN[LANE_W-1:0];
    else state_next = sum[LANE_W-1:0];
  end

  assign clip = enable && !start && ((sum > LANE_MAX) || (sum < LANE_MIN));

  // Start each dwell from rest with the coefficient of its bin
  always_ff @(posedge clk) begin
    if (enable) begin
      if (start) begin
        coef   <= start_coef;
        state1 <= LANE_W'(sample) <<< (LANE_FRAC - EQ_FRAC);
        state2 <= '0;
      end else begin
        state1 <= state_next;
        state2 <= state1;
      end
    end
  end

endmodule
