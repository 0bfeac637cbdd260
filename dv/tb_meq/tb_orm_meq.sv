// =============================================================================
// tb_orm_meq.sv : orm_meq against the model, beat by beat
// =============================================================================

module tb_orm_meq;
  import orm_pkg::*;
  import orm_tb_common_pkg::*;
  import orm_meq_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int RESET_HOLD     = 8;
  localparam int WATCHDOG_SLACK = 400;
  localparam int SHOW_MAX       = 20;
  localparam int LATENCY        = 6;
  localparam int SEG_ID_W       = 9;
  localparam int META_VALUES    = 7;
  localparam int MAX_SWAPS      = 64;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                         i_clk;
  logic                         i_rst_n;
  logic                         i_valid;
  orm_tag_t                     i_tag;
  orm_drot_vec_t                i_x;
  orm_drot_vec_t                i_y;
  logic                         i_stream_end;
  logic                         i_sb_wr;
  orm_tap_set_t                 i_sb_taps;
  logic                         i_swap_req;
  logic          [SEG_ID_W-1:0] i_swap_id;
  logic                         i_swap_good;
  logic                         o_swap_ack;
  logic                         o_valid;
  orm_tag_t                     o_tag;
  orm_sym_vec_t                 o_x;
  orm_sym_vec_t                 o_y;
  logic                         o_stream_end;
  logic                         o_acq_good;
  logic                         o_rgr_valid;
  logic          [SEG_ID_W-1:0] o_rgr_id;
  orm_rgr_win_t                 o_rgr_x;
  orm_rgr_win_t                 o_rgr_y;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  orm_meq dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_valid),
      .i_tag       (i_tag),
      .i_x         (i_x),
      .i_y         (i_y),
      .i_stream_end(i_stream_end),
      .i_sb_wr     (i_sb_wr),
      .i_sb_taps   (i_sb_taps),
      .i_swap_req  (i_swap_req),
      .i_swap_id   (i_swap_id),
      .i_swap_good (i_swap_good),
      .o_swap_ack  (o_swap_ack),
      .o_valid     (o_valid),
      .o_tag       (o_tag),
      .o_x         (o_x),
      .o_y         (o_y),
      .o_stream_end(o_stream_end),
      .o_acq_good  (o_acq_good),
      .o_rgr_valid (o_rgr_valid),
      .o_rgr_id    (o_rgr_id),
      .o_rgr_x     (o_rgr_x),
      .o_rgr_y     (o_rgr_y)
  );

  // ===========================================================================
  // Files
  // ===========================================================================

  string                       test_name;
  string                       test_dir;
  int                          stim_fd;
  int                          beats_fd;
  int                          acks_fd;
  int                          good_fd;
  int                          meta      [META_VALUES];
  int                          num_lines;
  int                          cycle;
  int                          in_beats;
  int                          out_beats;
  int                          acks_seen;
  int                          good_seen;
  int                          rgr_fd;
  int                          rgr_seen;
  int                          in_clock  [          $];
  logic                        done;

  logic                        swap_write[  MAX_SWAPS];
  logic         [SEG_ID_W-1:0] swap_id   [  MAX_SWAPS];
  logic                        swap_good [  MAX_SWAPS];
  orm_tap_set_t                swap_taps [  MAX_SWAPS];

  // The read tasks check the range of every value, so the loaders below use
  // only the low bits of what they read.
  /* verilator lint_off UNUSEDSIGNAL */

  task automatic read_drot(input int fd, output orm_drot_vec_t vec);
    int re;
    int im;
    for (int k = 0; k < SMP_PER_CLK; k++) begin
      tb_read_pair(test_name, fd, "stim.txt", DROT_W, re, im);
      vec[k].re = DROT_W'(re);
      vec[k].im = DROT_W'(im);
    end
  endtask

  task automatic read_sym(input int fd, output orm_sym_vec_t vec);
    int re;
    int im;
    for (int m = 0; m < SYM_PER_CLK; m++) begin
      tb_read_pair(test_name, fd, "expect_beats.txt", SYM_W, re, im);
      vec[m].re = SYM_W'(re);
      vec[m].im = SYM_W'(im);
    end
  endtask

  task automatic read_swaps();
    int fd;
    int value;
    tb_open(test_name, test_dir, "swaps.txt", fd);
    for (int n = 0; n < meta[3]; n++) begin
      tb_read_int(test_name, fd, "swaps.txt", value);
      swap_write[n] = value[0];
      tb_read_int(test_name, fd, "swaps.txt", value);
      swap_id[n] = SEG_ID_W'(value);
      tb_read_int(test_name, fd, "swaps.txt", value);
      swap_good[n] = value[0];
      for (int p = 0; p < NUM_POL; p++) begin
        for (int q = 0; q < NUM_POL; q++) begin
          for (int k = 0; k < FIR_TAPS; k++) begin
            tb_read_signed(test_name, fd, "swaps.txt", TAP_W, value);
            swap_taps[n][p][q][k].re = TAP_W'(value);
            tb_read_signed(test_name, fd, "swaps.txt", TAP_W, value);
            swap_taps[n][p][q][k].im = TAP_W'(value);
          end
        end
      end
    end
    $fclose(fd);
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  logic check_good;
  logic request_pending;
  logic request_release;

  task automatic drive_line();
    int            value[4];
    orm_tag_t      tag;
    orm_drot_vec_t vec;
    tb_read_int(test_name, stim_fd, "stim.txt", value[0]);
    tb_read_tag(test_name, stim_fd, "stim.txt", tag);
    for (int k = 1; k < 4; k++) begin
      tb_read_int(test_name, stim_fd, "stim.txt", value[k]);
    end
    i_valid      = value[0][0];
    i_tag        = tag;
    i_stream_end = value[1][0];
    check_good   = value[3][0];
    read_drot(stim_fd, vec);
    i_x = vec;
    read_drot(stim_fd, vec);
    i_y = vec;

    // Swap handshake: the standby set is written on the command clock and the
    // request is raised from the next one. The request stays high on the clock
    // after o_swap_ack and drops on the clock after that.
    i_sb_wr = 1'b0;
    if (request_pending && !i_swap_req) begin
      i_swap_req = 1'b1;
    end
    if (value[2] != 0) begin
      if (request_pending || i_swap_req) begin
        tb_fail(test_name, $sformatf("swap command %0d at clock %0d while a request is pending",
                                     value[2], cycle));
      end
      i_sb_wr         = swap_write[value[2]-1];
      i_sb_taps       = swap_taps[value[2]-1];
      i_swap_id       = swap_id[value[2]-1];
      i_swap_good     = swap_good[value[2]-1];
      request_pending = 1'b1;
    end

    if (i_valid) begin
      in_clock.push_back(cycle);
      in_beats++;
    end
  endtask

  // ===========================================================================
  // Output check
  // ===========================================================================

  function automatic string position();
    return $sformatf("clock %0d, output beat %0d", cycle, out_beats);
  endfunction

  task automatic report(input string field, input string expected, input string seen);
    tb_mismatch(test_name, position(), field, expected, seen);
  endtask

  task automatic check_value(input string field, input int expected, input int seen);
    tb_check_int(test_name, position(), field, expected, seen);
  endtask

  function automatic string sym_text(input orm_sym_t symbol);
    int re;
    int im;
    re = int'(symbol.re);
    im = int'(symbol.im);
    return $isunknown(symbol) ? "(x, x)" : $sformatf("(%0d, %0d)", re, im);
  endfunction

  // the end mark follows the last beat of a stream by one clock
  logic end_due;

  task automatic check_beat();
    orm_tag_t     want_tag;
    orm_sym_vec_t want_x;
    orm_sym_vec_t want_y;
    int           stream_last;
    string        where;
    if (out_beats >= meta[2]) begin
      report("o_valid", "no more beats", "a beat");
      return;
    end
    tb_read_int(test_name, beats_fd, "expect_beats.txt", stream_last);
    tb_read_tag(test_name, beats_fd, "expect_beats.txt", want_tag);
    read_sym(beats_fd, want_x);
    read_sym(beats_fd, want_y);
    where = $sformatf(
        "(segment %0d beat %0d epoch %0d pre %0d)",
        want_tag.seg,
        want_tag.beat,
        want_tag.epoch,
        want_tag.pre
    );
    if ($isunknown({o_tag, o_x, o_y})) begin
      report({"beat ", where}, "known values", "unknown bits");
    end
    tb_check_tag(test_name, {position(), " ", where}, want_tag, o_tag);
    for (int m = 0; m < SYM_PER_CLK; m++) begin
      if (o_x[m] !== want_x[m] || o_y[m] !== want_y[m]) begin
        report($sformatf("symbol %0d (re, im) X and Y %s", m, where), {
               sym_text(want_x[m]), " ", sym_text(want_y[m])}, {
               sym_text(o_x[m]), " ", sym_text(o_y[m])});
      end
    end

    end_due = (stream_last != 0);

    // a beat leaves with the next beat of its stream, the last one at the stream end
    if (stream_last == 0 && out_beats + 1 < in_beats) begin
      check_value("latency from the next beat's i_valid", LATENCY,
                  cycle + 1 - in_clock[out_beats+1]);
    end
    out_beats++;
  endtask

  // regressor windows in segment order
  task automatic check_window(input string name, input orm_rgr_win_t window);
    int re;
    int im;
    for (int k = 0; k < RGR_SMP; k++) begin
      tb_read_int(test_name, rgr_fd, "expect_rgr.txt", re);
      tb_read_int(test_name, rgr_fd, "expect_rgr.txt", im);
      if (int'(window[k].re) != re || int'(window[k].im) != im) begin
        report($sformatf("%s[%0d] of window %0d", name, k, rgr_seen), $sformatf("%0d %0d", re, im),
               $sformatf("%0d %0d", window[k].re, window[k].im));
      end
    end
  endtask

  task automatic check_regressor();
    int want;
    if (rgr_seen >= meta[6]) begin
      report("o_rgr_valid", "no more windows", "a window");
    end else begin
      tb_read_int(test_name, rgr_fd, "expect_rgr.txt", want);
      check_value("o_rgr_id", want, int'(o_rgr_id));
      check_window("o_rgr_x", o_rgr_x);
      check_window("o_rgr_y", o_rgr_y);
    end
    rgr_seen++;
  endtask

  task automatic check_outputs();
    int want;
    if ($isunknown(o_rgr_valid)) begin
      tb_fail(test_name, $sformatf("unknown o_rgr_valid at clock %0d", cycle));
    end
    if (o_rgr_valid) begin
      check_regressor();
    end
    if ($isunknown({o_valid, o_swap_ack, o_stream_end})) begin
      tb_fail(test_name, $sformatf("unknown control output at clock %0d", cycle));
    end
    if (o_stream_end != end_due) begin
      report("o_stream_end", end_due ? "the end mark" : "no end mark",
             o_stream_end ? "the end mark" : "no end mark");
    end
    end_due = 1'b0;
    if (o_valid) begin
      check_beat();
    end
    if (o_swap_ack) begin
      if (!request_pending || !i_swap_req) begin
        report("o_swap_ack", "no acknowledge without a request", "an acknowledge");
      end else if (acks_seen >= meta[3]) begin
        report("o_swap_ack", "no more swaps", "a swap");
      end else begin
        tb_read_int(test_name, acks_fd, "expect_acks.txt", want);
        if (in_beats <= want) begin
          report($sformatf("o_swap_ack %0d", acks_seen), $sformatf("after input beat %0d", want),
                 $sformatf("after %0d input beats", in_beats));
        end
      end
      acks_seen++;
      request_pending = 1'b0;
    end
  endtask

  task automatic check_quality();
    int want;
    tb_read_int(test_name, good_fd, "expect_good.txt", want);
    good_seen++;
    if ($isunknown(o_acq_good)) begin
      report("o_acq_good", $sformatf("%0d", want), "unknown");
    end else begin
      check_value("o_acq_good", want, int'(o_acq_good));
    end
  endtask

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  initial begin : watchdog
    wait (num_lines > 0);
    repeat (RESET_HOLD + num_lines + WATCHDOG_SLACK) @(posedge i_clk);
    if (!done) begin
      tb_fail(test_name, $sformatf("watchdog, stopped at clock %0d of %0d", cycle, num_lines));
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    cycle           = 0;
    in_beats        = 0;
    out_beats       = 0;
    acks_seen       = 0;
    good_seen       = 0;
    done            = 1'b0;
    num_lines       = 0;
    check_good      = 1'b0;
    request_pending = 1'b0;
    request_release = 1'b0;
    i_rst_n         = 1'b0;
    i_valid         = 1'b0;
    i_tag           = '0;
    i_x             = '0;
    i_y             = '0;
    i_stream_end    = 1'b0;
    i_sb_wr         = 1'b0;
    i_sb_taps       = '0;
    i_swap_req      = 1'b0;
    i_swap_id       = '0;
    i_swap_good     = 1'b0;

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "tb_orm_meq";
    end
    tb_mismatch_limits(SHOW_MAX, 0);
    if (!$value$plusargs("dir=%s", test_dir)) begin
      tb_fail(test_name, "no +dir= given");
    end
    begin
      int meta_fd;
      tb_open(test_name, test_dir, "meta.txt", meta_fd);
      foreach (meta[k]) tb_read_int(test_name, meta_fd, "meta.txt", meta[k]);
      $fclose(meta_fd);
    end
    if (meta[0] != SYM_PER_CLK) begin
      tb_fail(test_name, $sformatf("files are for SYM_PER_CLK = %0d", meta[0]));
    end
    if (meta[3] > MAX_SWAPS) begin
      tb_fail(test_name, $sformatf("%0d swap commands, the bench holds %0d", meta[3], MAX_SWAPS));
    end
    read_swaps();
    tb_open(test_name, test_dir, "stim.txt", stim_fd);
    tb_open(test_name, test_dir, "expect_beats.txt", beats_fd);
    tb_open(test_name, test_dir, "expect_acks.txt", acks_fd);
    tb_open(test_name, test_dir, "expect_good.txt", good_fd);
    tb_open(test_name, test_dir, "expect_rgr.txt", rgr_fd);
    rgr_seen  = 0;
    end_due   = 1'b0;
    num_lines = meta[1];

    repeat (RESET_HOLD) @(negedge i_clk);
    i_rst_n = 1'b1;

    // Line c is sampled at posedge c and the outputs are read at the negedge
    // after it, so an output read there counts as one clock after line c.
    for (cycle = 0; cycle < num_lines; cycle++) begin
      drive_line();
      @(negedge i_clk);
      check_outputs();
      if (request_release) begin
        i_swap_req      = 1'b0;
        request_release = 1'b0;
      end
      if (i_swap_req && !request_pending) begin
        request_release = 1'b1;
      end
      if (check_good) begin
        check_quality();
      end
    end

    done = 1'b1;
    check_value("output beats", meta[2], out_beats);
    check_value("swaps acknowledged", meta[3], acks_seen);
    check_value("o_acq_good checks", meta[5], good_seen);
    check_value("regressor windows", meta[6], rgr_seen);
    tb_check_mismatches(test_name);
    if (out_beats == 0 || acks_seen == 0) begin
      tb_fail(test_name, "no output beat or swap was expected");
    end
    $display("%0d clocks, %0d beats, %0d swaps, %0d o_acq_good values, %0d windows checked",
             num_lines, out_beats, acks_seen, good_seen, rgr_seen);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
