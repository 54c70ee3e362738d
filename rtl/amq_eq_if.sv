// Equalized stream

interface amq_eq_if;
  import amq_pkg::*;

  eq_t data;  // one equalized value per cycle

  modport source(output data);
  modport sink(input data);
endinterface
