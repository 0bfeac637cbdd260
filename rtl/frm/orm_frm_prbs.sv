// =============================================================================
// orm_frm_prbs.sv : pilot PRBS, one segment run at a time
// =============================================================================

module orm_frm_prbs
  import orm_pkg::*;
#(
    localparam int LEN_W = 5
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic           [       LEN_W-1:0] i_len,
    input  logic           [PRBS_MAX_LEN-1:0] i_taps,
    input  logic           [PRBS_MAX_LEN-1:0] i_seed_x,
    input  logic           [PRBS_MAX_LEN-1:0] i_seed_y,
    input  logic                              i_load,
    input  logic                              i_next,
    output orm_pilot_run_t [     NUM_POL-1:0] o_pilots,
    output logic                              o_busy
);

  localparam int MIN_LEN = 2;
  localparam int STEP_W = $clog2(PILOT_SYM + 1);
  localparam int LAST_SYM = PILOT_SYM - 1;

  typedef logic [PRBS_MAX_LEN-1:0] lfsr_t;

  typedef struct packed {
    logic  q_bit;
    logic  i_bit;
    lfsr_t state;
  } lfsr_pair_t;

  // ===========================================================================
  // Two steps of the Fibonacci LFSR
  // ===========================================================================

  function automatic lfsr_pair_t two_steps(input lfsr_t state, input lfsr_t taps, input lfsr_t mask,
                                           input lfsr_t top);
    lfsr_pair_t result;
    lfsr_t      next;
    result.i_bit = |(state & top);
    next         = ((state << 1) | lfsr_t'(^(state & taps))) & mask;
    result.q_bit = |(next & top);
    result.state = ((next << 1) | lfsr_t'(^(next & taps))) & mask;
    return result;
  endfunction

  // ===========================================================================
  // Settings, taken at each load
  // ===========================================================================

  logic  [LEN_W-1:0] length;
  lfsr_t             load_mask;
  lfsr_t             load_top;
  lfsr_t             mask_r;
  lfsr_t             top_r;
  lfsr_t             taps_r;

  assign length    = (i_len < LEN_W'(MIN_LEN)) ? LEN_W'(MIN_LEN) : i_len;
  assign load_mask = lfsr_t'((64'(1) << length) - 64'(1));
  assign load_top  = lfsr_t'(64'(1) << (length - 1'b1));

  // ===========================================================================
  // Generator
  // ===========================================================================

  lfsr_t                        lfsr_r   [NUM_POL];
  logic           [ STEP_W-1:0] step_r;
  orm_pilot_run_t [NUM_POL-1:0] work_r;
  orm_pilot_run_t [NUM_POL-1:0] pilots_r;
  lfsr_pair_t                   pair     [NUM_POL];
  lfsr_t                        seed     [NUM_POL];

  assign seed[POL_X] = i_seed_x;
  assign seed[POL_Y] = i_seed_y;

  always_comb begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      pair[pol] = two_steps(lfsr_r[pol], taps_r, mask_r, top_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
      mask_r <= '0;
      top_r  <= '0;
      taps_r <= '0;
      for (int pol = 0; pol < NUM_POL; pol++) begin
        lfsr_r[pol] <= '0;
      end
    end else if (i_load) begin
      step_r <= STEP_W'(1);
      mask_r <= load_mask;
      top_r  <= load_top;
      taps_r <= i_taps & load_mask;
      for (int pol = 0; pol < NUM_POL; pol++) begin
        lfsr_r[pol] <= seed[pol] & load_mask;
      end
    end else if (i_next) begin
      step_r <= STEP_W'(1);
    end else if (step_r != '0) begin
      step_r <= (step_r == STEP_W'(PILOT_SYM)) ? '0 : step_r + 1'b1;
      for (int pol = 0; pol < NUM_POL; pol++) begin
        lfsr_r[pol] <= pair[pol].state;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_r != '0 && !i_load && !i_next) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        work_r[pol][step_r-1'b1] <= '{q_neg: pair[pol].q_bit, i_neg: pair[pol].i_bit};
      end
      if (step_r == STEP_W'(PILOT_SYM)) begin
        for (int pol = 0; pol < NUM_POL; pol++) begin
          pilots_r[pol] <= work_r[pol];
          pilots_r[pol][LAST_SYM] <= '{q_neg: pair[pol].q_bit, i_neg: pair[pol].i_bit};
        end
      end
    end
  end

  assign o_pilots = pilots_r;
  assign o_busy   = (step_r != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ap_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_load || i_next) |-> !o_busy)
  else $error("orm_frm_prbs: new run requested while a run is under way");

  ap_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load && i_next))
  else $error("orm_frm_prbs: load and next on the same clock");
`endif

endmodule
