// =============================================================================
// tb_orm_cfo.sv : orm_cfo against the model, beat by beat
// =============================================================================

module tb_orm_cfo;
  import orm_pkg::*;
  import orm_tb_common_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int RESET_HOLD     = 8;
  localparam int WATCHDOG_SLACK = 400;
  localparam int SHOW_MAX       = 20;
  localparam int LATENCY        = 7;
  localparam int COARSE_DELAY   = 26;
  localparam int DRIFT_W        = 16;
  localparam int SEG_ID_W       = 9;
  localparam int FREQ_W         = 32;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                           i_clk;
  logic                           i_rst_n;
  orm_cfg_t                       i_cfg;
  logic                           i_valid;
  orm_tag_t                       i_tag;
  orm_rx_vec_t                    i_x;
  orm_rx_vec_t                    i_y;
  orm_sync_state_e                i_sync_state;
  logic                           i_coarse_req;
  logic                           i_drift_valid;
  logic signed     [ DRIFT_W-1:0] i_drift;
  logic            [SEG_ID_W-1:0] i_drift_id;
  logic                           i_drift_good;
  logic                           o_valid;
  orm_tag_t                       o_tag;
  orm_drot_vec_t                  o_x;
  orm_drot_vec_t                  o_y;
  logic                           o_stream_end;
  logic                           o_coarse_valid;
  logic signed     [  FREQ_W-1:0] o_coarse_df;
  logic            [ EPOCH_W-1:0] o_coarse_epoch;
  logic signed     [  FREQ_W-1:0] o_freq;
  logic                           o_ev_coarse;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  orm_cfo dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_valid       (i_valid),
      .i_tag         (i_tag),
      .i_x           (i_x),
      .i_y           (i_y),
      .i_sync_state  (i_sync_state),
      .i_coarse_req  (i_coarse_req),
      .i_drift_valid (i_drift_valid),
      .i_drift       (i_drift),
      .i_drift_id    (i_drift_id),
      .i_drift_good  (i_drift_good),
      .o_valid       (o_valid),
      .o_tag         (o_tag),
      .o_x           (o_x),
      .o_y           (o_y),
      .o_stream_end  (o_stream_end),
      .o_coarse_valid(o_coarse_valid),
      .o_coarse_df   (o_coarse_df),
      .o_coarse_epoch(o_coarse_epoch),
      .o_freq        (o_freq),
      .o_ev_coarse   (o_ev_coarse)
  );

  // ===========================================================================
  // Files
  // ===========================================================================

  string test_name;
  string test_dir;
  int    stim_fd;
  int    beats_fd;
  int    coarse_fd;
  int    ends_fd;
  int    freq_fd;
  int    meta[7];
  int    num_lines;
  int    cycle;
  int    in_beats;
  int    out_beats;
  int    coarse_seen;
  int    ends_seen;
  int    freq_seen;
  int    applies_seen;
  int    in_clock[$];
  logic  done;

  // The pair reads check the range, so only the low bits are used.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic read_rx(input int fd, output orm_rx_vec_t vec);
    int re;
    int im;
    for (int k = 0; k < SMP_PER_CLK; k++) begin
      tb_read_pair(test_name, fd, "stim.txt", RX_W, re, im);
      vec[k].re = RX_W'(re);
      vec[k].im = RX_W'(im);
    end
  endtask

  task automatic read_drot(input int fd, output orm_drot_vec_t vec);
    int re;
    int im;
    for (int k = 0; k < SMP_PER_CLK; k++) begin
      tb_read_pair(test_name, fd, "expect_beats.txt", DROT_W, re, im);
      vec[k].re = DROT_W'(re);
      vec[k].im = DROT_W'(im);
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  logic check_freq;

  task automatic drive_line();
    int value[10];
    orm_tag_t    tag;
    orm_rx_vec_t vec;
    tb_read_int(test_name, stim_fd, "stim.txt", value[0]);
    tb_read_tag(test_name, stim_fd, "stim.txt", tag);
    for (int k = 1; k < 10; k++) begin
      tb_read_int(test_name, stim_fd, "stim.txt", value[k]);
    end
    i_valid       = value[0][0];
    i_tag         = tag;
    i_sync_state  = orm_sync_state_e'(value[1][1:0]);
    i_coarse_req  = value[2][0];
    i_drift_valid = value[3][0];
    i_drift       = DRIFT_W'(value[4]);
    i_drift_id    = SEG_ID_W'(value[5]);
    i_drift_good  = value[6][0];
    i_cfg.cfo_kp  = 8'(value[7]);
    i_cfg.cfo_ki  = 8'(value[8]);
    check_freq    = value[9][0];
    read_rx(stim_fd, vec);
    i_x = vec;
    read_rx(stim_fd, vec);
    i_y = vec;
    if (i_valid) begin
      in_clock.push_back(cycle);
      in_beats++;
    end
  endtask

  // ===========================================================================
  // Output check
  // ===========================================================================

  function automatic string where();
    return $sformatf("clock %0d, output beat %0d", cycle, out_beats);
  endfunction

  task automatic report(input string field, input string expected, input string seen);
    tb_mismatch(test_name, where(), field, expected, seen);
  endtask

  task automatic check_value(input string field, input int expected, input int seen);
    tb_check_int(test_name, where(), field, expected, seen);
  endtask

  function automatic string drot_text(input orm_drot_smp_t sample);
    int re;
    int im;
    re = int'(sample.re);
    im = int'(sample.im);
    return $isunknown(sample) ? "(x, x)" : $sformatf("(%0d, %0d)", re, im);
  endfunction

  task automatic check_beat();
    orm_tag_t      want_tag;
    orm_drot_vec_t want_x;
    orm_drot_vec_t want_y;
    if (out_beats >= meta[2]) begin
      report("o_valid", "no more beats", "a beat");
      return;
    end
    tb_read_tag(test_name, beats_fd, "expect_beats.txt", want_tag);
    read_drot(beats_fd, want_x);
    read_drot(beats_fd, want_y);
    if ($isunknown({o_tag, o_x, o_y})) begin
      report("beat", "known values", "unknown bits");
    end
    tb_check_tag(test_name, $sformatf("%s (segment %0d beat %0d epoch %0d pre %0d)", where(),
                                      want_tag.seg, want_tag.beat, want_tag.epoch, want_tag.pre),
                 want_tag, o_tag);
    for (int k = 0; k < SMP_PER_CLK; k++) begin
      if (o_x[k] !== want_x[k] || o_y[k] !== want_y[k]) begin
        report($sformatf(
               "sample %0d (re, im) X and Y (segment %0d beat %0d)", k, want_tag.seg, want_tag.beat
               ), {drot_text(want_x[k]), " ", drot_text(want_y[k])}, {
               drot_text(o_x[k]), " ", drot_text(o_y[k])});
      end
    end
    check_value("latency of o_valid", LATENCY, cycle + 1 - in_clock[out_beats]);
    out_beats++;
  endtask

  task automatic check_outputs();
    int want[3];
    if ($isunknown({o_valid, o_stream_end, o_coarse_valid, o_ev_coarse})) begin
      tb_fail(test_name, $sformatf("unknown control output at clock %0d", cycle));
    end
    if (o_valid) begin
      check_beat();
    end
    if (o_stream_end) begin
      if (ends_seen >= meta[4]) begin
        report("o_stream_end", "no more ends", "an end");
      end else begin
        tb_read_int(test_name, ends_fd, "expect_ends.txt", want[0]);
        check_value("output beats before o_stream_end", want[0], out_beats);
      end
      ends_seen++;
    end
    if (o_coarse_valid) begin
      if (coarse_seen >= meta[3]) begin
        report("o_coarse_valid", "no more reports", "a report");
      end else begin
        for (int k = 0; k < 3; k++) begin
          tb_read_int(test_name, coarse_fd, "expect_coarse.txt", want[k]);
        end
        check_value("o_coarse_df", want[0], o_coarse_df);
        check_value("o_coarse_epoch", want[1], int'(o_coarse_epoch));
        if (out_beats < want[2]) begin
          report("o_coarse_valid", $sformatf("after output beat %0d", want[2] - 1), $sformatf(
                 "after %0d output beats", out_beats));
        end
        check_value("clocks from the last preamble beat to o_coarse_valid", COARSE_DELAY,
                    cycle + 1 - in_clock[want[2]-1]);
      end
      coarse_seen++;
    end
    if (o_ev_coarse) begin
      applies_seen++;
    end
  endtask

  task automatic check_frequency();
    int want;
    tb_read_int(test_name, freq_fd, "expect_freq.txt", want);
    freq_seen++;
    if ($isunknown(o_freq)) begin
      report("o_freq", $sformatf("%0d", want), "unknown bits");
    end else begin
      check_value("o_freq", want, o_freq);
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
    cycle         = 0;
    in_beats      = 0;
    out_beats     = 0;
    coarse_seen   = 0;
    ends_seen     = 0;
    freq_seen     = 0;
    applies_seen  = 0;
    done          = 1'b0;
    num_lines     = 0;
    check_freq    = 1'b0;
    i_rst_n       = 1'b0;
    i_valid       = 1'b0;
    i_tag         = '0;
    i_x           = '0;
    i_y           = '0;
    i_sync_state  = SYNC_HUNT;
    i_coarse_req  = 1'b0;
    i_drift_valid = 1'b0;
    i_drift       = '0;
    i_drift_id    = '0;
    i_drift_good  = 1'b0;

    // fields that orm_cfo does not use carry noise
    for (int index = 0; index < $bits(orm_cfg_t); index++) begin
      i_cfg[index] = 1'($urandom_range(1));
    end

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "tb_orm_cfo";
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
    tb_open(test_name, test_dir, "stim.txt", stim_fd);
    tb_open(test_name, test_dir, "expect_beats.txt", beats_fd);
    tb_open(test_name, test_dir, "expect_coarse.txt", coarse_fd);
    tb_open(test_name, test_dir, "expect_ends.txt", ends_fd);
    tb_open(test_name, test_dir, "expect_freq.txt", freq_fd);
    num_lines = meta[1];

    repeat (RESET_HOLD) @(negedge i_clk);
    i_rst_n = 1'b1;

    // Line c is sampled at posedge c and the outputs are read at the negedge
    // after it, so an output read there counts as one clock after line c.
    for (cycle = 0; cycle < num_lines; cycle++) begin
      drive_line();
      @(negedge i_clk);
      check_outputs();
      if (check_freq) begin
        check_frequency();
      end
    end

    done = 1'b1;
    check_value("output beats", meta[2], out_beats);
    check_value("coarse reports", meta[3], coarse_seen);
    check_value("stream ends", meta[4], ends_seen);
    check_value("o_freq checks", meta[5], freq_seen);
    check_value("o_ev_coarse pulses", meta[6], applies_seen);
    tb_check_mismatches(test_name);
    if (out_beats == 0 || coarse_seen == 0) begin
      tb_fail(test_name, "no output beat or coarse report was expected");
    end
    $display(
        "%0d clocks, %0d beats, %0d coarse reports, %0d stream ends, %0d o_freq values checked",
        num_lines, out_beats, coarse_seen, ends_seen, freq_seen);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
