// PI code step limiter

module amq_tr_limiter
  import amq_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            enable,
    input  logic [     7:0] interval,
    input  logic            lead_up,
    input  logic            lead_down,
    output logic            step_up,
    output logic            step_down,
    output logic [PI_W-1:0] pi_code
);

  localparam int COUNT_W = 8;

  logic [PI_RESET_CYCLES-1:0] reset_fill;
  logic                       reset_full;
  logic [        COUNT_W-1:0] since_step;
  logic                       step_ready;
  logic                       step;

  // Fill a shift register with ones while rst_n is low. It needs no reset of
  // its own, so it also clears an unknown code in simulation. Every stage must
  // be set, because a power-up pattern with only the last stage set would
  // otherwise force a jump.
  always_ff @(posedge clk) begin
    if (!rst_n) reset_fill <= {reset_fill[PI_RESET_CYCLES-2:0], 1'b1};
    else if (reset_fill[0]) reset_fill <= '0;
  end

  assign reset_full = &reset_fill;

  // Step toward the phase once the interval has passed
  assign step_ready = ({1'b0, since_step} + 1'b1) >= {1'b0, interval};
  assign step_up = enable && step_ready && lead_up;
  assign step_down = enable && step_ready && lead_down;
  assign step = step_up || step_down;

  // Count symbols since the last step
  always_ff @(posedge clk) begin
    if (!rst_n) since_step <= '0;
    else if (step) since_step <= '0;
    else if (since_step != '1) since_step <= since_step + 1'b1;
  end

  // Walk to 0 along the shorter way in reset, one code per cycle. Codes 64 and
  // above go up through 127.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      if (reset_full) pi_code <= '0;
      else if (pi_code[PI_W-1]) pi_code <= pi_code + 1'b1;
      else if (pi_code != '0) pi_code <= pi_code - 1'b1;
    end else if (step_up) begin
      pi_code <= pi_code + 1'b1;
    end else if (step_down) begin
      pi_code <= pi_code - 1'b1;
    end
  end

endmodule
