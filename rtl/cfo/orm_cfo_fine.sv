// =============================================================================
// orm_cfo_fine.sv : fine frequency loop from per-segment pilot drift
// =============================================================================

module orm_cfo_fine
  import orm_pkg::*;
  import orm_cfo_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // drift from orm_cpr
    input  logic                      i_drift_valid,
    input  logic signed [DRIFT_W-1:0] i_drift,
    input  orm_seg_id_t               i_drift_id,
    input  logic                      i_drift_good,
    // gains in force
    input  logic        [        7:0] i_kp,
    input  logic        [        7:0] i_ki,
    input  logic                      i_gain_load,
    // beat on the NCO input
    input  logic                      i_seg_first,
    input  orm_seg_id_t               i_seg_id,
    // coarse estimate applied on this beat, end of stream
    input  logic                      i_coarse_apply,
    input  orm_freq_t                 i_coarse_freq,
    input  orm_seg_id_t               i_coarse_id,
    input  logic                      i_stream_end,
    // update for this beat
    output logic                      o_apply,
    output orm_freq_t                 o_freq
);

  localparam int QUEUE_DEPTH = 16;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int GAIN_W = 8;
  localparam int PROD_W = DRIFT_W + GAIN_W + 1;
  localparam int SETTLE = 4;  // clocks from a new head to a valid candidate
  localparam int SETTLE_W = $clog2(SETTLE + 1);

  typedef struct packed {
    orm_seg_id_t               target;
    logic signed [DRIFT_W-1:0] drift;
  } entry_t;

  // ===========================================================================
  // Acceptance
  // ===========================================================================

  logic        coarse_seen_r;
  orm_seg_id_t coarse_id_r;
  logic        accept;

  assign accept = i_drift_valid && i_drift_good && coarse_seen_r && !orm_seg_before(
      i_drift_id, coarse_id_r
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coarse_seen_r <= 1'b0;
    end else if (i_coarse_apply) begin
      coarse_seen_r <= 1'b1;
    end else if (i_stream_end) begin
      coarse_seen_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_coarse_apply) begin
      coarse_id_r <= i_coarse_id;
    end
  end

  // ===========================================================================
  // Pending updates
  // ===========================================================================

  entry_t               queue_r [QUEUE_DEPTH];
  logic   [QUEUE_W-1:0] head_r;
  logic   [QUEUE_W-1:0] tail_r;
  logic   [  QUEUE_W:0] count_r;
  logic                 flush;
  logic                 pop;
  logic                 late;
  logic                 due;
  entry_t               head;

  assign flush = i_coarse_apply || i_stream_end;
  assign due   = count_r != '0 && i_seg_first && i_seg_id == head.target;
  assign late  = count_r != '0 && i_seg_first && orm_seg_before(head.target, i_seg_id);
  assign pop   = due || late;

  always_ff @(posedge i_clk) begin
    if (accept) begin
      queue_r[tail_r] <= '{target: i_drift_id + orm_seg_id_t'(FINE_D), drift: i_drift};
    end
  end

  // The head is read one clock late to keep the queue read out of the NCO
  // path. A new head waits SETTLE clocks anyway before it may apply.
  always_ff @(posedge i_clk) begin
    head <= queue_r[head_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (accept) begin
        tail_r <= tail_r + 1'b1;
      end
      if (pop) begin
        head_r <= head_r + 1'b1;
      end
      count_r <= count_r + (QUEUE_W + 1)'(accept) - (QUEUE_W + 1)'(pop);
    end
  end

  // ===========================================================================
  // Candidate for the head
  // ===========================================================================

  orm_freq_t                  integral_r;
  orm_freq_t                  integral_next_r;
  orm_freq_t                  freq_next_r;
  logic signed [  FREQ_W-1:0] step_r;
  logic signed [  FREQ_W-1:0] proportional_r;
  logic        [  GAIN_W-1:0] kp_r;
  logic        [  GAIN_W-1:0] ki_r;
  logic        [SETTLE_W-1:0] settle_r;
  logic                       head_new;

  always_ff @(posedge i_clk) begin
    if (i_gain_load) begin
      kp_r <= i_kp;
      ki_r <= i_ki;
    end
  end

  // products and rounding
  always_ff @(posedge i_clk) begin
    logic signed [PROD_W-1:0] ki_drift;
    logic signed [PROD_W-1:0] kp_drift;
    ki_drift = PROD_W'(signed'({1'b0, ki_r})) * PROD_W'(head.drift);
    kp_drift = PROD_W'(signed'({1'b0, kp_r})) * PROD_W'(head.drift);
    step_r         <= FREQ_W'(orm_round(ARITH_W'(ki_drift), FINE_KI_SHIFT));
    proportional_r <= FREQ_W'(orm_round(ARITH_W'(kp_drift), FINE_KP_SHIFT));
  end

  // integrator and frequency
  always_ff @(posedge i_clk) begin
    integral_next_r <= FREQ_W'(orm_sat(ARITH_W'(integral_r) + ARITH_W'(step_r), FREQ_W));
    freq_next_r <= FREQ_W'(orm_sat(ARITH_W'(integral_next_r) + ARITH_W'(proportional_r), FREQ_W));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      integral_r <= '0;
    end else if (i_coarse_apply) begin
      integral_r <= i_coarse_freq;
    end else if (due) begin
      integral_r <= integral_next_r;
    end
  end

  // The candidate is valid once head, gains and integrator have been still
  // for SETTLE clocks.
  assign head_new = pop || flush || i_gain_load || (accept && count_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || head_new) begin
      settle_r <= '0;
    end else if (settle_r != SETTLE_W'(SETTLE)) begin
      settle_r <= settle_r + 1'b1;
    end
  end

  assign o_apply = due && !flush;
  assign o_freq  = freq_next_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ap_not_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(late && !flush))
  else $error("orm_cfo_fine: drift update reached its segment late");

  ap_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_apply |-> settle_r == SETTLE_W'(SETTLE))
  else $error("orm_cfo_fine: update applied before its candidate settled");

  ap_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && !flush |-> count_r < (QUEUE_W + 1)'(QUEUE_DEPTH) || pop)
  else $error("orm_cfo_fine: drift queue overflow");
`endif

endmodule
