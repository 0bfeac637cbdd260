// =============================================================================
// tb_orm_frm.sv : orm_frm against the model, clock by clock
// =============================================================================

module tb_orm_frm;
  import orm_pkg::*;
  import orm_tb_common_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int CORR_W         = 18;
  localparam int RESET_HOLD     = 8;
  localparam int WATCHDOG_SLACK = 200;
  localparam int STIM_FLAGS     = 7;
  localparam int CFG_VALUES     = 6;
  localparam int EVENT_VALUES   = 9;
`ifdef ORM_TB_IN_FRONT
  localparam int IN_VALUES = 5;
`endif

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
  logic                         stim_valid;
  orm_rx_vec_t                  stim_x;
  orm_rx_vec_t                  stim_y;
  logic                         stim_los;
  logic                         stim_blank;
  logic                         i_pilot_valid;
  logic                         i_pilot_fail;
  logic         [SEG_IDX_W-1:0] i_pilot_seg;
  logic         [  EPOCH_W-1:0] i_pilot_epoch;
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
  logic                         o_stream_end;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  // ===========================================================================
  // Input unit in front, or the stimulus straight to the framer
  // ===========================================================================

`ifdef ORM_TB_IN_FRONT
  logic                       in_los_event;
  logic                       in_blank_event;
  logic [15:0]                in_pwr_x;
  logic [15:0]                in_pwr_y;
  logic                       unused_in;

  assign unused_in = ^{in_los_event, in_blank_event, in_pwr_x, in_pwr_y, stim_los, stim_blank};

  orm_in u_in (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_rx_valid   (stim_valid),
      .i_rx_x       (stim_x),
      .i_rx_y       (stim_y),
      .o_valid      (i_valid),
      .o_x          (i_x),
      .o_y          (i_y),
      .o_los        (i_los),
      .o_blank      (i_blank),
      .o_los_event  (in_los_event),
      .o_blank_event(in_blank_event),
      .o_pwr_x      (in_pwr_x),
      .o_pwr_y      (in_pwr_y)
  );
`else
  assign i_valid = stim_valid;
  assign i_x     = stim_x;
  assign i_y     = stim_y;
  assign i_los   = stim_los;
  assign i_blank = stim_blank;
`endif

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
      .i_pilot_seg  (i_pilot_seg),
      .i_pilot_epoch(i_pilot_epoch),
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
      .o_ev_lof     (o_ev_lof),
      .o_stream_end (o_stream_end)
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
  int    cycle;
  int    out_beats;
  int    sf_starts;
  string position;
  logic  done;

  // The pair reads check the range, so only the low bits are used.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic read_vec(input int fd, input string what, output orm_rx_vec_t vec);
    int re;
    int im;
    for (int k = 0; k < SMP_PER_CLK; k++) begin
      tb_read_pair(test_name, fd, what, RX_W, re, im);
      vec[k].re = RX_W'(re);
      vec[k].im = RX_W'(im);
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic drive_line();
    int flag[STIM_FLAGS];
    int value[CFG_VALUES];
    orm_rx_vec_t vec;
    for (int k = 0; k < STIM_FLAGS; k++) begin
      tb_read_int(test_name, stim_fd, "stim.txt", flag[k]);
    end
    for (int k = 0; k < CFG_VALUES; k++) begin
      tb_read_int(test_name, stim_fd, "stim.txt", value[k]);
    end
    stim_valid          = flag[0][0];
    stim_los            = flag[1][0];
    stim_blank          = flag[2][0];
    i_pilot_valid       = flag[3][0];
    i_pilot_fail        = flag[4][0];
    i_pilot_seg         = SEG_IDX_W'(flag[5]);
    i_pilot_epoch       = EPOCH_W'(flag[6]);
    i_cfg.corr_thr      = 8'(value[0]);
    i_cfg.prbs_len      = 5'(value[1]);
    i_cfg.prbs_taps     = PRBS_MAX_LEN'(value[2]);
    i_cfg.prbs_seed_x   = PRBS_MAX_LEN'(value[3]);
    i_cfg.prbs_seed_y   = PRBS_MAX_LEN'(value[4]);
    i_cfg.lof_pilot_run = 8'(value[5]);
`ifdef ORM_TB_IN_FRONT
    begin
      int in_value[IN_VALUES];
      for (int k = 0; k < IN_VALUES; k++) begin
        tb_read_int(test_name, stim_fd, "stim.txt", in_value[k]);
      end
      i_cfg.pwr_window_log2 = 4'(in_value[0]);
      i_cfg.los_thr         = 16'(in_value[1]);
      i_cfg.los_hyst        = 16'(in_value[2]);
      i_cfg.blank_thr       = 16'(in_value[3]);
      i_cfg.blank_run       = 8'(in_value[4]);
    end
