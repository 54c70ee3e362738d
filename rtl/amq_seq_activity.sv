// Decision activity windows

module amq_seq_activity
  import amq_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  logic                        valid,
    input  symbol_t                     symbol,
    input  logic                        violation,
    input  logic    [             15:0] dwell,
    input  logic    [ORDER_COUNT_W-1:0] minimum,
    input  logic    [ORDER_COUNT_W-1:0] maximum,
    input  logic    [ORDER_COUNT_W-1:0] order_limit,
    input  logic    [      DWELL_W-1:0] loss_dwell,
    output logic                        activity_ok,
    output logic                        loss
);

  localparam int SPAN_W = DWELL_W + 1;

  logic [             15:0] symbol_count;
  logic [             15:0] symbol_count_plus;
  logic [             15:0] window_length;
  logic [ORDER_COUNT_W-1:0] outer_count;
  logic [ORDER_COUNT_W-1:0] outer_count_next;
  logic [ORDER_COUNT_W-1:0] violation_count;
  logic [ORDER_COUNT_W-1:0] violation_count_next;
  logic                     outer_symbol;
  logic                     window_end;
  logic                     window_bad;
  logic                     clear_needed;
  logic                     count_enable;

  logic [      DWELL_W-1:0] bad_span;
  logic [       SPAN_W-1:0] bad_span_sum;
  logic [      DWELL_W-1:0] bad_span_next;
  logic [      DWELL_W-1:0] loss_limit;
  logic                     span_enable;
  logic                     result_enable;

  assign outer_symbol = symbol != SYM_ZERO;

  // Stop the outer count one above the maximum and the violation count one
  // above the limit, which is all the window needs to know
  assign outer_count_next = (outer_symbol && (outer_count <= maximum) && !(&outer_count)) ?
      outer_count + ORDER_COUNT_W'(1) : outer_count;
  assign violation_count_next =
      (violation && (violation_count <= order_limit) && !(&violation_count)) ?
      violation_count + ORDER_COUNT_W'(1) : violation_count;

  // End the window on its last symbol, a dwell of 0 acts as 1
  assign symbol_count_plus = symbol_count + 16'd1;
  assign window_end = valid && !clear && (symbol_count_plus >= dwell);
  assign window_bad = (outer_count_next < minimum) || (outer_count_next > maximum) ||
      (violation_count_next > order_limit);

  assign clear_needed = clear && ((symbol_count != '0) || (outer_count != '0) ||
                                  (violation_count != '0) || (bad_span != '0) || activity_ok ||
                                  loss);
  assign count_enable = clear_needed || (valid && !clear);

  // Count the window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      symbol_count    <= '0;
      outer_count     <= '0;
      violation_count <= '0;
    end else if (count_enable) begin
      symbol_count    <= (clear || window_end) ? '0 : symbol_count_plus;
      outer_count     <= (clear || window_end) ? '0 : outer_count_next;
      violation_count <= (clear || window_end) ? '0 : violation_count_next;
    end
  end

  // Add up the bad windows since the last good one, saturating
  assign window_length = (dwell == '0) ? 16'd1 : dwell;
  assign bad_span_sum = SPAN_W'(bad_span) + SPAN_W'(window_length);
  assign bad_span_next = bad_span_sum[DWELL_W] ? '1 : bad_span_sum[DWELL_W-1:0];
  assign loss_limit = (loss_dwell == '0) ? DWELL_W'(1) : loss_dwell;
  assign span_enable = clear_needed || window_end;

  always_ff @(posedge clk) begin
    if (!rst_n) bad_span <= '0;
    else if (span_enable) bad_span <= (clear || !window_bad) ? '0 : bad_span_next;
  end

  // Keep the result of the last complete window and pulse on loss
  assign result_enable = clear_needed || window_end || loss;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      activity_ok <= 1'b0;
      loss        <= 1'b0;
    end else if (result_enable) begin
      activity_ok <= !clear && (window_end ? !window_bad : activity_ok);
      loss        <= !clear && window_end && window_bad && (bad_span_next >= loss_limit);
    end
  end

endmodule
