// FFE regressor history

module amq_ffe_history
  import amq_pkg::*;
#(
    // age in writes of the sample that tap 0 reads
    parameter int AGE_MIN = ERROR_DELAY - FFE_CURSOR
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           write,
    input  sample_t                        write_sample,
    input  logic                           read,
    input  logic    [$clog2(FFE_TAPS)-1:0] read_tap,
    output sample_t                        read_sample
);

  localparam int DEPTH = AGE_MIN + FFE_TAPS - 1;
  localparam int POINTER_W = $clog2(DEPTH);
  localparam int OFFSET_W = POINTER_W + 1;

  sample_t                 entry         [       DEPTH];
  sample_t                 readable      [2**POINTER_W];
  logic    [POINTER_W-1:0] write_pointer;
  logic    [POINTER_W-1:0] read_base;
  logic    [ OFFSET_W-1:0] read_sum;
  logic    [POINTER_W-1:0] read_pointer;

  // Advance the write pointer modulo the depth
  always_ff @(posedge clk) begin
    if (!rst_n) write_pointer <= '0;
    else if (write) begin
      if (write_pointer == POINTER_W'(DEPTH - 1)) write_pointer <= '0;
      else write_pointer <= write_pointer + POINTER_W'(1);
    end
  end

  // Write one entry per sample
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    always_ff @(posedge clk) begin
      if (write && (write_pointer == POINTER_W'(i))) entry[i] <= write_sample;
    end
  end

  // Read the entry written AGE_MIN + k writes ago. The write pointer holds
  // the oldest entry, DEPTH writes ago, so tap k sits FFE_TAPS - 1 - k
  // entries after it. The base reads as zero between reads, so that the
  // address and the read mux hold still while the pointer moves.
  assign read_base = read ? write_pointer : '0;
  assign read_sum = OFFSET_W'(read_base) + OFFSET_W'(FFE_TAPS - 1) - OFFSET_W'(read_tap);
  assign read_pointer = (read_sum >= OFFSET_W'(DEPTH)) ? POINTER_W'(read_sum - OFFSET_W'(DEPTH)) :
      POINTER_W'(read_sum);

  // Pad the read side to a power of two, so that no pointer value reads past the end
  for (genvar i = 0; i < 2 ** POINTER_W; i++) begin : g_read
    if (i < DEPTH) begin : g_stored
      assign readable[i] = entry[i];
    end else begin : g_pad
      assign readable[i] = '0;
    end
  end

  assign read_sample = readable[read_pointer];

endmodule
