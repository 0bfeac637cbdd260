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
  localparam int SETTLE = 6;  // clocks a new head waits before it may apply
  localparam int SETTLE_W = $clog2(SETTLE + 1);

  typedef struct packed {
    orm_seg_id_t               target;
    logic signed [DRIFT_W-1:0] drift;
  } entry_t;

  // ===========================================================================
  // Acceptance
  // ===========================================================================

  logic        coarse_seen_r;
  logic        coarse_near_r;
  orm_seg_id_t coarse_id_r;
  orm_seg_id_t coarse_end;
  logic        coarse_passed;
  logic        before_coarse;
  logic        accept;

  // Segment IDs wrap around, so a drift is compared with the coarse segment
  // only until segment coarse + FINE_D starts. A drift from before the coarse
  // segment that arrives later than that is late and is dropped as such.
  assign coarse_end    = coarse_id_r + orm_seg_id_t'(FINE_D);
  assign coarse_passed = i_seg_first && !orm_seg_before(i_seg_id, coarse_end);
  assign before_coarse = coarse_near_r && orm_seg_before(i_drift_id, coarse_id_r);
  assign accept        = i_drift_valid && i_drift_good && coarse_seen_r && !before_coarse;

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
    if (!i_rst_n) begin
      coarse_near_r <= 1'b0;
    end else if (i_coarse_apply) begin
      coarse_near_r <= 1'b1;
    end else if (coarse_passed) begin
      coarse_near_r <= 1'b0;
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

  entry_t                queue_r      [QUEUE_DEPTH];
  logic   [ QUEUE_W-1:0] head_r;
  logic   [ QUEUE_W-1:0] tail_r;
  logic   [   QUEUE_W:0] count_r;
  entry_t                head_entry_r;
  logic                  head_valid_r;
  logic                  head_moved;
  logic   [SETTLE_W-1:0] settle_r;
  logic                  head_check;
  logic                  settled;
  logic                  at_target;
  logic                  overdue;
  logic                  flush;
  logic                  pop;
  logic                  late;
  logic                  due;

  // A head that has not settled by its segment is dropped as late, to avoid
  // applying a partly computed candidate.
  assign flush      = i_coarse_apply || i_stream_end;
  assign settled    = settle_r == SETTLE_W'(SETTLE);
  assign head_check = count_r != '0 && i_seg_first && head_valid_r;
  assign at_target  = head_check && i_seg_id == head_entry_r.target;
  assign overdue    = head_check && orm_seg_before(head_entry_r.target, i_seg_id);
  assign due        = at_target && settled;
  assign late       = overdue || (at_target && !settled);
  assign pop        = due || late;

  always_ff @(posedge i_clk) begin
    if (accept) begin
      queue_r[tail_r] <= '{target: i_drift_id + orm_seg_id_t'(FINE_D), drift: i_drift};
    end
  end

  // The head is read one clock late to keep the queue read out of the NCO
  // path. After a pop, a flush or a write into the empty queue the register
  // still holds the old entry for one clock, and it is not compared then.
  assign head_moved = pop || flush || (accept && count_r == '0);

  always_ff @(posedge i_clk) begin
    head_entry_r <= queue_r[head_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else begin
      head_valid_r <= !head_moved;
    end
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

  orm_freq_t                integral_r;
  orm_freq_t                integral_next_r;
  orm_freq_t                freq_next_r;
  logic signed [FREQ_W-1:0] step_r;
  logic signed [FREQ_W-1:0] proportional_r;
  logic        [GAIN_W-1:0] kp_r;
  logic        [GAIN_W-1:0] ki_r;
  logic                     head_new;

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
    ki_drift = PROD_W'(signed'({1'b0, ki_r})) * PROD_W'(head_entry_r.drift);
    kp_drift = PROD_W'(signed'({1'b0, kp_r})) * PROD_W'(head_entry_r.drift);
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

  // The candidate is ready four clocks after the head, gains or integrator
  // change, but a new head waits SETTLE clocks. A drift that reaches orm_cfo
  // less than six clocks before the first beat of its segment is then late,
  // since that beat meets this module one clock after the input register.
  assign head_new = head_moved || i_gain_load;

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
