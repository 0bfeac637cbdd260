// =============================================================================
// tb_orm_top.sv : whole chain against the model's output packets
// =============================================================================

module tb_orm_top;
  import orm_pkg::*;
  import orm_csr_pkg::*;
  import orm_mon_pkg::*;
  import orm_tb_common_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int TUSER_W                = 10;
  localparam int TUSER_DROPPED          = 9;
  localparam int TUSER_INVALID          = 8;
  localparam int SEG_LOW                = 1;
  localparam int SEG_HIGH               = 7;
  localparam int START_RESET            = 8;
  localparam int WATCHDOG_SLACK         = 30000;
  localparam int MAX_ERRORS             = 8;
  localparam int MAX_PACKETS            = 3200;
  localparam int MAX_BEATS              = MAX_PACKETS * 48;
  localparam int MAX_APB                = 400;
  localparam int RESET_CHECK_AT         = RESET_CLOCKS + 1;
  localparam int LATENCY_SEGS           = 4;
  localparam int TREADY_PATTERN         = 1;
  localparam int MAX_SNAPS              = 64;
  localparam int POLL_CLOCKS            = 256;
  localparam int RESET_QUIET            = 200;

  // Every cause but the spare bit of the monitor's causes
  localparam orm_csr_irq_t IRQ_SPARE    = orm_csr_irq_t'(1) << (IRQ_MON + 1 + NUM_POL);
  localparam logic [31:0] IRQ_ALL       = 32'(~IRQ_SPARE);
  localparam logic [31:0] SNAP_CAUSES   = IRQ_ALL & ~((32'(1) << IRQ_MON) - 1);
  localparam orm_csr_addr_t ADDR_CNT_DROP = ADDR_CNT + orm_csr_addr_t'(WORD_BYTES * EV_DROP);

  function automatic orm_csr_addr_t counter_addr(input orm_csr_addr_t base, input int k);
    return base + orm_csr_addr_t'(WORD_BYTES * k);
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                          i_clk;
  logic                          i_rst_n;
  logic                          i_rx_valid;
  orm_rx_vec_t                   i_rx_x;
  orm_rx_vec_t                   i_rx_y;
  logic                          o_axis_tvalid;
  logic                          i_axis_tready;
  logic        [AXIS_DATA_W-1:0] o_axis_tdata;
  logic        [AXIS_KEEP_W-1:0] o_axis_tkeep;
  logic                          o_axis_tlast;
  logic        [    TUSER_W-1:0] o_axis_tuser;
  logic                          i_psel;
  logic                          i_penable;
  logic                          i_pwrite;
  logic        [           11:0] i_paddr;
  logic        [           31:0] i_pwdata;
  logic        [            3:0] i_pstrb;
  logic        [            2:0] i_pprot;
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
      .i_axis_tready(i_axis_tready),
      .o_axis_tdata (o_axis_tdata),
      .o_axis_tkeep (o_axis_tkeep),
      .o_axis_tlast (o_axis_tlast),
      .o_axis_tuser (o_axis_tuser),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_irq        (o_irq)
  );

  // ===========================================================================
  // Files
  // ===========================================================================

  string test_name;
  string test_dir;

  int    meta_sym_per_clk;
  int    num_lines;
  int    num_packets;
  int    group0_packets;
  int    group0_required;
  int    reset_line;
  int    reset_clocks;
  int    tready_mode;
  int    tready_percent;
  int    tready_seed;
  int    random_from;
  int    random_to;
  int    hold_from;
  int    hold_clocks;
  int    latency_limit;
  int    check_drops;
  int    num_apb;

  int    stim_fd;

  // With +dump=FILE every accepted output beat is written to FILE.
  int    out_fd = 0;

  // With +recover_line=N the first valid packet whose data starts after
  // input line N is reported.
  int    recover_line = -1;
  logic  recover_seen = 1'b0;

  task automatic fail(input string reason);
    tb_fail(test_name, reason);
  endtask

  task automatic read_meta();
    int fd;
    int count;
    tb_open(test_name, test_dir, "meta.txt", fd);
    count = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        meta_sym_per_clk,
        num_lines,
        num_packets,
        group0_packets,
        group0_required,
        reset_line,
        reset_clocks,
        tready_mode,
        tready_percent,
        tready_seed,
        random_from,
        random_to,
        hold_from,
        hold_clocks,
        latency_limit,
        check_drops,
        num_apb
    );
    if (count != 17) fail("meta.txt is short");
    if (meta_sym_per_clk != SYM_PER_CLK) fail("meta.txt is for the other build");
    if (num_packets > MAX_PACKETS) fail("more packets than the testbench holds");
    if (num_apb > MAX_APB) fail("more APB accesses than the testbench holds");
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Expected packets
  // ---------------------------------------------------------------------------

  int                     exp_group      [MAX_PACKETS];
  int                     exp_superframe [MAX_PACKETS];
  int                     exp_seg        [MAX_PACKETS];
  int                     exp_tuser      [MAX_PACKETS];
  int                     exp_first_input[MAX_PACKETS];
  int                     exp_last_input [MAX_PACKETS];
  int                     exp_beats      [MAX_PACKETS];
  int                     exp_beat_base  [MAX_PACKETS];
  logic [AXIS_DATA_W-1:0] exp_tdata      [  MAX_BEATS];
  logic [AXIS_KEEP_W-1:0] exp_tkeep      [  MAX_BEATS];
  logic                   exp_tlast      [  MAX_BEATS];

  task automatic read_expect();
    int fd;
    int count;
    int base;
    int last;
    tb_open(test_name, test_dir, "expect.txt", fd);
    base = 0;
    for (int p = 0; p < num_packets; p++) begin
      count = $fscanf(
          fd,
          "%d %d %d %d %d %d %d",
          exp_group[p],
          exp_superframe[p],
          exp_seg[p],
          exp_tuser[p],
          exp_first_input[p],
          exp_last_input[p],
          exp_beats[p]
      );
      if (count != 7) fail("expect.txt is short");
      exp_beat_base[p] = base;
      for (int b = 0; b < exp_beats[p]; b++) begin
        if (base >= MAX_BEATS) fail("more beats than the testbench holds");
        count = $fscanf(fd, "%h %h %d", exp_tdata[base], exp_tkeep[base], last);
        if (count != 3) fail("expect.txt is short");
        exp_tlast[base] = last != 0;
        base++;
      end
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // APB accesses
  // ---------------------------------------------------------------------------

  int          apb_line [MAX_APB];
  int          apb_write[MAX_APB];
  int          apb_addr [MAX_APB];
  logic [31:0] apb_data [MAX_APB];

  task automatic read_apb();
    int fd;
    int count;
    tb_open(test_name, test_dir, "apb.txt", fd);
    for (int a = 0; a < num_apb; a++) begin
      count = $fscanf(fd, "%d %d %d %h", apb_line[a], apb_write[a], apb_addr[a], apb_data[a]);
      if (count != 4) fail("apb.txt is short");
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Monitor snapshots and settings
  // ---------------------------------------------------------------------------

  int          mon_thr        [NUM_CNT];
  logic [31:0] mon_floor;
  int          mon_groups;
  int          snap_total     [2];
  int          frm_relock     [2];
  int          frm_lof        [2];
  int          frm_missed     [2];
  int          snap_valid_x   [2][MAX_SNAPS];
  int          snap_valid_y   [2][MAX_SNAPS];
  int          snap_snr_x     [2][MAX_SNAPS];
  int          snap_snr_y     [2][MAX_SNAPS];
  int          snap_slip      [2][MAX_SNAPS];
  int          snap_pilot_fail[2][MAX_SNAPS];
  int          snap_pilot_err [2][MAX_SNAPS];
  logic [31:0] snap_causes    [2][MAX_SNAPS];

  task automatic read_monitor();
    int fd;
    int count;
    int g;
    int seq;
    tb_open(test_name, test_dir, "mon.txt", fd);
    for (int k = 0; k < NUM_CNT; k++) begin
      count = $fscanf(fd, "%d", mon_thr[k]);
      if (count != 1) fail("mon.txt is short");
    end
    count = $fscanf(fd, "%h %d", mon_floor, mon_groups);
    if (count != 2 || mon_groups < 1 || mon_groups > 2) fail("mon.txt is short");
    for (int group_index = 0; group_index < 2; group_index++) begin
      snap_total[group_index] = 0;
      frm_relock[group_index] = 0;
      frm_lof[group_index]    = 0;
      frm_missed[group_index] = 0;
    end
    for (int group_index = 0; group_index < mon_groups; group_index++) begin
      count = $fscanf(fd, "%d %d %d %d", snap_total[group_index], frm_relock[group_index],
                      frm_lof[group_index], frm_missed[group_index]);
      if (count != 4) fail("mon.txt is short");
      if (snap_total[group_index] >= MAX_SNAPS) fail("more snapshots than the testbench holds");
    end
    for (int group_index = 0; group_index < mon_groups; group_index++) begin
      for (int n = 0; n < snap_total[group_index]; n++) begin
        count = $fscanf(fd, "%d %d", g, seq);
        if (count != 2 || g != group_index || seq != n + 1) fail("mon.txt is out of order");
        count = $fscanf(fd, "%d %d %d %d %d %d %d %h", snap_valid_x[g][seq], snap_valid_y[g][seq],
                        snap_snr_x[g][seq], snap_snr_y[g][seq], snap_slip[g][seq],
                        snap_pilot_fail[g][seq], snap_pilot_err[g][seq], snap_causes[g][seq]);
        if (count != 8) fail("mon.txt is short");
      end
    end
    $fclose(fd);
  endtask

  // ===========================================================================
  // Clock count and APB master
  // ===========================================================================

  int cycle;
  int line;
  int line_edge[];
  logic reset_release;
  logic apb_idle;
  int   next_apb;

  // o_irq in the clock whose register values a read returns
  logic irq_at_setup;

  // Drives one access from a falling edge and returns the read data and
  // error seen in the access phase that completes.
  task automatic apb_access(input logic write, input logic [11:0] address, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error, output int waits,
                            input logic now = 1'b0);
    if (!now) @(negedge i_clk);
    irq_at_setup = o_irq;
    i_psel    = 1'b1;
    i_penable = 1'b0;
    i_pwrite  = write;
    i_paddr   = address;
    i_pwdata  = wdata;
    i_pstrb   = 4'hF;
    @(negedge i_clk);
    i_penable = 1'b1;
    waits     = 0;
    while (!o_pready) begin
      waits++;
      if (waits > 1000) fail("APB access never completes");
      @(negedge i_clk);
    end
    rdata = o_prdata;
    error = o_pslverr;
    @(negedge i_clk);
    i_psel    = 1'b0;
    i_penable = 1'b0;
  endtask

  task automatic apb_op(input int index);
    logic [31:0] rdata;
    logic        error;
    int          waits;
    apb_access(apb_write[index] != 0, 12'(apb_addr[index]), apb_data[index], rdata, error, waits);
    if (error) fail($sformatf("APB access %0d to 0x%03x ends in an error", index, apb_addr[index]));
    if (waits != 0) fail($sformatf("o_pready low in APB access %0d outside reset", index));
    if (apb_write[index] == 0 && rdata !== apb_data[index]) begin
      fail($sformatf(
           "APB read of 0x%03x: expected 0x%08x, seen 0x%08x",
           apb_addr[index],
           apb_data[index],
           rdata
           ));
    end
  endtask

  // ===========================================================================
  // Monitor and interrupt checks
  // ===========================================================================

  // Every POLL_CLOCKS the snapshot sequence number and IRQ_STATUS are read.
  // A new snapshot is read whole and compared with the model, and the
  // snapshot causes in IRQ_STATUS with those the model gives for the
  // snapshots since the last clear. IRQ_STATUS is cleared right after it is
  // read, and a second SF_SEQ read shows whether a snapshot fell in between,
  // in which case its causes are left unchecked.
  int          poll_group;
  int          seq_seen;
  int          cleared_upto;
  logic        uncertain;
  logic        seq_gap;
  int          snaps_compared;
  int          sf_sum   [NUM_CNT];
  logic [31:0] irq_seen;
  logic        post_reset_done;

  // shared with the drivers and the output monitor below
  logic        in_reset;
  int          group;
  int          skipped;

  task automatic bus_read(input logic [11:0] address, output logic [31:0] rdata);
    logic error;
    int   waits;
    apb_access(1'b0, address, '0, rdata, error, waits);
    if (error || waits != 0) fail($sformatf("read of 0x%03x: error or wait", address));
  endtask

  task automatic bus_write(input logic [11:0] address, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic        error;
    int          waits;
    apb_access(1'b1, address, wdata, rdata, error, waits);
    if (error || waits != 0 || rdata != 0) begin
      fail($sformatf("write of 0x%03x: error, wait or read data", address));
    end
  endtask

  task automatic monitor_setup();
    poll_group   = group;
    seq_seen     = 0;
    cleared_upto = 0;
    uncertain    = 1'b0;
    seq_gap      = 1'b0;
    foreach (sf_sum[k]) sf_sum[k] = 0;
    bus_write(ADDR_IRQ_MASK, IRQ_ALL);
    for (int k = 0; k < NUM_CNT; k++) bus_write(counter_addr(ADDR_SF_THR, k), 32'(mon_thr[k]));
    bus_write(ADDR_SNR_FLOOR, mon_floor);
  endtask

  function automatic logic [31:0] snap_word(input logic [15:0] snr_x, input logic [15:0] snr_y);
    return {snr_y, snr_x};
  endfunction

  task automatic compare_snapshot(input logic [31:0] seq_word);
    int          seq;
    logic [31:0] count_word[NUM_CNT];
    logic [31:0] snr_word;
    logic [31:0] expected;
    seq = int'(seq_word[15:0]);
    for (int k = 0; k < NUM_CNT; k++) begin
      bus_read(counter_addr(ADDR_SF_CNT, k), count_word[k]);
      sf_sum[k] += int'(count_word[k]);
    end
    bus_read(ADDR_SF_SNR, snr_word);
    if (seq > snap_total[poll_group]) return;
    $display("snapshot %0d of group %0d: SNR 0x%08x, %0d pilot errors", seq, poll_group, snr_word,
             count_word[CNT_PILOT_ERR]);
    if (seq_word[17:16] !== {1'(snap_valid_y[poll_group][seq]), 1'(snap_valid_x[poll_group][seq])})
      fail($sformatf("snapshot %0d: SF_SEQ 0x%08x, SNR valid flags differ", seq, seq_word));
    expected = snap_word(16'(snap_snr_x[poll_group][seq]), 16'(snap_snr_y[poll_group][seq]));
    if (snr_word !== expected) begin
      fail($sformatf("snapshot %0d: SF_SNR 0x%08x, expected 0x%08x", seq, snr_word, expected));
    end
    if (count_word[EV_SLIP] != 32'(snap_slip[poll_group][seq]) ||
        count_word[EV_PILOT_FAIL] != 32'(snap_pilot_fail[poll_group][seq]) ||
        count_word[CNT_PILOT_ERR] != 32'(snap_pilot_err[poll_group][seq])) begin
      fail($sformatf("snapshot %0d: slips %0d, failed checks %0d, pilot errors %0d, expected %0d %0d %0d",
                     seq, count_word[EV_SLIP], count_word[EV_PILOT_FAIL],
                     count_word[CNT_PILOT_ERR], snap_slip[poll_group][seq],
                     snap_pilot_fail[poll_group][seq], snap_pilot_err[poll_group][seq]));
    end
    snaps_compared++;
  endtask

  task automatic poll();
    logic [31:0] first_seq;
    logic [31:0] status;
    logic [31:0] second_seq;
    logic [31:0] expected;
    logic        known;
    int          first;
    int          second;
    if (poll_group != group) monitor_setup();

    bus_read(ADDR_SF_SEQ, first_seq);
    bus_read(ADDR_IRQ_STATUS, status);
    if (irq_at_setup !== ((status & IRQ_ALL) != 0)) begin
      fail($sformatf("o_irq %b with IRQ_STATUS 0x%08x and every cause enabled", irq_at_setup,
                     status));
    end
    irq_seen |= status;
    if (status != 0) bus_write(ADDR_IRQ_STATUS, status);
    bus_read(ADDR_SF_SEQ, second_seq);
    first  = int'(first_seq[15:0]);
    second = int'(second_seq[15:0]);
    if (first == second && first_seq !== second_seq) fail("SF_SEQ flags changed within a snapshot");

    if (first == second && !uncertain) begin
      expected = '0;
      known    = 1'b1;
      for (int seq = cleared_upto + 1; seq <= first; seq++) begin
        if (seq > snap_total[poll_group]) known = 1'b0;
        else expected |= snap_causes[poll_group][seq];
      end
      if (known && (status & SNAP_CAUSES) !== expected) begin
        fail($sformatf("IRQ_STATUS 0x%08x after snapshot %0d, expected causes 0x%08x", status,
                       first, expected));
      end
    end
    uncertain    = first != second;
    cleared_upto = second;

    if (second != seq_seen) begin
      if (second != seq_seen + 1) seq_gap = 1'b1;
      compare_snapshot(second_seq);
      seq_seen = second;
    end
  endtask

  function automatic logic poll_allowed();
    if (in_reset) return 1'b0;
    if (reset_line >= 0 && !reset_release && line + RESET_QUIET >= reset_line) return 1'b0;
    if (reset_release && !post_reset_done) return 1'b0;
    return 1'b1;
  endfunction

  task automatic final_monitor_checks();
    logic [31:0] total[NUM_CNT];
    logic [31:0] status;
    int          model_sum;
    logic        any_relock;
    logic        any_lof;
    logic        any_slip;
    logic        any_snap;
    logic        commit_written;

    poll();
    for (int k = 0; k < NUM_CNT; k++) bus_read(counter_addr(ADDR_CNT, k), total[k]);
    $display("totals: relock %0d lof %0d missed %0d drop %0d slip %0d pilot fail %0d pilot errors %0d",
             total[EV_RELOCK], total[EV_LOF], total[EV_MISSED], total[EV_DROP], total[EV_SLIP],
             total[EV_PILOT_FAIL],
             total[CNT_PILOT_ERR]);
    $display("%0d snapshots compared, IRQ_STATUS bits seen 0x%08x", snaps_compared, irq_seen);

    // snapshots
    if (snap_total[poll_group] > 0 && snaps_compared == 0) fail("no snapshot was compared");
    if (!seq_gap) begin
      for (int k = 0; k < NUM_CNT; k++) begin
        if (32'(sf_sum[k]) > total[k]) fail($sformatf("snapshots of counter %0d exceed its total", k));
      end
    end

    // totals of the framer's events and of the reports the model closes
    if (total[EV_RELOCK] != 32'(frm_relock[poll_group]) ||
        total[EV_LOF] != 32'(frm_lof[poll_group]) ||
        total[EV_MISSED] != 32'(frm_missed[poll_group])) begin
      fail($sformatf("CNT_RELOCK, CNT_LOF, CNT_MISSED differ from the model (%0d %0d %0d)",
                     frm_relock[poll_group], frm_lof[poll_group], frm_missed[poll_group]));
    end
    if (tready_mode != TREADY_PATTERN && total[EV_DROP] != 0) begin
      fail("CNT_DROP counts with TREADY high");
    end
    for (int k = EV_SLIP; k <= CNT_PILOT_ERR; k++) begin
      if (k != EV_SLIP && k != EV_PILOT_FAIL && k != CNT_PILOT_ERR) continue;
      model_sum = 0;
      for (int seq = 1; seq <= snap_total[poll_group]; seq++) begin
        case (k)
          EV_SLIP:       model_sum += snap_slip[poll_group][seq];
          EV_PILOT_FAIL: model_sum += snap_pilot_fail[poll_group][seq];
          default:        model_sum += snap_pilot_err[poll_group][seq];
        endcase
      end
      if (total[k] < 32'(model_sum)) fail($sformatf("total %0d below the model's closes", k));
    end

    // event causes over the whole run
    any_relock     = 1'b0;
    any_lof        = 1'b0;
    any_slip       = 1'b0;
    any_snap       = 1'b0;
    commit_written = 1'b0;
    for (int g = 0; g < mon_groups; g++) begin
      any_relock |= frm_relock[g] != 0;
      any_lof    |= frm_lof[g] != 0;
      any_snap   |= snap_total[g] != 0;
      for (int seq = 1; seq <= snap_total[g]; seq++) any_slip |= snap_slip[g][seq] != 0;
    end
    for (int a = 0; a < num_apb; a++) begin
      commit_written |= apb_write[a] != 0 && apb_addr[a] == int'(ADDR_COMMIT);
    end
    if (irq_seen[IRQ_LOCK] !== any_relock) fail("IRQ_STATUS.lock differs from the model's locks");
    if (irq_seen[IRQ_LOF] !== any_lof) fail("IRQ_STATUS.lof differs from the model's losses");
    if (any_slip && !irq_seen[IRQ_SLIP]) fail("IRQ_STATUS.slip not seen");
    if (any_snap && !irq_seen[IRQ_MON]) fail("IRQ_STATUS.snap not seen");
    if (commit_written && !irq_seen[IRQ_COMMIT]) fail("IRQ_STATUS.commit not seen");
    if (irq_seen[IRQ_DROP] !== (check_drops != 0 && skipped != 0)) begin
      fail("IRQ_STATUS.drop differs from the dropped segments");
    end

    // o_irq follows the cleared status and the mask
    bus_write(ADDR_IRQ_STATUS, IRQ_ALL);
    bus_read(ADDR_IRQ_STATUS, status);
    if (status != 0 || irq_at_setup !== 1'b0) fail("o_irq or IRQ_STATUS set after the clear");
    bus_write(ADDR_IRQ_MASK, 0);
  endtask

  // ===========================================================================
  // Input and TREADY drivers
  // ===========================================================================

  logic        running;
  int          reset_left;
  logic [31:0] ready_state;

  function automatic logic [31:0] xorshift(input logic [31:0] value);
    logic [31:0] next;
    next = value ^ (value << 13);
    next = next ^ (next >> 17);
    return next ^ (next << 5);
  endfunction

  task automatic drive_line();
    int value;
    int count;
    logic signed [RX_W-1:0] sample_re;
    logic signed [RX_W-1:0] sample_im;
    count = $fscanf(stim_fd, "%d", value);
    if (count != 1) fail($sformatf("stim.txt ends at line %0d", line));
    i_rx_valid = value != 0;
    for (int s = 0; s < SMP_PER_CLK; s++) begin
      count = $fscanf(stim_fd, "%d %d", sample_re, sample_im);
      i_rx_x[s].re = sample_re;
      i_rx_x[s].im = sample_im;
    end
    for (int s = 0; s < SMP_PER_CLK; s++) begin
      count = $fscanf(stim_fd, "%d %d", sample_re, sample_im);
      i_rx_y[s].re = sample_re;
      i_rx_y[s].im = sample_im;
    end
    if (count != 2) fail($sformatf("stim.txt line %0d is short", line));
  endtask

  function automatic logic ready_at(input int at);
    if (tready_mode != TREADY_PATTERN) return 1'b1;
    if (at >= hold_from && at < hold_from + hold_clocks) return 1'b0;
    if (at >= random_from && at < random_to) return (ready_state % 100) < tready_percent;
    return 1'b1;
  endfunction

  // ===========================================================================
  // Output monitor
  // ===========================================================================

  int                     next_packet;
  int                     packet;
  int                     beat;
  int                     received;
  int                     received_group;
  int                     skipped_since;
  int                     packet_errors;
  int                     latency_first  [LATENCY_SEGS];
  int                     latency_last   [LATENCY_SEGS];
  logic                   latency_seen   [LATENCY_SEGS];
  logic                   group_done;

  logic                   held_valid;
  logic [AXIS_DATA_W-1:0] held_tdata;
  logic [AXIS_KEEP_W-1:0] held_tkeep;
  logic                   held_tlast;
  logic [    TUSER_W-1:0] held_tuser;

  function automatic int latency_slot(input int seg);
    case (seg)
      126:     return 0;
      127:     return 1;
      0:       return 2;
      1:       return 3;
      default: return -1;
    endcase
  endfunction

  task automatic report_mismatch(input string name, input logic [AXIS_DATA_W-1:0] expected,
                                 input logic [AXIS_DATA_W-1:0] seen);
    packet_errors++;
    tb_mismatch(test_name, $sformatf(
                "packet %0d (group %0d superframe %0d segment %0d) beat %0d", packet,
                exp_group[packet], exp_superframe[packet], exp_seg[packet], beat), name,
                $sformatf("0x%0h", expected), $sformatf("0x%0h", seen));
  endtask

  // Picks the expected packet of a first beat. Under back-pressure whole
  // segments can be missing, so the segment index in TUSER is searched.
  task automatic start_packet();
    int missing;
    missing = 0;
    packet  = next_packet;
    if (check_drops != 0) begin
      while (packet < num_packets && exp_group[packet] == group &&
             exp_seg[packet] != int'(o_axis_tuser[SEG_HIGH:SEG_LOW])) begin
        packet++;
        missing++;
      end
    end
    if (packet >= num_packets || exp_group[packet] != group) begin
      fail($sformatf(
           "packet %0d of group %0d (TUSER 0x%03x) was not expected",
           received_group,
           group,
           o_axis_tuser
           ));
    end
    skipped += missing;
    skipped_since += missing;
    packet_errors = 0;
  endtask

  task automatic check_beat();
    int                 slot;
    logic [TUSER_W-1:0] tuser_expected;
    tuser_expected = TUSER_W'(exp_tuser[packet]);
    if (check_drops != 0) tuser_expected[TUSER_DROPPED] = skipped_since != 0;
    if (beat >= exp_beats[packet]) fail($sformatf("packet %0d is longer than expected", packet));
    if (o_axis_tuser !== tuser_expected) begin
      report_mismatch("TUSER", AXIS_DATA_W'(tuser_expected), AXIS_DATA_W'(o_axis_tuser));
    end
    if (o_axis_tdata !== exp_tdata[exp_beat_base[packet]+beat]) begin
      report_mismatch("TDATA", exp_tdata[exp_beat_base[packet]+beat], o_axis_tdata);
    end
    if (o_axis_tkeep !== exp_tkeep[exp_beat_base[packet]+beat]) begin
      report_mismatch("TKEEP", AXIS_DATA_W'(exp_tkeep[exp_beat_base[packet]+beat]),
                      AXIS_DATA_W'(o_axis_tkeep));
    end
    if (o_axis_tlast !== exp_tlast[exp_beat_base[packet]+beat]) begin
      report_mismatch("TLAST", AXIS_DATA_W'(exp_tlast[exp_beat_base[packet]+beat]),
                      AXIS_DATA_W'(o_axis_tlast));
    end

    slot = latency_slot(exp_seg[packet]);
    if (slot >= 0 && tready_mode != TREADY_PATTERN && !latency_seen[slot]) begin
      if (beat == 0) latency_first[slot] = cycle + 1 - line_edge[exp_first_input[packet]];
      if (beat == exp_beats[packet] - 1) begin
        latency_last[slot] = cycle + 1 - line_edge[exp_last_input[packet]];
        latency_seen[slot] = 1'b1;
      end
    end

    if (beat == exp_beats[packet] - 1) begin
      if (packet_errors != 0) fail($sformatf("packet %0d differs from the model", packet));
      if (recover_line >= 0 && !recover_seen && !o_axis_tuser[TUSER_INVALID] &&
          exp_first_input[packet] >= recover_line) begin
        $display("recovery: first valid packet after line %0d, last data symbol at input line %0d",
                 recover_line, exp_last_input[packet]);
        recover_seen = 1'b1;
      end
      received++;
      received_group++;
      skipped_since = 0;
      beat          = 0;
      next_packet   = packet + 1;
      if (next_packet >= num_packets || exp_group[next_packet] != group) group_done = 1'b1;
    end else begin
      beat++;
    end
  endtask

  // ===========================================================================
  // Clock-by-clock driver and monitor
  // ===========================================================================

  task automatic clock_step();
    begin
      logic take;

      // The clock is half a period past the count of rising edges.
      cycle = int'($time / 2);

      // reset in mid-traffic, released before the line after it is driven
      if (in_reset && reset_left == 0) begin
        in_reset      = 1'b0;
        i_rst_n       = 1'b1;
        reset_release = 1'b1;
        if (received_group < group0_required) begin
          fail($sformatf("%0d of %0d packets before the reset", received_group, group0_required));
        end
        group          = 1;
        group_done     = group0_packets == num_packets;
        next_packet    = group0_packets;
        beat           = 0;
        received_group = 0;
        skipped_since  = 0;
      end
      if (line == reset_line) begin
        in_reset   = 1'b1;
        reset_left = reset_clocks;
        i_rst_n    = 1'b0;
      end

      if (in_reset && reset_left < reset_clocks - RESET_CHECK_AT && o_axis_tvalid) begin
        fail($sformatf("o_axis_tvalid high in reset at line %0d", line));
      end

      // input
      if (line < num_lines) begin
        drive_line();
        line_edge[line] = cycle + 1;
      end else begin
        i_rx_valid = 1'b0;
      end

      // A beat offered and not taken must stay, unchanged.
      if (held_valid && !in_reset) begin
        if (!o_axis_tvalid || o_axis_tdata !== held_tdata || o_axis_tkeep !== held_tkeep ||
            o_axis_tlast !== held_tlast || o_axis_tuser !== held_tuser) begin
          fail($sformatf("AXI4-Stream beat changed before it was taken, line %0d", line));
        end
      end

      // output
      ready_state   = xorshift(ready_state);
      i_axis_tready = ready_at(line);
      take          = o_axis_tvalid && i_axis_tready && !in_reset;
      held_valid    = o_axis_tvalid && !i_axis_tready && !in_reset;
      held_tdata    = o_axis_tdata;
      held_tkeep    = o_axis_tkeep;
      held_tlast    = o_axis_tlast;
      held_tuser    = o_axis_tuser;
      if (take && out_fd != 0) begin
        $fwrite(out_fd, "%0d %0h %0h %0d %0h\n", cycle, o_axis_tdata, o_axis_tkeep, o_axis_tlast,
                o_axis_tuser);
      end
      if (take && !group_done) begin
        if (beat == 0) start_packet();
        check_beat();
      end

      if (in_reset) reset_left--;
      line++;
    end
  endtask

  initial begin
    forever begin
      @(negedge i_clk);
      if (running) clock_step();
    end
  end

  // ===========================================================================
  // Link dump
  // ===========================================================================

  // With +dump_links every beat of links B to E is written to the test
  // folder, so the first unit whose output leaves the model can be found.
  int dump_fd[5];

  localparam int DUMP_W = 4 * SMP_PER_CLK * DROT_W;

  task automatic dump_beat(input int fd, input logic [TAG_W-1:0] tag,
                           input logic [DUMP_W-1:0] data);
    $fwrite(fd, "%0d %0h %0h\n", line, tag, data);
  endtask

  // A netlist has no links to dump, so the task is empty in a netlist run.
  task automatic dump_links();
`ifndef ORM_NETLIST
    if (u_dut.frm_valid) dump_beat(dump_fd[0], u_dut.frm_tag, DUMP_W'({u_dut.frm_x, u_dut.frm_y}));
    if (u_dut.cfo_valid) dump_beat(dump_fd[1], u_dut.cfo_tag, DUMP_W'({u_dut.cfo_x, u_dut.cfo_y}));
    if (u_dut.meq_valid) dump_beat(dump_fd[2], u_dut.meq_tag, DUMP_W'({u_dut.meq_x, u_dut.meq_y}));
    if (u_dut.cpr_valid) dump_beat(dump_fd[3], u_dut.cpr_tag, DUMP_W'({u_dut.cpr_x, u_dut.cpr_y}));
    if (u_dut.cpr_drift_valid) begin
      $fwrite(dump_fd[4], "%0d %0d %0d %0d %0d\n", line, $signed(u_dut.cpr_drift),
              u_dut.cpr_drift_seg, u_dut.cpr_drift_epoch, u_dut.cpr_drift_good);
    end
`endif
  endtask

  initial begin
    if ($test$plusargs("dump_links")) begin
      static string names[5] = '{"link_b", "link_c", "link_d", "link_e", "drift"};
      if (!$value$plusargs("dir=%s", test_dir)) test_dir = ".";
      foreach (names[k]) dump_fd[k] = $fopen({test_dir, "/", names[k], ".txt"}, "w");
      forever begin
        @(negedge i_clk);
        if (running) dump_links();
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    logic [31:0] rdata;
    logic        error;
    int          waits;
    int          next_poll;
    int          watchdog;

    if (!$value$plusargs("test=%s", test_name)) test_name = "top";
    if (!$value$plusargs("dir=%s", test_dir)) fail("no +dir");
    read_meta();
    read_expect();
    read_apb();
    read_monitor();
    tb_open(test_name, test_dir, "stim.txt", stim_fd);
    line_edge     = new[num_lines];
    begin
      string out_name;
      if (!$value$plusargs("recover_line=%d", recover_line)) recover_line = -1;
      if ($value$plusargs("dump=%s", out_name)) begin
        out_fd = $fopen(out_name, "w");
        if (out_fd == 0) fail({"cannot open ", out_name});
      end
    end

    line          = 0;
    reset_release = 1'b0;
    post_reset_done = 1'b0;
    apb_idle      = 1'b0;
    irq_seen      = '0;
    snaps_compared = 0;
    held_valid    = 1'b0;
    running       = 1'b0;
    in_reset      = 1'b0;
    group         = 0;
    group_done    = num_packets == 0;
    next_packet   = 0;
    beat          = 0;
    received      = 0;
    skipped       = 0;
    skipped_since = 0;
    tb_mismatch_limits(MAX_ERRORS, 0);
    ready_state   = 32'(tready_seed) | 32'h1;
    foreach (latency_seen[s]) latency_seen[s] = 1'b0;

    // The units take the reset through the reset pipe, so it is unknown to
    // them for its first clocks: their assertions start once it has arrived.
    $assertoff(0, u_dut);
    i_rst_n       = 1'b0;
    i_rx_valid    = 1'b0;
    i_rx_x        = '0;
    i_rx_y        = '0;
    i_axis_tready = 1'b1;
    i_psel        = 1'b0;
    i_penable     = 1'b0;
    i_pwrite      = 1'b0;
    i_paddr       = '0;
    i_pwdata      = '0;
    i_pstrb       = '0;
    i_pprot       = '0;

    repeat (START_RESET) @(negedge i_clk);
    $asserton(0, u_dut);

    // Handshake and interrupt outputs must be known once the reset has
    // reached every unit, also on a netlist started from X.
    if ($isunknown({o_axis_tvalid, o_pready, o_pslverr, o_irq})) begin
      fail("control output unknown at the end of the reset");
    end
    i_rst_n = 1'b1;

    // identity, then the setup accesses while the chain is empty
    apb_access(1'b0, ADDR_ID, '0, rdata, error, waits);
    if (rdata !== BLOCK_ID) fail($sformatf("ID reads 0x%08x", rdata));
    next_apb = 0;
    while (next_apb < num_apb && apb_line[next_apb] < 0) begin
      apb_op(next_apb);
      next_apb++;
    end
    monitor_setup();

    // traffic, with the accesses at their lines and the monitor polls between
    @(negedge i_clk);
    running  = 1'b1;
    watchdog = 0;
    fork
      begin
        next_poll = 0;
        while (running) begin
          @(negedge i_clk);
          if (next_apb < num_apb && line >= apb_line[next_apb] && !in_reset) begin
            apb_op(next_apb);
            next_apb++;
          end else if (cycle >= next_poll && poll_allowed()) begin
            poll();
            next_poll = cycle + POLL_CLOCKS;
          end
        end
        apb_idle = 1'b1;
      end
      begin
        if (reset_line >= 0) begin
          // an access on the first clock after the reset waits for the
          // register unit and then completes
          wait (reset_release);
          apb_access(1'b0, ADDR_ID, '0, rdata, error, waits, 1'b1);
          if (rdata !== BLOCK_ID || error) fail("access after the reset returned wrong data");
          if (waits == 0) fail("access after the reset completed at once");
          $display("access after the reset: %0d wait clocks", waits);
          post_reset_done = 1'b1;
        end
      end
    join_none

    // The run ends once every packet has arrived and every access has run.
    while (!(group_done && (reset_line < 0 || group == 1) && next_apb >= num_apb)) begin
      @(negedge i_clk);
      watchdog++;
      if (watchdog > num_lines + WATCHDOG_SLACK) begin
        fail($sformatf(
             "watchdog: %0d of %0d packets after %0d clocks", received, num_packets, watchdog));
      end
    end
    running = 1'b0;
    wait (apb_idle);
    if (next_apb != num_apb) fail($sformatf("%0d APB accesses never ran", num_apb - next_apb));
    final_monitor_checks();

    // drops are counted, and only the missing segments
    if (check_drops != 0) begin
      apb_access(1'b0, ADDR_CNT_DROP, '0, rdata, error, waits);
      $display("segments dropped: %0d missing, CNT_DROP %0d", skipped, rdata);
      if (rdata != 32'(skipped)) fail("CNT_DROP differs from the missing segments");
      if (skipped == 0) fail("no segment was dropped");
    end

    for (int s = 0; s < LATENCY_SEGS; s++) begin
      if (latency_seen[s]) begin
        $display("latency segment %0d: first data symbol %0d clocks, last %0d clocks",
                 s < 2 ? 126 + s : s - 2, latency_first[s], latency_last[s]);
        if (latency_limit > 0 &&
            (latency_first[s] > latency_limit || latency_last[s] > latency_limit)) begin
          fail($sformatf("latency above %0d clocks", latency_limit));
        end
      end
    end
    $display("%0d packets compared, %0d missing", received, skipped);
    if (out_fd != 0) $fclose(out_fd);
    tb_check_mismatches(test_name);
    if (!tb_failed) $display("PASS %s", test_name);
    $finish;
  end

endmodule
