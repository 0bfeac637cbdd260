// =============================================================================
// orm_tb_common_pkg.sv : random source shared by the common-block benches
// =============================================================================

package orm_tb_common_pkg;

  // The class sits in its package's file, not in a file of its own name.
  /* verilator lint_off DECLFILENAME */

  // xorshift32, so that every simulator draws the same sequence for a seed
  class orm_tb_rng;
    local int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h2545_f491 : seed;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      return next() % limit;
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  /* verilator lint_on DECLFILENAME */

endpackage
