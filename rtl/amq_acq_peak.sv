// Scan averaging, peak and floor

module amq_acq_peak
  import amq_pkg::*;
#(
    parameter int GROUP_W = 3,
    parameter int FLOOR_SUM_W = ACQ_POWER_W + $clog2(ACQ_BINS)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic [                  2:0] average_shift,
    input  logic                         power_valid,
    input  logic [      ACQ_POWER_W-1:0] power,
    input  logic [$clog2(ACQ_LANES)-1:0] power_lane,
    input  logic [          GROUP_W-1:0] power_group,
    input  logic                         power_first,
    input  logic                         power_last,
    input  logic                         power_final,
    output logic                         done,
    output logic [      ACQ_POWER_W-1:0] peak,
    output logic [ $clog2(ACQ_BINS)-1:0] peak_bin,
    output logic [      FLOOR_SUM_W-1:0] floor_sum
);

  localparam int LANE_INDEX_W = $clog2(ACQ_LANES);
  localparam int BIN_W = $clog2(ACQ_BINS);
  localparam int AVERAGE_MAX = 7;
  localparam int TOTAL_W = ACQ_POWER_W + AVERAGE_MAX;

  logic [    TOTAL_W-1:0] total      [ACQ_LANES];
  logic [    TOTAL_W-1:0] total_next;
  logic [ACQ_POWER_W-1:0] mean;
  logic [      BIN_W-1:0] bin;
  logic                   masked;

  // Sum the powers of one bin over the repeated dwells
  assign total_next = (power_first ? '0 : total[power_lane]) + TOTAL_W'(power);
  assign mean = ACQ_POWER_W'(total_next >> average_shift);
  assign bin = {power_group, power_lane};
  assign masked = bin == '0;

  always_ff @(posedge clk) begin
    if (power_valid && !power_last) total[power_lane] <= total_next;
  end

  // Track the largest unmasked bin and the floor sum
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      peak      <= '0;
      peak_bin  <= '0;
      floor_sum <= '0;
    end else if (power_valid && power_last && !masked) begin
      floor_sum <= floor_sum + FLOOR_SUM_W'(mean);
      if (mean > peak) begin
        peak     <= mean;
        peak_bin <= bin;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) done <= 1'b0;
    else
      done <= power_valid && power_final && power_last &&
        (power_lane == LANE_INDEX_W'(ACQ_LANES - 1));
  end

endmodule
