// DFE coefficient and level bank

module amq_dfe_coef
  import amq_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // preset load, every tap and the level at once
    input  logic                             load,
    input  logic      [         CLASS_W-1:0] load_class,
    // level back to its start value
    input  logic                             init,
    // software write, one tap or the level
    input  logic                             write,
    input  logic      [     TAP_INDEX_W-1:0] write_index,
    input  logic      [         LEVEL_W-1:0] write_data,
    // adaptation update, one tap
    input  logic                             update,
    input  logic      [$clog2(DFE_TAPS)-1:0] update_tap,
    input  dfe_coef_t                        update_coef,
    // adaptation update of the level
    input  logic                             level_update,
    input  level_t                           update_level,
    output dfe_coef_t                        coef        [DFE_TAPS],
    output level_t                           level
);

  localparam int TAP_SELECT_W = $clog2(DFE_TAPS);
  localparam level_t LEVEL_START = level_t'(1 << (LEVEL_FRAC - 1));

  // Taps 1 to 10, stored at index k - 1
  for (genvar k = 0; k < DFE_TAPS; k++) begin : g_tap
    logic      write_hit;
    logic      update_hit;
    logic      coef_enable;
    dfe_coef_t coef_next;

    assign write_hit   = write && (write_index == TAP_INDEX_W'(TAP_DFE_BASE + k));
    assign update_hit  = update && (update_tap == TAP_SELECT_W'(k));
    assign coef_enable = load || write_hit || update_hit;

    // Select by priority: load, then write, then update
    always_comb begin
      if (load) coef_next = amq_preset_pkg::PRESET_DFE[load_class][k];
      else if (write_hit) coef_next = dfe_coef_t'(write_data[DFE_W-1:0]);
      else coef_next = update_coef;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) coef[k] <= '0;
      else if (coef_enable) coef[k] <= coef_next;
    end
  end

  // Level
  logic   level_write_hit;
  logic   level_enable;
  level_t level_next;

  assign level_write_hit = write && (write_index == TAP_INDEX_W'(TAP_LEVEL));
  assign level_enable    = load || level_write_hit || init || level_update;

  // Select by priority: load, write, init, then update. A write that meets a
  // restart completes, so it ranks above init.
  always_comb begin
    if (load) level_next = amq_preset_pkg::PRESET_LEVEL[load_class];
    else if (level_write_hit) level_next = write_data[LEVEL_W-1:0];
    else if (init) level_next = LEVEL_START;
    else level_next = update_level;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) level <= LEVEL_START;
    else if (level_enable) level <= level_next;
  end

endmodule
