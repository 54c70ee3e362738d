// Tone cell sine and cosine

module amq_rfi_sine
  import amq_pkg::*;
#(
    parameter int PHASE_W = 16
) (
    input  logic                      clk,
    input  logic                      enable,
    input  logic        [PHASE_W-1:0] phase,
    output logic signed [ SINE_W-1:0] cosine,
    output logic signed [ SINE_W-1:0] sine
);

  localparam int INDEX_W = $clog2(SINE_ENTRIES);
  localparam int FRACTION_W = PHASE_W - 2 - INDEX_W;
  localparam int ENTRY_W = SINE_W - 1;
  localparam int STEP_W = ENTRY_W + 1;
  localparam int BLEND_W = STEP_W + FRACTION_W + 1;
  localparam logic signed [BLEND_W-1:0] BLEND_HALF = BLEND_W'(1) << (FRACTION_W - 1);

  // Quarter wave, round(2047 sin(pi k / 128)) for k = 0..63, and k = 64 apart
  localparam logic [ENTRY_W-1:0] QUARTER_END = 11'd2047;
  localparam logic [ENTRY_W-1:0] QUARTER[SINE_ENTRIES] = '{
      11'd0,
      11'd50,
      11'd100,
      11'd151,
      11'd201,
      11'd251,
      11'd300,
      11'd350,
      11'd399,
      11'd449,
      11'd497,
      11'd546,
      11'd594,
      11'd642,
      11'd690,
      11'd737,
      11'd783,
      11'd830,
      11'd875,
      11'd920,
      11'd965,
      11'd1009,
      11'd1052,
      11'd1095,
      11'd1137,
      11'd1179,
      11'd1219,
      11'd1259,
      11'd1299,
      11'd1337,
      11'd1375,
      11'd1411,
      11'd1447,
      11'd1483,
      11'd1517,
      11'd1550,
      11'd1582,
      11'd1614,
      11'd1644,
      11'd1674,
      11'd1702,
      11'd1729,
      11'd1756,
      11'd1781,
      11'd1805,
      11'd1828,
      11'd1850,
      11'd1871,
      11'd1891,
      11'd1910,
      11'd1927,
      11'd1944,
      11'd1959,
      11'd1973,
      11'd1986,
      11'd1997,
      11'd2008,
      11'd2017,
      11'd2025,
      11'd2032,
      11'd2037,
      11'd2041,
      11'd2045,
      11'd2046
  };

  logic        [           1:0] quadrant;
  logic        [   INDEX_W-1:0] index;
  logic        [   INDEX_W-1:0] index_next;
  logic        [   INDEX_W-1:0] index_mirror;
  logic        [FRACTION_W-1:0] fraction;
  logic        [   ENTRY_W-1:0] rising_next;
  logic        [   ENTRY_W-1:0] falling_entry;

  logic signed [    SINE_W-1:0] rising_base;
  logic signed [    STEP_W-1:0] rising_step;
  logic signed [    SINE_W-1:0] falling_base;
  logic signed [    STEP_W-1:0] falling_step;
  logic signed [    SINE_W-1:0] sine_base_next;
  logic signed [    STEP_W-1:0] sine_step_next;
  logic signed [    SINE_W-1:0] cosine_base_next;
  logic signed [    STEP_W-1:0] cosine_step_next;

  logic        [FRACTION_W-1:0] fraction_q;
  logic signed [    SINE_W-1:0] sine_base;
  logic signed [    STEP_W-1:0] sine_step;
  logic signed [    SINE_W-1:0] cosine_base;
  logic signed [    STEP_W-1:0] cosine_step;

  // Split the phase into quadrant, table index and fraction
  assign quadrant = phase[PHASE_W-1-:2];
  assign index = phase[PHASE_W-3-:INDEX_W];
  assign fraction = phase[FRACTION_W-1:0];
  assign index_next = index + 1'b1;
  assign index_mirror = -index;

  // Read both ends of the segment. sin(pi/2 r) reads entries k and k + 1,
  // cos(pi/2 r) reads the mirrored 64 - k and 63 - k, so both stay symmetric.
  assign rising_next = (&index) ? QUARTER_END : QUARTER[index_next];
  assign falling_entry = (index == '0) ? QUARTER_END : QUARTER[index_mirror];
  assign rising_base = $signed({1'b0, QUARTER[index]});
  assign rising_step = $signed({1'b0, rising_next}) - rising_base;
  assign falling_base = $signed({1'b0, falling_entry});
  assign falling_step = $signed({1'b0, QUARTER[~index]}) - falling_base;

  // Fold into the quadrant ahead of the interpolation
  always_comb begin
    case (quadrant)
      2'd0: begin
        sine_base_next   = rising_base;
        sine_step_next   = rising_step;
        cosine_base_next = falling_base;
        cosine_step_next = falling_step;
      end
      2'd1: begin
        sine_base_next   = falling_base;
        sine_step_next   = falling_step;
        cosine_base_next = -rising_base;
        cosine_step_next = -rising_step;
      end
      2'd2: begin
        sine_base_next   = -rising_base;
        sine_step_next   = -rising_step;
        cosine_base_next = -falling_base;
        cosine_step_next = -falling_step;
      end
      default: begin
        sine_base_next   = -falling_base;
        sine_step_next   = -falling_step;
        cosine_base_next = rising_base;
        cosine_step_next = rising_step;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      fraction_q  <= fraction;
      sine_base   <= sine_base_next;
      sine_step   <= sine_step_next;
      cosine_base <= cosine_base_next;
      cosine_step <= cosine_step_next;
    end
  end

  // Interpolate
  always_ff @(posedge clk) begin
    if (enable) begin
      sine <= sine_base + SINE_W'((BLEND_W'(sine_step) * $signed(
          {1'b0, fraction_q}
      ) + BLEND_HALF) >>> FRACTION_W);
      cosine <= cosine_base + SINE_W'((BLEND_W'(cosine_step) * $signed(
          {1'b0, fraction_q}
      ) + BLEND_HALF) >>> FRACTION_W);
    end
  end

endmodule
