// Conditioned sample stream

interface amq_sample_if;
  import amq_pkg::*;

  sample_t x;  // conditioned sample x(n), one per cycle

  modport source(output x);
  modport sink(input x);
endinterface
