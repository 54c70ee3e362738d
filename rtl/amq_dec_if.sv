// Decision broadcast

interface amq_dec_if;
  import amq_pkg::*;

  // All fields describe one symbol and appear BCAST_LAT cycles after its
  // main sample was captured.
  logic valid;  // loops may use the decision (BLIND, TRAIN, TRACK, MANUAL)
  symbol_t symbol;  // decision a(n)
  eq_t slicer_in;  // y(n)
  eq_t error;  // e(n) = y(n) - A a(n)
  logic erase;  // symbol erased as a burst
  logic adapt_ok;  // neither erased nor inside a guard window
  level_t level;  // level A used for this decision

  modport source(output valid, output symbol, output slicer_in, output error, output erase,
                 output adapt_ok, output level);
  modport sink(input valid, input symbol, input slicer_in, input error, input erase,
               input adapt_ok, input level);
endinterface
