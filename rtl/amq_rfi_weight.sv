// Tone weight component update

module amq_rfi_weight
  import amq_pkg::*;
#(
    parameter int ACC_W = 28,
    parameter int GRADIENT_W = 18,
    parameter int ALIGN = 10
) (
    input  logic signed [     ACC_W-1:0] acc,
    input  logic signed [GRADIENT_W-1:0] gradient,
    input  logic        [   SHIFT_W-1:0] step_shift,
    input  logic        [   SHIFT_W-1:0] leak_shift,
    output logic signed [     ACC_W-1:0] acc_next,
    output logic                         clip
);

  localparam int SUM_W = ACC_W + 2;
  localparam logic signed [SUM_W-1:0] ACC_MAX = SUM_W'({1'b0, {(ACC_W - 1) {1'b1}}});
  localparam logic signed [SUM_W-1:0] ACC_MIN = -ACC_MAX - 1;

  logic signed [SUM_W-1:0] step;
  logic signed [SUM_W-1:0] leak;
  logic signed [SUM_W-1:0] sum;

  // Add the scaled gradient and take off the leak
  assign step = (SUM_W'(gradient) <<< ALIGN) >>> step_shift;
  assign leak = SUM_W'(acc) >>> leak_shift;
  assign sum  = SUM_W'(acc) + step - leak;

  // Saturate to the accumulator
  assign clip = (sum > ACC_MAX) || (sum < ACC_MIN);

  always_comb begin
    if (sum > ACC_MAX) acc_next = ACC_MAX[ACC_W-1:0];
    else if (sum < ACC_MIN) acc_next = ACC_MIN[ACC_W-1:0];
    else acc_next = sum[ACC_W-1:0];
  end

endmodule
