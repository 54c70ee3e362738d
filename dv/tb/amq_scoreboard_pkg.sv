// Decision scoreboard

// Waive the file name check: the classes live in the package that names this file
// verilator lint_off DECLFILENAME

package amq_scoreboard_pkg;

  import amq_pkg::*;
  import amq_plant_pkg::*;

  class amq_scoreboard;
    amq_plant plant;
    int latency;
    bit enabled;

    // Statistics
    longint checked;
    longint symbol_errors;
    longint bit_errors;
    longint shorter_matches;
    longint longer_matches;
    longint first_error_cycle;
    // Waive the unused check: these fields are read through handles from outside the class
    // verilator lint_off UNUSEDSIGNAL
    string first_error;
    // verilator lint_on UNUSEDSIGNAL

    function new(amq_plant source, int decision_latency = LATENCY);
      plant   = source;
      latency = decision_latency;
      clear();
    endfunction

    function void clear();
      enabled = 0;
      checked = 0;
      symbol_errors = 0;
      bit_errors = 0;
      shorter_matches = 0;
      longer_matches = 0;
      first_error_cycle = -1;
      first_error = "";
    endfunction

    function void start();
      enabled = 1;
    endfunction

    function void stop();
      enabled = 0;
    endfunction

    // Check the decision ports of one cycle against the symbol sampled L cycles earlier
    function void check(longint cycle, logic valid, logic [1:0] symbol, logic dec_bit);
      int seen;
      int expected;
      int expected_bit;
      string text;

      if (!enabled || valid !== 1'b1) return;
      seen = int'($signed(symbol));
      expected = plant.truth_symbol(cycle - longint'(latency));
      expected_bit = plant.truth_bit(cycle - longint'(latency));
      checked++;

      // Compare at the specified latency
      if (seen != expected || int'(dec_bit) != expected_bit) begin
        if (seen != expected) symbol_errors++;
        else bit_errors++;
        if (first_error_cycle < 0) begin
          first_error_cycle = cycle;
          $sformat(text,
                   "cycle %0d: decision %0d bit %0b, truth %0d bit %0d (symbol %0d, phase %.1f)",
                   cycle, seen, dec_bit, expected, expected_bit, plant.truth_index(
                   cycle - longint'(latency)), plant.truth_phase(cycle - longint'(latency)));
          first_error = text;
          $display("[scoreboard] first error: %s", text);
        end
      end

      // Count matches one cycle off either way
      if (seen == plant.truth_symbol(cycle - longint'(latency) + 1)) shorter_matches++;
      if (seen == plant.truth_symbol(cycle - longint'(latency) - 1)) longer_matches++;
    endfunction

    function longint errors();
      return symbol_errors + bit_errors;
    endfunction

    // Latency is exact when L matches and L-1 and L+1 miss on a large share of symbols
    function bit latency_exact(real least_miss_rate = 0.25);
      real shorter_miss;
      real longer_miss;
      if (checked < 1000) return 0;
      shorter_miss = 1.0 - real'(shorter_matches) / real'(checked);
      longer_miss  = 1.0 - real'(longer_matches) / real'(checked);
      return shorter_miss >= least_miss_rate && longer_miss >= least_miss_rate;
    endfunction

    function void report(string tag);
      $display("[scoreboard] %s: %0d decisions checked, %0d symbol errors, %0d bit errors", tag,
               checked, symbol_errors, bit_errors);
      if (checked > 0)
        $display(
            "[scoreboard] %s: latency L-1 matches %.1f%%, L+1 matches %.1f%%",
            tag,
            100.0 * real'(shorter_matches) / real'(checked),
            100.0 * real'(longer_matches) / real'(checked)
        );
    endfunction
  endclass

endpackage
