// =============================================================================
// orm_tap_acc.sv : tracked accumulators and the queue of finished sets
// =============================================================================

module orm_tap_acc
  import orm_pkg::*;
  import orm_cfo_pkg::*;
  import orm_tap_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_clear,
    // start at the acquired swap
    input  logic                i_start,
    input  orm_tap_set_t        i_start_taps,
    input  orm_tap_norm_t       i_start_norm,
    input  orm_trk_bank_t [1:0] i_trk_bank,
    // gradients of one outcome, in segment order
    input  logic                i_valid,
    input  logic                i_retrain,
    input  logic                i_data,
    input  orm_seg_id_t         i_id,
    input  orm_grad_set_t       i_grad_pilot,
    input  orm_grad_set_t       i_grad_data,
    // outcome at the head of the queue
    output logic                o_upd_valid,
    output logic                o_upd_retrain,
    output orm_seg_id_t         o_upd_id,
    output orm_tap_set_t        o_upd_taps,
    input  logic                i_upd_take
);

  localparam int ROUND_W = ACC_W + 1;
  localparam int OUT_ROUND_W = ROUND_W - ACC_SHIFT;
  localparam int DELTA_W = STEP_W + 2;
  localparam int ACC_SUM_W = DELTA_W + 1;
  localparam int STAGES = 5;

  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [ACC_SUM_W-1:0] acc_sum_t;
  typedef logic signed [ROUND_W-1:0] round_t;
  typedef logic signed [OUT_ROUND_W-1:0] out_round_t;
  typedef orm_norm_prod_t [NUM_POL-1:0][NUM_POL-1:0][FIR_TAPS-1:0][1:0] norm_set_t;
  typedef step_t [NUM_POL-1:0][NUM_POL-1:0][FIR_TAPS-1:0][1:0] step_set_t;
  typedef delta_t [NUM_POL-1:0][NUM_POL-1:0][FIR_TAPS-1:0][1:0] delta_set_t;

  // ===========================================================================
  // Outcome pipeline
  // ===========================================================================

  logic        [STAGES-1:0] stage_valid_r;
  logic                     stage_retrain_r[STAGES];
  logic                     stage_data_r   [STAGES];
  orm_seg_id_t              stage_id_r     [STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_retrain_r[0] <= i_retrain;
    stage_data_r[0]    <= i_data;
    stage_id_r[0]      <= i_id;
    for (int stage = 1; stage < STAGES; stage++) begin
      stage_retrain_r[stage] <= stage_retrain_r[stage-1];
      stage_data_r[stage]    <= stage_data_r[stage-1];
      stage_id_r[stage]      <= stage_id_r[stage-1];
    end
  end

  orm_tap_norm_t norm_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      norm_r <= i_start_norm;
    end
  end

  // One row of 88 multipliers serves both gradients, the data one a clock
  // later from a copy, because the next segment restarts the sums at once.
  function automatic orm_norm_prod_t norm_of(input orm_grad_t grad, input logic [RECIP_W-1:0] mant);
    return NORM_W'(grad) * signed'(NORM_W'(mant));
  endfunction

  // stage 1: pilot product, copy of the data gradient
  norm_set_t     norm_prod;
  norm_set_t     prod_pilot_r;
  norm_set_t     prod_data_r;
  orm_grad_set_t grad_data_r;
  orm_grad_set_t norm_in;

  assign norm_in = stage_valid_r[0] ? grad_data_r : i_grad_pilot;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int in_pol = 0; in_pol < NUM_POL; in_pol++) begin
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          norm_prod[pol][in_pol][tap][0] = norm_of(norm_in[pol][in_pol][tap].re, norm_r.mant);
          norm_prod[pol][in_pol][tap][1] = norm_of(norm_in[pol][in_pol][tap].im, norm_r.mant);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      grad_data_r  <= i_grad_data;
      prod_pilot_r <= norm_prod;
    end
    if (stage_valid_r[0]) begin
      prod_data_r <= norm_prod;
    end
  end

  // stage 2: data product and both step shifts
  orm_trk_bank_t                   bank;
  logic          [UPD_COUNT_W-1:0] upd_count_r;
  logic          [     LOG2_W-1:0] pilot_log2;
  logic          [ MU_SHIFT_W-1:0] pilot_shift_r;
  logic          [ MU_SHIFT_W-1:0] data_shift_r;
  logic          [     LOG2_W-1:0] leak_log2_r;

  assign bank = i_trk_bank[stage_id_r[0][SEG_IDX_W]];

  // larger pilot step for the first updates of the tracking period
  always_comb begin
    pilot_log2 = bank.mu_trk_log2;
    if (upd_count_r < UPD_COUNT_W'(TRK_FAST)) begin
      pilot_log2 = (bank.mu_trk_log2 > LOG2_W'(TRK_BOOST)) ?
          bank.mu_trk_log2 - LOG2_W'(TRK_BOOST) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    pilot_shift_r <= MU_SHIFT_W'(pilot_log2) + MU_SHIFT_W'(norm_r.exp) - MU_SHIFT_W'(NORM_BASE);
    data_shift_r <= MU_SHIFT_W'(bank.mu_dd_log2) + MU_SHIFT_W'(norm_r.exp) - MU_SHIFT_W'(NORM_BASE);
    leak_log2_r <= bank.leak_log2;
  end

  // stage 3: rounded and saturated steps, leak
  // The leak shift comes from the bank register of stage 2, so that the bank
  // input, which arrives from the parent's registers across a route, meets a
  // register behind its select and not the rounding adder of every
  // accumulator.
  step_set_t    step_pilot_r;
  step_set_t    step_data_r;
  orm_acc_set_t acc_r;
  orm_acc_set_t leak_r;

  function automatic orm_acc_t leak_of(input orm_acc_t value, input logic [LOG2_W-1:0] shift);
    round_t sum;
    if (shift == '0) begin
      return '0;
    end
    sum = round_t'(value) + (round_t'(1) <<< (shift - 1'b1));
    return ACC_W'(sum >>> shift);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int in_pol = 0; in_pol < NUM_POL; in_pol++) begin
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          for (int part = 0; part < 2; part++) begin
            step_pilot_r[pol][in_pol][tap][part] <= STEP_W'(orm_tap_step(
                prod_pilot_r[pol][in_pol][tap][part], pilot_shift_r, STEP_W
            ));
            step_data_r[pol][in_pol][tap][part] <= stage_data_r[1] ? STEP_W'(orm_tap_step(
                prod_data_r[pol][in_pol][tap][part], data_shift_r, STEP_W
            )) : '0;
          end
          leak_r[pol][in_pol][tap].re <= leak_of(acc_r[pol][in_pol][tap].re, leak_log2_r);
          leak_r[pol][in_pol][tap].im <= leak_of(acc_r[pol][in_pol][tap].im, leak_log2_r);
        end
      end
    end
  end

  // stage 4: both steps less the leak, exact
  delta_set_t delta_r;

  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int in_pol = 0; in_pol < NUM_POL; in_pol++) begin
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          delta_r[pol][in_pol][tap][0] <= DELTA_W'(step_pilot_r[pol][in_pol][tap][0]) +
              DELTA_W'(step_data_r[pol][in_pol][tap][0]) - DELTA_W'(leak_r[pol][in_pol][tap].re);
          delta_r[pol][in_pol][tap][1] <= DELTA_W'(step_pilot_r[pol][in_pol][tap][1]) +
              DELTA_W'(step_data_r[pol][in_pol][tap][1]) - DELTA_W'(leak_r[pol][in_pol][tap].im);
        end
      end
    end
  end

  // stage 5: accumulators
  function automatic orm_acc_t acc_of(input orm_acc_t acc, input delta_t delta);
    acc_sum_t sum;
    sum = acc_sum_t'(acc) + acc_sum_t'(delta);
    return ACC_W'(orm_tap_sat(TAP_WIDE_W'(sum), ACC_W));
  endfunction

  logic acc_write;

  assign acc_write = stage_valid_r[3] && !stage_retrain_r[3];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      upd_count_r <= '0;
    end else if (acc_write && upd_count_r != '1) begin
      upd_count_r <= upd_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int in_pol = 0; in_pol < NUM_POL; in_pol++) begin
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          if (i_start) begin
            acc_r[pol][in_pol][tap].re <= ACC_W'(i_start_taps[pol][in_pol][tap].re) <<< ACC_SHIFT;
            acc_r[pol][in_pol][tap].im <= ACC_W'(i_start_taps[pol][in_pol][tap].im) <<< ACC_SHIFT;
          end else if (acc_write) begin
            acc_r[pol][in_pol][tap].re <= acc_of(
                acc_r[pol][in_pol][tap].re, delta_r[pol][in_pol][tap][0]
            );
            acc_r[pol][in_pol][tap].im <= acc_of(
                acc_r[pol][in_pol][tap].im, delta_r[pol][in_pol][tap][1]
            );
          end
        end
      end
    end
  end

  // stage 6: taps into the queue
  localparam round_t ACC_HALF = round_t'(1) <<< (ACC_SHIFT - 1);

  function automatic logic signed [TAP_W-1:0] tap_of(input orm_acc_t acc);
    round_t sum;
    sum = round_t'(acc) + ACC_HALF;
    return TAP_W'(orm_tap_sat(TAP_WIDE_W'(out_round_t'(sum >>> ACC_SHIFT)), TAP_W));
  endfunction

  orm_set_entry_t push_entry;

  always_comb begin
    push_entry.retrain = stage_retrain_r[4];
    push_entry.id      = stage_id_r[4] + orm_seg_id_t'(D_DD);
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int in_pol = 0; in_pol < NUM_POL; in_pol++) begin
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          push_entry.taps[pol][in_pol][tap].re = tap_of(acc_r[pol][in_pol][tap].re);
          push_entry.taps[pol][in_pol][tap].im = tap_of(acc_r[pol][in_pol][tap].im);
        end
      end
    end
  end

  // ===========================================================================
  // Queue of finished sets
  // ===========================================================================

  localparam int SET_PTR_W = $clog2(SET_QUEUE);
  localparam int SET_COUNT_W = $clog2(SET_QUEUE + 1);

  logic                             push;
  logic                             pop;
  logic           [  SET_PTR_W-1:0] wr_ptr_r;
  logic           [  SET_PTR_W-1:0] rd_ptr_r;
  logic           [SET_COUNT_W-1:0] count_r;
  logic                             read_wait_r;
  logic                             out_valid_r;
  orm_set_entry_t                   rd_entry;
  orm_set_entry_t                   out_r;

  assign push = stage_valid_r[4];
  assign pop  = count_r != '0 && !out_valid_r && !read_wait_r;

  orm_ram_1r1w #(
      .WORDS(SET_QUEUE),
      .WIDTH($bits(orm_set_entry_t))
  ) u_sets (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (pop),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(rd_entry),
      .i_wr_en  (push),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(push_entry)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      count_r     <= '0;
      read_wait_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      read_wait_r <= pop;
      if (push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      if (push && !pop) begin
        count_r <= count_r + 1'b1;
      end else if (pop && !push) begin
        count_r <= count_r - 1'b1;
      end
      if (read_wait_r) begin
        out_valid_r <= 1'b1;
      end else if (i_upd_take) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_wait_r) begin
      out_r <= rd_entry;
    end
  end

  assign o_upd_valid   = out_valid_r;
  assign o_upd_retrain = out_r.retrain;
  assign o_upd_id      = out_r.id;
  assign o_upd_taps    = out_r.taps;

  // only the step, leak and data fields of a bank are read here
  logic unused_fields;
  assign unused_fields = ^{bank.dd_en, bank.div_mse_thr, bank.div_run};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ap_set_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    push |-> count_r != SET_COUNT_W'(SET_QUEUE))
  else $error("orm_tap_acc: queue of finished sets full, a set was lost");

  // the leak of an outcome must see the accumulators of the one before
  ap_outcomes_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    i_valid |-> !(|stage_valid_r[2:0]))
  else $error("orm_tap_acc: outcomes closer than the accumulator loop");

  ap_take_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_take |-> out_valid_r)
  else $error("orm_tap_acc: outcome taken before it was ready");
`endif

endmodule
