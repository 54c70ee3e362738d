// Hann window ahead of the Goertzel lanes

module amq_acq_window
  import amq_pkg::*;
#(
    parameter int TAG_W = 8
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         feed,
    input  eq_t                          error,
    input  logic                         adapt_ok,
    input  logic [$clog2(ACQ_DWELL)-1:0] index,
    input  logic [            TAG_W-1:0] tag_in,
    output eq_t                          sample,
    output logic                         sample_valid,
    output logic                         sample_first,
    output logic                         sample_last,
    output logic [            TAG_W-1:0] tag_out
);

  localparam int INDEX_W = $clog2(ACQ_DWELL);
  localparam int HALF = ACQ_DWELL / 2;
  localparam int HANN_W = 12;
  localparam int HANN_FRAC = 11;
  localparam int PRODUCT_W = EQ_W + HANN_W + 1;

  // Periodic Hann, round(2048 * 0.5 * (1 - cos(2 pi m / 128))) for m = 0..63,
  // and the peak at m = 64 apart
  localparam logic [HANN_W-1:0] HANN_PEAK = 12'd2048;
  localparam logic [HANN_W-1:0] HANN[HALF] = '{
      12'd0,
      12'd1,
      12'd5,
      12'd11,
      12'd20,
      12'd31,
      12'd44,
      12'd60,
      12'd78,
      12'd98,
      12'd121,
      12'd146,
      12'd173,
      12'd202,
      12'd232,
      12'd265,
      12'd300,
      12'd336,
      12'd374,
      12'd414,
      12'd455,
      12'd498,
      12'd541,
      12'd586,
      12'd632,
      12'd679,
      12'd727,
      12'd775,
      12'd824,
      12'd874,
      12'd924,
      12'd974,
      12'd1024,
      12'd1074,
      12'd1124,
      12'd1174,
      12'd1224,
      12'd1273,
      12'd1321,
      12'd1369,
      12'd1416,
      12'd1462,
      12'd1507,
      12'd1550,
      12'd1593,
      12'd1634,
      12'd1674,
      12'd1712,
      12'd1748,
      12'd1783,
      12'd1816,
      12'd1846,
      12'd1875,
      12'd1902,
      12'd1927,
      12'd1950,
      12'd1970,
      12'd1988,
      12'd2004,
      12'd2017,
      12'd2028,
      12'd2037,
      12'd2043,
      12'd2047
  };

  logic        [  INDEX_W-1:0] table_index;
  logic        [   HANN_W-1:0] weight;
  logic signed [PRODUCT_W-1:0] product;
  eq_t                         windowed;

  // Fold the second half of the dwell onto the first, 128 - m taken modulo 128
  assign table_index = index[INDEX_W-1] ? -index : index;

  // Weight the error, erased symbols enter as zero. The window never exceeds
  // one, so the product fits the error format.
  assign weight = table_index[INDEX_W-1] ? HANN_PEAK : HANN[table_index[INDEX_W-2:0]];
  assign product = PRODUCT_W'(error) * $signed({1'b0, weight});
  assign windowed = adapt_ok ? EQ_W'((product + (PRODUCT_W'(1) <<< (HANN_FRAC - 1))) >>> HANN_FRAC) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) sample_valid <= 1'b0;
    else sample_valid <= feed;
  end

  always_ff @(posedge clk) begin
    if (feed) begin
      sample       <= windowed;
      sample_first <= index == '0;
      sample_last  <= &index;
      tag_out      <= tag_in;
    end
  end

endmodule
