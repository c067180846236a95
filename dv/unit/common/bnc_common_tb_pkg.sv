// Testbench helpers

package bnc_common_tb_pkg;

  // Return the test name given by the runner
  function automatic string test_name();
    string name;
    if (!$value$plusargs("test=%s", name)) name = "unnamed";
    return name;
  endfunction

  // Report a failure and stop
  task automatic fail(input string reason);
    $display("FAIL %s: %s", test_name(), reason);
    $fatal(1);
  endtask

  // Report the pass line
  task automatic pass();
    $display("PASS %s", test_name());
  endtask

  // Draw from a seeded xorshift64 stream
  class bnc_random;
    local longint unsigned state;

    function new(input longint unsigned seed);
      state = (seed == 0) ? 64'h9E37_79B9_7F4A_7C15 : seed;
    endfunction

    function longint unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state;
    endfunction

    // Draw below a limit
    function int unsigned below(input int unsigned limit);
      return int'(next() % 64'(limit));
    endfunction

    // Draw true with the given percent chance
    function bit chance(input int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

endpackage
