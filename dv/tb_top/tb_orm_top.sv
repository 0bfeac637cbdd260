// =============================================================================
// tb_orm_top.sv : whole chain against the model's output packets
// =============================================================================

module tb_orm_top;
  import orm_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int TUSER_W                = 10;
  localparam int TUSER_DROPPED          = 9;
  localparam int SEG_LOW                = 1;
  localparam int SEG_HIGH               = 7;
  localparam int START_RESET            = 8;
  localparam int WATCHDOG_SLACK         = 30000;
  localparam int MAX_ERRORS             = 8;
  localparam int MAX_PACKETS            = 1200;
  localparam int MAX_BEATS              = MAX_PACKETS * 48;
  localparam int MAX_APB                = 400;
  localparam int BLOCK_ID               = 32'h4F52_4D01;
  localparam logic [11:0] ADDR_ID       = 12'h000;
  localparam logic [11:0] ADDR_CNT_DROP = 12'h10C;
  localparam int RESET_CHECK_AT         = RESET_CLOCKS + 1;
  localparam int LATENCY_SEGS           = 4;
  localparam int TREADY_PATTERN         = 1;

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

  // The interrupt is not checked here.
  logic  unused_irq;
  assign unused_irq = o_irq;

  // After $fatal the time step still runs to its end in Verilator, so this
  // flag keeps the other processes from reaching the PASS line.
  logic failed = 1'b0;

  task automatic fail(input string reason);
    failed = 1'b1;
    $fatal(1, "FAIL %s: %s", test_name, reason);
  endtask

  task automatic open_file(output int fd, input string name);
    fd = $fopen({test_dir, "/", name}, "r");
    if (fd == 0) fail({"cannot open ", test_dir, "/", name});
  endtask

  task automatic read_meta();
    int fd;
    int count;
    open_file(fd, "meta.txt");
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
    open_file(fd, "expect.txt");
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
    open_file(fd, "apb.txt");
    for (int a = 0; a < num_apb; a++) begin
      count = $fscanf(fd, "%d %d %d %h", apb_line[a], apb_write[a], apb_addr[a], apb_data[a]);
      if (count != 4) fail("apb.txt is short");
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

  // Drives one access from a falling edge and returns the read data and
  // error seen in the access phase that completes.
  task automatic apb_access(input logic write, input logic [11:0] address, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error, output int waits,
                            input logic now = 1'b0);
    if (!now) @(negedge i_clk);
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
  // Input and TREADY drivers
  // ===========================================================================

  logic        running;
  logic        in_reset;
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

  int                     group;
  int                     next_packet;
  int                     packet;
  int                     beat;
  int                     received;
  int                     received_group;
  int                     skipped;
  int                     skipped_since;
  int                     errors;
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
    errors++;
    packet_errors++;
    if (errors <= MAX_ERRORS) begin
      $display(
          "mismatch %s: packet %0d (group %0d superframe %0d segment %0d) beat %0d %s expected 0x%0h seen 0x%0h",
          test_name, packet, exp_group[packet], exp_superframe[packet], exp_seg[packet], beat,
          name, expected, seen);
    end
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

  task automatic dump_links();
    if (u_dut.frm_valid) dump_beat(dump_fd[0], u_dut.frm_tag, DUMP_W'({u_dut.frm_x, u_dut.frm_y}));
    if (u_dut.cfo_valid) dump_beat(dump_fd[1], u_dut.cfo_tag, DUMP_W'({u_dut.cfo_x, u_dut.cfo_y}));
    if (u_dut.meq_valid) dump_beat(dump_fd[2], u_dut.meq_tag, DUMP_W'({u_dut.meq_x, u_dut.meq_y}));
    if (u_dut.cpr_valid) dump_beat(dump_fd[3], u_dut.cpr_tag, DUMP_W'({u_dut.cpr_x, u_dut.cpr_y}));
    if (u_dut.cpr_drift_valid) begin
      $fwrite(dump_fd[4], "%0d %0d %0d %0d %0d\n", line, $signed(u_dut.cpr_drift),
              u_dut.cpr_drift_seg, u_dut.cpr_drift_epoch, u_dut.cpr_drift_good);
    end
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
    int          next_apb;
    int          watchdog;

    if (!$value$plusargs("test=%s", test_name)) test_name = "top";
    if (!$value$plusargs("dir=%s", test_dir)) fail("no +dir");
    read_meta();
    read_expect();
    read_apb();
    open_file(stim_fd, "stim.txt");
    line_edge     = new[num_lines];

    line          = 0;
    reset_release = 1'b0;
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
    errors        = 0;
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
    i_rst_n = 1'b1;

    // identity, then the setup accesses while the chain is empty
    apb_access(1'b0, ADDR_ID, '0, rdata, error, waits);
    if (rdata !== BLOCK_ID) fail($sformatf("ID reads 0x%08x", rdata));
    next_apb = 0;
    while (next_apb < num_apb && apb_line[next_apb] < 0) begin
      apb_op(next_apb);
      next_apb++;
    end

    // traffic, with the accesses at their lines
    @(negedge i_clk);
    running  = 1'b1;
    watchdog = 0;
    fork
      begin
        while (next_apb < num_apb) begin
          @(negedge i_clk);
          if (line >= apb_line[next_apb] && !in_reset) begin
            apb_op(next_apb);
            next_apb++;
          end
        end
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
        end
      end
    join_none

    while (!(group_done && (reset_line < 0 || group == 1))) begin
      @(negedge i_clk);
      watchdog++;
      if (watchdog > num_lines + WATCHDOG_SLACK) begin
        fail($sformatf(
             "watchdog: %0d of %0d packets after %0d clocks", received, num_packets, watchdog));
      end
    end
    running = 1'b0;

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
    if (!failed) $display("PASS %s", test_name);
    $finish;
  end

endmodule
