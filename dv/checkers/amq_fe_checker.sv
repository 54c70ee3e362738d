// Front-end checker

module amq_fe_checker
  import amq_pkg::*;
#(
    parameter int OFFSET_W = 32,
    parameter int GAIN_W   = 12
) (
    input logic                  clk,
    input logic                  rst_n,
    // sequencer and configuration
    input state_e                state,
    input logic                  init,
    input logic                  agc_run,
    input logic                  agc_track,
    input logic                  agc_en,
    // front-end outputs
    input logic   [   PGA_W-1:0] pga_gain,
    input logic                  agc_step,
    input logic                  agc_limit,
    input logic                  agc_settled,
    input logic                  signal_detect,
    input logic                  blw_fast,
    input logic   [   PGA_W-1:0] regbus_pga_gain,
    input logic                  regbus_signal_detect,
    input logic                  regbus_blw_fast,
    // internal state
    input logic   [OFFSET_W-1:0] offset_estimate,
    input logic   [  GAIN_W-1:0] gain_factor,
    input logic                  gain_unity
);

  localparam logic [GAIN_W-1:0] GAIN_UNITY = GAIN_W'(1024);
  localparam logic [GAIN_W-1:0] GAIN_LOWEST = GAIN_W'(408);
  localparam logic [GAIN_W-1:0] GAIN_HIGHEST = GAIN_W'(2572);

  // Minimum distance between two steps: the PGA latency, the discarded
  // samples and a one-symbol window.
  localparam int STEP_SPACING = PGA_LAT + 3;

  // Keep the previous cycle's code and permission
  logic [PGA_W-1:0] previous_gain;
  logic previous_allowed;

  always_ff @(posedge clk) begin
    previous_gain <= pga_gain;
    previous_allowed <= agc_en && (agc_run || agc_track);
  end

  // Gain code moves one code at a time
  a_gain_one_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pga_gain != previous_gain) |->
      (pga_gain == previous_gain + PGA_W'(1)) || (pga_gain == previous_gain - PGA_W'(1)));

  // Step pulse marks exactly the code changes
  a_step_marks_change :
  assert property (@(posedge clk) disable iff (!rst_n) agc_step == (pga_gain != previous_gain));

  // Steps only where the AGC may run
  a_step_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) agc_step |-> previous_allowed);

  // Steps keep their distance
  a_step_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) agc_step |=> !agc_step [* STEP_SPACING - 1]);

  // Limit event only at the ends of the range and never with a step
  a_limit_at_range_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      agc_limit |-> !agc_step && ((pga_gain == '0) || (pga_gain == '1)));

  // Settled drops on a step and outside AGC behaviour
  a_settled_cleared_by_step :
  assert property (@(posedge clk) disable iff (!rst_n) agc_step |-> !agc_settled);

  a_settled_only_in_agc :
  assert property (@(posedge clk) disable iff (!rst_n) !agc_run |=> !agc_settled);

  // Offset frozen in IDLE and in the fast BLW gear, cleared by init
  logic [OFFSET_W-1:0] previous_offset;
  logic previous_frozen;
  logic previous_init;

  always_ff @(posedge clk) begin
    previous_offset <= offset_estimate;
    previous_frozen <= !init && ((state == ST_IDLE) || blw_fast);
    previous_init   <= init;
  end

  a_offset_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      previous_frozen |-> (offset_estimate == previous_offset));

  a_offset_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) previous_init |-> (offset_estimate == '0));

  // Compensation factor is one outside tracking and stays inside the table
  a_unity_outside_tracking :
  assert property (@(posedge clk) disable iff (!rst_n) !agc_track |-> ##2 gain_unity);

  a_unity_flag :
  assert property (@(posedge clk) disable iff (!rst_n) gain_unity |-> (gain_factor == GAIN_UNITY));

  a_factor_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gain_factor >= GAIN_LOWEST) && (gain_factor <= GAIN_HIGHEST));

  // Register bus mirrors the ports
  a_regbus_mirror :
  assert property (@(posedge clk) disable iff (!rst_n)
      (regbus_pga_gain == pga_gain) && (regbus_signal_detect == signal_detect) &&
      (regbus_blw_fast == blw_fast));

endmodule

bind amq_fe amq_fe_checker u_fe_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .state               (ctrl.state),
    .init                (ctrl.init),
    .agc_run             (ctrl.agc_run),
    .agc_track           (ctrl.agc_track),
    .agc_en              (regbus.cfg.agc_en),
    .pga_gain            (pga_gain),
    .agc_step            (agc_step),
    .agc_limit           (agc_limit),
    .agc_settled         (agc_settled),
    .signal_detect       (signal_detect),
    .blw_fast            (blw_fast),
    .regbus_pga_gain     (regbus.pga_gain),
    .regbus_signal_detect(regbus.signal_detect),
    .regbus_blw_fast     (regbus.blw_fast),
    .offset_estimate     (offset_estimate),
    .gain_factor         (gain_factor),
    .gain_unity          (gain_unity)
);
