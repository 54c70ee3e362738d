// Tone acquisition to tone cells

interface amq_cell_if;
  import amq_pkg::*;

  logic handover;  // one-cycle pulse
  logic [$clog2(CELLS)-1:0] handover_cell;
  freq_t handover_freq;  // bin k as k << ACQ_FREQ_SHIFT
  logic [CELLS-1:0] cell_free;

  modport acq(output handover, output handover_cell, output handover_freq,
              input cell_free);
  modport rfi(input handover, input handover_cell, input handover_freq,
              output cell_free);
endinterface
