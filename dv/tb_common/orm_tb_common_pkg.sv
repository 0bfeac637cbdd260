// =============================================================================
// orm_tb_common_pkg.sv : random source, file and compare tasks of the benches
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

  // After $fatal the time step still runs to its end in Verilator, so a bench
  // that can reach its PASS line from another process checks tb_failed first.
  /* verilator lint_off UNUSEDSIGNAL */
  bit tb_failed = 1'b0;
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic tb_fail(input string test, input string reason);
    tb_failed = 1'b1;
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

  task automatic tb_read_signed(input string test, input int fd, input string what,
                                input int width, output int value);
    tb_read_int(test, fd, what, value);
    if (value < -(1 << (width - 1)) || value >= (1 << (width - 1))) begin
      tb_fail(test, $sformatf("%s holds %0d, outside %0d bits", what, value, width));
    end
  endtask

  task automatic tb_read_unsigned(input string test, input int fd, input string what,
                                  input int width, output int value);
    tb_read_int(test, fd, what, value);
    if (value < 0 || (width < 31 && value >= (1 << width))) begin
      tb_fail(test, $sformatf("%s holds %0d, outside %0d bits unsigned", what, value, width));
    end
  endtask

  // real part, then imaginary part
  task automatic tb_read_pair(input string test, input int fd, input string what,
                              input int width, output int re, output int im);
    tb_read_signed(test, fd, what, width, re);
    tb_read_signed(test, fd, what, width, im);
  endtask

  // The tag is the packed orm_tag_t written as one hex word.
  task automatic tb_read_tag(input string test, input int fd, input string what,
                             output orm_pkg::orm_tag_t tag);
    logic [orm_pkg::TAG_W-1:0] bits;
    if ($fscanf(fd, "%h", bits) != 1) begin
      tb_fail(test, $sformatf("%s ends early", what));
    end
    if ($isunknown(bits)) begin
      tb_fail(test, $sformatf("%s holds a tag that is not a hex word", what));
    end
    tag = orm_pkg::orm_tag_t'(bits);
  endtask

  // ===========================================================================
  // Mismatch count
  // ===========================================================================

  int tb_mismatches = 0;
  int tb_show_max = 8;
  int tb_stop_at = 0;
  int tb_field_mismatches[string];

  // Show at most show_max mismatches, and stop at the stop_at-th (0 never stops).
  function automatic void tb_mismatch_limits(input int show_max, input int stop_at);
    tb_show_max = show_max;
    tb_stop_at  = stop_at;
  endfunction

  // One mismatch described by a free text, counted under field when not empty
  task automatic tb_mismatch_text(input string test, input string field, input string text);
    tb_mismatches++;
    if (field != "") begin
      tb_field_mismatches[field] = tb_field_mismatches.exists(field) ?
          tb_field_mismatches[field] + 1 : 1;
    end
    if (tb_mismatches <= tb_show_max) begin
      $display("mismatch %s: %s", test, text);
    end
    if (tb_stop_at > 0 && tb_mismatches >= tb_stop_at) begin
      tb_fail(test, $sformatf("%0d mismatches, the first are listed above", tb_mismatches));
    end
  endtask

  task automatic tb_mismatch(input string test, input string position, input string field,
                             input string expected, input string seen);
    tb_mismatch_text(test, field, $sformatf("%s, %s: expected %s, seen %s", position, field,
                                            expected, seen));
  endtask

  task automatic tb_check_int(input string test, input string position, input string field,
                              input int expected, input int seen);
    if (seen != expected) begin
      tb_mismatch(test, position, field, $sformatf("%0d", expected), $sformatf("%0d", seen));
    end
  endtask

  task automatic tb_check_tag(input string test, input string position,
                              input orm_pkg::orm_tag_t expected, input orm_pkg::orm_tag_t seen);
    if (seen === expected) begin
      return;
    end
    if ($isunknown(seen)) begin
      tb_mismatch(test, position, "tag", $sformatf("%h", expected), $sformatf("%h", seen));
      return;
    end
    tb_check_int(test, position, "tag.pre", int'(expected.pre), int'(seen.pre));
    tb_check_int(test, position, "tag.first", int'(expected.first), int'(seen.first));
    tb_check_int(test, position, "tag.last", int'(expected.last), int'(seen.last));
    tb_check_int(test, position, "tag.beat", int'(expected.beat), int'(seen.beat));
    tb_check_int(test, position, "tag.seg", int'(expected.seg), int'(seen.seg));
    tb_check_int(test, position, "tag.epoch", int'(expected.epoch), int'(seen.epoch));
    tb_check_int(test, position, "tag.matched", int'(expected.matched), int'(seen.matched));
    tb_check_int(test, position, "tag.good", int'(expected.good), int'(seen.good));
    tb_check_int(test, position, "tag.emit", int'(expected.emit), int'(seen.emit));
    if (seen.pilots !== expected.pilots) begin
      tb_mismatch(test, position, "tag.pilots", $sformatf("%h", expected.pilots),
                  $sformatf("%h", seen.pilots));
    end
    if (seen.hist !== expected.hist) begin
      tb_mismatch(test, position, "tag.hist", $sformatf("%h", expected.hist),
                  $sformatf("%h", seen.hist));
    end
  endtask

  // Words of any width, compared with their unknown bits, as
  // tb_word#($bits(data))::check(...)
  /* verilator lint_off DECLFILENAME */
  class tb_word #(
      int WIDTH = 32
  );
    static task check(input string test, input string position, input string field,
                      input logic [WIDTH-1:0] expected, input logic [WIDTH-1:0] seen);
      if (seen !== expected) begin
        tb_mismatch(test, position, field, $sformatf("%0h", expected), $sformatf("%0h", seen));
      end
    endtask
  endclass
  /* verilator lint_on DECLFILENAME */

  task automatic tb_check_mismatches(input string test);
    if (tb_mismatches != 0) begin
      foreach (tb_field_mismatches[field]) begin
        $display("%0d mismatches of %s", tb_field_mismatches[field], field);
      end
      tb_fail(test, $sformatf("%0d mismatches", tb_mismatches));
    end
  endtask

endpackage
