// Scan averaging, whitening, peak and floor

module amq_acq_peak
  import amq_pkg::*;
  import amq_acq_whiten_pkg::*;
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
    output logic [      ACQ_POWER_W-1:0] peak_power,
    output logic [ $clog2(ACQ_BINS)-1:0] peak_bin,
    output logic [      FLOOR_SUM_W-1:0] floor_sum,
    output logic [ $clog2(ACQ_BINS)-1:0] floor_count,
    output logic                         line,
    output logic                         clip
);

  localparam int LANE_INDEX_W = $clog2(ACQ_LANES);
  localparam int BIN_W = $clog2(ACQ_BINS);
  localparam int AVERAGE_MAX = 7;
  localparam int TOTAL_W = ACQ_POWER_W + AVERAGE_MAX;
  localparam int PRODUCT_W = ACQ_POWER_W + WHITEN_W;
  localparam logic [BIN_W-1:0] LAST_BIN = BIN_W'(ACQ_BINS - 1);

  logic [    TOTAL_W-1:0] total           [ACQ_LANES];
  logic [    TOTAL_W-1:0] total_next;
  logic [ACQ_POWER_W-1:0] mean;
  logic [      BIN_W-1:0] bin;
  logic                   final_bin;

  logic                   bin_valid;
  logic [ACQ_POWER_W-1:0] bin_power;
  logic [      BIN_W-1:0] bin_index;
  logic                   bin_final;
  logic [  PRODUCT_W-1:0] product;
  logic [  PRODUCT_W-1:0] product_scaled;
  logic                   high;

  logic                   white_valid;
  logic [ACQ_POWER_W-1:0] white;
  logic [ACQ_POWER_W-1:0] white_power;
  logic [      BIN_W-1:0] white_bin;
  logic                   white_final;
  logic                   white_masked;

  logic [FLOOR_SUM_W-1:0] total_sum;
  logic [ACQ_POWER_W-1:0] previous;
  logic [ACQ_POWER_W-1:0] before_previous;
  logic [ACQ_POWER_W-1:0] left;
  logic [ACQ_POWER_W-1:0] right;
  logic [ACQ_POWER_W-1:0] far_left;
  logic [ACQ_POWER_W-1:0] far_right;
  logic                   far_left_valid;
  logic                   far_right_valid;
  logic [            1:0] right_pending;
  logic [ACQ_POWER_W-1:0] far_nearest;
  logic                   summed;
  logic [FLOOR_SUM_W-1:0] neighbours;

  // Sum the powers of one bin over the repeated dwells
  assign total_next = (power_first ? '0 : total[power_lane]) + TOTAL_W'(power);
  assign mean = ACQ_POWER_W'(total_next >> average_shift);
  assign bin = {power_group, power_lane};
  assign final_bin = power_final && (power_lane == LANE_INDEX_W'(ACQ_LANES - 1));

  always_ff @(posedge clk) begin
    if (power_valid && !power_last) total[power_lane] <= total_next;
  end

  // Register each finished bin
  always_ff @(posedge clk) begin
    if (!rst_n || clear) bin_valid <= 1'b0;
    else if (power_valid || bin_valid) bin_valid <= power_valid && power_last;
  end

  always_ff @(posedge clk) begin
    if (power_valid && power_last) begin
      bin_power <= mean;
      bin_index <= bin;
      bin_final <= final_bin;
    end
  end

  // Whiten by the inverse MLT-3 spectrum, saturated to the power word
  assign product = PRODUCT_W'(bin_power) * PRODUCT_W'(WHITEN[bin_index]);
  assign product_scaled = product >> WHITEN_FRAC;
  assign high = product_scaled > PRODUCT_W'({ACQ_POWER_W{1'b1}});

  always_ff @(posedge clk) begin
    if (!rst_n || clear) white_valid <= 1'b0;
    else if (bin_valid || white_valid) white_valid <= bin_valid;
  end

  always_ff @(posedge clk) begin
    if (bin_valid) begin
      white       <= high ? {ACQ_POWER_W{1'b1}} : product_scaled[ACQ_POWER_W-1:0];
      white_power <= bin_power;
      white_bin   <= bin_index;
      white_final <= bin_final;
    end
  end

  assign clip = bin_valid && high;
  assign white_masked = white_bin == '0;

  // Track the largest bin with the whitened powers of it and its two
  // neighbours. Bins arrive in increasing order, so the left neighbour is the
  // previous bin and the right one is the next bin that does not take over.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      total_sum       <= '0;
      previous        <= '0;
      before_previous <= '0;
      peak            <= '0;
      peak_power      <= '0;
      peak_bin        <= '0;
      left            <= '0;
      right           <= '0;
      far_left        <= '0;
      far_right       <= '0;
      far_left_valid  <= 1'b0;
      far_right_valid <= 1'b0;
      right_pending   <= '0;
    end else if (white_valid && white_masked) begin
      previous        <= '0;
      before_previous <= '0;
    end else if (white_valid) begin
      total_sum       <= total_sum + FLOOR_SUM_W'(white);
      previous        <= white;
      before_previous <= previous;
      if (white_power > peak_power) begin
        peak            <= white;
        peak_power      <= white_power;
        peak_bin        <= white_bin;
        left            <= previous;
        right           <= '0;
        far_left        <= before_previous;
        far_left_valid  <= white_bin > BIN_W'(2);
        far_right       <= '0;
        far_right_valid <= white_bin < LAST_BIN - BIN_W'(1);
        right_pending   <= (white_bin != LAST_BIN) ? 2'd2 : 2'd0;
      end else if (right_pending == 2'd2) begin
        right         <= white;
        right_pending <= 2'd1;
      end else if (right_pending == 2'd1) begin
        far_right     <= white;
        right_pending <= 2'd0;
      end
    end
  end

  // Floor without the peak and its neighbours
  always_ff @(posedge clk) begin
    if (!rst_n || clear) summed <= 1'b0;
    else summed <= white_valid && white_final;
  end

  assign neighbours = FLOOR_SUM_W'(peak) + FLOOR_SUM_W'(left) + FLOOR_SUM_W'(right);

  // A tone leaves the bins two away from its peak far below it, while a
  // broadband rise does not. The lower of the two counts, so a second tone two
  // bins away does not hide the first.
  always_comb begin
    if (far_left_valid && far_right_valid)
      far_nearest = (far_left < far_right) ? far_left : far_right;
    else if (far_left_valid) far_nearest = far_left;
    else far_nearest = far_right;
  end

  always_ff @(posedge clk) begin
    if (summed) begin
      line <= (ACQ_POWER_W + 2)'(peak) > (ACQ_POWER_W + 2)'(far_nearest) << 2;
      floor_sum <= total_sum - neighbours;
      floor_count <= BIN_W'(ACQ_BINS - 4) + BIN_W'(peak_bin == BIN_W'(1)) +
          BIN_W'(peak_bin == LAST_BIN);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) done <= 1'b0;
    else done <= summed;
  end

endmodule
