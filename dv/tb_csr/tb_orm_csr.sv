// =============================================================================
// tb_orm_csr.sv : registers, commit rules and counters against the map
// =============================================================================

module tb_orm_csr;
  import orm_pkg::*;
  import orm_mon_pkg::*;
  import orm_tb_common_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int WATCHDOG_CLOCKS = 200000;
  localparam int IRQ_W = 10;
  localparam int IRQ_COMMIT = 8;
  localparam int CNT_BASE = 'h100;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                   clk;
  logic                   rst_n;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic            [11:0] paddr;
  logic            [31:0] pwdata;
  logic            [ 3:0] pstrb;
  logic            [ 2:0] pprot;
  logic            [31:0] prdata;
  logic                   pready;
  logic                   pslverr;
  orm_cfg_t               cfg;
  logic                   ctrl_enable;
  logic                   retrain_req;
  logic                   cnt_clear;
  logic                   irq;
  logic                   sf_start;
  logic                   chain_empty;
  logic            [ 1:0] epoch;
  orm_sync_state_e        sync_state;
  logic                   los;
  logic                   blank;
  logic                   acquired;
  logic                   retraining;
  logic            [15:0] pwr_x;
  logic            [15:0] pwr_y;
  orm_mon_event_t         events;
  orm_mon_count_t         count;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  orm_csr dut (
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
      .i_count      (count)
  );

  localparam int NARROW_W = 3;
  localparam int NARROW_MAX = (1 << NARROW_W) - 1;

  logic [NUM_EVENTS-1:0][NARROW_W-1:0] narrow_count;

  orm_mon #(
      .WIDTH(NARROW_W)
  ) u_mon_narrow (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_event(events),
      .i_clear(cnt_clear),
      .o_count(narrow_count)
  );

  orm_mon u_mon (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_event(events),
      .i_clear(cnt_clear),
      .o_count(count)
  );

  // ===========================================================================
  // Register map, as the interface document gives it
  // ===========================================================================

  typedef enum {
    KIND_CONST,
    KIND_STATUS,
    KIND_CTRL,
    KIND_COMMIT,
    KIND_W1C,
    KIND_LIVE,
    KIND_SHADOW,
    KIND_COUNTER
  } kind_e;

  typedef struct {
    string       name;
    logic [11:0] addr;
    logic [31:0] reset;
    logic [31:0] mask;
    kind_e       kind;
  } reg_t;

  reg_t regs[$];

  function automatic void add(string name, logic [11:0] addr, logic [31:0] reset, logic [31:0] mask,
                              kind_e kind);
    reg_t entry;
    entry.name  = name;
    entry.addr  = addr;
    entry.reset = reset;
    entry.mask  = mask;
    entry.kind  = kind;
    regs.push_back(entry);
  endfunction

  function automatic void build_map();
    add("ID", 'h000, 32'h4F52_4D01, 0, KIND_CONST);
    add("BUILD", 'h004, 32'((ENGINES_PER_DIM << 8) | SYM_PER_CLK), 0, KIND_CONST);
    add("CTRL", 'h008, 32'h1, 32'h1, KIND_CTRL);
    add("COMMIT", 'h00C, 0, 0, KIND_COMMIT);
    add("STATUS", 'h010, 0, 0, KIND_STATUS);
    add("IRQ_STATUS", 'h014, 0, 32'h3FF, KIND_W1C);
    add("IRQ_MASK", 'h018, 0, 32'h3FF, KIND_LIVE);
    add("POWER", 'h020, 0, 0, KIND_STATUS);
    add("IN_CFG", 'h040, 32'h0000_1006, 32'h0000_FF0F, KIND_SHADOW);
    add("LOS_THR", 'h044, 32'h0100_0100, 32'hFFFF_FFFF, KIND_SHADOW);
    add("BLANK_THR", 'h048, 32'h0000_0080, 32'h0000_FFFF, KIND_SHADOW);
    add("FRM_CFG", 'h04C, 32'h0010_0F40, 32'h00FF_1FFF, KIND_SHADOW);
    add("PRBS_TAPS", 'h050, 32'h0000_6000, 32'h7FFF_FFFF, KIND_SHADOW);
    add("PRBS_SEED_X", 'h054, 32'h0000_2A5B, 32'h7FFF_FFFF, KIND_SHADOW);
    add("PRBS_SEED_Y", 'h058, 32'h0000_1C3D, 32'h7FFF_FFFF, KIND_SHADOW);
    add("CFO_CFG", 'h05C, 32'h0000_0210, 32'h0000_FFFF, KIND_SHADOW);
    add("LMS_CFG", 'h060, 32'h0010_8CCA, 32'h00FF_FFFF, KIND_SHADOW);
    add("MSE_THR", 'h064, 32'h0800_0200, 32'hFFFF_FFFF, KIND_SHADOW);
    add("TRAIN_CFG", 'h068, 32'h0000_0001, 32'h0000_0001, KIND_SHADOW);
    add("TRAIN_H01", 'h06C, 32'h0040_0080, 32'h03FF_03FF, KIND_SHADOW);
    add("TRAIN_H2", 'h070, 32'h0000_0020, 32'h0000_03FF, KIND_SHADOW);
    add("CPR_CFG", 'h074, 32'h1000_0004, 32'h3FFF_0007, KIND_SHADOW);
    add("CPR_WEIGHT0", 'h078, 32'h1010_1010, 32'hFFFF_FFFF, KIND_SHADOW);
    add("CPR_WEIGHT1", 'h07C, 32'h0000_0010, 32'h0000_00FF, KIND_SHADOW);
    add("CPR_THR", 'h080, 32'h0400_0100, 32'hFFFF_FFFF, KIND_SHADOW);
    add("TGT_CFG", 'h084, 32'h0000_1002, 32'h0000_FF03, KIND_SHADOW);
    for (int dim = 0; dim < NUM_DIM; dim++) begin
      add($sformatf("TGT_H01_%0d", dim), 12'('h088 + 8 * dim), 32'h0040_0080, 32'h03FF_03FF,
          KIND_SHADOW);
      add($sformatf("TGT_H2_%0d", dim), 12'('h08C + 8 * dim), 32'h0400_0020, 32'hFFFF_03FF,
          KIND_SHADOW);
    end
    add("LLR_CFG", 'h0A8, 32'h0000_0040, 32'h0000_00FF, KIND_SHADOW);
    for (int e = 0; e < NUM_EVENTS; e++) begin
      add($sformatf("CNT_%0d", e), 12'(CNT_BASE + 4 * e), 0, 0, KIND_COUNTER);
    end
  endfunction

  // expected shadow and committed words by address
  logic [31:0] shadow_exp   [logic [11:0]];
  logic [31:0] committed_exp[logic [11:0]];

  function automatic void reset_expected();
    foreach (regs[i]) begin
      if (regs[i].kind == KIND_SHADOW) begin
        shadow_exp[regs[i].addr]    = regs[i].reset;
        committed_exp[regs[i].addr] = regs[i].reset;
      end
    end
  endfunction

  // Committed configuration built from register words, field by field
  function automatic orm_cfg_t cfg_from_words(input logic [31:0] words[logic [11:0]]);
    orm_cfg_t expected;
    logic [31:0] word;
    expected                 = '0;
    word                     = words['h040];
    expected.pwr_window_log2 = word[3:0];
    expected.blank_run       = word[15:8];
    word                     = words['h044];
    expected.los_thr         = word[15:0];
    expected.los_hyst        = word[31:16];
    expected.blank_thr       = words['h048][15:0];
    word                     = words['h04C];
    expected.corr_thr        = word[7:0];
    expected.prbs_len        = word[12:8];
    expected.lof_pilot_run   = word[23:16];
    expected.prbs_taps       = words['h050][30:0];
    expected.prbs_seed_x     = words['h054][30:0];
    expected.prbs_seed_y     = words['h058][30:0];
    word                     = words['h05C];
    expected.cfo_kp          = word[7:0];
    expected.cfo_ki          = word[15:8];
    word                     = words['h060];
    expected.mu_acq_log2     = word[3:0];
    expected.mu_trk_log2     = word[7:4];
    expected.leak_log2       = word[11:8];
    expected.acq_max_pass    = word[15:12];
    expected.div_run         = word[23:16];
    word                     = words['h064];
    expected.acq_mse_thr     = word[15:0];
    expected.div_mse_thr     = word[31:16];
    expected.train_three_tap = words['h068][0];
    word                     = words['h06C];
    expected.train_h[0]      = word[9:0];
    expected.train_h[1]      = word[25:16];
    expected.train_h[2]      = words['h070][9:0];
    word                     = words['h074];
    expected.cpr_span        = word[2:0];
    expected.cpr_outlier_thr = word[29:16];
    word                     = words['h078];
    for (int w = 0; w < 4; w++) begin
      expected.cpr_weight[w] = word[8*w+:8];
    end
    expected.cpr_weight[4]  = words['h07C][7:0];
    word                    = words['h080];
    expected.cpr_energy_thr = word[15:0];
    expected.pilot_err_thr  = word[31:16];
    word                    = words['h084];
    expected.tgt_ls_mode    = word[0];
    expected.tgt_three_tap  = word[1];
    expected.bm_gain        = word[15:8];
    for (int dim = 0; dim < NUM_DIM; dim++) begin
      word                   = words[12'('h088+8*dim)];
      expected.tgt_h[dim][0] = word[9:0];
      expected.tgt_h[dim][1] = word[25:16];
      word                   = words[12'('h08C+8*dim)];
      expected.tgt_h[dim][2] = word[9:0];
      expected.tgt_nvar[dim] = word[31:16];
    end
    expected.llr_scale = words['h0A8][7:0];
    return expected;
  endfunction

  // ===========================================================================
  // Bus functional model
  // ===========================================================================

  string          test_name;
  orm_tb_rng      rng;
  int             checks;
  int             clocks;

  // Side inputs applied on the clock on which an access completes
  logic           hook_sf_start;
  orm_mon_event_t hook_events;

  task automatic fail(input string reason);
    $fatal(1, "FAIL %s: %s", test_name, reason);
  endtask

  task automatic expect_equal(input logic [31:0] seen, input logic [31:0] expected,
                              input string what);
    checks++;
    if (seen !== expected) begin
      fail($sformatf("%s: read 0x%08x, expected 0x%08x", what, seen, expected));
    end
  endtask

  // Inputs change on the falling edge, so the design samples them at the
  // next rising edge and the bench reads registered outputs after it.
  logic [31:0] last_rdata;
  logic        last_error;

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = strb;
    pprot   = 3'(rng.below(8));
    @(negedge clk);
    penable = 1'b1;
    while (!pready) begin
      @(negedge clk);
    end
    last_rdata = prdata;
    last_error = pslverr;
    sf_start = hook_sf_start;
    events = hook_events;
    @(negedge clk);
    psel          = 1'b0;
    penable       = 1'b0;
    sf_start      = 1'b0;
    events        = '0;
    hook_sf_start = 1'b0;
    hook_events   = '0;
  endtask

  int retrain_expected;
  int retrain_seen;

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && retrain_req) begin
        retrain_seen++;
      end
    end
  end

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input bit expect_error = 1'b0);
    apb(1'b1, addr, data, strb);
    if (addr == 12'h008 && strb[0] && data[1]) begin
      retrain_expected++;
    end
    checks++;
    if (last_error !== expect_error) begin
      fail($sformatf("write 0x%03x: PSLVERR %b, expected %b", addr, last_error, expect_error));
    end
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    apb(1'b0, addr, 32'(rng.next()), 4'h0);
    data = last_rdata;
    checks++;
    if (last_error !== expect_error) begin
      fail($sformatf("read 0x%03x: PSLVERR %b, expected %b", addr, last_error, expect_error));
    end
  endtask

  task automatic check_reg(input logic [11:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    read_reg(addr, data);
    expect_equal(data, expected, $sformatf("%s (0x%03x)", what, addr));
  endtask

  task automatic check_cfg(input logic [31:0] words[logic [11:0]], input string what);
    orm_cfg_t expected;
    expected = cfg_from_words(words);
    checks++;
    if (cfg !== expected) begin
      fail($sformatf("%s: committed set differs from the register words", what));
    end
  endtask

  task automatic clocks_of(input int count_clocks);
    repeat (count_clocks) @(negedge clk);
  endtask

  function automatic logic [31:0] strb_bits(input logic [3:0] strb);
    logic [31:0] bits;
    for (int lane = 0; lane < 4; lane++) begin
      bits[8*lane+:8] = {8{strb[lane]}};
    end
    return bits;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic apply_reset(input int length, input bit release_reset);
    @(negedge clk);
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    repeat (length) begin
      @(negedge clk);
      checks++;
      if (pready !== 1'b0 || pslverr !== 1'b0 || irq !== 1'b0) begin
        fail("PREADY, PSLVERR or IRQ high in reset");
      end
    end
    rst_n = release_reset;
    reset_expected();
  endtask

  // Accesses that meet the end of reset: an access phase on the first clock
  // after reset waits for PREADY, and a setup phase there completes normally.
  task automatic test_first_clock_access();
    logic [31:0] rdata;
    logic        error;
    apply_reset(4, 1'b0);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'h000;
    pstrb   = 4'h0;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    @(negedge clk);
    checks++;
    if (pready !== 1'b1) begin
      fail("PREADY not high on the second clock after reset");
    end
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    expect_equal(rdata, 32'h4F52_4D01, "ID read in an access phase held off by reset");
    expect_equal(32'(error), 0, "PSLVERR of the held-off access");

    apply_reset(3, 1'b1);
    read_reg('h004, rdata);
    expect_equal(rdata, 32'((ENGINES_PER_DIM << 8) | SYM_PER_CLK),
                 "BUILD read with its setup phase on the first clock after reset");
  endtask

  task automatic test_reset_values();
    foreach (regs[i]) begin
      case (regs[i].kind)
        KIND_STATUS: ;
        KIND_COMMIT: check_reg(regs[i].addr, 32'(epoch) << 4, regs[i].name);
        default:     check_reg(regs[i].addr, regs[i].reset, {regs[i].name, " reset value"});
      endcase
    end
    check_cfg(committed_exp, "committed set after reset");
    checks++;
    if (ctrl_enable !== 1'b1) begin
      fail("CTRL.enable output not 1 after reset");
    end
  endtask

  task automatic test_status_inputs();
    for (int round = 0; round < 8; round++) begin
      sync_state = orm_sync_state_e'(rng.below(4));
      los        = rng.chance(50);
      blank      = rng.chance(50);
      acquired   = rng.chance(50);
      retraining = rng.chance(50);
      pwr_x      = 16'(rng.next());
      pwr_y      = 16'(rng.next());
      epoch      = 2'(rng.below(4));
      check_reg('h010, {26'd0, retraining, acquired, blank, los, 2'(sync_state)}, "STATUS");
      check_reg('h020, {pwr_y, pwr_x}, "POWER");
      check_reg('h00C, 32'(epoch) << 4, "COMMIT.epoch");
    end
  endtask

  task automatic test_read_write();
    logic [31:0] data;
    logic [ 3:0] strb;
    logic [31:0] lanes;
    for (int round = 0; round < 4; round++) begin
      foreach (regs[i]) begin
        if (regs[i].kind == KIND_SHADOW || regs[i].kind == KIND_LIVE ||
            regs[i].kind == KIND_CONST || regs[i].kind == KIND_COUNTER) begin
          data  = rng.next();
          strb  = (round == 0) ? 4'hF : 4'(rng.below(16));
          lanes = strb_bits(strb);
          write_reg(regs[i].addr, data, strb);
          if (regs[i].kind == KIND_SHADOW) begin
            shadow_exp[regs[i].addr] = (shadow_exp[regs[i].addr] & ~(regs[i].mask & lanes)) |
                                       (data & regs[i].mask & lanes);
            check_reg(regs[i].addr, shadow_exp[regs[i].addr], {regs[i].name, " read back"});
          end else if (regs[i].kind == KIND_LIVE) begin
            regs[i].reset = (regs[i].reset & ~(regs[i].mask & lanes)) |
                            (data & regs[i].mask & lanes);
            check_reg(regs[i].addr, regs[i].reset, {regs[i].name, " read back"});
          end else if (regs[i].kind == KIND_CONST) begin
            check_reg(regs[i].addr, regs[i].reset, {regs[i].name, " after a write"});
          end else begin
            check_reg(regs[i].addr, 0, {regs[i].name, " after a write"});
          end
        end
      end
    end
    check_cfg(committed_exp, "committed set before any commit");
    write_reg('h018, 0);
    foreach (regs[i]) begin
      if (regs[i].kind == KIND_LIVE) begin
        regs[i].reset = 0;
      end
    end
  endtask

  task automatic test_unmapped();
    logic [11:0] holes[$];
    logic [31:0] data;
    holes = '{
        12'h01C,
        12'h024,
        12'h03C,
        12'h0AC,
        12'h0FC,
        12'h12C,
        12'hFFC,
        12'h001,
        12'h0A9,
        12'h102,
        12'h043,
        12'h800
    };
    foreach (holes[i]) begin
      write_reg(holes[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
      read_reg(holes[i], data, 1'b1);
      expect_equal(data, 0, $sformatf("read of unmapped 0x%03x", holes[i]));
    end
    foreach (regs[i]) begin
      if (regs[i].kind == KIND_SHADOW) begin
        check_reg(regs[i].addr, shadow_exp[regs[i].addr], {regs[i].name, " after unmapped writes"});
      end
    end
  endtask

  task automatic test_ctrl();
    int retrain_pulses;
    write_reg('h008, 32'h0);
    checks++;
    if (ctrl_enable !== 1'b0) begin
      fail("CTRL.enable not cleared");
    end
    check_reg('h008, 0, "CTRL after enable cleared");
    write_reg('h008, 32'h1, 4'h2);
    check_reg('h008, 0, "CTRL after a write without its byte strobe");
    write_reg('h008, 32'h1);
    check_reg('h008, 1, "CTRL after enable set");

    // retrain is one pulse on the clock after the write completes
    retrain_pulses = 0;
    fork
      write_reg('h008, 32'h3);
      begin
        repeat (6) begin
          @(negedge clk);
          retrain_pulses += int'(retrain_req);
        end
      end
    join
    checks++;
    if (retrain_pulses != 1) begin
      fail($sformatf("CTRL.retrain gave %0d pulses", retrain_pulses));
    end
    check_reg('h008, 1, "CTRL reads retrain as 0");
    write_reg('h008, 32'h3, 4'h0);
    clocks_of(3);
    checks++;
    if (retrain_req !== 1'b0) begin
      fail("CTRL.retrain pulsed without its byte strobe");
    end
  endtask

  // One superframe start, checking the commit outcome on that clock
  task automatic pulse_sf_start();
    @(negedge clk);
    sf_start = 1'b1;
    @(negedge clk);
    sf_start = 1'b0;
  endtask

  task automatic write_shadow_random();
    int          pick;
    logic [11:0] addr;
    logic [31:0] data;
    do begin
      pick = rng.below(regs.size());
    end while (regs[pick].kind != KIND_SHADOW);
    addr = regs[pick].addr;
    data = rng.next();
    write_reg(addr, data);
    shadow_exp[addr] = data & regs[pick].mask;
  endtask

  task automatic commit_now();
    foreach (shadow_exp[addr]) begin
      committed_exp[addr] = shadow_exp[addr];
    end
  endtask

  task automatic expect_commit_irq(input bit expected, input string what);
    logic [31:0] data;
    read_reg('h014, data);
    expect_equal(32'(data[IRQ_COMMIT]), 32'(expected), what);
    write_reg('h014, 32'(1) << IRQ_COMMIT);
  endtask

  task automatic test_commit();
    logic [31:0] data;
    chain_empty = 1'b0;

    // held until a superframe start
    write_shadow_random();
    write_shadow_random();
    write_reg('h00C, 32'h0);
    check_reg('h00C, 32'(epoch) << 4, "COMMIT after writing 0");
    write_reg('h00C, 32'h1, 4'hE);
    check_reg('h00C, 32'(epoch) << 4, "COMMIT after a request without its strobe");
    write_reg('h00C, 32'h1);
    check_reg('h00C, (32'(epoch) << 4) | 1, "COMMIT pending");
    clocks_of(20);
    check_cfg(committed_exp, "committed set while pending");
    expect_commit_irq(1'b0, "commit cause before the commit");
    pulse_sf_start();
    commit_now();
    check_cfg(committed_exp, "committed set after a superframe start");
    check_reg('h00C, 32'(epoch) << 4, "COMMIT after the commit");
    expect_commit_irq(1'b1, "commit cause after the commit");

    // a superframe start with no request commits nothing
    write_shadow_random();
    pulse_sf_start();
    check_cfg(committed_exp, "committed set after a start without request");

    // request written on the clock of a superframe start waits for the next
    hook_sf_start = 1'b1;
    write_reg('h00C, 32'h1);
    clocks_of(2);
    check_cfg(committed_exp, "committed set after a request on a start clock");
    check_reg('h00C, (32'(epoch) << 4) | 1, "COMMIT pending after a start clock");
    pulse_sf_start();
    commit_now();
    check_cfg(committed_exp, "committed set at the following start");

    // a request written on the clock a pending commit is taken stays pending
    write_reg('h00C, 32'h1);
    write_shadow_random();
    commit_now();
    hook_sf_start = 1'b1;
    write_reg('h00C, 32'h1);
    check_cfg(committed_exp, "commit on the clock of a new request");
    check_reg('h00C, (32'(epoch) << 4) | 1, "COMMIT pending after a request on its take clock");
    write_shadow_random();
    pulse_sf_start();
    commit_now();
    check_cfg(committed_exp, "commit of the request written on a take clock");

    // two requests, one commit of the shadow set at the time it is taken
    write_reg('h00C, 32'h1);
    write_shadow_random();
    write_reg('h00C, 32'h1);
    write_shadow_random();
    expect_commit_irq(1'b1, "commit cause from the previous commit");
    pulse_sf_start();
    commit_now();
    check_cfg(committed_exp, "committed set after two requests");
    check_reg('h00C, 32'(epoch) << 4, "COMMIT after two requests");
    expect_commit_irq(1'b1, "commit cause after two requests");
    pulse_sf_start();
    expect_commit_irq(1'b0, "commit cause after a later start");

    // shadow write on the commit clock waits for the next commit
    write_reg('h00C, 32'h1);
    write_shadow_random();
    commit_now();
    data = rng.next();
    hook_sf_start = 1'b1;
    write_reg('h0A8, data);
    shadow_exp['h0A8] = data & 32'hFF;
    check_cfg(committed_exp, "commit on the clock of a shadow write");
    check_reg('h0A8, shadow_exp['h0A8], "LLR_CFG after a write on the commit clock");
    write_reg('h00C, 32'h1);
    pulse_sf_start();
    commit_now();
    check_cfg(committed_exp, "commit of the shadow write");

    // chain empty: taken on the clock after the input is seen high
    write_shadow_random();
    write_reg('h00C, 32'h1);
    @(negedge clk);
    chain_empty = 1'b1;
    @(negedge clk);
    check_cfg(committed_exp, "committed set one clock after the chain empties");
    @(negedge clk);
    commit_now();
    check_cfg(committed_exp, "committed set with the chain empty");
    expect_commit_irq(1'b1, "commit cause with the chain empty");

    // every request is taken at once while the chain stays empty
    write_shadow_random();
    write_reg('h00C, 32'h1);
    @(negedge clk);
    commit_now();
    check_cfg(committed_exp, "second commit with the chain empty");
    expect_commit_irq(1'b1, "commit cause of the second empty-chain commit");

    // pending on the clock the framer leaves hunt: taken on that clock
    chain_empty = 1'b0;
    @(negedge clk);
    chain_empty = 1'b1;
    write_shadow_random();
    hook_sf_start = 1'b0;
    write_reg('h00C, 32'h1);
    chain_empty = 1'b0;
    sf_start    = 1'b1;
    @(negedge clk);
    sf_start = 1'b0;
    commit_now();
    check_cfg(committed_exp, "commit on the clock the framer leaves hunt");
    check_reg('h00C, 32'(epoch) << 4, "COMMIT after leaving hunt");

    // pending across a loss of frame until the chain is empty again
    write_shadow_random();
    write_reg('h00C, 32'h1);
    clocks_of(30);
    check_cfg(committed_exp, "pending through the chain drain");
    chain_empty = 1'b1;
    clocks_of(2);
    commit_now();
    check_cfg(committed_exp, "commit after the chain drained");
    chain_empty = 1'b0;
    write_reg('h014, 32'h3FF);
  endtask

  // Every cause sets its bit; IRQ follows status and mask
  task automatic test_irq();
    int event_of_irq[IRQ_W];
    event_of_irq = '{
        EV_LOF,
        EV_RELOCK,
        EV_LOS,
        EV_BLANK,
        EV_DROP,
        EV_RETRAIN,
        EV_SLIP,
        EV_ENG_DROP,
        -1,
        EV_ACQ_FAIL
    };
    write_reg('h014, 32'h3FF);
    check_reg('h014, 0, "IRQ_STATUS after clearing");
    for (int bit_index = 0; bit_index < IRQ_W; bit_index++) begin
      if (bit_index == IRQ_COMMIT) begin
        continue;
      end
      write_reg('h018, 32'(1) << bit_index);
      @(negedge clk);
      events[event_of_irq[bit_index]] = 1'b1;
      @(negedge clk);
      events = '0;
      checks++;
      if (irq !== 1'b1) begin
        fail($sformatf("IRQ low with cause %0d set and enabled", bit_index));
      end
      check_reg('h014, 32'(1) << bit_index, $sformatf("IRQ_STATUS for cause %0d", bit_index));
      write_reg('h018, 32'(1) << ((bit_index + 1) % IRQ_W));
      checks++;
      if (irq !== 1'b0) begin
        fail($sformatf("IRQ high with cause %0d masked", bit_index));
      end
      write_reg('h014, (32'(1) << bit_index), 4'(~(4'b1 << (bit_index / 8))));
      check_reg('h014, 32'(1) << bit_index, "IRQ_STATUS after a clear without its strobe");
      write_reg('h014, 32'(1) << bit_index);
      check_reg('h014, 0, $sformatf("IRQ_STATUS after clearing cause %0d", bit_index));
    end

    // missed preambles and pilot failures raise no cause
    @(negedge clk);
    events[EV_MISSED]     = 1'b1;
    events[EV_PILOT_FAIL] = 1'b1;
    @(negedge clk);
    events = '0;
    check_reg('h014, 0, "IRQ_STATUS after events without a cause");

    // clear and event on one clock leave the bit set
    write_reg('h018, 32'h3FF);
    @(negedge clk);
    events[EV_SLIP] = 1'b1;
    @(negedge clk);
    events = '0;
    hook_events[EV_SLIP] = 1'b1;
    write_reg('h014, 32'h3FF);
    check_reg('h014, 32'h40, "IRQ_STATUS after a clear on the clock of its event");
    checks++;
    if (irq !== 1'b1) begin
      fail("IRQ low after a clear on the clock of its event");
    end
    write_reg('h014, 32'h3FF);
    checks++;
    if (irq !== 1'b0) begin
      fail("IRQ high with IRQ_STATUS clear");
    end
    write_reg('h018, 0);
  endtask

  task automatic test_counters();
    int expected[NUM_EVENTS];
    write_reg('h008, 32'h5);
    foreach (expected[e]) begin
      expected[e] = 0;
    end
    for (int step = 0; step < 200; step++) begin
      @(negedge clk);
      events = orm_mon_event_t'(rng.next());
      foreach (expected[e]) begin
        expected[e] += int'(events[e]);
      end
    end
    @(negedge clk);
    events = '0;
    for (int e = 0; e < NUM_EVENTS; e++) begin
      check_reg(12'(CNT_BASE + 4 * e), 32'(expected[e]), $sformatf("counter %0d", e));
    end

    // clear on the clock of an event reads zero
    hook_events = '1;
    write_reg('h008, 32'h5);
    for (int e = 0; e < NUM_EVENTS; e++) begin
      check_reg(12'(CNT_BASE + 4 * e), 0, $sformatf("counter %0d after a clear with events", e));
    end

    // clear without its byte strobe does nothing
    @(negedge clk);
    events = '1;
    @(negedge clk);
    events = '0;
    write_reg('h008, 32'h5, 4'hE);
    check_reg(12'(CNT_BASE), 1, "counter after a clear without its strobe");

    // saturation, on a narrow copy of the counters
    write_reg('h008, 32'h5);
    for (int step = 0; step < NARROW_MAX + 3; step++) begin
      @(negedge clk);
      events = '1;
      events[EV_LOF] = (step < NARROW_MAX - 1);
    end
    @(negedge clk);
    events = '0;
    for (int e = 0; e < NUM_EVENTS; e++) begin
      checks++;
      if (narrow_count[e] !== NARROW_W'((e == EV_LOF) ? NARROW_MAX - 1 : NARROW_MAX)) begin
        fail($sformatf("narrow counter %0d reads %0d", e, narrow_count[e]));
      end
    end
    check_reg(12'(CNT_BASE + 4 * EV_DROP), NARROW_MAX + 3, "counter after the narrow test");
    write_reg('h008, 32'h5);
    checks++;
    if (narrow_count !== '0) begin
      fail("narrow counters not cleared");
    end
  endtask

  // Reset in the access phase of a write: nothing completes, all restored
  task automatic test_reset_mid_access();
    write_shadow_random();
    write_reg('h00C, 32'h1);
    pulse_sf_start();
    write_reg('h018, 32'h3FF);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 12'h0A8;
    pwdata  = 32'h0000_0011;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    repeat (3) begin
      @(negedge clk);
      checks++;
      if (pready !== 1'b0) begin
        fail("PREADY high during a reset in mid-access");
      end
    end
    psel    = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    reset_expected();
    foreach (regs[i]) begin
      if (regs[i].kind == KIND_LIVE) begin
        regs[i].reset = 0;
      end
    end
    test_reset_values();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "csr";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng              = new(seed);
    checks           = 0;
    retrain_expected = 0;
    retrain_seen     = 0;
    rst_n            = 1'b0;
    psel             = 1'b0;
    penable          = 1'b0;
    pwrite           = 1'b0;
    paddr            = '0;
    pwdata           = '0;
    pstrb            = '0;
    pprot            = '0;
    sf_start         = 1'b0;
    chain_empty      = 1'b0;
    epoch            = 2'd2;
    sync_state       = SYNC_HUNT;
    los              = 1'b0;
    blank            = 1'b0;
    acquired         = 1'b0;
    retraining       = 1'b0;
    pwr_x            = '0;
    pwr_y            = '0;
    events           = '0;
    hook_sf_start    = 1'b0;
    hook_events      = '0;
    build_map();

    test_first_clock_access();
    test_reset_values();
    test_status_inputs();
    test_read_write();
    test_unmapped();
    test_ctrl();
    test_commit();
    test_irq();
    test_counters();
    test_reset_mid_access();

    checks++;
    if (retrain_seen != retrain_expected) begin
      fail($sformatf("%0d retrain pulses for %0d requests", retrain_seen, retrain_expected));
    end
    $display("%0d checks", checks);
    $display("PASS %s", test_name);
    $finish;
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  initial begin
    clocks = 0;
    forever begin
      @(posedge clk);
      clocks++;
      if (clocks > WATCHDOG_CLOCKS) begin
        fail("watchdog expired");
      end
    end
  end

endmodule
