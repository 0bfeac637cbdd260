// =============================================================================
// tb_orm_cpr.sv : orm_cpr against the carrier phase model
// =============================================================================

module tb_orm_cpr;
  import orm_pkg::*;
  import orm_tb_common_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int WEIGHTS    = 5;
  localparam int SPAN_MAX   = 4;
  localparam int EST_MARGIN = 50;
  localparam int DELAY      = (SPAN_MAX + 1) * SEG_BEATS + PRE_BEATS + EST_MARGIN;
  localparam int IDLE_END   = 256;
  localparam int OUT_LAT    = 22;
  localparam int DRIFT_LAT  = 3;
  localparam int RPT_LAT    = 4;
  localparam int RPT_PHASES = 2;
  localparam int PRE_LAT     = 4;
  localparam int PILOT_ERR_W = 3;
  localparam int NRG_W       = 36;
  localparam int DRIFT_W    = 16;
  localparam int MSE_W      = 16;
  localparam int OUTLIER_W  = PHASE_W - 2;
  localparam int THR_W      = 16;
  localparam int WEIGHT_W   = 8;
  localparam int RESET_HOLD = 8;
  localparam int MAX_TABLE  = 64;
  localparam int MAX_DRAINS = 16;

  typedef logic [NRG_W-1:0] energy_t;

  // The drain start is not tied to a clock, so the first virtual beat may
  // come up to DRAIN_SLACK clocks after the first clock on which more than
  // IDLE_END clocks have passed without a beat. Later drained beats follow
  // one a clock.
  localparam int DRAIN_SLACK    = 3;
  localparam int WATCHDOG_SLACK = DELAY + OUT_LAT + IDLE_END + 200;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                                       i_clk;
  logic                                       i_rst_n;
  orm_cfg_t                                   i_cfg;
  logic                                       i_valid;
  logic                                       i_stream_end;
  orm_tag_t                                   i_tag;
  orm_sym_vec_t                               i_x;
  orm_sym_vec_t                               i_y;
  orm_tgt_set_t [           1:0]              i_tgt_bank;
  logic                                       o_valid;
  orm_tag_t                                   o_tag;
  orm_sym_vec_t                               o_x;
  orm_sym_vec_t                               o_y;
  orm_phase_vec_t                             o_phase;
  logic                                       o_rpt_valid;
  logic         [ SEG_IDX_W-1:0]              o_rpt_seg;
  logic         [   EPOCH_W-1:0]              o_rpt_epoch;
  logic                                       o_rpt_good;
  logic                                       o_drift_valid;
  logic signed  [   DRIFT_W-1:0]              o_drift;
  logic         [ SEG_IDX_W-1:0]              o_drift_seg;
  logic         [   EPOCH_W-1:0]              o_drift_epoch;
  logic                                       o_drift_good;
  logic                                       o_slip;
  logic                                       o_pilot_valid;
  logic                                       o_pilot_fail;
  logic         [     MSE_W-1:0]              o_pilot_mse;
  logic         [RPT_PHASES-1:0][PHASE_W-1:0] o_rpt_phase;
  logic         [PILOT_ERR_W-1:0]             o_pilot_err;
  logic                                       o_track_valid;
  logic signed  [   PHASE_W-1:0]              o_track_err;
  energy_t [   NUM_POL-1:0]              o_err_energy;
  energy_t [   NUM_POL-1:0]              o_ref_energy;
  logic                                       o_pre_valid;
  energy_t [   NUM_POL-1:0]              o_pre_err_energy;
  energy_t [   NUM_POL-1:0]              o_pre_ref_energy;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  orm_cpr dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_valid      (i_valid),
      .i_tag        (i_tag),
      .i_x          (i_x),
      .i_y          (i_y),
      .i_stream_end (i_stream_end),
      .i_tgt_bank   (i_tgt_bank),
      .o_valid      (o_valid),
      .o_tag        (o_tag),
      .o_x          (o_x),
      .o_y          (o_y),
      .o_phase      (o_phase),
      .o_rpt_valid  (o_rpt_valid),
      .o_rpt_seg    (o_rpt_seg),
      .o_rpt_epoch  (o_rpt_epoch),
      .o_rpt_good   (o_rpt_good),
      .o_drift_valid(o_drift_valid),
      .o_drift      (o_drift),
      .o_drift_seg  (o_drift_seg),
      .o_drift_epoch(o_drift_epoch),
      .o_drift_good (o_drift_good),
      .o_slip       (o_slip),
      .o_pilot_valid(o_pilot_valid),
      .o_pilot_fail (o_pilot_fail),
      .o_pilot_mse  (o_pilot_mse),
      .o_rpt_phase  (o_rpt_phase),
      .o_pilot_err     (o_pilot_err),
      .o_track_valid   (o_track_valid),
      .o_track_err     (o_track_err),
      .o_err_energy    (o_err_energy),
      .o_ref_energy    (o_ref_energy),
      .o_pre_valid     (o_pre_valid),
      .o_pre_err_energy(o_pre_err_energy),
      .o_pre_ref_energy(o_pre_ref_energy)
  );

  // ===========================================================================
  // Files
  // ===========================================================================

  string test_name;
  string test_dir;
  int    stim_fd;
  int    beats_fd;
  int    phase_fd;
  int    drift_fd;
  int    rpt_fd;
  int    pre_fd;

  int    meta_sym_per_clk;
  int    meta_delay;
  int    num_lines;
  int    num_beats;
  int    num_drifts;
  int    num_reports;
  int    num_settings;
  int    num_targets;
  int    reset_line;
  int    reset_hold;
  int    max_errors;
  int    beats_seen;
  int    drifts_seen;
  int    reports_seen;
  int    num_pre;
  int    pre_seen;

  task automatic mismatch(input string what);
    tb_mismatch_text(test_name, "", what);
  endtask

  // The read tasks check the range of every value, so the loaders below use
  // only the low bits of what they read.
  /* verilator lint_off UNUSEDSIGNAL */

  task automatic read_symbols(input int fd, input string what, output orm_sym_vec_t symbols);
    int value;
    for (int m = 0; m < SYM_PER_CLK; m++) begin
      tb_read_signed(test_name, fd, what, SYM_W, value);
      symbols[m].re = SYM_W'(value);
      tb_read_signed(test_name, fd, what, SYM_W, value);
      symbols[m].im = SYM_W'(value);
    end
  endtask

  // ===========================================================================
  // Settings and target tables
  // ===========================================================================

  typedef struct packed {
    logic [2:0]                       span;
    logic [WEIGHTS-1:0][WEIGHT_W-1:0] weight;
    logic [OUTLIER_W-1:0]             outlier_thr;
    logic [THR_W-1:0]                 energy_thr;
    logic [THR_W-1:0]                 pilot_err_thr;
    logic [WEIGHT_W-1:0]              mid_weight;
    logic [OUTLIER_W-1:0]             phase_thr;
  } settings_t;

  settings_t    settings_table[MAX_TABLE];
  orm_tgt_set_t target_table  [MAX_TABLE];

  task automatic read_tables();
    int fd;
    int value;
    tb_open(test_name, test_dir, "settings.txt", fd);
    for (int index = 0; index < num_settings; index++) begin
      tb_read_unsigned(test_name, fd, "settings.txt", 3, value);
      settings_table[index].span = 3'(value);
      for (int w = 0; w < WEIGHTS; w++) begin
        tb_read_unsigned(test_name, fd, "settings.txt", WEIGHT_W, value);
        settings_table[index].weight[w] = WEIGHT_W'(value);
      end
      tb_read_unsigned(test_name, fd, "settings.txt", OUTLIER_W, value);
      settings_table[index].outlier_thr = OUTLIER_W'(value);
      tb_read_unsigned(test_name, fd, "settings.txt", THR_W, value);
      settings_table[index].energy_thr = THR_W'(value);
      tb_read_unsigned(test_name, fd, "settings.txt", THR_W, value);
      settings_table[index].pilot_err_thr = THR_W'(value);
      tb_read_unsigned(test_name, fd, "settings.txt", WEIGHT_W, value);
      settings_table[index].mid_weight = WEIGHT_W'(value);
      tb_read_unsigned(test_name, fd, "settings.txt", OUTLIER_W, value);
      settings_table[index].phase_thr = OUTLIER_W'(value);
    end
    $fclose(fd);

    tb_open(test_name, test_dir, "targets.txt", fd);
    for (int index = 0; index < num_targets; index++) begin
      tb_read_unsigned(test_name, fd, "targets.txt", 1, value);
      target_table[index].three_tap = value[0];
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        for (int k = 0; k < TGT_TAPS; k++) begin
          tb_read_signed(test_name, fd, "targets.txt", TGT_W, value);
          target_table[index].dim[dim].h[k] = TGT_W'(value);
        end
      end
      for (int dim = 0; dim < NUM_DIM; dim++) begin
        tb_read_unsigned(test_name, fd, "targets.txt", SCALE_W, value);
        target_table[index].dim[dim].scale = SCALE_W'(value);
      end
    end
    $fclose(fd);
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  logic [$bits(orm_cfg_t)-1:0] cfg_noise;

  task automatic apply_settings(input int index);
    settings_t settings;
    if (index < 0 || index >= num_settings) begin
      tb_fail(test_name, $sformatf("settings set %0d out of range", index));
    end
    settings              = settings_table[index];
    i_cfg                 = orm_cfg_t'(cfg_noise);
    i_cfg.cpr_span        = settings.span;
    i_cfg.cpr_outlier_thr = settings.outlier_thr;
    i_cfg.cpr_energy_thr  = settings.energy_thr;
    i_cfg.pilot_err_thr   = settings.pilot_err_thr;
    i_cfg.cpr_mid_weight  = settings.mid_weight;
    i_cfg.pilot_phase_thr = settings.phase_thr;
    for (int w = 0; w < WEIGHTS; w++) begin
      i_cfg.cpr_weight[w] = settings.weight[w];
    end
  endtask

  task automatic apply_target(input int bank, input int index);
    if (index < 0 || index >= num_targets) begin
      tb_fail(test_name, $sformatf("target set %0d out of range", index));
    end
    i_tgt_bank[bank] = target_table[index];
  endtask

  task automatic drive_line();
    int value;
    orm_tag_t tag;
    orm_sym_vec_t symbols;
    tb_read_int(test_name, stim_fd, "stim.txt", value);
    // bit 1 of the valid field is the end mark of link D
    i_valid      = value[0];
    i_stream_end = value[1];
    tb_read_tag(test_name, stim_fd, "stim.txt", tag);
    i_tag = tag;
    tb_read_int(test_name, stim_fd, "stim.txt", value);
    apply_settings(value);
    for (int bank = 0; bank < 2; bank++) begin
      tb_read_int(test_name, stim_fd, "stim.txt", value);
      apply_target(bank, value);
    end
    read_symbols(stim_fd, "stim.txt", symbols);
    i_x = symbols;
    read_symbols(stim_fd, "stim.txt", symbols);
    i_y = symbols;
  endtask

  // ===========================================================================
  // Expected events
  // ===========================================================================

  typedef struct {
    int           drain;  // -1 when a real write reads the beat
    int           line;   // line of that write, nominal for a drain
    orm_tag_t     tag;
    orm_sym_vec_t x;
    orm_sym_vec_t y;
    orm_phase_vec_t phase;
  } beat_t;

  typedef struct {
    int                        line;
    logic [SEG_IDX_W-1:0]      seg;
    logic [EPOCH_W-1:0]        epoch;
    logic                      good;
    logic signed [DRIFT_W-1:0] drift;
  } drift_t;

  typedef struct {
    logic [SEG_IDX_W-1:0]               seg;
    logic [EPOCH_W-1:0]                 epoch;
    logic                               good;
    logic                               slip;
    logic                               fail;
    logic                               checked;
    logic [MSE_W-1:0]                   mse;
    logic [RPT_PHASES-1:0][PHASE_W-1:0] phase;
    logic [PILOT_ERR_W-1:0]             pilot_err;
    energy_t [NUM_POL-1:0]         err_energy;
    energy_t [NUM_POL-1:0]         ref_energy;
    logic                               track_valid;
    logic signed [PHASE_W-1:0]          track_err;
  } report_t;

  typedef struct {
    energy_t [NUM_POL-1:0] err_energy;
    energy_t [NUM_POL-1:0] ref_energy;
  } pre_report_t;

  pre_report_t next_pre;
  logic        pre_ready;
  int          preamble_end[$];

  beat_t   next_beat;
  drift_t  next_drift;
  report_t next_report;
  logic    beat_ready;
  logic    drift_ready;
  logic    report_ready;
  logic    first_valid;

  task automatic load_beat();
    int value;
    beat_ready = 1'b0;
    if (beats_seen >= num_beats) begin
      return;
    end
    tb_read_int(test_name, beats_fd, "expect_beats.txt", value);
    tb_read_int(test_name, beats_fd, "expect_beats.txt", next_beat.drain);
    tb_read_int(test_name, beats_fd, "expect_beats.txt", next_beat.line);
    if (value == 0) begin
      next_beat.drain = -1;
    end
    tb_read_tag(test_name, beats_fd, "expect_beats.txt", next_beat.tag);
    read_symbols(beats_fd, "expect_beats.txt", next_beat.x);
    read_symbols(beats_fd, "expect_beats.txt", next_beat.y);
    for (int m = 0; m < SYM_PER_CLK; m++) begin
      tb_read_unsigned(test_name, phase_fd, "expect_phase.txt", PHASE_W, value);
      next_beat.phase[m] = PHASE_W'(value);
    end
    beat_ready = 1'b1;
  endtask

  task automatic load_drift();
    int value;
    drift_ready = 1'b0;
    if (drifts_seen >= num_drifts) begin
      return;
    end
    tb_read_int(test_name, drift_fd, "expect_drift.txt", next_drift.line);
    tb_read_unsigned(test_name, drift_fd, "expect_drift.txt", SEG_IDX_W, value);
    next_drift.seg = SEG_IDX_W'(value);
    tb_read_unsigned(test_name, drift_fd, "expect_drift.txt", EPOCH_W, value);
    next_drift.epoch = EPOCH_W'(value);
    tb_read_unsigned(test_name, drift_fd, "expect_drift.txt", 1, value);
    next_drift.good = value[0];
    tb_read_signed(test_name, drift_fd, "expect_drift.txt", DRIFT_W, value);
    next_drift.drift = DRIFT_W'(value);
    drift_ready = 1'b1;
  endtask

  task automatic read_energy(input int fd, input string what, output energy_t value);
    if ($fscanf(fd, "%h", value) != 1) tb_fail(test_name, $sformatf("%s ends early", what));
  endtask

  task automatic load_pre();
    pre_ready = 1'b0;
    if (pre_seen >= num_pre) return;
    for (int pol = 0; pol < NUM_POL; pol++) read_energy(pre_fd, "expect_pre.txt",
                                                        next_pre.err_energy[pol]);
    for (int pol = 0; pol < NUM_POL; pol++) read_energy(pre_fd, "expect_pre.txt",
                                                        next_pre.ref_energy[pol]);
    pre_ready = 1'b1;
  endtask

  task automatic load_report();
    int value;
    report_ready = 1'b0;
    if (reports_seen >= num_reports) begin
      return;
    end
    tb_read_unsigned(test_name, rpt_fd, "expect_rpt.txt", SEG_IDX_W, value);
    next_report.seg = SEG_IDX_W'(value);
    tb_read_unsigned(test_name, rpt_fd, "expect_rpt.txt", EPOCH_W, value);
    next_report.epoch = EPOCH_W'(value);
    tb_read_unsigned(test_name, rpt_fd, "expect_rpt.txt", 1, value);
    next_report.good = value[0];
    tb_read_unsigned(test_name, rpt_fd, "expect_rpt.txt", 1, value);
    next_report.slip = value[0];
    tb_read_unsigned(test_name, rpt_fd, "expect_rpt.txt", 1, value);
    next_report.fail = value[0];
    tb_read_unsigned(test_name, rpt_fd, "expect_rpt.txt", 1, value);
    next_report.checked = value[0];
    tb_read_unsigned(test_name, rpt_fd, "expect_rpt.txt", MSE_W, value);
    next_report.mse = MSE_W'(value);
    for (int index = 0; index < RPT_PHASES; index++) begin
      tb_read_unsigned(test_name, rpt_fd, "expect_rpt.txt", PHASE_W, value);
      next_report.phase[index] = PHASE_W'(value);
    end
    tb_read_unsigned(test_name, rpt_fd, "expect_rpt.txt", PILOT_ERR_W, value);
    next_report.pilot_err = PILOT_ERR_W'(value);
    for (int pol = 0; pol < NUM_POL; pol++) read_energy(rpt_fd, "expect_rpt.txt",
                                                        next_report.err_energy[pol]);
    for (int pol = 0; pol < NUM_POL; pol++) read_energy(rpt_fd, "expect_rpt.txt",
                                                        next_report.ref_energy[pol]);
    tb_read_unsigned(test_name, rpt_fd, "expect_rpt.txt", 1, value);
    next_report.track_valid = value[0];
    tb_read_signed(test_name, rpt_fd, "expect_rpt.txt", PHASE_W, value);
    next_report.track_err = PHASE_W'(value);
    report_ready = 1'b1;
  endtask

  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Checks
  // ===========================================================================

  int edge_count;
  int first_edge;
  int drain_base[MAX_DRAINS];
  int segment_end[$];
  logic in_reset;

  function automatic string tag_text(input orm_tag_t tag);
    return $sformatf(
        "pre %0d beat %0d seg %0d epoch %0d good %0d, tag %h",
        tag.pre,
        tag.beat,
        tag.seg,
        tag.epoch,
        tag.good,
        tag
    );
  endfunction

  // Edge on which the next beat must leave, or the latest edge for the
  // first beat of a drain whose start is not yet seen.
  function automatic int beat_due(input beat_t beat, output logic open);
    open = 1'b0;
    if (beat.drain < 0) begin
      return first_edge + beat.line + OUT_LAT;
    end
    if (drain_base[beat.drain] < 0) begin
      open = 1'b1;
      return first_edge + beat.line + OUT_LAT + DRAIN_SLACK;
    end
    return drain_base[beat.drain] + beat.line + OUT_LAT;
  endfunction

  task automatic check_beat();
    int due;
    logic open;
    string where;
    due   = beat_due(next_beat, open);
    where = $sformatf("beat %0d (%s)", beats_seen, tag_text(next_beat.tag));
    if (open) begin
      if (edge_count < due - DRAIN_SLACK) begin
        mismatch($sformatf(
                 "%s: drained %0d clocks before the earliest drain start",
                 where,
                 due - DRAIN_SLACK - edge_count
                 ));
      end
      drain_base[next_beat.drain] = edge_count - next_beat.line - OUT_LAT;
      $display("drain %0d: first virtual beat %0d clocks after the nominal clock",
               next_beat.drain, drain_base[next_beat.drain] - first_edge);
    end else if (edge_count != due) begin
      mismatch($sformatf(
               "%s: left at clock %0d, expected %0d (latency off by %0d)",
               where,
               edge_count - first_edge,
               due - first_edge,
               edge_count - due
               ));
    end
    tb_check_tag(test_name, where, next_beat.tag, o_tag);
    for (int m = 0; m < SYM_PER_CLK; m++) begin
      if (o_x[m] !== next_beat.x[m]) begin
        mismatch($sformatf(
                 "%s: x[%0d] expected (%0d, %0d) seen (%0d, %0d)",
                 where,
                 m,
                 $signed(
                     next_beat.x[m].re
                 ),
                 $signed(
                     next_beat.x[m].im
                 ),
                 $signed(
                     o_x[m].re
                 ),
                 $signed(
                     o_x[m].im
                 )
                 ));
      end
      if (o_y[m] !== next_beat.y[m]) begin
        mismatch($sformatf(
                 "%s: y[%0d] expected (%0d, %0d) seen (%0d, %0d)",
                 where,
                 m,
                 $signed(
                     next_beat.y[m].re
                 ),
                 $signed(
                     next_beat.y[m].im
                 ),
                 $signed(
                     o_y[m].re
                 ),
                 $signed(
                     o_y[m].im
                 )
                 ));
      end
      if (o_phase[m] !== next_beat.phase[m]) begin
        mismatch($sformatf(
                 "%s: phase[%0d] expected %0d seen %0d", where, m, next_beat.phase[m], o_phase[m]
                 ));
      end
    end
    if (o_tag.pre && o_tag.last && o_tag.matched && o_tag.good) begin
      preamble_end.push_back(edge_count);
    end
    if (!o_tag.pre && o_tag.last) begin
      segment_end.push_back(edge_count);
    end
    beats_seen++;
    load_beat();
  endtask

  task automatic check_drift();
    string where;
    where = $sformatf("drift %0d (segment %0d epoch %0d)", drifts_seen, next_drift.seg,
                      next_drift.epoch);
    if (edge_count != first_edge + next_drift.line + DRIFT_LAT) begin
      mismatch($sformatf(
               "%s: at clock %0d, expected %0d",
               where,
               edge_count - first_edge,
               next_drift.line + DRIFT_LAT
               ));
    end
    if (o_drift_seg !== next_drift.seg || o_drift_epoch !== next_drift.epoch
        || o_drift_good !== next_drift.good || o_drift !== next_drift.drift) begin
      mismatch($sformatf(
               "%s: seen segment %0d epoch %0d good %0d drift %0d, expected good %0d drift %0d",
               where,
               o_drift_seg,
               o_drift_epoch,
               o_drift_good,
               o_drift,
               next_drift.good,
               next_drift.drift
               ));
    end
    drifts_seen++;
    load_drift();
  endtask

  task automatic check_report();
    string where;
    int    due;
    where = $sformatf("report %0d (segment %0d epoch %0d)", reports_seen, next_report.seg,
                      next_report.epoch);
    if (segment_end.size() == 0) begin
      mismatch($sformatf("%s: before its segment's last beat left", where));
      due = edge_count;
    end else begin
      due = segment_end.pop_front() + RPT_LAT;
    end
    if (edge_count != due) begin
      mismatch($sformatf(
               "%s: at clock %0d, expected %0d", where, edge_count - first_edge, due - first_edge));
    end
    if (o_rpt_seg !== next_report.seg || o_rpt_epoch !== next_report.epoch
        || o_rpt_good !== next_report.good || o_pilot_valid !== next_report.checked) begin
      mismatch($sformatf(
               "%s: seen segment %0d epoch %0d good %0d pilot_valid %0d, expected good %0d %0d",
               where,
               o_rpt_seg,
               o_rpt_epoch,
               o_rpt_good,
               o_pilot_valid,
               next_report.good,
               next_report.checked
               ));
    end
    if (o_slip !== next_report.slip) begin
      mismatch($sformatf("%s: slip expected %0d seen %0d", where, next_report.slip, o_slip));
    end
    if (o_pilot_fail !== next_report.fail || o_pilot_mse !== next_report.mse) begin
      mismatch($sformatf(
               "%s: pilot fail/MSE expected %0d/%0d seen %0d/%0d",
               where,
               next_report.fail,
               next_report.mse,
               o_pilot_fail,
               o_pilot_mse
               ));
    end
    for (int index = 0; index < RPT_PHASES; index++) begin
      if (o_rpt_phase[index] !== next_report.phase[index]) begin
        mismatch($sformatf(
                 "%s: phase of symbol %0d expected %0d seen %0d",
                 where,
                 SEG_SYM - RPT_PHASES + index,
                 next_report.phase[index],
                 o_rpt_phase[index]
                 ));
      end
    end
    if (o_pilot_err !== next_report.pilot_err || o_err_energy !== next_report.err_energy
        || o_ref_energy !== next_report.ref_energy) begin
      mismatch($sformatf(
               "%s: pilot errors %0d, EZ %0h %0h, ER %0h %0h, expected %0d, %0h %0h, %0h %0h",
               where, o_pilot_err, o_err_energy[0], o_err_energy[1], o_ref_energy[0],
               o_ref_energy[1], next_report.pilot_err, next_report.err_energy[0],
               next_report.err_energy[1], next_report.ref_energy[0], next_report.ref_energy[1]));
    end
    if (o_track_valid !== next_report.track_valid || o_track_err !== next_report.track_err) begin
      mismatch($sformatf(
               "%s: phase test %0d track error %0d expected %0d %0d",
               where,
               o_track_valid,
               o_track_err,
               next_report.track_valid,
               next_report.track_err
               ));
    end
    reports_seen++;
    load_report();
  endtask

  // Preamble reports come PRE_LAT clocks after the last beat of a matched
  // preamble that leaves with tag.good set.
  task automatic check_pre();
    string where;
    int    due;
    where = $sformatf("preamble report %0d", pre_seen);
    if (preamble_end.size() == 0) begin
      mismatch($sformatf("%s: before its preamble's last beat left", where));
      due = edge_count;
    end else begin
      due = preamble_end.pop_front() + PRE_LAT;
    end
    if (edge_count != due) begin
      mismatch($sformatf(
               "%s: at clock %0d, expected %0d", where, edge_count - first_edge, due - first_edge));
    end
    if (o_pre_err_energy !== next_pre.err_energy || o_pre_ref_energy !== next_pre.ref_energy) begin
      mismatch($sformatf("%s: EZ %0h %0h, ER %0h %0h, expected %0h %0h, %0h %0h", where,
                         o_pre_err_energy[0], o_pre_err_energy[1], o_pre_ref_energy[0],
                         o_pre_ref_energy[1], next_pre.err_energy[0], next_pre.err_energy[1],
                         next_pre.ref_energy[0], next_pre.ref_energy[1]));
    end
    pre_seen++;
    load_pre();
  endtask

  initial begin : monitor
    logic open;
    int   due;
    forever begin
      @(posedge i_clk);
      if (in_reset) begin
        if ({o_valid, o_rpt_valid, o_drift_valid, o_pre_valid} !== 4'b0000 && edge_count > 1) begin
          tb_fail(test_name, "an output valid is high in reset");
        end
        edge_count++;
        continue;
      end
      edge_count++;
      if (first_edge >= 0 && edge_count > first_edge + num_lines + WATCHDOG_SLACK) begin
        tb_fail(test_name, $sformatf(
             "watchdog: %0d of %0d beats, %0d of %0d drifts, %0d of %0d reports",
             beats_seen,
             num_beats,
             drifts_seen,
             num_drifts,
             reports_seen,
             num_reports
             ));
      end
      if ($isunknown({o_valid, o_rpt_valid, o_drift_valid, o_pre_valid})) begin
        tb_fail(test_name,
                $sformatf("an output valid is unknown at clock %0d", edge_count - first_edge));
      end

      // A reset in the stimulus drops every report still due, and every
      // output is low from the clock after the reset is first sampled.
      if (reset_line >= 0 && edge_count == first_edge + reset_line + 1) begin
        segment_end.delete();
        preamble_end.delete();
      end
      if (reset_line >= 0 && edge_count > first_edge + reset_line
          && edge_count <= first_edge + reset_line + reset_hold) begin
        if ({o_valid, o_rpt_valid, o_drift_valid, o_pre_valid} !== 4'b0000) begin
          tb_fail(test_name, $sformatf(
               "an output valid is high in the reset at clock %0d", edge_count - first_edge));
        end
        continue;
      end

      // link E
      if (o_valid) begin
        if (!beat_ready) begin
          tb_fail(test_name, $sformatf(
               "extra output beat at clock %0d (%s)", edge_count - first_edge, tag_text(o_tag)));
        end
        check_beat();
      end else if (beat_ready) begin
        due = beat_due(next_beat, open);
        if (edge_count >= due) begin
          mismatch($sformatf(
                   "beat %0d (%s) missing at clock %0d%s",
                   beats_seen,
                   tag_text(
                       next_beat.tag
                   ),
                   due - first_edge,
                   open ? ", the latest start of its drain" : ""
                   ));
          tb_fail(test_name, "output beats lost");
        end
      end

      // drift
      if (o_drift_valid) begin
        if (!drift_ready) begin
          tb_fail(test_name, $sformatf(
               "extra drift for segment %0d at clock %0d", o_drift_seg, edge_count - first_edge));
        end
        check_drift();
      end else if (drift_ready && edge_count > first_edge + next_drift.line + DRIFT_LAT) begin
        tb_fail(test_name, $sformatf(
             "drift %0d of segment %0d epoch %0d missing",
             drifts_seen,
             next_drift.seg,
             next_drift.epoch
             ));
      end

      // report
      if (o_rpt_valid) begin
        if (!report_ready) begin
          tb_fail(test_name, $sformatf(
               "extra report for segment %0d at clock %0d", o_rpt_seg, edge_count - first_edge));
        end
        check_report();
      end else if (report_ready && segment_end.size() != 0
                   && edge_count > segment_end[0] + RPT_LAT) begin
        tb_fail(test_name,
                $sformatf("report %0d of segment %0d missing", reports_seen, next_report.seg));
      end

      // preamble report
      if (o_pre_valid) begin
        if (!pre_ready) begin
          tb_fail(test_name,
                  $sformatf("extra preamble report at clock %0d", edge_count - first_edge));
        end
        check_pre();
      end else if (pre_ready && preamble_end.size() != 0
                   && edge_count > preamble_end[0] + PRE_LAT) begin
        tb_fail(test_name, $sformatf("preamble report %0d missing", pre_seen));
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    in_reset     = 1'b1;
    edge_count   = 0;
    first_edge   = -1;
    beats_seen   = 0;
    drifts_seen  = 0;
    reports_seen = 0;
    pre_seen     = 0;
    pre_ready    = 1'b0;
    beat_ready   = 1'b0;
    drift_ready  = 1'b0;
    report_ready = 1'b0;
    for (int drain = 0; drain < MAX_DRAINS; drain++) begin
      drain_base[drain] = -1;
    end
    i_rst_n    = 1'b0;
    i_valid    = 1'b0;
    i_stream_end = 1'b0;
    i_tag      = '0;
    i_x        = '0;
    i_y        = '0;
    i_tgt_bank = '0;

    // fields outside the carrier recovery are noise to orm_cpr
    for (int index = 0; index < $bits(orm_cfg_t); index++) begin
      cfg_noise[index] = 1'($urandom_range(1));
    end
    i_cfg = orm_cfg_t'(cfg_noise);

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "tb_orm_cpr";
    end
    if (!$value$plusargs("dir=%s", test_dir)) begin
      tb_fail(test_name, "no +dir= given");
    end
    if (!$value$plusargs("max_errors=%d", max_errors)) begin
      max_errors = 10;
    end
    tb_mismatch_limits(max_errors, max_errors);

    // files
    begin
      int meta_fd;
      tb_open(test_name, test_dir, "meta.txt", meta_fd);
      tb_read_int(test_name, meta_fd, "meta.txt", meta_sym_per_clk);
      tb_read_int(test_name, meta_fd, "meta.txt", meta_delay);
      tb_read_int(test_name, meta_fd, "meta.txt", num_lines);
      tb_read_int(test_name, meta_fd, "meta.txt", num_beats);
      tb_read_int(test_name, meta_fd, "meta.txt", num_drifts);
      tb_read_int(test_name, meta_fd, "meta.txt", num_reports);
      tb_read_int(test_name, meta_fd, "meta.txt", num_settings);
      tb_read_int(test_name, meta_fd, "meta.txt", num_targets);
      tb_read_int(test_name, meta_fd, "meta.txt", reset_line);
      tb_read_int(test_name, meta_fd, "meta.txt", reset_hold);
      tb_read_int(test_name, meta_fd, "meta.txt", num_pre);
      $fclose(meta_fd);
    end
    if (meta_sym_per_clk != SYM_PER_CLK || meta_delay != DELAY) begin
      tb_fail(test_name, $sformatf("files are for SYM_PER_CLK = %0d and DELAY = %0d",
                                   meta_sym_per_clk, meta_delay));
    end
    if (num_settings > MAX_TABLE || num_targets > MAX_TABLE || num_beats == 0
        || num_reports == 0) begin
      tb_fail(test_name, "meta.txt out of range");
    end
    read_tables();
    tb_open(test_name, test_dir, "stim.txt", stim_fd);
    tb_open(test_name, test_dir, "expect_beats.txt", beats_fd);
    tb_open(test_name, test_dir, "expect_phase.txt", phase_fd);
    tb_open(test_name, test_dir, "expect_drift.txt", drift_fd);
    tb_open(test_name, test_dir, "expect_rpt.txt", rpt_fd);
    tb_open(test_name, test_dir, "expect_pre.txt", pre_fd);
    load_beat();
    load_drift();
    load_report();
    load_pre();

    // The reset loads both banks from the first line's settings
    drive_line();
    first_valid = i_valid;
    i_valid     = 1'b0;
    i_stream_end = 1'b0;
    repeat (RESET_HOLD) @(negedge i_clk);
    i_rst_n  = 1'b1;
    in_reset = 1'b0;
    repeat (2) @(negedge i_clk);

    // one stimulus line a clock
    first_edge = edge_count + 1;
    i_valid    = first_valid;
    @(negedge i_clk);
    for (int line = 1; line < num_lines; line++) begin
      drive_line();
      i_rst_n = !(reset_line >= 0 && line >= reset_line && line < reset_line + reset_hold);
      @(negedge i_clk);
    end
    i_valid      = 1'b0;
    i_stream_end = 1'b0;

    // wait for the last events, then make sure nothing follows
    while (beat_ready || drift_ready || report_ready || pre_ready) begin
      @(negedge i_clk);
    end
    repeat (DELAY + OUT_LAT + IDLE_END) @(negedge i_clk);
    tb_check_mismatches(test_name);
    $display("%0d beats, %0d drifts, %0d reports and %0d preamble reports matched", beats_seen,
             drifts_seen, reports_seen, pre_seen);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
