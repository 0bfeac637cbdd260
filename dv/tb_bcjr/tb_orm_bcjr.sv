// =============================================================================
// tb_orm_bcjr.sv : orm_bcjr against the model's symbol metrics
// =============================================================================

module tb_orm_bcjr;
  import orm_pkg::*;
  import orm_tb_common_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int RESET_HOLD     = 8;
  localparam int WATCHDOG_SLACK = 4000;
  localparam int DRAIN_CLOCKS   = 4 * ENGINES_PER_DIM * SEG_BEATS + 200;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                        i_clk;
  logic                        i_rst_n;
  logic                        i_valid;
  orm_tag_t                    i_tag;
  orm_sym_vec_t  [NUM_POL-1:0] i_sym;
  orm_tgt_set_t  [        1:0] i_tgt_bank;
  logic                        o_valid;
  orm_tag_t                    o_tag;
  orm_symm_vec_t [NUM_DIM-1:0] o_symm;
  orm_dec_vec_t  [NUM_DIM-1:0] o_dec;
  logic                        o_drop;
  logic          [       15:0] o_drop_count;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  orm_bcjr dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_valid),
      .i_tag       (i_tag),
      .i_sym       (i_sym),
      .i_tgt_bank  (i_tgt_bank),
      .o_valid     (o_valid),
      .o_tag       (o_tag),
      .o_symm      (o_symm),
      .o_dec       (o_dec),
      .o_drop      (o_drop),
      .o_drop_count(o_drop_count)
  );

  // ===========================================================================
  // Files
  // ===========================================================================

  string test_name;
  string test_dir;
  int    stim_fd;
  int    bank_fd;
  int    expect_fd;
  int    truth_fd;

  int    meta_sym_per_clk;
  int    num_lines;
  int    num_bank_writes;
  int    num_out_beats;
  int    num_segments;
  int    check_truth;

  // truth checks named in meta.txt
  localparam int TRUTH_METRICS   = 1;
  localparam int TRUTH_DECISIONS = 2;

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int stim_line;
  int next_bank_line;
  int written;

  // The read tasks check the range of every value, so the loaders below use
  // only the low bits of what they read.
  /* verilator lint_off UNUSEDSIGNAL */

  task automatic read_bank_write();
    int bank;
    int value;
    tb_read_unsigned(test_name, bank_fd, "banks.txt", 1, bank);
    tb_read_unsigned(test_name, bank_fd, "banks.txt", 1, value);
    i_tgt_bank[bank].three_tap = value[0];
    for (int dim = 0; dim < NUM_DIM; dim++) begin
      for (int tap = 0; tap < TGT_TAPS; tap++) begin
        tb_read_signed(test_name, bank_fd, "banks.txt", TGT_W, value);
        i_tgt_bank[bank].dim[dim].h[tap] = TGT_W'(value);
      end
      tb_read_unsigned(test_name, bank_fd, "banks.txt", SCALE_W, value);
      i_tgt_bank[bank].dim[dim].scale = SCALE_W'(value);
    end
  endtask

  task automatic next_bank_write(input int count);
    if (count < num_bank_writes) begin
      tb_read_int(test_name, bank_fd, "banks.txt", next_bank_line);
    end else begin
      next_bank_line = -1;
    end
  endtask

  task automatic drive_line();
    int value;
    orm_tag_t tag;
    tb_read_unsigned(test_name, stim_fd, "stim.txt", 1, value);
    tb_read_tag(test_name, stim_fd, "stim.txt", tag);
    i_valid = value[0];
    i_tag   = tag;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int m = 0; m < SYM_PER_CLK; m++) begin
        tb_read_signed(test_name, stim_fd, "stim.txt", SYM_W, value);
        i_sym[pol][m].re = SYM_W'(value);
        tb_read_signed(test_name, stim_fd, "stim.txt", SYM_W, value);
        i_sym[pol][m].im = SYM_W'(value);
      end
    end
  endtask

  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Output check
  // ===========================================================================

  int   cycle;
  int   out_beats;
  int   out_beat;
  int   latency;
  int   last_beat_cycle[$];
  logic in_reset;

  task automatic check_beat();
    int segment;
    int beat;
    int expected;
    int sent;
    orm_tag_t tag;

    // segment order and tag
    tb_read_int(test_name, expect_fd, "expect.txt", segment);
    tb_read_int(test_name, expect_fd, "expect.txt", beat);
    tb_read_tag(test_name, expect_fd, "expect.txt", tag);
    if (beat != out_beat) begin
      tb_fail(test_name, $sformatf("expect.txt out of step at output beat %0d", out_beats));
    end
    tb_check_tag(test_name, $sformatf("segment %0d beat %0d", segment, beat), tag, o_tag);

    // symbol metrics
    for (int dim = 0; dim < NUM_DIM; dim++) begin
      for (int m = 0; m < SYM_PER_CLK; m++) begin
        for (int level = 0; level < PAM_LEVELS; level++) begin
          tb_read_unsigned(test_name, expect_fd, "expect.txt", SYMM_W, expected);
          tb_check_int(test_name, $sformatf(
                       "segment %0d beat %0d dim %0d symbol %0d level %0d", segment, beat, dim, m,
                       level), "symbol metric", expected, int'(o_symm[dim][m][level]));
        end
      end
    end

    // hard decisions
    for (int dim = 0; dim < NUM_DIM; dim++) begin
      for (int m = 0; m < SYM_PER_CLK; m++) begin
        tb_read_unsigned(test_name, expect_fd, "expect.txt", LEVEL_W, expected);
        tb_check_int(test_name, $sformatf(
                     "segment %0d beat %0d dim %0d symbol %0d", segment, beat, dim, m), "decision",
                     expected, int'(o_dec[dim][m]));
      end
    end

    // noise-free segments against the symbols sent
    if (check_truth != 0) begin
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        for (int m = 0; m < SYM_PER_CLK; m++) begin
          tb_read_int(test_name, truth_fd, "truth.txt", sent);
          if ((check_truth & TRUTH_METRICS) != 0) begin
            for (int level = 0; level < PAM_LEVELS; level++) begin
              if ((level == sent) != (o_symm[dim][m][level] == '0)) begin
                $display(
                    "segment %0d beat %0d dim %0d symbol %0d: sent %0d, metrics %0d %0d %0d %0d",
                    segment, beat, dim, m, sent, o_symm[dim][m][0], o_symm[dim][m][1],
                    o_symm[dim][m][2], o_symm[dim][m][3]);
                tb_fail(test_name, "noise-free symbol decided wrong");
              end
            end
          end
          if ((check_truth & TRUTH_DECISIONS) != 0 && int'(o_dec[dim][m]) != sent) begin
            $display("segment %0d beat %0d dim %0d symbol %0d: sent %0d, decided %0d", segment,
                     beat, dim, m, sent, o_dec[dim][m]);
            tb_fail(test_name, "noise-free decision differs from the symbol sent");
          end
        end
      end
    end
  endtask

  // Outputs are sampled on the clock edge that updates them, so the check
  // sees the value of the clock before.
  initial begin : monitor
    forever begin
      @(posedge i_clk);
      if (in_reset) begin
        continue;
      end
      cycle++;
      if (cycle > num_lines + WATCHDOG_SLACK) begin
        tb_fail(test_name,
                $sformatf("watchdog, %0d of %0d output beats", out_beats, num_out_beats));
      end

      // segment ends at the input
      if (i_valid && !i_tag.pre && i_tag.last) begin
        last_beat_cycle.push_back(cycle);
      end

      // drops and unknowns
      if (o_drop !== 1'b0) begin
        tb_fail(test_name, $sformatf("o_drop is %b at clock %0d", o_drop, cycle));
      end
      if ($isunknown(o_valid)) begin
        tb_fail(test_name, $sformatf("o_valid unknown at clock %0d", cycle));
      end

      if (o_valid) begin
        if (out_beats >= num_out_beats) begin
          tb_fail(test_name, $sformatf("output beat beyond the %0d expected at clock %0d",
                                       num_out_beats, cycle));
        end
        if ($isunknown(o_tag) || $isunknown(o_symm) || $isunknown(o_dec)) begin
          tb_fail(test_name, $sformatf("unknown bits on output beat %0d", out_beats));
        end

        // fixed latency from the last input beat
        if (out_beat == 0) begin
          if (last_beat_cycle.size() == 0) begin
            tb_fail(test_name,
                    $sformatf("segment output before its last input beat at clock %0d", cycle));
          end
          if (latency < 0) begin
            latency = cycle - last_beat_cycle[0];
            $display("latency %0d clocks from the last input beat to the first output beat",
                     latency);
          end else if (cycle - last_beat_cycle[0] != latency) begin
            $display("latency %0d clocks at output segment %0d, was %0d",
                     cycle - last_beat_cycle[0], out_beats / SEG_BEATS, latency);
            tb_fail(test_name, "latency changed");
          end
          void'(last_beat_cycle.pop_front());
        end

        check_beat();
        out_beats++;
        out_beat = (out_beat + 1) % SEG_BEATS;
      end else if (out_beat != 0) begin
        tb_fail(test_name, $sformatf("gap in output segment %0d", out_beats / SEG_BEATS));
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    in_reset = 1'b1;
    cycle = 0;
    out_beats = 0;
    out_beat = 0;
    latency = -1;
    i_rst_n = 1'b0;
    i_valid = 1'b0;
    i_tag = '0;
    i_sym = '0;
    i_tgt_bank = '0;

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "tb_orm_bcjr";
    end

    // the checks stop at the first mismatch
    tb_mismatch_limits(1, 1);
    if (!$value$plusargs("dir=%s", test_dir)) begin
      tb_fail(test_name, "no +dir= given");
    end

    // files
    begin
      int meta_fd;
      tb_open(test_name, test_dir, "meta.txt", meta_fd);
      tb_read_int(test_name, meta_fd, "meta.txt", meta_sym_per_clk);
      tb_read_int(test_name, meta_fd, "meta.txt", num_lines);
      tb_read_int(test_name, meta_fd, "meta.txt", num_bank_writes);
      tb_read_int(test_name, meta_fd, "meta.txt", num_out_beats);
      tb_read_int(test_name, meta_fd, "meta.txt", num_segments);
      tb_read_int(test_name, meta_fd, "meta.txt", check_truth);
      $fclose(meta_fd);
    end
    if (meta_sym_per_clk != SYM_PER_CLK) begin
      tb_fail(test_name, $sformatf("files are for SYM_PER_CLK = %0d", meta_sym_per_clk));
    end
    if (num_out_beats != num_segments * SEG_BEATS || num_segments == 0) begin
      tb_fail(test_name, "meta.txt counts do not agree");
    end
    tb_open(test_name, test_dir, "stim.txt", stim_fd);
    tb_open(test_name, test_dir, "banks.txt", bank_fd);
    tb_open(test_name, test_dir, "expect.txt", expect_fd);
    if (check_truth != 0) begin
      tb_open(test_name, test_dir, "truth.txt", truth_fd);
    end

    // reset
    repeat (RESET_HOLD) @(negedge i_clk);
    if (o_valid !== 1'b0) begin
      tb_fail(test_name, "o_valid not low in reset");
    end
    i_rst_n  = 1'b1;
    in_reset = 1'b0;

    // one stimulus line a clock, bank writes first
    written  = 0;
    next_bank_write(written);
    for (stim_line = 0; stim_line < num_lines; stim_line++) begin
      @(negedge i_clk);
      while (next_bank_line == stim_line) begin
        read_bank_write();
        written++;
        next_bank_write(written);
      end
      drive_line();
    end
    @(negedge i_clk);
    i_valid = 1'b0;
    if (next_bank_line >= 0) begin
      tb_fail(test_name, "bank writes left after the last stimulus line");
    end

    // drain, then make sure nothing else comes out
    wait (out_beats == num_out_beats);
    repeat (DRAIN_CLOCKS) @(negedge i_clk);
    if (o_drop_count !== '0) begin
      tb_fail(test_name, $sformatf("o_drop_count is %0d", o_drop_count));
    end
    if (last_beat_cycle.size() != 0) begin
      tb_fail(test_name, "input segments without output");
    end
    $display("%0d segments, %0d output beats, latency %0d clocks", num_segments, out_beats,
             latency);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
