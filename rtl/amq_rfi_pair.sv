// Duplicate rule between the two tone cells

module amq_rfi_pair
  import amq_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic  [       15:0] dup_dist,
    input  logic  [DWELL_W-1:0] dup_dwell,
    input  logic  [       15:0] cross_dist,
    input  logic  [  CELLS-1:0] running,
    input  logic  [  CELLS-1:0] track,
    input  freq_t               freq_word  [CELLS],
    input  logic  [POWER_W-1:0] power      [CELLS],
    output logic  [  CELLS-1:0] duplicate,
    output logic                pair_near,
    output logic                pair_merged
);

  freq_t               distance;
  logic                close;
  logic  [DWELL_W-1:0] count;
  logic  [  DWELL_W:0] count_next;
  logic                fire;

  // Distance between the frequency words
  assign distance = (freq_word[0] >= freq_word[1]) ? freq_word[0] - freq_word[1] :
      freq_word[1] - freq_word[0];
  assign close = (&running) && (distance <= NCO_W'(dup_dist));

  // Both tracking cells run the crossing gear while their words are near,
  // unless they are as close as duplicates
  assign pair_near = (&track) && (distance < NCO_W'(cross_dist));
  assign pair_merged = distance <= NCO_W'(dup_dist);

  // Count symbols spent close together
  assign count_next = (DWELL_W + 1)'(count) + 1'b1;
  assign fire = close && (count_next >= (DWELL_W + 1)'(dup_dwell));

  always_ff @(posedge clk) begin
    if (!rst_n) count <= '0;
    else if (!close || fire) count <= '0;
    else if (!(&count)) count <= count_next[DWELL_W-1:0];
  end

  // Free the weaker cell, cell 1 on a tie
  assign duplicate[0] = fire && (power[0] < power[1]);
  assign duplicate[1] = fire && (power[1] <= power[0]);

endmodule
