// =============================================================================
// orm_tb_common_pkg.sv : random source and file tasks of the benches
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

  // ===========================================================================
  // Files and failures
  // ===========================================================================

  task automatic tb_fail(input string test, input string reason);
    $fatal(1, "FAIL %s: %s", test, reason);
  endtask

  task automatic tb_open(input string test, input string dir, input string name, output int fd);
    fd = $fopen({dir, "/", name}, "r");
    if (fd == 0) begin
      tb_fail(test, $sformatf("cannot open %s/%s", dir, name));
    end
  endtask

  task automatic tb_read_int(input string test, input int fd, input string what,
                             output int value);
    if ($fscanf(fd, "%d", value) != 1) begin
      tb_fail(test, $sformatf("%s ends early", what));
    end
  endtask

endpackage
