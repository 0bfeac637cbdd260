// =============================================================================
// tb_orm_tap.sv : orm_tap acquisition and tracking against the model
// =============================================================================

module tb_orm_tap;
  import orm_pkg::*;
  import orm_tb_common_pkg::*;
  import orm_meq_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int RESET_HOLD     = 8;
  localparam int WATCHDOG_SLACK = 400;
  localparam int SHOW_MAX       = 20;
  localparam int SEG_ID_W       = 9;
  localparam int SEG_ID_HALF    = 1 << (SEG_ID_W - 1);
  localparam int FREQ_W         = 32;
  localparam int MSE_W          = 16;
  localparam int META_VALUES    = 7;
  localparam int STIM_VALUES    = 19;
  localparam int RELEASE_MAX    = 3;
  localparam int PHASE_BITS     = 16;
  localparam int PILOT_MSE_BITS = 16;
  localparam int NUM_TRK_POS    = 2;

  // side inputs
  localparam int SIDE_RGR       = 1;
  localparam int SIDE_ROT       = 2;
  localparam int SIDE_REPORT    = 3;
  localparam int SIDE_RETRAIN   = 4;
  localparam int SIDE_TRK_BANK  = 5;
  localparam int SIDE_TGT_CFG   = 6;
  localparam int SIDE_DEC       = 7;

  // events
  localparam int EVENT_DONE     = 1;
  localparam int EVENT_FAIL     = 2;
  localparam int EVENT_DIVERGE  = 3;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                         i_clk;
  logic                         i_rst_n;
  orm_cfg_t                     i_cfg;
  logic                         i_valid;
  orm_tag_t                     i_tag;
  orm_drot_vec_t                i_x;
  orm_drot_vec_t                i_y;
  logic                         i_stream_end;
  logic                         i_coarse_valid;
  logic signed   [  FREQ_W-1:0] i_coarse_df;
  logic          [ EPOCH_W-1:0] i_coarse_epoch;
  logic                         i_swap_ack;
  logic                         i_rgr_valid;
  logic          [SEG_ID_W-1:0] i_rgr_id;
  orm_rgr_win_t                 i_rgr_x;
  orm_rgr_win_t                 i_rgr_y;
  logic                         i_rot_valid;
  orm_tag_t                     i_rot_tag;
  orm_sym_vec_t                 i_rot_x;
  orm_sym_vec_t                 i_rot_y;
  orm_phase_vec_t               i_rot_phase;
  logic                         i_rpt_valid;
  logic          [SEG_IDX_W-1:0] i_rpt_seg;
  logic          [ EPOCH_W-1:0] i_rpt_epoch;
  logic                         i_rpt_good;
  logic                         i_rpt_slip;
  logic [NUM_TRK_POS-1:0][PHASE_BITS-1:0] i_rpt_phase;
  logic          [PILOT_MSE_BITS-1:0] i_pilot_mse;
  logic                         i_retrain_req;
  logic                         i_dec_valid;
  orm_tag_t                     i_dec_tag;
  orm_dec_vec_t  [ NUM_DIM-1:0] i_dec;
  orm_tap_pkg::orm_trk_tgt_t [1:0] i_trk_bank;
  logic                         o_sb_wr;
  orm_tap_set_t                 o_sb_taps;
  logic                         o_swap_req;
  logic          [SEG_ID_W-1:0] o_swap_id;
  logic                         o_swap_good;
  logic                         o_coarse_req;
  logic                         o_retrain;
  logic                         o_ev_acq_done;
  logic                         o_ev_acq_fail;
  logic                         o_ev_diverge;
  logic                         o_pilot_hold;
  logic          [   MSE_W-1:0] o_mse;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  orm_tap dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_valid       (i_valid),
      .i_tag         (i_tag),
      .i_x           (i_x),
      .i_y           (i_y),
      .i_stream_end  (i_stream_end),
      .i_coarse_valid(i_coarse_valid),
      .i_coarse_df   (i_coarse_df),
      .i_coarse_epoch(i_coarse_epoch),
      .i_swap_ack    (i_swap_ack),
      .i_rgr_valid   (i_rgr_valid),
      .i_rgr_id      (i_rgr_id),
      .i_rgr_x       (i_rgr_x),
      .i_rgr_y       (i_rgr_y),
      .i_rot_valid   (i_rot_valid),
      .i_rot_tag     (i_rot_tag),
      .i_rot_x       (i_rot_x),
      .i_rot_y       (i_rot_y),
      .i_rot_phase   (i_rot_phase),
      .i_rpt_valid   (i_rpt_valid),
      .i_rpt_seg     (i_rpt_seg),
      .i_rpt_epoch   (i_rpt_epoch),
      .i_rpt_good    (i_rpt_good),
      .i_rpt_slip    (i_rpt_slip),
      .i_rpt_phase   (i_rpt_phase),
      .i_pilot_mse   (i_pilot_mse),
      .i_dec_valid   (i_dec_valid),
      .i_dec_tag     (i_dec_tag),
      .i_dec         (i_dec),
      .i_trk_bank    (i_trk_bank),
      .i_retrain_req (i_retrain_req),
      .o_sb_wr       (o_sb_wr),
      .o_sb_taps     (o_sb_taps),
      .o_swap_req    (o_swap_req),
      .o_swap_id     (o_swap_id),
      .o_swap_good   (o_swap_good),
      .o_coarse_req  (o_coarse_req),
      .o_retrain     (o_retrain),
      .o_ev_acq_done (o_ev_acq_done),
      .o_ev_acq_fail (o_ev_acq_fail),
      .o_ev_diverge  (o_ev_diverge),
      .o_pilot_hold  (o_pilot_hold),
      .o_mse         (o_mse)
  );

  // ===========================================================================
  // Files
  // ===========================================================================

  string test_name;
  string test_dir;
  int    stim_fd;
  int    swaps_fd;
  int    events_fd;
  int    levels_fd;
  int    side_fd;
  int    side_left;
  int    side_clock;
  int    meta[META_VALUES];
  int    num_lines;
  int    cycle;
  int    swaps_seen;
  int    events_seen;
  int    coarse_requests;
  int    levels_seen;
  int    request_cycle;
  int    margin_min;
  logic  done;

  // The pair reads check the range, so only the low bits are used.
  /* verilator lint_off UNUSEDSIGNAL */

  task automatic read_sym(input int fd, output orm_sym_vec_t vec);
    int re;
    int im;
    for (int k = 0; k < SYM_PER_CLK; k++) begin
      tb_read_pair(test_name, fd, "side.txt", SYM_W, re, im);
      vec[k].re = SYM_W'(re);
      vec[k].im = SYM_W'(im);
    end
  endtask

  task automatic read_window(input int fd, output orm_rgr_win_t window);
    int re;
    int im;
    for (int k = 0; k < RGR_SMP; k++) begin
      tb_read_pair(test_name, fd, "side.txt", DROT_W, re, im);
      window[k].re = DROT_W'(re);
      window[k].im = DROT_W'(im);
    end
  endtask

  task automatic read_drot(input int fd, output orm_drot_vec_t vec);
    int re;
    int im;
    for (int k = 0; k < SMP_PER_CLK; k++) begin
      tb_read_pair(test_name, fd, "stim.txt", DROT_W, re, im);
      vec[k].re = DROT_W'(re);
      vec[k].im = DROT_W'(im);
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Stimulus and orm_meq stand-in
  // ===========================================================================

  typedef enum logic [1:0] {
    REQ_IDLE,
    REQ_PENDING,
    REQ_ACKED
  } request_state_e;

  request_state_e                request_state;
  logic                          ack_wait;
  logic                          ack_due;
  logic                          drop_allowed;
  logic                          epoch_seen;
  logic           [ EPOCH_W-1:0] epoch_last;
  int                            drop_cycle;
  logic                          check_level;
  int                            release_clocks;
  orm_tap_set_t                  standby;
  logic           [SEG_ID_W-1:0] request_id;
  logic                          request_good;
  orm_tap_set_t                  request_taps;
  logic           [   MSE_W-1:0] request_mse;

  task automatic drive_line();
    int            value    [STIM_VALUES];
    orm_tag_t      tag;
    orm_drot_vec_t vec;
    int            beat_id;
    int            distance;
    tb_read_int(test_name, stim_fd, "stim.txt", value[0]);
    tb_read_tag(test_name, stim_fd, "stim.txt", tag);
    for (int k = 1; k < STIM_VALUES; k++) begin
      tb_read_int(test_name, stim_fd, "stim.txt", value[k]);
    end
    i_valid               = value[0][0];
    i_tag                 = tag;
    i_stream_end          = value[1][0];
    i_coarse_valid        = value[2][0];
    i_coarse_df           = FREQ_W'(value[3]);
    i_coarse_epoch        = EPOCH_W'(value[4]);
    i_cfg.mu_acq_log2     = 4'(value[5]);
    i_cfg.acq_max_pass    = 4'(value[6]);
    i_cfg.acq_mse_thr     = 16'(value[7]);
    i_cfg.train_three_tap = value[8][0];
    i_cfg.train_h[0]      = TGT_W'(value[9]);
    i_cfg.train_h[1]      = TGT_W'(value[10]);
    i_cfg.train_h[2]      = TGT_W'(value[11]);
    i_cfg.mu_trk_log2     = 4'(value[12]);
    i_cfg.leak_log2       = 4'(value[13]);
    i_cfg.div_mse_thr     = 16'(value[14]);
    i_cfg.div_run         = 8'(value[15]);
    i_cfg.dd_en           = value[16][0];
    i_cfg.mu_dd_log2      = 4'(value[17]);
    check_level           = value[18][0];
    read_drot(stim_fd, vec);
    i_x = vec;
    read_drot(stim_fd, vec);
    i_y = vec;
    drive_side();

    // the end of a stream, a touched unit and a new epoch whose target
    // changed drop a pending request
    if (i_stream_end || (i_valid && i_tag.first && !i_tag.good) ||
        (i_valid && epoch_seen && i_tag.epoch != epoch_last)) begin
      drop_allowed = 1'b1;
      drop_cycle   = cycle;
    end
    if (i_stream_end) begin
      epoch_seen = 1'b0;
    end else if (i_valid) begin
      epoch_seen = 1'b1;
      epoch_last = i_tag.epoch;
    end

    // Acknowledge on the second clock after the named segment's first beat
    // entered, as orm_meq does behind its input register, so that a request
    // withdrawn at a touched unit is not carried out.
    i_swap_ack = ack_due;
    ack_due    = ack_wait;
    ack_wait   = 1'b0;
    if (i_swap_ack) begin
      check_swap();
    end
    if (i_valid && i_tag.first && !i_tag.pre && request_state == REQ_PENDING) begin
      beat_id  = (SEG_PER_SF * int'(i_tag.epoch) + int'(i_tag.seg)) % (2 * SEG_ID_HALF);
      distance = (beat_id - int'(request_id) + 2 * SEG_ID_HALF) % (2 * SEG_ID_HALF);
      if (distance == 0) begin
        ack_wait = 1'b1;
        if (margin_min < 0 || cycle - request_cycle < margin_min) begin
          margin_min = cycle - request_cycle;
        end
      end else if (distance < SEG_ID_HALF) begin
        report("o_swap_req", $sformatf("segment %0d requested before it enters", request_id),
               $sformatf("request still pending at segment %0d", beat_id));
        ack_wait = 1'b1;
      end
      if (ack_wait) begin
        request_state = REQ_ACKED;
      end
    end
  endtask

  // orm_meq, orm_cpr and orm_csr stand-ins, from the clock-ordered side file
  task automatic drive_side();
    int           kind;
    int           value;
    orm_tag_t     tag;
    orm_sym_vec_t sym;
    i_rgr_valid   = 1'b0;
    i_rot_valid   = 1'b0;
    i_rpt_valid   = 1'b0;
    i_dec_valid   = 1'b0;
    i_retrain_req = 1'b0;
    while (side_left > 0 && side_clock == cycle) begin
      tb_read_int(test_name, side_fd, "side.txt", kind);
      case (kind)
        SIDE_RGR: begin
          tb_read_int(test_name, side_fd, "side.txt", value);
          i_rgr_valid = 1'b1;
          i_rgr_id    = SEG_ID_W'(value);
          read_window(side_fd, i_rgr_x);
          read_window(side_fd, i_rgr_y);
        end
        SIDE_ROT: begin
          tb_read_tag(test_name, side_fd, "side.txt", tag);
          i_rot_valid = 1'b1;
          i_rot_tag   = tag;
          read_sym(side_fd, sym);
          i_rot_x = sym;
          read_sym(side_fd, sym);
          i_rot_y = sym;
          for (int k = 0; k < SYM_PER_CLK; k++) begin
            tb_read_unsigned(test_name, side_fd, "side.txt phase", PHASE_BITS, value);
            i_rot_phase[k] = PHASE_BITS'(value);
          end
        end
        SIDE_REPORT: begin
          i_rpt_valid = 1'b1;
          tb_read_int(test_name, side_fd, "side.txt", value);
          i_rpt_seg = SEG_IDX_W'(value);
          tb_read_int(test_name, side_fd, "side.txt", value);
          i_rpt_epoch = EPOCH_W'(value);
          tb_read_int(test_name, side_fd, "side.txt", value);
          i_rpt_good = value != 0;
          tb_read_unsigned(test_name, side_fd, "side.txt pilot MSE", PILOT_MSE_BITS, value);
          i_pilot_mse = PILOT_MSE_BITS'(value);
          for (int n = 0; n < NUM_TRK_POS; n++) begin
            tb_read_unsigned(test_name, side_fd, "side.txt phase", PHASE_BITS, value);
            i_rpt_phase[n] = PHASE_BITS'(value);
          end
          tb_read_int(test_name, side_fd, "side.txt", value);
          i_rpt_slip = value != 0;
        end
        SIDE_DEC: begin
          tb_read_tag(test_name, side_fd, "side.txt", tag);
          i_dec_valid = 1'b1;
          i_dec_tag   = tag;
          for (int dim = 0; dim < NUM_DIM; dim++) begin
            for (int k = 0; k < SYM_PER_CLK; k++) begin
              tb_read_unsigned(test_name, side_fd, "side.txt decision", LEVEL_W, value);
              i_dec[dim][k] = LEVEL_W'(value);
            end
          end
        end
        SIDE_RETRAIN: begin
          i_retrain_req = 1'b1;
        end
        SIDE_TRK_BANK: begin
          logic bank;
          tb_read_int(test_name, side_fd, "side.txt", value);
          bank = value[0];
          tb_read_int(test_name, side_fd, "side.txt", value);
          i_trk_bank[bank].three_tap = value[0];
          for (int dim = 0; dim < NUM_DIM; dim++) begin
            for (int tap = 0; tap < TGT_TAPS; tap++) begin
              tb_read_signed(test_name, side_fd, "side.txt tracking tap", TGT_W, value);
              i_trk_bank[bank].c[dim][tap] = TGT_W'(value);
            end
          end
        end
        SIDE_TGT_CFG: begin
          tb_read_int(test_name, side_fd, "side.txt", value);
          i_cfg.tgt_ls_mode = value[0];
          tb_read_int(test_name, side_fd, "side.txt", value);
          i_cfg.tgt_three_tap = value[0];
          for (int dim = 0; dim < NUM_DIM; dim++) begin
            for (int tap = 0; tap < TGT_TAPS; tap++) begin
              tb_read_signed(test_name, side_fd, "side.txt target tap", TGT_W, value);
              i_cfg.tgt_h[dim][tap] = TGT_W'(value);
            end
          end
        end
        default: begin
          tb_fail(test_name, $sformatf("side.txt holds kind %0d", kind));
        end
      endcase
      side_left--;
      if (side_left > 0) begin
        tb_read_int(test_name, side_fd, "side.txt", side_clock);
      end
    end
  endtask

  // ===========================================================================
  // Output check
  // ===========================================================================

  function automatic string position();
    return $sformatf("clock %0d, swap %0d", cycle, swaps_seen);
  endfunction

  task automatic report(input string field, input string expected, input string seen);
    tb_mismatch(test_name, position(), field, expected, seen);
  endtask

  task automatic check_value(input string field, input int expected, input int seen);
    tb_check_int(test_name, position(), field, expected, seen);
  endtask

  task automatic check_swap();
    int value;
    int want_id;
    int want_good;
    int want_mse;
    int taps_wrong;
    int seen;
    if (swaps_seen >= meta[2]) begin
      report("swap", "no more swaps", $sformatf("a swap of segment %0d", request_id));
      swaps_seen++;
      return;
    end
    tb_read_int(test_name, swaps_fd, "expect_swaps.txt", want_id);
    tb_read_int(test_name, swaps_fd, "expect_swaps.txt", want_good);
    tb_read_int(test_name, swaps_fd, "expect_swaps.txt", want_mse);
    check_value("o_swap_id", want_id, int'(request_id));
    check_value("o_swap_good", want_good, int'(request_good));
    if (want_mse >= 0) begin
      check_value("o_mse at the request", want_mse, int'(request_mse));
    end
    taps_wrong = 0;
    for (int p = 0; p < NUM_POL; p++) begin
      for (int q = 0; q < NUM_POL; q++) begin
        for (int k = 0; k < FIR_TAPS; k++) begin
          for (int part = 0; part < 2; part++) begin
            tb_read_signed(test_name, swaps_fd, "expect_swaps.txt", TAP_W, value);
            seen = part == 0 ? int'(request_taps[p][q][k].re) : int'(request_taps[p][q][k].im);
            if (seen != value) begin
              taps_wrong++;
              if (taps_wrong <= 2) begin
                report($sformatf("standby h[%0d][%0d][%0d].%s", p, q, k, part == 0 ? "re" : "im"),
                       $sformatf("%0d", value), $sformatf("%0d", seen));
              end
            end
          end
        end
      end
    end
    if (taps_wrong > 2) begin
      report("standby set", "no more wrong taps", $sformatf("%0d wrong tap parts", taps_wrong));
    end
    swaps_seen++;
  endtask

  task automatic check_outputs();
    int want;
    if ($isunknown(
            {o_sb_wr, o_swap_req, o_coarse_req, o_retrain, o_ev_acq_done, o_ev_acq_fail, o_ev_diverge,
             o_pilot_hold}
        )) begin
      tb_fail(test_name, $sformatf("unknown control output at clock %0d", cycle));
    end

    // A request dropped before its acknowledge was withdrawn by a touched
    // unit, so orm_meq does not carry it out.
    if ((ack_wait || ack_due) && !o_swap_req) begin
      ack_wait      = 1'b0;
      ack_due       = 1'b0;
      request_state = REQ_IDLE;
    end

    // Standby writes and requests. A write on the clock that withdraws the
    // request finds none pending.
    if (o_sb_wr) begin
      if (request_state == REQ_PENDING && o_swap_req) begin
        report("o_sb_wr", "no write while a request waits for o_swap_ack", "a write");
      end
      standby = o_sb_taps;
    end
    case (request_state)
      REQ_IDLE: begin
        if (o_swap_req) begin
          // a request raised as the touched beat enters is still dropped by it
          drop_allowed  = drop_cycle == cycle;
          request_state = REQ_PENDING;
          request_cycle = cycle;
          request_id    = o_swap_id;
          request_good  = o_swap_good;
          request_taps  = standby;
          request_mse   = o_mse;
        end
      end
      REQ_PENDING: begin
        if (!o_swap_req) begin
          if (!drop_allowed) begin
            report("o_swap_req", "held until acknowledged", "withdrawn");
          end
          request_state = REQ_IDLE;
        end else if (o_swap_id !== request_id || o_swap_good !== request_good) begin
          report("o_swap_id and o_swap_good", "stable while requested", "changed");
        end
      end
      default: begin
        if (!o_swap_req) begin
          request_state  = REQ_IDLE;
          release_clocks = 0;
        end else if (!ack_wait && !ack_due && ++release_clocks == RELEASE_MAX) begin
          report("o_swap_req", $sformatf("low within %0d clocks of o_swap_ack", RELEASE_MAX),
                 "still high");
        end
      end
    endcase

    // events, a failed check before a divergence of the same report
    if (o_ev_acq_done && (o_ev_acq_fail || o_ev_diverge)) begin
      report("events", "no other event with o_ev_acq_done", "two or more");
    end
    for (int code = EVENT_DONE; code <= EVENT_DIVERGE; code++) begin
      if ((code == EVENT_DONE && o_ev_acq_done) || (code == EVENT_FAIL && o_ev_acq_fail) ||
          (code == EVENT_DIVERGE && o_ev_diverge)) begin
        if (events_seen >= meta[3]) begin
          report("o_ev_acq_done, o_ev_acq_fail or o_ev_diverge", "no more events", "an event");
        end else begin
          tb_read_int(test_name, events_fd, "expect_events.txt", want);
          check_value("event (1 done, 2 fail, 3 diverge)", want, code);
        end
        events_seen++;
      end
    end
    if (o_coarse_req) begin
      coarse_requests++;
    end

    // settled levels
    if (check_level) begin
      tb_read_int(test_name, levels_fd, "expect_levels.txt", want);
      if (want >= 0) begin
        check_value("o_retrain", want, int'(o_retrain));
      end
      tb_read_int(test_name, levels_fd, "expect_levels.txt", want);
      if (want != 0 && o_swap_req) begin
        report("o_swap_req", "dropped at the stream end", "high");
      end
      tb_read_int(test_name, levels_fd, "expect_levels.txt", want);
      if (want >= 0) begin
        check_value("o_pilot_hold", want, int'(o_pilot_hold));
      end
      levels_seen++;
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
    cycle           = 0;
    swaps_seen      = 0;
    events_seen     = 0;
    levels_seen     = 0;
    coarse_requests = 0;
    release_clocks  = 0;
    request_cycle   = 0;
    margin_min      = -1;
    done            = 1'b0;
    num_lines       = 0;
    check_level     = 1'b0;
    ack_wait        = 1'b0;
    ack_due         = 1'b0;
    drop_allowed    = 1'b0;
    epoch_seen      = 1'b0;
    epoch_last      = '0;
    drop_cycle      = -1;
    request_state   = REQ_IDLE;
    standby         = '0;
    request_id      = '0;
    request_good    = 1'b0;
    request_taps    = '0;
    request_mse     = '0;
    i_rst_n         = 1'b0;
    i_valid         = 1'b0;
    i_tag           = '0;
    i_x             = '0;
    i_y             = '0;
    i_stream_end    = 1'b0;
    i_coarse_valid  = 1'b0;
    i_coarse_df     = '0;
    i_coarse_epoch  = '0;
    i_swap_ack      = 1'b0;
    i_rgr_valid     = 1'b0;
    i_rgr_id        = '0;
    i_rgr_x         = '0;
    i_rgr_y         = '0;
    i_rot_valid     = 1'b0;
    i_rot_tag       = '0;
    i_rot_x         = '0;
    i_rot_y         = '0;
    i_rot_phase     = '0;
    i_rpt_valid     = 1'b0;
    i_rpt_seg       = '0;
    i_rpt_epoch     = '0;
    i_rpt_good      = 1'b0;
    i_rpt_slip      = 1'b0;
    i_rpt_phase     = '0;
    i_pilot_mse     = '0;
    i_retrain_req   = 1'b0;
    i_dec_valid     = 1'b0;
    i_dec_tag       = '0;
    i_dec           = '0;
    i_trk_bank      = '0;
    side_left       = 0;
    side_clock      = 0;

    // fields that orm_tap does not use carry noise
    for (int index = 0; index < $bits(orm_cfg_t); index++) begin
      i_cfg[index] = 1'($urandom_range(1));
    end
    i_cfg.tgt_ls_mode   = 1'b1;
    i_cfg.tgt_three_tap = 1'b1;
    i_cfg.tgt_h         = '0;

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "tb_orm_tap";
    end
    tb_mismatch_limits(SHOW_MAX, 0);
    if (!$value$plusargs("dir=%s", test_dir)) begin
      tb_fail(test_name, "no +dir= given");
    end
    begin
      int meta_fd;
      tb_open(test_name, test_dir, "meta.txt", meta_fd);
      foreach (meta[k]) tb_read_int(test_name, meta_fd, "meta.txt", meta[k]);
      $fclose(meta_fd);
    end
    if (meta[0] != SYM_PER_CLK) begin
      tb_fail(test_name, $sformatf("files are for SYM_PER_CLK = %0d", meta[0]));
    end
    tb_open(test_name, test_dir, "stim.txt", stim_fd);
    tb_open(test_name, test_dir, "expect_swaps.txt", swaps_fd);
    tb_open(test_name, test_dir, "expect_events.txt", events_fd);
    tb_open(test_name, test_dir, "expect_levels.txt", levels_fd);
    tb_open(test_name, test_dir, "side.txt", side_fd);
    side_left = meta[6];
    if (side_left > 0) begin
      tb_read_int(test_name, side_fd, "side.txt", side_clock);
    end
    num_lines = meta[1];

    repeat (RESET_HOLD) @(negedge i_clk);
    i_rst_n = 1'b1;

    // Line c is sampled at posedge c and the outputs are read at the negedge
    // after it.
    for (cycle = 0; cycle < num_lines; cycle++) begin
      drive_line();
      @(negedge i_clk);
      check_outputs();
    end

    done = 1'b1;
    check_value("swaps acknowledged", meta[2], swaps_seen);
    check_value("done and fail events", meta[3], events_seen);
    check_value("o_coarse_req pulses", meta[4], coarse_requests);
    check_value("level checks", meta[5], levels_seen);
    check_value("side inputs left", 0, side_left);
    tb_check_mismatches(test_name);
    if (swaps_seen == 0 || events_seen == 0) begin
      tb_fail(test_name, "no swap or event was expected");
    end
    $display("%0d clocks, %0d swaps, %0d events, %0d coarse requests, %0d levels checked",
             num_lines, swaps_seen, events_seen, coarse_requests, levels_seen);
    $display("least time from a request to its segment's first beat: %0d clocks", margin_min);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
