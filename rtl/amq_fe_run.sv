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

  // A flag held this long is a run or uncorrected wander. A tone 6 dB under the signal turns
  // no -1 into +1 and holds the flag for a few cycles near its crest only.
  localparam int LONG_FLAG = 32;
  localparam int LONG_W = $clog2(LONG_FLAG + 1);

  // A rise this soon after a drop follows a wrong decision inside the same run
  localparam int SHORT_GAP = 16;
  localparam int QUIET_W = 18;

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

  // Count the symbols since the last decision of each outer level
  //
  // Inside a run at one level the decisions never reach the other outer level, even with
  // tones 6 dB under the signal on them, while a tone on live data leaves a decision of the
  // other level in every period. The flag alone does not tell them apart, because uncancelled
  // tones break a run into short flags much like their own swings.
  localparam int ONE_SIDED = 128;
  localparam int SIDE_W = $clog2(ONE_SIDED + 1);

  logic [SIDE_W-1:0] since_minus;
  logic [SIDE_W-1:0] since_plus;
  logic              one_sided;

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      since_minus <= '0;
      since_plus  <= '0;
    end else if (symbol_valid) begin
      if (symbol == SYM_NEG) since_minus <= '0;
      else if (since_minus < SIDE_W'(ONE_SIDED)) since_minus <= since_minus + 1'b1;
      if (symbol == SYM_POS) since_plus <= '0;
      else if (since_plus < SIDE_W'(ONE_SIDED)) since_plus <= since_plus + 1'b1;
    end
  end

  assign one_sided = mean[MEAN_W-1] ? (since_plus == SIDE_W'(ONE_SIDED)) :
      (since_minus == SIDE_W'(ONE_SIDED));

  // Time the flag high and low
  logic [    LONG_W-1:0] high_count;
  logic [    LONG_W-1:0] low_count;
  logic [   QUIET_W-1:0] long_age;
  logic [   QUIET_W-1:0] quiet_count;
  logic [   QUIET_W-1:0] swing_window;
  logic                  long_flag;
  logic                  long_recent;
  logic                  pending;
  logic                  window_open;

  assign long_flag = (high_count == LONG_W'(LONG_FLAG));
  assign swing_window = {run_holdoff, 2'b00};
  assign pending = run_flag || (holdoff_count != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || init) high_count <= '0;
    else if (flag_rise) high_count <= LONG_W'(1);
    else if (run_flag && !long_flag) high_count <= high_count + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || init) low_count <= '0;
    else if (run_flag) low_count <= '0;
    else if (low_count < LONG_W'(SHORT_GAP)) low_count <= low_count + 1'b1;
  end

  // Age the last long flag
  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      long_recent <= 1'b0;
      long_age <= '0;
    end else if (run_flag && long_flag) begin
      long_recent <= 1'b1;
      long_age <= '0;
    end else if (long_recent) begin
      long_recent <= (long_age + 1'b1) < swing_window;
      long_age <= long_age + 1'b1;
    end
  end

  // Open the swing window at the end of every hold-off
  //
  // The window runs from the end of the hold-off, reported or not, rather than from the drop
  // of the flag. A scan restarts only once the report ends, so its rest and its dwells must fit
  // in the window that follows.
  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      window_open <= 1'b0;
      quiet_count <= '0;
    end else if (pending) begin
      window_open <= (swing_window != '0);
      quiet_count <= '0;
    end else if (window_open) begin
      window_open <= (quiet_count + 1'b1) < swing_window;
      quiet_count <= quiet_count + 1'b1;
    end
  end

  // Recognize the periodic swings of a low tone
  //
  // An uncancelled tone below about 2 MHz pushes the decisions to one side for a few symbols
  // in each of its periods, and every rise would reload the hold-off. A short flag that rises
  // again inside the window, with no long flag in that time and a decision of the other side
  // in the last 128 symbols, is taken as such a swing. It reports no run until the window
  // closes, the flag stays up one-sided or the flag becomes long.
  logic swing;
  logic swing_rise;

  assign swing_rise = flag_rise && window_open && !long_recent && !one_sided &&
      (low_count >= LONG_W'(SHORT_GAP));

  always_ff @(posedge clk) begin
    if (!rst_n || init) swing <= 1'b0;
    else if (swing_rise) swing <= 1'b1;
    else if (run_flag && (long_flag || one_sided)) swing <= 1'b0;
    else if (!pending && !window_open) swing <= 1'b0;
  end

  assign run_active = !swing && pending;

endmodule