`endif
    read_vec(stim_fd, "stim.txt", vec);
    stim_x = vec;
    read_vec(stim_fd, "stim.txt", vec);
    stim_y = vec;
  endtask

  // ===========================================================================
  // Output check
  // ===========================================================================

  string where;

  task automatic check_value(input string field, input int expected, input int seen);
    tb_check_int(test_name, where, field, expected, seen);
  endtask

  task automatic check_line(input int line);
    int          valid;
    orm_tag_t    want_tag;
    int          event_value[EVENT_VALUES];
    orm_rx_vec_t want_x;
    orm_rx_vec_t want_y;

    tb_read_int(test_name, expect_fd, "expect.txt", valid);
    tb_read_tag(test_name, expect_fd, "expect.txt", want_tag);
    for (int k = 0; k < EVENT_VALUES; k++) begin
      tb_read_int(test_name, expect_fd, "expect.txt", event_value[k]);
    end
    read_vec(expect_fd, "expect.txt", want_x);
    read_vec(expect_fd, "expect.txt", want_y);
    position = (valid == 0) ? "no beat" : want_tag.pre ? $sformatf(
        "preamble beat %0d", want_tag.beat) : $sformatf(
        "segment %0d beat %0d", want_tag.seg, want_tag.beat);
    where = $sformatf("clock %0d (output beat %0d, superframe start %0d, %s)", line, out_beats,
                      sf_starts, position);

    // controls on every clock
    if ($isunknown(
            {o_valid, o_sf_start, o_sync_state, o_corr_valid, o_ev_relock, o_ev_missed, o_ev_lof,
             o_stream_end}
        )) begin
      tb_fail(test_name, $sformatf("unknown control output at clock %0d", line));
    end
    check_value("o_valid", valid, int'(o_valid));
    check_value("o_sf_start", event_value[0], int'(o_sf_start));
    check_value("o_sync_state", event_value[1], int'(o_sync_state));
    check_value("o_corr_valid", event_value[2], int'(o_corr_valid));
    check_value("o_ev_relock", event_value[5], int'(o_ev_relock));
    check_value("o_ev_missed", event_value[6], int'(o_ev_missed));
    check_value("o_ev_lof", event_value[7], int'(o_ev_lof));
    check_value("o_stream_end", event_value[8], int'(o_stream_end));
    if (event_value[2] != 0 && o_corr_valid) begin
      if ($isunknown({o_corr_re, o_corr_im})) begin
        tb_fail(test_name, $sformatf("unknown correlation at clock %0d", line));
      end
      check_value("o_corr_re", event_value[3], int'(o_corr_re));
      check_value("o_corr_im", event_value[4], int'(o_corr_im));
    end

    // beat content
    if (valid != 0 && o_valid) begin
      if ($isunknown({o_tag, o_x, o_y})) begin
        tb_fail(test_name, $sformatf("unknown tag or samples at clock %0d", line));
      end
      tb_check_tag(test_name, where, want_tag, o_tag);
      for (int k = 0; k < SMP_PER_CLK; k++) begin
        if (o_x[k] !== want_x[k] || o_y[k] !== want_y[k]) begin
          tb_mismatch(test_name, where, $sformatf("sample %0d (re, im) X and Y", k),
                      $sformatf("(%0d, %0d) (%0d, %0d)", want_x[k].re, want_x[k].im,
                                want_y[k].re, want_y[k].im),
                      $sformatf("(%0d, %0d) (%0d, %0d)", o_x[k].re, o_x[k].im, o_y[k].re,
                                o_y[k].im));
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
      tb_fail(test_name, $sformatf("watchdog, stopped at clock %0d of %0d", cycle, num_lines));
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    cycle         = 0;
    out_beats     = 0;
    sf_starts     = 0;
    done          = 1'b0;
    num_lines     = 0;
    i_rst_n       = 1'b0;
    stim_valid    = 1'b0;
    stim_los      = 1'b0;
    stim_blank    = 1'b0;
    i_pilot_valid = 1'b0;
    i_pilot_fail  = 1'b0;
    i_pilot_seg   = '0;
    i_pilot_epoch = '0;
    stim_x        = '0;
    stim_y        = '0;

    // fields that no unit of the bench uses carry noise
    for (int index = 0; index < $bits(orm_cfg_t); index++) begin
      i_cfg[index] = 1'($urandom_range(1));
    end

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "tb_orm_frm";
    end
    if (!$value$plusargs("dir=%s", test_dir)) begin
      tb_fail(test_name, "no +dir= given");
    end
    begin
      int meta_fd;
      int lines;
      tb_open(test_name, test_dir, "meta.txt", meta_fd);
      tb_read_int(test_name, meta_fd, "meta.txt", meta_sym_per_clk);
      tb_read_int(test_name, meta_fd, "meta.txt", lines);
      $fclose(meta_fd);
      num_lines = lines;
    end
    if (meta_sym_per_clk != SYM_PER_CLK) begin
      tb_fail(test_name, $sformatf("files are for SYM_PER_CLK = %0d", meta_sym_per_clk));
    end
    tb_open(test_name, test_dir, "stim.txt", stim_fd);
    tb_open(test_name, test_dir, "expect.txt", expect_fd);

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
    tb_check_mismatches(test_name);
    if (out_beats == 0 || sf_starts == 0) begin
      tb_fail(test_name, "no output beat or superframe start was expected");
    end
    $display("%0d clocks, %0d output beats, %0d superframe starts checked", num_lines, out_beats,
             sf_starts);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
