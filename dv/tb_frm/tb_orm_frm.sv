// =============================================================================
// tb_orm_frm.sv : orm_frm against the model, clock by clock
// =============================================================================

module tb_orm_frm;
  import orm_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int CORR_W         = 18;
  localparam int RESET_HOLD     = 8;
  localparam int WATCHDOG_SLACK = 200;
  localparam int SHOW_MAX       = 8;
  localparam int STIM_FLAGS     = 5;
  localparam int CFG_VALUES     = 6;
  localparam int TAG_VALUES     = 9;
  localparam int EVENT_VALUES   = 8;
  localparam int CORNER_W       = $bits(orm_corner_t);

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                         i_clk;
  logic                         i_rst_n;
  orm_cfg_t                     i_cfg;
  logic                         i_valid;
  orm_rx_vec_t                  i_x;
  orm_rx_vec_t                  i_y;
  logic                         i_los;
  logic                         i_blank;
  logic                         i_pilot_valid;
  logic                         i_pilot_fail;
  logic                         o_valid;
  orm_tag_t                     o_tag;
  orm_rx_vec_t                  o_x;
  orm_rx_vec_t                  o_y;
  logic                         o_sf_start;
  orm_sync_state_e              o_sync_state;
  logic                         o_corr_valid;
  logic signed     [CORR_W-1:0] o_corr_re;
  logic signed     [CORR_W-1:0] o_corr_im;
  logic                         o_ev_relock;
  logic                         o_ev_missed;
  logic                         o_ev_lof;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  orm_frm dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_valid      (i_valid),
      .i_x          (i_x),
      .i_y          (i_y),
      .i_los        (i_los),
      .i_blank      (i_blank),
      .i_pilot_valid(i_pilot_valid),
      .i_pilot_fail (i_pilot_fail),
      .o_valid      (o_valid),
      .o_tag        (o_tag),
      .o_x          (o_x),
      .o_y          (o_y),
      .o_sf_start   (o_sf_start),
      .o_sync_state (o_sync_state),
      .o_corr_valid (o_corr_valid),
      .o_corr_re    (o_corr_re),
      .o_corr_im    (o_corr_im),
      .o_ev_relock  (o_ev_relock),
      .o_ev_missed  (o_ev_missed),
      .o_ev_lof     (o_ev_lof)
  );

  // ===========================================================================
  // Files
  // ===========================================================================

  string test_name;
  string test_dir;
  int    stim_fd;
  int    expect_fd;
  int    meta_sym_per_clk;
  int    num_lines;
  int    errors;
  int    cycle;
  int    out_beats;
  int    sf_starts;
  string position;
  logic  done;

  task automatic fail(input string reason);
    $fatal(1, "FAIL %s: %s", test_name, reason);
  endtask

  task automatic open_file(input string name, output int fd);
    fd = $fopen({test_dir, "/", name}, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s/%s", test_dir, name));
    end
  endtask

  task automatic read_int(input int fd, input string what, output int value);
    if ($fscanf(fd, "%d", value) != 1) begin
      fail($sformatf("%s ends early", what));
    end
  endtask

  task automatic read_vec(input int fd, input string what, output orm_rx_vec_t vec);
    int re;
    int im;
    for (int k = 0; k < SMP_PER_CLK; k++) begin
      read_int(fd, what, re);
      read_int(fd, what, im);
      if (re < -(1 << (RX_W - 1)) || re >= (1 << (RX_W - 1)) || im < -(1 << (RX_W - 1))
          || im >= (1 << (RX_W - 1))) begin
        fail($sformatf("%s holds a sample (%0d, %0d) outside 8 bits", what, re, im));
      end
      vec[k].re = RX_W'(re);
      vec[k].im = RX_W'(im);
    end
  endtask

  task automatic read_corner(output orm_corner_t corner);
    int value;
    read_int(expect_fd, "expect.txt", value);
    if (value < 0 || value >= (1 << CORNER_W)) begin
      fail($sformatf("expect.txt holds a corner %0d outside its field", value));
    end
    corner = orm_corner_t'(CORNER_W'(value));
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic drive_line();
    int flag[STIM_FLAGS];
    int value[CFG_VALUES];
    orm_rx_vec_t vec;
    for (int k = 0; k < STIM_FLAGS; k++) begin
      read_int(stim_fd, "stim.txt", flag[k]);
    end
    for (int k = 0; k < CFG_VALUES; k++) begin
      read_int(stim_fd, "stim.txt", value[k]);
    end
    i_valid             = flag[0][0];
    i_los               = flag[1][0];
    i_blank             = flag[2][0];
    i_pilot_valid       = flag[3][0];
    i_pilot_fail        = flag[4][0];
    i_cfg.corr_thr      = 8'(value[0]);
    i_cfg.prbs_len      = 5'(value[1]);
    i_cfg.prbs_taps     = PRBS_MAX_LEN'(value[2]);
    i_cfg.prbs_seed_x   = PRBS_MAX_LEN'(value[3]);
    i_cfg.prbs_seed_y   = PRBS_MAX_LEN'(value[4]);
    i_cfg.lof_pilot_run = 8'(value[5]);
    read_vec(stim_fd, "stim.txt", vec);
    i_x = vec;
    read_vec(stim_fd, "stim.txt", vec);
    i_y = vec;
  endtask

  // ===========================================================================
  // Output check
  // ===========================================================================

  int field_errors[string];

  task automatic report(input int line, input string field, input string expected,
                        input string seen);
    errors++;
    field_errors[field] = field_errors.exists(field) ? field_errors[field] + 1 : 1;
    if (errors <= SHOW_MAX) begin
      $display(
          "mismatch at clock %0d (output beat %0d, superframe start %0d, %s), %s: expected %s, seen %s",
          line, out_beats, sf_starts, position, field, expected, seen);
    end
  endtask

  task automatic check_value(input int line, input string field, input int expected,
                             input int seen);
    if (seen != expected) begin
      report(line, field, $sformatf("%0d", expected), $sformatf("%0d", seen));
    end
  endtask

  task automatic check_tag(input int line, input int want[TAG_VALUES],
                           input orm_pilot_run_t [NUM_POL-1:0] want_pilots,
                           input orm_hist_t [NUM_POL-1:0] want_hist);
    check_value(line, "tag.pre", want[0], int'(o_tag.pre));
    check_value(line, "tag.first", want[1], int'(o_tag.first));
    check_value(line, "tag.last", want[2], int'(o_tag.last));
    check_value(line, "tag.beat", want[3], int'(o_tag.beat));
    check_value(line, "tag.seg", want[4], int'(o_tag.seg));
    check_value(line, "tag.epoch", want[5], int'(o_tag.epoch));
    check_value(line, "tag.matched", want[6], int'(o_tag.matched));
    check_value(line, "tag.good", want[7], int'(o_tag.good));
    check_value(line, "tag.emit", want[8], int'(o_tag.emit));
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int k = 0; k < PILOT_SYM; k++) begin
        check_value(line, $sformatf("tag.pilots[%0d][%0d]", pol, k), int'(want_pilots[pol][k]),
                    int'(o_tag.pilots[pol][k]));
      end
      for (int k = 0; k < 2; k++) begin
        check_value(line, $sformatf("tag.hist[%0d][%0d]", pol, k), int'(want_hist[pol][k]),
                    int'(o_tag.hist[pol][k]));
      end
    end
  endtask

  task automatic check_line(input int line);
    int                           valid;
    int                           want        [  TAG_VALUES];
    orm_corner_t                  corner;
    int                           event_value [EVENT_VALUES];
    orm_pilot_run_t [NUM_POL-1:0] want_pilots;
    orm_hist_t      [NUM_POL-1:0] want_hist;
    orm_rx_vec_t                  want_x;
    orm_rx_vec_t                  want_y;

    read_int(expect_fd, "expect.txt", valid);
    for (int k = 0; k < TAG_VALUES; k++) begin
      read_int(expect_fd, "expect.txt", want[k]);
    end
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int k = 0; k < PILOT_SYM; k++) begin
        read_corner(corner);
        want_pilots[pol][k] = corner;
      end
    end
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int k = 0; k < 2; k++) begin
        read_corner(corner);
        want_hist[pol][k] = corner;
      end
    end
    for (int k = 0; k < EVENT_VALUES; k++) begin
      read_int(expect_fd, "expect.txt", event_value[k]);
    end
    read_vec(expect_fd, "expect.txt", want_x);
    read_vec(expect_fd, "expect.txt", want_y);
    position = (valid == 0) ? "no beat" : (want[0] != 0) ? $sformatf("preamble beat %0d", want[3]) :
        $sformatf("segment %0d beat %0d", want[4], want[3]);

    // controls on every clock
    if ($isunknown(
            {o_valid, o_sf_start, o_sync_state, o_corr_valid, o_ev_relock, o_ev_missed, o_ev_lof}
        )) begin
      fail($sformatf("unknown control output at clock %0d", line));
    end
    check_value(line, "o_valid", valid, int'(o_valid));
    check_value(line, "o_sf_start", event_value[0], int'(o_sf_start));
    check_value(line, "o_sync_state", event_value[1], int'(o_sync_state));
    check_value(line, "o_corr_valid", event_value[2], int'(o_corr_valid));
    check_value(line, "o_ev_relock", event_value[5], int'(o_ev_relock));
    check_value(line, "o_ev_missed", event_value[6], int'(o_ev_missed));
    check_value(line, "o_ev_lof", event_value[7], int'(o_ev_lof));
    if (event_value[2] != 0 && o_corr_valid) begin
      if ($isunknown({o_corr_re, o_corr_im})) begin
        fail($sformatf("unknown correlation at clock %0d", line));
      end
      check_value(line, "o_corr_re", event_value[3], int'(o_corr_re));
      check_value(line, "o_corr_im", event_value[4], int'(o_corr_im));
    end

    // beat content
    if (valid != 0 && o_valid) begin
      if ($isunknown({o_tag, o_x, o_y})) begin
        fail($sformatf("unknown tag or samples at clock %0d", line));
      end
      check_tag(line, want, want_pilots, want_hist);
      for (int k = 0; k < SMP_PER_CLK; k++) begin
        if (o_x[k] !== want_x[k] || o_y[k] !== want_y[k]) begin
          report(line, $sformatf("sample %0d (re, im) X and Y", k), $sformatf(
                 "(%0d, %0d) (%0d, %0d)", want_x[k].re, want_x[k].im, want_y[k].re, want_y[k].im),
                 $sformatf("(%0d, %0d) (%0d, %0d)", o_x[k].re, o_x[k].im, o_y[k].re, o_y[k].im));
        end
      end
    end
    if (valid != 0) begin
      out_beats++;
    end
    if (event_value[0] != 0) begin
      sf_starts++;
    end
  endtask

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  initial begin : watchdog
    wait (num_lines > 0);
    repeat (RESET_HOLD + num_lines + WATCHDOG_SLACK) @(posedge i_clk);
    if (!done) begin
      fail($sformatf("watchdog, stopped at clock %0d of %0d", cycle, num_lines));
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    errors        = 0;
    cycle         = 0;
    out_beats     = 0;
    sf_starts     = 0;
    done          = 1'b0;
    num_lines     = 0;
    i_rst_n       = 1'b0;
    i_valid       = 1'b0;
    i_los         = 1'b0;
    i_blank       = 1'b0;
    i_pilot_valid = 1'b0;
    i_pilot_fail  = 1'b0;
    i_x           = '0;
    i_y           = '0;

    // fields that orm_frm does not use carry noise
    for (int index = 0; index < $bits(orm_cfg_t); index++) begin
      i_cfg[index] = 1'($urandom_range(1));
    end

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "tb_orm_frm";
    end
    if (!$value$plusargs("dir=%s", test_dir)) begin
      fail("no +dir= given");
    end
    begin
      int meta_fd;
      int lines;
      open_file("meta.txt", meta_fd);
      read_int(meta_fd, "meta.txt", meta_sym_per_clk);
      read_int(meta_fd, "meta.txt", lines);
      $fclose(meta_fd);
      num_lines = lines;
    end
    if (meta_sym_per_clk != SYM_PER_CLK) begin
      fail($sformatf("files are for SYM_PER_CLK = %0d", meta_sym_per_clk));
    end
    open_file("stim.txt", stim_fd);
    open_file("expect.txt", expect_fd);

    repeat (RESET_HOLD) @(negedge i_clk);
    i_rst_n = 1'b1;

    // drive line c before the edge that samples it, check clock c at that edge
    for (cycle = 0; cycle < num_lines; cycle++) begin
      drive_line();
      @(posedge i_clk);
      check_line(cycle);
      @(negedge i_clk);
    end

    done = 1'b1;
    if (errors != 0) begin
      foreach (field_errors[field]) begin
        $display("%0d mismatches of %s", field_errors[field], field);
      end
      fail($sformatf("%0d mismatches", errors));
    end
    if (out_beats == 0 || sf_starts == 0) begin
      fail("no output beat or superframe start was expected");
    end
    $display("%0d clocks, %0d output beats, %0d superframe starts checked", num_lines, out_beats,
             sf_starts);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
