// Long-run detector

module amq_fe_run
  import amq_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           init,
    // decision broadcast
    input  logic           symbol_valid,
    input  symbol_t        symbol,
    // configuration
    input  logic    [ 7:0] run_thr,
    input  logic    [ 3:0] run_shift,
    input  logic    [15:0] run_holdoff,
    // status
    output logic           run_active
);

  localparam int MEAN_FRAC = 24;  // the largest shift and the 8 threshold bits, one to spare
  localparam int MEAN_W = MEAN_FRAC + 2;
  localparam int THR_FRAC = 8;

  // Move the mean toward each decision
  logic signed [MEAN_W-1:0] mean;
  logic signed [MEAN_W-1:0] target;
  logic signed [  MEAN_W:0] difference;
  logic signed [MEAN_W-1:0] mean_next;

  assign target = MEAN_W'(symbol) <<< MEAN_FRAC;
  assign difference = (MEAN_W + 1)'(target) - (MEAN_W + 1)'(mean);

  // The mean stays between its old value and the decision, so inside
  // [-1, 1], and the sum cannot overflow.
  assign mean_next = mean + MEAN_W'(difference >>> run_shift);

  always_ff @(posedge clk) begin
    if (!rst_n || init) mean <= '0;
    else if (symbol_valid) mean <= mean_next;
  end

  // Compare the magnitude against the threshold
  logic signed [MEAN_W-1:0] bound;
  logic over;
  logic run_flag;

  assign bound = MEAN_W'({1'b0, run_thr}) <<< (MEAN_FRAC - THR_FRAC);
  assign over  = (mean > bound) || (mean < -bound);

  always_ff @(posedge clk) begin
    if (!rst_n || init) run_flag <= 1'b0;
    else run_flag <= over;
  end

  // Load the hold-off as the flag rises, count it down once the flag drops
  logic [15:0] holdoff_count;
  logic flag_rise;
  logic holdoff_running;

  assign flag_rise = over && !run_flag;
  assign holdoff_running = !run_flag && (holdoff_count != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || init) holdoff_count <= '0;
    else if (flag_rise) holdoff_count <= run_holdoff;
    else if (holdoff_running) holdoff_count <= holdoff_count - 16'd1;
  end

  assign run_active = run_flag || (holdoff_count != '0);

endmodule
