// Duplicate rule between the two tone cells

module amq_rfi_pair
  import amq_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic  [       15:0] dup_dist,
    input  logic  [       15:0] dup_dwell,
    input  logic  [  CELLS-1:0] running,
    input  logic  [  CELLS-1:0] retained,
    input  freq_t               freq_word[CELLS],
    input  logic  [POWER_W-1:0] power    [CELLS],
    output logic  [  CELLS-1:0] duplicate
);

  // Cells held at least 16 distances apart are on two tones. When such
  // cells meet, the rule waits 16 dwells so that two tones can sweep through
  // each other, and still frees one cell if they stay together.
  localparam int CROSSING_APART_SHIFT = 4;
  localparam int CROSSING_DWELL_SHIFT = 4;

  freq_t               distance;
  logic                apart;
  logic                far_apart;
  logic                close;
  logic                crossing;
  logic  [DWELL_W-1:0] count;
  logic  [  DWELL_W:0] count_next;
  logic  [  DWELL_W:0] limit;
  logic                fire;

  // Distance between the frequency words
  assign distance = (freq_word[0] >= freq_word[1]) ? freq_word[0] - freq_word[1] :
      freq_word[1] - freq_word[0];
  assign apart = distance > NCO_W'(dup_dist);
  assign far_apart = (NCO_W + 1)'(distance) > ((NCO_W + 1)'(dup_dist) << CROSSING_APART_SHIFT);
  assign close = (&running) && !apart;

  // Remember that both cells held their tones far apart
  always_ff @(posedge clk) begin
    if (!rst_n) crossing <= 1'b0;
    else if (!(&retained)) crossing <= 1'b0;
    else if (far_apart) crossing <= 1'b1;
  end

  // Count symbols spent close together
  assign count_next = (DWELL_W + 1)'(count) + 1'b1;
  assign limit = crossing ? (DWELL_W + 1)'(dup_dwell) << CROSSING_DWELL_SHIFT : (DWELL_W + 1)'(dup_dwell);
  assign fire = close && (count_next >= limit);

  always_ff @(posedge clk) begin
    if (!rst_n) count <= '0;
    else if (!close || fire) count <= '0;
    else if (!(&count)) count <= count_next[DWELL_W-1:0];
  end

  // Free the weaker cell, cell 1 on a tie
  assign duplicate[0] = fire && (power[0] < power[1]);
  assign duplicate[1] = fire && (power[1] <= power[0]);

endmodule
