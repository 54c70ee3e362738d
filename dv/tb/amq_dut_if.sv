// Amlune-EQ port bundle

// Tests read the ports and counters through a virtual interface.
/* verilator lint_off UNUSEDSIGNAL */
interface amq_dut_if (
    input logic clk
);

  import amq_pkg::*;

  logic               rst_n;
  logic   [ADC_W-1:0] adc_data;
  logic   [PGA_W-1:0] pga_gain;
  logic   [ PI_W-1:0] pi_code;
  logic               dec_valid;
  logic   [      1:0] dec_symbol;
  logic               dec_bit;
  logic               lock;
  logic   [MSE_W-1:0] mse;
  logic   [NCO_W-1:0] tone0_freq;
  logic               tone0_lock;
  logic   [NCO_W-1:0] tone1_freq;
  logic               tone1_lock;
  logic               irq;

  // Cycle number, advanced just before each rising edge
  //
  // It reads i from edge i through the cycle that follows it. Ports sampled at edge i hold
  // their values of cycle i-1, and anything driven at edge i shows in cycle i.
  longint             cycle;

  // Shortest first reset after power-up, in cycles
  localparam int POWER_UP_RESET_CYCLES = 128;

  // First cycle after the latest reset, -1 before the first
  //
  // The initializer runs before any initial block, so a test started at time zero never
  // sees the default of 0.
  longint             reset_release = -1;

  // Hold reset from time zero until a test applies its own
  initial rst_n = 1'b0;

  // Assert rst_n for exactly the given number of rising edges
  //
  // Called at edge e or in cycle e, the design sees rst_n low at edges e+1 to e+cycles, and
  // reset ends at edge e+cycles+1. The task returns at that edge, so an access started right
  // away has its setup phase in the first cycle after reset. The first reset after time zero
  // lasts at least POWER_UP_RESET_CYCLES, because the PI code may jump to 0 in its first 64
  // cycles and reset must outlast the jump by another 64.
  task automatic apply_reset(int cycles);
    int length = cycles;
    if (reset_release < 0 && length < POWER_UP_RESET_CYCLES) length = POWER_UP_RESET_CYCLES;
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    reset_release = cycle;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

endinterface

/* verilator lint_on UNUSEDSIGNAL */
