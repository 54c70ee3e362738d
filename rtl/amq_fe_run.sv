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

  // Time the flag high and low
  logic [    LONG_W-1:0] high_count;
  logic [   QUIET_W-1:0] low_count;
  logic [   QUIET_W-1:0] long_age;
  logic [   QUIET_W-1:0] swing_window;
  logic                  long_flag;
  logic                  long_recent;

  assign long_flag = (high_count == LONG_W'(LONG_FLAG));
  assign swing_window = {run_holdoff, 2'b00};

  always_ff @(posedge clk) begin
    if (!rst_n || init) high_count <= '0;
    else if (flag_rise) high_count <= LONG_W'(1);
    else if (run_flag && !long_flag) high_count <= high_count + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || init) low_count <= '0;
    else if (run_flag) low_count <= '0;
    else if (low_count < swing_window) low_count <= low_count + 1'b1;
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

  // Recognize the periodic swings of a low tone
  //
  // An uncancelled tone below about 2 MHz pushes the decisions to one side for a few symbols
  // in each of its periods, and every rise would reload the hold-off. A short flag that rises
  // again within four hold-offs, with no long flag in that time, is taken as such a swing and
  // reports no run until the flag stays clear that long or stays up long enough to be a run.
  logic swing;
  logic swing_rise;

  assign swing_rise = flag_rise && !long_recent && (low_count >= QUIET_W'(SHORT_GAP)) &&
      (low_count < swing_window);

  always_ff @(posedge clk) begin
    if (!rst_n || init) swing <= 1'b0;
    else if (swing_rise) swing <= 1'b1;
    else if (run_flag && long_flag) swing <= 1'b0;
    else if (!run_flag && (low_count >= swing_window)) swing <= 1'b0;
  end

  assign run_active = !swing && (run_flag || (holdoff_count != '0));

endmodule
