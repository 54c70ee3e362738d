// Decision activity windows

module amq_seq_activity
  import amq_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           clear,
    input  logic           valid,
    input  symbol_t        symbol,
    input  logic    [15:0] dwell,
    input  logic    [ 7:0] minimum,
    output logic           window_low,
    output logic           activity_ok
);

  logic [15:0] symbol_count;
  logic [15:0] symbol_count_plus;
  logic [ 7:0] outer_count;
  logic [ 7:0] outer_count_next;
  logic        outer_symbol;
  logic        window_end;
  logic        window_short;
  logic        clear_needed;

  assign outer_symbol = symbol != SYM_ZERO;

  // Stop the outer count at the minimum, which is all the window needs to know
  assign outer_count_next = (outer_symbol && (outer_count < minimum)) ? outer_count + 8'd1 :
      outer_count;

  // End the window on its last symbol, a dwell of 0 acts as 1
  assign symbol_count_plus = symbol_count + 16'd1;
  assign window_end = valid && (symbol_count_plus >= dwell);
  assign window_short = outer_count_next < minimum;

  assign clear_needed = clear && ((symbol_count != '0) || (outer_count != '0) || activity_ok ||
                                  window_low);

  // Count the window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      symbol_count <= '0;
      outer_count  <= '0;
    end else if (clear_needed || (valid && !clear)) begin
      symbol_count <= (clear || window_end) ? '0 : symbol_count_plus;
      outer_count  <= (clear || window_end) ? '0 : outer_count_next;
    end
  end

  // Keep the result of the last complete window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      activity_ok <= 1'b0;
      window_low  <= 1'b0;
    end else if (clear_needed || (!clear && (window_end || window_low))) begin
      activity_ok <= !clear && (window_end ? !window_short : activity_ok);
      window_low  <= !clear && window_end && window_short;
    end
  end

endmodule
