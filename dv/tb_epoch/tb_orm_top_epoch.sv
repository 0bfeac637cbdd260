// =============================================================================
// tb_orm_top_epoch.sv : COMMIT.epoch across a reset after a superframe start
// =============================================================================

module tb_orm_top_epoch;
  import orm_pkg::*;
  import orm_tb_common_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int RESET_HOLD     = 8;
  localparam int SETTLE_CLOCKS  = 10;
  localparam int BEAT_SPACING   = 12;
  localparam int HOLD_READS     = 8;
  localparam int WATCHDOG_BASE  = 4000;
  localparam int CLOCKS_A_BEAT  = 24;
  localparam logic [11:0] ADDR_COMMIT  = 12'h00C;
  localparam logic [31:0] COMMIT_RESET = 32'h0000_0000;
  localparam logic [31:0] EPOCH_FIRST  = 32'h0000_0010;  // epoch 1, no request

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                          i_clk;
  logic                          i_rst_n;
  logic                          i_rx_valid;
  orm_rx_vec_t                   i_rx_x;
  orm_rx_vec_t                   i_rx_y;
  logic                          o_axis_tvalid;
  logic        [AXIS_DATA_W-1:0] o_axis_tdata;
  logic        [AXIS_KEEP_W-1:0] o_axis_tkeep;
  logic                          o_axis_tlast;
  logic        [            9:0] o_axis_tuser;
  logic                          i_psel;
  logic                          i_penable;
  logic                          i_pwrite;
  logic        [           11:0] i_paddr;
  logic        [           31:0] i_pwdata;
  logic        [           31:0] o_prdata;
  logic                          o_pready;
  logic                          o_pslverr;
  logic                          o_irq;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  orm_top u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rx_valid   (i_rx_valid),
      .i_rx_x       (i_rx_x),
      .i_rx_y       (i_rx_y),
      .o_axis_tvalid(o_axis_tvalid),
      .i_axis_tready(1'b1),
      .o_axis_tdata (o_axis_tdata),
      .o_axis_tkeep (o_axis_tkeep),
      .o_axis_tlast (o_axis_tlast),
      .o_axis_tuser (o_axis_tuser),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (4'hF),
      .i_pprot      (3'b000),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_irq        (o_irq)
  );

  // ===========================================================================
  // Bus and input
  // ===========================================================================

  string test_name;
  string test_dir;
  int    stim_fd;
  int    num_lines;

  task automatic read_commit(input string when, output logic [31:0] rdata);
    int waits;
    @(negedge i_clk);
    i_psel    = 1'b1;
    i_penable = 1'b0;
    i_pwrite  = 1'b0;
    i_paddr   = ADDR_COMMIT;
    @(negedge i_clk);
    i_penable = 1'b1;
    waits     = 0;
    while (!o_pready) begin
      if (++waits > 100) tb_fail(test_name, $sformatf("COMMIT read %s never completes", when));
      @(negedge i_clk);
    end
    if (o_pslverr) tb_fail(test_name, $sformatf("COMMIT read %s ends in an error", when));
    rdata = o_prdata;
    @(negedge i_clk);
    i_psel    = 1'b0;
    i_penable = 1'b0;
  endtask

  task automatic check_commit(input string when, input logic [31:0] expected);
    logic [31:0] rdata;
    read_commit(when, rdata);
    if (rdata !== expected) begin
      tb_fail(test_name, $sformatf("COMMIT %s reads 0x%08x, expected 0x%08x", when, rdata,
                                   expected));
    end
  endtask

  task automatic drive_beat();
    int value;
    int re;
    int im;
    tb_read_int(test_name, stim_fd, "stim.txt", value);
    i_rx_valid = value != 0;
    for (int s = 0; s < SMP_PER_CLK; s++) begin
      tb_read_int(test_name, stim_fd, "stim.txt", re);
      tb_read_int(test_name, stim_fd, "stim.txt", im);
      i_rx_x[s].re = RX_W'(re);
      i_rx_x[s].im = RX_W'(im);
    end
    for (int s = 0; s < SMP_PER_CLK; s++) begin
      tb_read_int(test_name, stim_fd, "stim.txt", re);
      tb_read_int(test_name, stim_fd, "stim.txt", im);
      i_rx_y[s].re = RX_W'(re);
      i_rx_y[s].im = RX_W'(im);
    end
    @(negedge i_clk);
    i_rx_valid = 1'b0;
  endtask

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  logic done;

  initial begin : watchdog
    wait (num_lines > 0);
    repeat (WATCHDOG_BASE + CLOCKS_A_BEAT * num_lines) @(posedge i_clk);
    if (!done) tb_fail(test_name, "watchdog");
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int   meta_fd;
    int   sym_per_clk;
    int   line;
    logic [31:0] rdata;

    done       = 1'b0;
    num_lines  = 0;
    i_rst_n    = 1'b0;
    i_rx_valid = 1'b0;
    i_rx_x     = '0;
    i_rx_y     = '0;
    i_psel     = 1'b0;
    i_penable  = 1'b0;
    i_pwrite   = 1'b0;
    i_paddr    = '0;
    i_pwdata   = '0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "tb_orm_top_epoch";
    if (!$value$plusargs("dir=%s", test_dir)) tb_fail(test_name, "no +dir= given");
    tb_open(test_name, test_dir, "meta.txt", meta_fd);
    tb_read_int(test_name, meta_fd, "meta.txt", sym_per_clk);
    tb_read_int(test_name, meta_fd, "meta.txt", num_lines);
    $fclose(meta_fd);
    if (sym_per_clk != SYM_PER_CLK) tb_fail(test_name, "meta.txt is for the other build");
    tb_open(test_name, test_dir, "stim.txt", stim_fd);

    // The units take the reset through the reset pipe, so their assertions
    // start once it has arrived.
    $assertoff(0, u_dut);
    repeat (RESET_HOLD) @(negedge i_clk);
    $asserton(0, u_dut);
    i_rst_n = 1'b1;
    repeat (SETTLE_CLOCKS) @(negedge i_clk);
    check_commit("after the first reset", COMMIT_RESET);

    // One beat at a time, each read after the input unit and the framer have
    // passed it on (8 clocks), so that the framer has emitted nothing after
    // the first preamble beat when COMMIT shows its superframe start.
    line = 0;
    rdata = COMMIT_RESET;
    while (rdata == COMMIT_RESET) begin
      if (line == num_lines) tb_fail(test_name, "no superframe start in the stimulus");
      drive_beat();
      line++;
      repeat (BEAT_SPACING) @(negedge i_clk);
      read_commit($sformatf("after beat %0d", line - 1), rdata);
    end
    if (rdata !== EPOCH_FIRST) begin
      tb_fail(test_name, $sformatf("COMMIT reads 0x%08x at the first superframe start",
                                   rdata));
    end
    $display("superframe start after input beat %0d", line - 1);

    // The input stays idle, so the framer keeps that beat as its last.
    for (int n = 0; n < HOLD_READS; n++) check_commit("with the input idle", EPOCH_FIRST);

    // A reset restores the epoch, and no superframe starts after it.
    i_rst_n = 1'b0;
    repeat (RESET_HOLD) @(negedge i_clk);
    i_rst_n = 1'b1;
    repeat (SETTLE_CLOCKS) @(negedge i_clk);
    for (int n = 0; n < HOLD_READS; n++) check_commit("after the second reset", COMMIT_RESET);

    done = 1'b1;
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
