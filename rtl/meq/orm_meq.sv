// =============================================================================
// orm_meq.sv : 2x2 butterfly equalizer with active and standby taps
// =============================================================================

module orm_meq
  import orm_pkg::*;
  import orm_cfo_pkg::*;
  import orm_meq_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    // link C
    input  logic          i_valid,
    input  orm_tag_t      i_tag,
    input  orm_drot_vec_t i_x,
    input  orm_drot_vec_t i_y,
    input  logic          i_stream_end,
    // from orm_tap
    input  logic          i_sb_wr,
    input  orm_tap_set_t  i_sb_taps,
    input  logic          i_swap_req,
    input  orm_seg_id_t   i_swap_id,
    input  logic          i_swap_good,
    output logic          o_swap_ack,
    // link D
    output logic          o_valid,
    output orm_tag_t      o_tag,
    output orm_sym_vec_t  o_x,
    output orm_sym_vec_t  o_y,
    output logic          o_stream_end,
    output logic          o_acq_good,
    // regressor window to orm_tap
    output logic          o_rgr_valid,
    output orm_seg_id_t   o_rgr_id,
    output orm_rgr_win_t  o_rgr_x,
    output orm_rgr_win_t  o_rgr_y
);

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic          in_valid_r;
  logic          in_end_r;
  orm_tag_t      in_tag_r;
  orm_drot_vec_t in_x_r;
  orm_drot_vec_t in_y_r;

  always_ff @(posedge i_clk) begin
    in_tag_r <= i_tag;
    in_x_r   <= i_x;
    in_y_r   <= i_y;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_end_r   <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
      in_end_r   <= i_stream_end;
    end
  end

  // ===========================================================================
  // Held beat and history
  // ===========================================================================

  logic                         held_valid_r;
  orm_tag_t                     held_tag_r;
  orm_drot_vec_t                held_x_r;
  orm_drot_vec_t                held_y_r;
  orm_drot_smp_t [FIR_TAIL-1:0] tail_x_r;
  orm_drot_smp_t [FIR_TAIL-1:0] tail_y_r;
  logic                         launch;
  orm_meq_win_t                 win_x;
  orm_meq_win_t                 win_y;

  // a held beat leaves when the next beat arrives or the stream ends
  assign launch = held_valid_r && (in_valid_r || in_end_r);

  always_comb begin
    win_x = '0;
    win_y = '0;
    for (int smp = 0; smp < FIR_TAIL; smp++) begin
      win_x[smp] = tail_x_r[smp];
      win_y[smp] = tail_y_r[smp];
    end
    for (int smp = 0; smp < SMP_PER_CLK; smp++) begin
      win_x[FIR_TAIL+smp] = held_x_r[smp];
      win_y[FIR_TAIL+smp] = held_y_r[smp];
    end
    if (in_valid_r) begin
      for (int smp = 0; smp < FIR_HEAD; smp++) begin
        win_x[FIR_TAIL+SMP_PER_CLK+smp] = in_x_r[smp];
        win_y[FIR_TAIL+SMP_PER_CLK+smp] = in_y_r[smp];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      held_tag_r <= in_tag_r;
      held_x_r   <= in_x_r;
      held_y_r   <= in_y_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= 1'b0;
      tail_x_r     <= '0;
      tail_y_r     <= '0;
    end else if (in_valid_r) begin
      held_valid_r <= 1'b1;
      // the tail can reach back past the held beat in the reduced build
      if (held_valid_r) begin
        for (int smp = 0; smp < FIR_TAIL; smp++) begin
          tail_x_r[smp] <= win_x[SMP_PER_CLK+smp];
          tail_y_r[smp] <= win_y[SMP_PER_CLK+smp];
        end
      end
    end else if (in_end_r) begin
      held_valid_r <= 1'b0;
      tail_x_r     <= '0;
      tail_y_r     <= '0;
    end
  end

  // ===========================================================================
  // Tap sets, swap and segment quality
  // ===========================================================================

  orm_tap_set_t active_r;
  orm_tap_set_t standby_r;
  logic         qual_r;
  logic         seg_qual_r;
  logic         ack_r;
  logic         launch_first;
  orm_seg_id_t  launch_id;
  logic         swap_now;
  logic         qual_now;
  orm_tag_t     launch_tag;

  assign launch_first = held_tag_r.first && !held_tag_r.pre;
  assign launch_id = orm_seg_id(held_tag_r.epoch, held_tag_r.seg);
  assign swap_now = launch && launch_first && i_swap_req && !ack_r && !orm_seg_before(
      launch_id, i_swap_id
  );
  assign qual_now = swap_now ? i_swap_good : qual_r;

  always_comb begin
    launch_tag = held_tag_r;
    if (!held_tag_r.pre) begin
      launch_tag.good = held_tag_r.good && (launch_first ? qual_now : seg_qual_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r   <= orm_tap_init();
      standby_r  <= orm_tap_init();
      qual_r     <= 1'b0;
      seg_qual_r <= 1'b0;
      ack_r      <= 1'b0;
    end else begin
      ack_r <= swap_now;
      if (i_sb_wr) begin
        standby_r <= i_sb_taps;
      end
      if (swap_now) begin
        active_r <= standby_r;
      end
      if (launch && launch_first) begin
        seg_qual_r <= qual_now;
      end
      if (in_end_r) begin
        qual_r <= 1'b0;
      end else if (swap_now) begin
        qual_r <= i_swap_good;
      end
    end
  end

  assign o_swap_ack = ack_r;
  assign o_acq_good = qual_r;

  // ===========================================================================
  // Launch
  // ===========================================================================

  logic     win_valid_r;
  orm_tag_t win_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_valid_r <= 1'b0;
    end else begin
      win_valid_r <= launch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (launch) begin
      win_tag_r <= launch_tag;
    end
  end

  // ===========================================================================
  // Regressor export
  // ===========================================================================

  // The last beat of a segment holds symbols 94 and 95 at the top of its
  // window, so the export is the top RGR_SMP samples.
  logic         rgr_valid_r;
  orm_seg_id_t  rgr_id_r;
  orm_rgr_win_t rgr_x_r;
  orm_rgr_win_t rgr_y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rgr_valid_r <= 1'b0;
    end else begin
      rgr_valid_r <= launch && held_tag_r.last && !held_tag_r.pre;
    end
  end

  always_ff @(posedge i_clk) begin
    if (launch) begin
      rgr_id_r <= launch_id;
      rgr_x_r  <= win_x[WIN_SMP-1-:RGR_SMP];
      rgr_y_r  <= win_y[WIN_SMP-1-:RGR_SMP];
    end
  end

  assign o_rgr_valid = rgr_valid_r;
  assign o_rgr_id    = rgr_id_r;
  assign o_rgr_x     = rgr_x_r;
  assign o_rgr_y     = rgr_y_r;

  // ===========================================================================
  // Filters
  // ===========================================================================

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_pol
    for (genvar sym = 0; sym < SYM_PER_CLK; sym++) begin : g_sym
      orm_fir_in_t [NUM_POL-1:0] fir_in;
      orm_sym_t                  fir_out;

      always_comb begin
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          fir_in[POL_X][tap] = win_x[orm_win_index(sym, tap)];
          fir_in[POL_Y][tap] = win_y[orm_win_index(sym, tap)];
        end
      end

      orm_meq_fir u_fir (
          .i_clk (i_clk),
          .i_load(launch),
          .i_x   (fir_in),
          .i_h   (active_r[pol]),
          .o_y   (fir_out)
      );

      if (pol == POL_X) begin : g_out_x
        assign o_x[sym] = fir_out;
      end else begin : g_out_y
        assign o_y[sym] = fir_out;
      end
    end
  end

  // ===========================================================================
  // Valid and tag delay
  // ===========================================================================

  logic     valid_d_r[FIR_LATENCY];
  orm_tag_t tag_d_r  [FIR_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < FIR_LATENCY; stage++) begin
        valid_d_r[stage] <= 1'b0;
      end
    end else begin
      valid_d_r[0] <= win_valid_r;
      for (int stage = 1; stage < FIR_LATENCY; stage++) begin
        valid_d_r[stage] <= valid_d_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    tag_d_r[0] <= win_tag_r;
    for (int stage = 1; stage < FIR_LATENCY; stage++) begin
      tag_d_r[stage] <= tag_d_r[stage-1];
    end
  end

  assign o_valid = valid_d_r[FIR_LATENCY-1];
  assign o_tag   = tag_d_r[FIR_LATENCY-1];

  // ===========================================================================
  // End of stream
  // ===========================================================================

  // The last beat launches on the clock of the end, so the mark trails it by
  // one clock on link D.
  localparam int END_DELAY = FIR_LATENCY + 2;

  logic [END_DELAY-1:0] end_d_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_d_r <= '0;
    end else begin
      end_d_r <= {end_d_r[END_DELAY-2:0], in_end_r};
    end
  end

  assign o_stream_end = end_d_r[END_DELAY-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ap_no_beat_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(in_valid_r && in_end_r))
  else $error("orm_meq: valid beat on the clock of a stream end");

  ap_end_without_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stream_end |-> !o_valid)
  else $error("orm_meq: beat on the clock of the end mark");

  ap_swap_not_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap_now |-> launch_id == i_swap_id)
  else $error("orm_meq: swap request reached its segment late");

  ap_no_write_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sb_wr |-> !i_swap_req)
  else $error("orm_meq: standby set written with a swap pending");

  // orm_tap withdraws a request at a unit touched by blanking or loss of
  // signal, and at the first beat of an epoch whose target changed
  logic [EPOCH_W-1:0] last_epoch_r;

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      last_epoch_r <= in_tag_r.epoch;
    end
  end

  logic withdraw_allowed;

  assign withdraw_allowed = in_end_r
                         || (in_valid_r && in_tag_r.first && !in_tag_r.good)
                         || (in_valid_r && in_tag_r.first && in_tag_r.epoch != last_epoch_r);

  ap_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_swap_req && !ack_r && !withdraw_allowed |=> i_swap_req)
  else $error("orm_meq: swap request withdrawn before its acknowledge");

  ap_ack_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_swap_ack |-> $past(i_swap_req))
  else $error("orm_meq: acknowledge without a request");

  // tag sequence on link D within a stream
  logic              seq_valid_r;
  logic              seq_last_r;
  logic              seq_pre_r;
  logic [BEAT_W-1:0] seq_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_valid_r <= 1'b0;
    end else if (o_valid) begin
      seq_valid_r <= 1'b1;
      seq_last_r  <= o_tag.last;
      seq_pre_r   <= o_tag.pre;
      seq_beat_r  <= o_tag.beat;
    end else if (in_end_r) begin
      seq_valid_r <= 1'b0;
    end
  end

  ap_tag_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && seq_valid_r |->
      (seq_last_r ? o_tag.first :
        (!o_tag.first && o_tag.pre == seq_pre_r && o_tag.beat == seq_beat_r + 1'b1)))
  else $error("orm_meq: tag sequence broken on link D");
`endif

endmodule
