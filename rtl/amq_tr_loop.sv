// Timing loop filter

module amq_tr_loop
  import amq_pkg::*;
#(
    parameter int Z_W          = 16,
    parameter int Z_FRAC       = 11,
    parameter int P_SCALE      = 6,
    parameter int I_SCALE      = 3,
    parameter int LEAD_W       = 20,
    parameter int FREQ_LIMIT_W = 20
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      enable,
    input  logic                      ignore,
    input  logic                      integrate,
    input  logic signed [    Z_W-1:0] z,
    input  logic                      z_valid,
    input  logic        [SHIFT_W-1:0] kp,
    input  logic        [SHIFT_W-1:0] ki,
    input  logic                      step_up,
    input  logic                      step_down,
    output logic                      lead_up,
    output logic                      lead_down,
    output logic                      saturated
);

  // Proportional step in phase LSB: z * 2^(P_SCALE - kp), and integral step in
  // frequency LSB: z * 2^(I_SCALE - ki). One extra bit is kept for rounding.
  localparam int P_LEFT = P_SCALE + PI_FRAC - Z_FRAC;
  localparam int I_LEFT = I_SCALE + TR_FREQ_FRAC - Z_FRAC;
  localparam int P_WIDE_W = Z_W + P_LEFT + 1;
  localparam int I_WIDE_W = Z_W + I_LEFT + 1;
  localparam int FREQ_SUM_W = I_WIDE_W + 1;
  localparam int TURN_W = TR_FREQ_W - (TR_FREQ_FRAC - PI_FRAC);
  localparam int SUM_W = P_WIDE_W + 2;

  localparam logic signed [LEAD_W-1:0] LEAD_MAX = {1'b0, {(LEAD_W - 1) {1'b1}}};
  localparam logic signed [LEAD_W-1:0] LEAD_MIN = {1'b1, {(LEAD_W - 1) {1'b0}}};
  localparam logic signed [I_WIDE_W-1:0] FREQ_MAX = I_WIDE_W'(1) <<< FREQ_LIMIT_W;
  localparam logic signed [I_WIDE_W-1:0] FREQ_MIN = -FREQ_MAX;
  localparam logic signed [FREQ_SUM_W-1:0] FREQ_SUM_MAX = FREQ_SUM_W'(FREQ_MAX);
  localparam logic signed [FREQ_SUM_W-1:0] FREQ_SUM_MIN = FREQ_SUM_W'(FREQ_MIN);
  localparam logic signed [SUM_W-1:0] ONE_CODE = SUM_W'(1) <<< PI_FRAC;

  logic signed [  P_WIDE_W-1:0] p_shifted;
  logic signed [    P_WIDE_W:0] p_round_sum;
  logic signed [  P_WIDE_W-1:0] p_rounded;
  logic signed [  I_WIDE_W-1:0] i_shifted;
  logic signed [    I_WIDE_W:0] i_round_sum;
  logic signed [  I_WIDE_W-1:0] i_rounded;
  logic                         p_high;
  logic                         p_low;
  logic                         i_high;
  logic                         i_low;

  logic signed [  P_WIDE_W-1:0] p_increment;
  logic signed [  I_WIDE_W-1:0] i_increment;
  logic                         increment_valid;
  logic                         increment_clip;

  logic signed [    LEAD_W-1:0] lead;
  logic signed [ TR_FREQ_W-1:0] frequency;
  logic                         apply;
  logic signed [    TURN_W-1:0] turn;
  logic signed [     SUM_W-1:0] step_amount;
  logic signed [     SUM_W-1:0] lead_sum;
  logic                         lead_high;
  logic                         lead_low;
  logic signed [    LEAD_W-1:0] lead_next;
  logic signed [FREQ_SUM_W-1:0] freq_sum;
  logic                         freq_high;
  logic                         freq_low;
  logic                         freq_stall;
  logic                         freq_enable;
  logic signed [ TR_FREQ_W-1:0] freq_next;

  // Scale by the gear's shifts, round to nearest
  assign p_shifted = (P_WIDE_W'(z) <<< (P_LEFT + 1)) >>> kp;
  assign i_shifted = (I_WIDE_W'(z) <<< (I_LEFT + 1)) >>> ki;
  assign p_round_sum = (P_WIDE_W + 1)'(p_shifted) + 1'b1;
  assign i_round_sum = (I_WIDE_W + 1)'(i_shifted) + 1'b1;
  assign p_rounded = P_WIDE_W'(p_round_sum >>> 1);
  assign i_rounded = I_WIDE_W'(i_round_sum >>> 1);

  // Flag a single step beyond the range of its register. The step itself is
  // kept whole, and only the sum with the register saturates, so a step from
  // the opposite bound still reaches the bound.
  assign p_high = p_rounded > P_WIDE_W'(LEAD_MAX);
  assign p_low = p_rounded < P_WIDE_W'(LEAD_MIN);
  assign i_high = i_rounded > FREQ_MAX;
  assign i_low = i_rounded < FREQ_MIN;

  always_ff @(posedge clk) begin
    if (z_valid) begin
      p_increment <= p_rounded;
      i_increment <= i_rounded;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      increment_valid <= 1'b0;
      increment_clip  <= 1'b0;
    end else begin
      increment_valid <= z_valid && enable && !ignore;
      increment_clip  <= z_valid && (p_high || p_low || i_high || i_low);
    end
  end

  // Request a PI step toward the integer part of the phase
  assign lead_up = !lead[LEAD_W-1] && (lead[LEAD_W-2:PI_FRAC] != '0);
  assign lead_down = lead[LEAD_W-1];

  // Turn the phase by the frequency and the proportional step. A hold or a long
  // run also drops the increments still in flight.
  assign apply = enable && increment_valid && !ignore;
  assign turn = frequency[TR_FREQ_W-1:TR_FREQ_FRAC-PI_FRAC];

  always_comb begin
    if (step_up) step_amount = ONE_CODE;
    else if (step_down) step_amount = -ONE_CODE;
    else step_amount = '0;
  end

  assign lead_sum  = SUM_W'(lead) + SUM_W'(turn) - step_amount + (apply ? SUM_W'(p_increment) : SUM_W'(0));

  // Keep the lead over pi_code within its range. A lead held at a limit means
  // the limiter is slewing, so the frequency stops integrating that way.
  assign lead_high = lead_sum > SUM_W'(LEAD_MAX);
  assign lead_low = lead_sum < SUM_W'(LEAD_MIN);

  always_comb begin
    if (lead_high) lead_next = LEAD_MAX;
    else if (lead_low) lead_next = LEAD_MIN;
    else lead_next = LEAD_W'(lead_sum);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) lead <= '0;
    else if (enable) lead <= lead_next;
  end

  // Integrate the frequency, saturating at its bound
  assign freq_sum = FREQ_SUM_W'(frequency) + FREQ_SUM_W'(i_increment);
  assign freq_high = freq_sum > FREQ_SUM_MAX;
  assign freq_low = freq_sum < FREQ_SUM_MIN;
  assign freq_stall = (lead_high && !i_increment[I_WIDE_W-1]) ||
      (lead_low && i_increment[I_WIDE_W-1]);
  assign freq_enable = apply && integrate && !freq_stall;

  always_comb begin
    if (freq_high) freq_next = TR_FREQ_W'(FREQ_MAX);
    else if (freq_low) freq_next = TR_FREQ_W'(FREQ_MIN);
    else freq_next = TR_FREQ_W'(freq_sum);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) frequency <= '0;
    else if (freq_enable) frequency <= freq_next;
  end

  // Flag every clipping cycle
  always_ff @(posedge clk) begin
    if (!rst_n) saturated <= 1'b0;
    else saturated <= increment_clip || (freq_enable && (freq_high || freq_low));
  end

endmodule
