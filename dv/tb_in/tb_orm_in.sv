// =============================================================================
// tb_orm_in.sv : orm_in against the model, clock by clock
// =============================================================================

module tb_orm_in;
  import orm_pkg::*;
  import orm_tb_common_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int PWR_W          = 16;
  localparam int IN_LATENCY     = 6;
  localparam int RESET_HOLD     = 8;
  localparam int WATCHDOG_SLACK = 200;
  localparam int CFG_VALUES     = 5;
  localparam int OUT_FLAGS      = 7;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                    i_clk;
  logic                    i_rst_n;
  orm_cfg_t                i_cfg;
  logic                    i_rx_valid;
  orm_rx_vec_t             i_rx_x;
  orm_rx_vec_t             i_rx_y;
  logic                    o_valid;
  orm_rx_vec_t             o_x;
  orm_rx_vec_t             o_y;
  logic                    o_los;
  logic                    o_blank;
  logic                    o_los_event;
  logic                    o_blank_event;
  logic        [PWR_W-1:0] o_pwr_x;
  logic        [PWR_W-1:0] o_pwr_y;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  orm_in dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_rx_valid   (i_rx_valid),
      .i_rx_x       (i_rx_x),
      .i_rx_y       (i_rx_y),
      .o_valid      (o_valid),
      .o_x          (o_x),
      .o_y          (o_y),
      .o_los        (o_los),
      .o_blank      (o_blank),
      .o_los_event  (o_los_event),
      .o_blank_event(o_blank_event),
      .o_pwr_x      (o_pwr_x),
      .o_pwr_y      (o_pwr_y)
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
  int    expect_lines;
  int    cycle;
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
    int value[CFG_VALUES+1];
    orm_rx_vec_t vec;
    for (int k = 0; k <= CFG_VALUES; k++) begin
      tb_read_int(test_name, stim_fd, "stim.txt", value[k]);
    end
    i_rx_valid            = value[0][0];
    i_cfg.pwr_window_log2 = 4'(value[1]);
    i_cfg.los_thr         = 16'(value[2]);
    i_cfg.los_hyst        = 16'(value[3]);
    i_cfg.blank_thr       = 16'(value[4]);
    i_cfg.blank_run       = 8'(value[5]);
    read_vec(stim_fd, "stim.txt", vec);
    i_rx_x = vec;
    read_vec(stim_fd, "stim.txt", vec);
    i_rx_y = vec;
  endtask

  // ===========================================================================
  // Output check
  // ===========================================================================

  // The mean power has no beat to travel with, so its latency from the input
  // is measured at the first window mean that is not zero and must then hold.
  int pwr_in_x[$];
  int pwr_in_y[$];
  int pwr_first;
  int pwr_latency;

  int out_beats;

  task automatic report(input int line, input string field, input string expected,
                        input string seen);
    tb_mismatch(test_name, $sformatf("clock %0d (output beat %0d)", line, out_beats), field,
                expected, seen);
  endtask

  task automatic check_bit(input int line, input string field, input int expected,
                           input logic seen);
    if (seen !== expected[0]) begin
      report(line, field, $sformatf("%0d", expected), $sformatf("%b", seen));
    end
  endtask

  task automatic check_power(input int line);
    int want_x;
    int want_y;
    if (pwr_latency < 0) begin
      if (o_pwr_x == '0 && o_pwr_y == '0) begin
        return;
      end
      pwr_latency = line - pwr_first;
      $display("mean power follows the input by %0d clocks", pwr_latency);
      if (pwr_first < 0 || pwr_latency < 1 || pwr_latency > IN_LATENCY) begin
        report(line, "first mean power", $sformatf("after input line %0d", pwr_first), $sformatf(
               "%0d/%0d", o_pwr_x, o_pwr_y));
        pwr_latency = IN_LATENCY;
      end
    end
    want_x = (line >= pwr_latency) ? pwr_in_x[line-pwr_latency] : 0;
    want_y = (line >= pwr_latency) ? pwr_in_y[line-pwr_latency] : 0;
    if (o_pwr_x !== PWR_W'(want_x) || o_pwr_y !== PWR_W'(want_y)) begin
      report(line, "o_pwr_x/o_pwr_y", $sformatf("%0d/%0d", want_x, want_y), $sformatf(
             "%0d/%0d", o_pwr_x, o_pwr_y));
    end
  endtask

  task automatic check_line(input int line);
    int flag[OUT_FLAGS];
    orm_rx_vec_t want_x;
    orm_rx_vec_t want_y;
    for (int k = 0; k < OUT_FLAGS; k++) begin
      tb_read_int(test_name, expect_fd, "expect.txt", flag[k]);
    end
    read_vec(expect_fd, "expect.txt", want_x);
    read_vec(expect_fd, "expect.txt", want_y);
    pwr_in_x.push_back(flag[5]);
    pwr_in_y.push_back(flag[6]);
    if (pwr_first < 0 && (flag[5] != 0 || flag[6] != 0)) begin
      pwr_first = line;
    end

    if ($isunknown({o_valid, o_los, o_blank, o_los_event, o_blank_event, o_pwr_x, o_pwr_y})) begin
      tb_fail(test_name, $sformatf("unknown output bits at clock %0d", line));
    end
    check_bit(line, "o_valid", flag[0], o_valid);
    check_bit(line, "o_los", flag[1], o_los);
    check_bit(line, "o_blank", flag[2], o_blank);
    check_bit(line, "o_los_event", flag[3], o_los_event);
    check_bit(line, "o_blank_event", flag[4], o_blank_event);
    check_power(line);
    if (flag[0] != 0) begin
      for (int k = 0; k < SMP_PER_CLK; k++) begin
        if (o_x[k] !== want_x[k] || o_y[k] !== want_y[k]) begin
          report(line, $sformatf("sample %0d (re, im) X and Y", k), $sformatf(
                 "(%0d, %0d) (%0d, %0d)", want_x[k].re, want_x[k].im, want_y[k].re, want_y[k].im),
                 $sformatf("(%0d, %0d) (%0d, %0d)", o_x[k].re, o_x[k].im, o_y[k].re, o_y[k].im));
        end
      end
      out_beats++;
    end
  endtask

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  initial begin : watchdog
    wait (num_lines > 0);
    repeat (RESET_HOLD + expect_lines + WATCHDOG_SLACK) @(posedge i_clk);
    if (!done) begin
      tb_fail(test_name, $sformatf("watchdog, stopped at clock %0d of %0d", cycle, expect_lines));
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    out_beats   = 0;
    pwr_first   = -1;
    pwr_latency = -1;
    cycle       = 0;
    done        = 1'b0;
    num_lines   = 0;
    i_rst_n     = 1'b0;
    i_rx_valid  = 1'b0;
    i_rx_x      = '0;
    i_rx_y      = '0;

    // fields that orm_in does not use carry noise
    for (int index = 0; index < $bits(orm_cfg_t); index++) begin
      i_cfg[index] = 1'($urandom_range(1));
    end

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "tb_orm_in";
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
      tb_read_int(test_name, meta_fd, "meta.txt", expect_lines);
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
    for (cycle = 0; cycle < expect_lines; cycle++) begin
      if (cycle < num_lines) begin
        drive_line();
      end else begin
        i_rx_valid = 1'b0;
      end
      @(posedge i_clk);
      check_line(cycle);
      @(negedge i_clk);
    end

    done = 1'b1;
    tb_check_mismatches(test_name);
    if (out_beats == 0) begin
      tb_fail(test_name, "no output beat was expected");
    end
    $display("%0d clocks, %0d output beats checked", expect_lines, out_beats);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
