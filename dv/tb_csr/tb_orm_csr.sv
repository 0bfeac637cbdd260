// =============================================================================
// tb_orm_csr.sv : registers and monitor against the model, clock by clock
// =============================================================================

module tb_orm_csr;
  import orm_pkg::*;
  import orm_tb_common_pkg::*;
  import orm_mon_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int WATCHDOG_SLACK = 1000;
  localparam int MAX_ERRORS     = 10;
  localparam int MAX_SETS       = 256;
  localparam int SHADOW_WORDS   = 29;
  localparam int NARROW_W       = 3;

  typedef logic [$clog2(MAX_SETS)-1:0] set_index_t;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                                   clk;
  logic                                   rst_n;
  logic                                   psel;
  logic                                   penable;
  logic                                   pwrite;
  logic            [  11:0]               paddr;
  logic            [  31:0]               pwdata;
  logic            [   3:0]               pstrb;
  logic            [   2:0]               pprot;
  logic            [  31:0]               prdata;
  logic                                   pready;
  logic                                   pslverr;
  orm_cfg_t                               cfg;
  logic                                   ctrl_enable;
  logic                                   retrain_req;
  logic                                   cnt_clear;
  logic                                   irq;
  orm_mon_cfg_t                           mon_cfg;
  logic                                   sf_start;
  logic                                   chain_empty;
  logic            [   1:0]               epoch;
  orm_sync_state_e                        sync_state;
  logic                                   los;
  logic                                   blank;
  logic                                   acquired;
  logic                                   retraining;
  logic            [  15:0]               pwr_x;
  logic            [  15:0]               pwr_y;
  orm_mon_event_t                         events;
  orm_mon_count_t                         count;
  orm_mon_snap_t                          snap;
  orm_mon_irq_t                           snap_irq;
  logic                                   rpt_valid;
  logic            [SEG_IDX_W-1:0]        rpt_seg;
  logic                                   rpt_good;
  logic            [PILOT_ERR_W-1:0]      pilot_err;
  orm_mon_nrg_t    [  NUM_POL-1:0]        seg_err;
  orm_mon_nrg_t    [  NUM_POL-1:0]        seg_ref;
  logic                                   pre_valid;
  orm_mon_nrg_t    [  NUM_POL-1:0]        pre_err;
  orm_mon_nrg_t    [  NUM_POL-1:0]        pre_ref;
  logic            [  NUM_CNT-1:0][NARROW_W-1:0] narrow_count;
  orm_mon_snap_t                          narrow_snap;
  orm_mon_irq_t                           narrow_irq;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  orm_csr u_csr (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (pprot),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_cfg        (cfg),
      .o_ctrl_enable(ctrl_enable),
      .o_retrain_req(retrain_req),
      .o_cnt_clear  (cnt_clear),
      .o_irq        (irq),
      .o_mon_cfg    (mon_cfg),
      .i_sf_start   (sf_start),
      .i_chain_empty(chain_empty),
      .i_epoch      (epoch),
      .i_sync_state (sync_state),
      .i_los        (los),
      .i_blank      (blank),
      .i_acquired   (acquired),
      .i_retraining (retraining),
      .i_pwr_x      (pwr_x),
      .i_pwr_y      (pwr_y),
      .i_event      (events),
      .i_count      (count),
      .i_snap       (snap),
      .i_mon_irq    (snap_irq)
  );

  orm_mon u_mon (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_event         (events),
      .i_clear         (cnt_clear),
      .i_cfg           (mon_cfg),
      .i_rpt_valid     (rpt_valid),
      .i_rpt_seg       (rpt_seg),
      .i_rpt_good      (rpt_good),
      .i_pilot_err     (pilot_err),
      .i_seg_err_energy(seg_err),
      .i_seg_ref_energy(seg_ref),
      .i_pre_valid     (pre_valid),
      .i_pre_err_energy(pre_err),
      .i_pre_ref_energy(pre_ref),
      .o_count         (count),
      .o_snap          (snap),
      .o_snap_irq      (snap_irq)
  );

  // A 3-bit copy of the totals reaches saturation.
  orm_mon #(
      .WIDTH(NARROW_W)
  ) u_mon_narrow (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_event         (events),
      .i_clear         (cnt_clear),
      .i_cfg           (mon_cfg),
      .i_rpt_valid     (rpt_valid),
      .i_rpt_seg       (rpt_seg),
      .i_rpt_good      (rpt_good),
      .i_pilot_err     (pilot_err),
      .i_seg_err_energy(seg_err),
      .i_seg_ref_energy(seg_ref),
      .i_pre_valid     (pre_valid),
      .i_pre_err_energy(pre_err),
      .i_pre_ref_energy(pre_ref),
      .o_count         (narrow_count),
      .o_snap          (narrow_snap),
      .o_snap_irq      (narrow_irq)
  );

  // The narrow copy's snapshot is the full one's, so only its totals are read.
  logic unused_narrow;
  assign unused_narrow = ^{narrow_snap, narrow_irq};

  // ===========================================================================
  // Committed sets
  // ===========================================================================

  string                test_name;
  string                test_dir;
  int                   meta_sym_per_clk;
  int                   meta_engines;
  int                   num_clocks;
  int                   num_sets;
  int                   num_words;
  logic          [11:0] set_addr [MAX_SETS][SHADOW_WORDS];
  logic          [31:0] set_word [MAX_SETS][SHADOW_WORDS];
  orm_cfg_t             set_cfg  [MAX_SETS];
  int                   checks;

  function automatic logic [31:0] word_at(input set_index_t set, input logic [11:0] addr);
    for (int w = 0; w < SHADOW_WORDS; w++) begin
      if (set_addr[set][w] == addr) return set_word[set][w];
    end
    return 'x;
  endfunction

  // Committed configuration built from register words, field by field
  function automatic orm_cfg_t cfg_of_set(input set_index_t set);
    orm_cfg_t    expected;
    logic [31:0] word;
    expected                 = '0;
    word                     = word_at(set, 'h040);
    expected.pwr_window_log2 = word[3:0];
    expected.blank_run       = word[15:8];
    word                     = word_at(set, 'h044);
    expected.los_thr         = word[15:0];
    expected.los_hyst        = word[31:16];
    word                     = word_at(set, 'h048);
    expected.blank_thr       = word[15:0];
    word                     = word_at(set, 'h04C);
    expected.corr_thr        = word[7:0];
    expected.prbs_len        = word[12:8];
    expected.lof_pilot_run   = word[23:16];
    word                     = word_at(set, 'h050);
    expected.prbs_taps       = word[30:0];
    word                     = word_at(set, 'h054);
    expected.prbs_seed_x     = word[30:0];
    word                     = word_at(set, 'h058);
    expected.prbs_seed_y     = word[30:0];
    word                     = word_at(set, 'h05C);
    expected.cfo_kp          = word[7:0];
    expected.cfo_ki          = word[15:8];
    word                     = word_at(set, 'h060);
    expected.mu_acq_log2     = word[3:0];
    expected.mu_trk_log2     = word[7:4];
    expected.leak_log2       = word[11:8];
    expected.acq_max_pass    = word[15:12];
    expected.div_run         = word[23:16];
    word                     = word_at(set, 'h064);
    expected.acq_mse_thr     = word[15:0];
    expected.div_mse_thr     = word[31:16];
    word                     = word_at(set, 'h068);
    expected.train_three_tap = word[0];
    word                     = word_at(set, 'h06C);
    expected.train_h[0]      = word[9:0];
    expected.train_h[1]      = word[25:16];
    word                     = word_at(set, 'h070);
    expected.train_h[2]      = word[9:0];
    word                     = word_at(set, 'h074);
    expected.cpr_span        = word[2:0];
    expected.cpr_outlier_thr = word[29:16];
    word                     = word_at(set, 'h078);
    for (int w = 0; w < 4; w++) begin
      expected.cpr_weight[w] = word[8*w+:8];
    end
    word                    = word_at(set, 'h07C);
    expected.cpr_weight[4]  = word[7:0];
    word                    = word_at(set, 'h080);
    expected.cpr_energy_thr = word[15:0];
    expected.pilot_err_thr  = word[31:16];
    word                    = word_at(set, 'h084);
    expected.tgt_ls_mode    = word[0];
    expected.tgt_three_tap  = word[1];
    expected.bm_gain        = word[15:8];
    for (int dim = 0; dim < NUM_DIM; dim++) begin
      word                   = word_at(set, 12'('h088 + 8 * dim));
      expected.tgt_h[dim][0] = word[9:0];
      expected.tgt_h[dim][1] = word[25:16];
      word                   = word_at(set, 12'('h08C + 8 * dim));
      expected.tgt_h[dim][2] = word[9:0];
      expected.tgt_nvar[dim] = word[31:16];
    end
    word                     = word_at(set, 'h0A8);
    expected.llr_scale       = word[7:0];
    word                     = word_at(set, 'h0AC);
    expected.dd_en           = word[0];
    expected.mu_dd_log2      = word[7:4];
    word                     = word_at(set, 'h0B0);
    expected.pilot_phase_thr = word[13:0];
    expected.cpr_mid_weight  = word[23:16];
    return expected;
  endfunction

  task automatic read_files();
    int fd;
    int items;
    tb_open(test_name, test_dir, "meta.txt", fd);
    items = $fscanf(fd, "%d %d %d %d %d", meta_sym_per_clk, meta_engines, num_clocks, num_sets,
                    num_words);
    if (items != 5) tb_fail(test_name, "meta.txt is short");
    if (meta_sym_per_clk != SYM_PER_CLK || meta_engines != ENGINES_PER_DIM) begin
      tb_fail(test_name, "meta.txt is for the other build");
    end
    if (num_sets > MAX_SETS || num_words != SHADOW_WORDS) begin
      tb_fail(test_name, "cfg.txt does not fit");
    end
    $fclose(fd);

    tb_open(test_name, test_dir, "cfg.txt", fd);
    for (int set = 0; set < num_sets; set++) begin
      for (int w = 0; w < SHADOW_WORDS; w++) begin
        items = $fscanf(fd, "%h %h", set_addr[set][w], set_word[set][w]);
        if (items != 2) tb_fail(test_name, "cfg.txt is short");
      end
      set_cfg[set] = cfg_of_set(set_index_t'(set));
    end
    $fclose(fd);
  endtask

  // ===========================================================================
  // Stimulus and comparison
  // ===========================================================================

  int stim_fd;
  int expect_fd;
  int clock_index;

  task automatic drive_line();
    int   items;
    logic [1:0] sync_value;
    logic [39:0] energy[NUM_POL*4];
    items = $fscanf(stim_fd, "%d %d %d %d %h %h %d %d %d %d %d %d %d %d %d %d %d %h",
                    rst_n, psel, penable, pwrite, paddr, pwdata, pstrb, sf_start, chain_empty,
                    epoch, sync_value, los, blank, acquired, retraining, pwr_x, pwr_y, events);
    if (items != 18) tb_fail(test_name, $sformatf("stim.txt line %0d is short", clock_index));
    sync_state = orm_sync_state_e'(sync_value);
    items = $fscanf(stim_fd, "%d %d %d %d %h %h %h %h %d %h %h %h %h", rpt_valid, rpt_seg,
                    rpt_good, pilot_err, energy[0], energy[1], energy[2], energy[3], pre_valid,
                    energy[4], energy[5], energy[6], energy[7]);
    if (items != 13) tb_fail(test_name, $sformatf("stim.txt line %0d is short", clock_index));
    for (int pol = 0; pol < NUM_POL; pol++) begin
      seg_err[pol] = NRG_W'(energy[pol]);
      seg_ref[pol] = NRG_W'(energy[2+pol]);
      pre_err[pol] = NRG_W'(energy[4+pol]);
      pre_ref[pol] = NRG_W'(energy[6+pol]);
    end
    pprot = 3'(clock_index);
  endtask

  task automatic mismatch(input string what, input logic [31:0] expected, input logic [31:0] seen);
    tb_mismatch(test_name, $sformatf("clock %0d", clock_index), what, $sformatf("0x%0h", expected),
                $sformatf("0x%0h", seen));
  endtask

  task automatic compare_line();
    int          items;
    logic [31:0] exp_prdata;
    int          exp_pready;
    int          exp_pslverr;
    int          exp_irq;
    int          exp_retrain;
    int          exp_enable;
    int          exp_set;
    int          exp_narrow[NUM_CNT];
    items = $fscanf(expect_fd, "%h %d %d %d %d %d %d", exp_prdata, exp_pready, exp_pslverr,
                    exp_irq, exp_retrain, exp_enable, exp_set);
    if (items != 7) tb_fail(test_name, $sformatf("expect.txt line %0d is short", clock_index));
    for (int k = 0; k < NUM_CNT; k++) begin
      items = $fscanf(expect_fd, "%d", exp_narrow[k]);
      if (items != 1) tb_fail(test_name, $sformatf("expect.txt line %0d is short", clock_index));
    end

    // the first clock comes before the first edge, where nothing is reset yet
    if (clock_index == 0) return;
    checks++;
    if (prdata !== exp_prdata) mismatch("PRDATA", exp_prdata, prdata);
    if (pready !== 1'(exp_pready)) mismatch("PREADY", 32'(exp_pready), 32'(pready));
    if (pslverr !== 1'(exp_pslverr)) mismatch("PSLVERR", 32'(exp_pslverr), 32'(pslverr));
    if (irq !== 1'(exp_irq)) mismatch("IRQ", 32'(exp_irq), 32'(irq));
    if (retrain_req !== 1'(exp_retrain)) mismatch("retrain request", 32'(exp_retrain),
                                                  32'(retrain_req));
    if (ctrl_enable !== 1'(exp_enable)) mismatch("CTRL.enable", 32'(exp_enable),
                                                 32'(ctrl_enable));
    if (exp_set >= num_sets) tb_fail(test_name, "committed set index out of range");
    if (cfg !== set_cfg[exp_set]) mismatch("committed set", 32'(exp_set), 32'hFFFF_FFFF);
    for (int k = 0; k < NUM_CNT; k++) begin
      if (narrow_count[k] !== NARROW_W'(exp_narrow[k])) begin
        mismatch($sformatf("3-bit total %0d", k), 32'(exp_narrow[k]), 32'(narrow_count[k]));
      end
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "csr";
    if (!$value$plusargs("dir=%s", test_dir)) tb_fail(test_name, "no +dir");
    tb_mismatch_limits(MAX_ERRORS, MAX_ERRORS);
    checks = 0;
    read_files();
    tb_open(test_name, test_dir, "stim.txt", stim_fd);
    tb_open(test_name, test_dir, "expect.txt", expect_fd);

    clock_index = 0;
    drive_line();
    compare_line();
    for (clock_index = 1; clock_index < num_clocks; clock_index++) begin
      @(negedge clk);
      compare_line();
      drive_line();
    end
    @(negedge clk);
    $fclose(stim_fd);
    $fclose(expect_fd);

    $display("%0d clocks compared", checks);
    tb_check_mismatches(test_name);
    $display("PASS %s", test_name);
    $finish;
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  initial begin
    int clocks;
    clocks = 0;
    forever begin
      @(posedge clk);
      clocks++;
      if (num_clocks > 0 && clocks > num_clocks + WATCHDOG_SLACK) begin
        tb_fail(test_name, "watchdog expired");
      end
    end
  end

endmodule
