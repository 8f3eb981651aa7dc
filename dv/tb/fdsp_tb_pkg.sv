// Testbench random numbers and constants

package fdsp_tb_pkg;

  // Wait profiles of the memory models
  typedef enum int {
    WAIT_ZERO   = 0,
    WAIT_RANDOM = 1
  } wait_profile_e;

  // Fixed test addresses
  localparam logic [31:0] DONE_ADDR = 32'h0001_FFF8;
  localparam logic [31:0] FAIL_ADDR = 32'h0001_FFF0;
  localparam logic [31:0] MARK_ADDR = 32'h0001_FFE8;

  // A word stored here schedules a data-memory stall burst: bits 7:0 the delay in
  // clocks, 15:8 the clocks of l1d_stall, 23:16 the clocks without grants
  localparam logic [31:0] BURST_ADDR = 32'h0001_FFE0;

  // Loads from this window answer as late as the data memory allows, in every wait profile
  localparam logic [31:0] SLOW_ADDR = 32'h0001_8000;
  localparam int SLOW_BYTES = 256;

  // The generator is a plain xorshift so that both simulators draw the same
  // numbers from a seed, and a failing seed reproduces in either of them.
  class fdsp_rng;
    logic [31:0] state;

    function new(int unsigned seed);
      state = seed ^ 32'h9E37_79B9;
      if (state == 0) state = 32'h1;
      void'(next());
      void'(next());
    endfunction

    function logic [31:0] next();
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      return state;
    endfunction

    // Draw from lo to hi inclusive
    function int range(int lo, int hi);
      logic [31:0] span;
      if (hi <= lo) return lo;
      span = 32'(hi - lo + 1);
      return lo + int'(next() % span);
    endfunction

    // Draw true with a chance in percent
    function bit chance(int percent);
      return int'(next() % 100) < percent;
    endfunction

    function logic [63:0] next64();
      logic [63:0] value;
      value[31:0]  = next();
      value[63:32] = next();
      return value;
    endfunction
  endclass

endpackage
