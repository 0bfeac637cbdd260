// =============================================================================
// orm_formal_frm_sync.sv : lock entry and loss proof of orm_frm_sync
// =============================================================================

module orm_formal_frm_sync
  import orm_pkg::*;
  import orm_frm_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic           [PILOT_RUN_W-1:0] i_lof_pilot_run,
    input logic                             i_valid,
    input logic           [SYM_PER_CLK-1:0] i_pass,
    input logic           [SYM_PER_CLK-1:0] i_peak,
    input orm_corr_pair_t [SYM_PER_CLK-1:0] i_corr,
    input orm_rx_vec_t                      i_x,
    input orm_rx_vec_t                      i_y,
    input logic           [   GATE_DEPTH:0] i_flags,
    input orm_pilot_run_t [    NUM_POL-1:0] i_pilots,
    input logic                             i_pilot_valid,
    input logic                             i_pilot_fail
);

  localparam int LOCK_MATCHES = 3;
  localparam int LOF_MISSES = 3;
  localparam int RUN_W = PILOT_RUN_W + 1;

  orm_sync_state_e state;
  logic            check;
  logic            start;
  logic            matched;

  orm_frm_sync u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_lof_pilot_run(i_lof_pilot_run),
      .i_valid        (i_valid),
      .i_pass         (i_pass),
      .i_peak         (i_peak),
      .i_corr         (i_corr),
      .i_x            (i_x),
      .i_y            (i_y),
      .i_flags        (i_flags),
      .o_offset       (),
      .i_pilots       (i_pilots),
      .o_prbs_load    (),
      .o_prbs_next    (),
      .i_pilot_valid  (i_pilot_valid),
      .i_pilot_fail   (i_pilot_fail),
      .o_gate         (),
      .o_valid        (),
      .o_tag          (),
      .o_x            (),
      .o_y            (),
      .o_sf_start     (),
      .o_sync_state   (),
      .o_corr_valid   (),
      .o_corr_re      (),
      .o_corr_im      (),
      .o_ev_relock    (),
      .o_ev_missed    (),
      .o_ev_lof       (),
      .o_stream_end   ()
  );

  // A preamble event is the detection in hunt or the check of an expected
  // preamble. Both are taken from inside the state machine.
  assign state   = u_dut.state_r;
  assign check   = u_dut.check;
  assign start   = u_dut.start;
  assign matched = u_dut.matched;

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic                   reset_seen_r = 1'b0;
  logic [PILOT_RUN_W-1:0] lof_run_r;

  always_ff @(posedge i_clk) begin
    reset_seen_r <= reset_seen_r || !i_rst_n;
    lof_run_r    <= i_lof_pilot_run;
  end

  // The pilot run limit is a register setting, held while the framer runs.
  always_comb begin
    if (!reset_seen_r) begin
      assume (!i_rst_n);
    end else if (i_rst_n) begin
      assume (i_lof_pilot_run == lof_run_r);
    end
  end

  // ===========================================================================
  // Preamble and pilot history
  // ===========================================================================

  orm_sync_state_e             state_prev_r;
  logic            [      1:0] matches_r;
  logic            [      1:0] misses_r;
  logic                        last_matched_r;
  logic            [RUN_W-1:0] pilot_run_r;
  logic                        pilot_drop_due_r;
  logic            [      1:0] matches_nxt;
  logic            [RUN_W-1:0] pilot_run_nxt;
  logic                        locked;

  assign locked = (state == SYNC_LOCK) || (state == SYNC_FLYWHEEL);

  always_comb begin
    matches_nxt = (state == SYNC_HUNT && !start) ? '0 : matches_r;
    if (start || check) begin
      matches_nxt = !matched ? '0 : (matches_r == 2'(LOCK_MATCHES)) ? matches_r : matches_r + 1'b1;
    end

    pilot_run_nxt = '0;
    if (locked) begin
      pilot_run_nxt = pilot_run_r;
      if (i_pilot_valid) begin
        pilot_run_nxt = !i_pilot_fail ? '0 : (pilot_run_r == '1) ? pilot_run_r : pilot_run_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_prev_r     <= SYNC_HUNT;
      matches_r        <= '0;
      misses_r         <= '0;
      last_matched_r   <= 1'b0;
      pilot_run_r      <= '0;
      pilot_drop_due_r <= 1'b0;
    end else begin
      state_prev_r <= state;
      matches_r    <= matches_nxt;
      if (start || check) begin
        last_matched_r <= matched;
      end
      if (!locked) begin
        misses_r <= '0;
      end else if (check) begin
        misses_r <= matched ? '0 : misses_r + 1'b1;
      end
      pilot_run_r <= pilot_run_nxt;
      pilot_drop_due_r <= locked && i_pilot_valid && i_pilot_fail && (i_lof_pilot_run != '0)
                       && (pilot_run_nxt >= RUN_W'(i_lof_pilot_run));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The counts above agree with the state machine's own, which makes the
  // properties inductive.
  always_comb begin
    if (reset_seen_r && i_rst_n) begin
      if (state == SYNC_VERIFY) begin
        assert (matches_r == 2'(1) + 2'(u_dut.verified_r));
      end
      if (locked) begin
        assert (misses_r == u_dut.miss_r);
        assert (u_dut.run_r ==
                ((pilot_run_r > RUN_W'(u_dut.run_r)) ? '1 : PILOT_RUN_W'(pilot_run_r)));
      end
      if (state == SYNC_LOCK) begin
        assert (u_dut.miss_r == '0);
      end
    end
  end

  always_comb begin
    if (reset_seen_r && i_rst_n) begin
      if (state == SYNC_LOCK && state_prev_r != SYNC_LOCK) begin
        assert (last_matched_r);
        assert (state_prev_r == SYNC_FLYWHEEL || matches_r == 2'(LOCK_MATCHES));
      end
      assert (state_prev_r != SYNC_HUNT || state == SYNC_HUNT || state == SYNC_VERIFY);
      assert (misses_r <= 2'(LOF_MISSES));
      if (misses_r == 2'(LOF_MISSES)) begin
        assert (state == SYNC_HUNT);
      end
      if (pilot_drop_due_r) begin
        assert (state == SYNC_HUNT);
      end
    end
  end

endmodule
