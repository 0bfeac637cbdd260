// =============================================================================
// tb_orm_llr.sv : orm_llr against the model's output packets
// =============================================================================

module tb_orm_llr;
  import orm_pkg::*;
  import orm_tb_common_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int TUSER_W        = 10;
  localparam int TUSER_DROPPED  = 9;
  localparam int PACKET_BEATS   = (DATA_SYM + SYM_PER_CLK - 1) / SYM_PER_CLK;
  localparam int FIFO_BEATS     = 4 * PACKET_BEATS;
  localparam int LLR_LATENCY    = 4;
  localparam int OUT_LATENCY    = LLR_LATENCY + 3;
  localparam int RESET_HOLD     = 8;
  localparam int WATCHDOG_SLACK = 4000;
  localparam int DRAIN_CLOCKS   = FIFO_BEATS + 100;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                            i_clk;
  logic                            i_rst_n;
  orm_cfg_t                        i_cfg;
  logic                            i_valid;
  orm_tag_t                        i_tag;
  orm_symm_vec_t [    NUM_DIM-1:0] i_symm;
  logic                            i_eng_drop;
  logic                            o_axis_tvalid;
  logic                            i_axis_tready;
  logic          [AXIS_DATA_W-1:0] o_axis_tdata;
  logic          [AXIS_KEEP_W-1:0] o_axis_tkeep;
  logic                            o_axis_tlast;
  logic          [    TUSER_W-1:0] o_axis_tuser;
  logic                            o_drop;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  orm_llr dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_valid      (i_valid),
      .i_tag        (i_tag),
      .i_symm       (i_symm),
      .i_eng_drop   (i_eng_drop),
      .o_axis_tvalid(o_axis_tvalid),
      .i_axis_tready(i_axis_tready),
      .o_axis_tdata (o_axis_tdata),
      .o_axis_tkeep (o_axis_tkeep),
      .o_axis_tlast (o_axis_tlast),
      .o_axis_tuser (o_axis_tuser),
      .o_drop       (o_drop)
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
  int    num_segments;
  int    no_drop;
  string where;

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int                          stim_line;
  logic [$bits(orm_cfg_t)-1:0] cfg_noise;

  // The read tasks check the range of every value, so the loader uses only
  // the low bits of what it reads.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic drive_line();
    int value;
    orm_tag_t tag;
    tb_read_unsigned(test_name, stim_fd, "stim.txt", 1, value);
    i_valid = value[0];
    tb_read_tag(test_name, stim_fd, "stim.txt", tag);
    i_tag = tag;
    tb_read_unsigned(test_name, stim_fd, "stim.txt", 1, value);
    i_eng_drop = value[0];
    tb_read_unsigned(test_name, stim_fd, "stim.txt", LLR_SCALE_W, value);
    i_cfg.llr_scale = LLR_SCALE_W'(value);
    tb_read_unsigned(test_name, stim_fd, "stim.txt", 1, value);
    i_axis_tready = value[0];
    for (int dim = 0; dim < NUM_DIM; dim++) begin
      for (int m = 0; m < SYM_PER_CLK; m++) begin
        for (int level = 0; level < PAM_LEVELS; level++) begin
          tb_read_unsigned(test_name, stim_fd, "stim.txt", SYMM_W, value);
          i_symm[dim][m][level] = SYMM_W'(value);
        end
      end
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Drop rule
  // ===========================================================================

  typedef struct {
    logic valid;
    logic pre;
    logic first;
    logic emit;
    int   beat;
    int   cycle;
  } input_beat_t;

  typedef enum {
    SEG_NONE,
    SEG_WRITE,
    SEG_DROP
  } segment_state_e;

  input_beat_t    pipe           [$];
  logic           decisions      [$];
  int             decision_cycles[$];
  logic           decision_empty [$];
  segment_state_e segment_state;
  int             cycle;
  int             writes;
  int             transfers;
  int             drops;
  int             drop_pulses;
  logic           in_reset;
  int             reset_clocks;

  // Each beat reaches the FIFO LLR_LATENCY clocks after the input, and the
  // decision at a first beat counts the beats written and transferred on
  // earlier clocks only.
  task automatic fifo_arrival(input input_beat_t beat);
    int held;
    if (!beat.valid || beat.pre) begin
      return;
    end
    if (beat.first) begin
      held = writes - transfers;
      if (!beat.emit) begin
        segment_state = SEG_NONE;
      end else if (held <= FIFO_BEATS - PACKET_BEATS) begin
        segment_state = SEG_WRITE;
        decisions.push_back(1'b1);
        decision_cycles.push_back(beat.cycle);
        decision_empty.push_back(held == 0 && !o_axis_tvalid);
      end else begin
        segment_state = SEG_DROP;
        decisions.push_back(1'b0);
        decision_cycles.push_back(beat.cycle);
        decision_empty.push_back(1'b0);
        drops++;
      end
    end
    if (segment_state == SEG_WRITE && beat.beat < PACKET_BEATS) begin
      writes++;
    end
  endtask

  // ===========================================================================
  // Output check
  // ===========================================================================

  int                     out_beat;
  int                     packet_line;
  logic                   was_stalled;
  int                     packets;
  int                     expected_read;
  int                     out_latency;
  logic                   sticky_dropped;
  logic                   stalled;
  logic [    TUSER_W-1:0] packet_tuser;
  logic [AXIS_DATA_W-1:0] held_tdata;
  logic [AXIS_KEEP_W-1:0] held_tkeep;
  logic                   held_tlast;
  logic [    TUSER_W-1:0] held_tuser;

  task automatic skip_segment();
    logic [AXIS_DATA_W-1:0] tdata;
    logic [AXIS_KEEP_W-1:0] tkeep;
    int tlast;
    for (int beat = 0; beat < PACKET_BEATS; beat++) begin
      if ($fscanf(expect_fd, "%h %h %d", tdata, tkeep, tlast) != 3) begin
        tb_fail(test_name, "expect.txt ends early");
      end
      if ($isunknown(tdata) || tkeep == '0 || tlast != int'(beat == PACKET_BEATS - 1)) begin
        tb_fail(test_name, "expect.txt out of step");
      end
    end
  endtask

  // base is range checked as it is read
  /* verilator lint_off UNUSEDSIGNAL */
  // Resolves the decisions up to the next written segment, whose TUSER
  // carries dropped when a segment was skipped or an engine drop marked one
  task automatic start_packet(output int first_cycle, output logic from_empty);
    int   mark;
    int   base;
    logic written;
    forever begin
      if (decisions.size() == 0) begin
        tb_fail(test_name, $sformatf("packet %0d with no segment written", packets));
      end
      written     = decisions.pop_front();
      first_cycle = decision_cycles.pop_front();
      from_empty  = decision_empty.pop_front();
      tb_read_int(test_name, expect_fd, "expect.txt", packet_line);
      tb_read_int(test_name, expect_fd, "expect.txt", mark);
      tb_read_unsigned(test_name, expect_fd, "expect.txt", TUSER_DROPPED, base);
      expected_read++;
      sticky_dropped = sticky_dropped | (mark != 0);
      if (written) begin
        break;
      end
      sticky_dropped = 1'b1;
      skip_segment();
    end
    packet_tuser = TUSER_W'(base);
    packet_tuser[TUSER_DROPPED] = sticky_dropped;
    sticky_dropped = 1'b0;
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic check_transfer(input logic stalled_before);
    logic [AXIS_DATA_W-1:0] tdata;
    logic [AXIS_KEEP_W-1:0] tkeep;
    int tlast;
    int first_cycle;
    logic from_empty;

    // latency of a packet that found the FIFO empty and was taken at once
    if (out_beat == 0) begin
      start_packet(first_cycle, from_empty);
      if (from_empty && !stalled_before) begin
        out_latency = cycle - first_cycle;
        if (out_latency != OUT_LATENCY) begin
          tb_fail(test_name, $sformatf("latency %0d clocks at packet %0d", out_latency, packets));
        end
      end
    end
    if ($fscanf(expect_fd, "%h %h %d", tdata, tkeep, tlast) != 3) begin
      tb_fail(test_name, "expect.txt ends early");
    end
    where = $sformatf("packet %0d beat %0d (segment from stimulus line %0d)", packets, out_beat,
                      packet_line);
    tb_word#(AXIS_DATA_W)::check(test_name, where, "o_axis_tdata", tdata, o_axis_tdata);
    tb_word#(AXIS_KEEP_W)::check(test_name, where, "o_axis_tkeep", tkeep, o_axis_tkeep);
    tb_word#(32)::check(test_name, where, "o_axis_tlast", tlast, 32'(o_axis_tlast));
    tb_word#(TUSER_W)::check(test_name, where, "o_axis_tuser", packet_tuser, o_axis_tuser);
    out_beat = (out_beat + 1) % PACKET_BEATS;
    if (out_beat == 0) begin
      packets++;
    end
  endtask

  initial begin : monitor
    forever begin
      @(posedge i_clk);
      if (in_reset) begin
        if (o_axis_tvalid !== 1'b0 && reset_clocks > 0) begin
          tb_fail(test_name, "o_axis_tvalid high in reset");
        end
        reset_clocks++;
        continue;
      end
      cycle++;
      if (cycle > num_lines + WATCHDOG_SLACK) begin
        tb_fail(test_name,
                $sformatf("watchdog, %0d of %0d segments resolved", expected_read, num_segments));
      end

      // input side
      pipe.push_back('{i_valid, i_tag.pre, i_tag.first, i_tag.emit, int'(i_tag.beat), cycle});
      if (pipe.size() > LLR_LATENCY) begin
        fifo_arrival(pipe.pop_front());
      end

      // drops
      if (o_drop === 1'b1) begin
        drop_pulses++;
      end else if (o_drop !== 1'b0) begin
        tb_fail(test_name, "o_drop unknown");
      end
      if (drop_pulses > drops) begin
        tb_fail(test_name, $sformatf("o_drop pulse %0d with %0d drops due", drop_pulses, drops));
      end

      // handshake
      if ($isunknown(o_axis_tvalid)) begin
        tb_fail(test_name, "o_axis_tvalid unknown");
      end
      if (cycle <= 2 && o_axis_tvalid) begin
        tb_fail(test_name, "o_axis_tvalid high on the clock after reset");
      end
      was_stalled = stalled;
      if (stalled && (!o_axis_tvalid || o_axis_tdata !== held_tdata
                      || o_axis_tkeep !== held_tkeep || o_axis_tlast !== held_tlast
                      || o_axis_tuser !== held_tuser)) begin
        tb_fail(test_name,
                $sformatf("beat withdrawn or changed while stalled at clock %0d", cycle));
      end
      stalled    = o_axis_tvalid && !i_axis_tready;
      held_tdata = o_axis_tdata;
      held_tkeep = o_axis_tkeep;
      held_tlast = o_axis_tlast;
      held_tuser = o_axis_tuser;
      if (o_axis_tvalid && i_axis_tready) begin
        if ($isunknown({o_axis_tdata, o_axis_tkeep, o_axis_tlast, o_axis_tuser})) begin
          tb_fail(test_name, $sformatf("unknown bits on packet %0d beat %0d", packets, out_beat));
        end
        check_transfer(was_stalled);
        transfers++;
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    in_reset       = 1'b1;
    cycle          = 0;
    writes         = 0;
    transfers      = 0;
    drops          = 0;
    drop_pulses    = 0;
    out_beat       = 0;
    packets        = 0;
    expected_read  = 0;
    out_latency    = -1;
    sticky_dropped = 1'b0;
    stalled        = 1'b0;
    segment_state  = SEG_NONE;
    reset_clocks   = 0;
    i_rst_n        = 1'b0;
    i_valid        = 1'b0;
    i_tag          = '0;
    i_symm         = '0;
    i_eng_drop     = 1'b0;
    i_axis_tready  = 1'b1;

    // every field but llr_scale is noise to orm_llr
    for (int index = 0; index < $bits(orm_cfg_t); index++) begin
      cfg_noise[index] = 1'($urandom_range(1));
    end
    i_cfg = orm_cfg_t'(cfg_noise);

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "tb_orm_llr";
    end

    // the checks stop at the first mismatch
    tb_mismatch_limits(1, 1);
    if (!$value$plusargs("dir=%s", test_dir)) begin
      tb_fail(test_name, "no +dir= given");
    end

    // files
    begin
      int meta_fd;
      tb_open(test_name, test_dir, "meta.txt", meta_fd);
      tb_read_int(test_name, meta_fd, "meta.txt", meta_sym_per_clk);
      tb_read_int(test_name, meta_fd, "meta.txt", num_lines);
      tb_read_int(test_name, meta_fd, "meta.txt", num_segments);
      tb_read_int(test_name, meta_fd, "meta.txt", no_drop);
      $fclose(meta_fd);
    end
    if (meta_sym_per_clk != SYM_PER_CLK) begin
      tb_fail(test_name, $sformatf("files are for SYM_PER_CLK = %0d", meta_sym_per_clk));
    end
    tb_open(test_name, test_dir, "stim.txt", stim_fd);
    tb_open(test_name, test_dir, "expect.txt", expect_fd);

    // reset
    repeat (RESET_HOLD) @(negedge i_clk);
    i_rst_n  = 1'b1;
    in_reset = 1'b0;

    // one stimulus line a clock
    for (stim_line = 0; stim_line < num_lines; stim_line++) begin
      @(negedge i_clk);
      drive_line();
    end
    @(negedge i_clk);
    i_valid       = 1'b0;
    i_eng_drop    = 1'b0;
    i_axis_tready = 1'b1;

    // drain, then the segments left must all have been dropped
    repeat (DRAIN_CLOCKS) @(negedge i_clk);
    if (out_beat != 0) begin
      tb_fail(test_name, $sformatf("packet %0d cut short", packets));
    end
    while (decisions.size() != 0) begin
      if (decisions.pop_front()) begin
        tb_fail(test_name, "a written segment never came out");
      end
      void'(decision_cycles.pop_front());
      void'(decision_empty.pop_front());
      skip_segment_header();
    end
    if (expected_read != num_segments) begin
      tb_fail(test_name, $sformatf("%0d of %0d segments resolved", expected_read, num_segments));
    end
    if (drop_pulses != drops) begin
      tb_fail(test_name, $sformatf("%0d o_drop pulses for %0d drops", drop_pulses, drops));
    end
    if (out_latency < 0) begin
      tb_fail(test_name, "no packet found the FIFO empty, latency not measured");
    end
    if (no_drop != 0 && drops != 0) begin
      tb_fail(test_name, $sformatf("%0d segments dropped at full rate", drops));
    end
    $display("%0d segments, %0d packets, %0d drops, latency %0d clocks", num_segments, packets,
             drops, out_latency);
    $display("PASS %s", test_name);
    $finish;
  end

  task automatic skip_segment_header();
    int value;
    for (int field = 0; field < 3; field++) begin
      tb_read_int(test_name, expect_fd, "expect.txt", value);
      if (value < 0) begin
        tb_fail(test_name, $sformatf("expect.txt holds %0d in a segment header", value));
      end
    end
    expected_read++;
    skip_segment();
  endtask

endmodule
