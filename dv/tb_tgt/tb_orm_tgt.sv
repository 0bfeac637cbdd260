// =============================================================================
// tb_orm_tgt.sv : orm_tgt target sets against the model, every clock
// =============================================================================

module tb_orm_tgt;
  import orm_pkg::*;
  import orm_tb_common_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int BANKS      = 2;
  localparam int RESET_HOLD = 8;
  localparam int MAX_TABLE  = 256;
  localparam int MAX_EVENTS = 64;

  // Stimulus starts once the scales computed after reset have settled
  localparam int SETTLE   = 16;
  localparam int WATCHDOG = 1 << 20;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                     i_clk;
  logic                     i_rst_n;
  orm_cfg_t                 i_cfg;
  logic                     i_valid;
  orm_tag_t                 i_tag;
  logic                     i_rot_valid;
  orm_tag_t                 i_rot_tag;
  orm_sym_vec_t             i_rot_x;
  orm_sym_vec_t             i_rot_y;
  logic                     i_acq_good;
  orm_tgt_set_t [BANKS-1:0] o_tgt_bank;
  orm_tap_pkg::orm_trk_tgt_t [BANKS-1:0] o_trk_bank;
  logic                     o_ev_fail;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  orm_tgt dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (i_cfg),
      .i_valid    (i_valid),
      .i_tag      (i_tag),
      .i_rot_valid(i_rot_valid),
      .i_rot_tag  (i_rot_tag),
      .i_rot_x    (i_rot_x),
      .i_rot_y    (i_rot_y),
      .i_acq_good (i_acq_good),
      .o_tgt_bank (o_tgt_bank),
      .o_trk_bank (o_trk_bank),
      .o_ev_fail  (o_ev_fail)
  );

  // ===========================================================================
  // Files
  // ===========================================================================

  string test_name;
  string test_dir;
  int    stim_fd;
  int    expect_fd;
  int    track_fd;
  int    rot_fd;
  int    meta_sym_per_clk;
  int    num_lines;
  int    num_configs;
  int    num_sets;
  int    has_rot;
  int    num_fails;
  int    num_floats;
  int    tap_tol_milli;
  int    solve_max;
  int    max_errors;

  // The read tasks check the range of every value, so the loaders below use
  // only the low bits of what they read.
  /* verilator lint_off UNUSEDSIGNAL */

  // ===========================================================================
  // Configuration and set tables
  // ===========================================================================

  typedef struct packed {
    logic                                               ls_mode;
    logic                                               three_tap;
    logic signed [NUM_DIM-1:0][TGT_TAPS-1:0][TGT_W-1:0] h;
    logic [NUM_DIM-1:0][NVAR_W-1:0]                     nvar;
    logic [7:0]                                         bm_gain;
    logic                                               train_three_tap;
    logic signed [TGT_TAPS-1:0][TGT_W-1:0]              train_h;
  } config_t;

  typedef struct packed {
    logic                                               three_tap;
    logic signed [NUM_DIM-1:0][TGT_TAPS-1:0][TGT_W-1:0] h;
  } taps_t;

  config_t config_table[MAX_TABLE];
  taps_t   set_table   [MAX_TABLE];

  // unsolvable fits by closing line, fitted loads by showing line
  int      fail_line   [MAX_EVENTS];
  int      float_line  [MAX_EVENTS];
  int      float_bank  [MAX_EVENTS];
  real     float_h     [MAX_EVENTS][NUM_DIM][TGT_TAPS];

  task automatic read_tables();
    int fd;
    int value;
    tb_open(test_name, test_dir, "configs.txt", fd);
    for (int index = 0; index < num_configs; index++) begin
      tb_read_unsigned(test_name, fd, "configs.txt", 1, value);
      config_table[index].ls_mode = value[0];
      tb_read_unsigned(test_name, fd, "configs.txt", 1, value);
      config_table[index].three_tap = value[0];
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        for (int k = 0; k < TGT_TAPS; k++) begin
          tb_read_signed(test_name, fd, "configs.txt", TGT_W, value);
          config_table[index].h[dim][k] = TGT_W'(value);
        end
      end
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        tb_read_unsigned(test_name, fd, "configs.txt", NVAR_W, value);
        config_table[index].nvar[dim] = NVAR_W'(value);
      end
      tb_read_unsigned(test_name, fd, "configs.txt", 8, value);
      config_table[index].bm_gain = 8'(value);
      tb_read_unsigned(test_name, fd, "configs.txt", 1, value);
      config_table[index].train_three_tap = value[0];
      for (int k = 0; k < TGT_TAPS; k++) begin
        tb_read_signed(test_name, fd, "configs.txt", TGT_W, value);
        config_table[index].train_h[k] = TGT_W'(value);
      end
    end
    $fclose(fd);

    tb_open(test_name, test_dir, "sets.txt", fd);
    for (int index = 0; index < num_sets; index++) begin
      tb_read_unsigned(test_name, fd, "sets.txt", 1, value);
      set_table[index].three_tap = value[0];
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        for (int k = 0; k < TGT_TAPS; k++) begin
          tb_read_signed(test_name, fd, "sets.txt", TGT_W, value);
          set_table[index].h[dim][k] = TGT_W'(value);
        end
      end
    end
    $fclose(fd);

    if (has_rot == 0) begin
      return;
    end
    tb_open(test_name, test_dir, "fails.txt", fd);
    for (int index = 0; index < num_fails; index++) begin
      tb_read_int(test_name, fd, "fails.txt", fail_line[index]);
    end
    $fclose(fd);
    tb_open(test_name, test_dir, "floats.txt", fd);
    for (int index = 0; index < num_floats; index++) begin
      tb_read_int(test_name, fd, "floats.txt", float_line[index]);
      tb_read_int(test_name, fd, "floats.txt", float_bank[index]);
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        for (int k = 0; k < TGT_TAPS; k++) begin
          if ($fscanf(fd, "%f", float_h[index][dim][k]) != 1) begin
            tb_fail(test_name, "floats.txt ends early");
          end
        end
      end
    end
    $fclose(fd);
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  logic [$bits(orm_cfg_t)-1:0] cfg_noise;

  task automatic apply_config(input int index);
    config_t settings;
    if (index < 0 || index >= num_configs) begin
      tb_fail(test_name, $sformatf("configuration %0d out of range", index));
    end
    settings              = config_table[index];
    i_cfg                 = orm_cfg_t'(cfg_noise);
    i_cfg.tgt_ls_mode     = settings.ls_mode;
    i_cfg.tgt_three_tap   = settings.three_tap;
    i_cfg.tgt_h           = settings.h;
    i_cfg.tgt_nvar        = settings.nvar;
    i_cfg.bm_gain         = settings.bm_gain;
    i_cfg.train_three_tap = settings.train_three_tap;
    i_cfg.train_h         = settings.train_h;
  endtask

  task automatic drive_line();
    int value;
    orm_tag_t tag;
    tb_read_unsigned(test_name, stim_fd, "stim.txt", 1, value);
    i_valid = value[0];
    tb_read_tag(test_name, stim_fd, "stim.txt", tag);
    i_tag = tag;
    tb_read_int(test_name, stim_fd, "stim.txt", value);
    apply_config(value);
    tb_read_unsigned(test_name, stim_fd, "stim.txt", 1, value);
    i_acq_good = value[0];
  endtask

  // Without a rotated stream the link E inputs carry noise. The noise never
  // has tag.pre set, because a fit opened by noise is not bound to the loads
  // of link D.
  task automatic drive_rotated();
    i_rot_valid     = 1'($urandom_range(1));
    i_rot_tag       = orm_tag_t'({$urandom(), $urandom()});
    i_rot_tag.pre   = 1'b0;
    for (int m = 0; m < SYM_PER_CLK; m++) begin
      i_rot_x[m] = orm_sym_t'($urandom());
      i_rot_y[m] = orm_sym_t'($urandom());
    end
  endtask

  task automatic read_symbol(output orm_sym_t symbol);
    int value;
    tb_read_signed(test_name, rot_fd, "rot.txt", SYM_W, value);
    symbol.re = SYM_W'(value);
    tb_read_signed(test_name, rot_fd, "rot.txt", SYM_W, value);
    symbol.im = SYM_W'(value);
  endtask

  task automatic drive_rotated_line();
    int value;
    orm_tag_t tag;
    tb_read_unsigned(test_name, rot_fd, "rot.txt", 1, value);
    i_rot_valid = value[0];
    tb_read_tag(test_name, rot_fd, "rot.txt", tag);
    i_rot_tag = tag;
    for (int m = 0; m < SYM_PER_CLK; m++) begin
      read_symbol(i_rot_x[m]);
    end
    for (int m = 0; m < SYM_PER_CLK; m++) begin
      read_symbol(i_rot_y[m]);
    end
  endtask

  task automatic drive_rotated_idle();
    i_rot_valid = 1'b0;
    i_rot_tag   = orm_tag_t'({$urandom(), $urandom()});
    for (int m = 0; m < SYM_PER_CLK; m++) begin
      i_rot_x[m] = orm_sym_t'($urandom());
      i_rot_y[m] = orm_sym_t'($urandom());
    end
  endtask

  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Checks
  // ===========================================================================

  int   edge_count;
  int   first_edge;
  int   lines_checked;
  logic in_reset;
  int   fails_seen;
  int   floats_checked;

  // A fitted set must also lie within the tolerance of the float fit
  task automatic check_float(input int line);
    int  bank;
    real tolerance;
    real difference;
    tolerance = real'(tap_tol_milli) / 1000.0;
    while (floats_checked < num_floats && float_line[floats_checked] == line) begin
      bank = float_bank[floats_checked];
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        for (int k = 0; k < TGT_TAPS; k++) begin
          difference = real'($signed(o_tgt_bank[bank].dim[dim].h[k]))
                       - float_h[floats_checked][dim][k];
          if (difference > tolerance || difference < -tolerance) begin
            tb_mismatch_text(test_name, "float fit", $sformatf(
                             "line %0d bank %0d h[%0d][%0d] = %0d, float fit %f", line, bank, dim,
                             k, $signed(o_tgt_bank[bank].dim[dim].h[k]),
                             float_h[floats_checked][dim][k]));
          end
        end
      end
      floats_checked++;
    end
  endtask

  // The pulse of the fit closed on line c shows from line c + 1 to c + 1 + LS_SOLVE_MAX
  task automatic check_fail_pulse(input int line);
    if (has_rot == 0 || o_ev_fail !== 1'b1) begin
      return;
    end
    if (fails_seen >= num_fails) begin
      tb_fail(test_name, $sformatf("o_ev_fail at line %0d, but no unsolvable fit is open", line));
    end
    if (line <= fail_line[fails_seen] || line > fail_line[fails_seen] + 1 + solve_max) begin
      tb_fail(test_name, $sformatf("o_ev_fail at line %0d, expected for the fit closed on line %0d",
                                   line, fail_line[fails_seen]));
    end
    fails_seen++;
  endtask

  task automatic check_line(input int line);
    int set_index;
    int value;
    for (int bank = 0; bank < BANKS; bank++) begin
      tb_read_int(test_name, expect_fd, "expect.txt", set_index);
      if (set_index < 0 || set_index >= num_sets) begin
        tb_fail(test_name, $sformatf("set %0d out of range in expect.txt", set_index));
      end
      if (o_tgt_bank[bank].three_tap !== set_table[set_index].three_tap) begin
        tb_mismatch_text(test_name, "three_tap", $sformatf(
                         "line %0d bank %0d three_tap expected %0d seen %0d", line, bank,
                         set_table[set_index].three_tap, o_tgt_bank[bank].three_tap));
      end
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        for (int k = 0; k < TGT_TAPS; k++) begin
          if (o_tgt_bank[bank].dim[dim].h[k] !== set_table[set_index].h[dim][k]) begin
            tb_mismatch_text(test_name, "h", $sformatf(
                             "line %0d bank %0d h[%0d][%0d] expected %0d seen %0d", line, bank,
                             dim, k, $signed(set_table[set_index].h[dim][k]),
                             $signed(o_tgt_bank[bank].dim[dim].h[k])));
          end
        end
      end
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        tb_read_int(test_name, expect_fd, "expect.txt", value);
        if (o_tgt_bank[bank].dim[dim].scale !== SCALE_W'(value)) begin
          tb_mismatch_text(test_name, "scale", $sformatf(
                           "line %0d bank %0d scale[%0d] expected %0d seen %0d", line, bank, dim,
                           value, o_tgt_bank[bank].dim[dim].scale));
        end
      end
    end
  endtask

  task automatic check_track(input int line);
    int checked;
    int value;
    tb_read_int(test_name, track_fd, "expect_trk.txt", checked);
    if (checked == 0) begin
      return;
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      tb_read_int(test_name, track_fd, "expect_trk.txt", value);
      if (o_trk_bank[bank].three_tap !== value[0]) begin
        tb_mismatch_text(test_name, "tracking three_tap", $sformatf(
                         "line %0d bank %0d tracking three_tap expected %0d seen %0d", line,
                         bank, value, o_trk_bank[bank].three_tap));
      end
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        for (int k = 0; k < TGT_TAPS; k++) begin
          tb_read_signed(test_name, track_fd, "expect_trk.txt", TGT_W, value);
          if (32'($signed(o_trk_bank[bank].c[dim][k])) != value) begin
            tb_mismatch_text(test_name, "c", $sformatf(
                             "line %0d bank %0d c[%0d][%0d] expected %0d seen %0d", line, bank,
                             dim, k, value, $signed(o_trk_bank[bank].c[dim][k])));
          end
        end
      end
    end
  endtask

  // Link F on the clock that samples line n must show the sets that the
  // model gives for line n.
  initial begin : monitor
    forever begin
      @(posedge i_clk);
      edge_count++;
      if (edge_count > WATCHDOG) begin
        tb_fail(test_name, "watchdog");
      end
      if (!in_reset && first_edge >= 0 && edge_count >= first_edge
          && lines_checked < num_lines) begin
        if ($isunknown(o_tgt_bank) || $isunknown(o_ev_fail) ||
            (lines_checked >= orm_tap_pkg::TRK_TGT_LAT && $isunknown(o_trk_bank))) begin
          tb_fail(test_name, $sformatf(
                  "unknown bits on o_tgt_bank, o_trk_bank or o_ev_fail at line %0d", lines_checked));
        end
        check_line(lines_checked);
        check_track(lines_checked);
        check_float(lines_checked);
        check_fail_pulse(lines_checked);
        lines_checked++;
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    in_reset      = 1'b1;
    edge_count    = 0;
    first_edge    = -1;
    lines_checked = 0;
    fails_seen     = 0;
    floats_checked = 0;
    i_rst_n       = 1'b0;
    i_valid       = 1'b0;
    i_tag         = '0;

    for (int index = 0; index < $bits(orm_cfg_t); index++) begin
      cfg_noise[index] = 1'($urandom_range(1));
    end
    i_cfg = orm_cfg_t'(cfg_noise);
    drive_rotated();

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "tb_orm_tgt";
    end
    if (!$value$plusargs("dir=%s", test_dir)) begin
      tb_fail(test_name, "no +dir= given");
    end
    if (!$value$plusargs("max_errors=%d", max_errors)) begin
      max_errors = 10;
    end
    tb_mismatch_limits(max_errors, max_errors);

    begin
      int meta_fd;
      tb_open(test_name, test_dir, "meta.txt", meta_fd);
      tb_read_int(test_name, meta_fd, "meta.txt", meta_sym_per_clk);
      tb_read_int(test_name, meta_fd, "meta.txt", num_lines);
      tb_read_int(test_name, meta_fd, "meta.txt", num_configs);
      tb_read_int(test_name, meta_fd, "meta.txt", num_sets);
      tb_read_int(test_name, meta_fd, "meta.txt", has_rot);
      tb_read_int(test_name, meta_fd, "meta.txt", num_fails);
      tb_read_int(test_name, meta_fd, "meta.txt", num_floats);
      tb_read_int(test_name, meta_fd, "meta.txt", tap_tol_milli);
      tb_read_int(test_name, meta_fd, "meta.txt", solve_max);
      $fclose(meta_fd);
    end
    if (meta_sym_per_clk != SYM_PER_CLK) begin
      tb_fail(test_name, $sformatf("files are for SYM_PER_CLK = %0d", meta_sym_per_clk));
    end
    if (num_configs > MAX_TABLE || num_sets > MAX_TABLE || num_lines == 0
        || num_fails > MAX_EVENTS || num_floats > MAX_EVENTS) begin
      tb_fail(test_name, "meta.txt out of range");
    end
    read_tables();
    tb_open(test_name, test_dir, "stim.txt", stim_fd);
    tb_open(test_name, test_dir, "expect.txt", expect_fd);
    tb_open(test_name, test_dir, "expect_trk.txt", track_fd);
    if (has_rot != 0) begin
      tb_open(test_name, test_dir, "rot.txt", rot_fd);
      drive_rotated_idle();
    end

    // The reset loads both sets from the first line's configuration
    drive_line();
    i_valid    = 1'b0;
    i_acq_good = 1'b0;
    repeat (RESET_HOLD) begin
      @(negedge i_clk);
      if (has_rot == 0) drive_rotated();
    end
    i_rst_n  = 1'b1;
    in_reset = 1'b0;
    repeat (SETTLE) begin
      @(negedge i_clk);
      if (has_rot == 0) drive_rotated();
    end
    if (o_ev_fail !== 1'b0 && has_rot != 0) begin
      tb_fail(test_name, "o_ev_fail before any fit");
    end

    // one stimulus line a clock, from the first line again
    first_edge = edge_count + 1;
    $fclose(stim_fd);
    tb_open(test_name, test_dir, "stim.txt", stim_fd);
    for (int line = 0; line < num_lines; line++) begin
      drive_line();
      if (has_rot != 0) begin
        drive_rotated_line();
      end else begin
        drive_rotated();
      end
      @(negedge i_clk);
    end
    i_valid = 1'b0;
    @(negedge i_clk);
    @(negedge i_clk);

    if (lines_checked != num_lines) begin
      tb_fail(test_name, $sformatf("%0d of %0d lines checked", lines_checked, num_lines));
    end
    tb_check_mismatches(test_name);
    if (fails_seen != num_fails || floats_checked != num_floats) begin
      tb_fail(test_name, $sformatf(
              "%0d of %0d unsolvable fits signalled, %0d of %0d fitted loads checked", fails_seen,
              num_fails, floats_checked, num_floats));
    end
    $display("%0d lines checked on both banks, %0d unsolvable fits, %0d fitted loads",
             lines_checked, fails_seen, floats_checked);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
