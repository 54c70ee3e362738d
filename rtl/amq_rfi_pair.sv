// Duplicate rule between the two tone cells

module amq_rfi_pair
  import amq_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic        [       15:0] dup_dist,
    input  logic        [DWELL_W-1:0] dup_dwell,
    input  logic        [       15:0] cross_dist,
    input  logic        [  CELLS-1:0] running,
    input  logic        [  CELLS-1:0] track,
    input  freq_t                     freq_word  [CELLS],
    input  logic        [POWER_W-1:0] power      [CELLS],
    input  logic signed [SLOPE_W-1:0] slope_rate [CELLS],
    input  logic        [  CELLS-1:0] slope_valid,
    output logic        [  CELLS-1:0] duplicate,
    output logic                      pair_near,
    output logic                      pair_merged,
    output logic                      pair_coast,
    output logic                      pair_shared
);

  // Travel is counted in 2^-16 word LSB, the unit of the slope per symbol
  localparam int TRAVEL_W = 36;
  localparam int TRAVEL_SHIFT = 18;
  localparam int HOLD_W = DWELL_W + 4;
  localparam int INTRUDE_DWELL = 2048;
  localparam int INTRUDE_W = $clog2(INTRUDE_DWELL) + 1;

  freq_t                       distance;
  logic                        near;
  logic                        merged;
  logic                        coast_zone;
  logic                        shared_zone;
  logic                        close;
  logic        [  DWELL_W-1:0] count;
  logic        [    DWELL_W:0] count_next;
  logic                        fire;
  logic signed [    SLOPE_W:0] slope_difference;
  logic        [    SLOPE_W:0] rate;
  logic        [ TRAVEL_W-1:0] travel;
  logic        [   TRAVEL_W:0] travel_next;
  logic        [ TRAVEL_W-1:0] travel_limit;
  logic                        passing;
  logic        [    CELLS-1:0] intruding;
  logic        [INTRUDE_W-1:0] intrude_count;
  logic                        intruded;

  // Register the verdicts on the words, so that they leave flops and do not
  // stack a comparison of both words on the oscillator's adders
  assign distance = (freq_word[0] >= freq_word[1]) ? freq_word[0] - freq_word[1] :
      freq_word[1] - freq_word[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      near        <= 1'b0;
      merged      <= 1'b0;
      coast_zone  <= 1'b0;
      shared_zone <= 1'b0;
    end else begin
      near <= distance < NCO_W'(cross_dist);
      merged <= distance <= NCO_W'(dup_dist);
      shared_zone <= distance < (NCO_W'(dup_dist) << 2);
      coast_zone <= (distance < NCO_W'(cross_dist >> 2)) ||
          (coast_zone && passing && (distance < NCO_W'(cross_dist >> 1)));
    end
  end

  // Both tracking cells run the crossing gear while their words are near
  assign pair_near = (&track) && near;
  assign pair_merged = merged;
  assign pair_coast = coast_zone && passing;
  assign pair_shared = shared_zone && passing;
  assign close = (&running) && merged;

  // Relative slope of the two words
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slope_difference <= '0;
      rate             <= '0;
    end else begin
      slope_difference <= (SLOPE_W + 1)'(slope_rate[0]) - (SLOPE_W + 1)'(slope_rate[1]);
      rate <= slope_difference[SLOPE_W] ? unsigned'(-slope_difference) :
          unsigned'(slope_difference);
    end
  end

  // Sum the travel that the slopes predict while the words are close
  assign travel_next  = (TRAVEL_W + 1)'(travel) + (TRAVEL_W + 1)'(rate);
  assign travel_limit = TRAVEL_W'(dup_dist) << TRAVEL_SHIFT;

  always_ff @(posedge clk) begin
    if (!rst_n) travel <= '0;
    else if (!close || fire) travel <= '0;
    else travel <= travel_next[TRAVEL_W] ? '1 : travel_next[TRAVEL_W-1:0];
  end

  // Two tracking cells with measured slopes pass through each other until the
  // slopes predict four duplicate distances of travel, and for at most 16
  // dwells, because two cells on one tone have nearly equal slopes
  always_ff @(posedge clk) begin
    if (!rst_n) passing <= 1'b0;
    else
      passing <= (&track) && (&slope_valid) && (travel < travel_limit) &&
          (HOLD_W'(count) < (HOLD_W'(dup_dwell) << 4));
  end

  // Count symbols spent close together
  assign count_next = (DWELL_W + 1)'(count) + 1'b1;
  assign fire = close && !passing && (count_next >= (DWELL_W + 1)'(dup_dwell));

  always_ff @(posedge clk) begin
    if (!rst_n) count <= '0;
    else if (!close || fire) count <= '0;
    else if (!(&count)) count <= count_next[DWELL_W-1:0];
  end

  // Count symbols that a pull-in spends near a tracking cell
  assign intruding[0] = running[0] && !track[0] && track[1] && near;
  assign intruding[1] = running[1] && !track[1] && track[0] && near;
  assign intruded = (|intruding) && (intrude_count == INTRUDE_W'(INTRUDE_DWELL - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) intrude_count <= '0;
    else if (!(|intruding) || intruded) intrude_count <= '0;
    else intrude_count <= intrude_count + 1'b1;
  end

  // Free the weaker cell, cell 1 on a tie. A pull-in that stays near a
  // tracking cell has run onto the tone that the other cell holds, and it is
  // freed before its large step splits that tone between the two weights.
  assign duplicate[0] = (fire && (power[0] < power[1])) || (intruded && intruding[0]);
  assign duplicate[1] = (fire && (power[1] <= power[0])) || (intruded && intruding[1]);

endmodule
