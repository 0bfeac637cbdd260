// =============================================================================
// orm_mon.sv : event totals, superframe snapshots and SNR
// =============================================================================

module orm_mon
  import orm_pkg::*;
  import orm_mon_pkg::*;
#(
    parameter int WIDTH = CNT_W
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  orm_mon_event_t                              i_event,
    input  logic                                        i_clear,
    input  orm_mon_cfg_t                                i_cfg,
    input  logic                                        i_rpt_valid,
    input  logic           [  SEG_IDX_W-1:0]            i_rpt_seg,
    input  logic                                        i_rpt_good,
    input  logic           [PILOT_ERR_W-1:0]            i_pilot_err,
    input  orm_mon_nrg_t   [    NUM_POL-1:0]            i_seg_err_energy,
    input  orm_mon_nrg_t   [    NUM_POL-1:0]            i_seg_ref_energy,
    input  logic                                        i_pre_valid,
    input  orm_mon_nrg_t   [    NUM_POL-1:0]            i_pre_err_energy,
    input  orm_mon_nrg_t   [    NUM_POL-1:0]            i_pre_ref_energy,
    output logic           [    NUM_CNT-1:0][WIDTH-1:0] o_count,
    output orm_mon_snap_t                               o_snap,
    output orm_mon_irq_t                                o_snap_irq
);

  // ===========================================================================
  // Increments of this clock
  // ===========================================================================

  logic                                seg_taken;
  logic                                close;
  logic [NUM_CNT-1:0][PILOT_ERR_W-1:0] step;

  assign seg_taken = i_rpt_valid && i_rpt_good;
  assign close     = i_rpt_valid && (i_rpt_seg == SEG_IDX_W'(SEG_PER_SF - 1));

  always_comb begin
    for (int index = 0; index < NUM_EVENTS; index++) begin
      step[index] = PILOT_ERR_W'(i_event[index]);
    end
    step[CNT_PILOT_ERR] = seg_taken ? i_pilot_err : '0;
  end

  // ===========================================================================
  // Open superframe, cut close and idle close
  // ===========================================================================

  // A report that can only belong to the next superframe closes the open one
  // on its clock, and is itself counted in the next superframe.
  logic open_r;
  logic cut;
  logic any_report;
  logic idle_close;
  logic sf_end;

  logic [SEG_IDX_W-1:0] last_seg_r;
  logic [   IDLE_W-1:0] idle_r;

  assign any_report = i_rpt_valid || i_pre_valid;
  assign cut        = open_r && (i_pre_valid || (i_rpt_valid && i_rpt_seg <= last_seg_r));

  // A superframe whose stream stopped gets no further report, so it is
  // closed on the SF_IDLE-th clock after its last report, with the events
  // of that clock.
  assign idle_close = open_r && !any_report && (idle_r == IDLE_W'(SF_IDLE - 1));
  assign sf_end     = close || idle_close;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r     <= 1'b0;
      last_seg_r <= '0;
    end else if (i_rpt_valid) begin
      open_r     <= !close;
      last_seg_r <= i_rpt_seg;
    end else if (cut || idle_close) begin
      open_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !open_r || any_report || idle_close) begin
      idle_r <= '0;
    end else begin
      idle_r <= idle_r + IDLE_W'(1);
    end
  end

  // ===========================================================================
  // Totals
  // ===========================================================================

  logic [NUM_CNT-1:0][WIDTH-1:0] count_r;

  always_ff @(posedge i_clk) begin
    logic [WIDTH:0] sum;
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_clear) begin
      count_r <= '0;
    end else begin
      for (int index = 0; index < NUM_CNT; index++) begin
        sum = (WIDTH + 1)'(count_r[index]) + (WIDTH + 1)'(step[index]);
        count_r[index] <= sum[WIDTH] ? '1 : sum[WIDTH-1:0];
      end
    end
  end

  assign o_count = count_r;

  // ===========================================================================
  // Current superframe
  // ===========================================================================

  orm_mon_sf_cnt_t [NUM_CNT-1:0] sf_count_r;
  orm_mon_sf_cnt_t [NUM_CNT-1:0] sf_count_nxt;
  orm_mon_nrg_sum_t [NUM_POL-1:0] err_sum_r;
  orm_mon_nrg_sum_t [NUM_POL-1:0] err_sum_nxt;
  orm_mon_nrg_sum_t [NUM_POL-1:0] ref_sum_r;
  orm_mon_nrg_sum_t [NUM_POL-1:0] ref_sum_nxt;

  // A segment and a preamble end on different beats, so their reports never
  // share a clock and one adder serves both.
  orm_mon_nrg_t [NUM_POL-1:0] err_in;
  orm_mon_nrg_t [NUM_POL-1:0] ref_in;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      err_in[pol] = '0;
      ref_in[pol] = '0;
      if (seg_taken) begin
        err_in[pol] = i_seg_err_energy[pol];
        ref_in[pol] = i_seg_ref_energy[pol];
      end else if (i_pre_valid) begin
        err_in[pol] = i_pre_err_energy[pol];
        ref_in[pol] = i_pre_ref_energy[pol];
      end
    end
  end

  always_comb begin
    logic [SF_CNT_W:0] count_sum;
    for (int index = 0; index < NUM_CNT; index++) begin
      count_sum = (SF_CNT_W + 1)'(sf_count_r[index]) + (SF_CNT_W + 1)'(step[index]);
      sf_count_nxt[index] = count_sum[SF_CNT_W] ? '1 : count_sum[SF_CNT_W-1:0];
    end
    for (int pol = 0; pol < NUM_POL; pol++) begin
      err_sum_nxt[pol] = energy_add(err_sum_r[pol], err_in[pol]);
      ref_sum_nxt[pol] = energy_add(ref_sum_r[pol], ref_in[pol]);
    end
  end

  // A cut starts the next superframe with the increments of its own clock.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || sf_end) begin
      sf_count_r <= '0;
      err_sum_r  <= '0;
      ref_sum_r  <= '0;
    end else if (cut) begin
      for (int index = 0; index < NUM_CNT; index++) begin
        sf_count_r[index] <= SF_CNT_W'(step[index]);
      end
      for (int pol = 0; pol < NUM_POL; pol++) begin
        err_sum_r[pol] <= NRG_SUM_W'(err_in[pol]);
        ref_sum_r[pol] <= NRG_SUM_W'(ref_in[pol]);
      end
    end else begin
      sf_count_r <= sf_count_nxt;
      err_sum_r  <= err_sum_nxt;
      ref_sum_r  <= ref_sum_nxt;
    end
  end

  // ===========================================================================
  // Closed superframe
  // ===========================================================================

  logic                           closed_valid_r;
  orm_mon_sf_cnt_t  [NUM_CNT-1:0] closed_count_r;
  orm_mon_sf_cnt_t  [NUM_CNT-1:0] count_diff_r;
  orm_mon_sf_cnt_t  [NUM_CNT-1:0] count_snr_r;
  orm_mon_nrg_sum_t [NUM_POL-1:0] closed_err_r;
  orm_mon_nrg_sum_t [NUM_POL-1:0] closed_ref_r;

  always_ff @(posedge i_clk) begin
    if (sf_end) begin
      closed_count_r <= sf_count_nxt;
      closed_err_r   <= err_sum_nxt;
      closed_ref_r   <= ref_sum_nxt;
    end else if (cut) begin
      closed_count_r <= sf_count_r;
      closed_err_r   <= err_sum_r;
      closed_ref_r   <= ref_sum_r;
    end
  end

  // The counts follow the SNR pipeline stage by stage, because a report of
  // segment 127 can close a superframe on the clock after an idle close.
  always_ff @(posedge i_clk) begin
    count_diff_r <= closed_count_r;
    count_snr_r  <= count_diff_r;
  end

  // ===========================================================================
  // SNR per polarization
  // ===========================================================================

  logic         [NUM_POL-1:0] snr_ready;
  orm_mon_snr_t [NUM_POL-1:0] snr;
  logic         [NUM_POL-1:0] snr_valid;

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_snr
    orm_mon_snr u_snr (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_valid     (closed_valid_r),
        .i_err_energy(closed_err_r[pol]),
        .i_ref_energy(closed_ref_r[pol]),
        .o_valid     (snr_ready[pol]),
        .o_snr       (snr[pol]),
        .o_snr_valid (snr_valid[pol])
    );
  end

  // ===========================================================================
  // Snapshot and causes
  // ===========================================================================

  orm_mon_snap_t snap_r;

  orm_mon_thr u_thr (
      .i_valid    (snr_ready[POL_X]),
      .i_cfg      (i_cfg),
      .i_count    (count_snr_r),
      .i_snr      (snr),
      .i_snr_valid(snr_valid),
      .o_irq      (o_snap_irq)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_valid_r <= 1'b0;
      snap_r         <= '0;
    end else begin
      closed_valid_r <= sf_end || cut;
      if (snr_ready[POL_X]) begin
        snap_r <= '{
            seq: snap_r.seq + SEQ_W'(1),
            snr_valid: snr_valid,
            snr: snr,
            count: count_snr_r
        };
      end
    end
  end

  assign o_snap = snap_r;

  // ===========================================================================
  // Saturating energy sum
  // ===========================================================================

  function automatic orm_mon_nrg_sum_t energy_add(input orm_mon_nrg_sum_t sum,
                                                  input orm_mon_nrg_t energy);
    logic [NRG_SUM_W:0] wide;
    wide = (NRG_SUM_W + 1)'(sum) + (NRG_SUM_W + 1)'(energy);
    return wide[NRG_SUM_W] ? '1 : wide[NRG_SUM_W-1:0];
  endfunction

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [SNAP_LAT-1:0] close_pipe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_pipe_r <= '0;
    end else begin
      close_pipe_r <= {close_pipe_r[SNAP_LAT-2:0], sf_end || cut};
    end
  end

  for (genvar index = 0; index < NUM_CNT; index++) begin : g_check
    ap_monotonic :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear |=> count_r[index] >= $past(
        count_r[index]
    ))
    else $error("orm_mon: total %0d went down without a clear", index);

    ap_counts_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_clear && !(&count_r[index]) && (WIDTH + 1)'(count_r[index]) + (WIDTH + 1)'(step[index]) <= (WIDTH + 1)'({WIDTH{1'b1}})
      |=> count_r[index] == $past(
        count_r[index]
    ) + WIDTH'($past(
        step[index]
    )))
    else $error("orm_mon: step of total %0d not counted", index);
  end

  // Only a lone report of segment 127 can follow an idle close this closely.
  ap_close_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (sf_end || cut) && close_pipe_r != '0 |-> close && !open_r)
  else $error("orm_mon: superframe closed inside the snapshot pipeline");

  ap_close_or_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(sf_end && cut))
  else $error("orm_mon: close and cut on one clock");

  ap_idle_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) any_report |=> idle_r == '0)
  else $error("orm_mon: a report did not restart the idle count");

  ap_idle_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    open_r && !any_report && !idle_close |=> idle_r == $past(
      idle_r
  ) + IDLE_W'(1))
  else $error("orm_mon: idle count skipped a clock");

  ap_idle_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) idle_close |=> !open_r)
  else $error("orm_mon: superframe still open after its idle close");

  ap_snap_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    snr_ready[POL_X] == close_pipe_r[SNAP_LAT-1] && snr_ready == {NUM_POL{snr_ready[POL_X]}})
  else $error("orm_mon: snapshot not %0d clocks after its close", SNAP_LAT);

  ap_reports_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_rpt_valid && i_pre_valid))
  else $error("orm_mon: segment and preamble reported on one clock");

  ap_pilot_err_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rpt_valid |-> i_pilot_err <= PILOT_ERR_W'(2 * NUM_POL))
  else $error("orm_mon: more pilot errors than known pilot symbols");
`endif

endmodule
