// =============================================================================
// orm_tap_grad.sv : gradient product array, one position a clock
// =============================================================================

module orm_tap_grad
  import orm_pkg::*;
  import orm_tap_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_clear,
    // one position of a segment
    input  logic                        i_valid,
    input  logic                        i_first,
    input  logic                        i_last,
    input  logic                        i_data,
    input  orm_cerr_t     [NUM_POL-1:0] i_err,
    input  orm_dd_rgr_t                 i_rgr,
    // gradients of the segment, three clocks after its last position
    output logic                        o_valid,
    output orm_grad_set_t               o_grad_pilot,
    output orm_grad_set_t               o_grad_data
);

  localparam int PROD_W = ERR_W + DROT_W;

  typedef logic signed [PROD_W-1:0] prod_t;

  // ===========================================================================
  // Products
  // ===========================================================================

  // 44 complex products, e_p * conj(x_q[2m + 5 - k])
  prod_t rr_r[NUM_POL][NUM_POL][FIR_TAPS];
  prod_t ii_r[NUM_POL][NUM_POL][FIR_TAPS];
  prod_t ir_r[NUM_POL][NUM_POL][FIR_TAPS];
  prod_t ri_r[NUM_POL][NUM_POL][FIR_TAPS];
  logic prod_valid_r;
  logic prod_first_r;
  logic prod_last_r;
  logic prod_data_r;

  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int in_pol = 0; in_pol < NUM_POL; in_pol++) begin
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          orm_drot_smp_t x;
          x = i_rgr[in_pol][tap];
          rr_r[pol][in_pol][tap] <= PROD_W'(i_err[pol].re) * PROD_W'(x.re);
          ii_r[pol][in_pol][tap] <= PROD_W'(i_err[pol].im) * PROD_W'(x.im);
          ir_r[pol][in_pol][tap] <= PROD_W'(i_err[pol].im) * PROD_W'(x.re);
          ri_r[pol][in_pol][tap] <= PROD_W'(i_err[pol].re) * PROD_W'(x.im);
        end
      end
    end
    prod_first_r <= i_first;
    prod_last_r  <= i_last;
    prod_data_r  <= i_data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      prod_valid_r <= 1'b0;
    end else begin
      prod_valid_r <= i_valid;
    end
  end

  // ===========================================================================
  // Complex terms
  // ===========================================================================

  // flag copies of one tap word
  typedef struct packed {
    logic pilot;
    logic data;
  } sum_flags_t;

  typedef sum_flags_t [NUM_POL-1:0][NUM_POL-1:0][FIR_TAPS-1:0] flag_copies_t;

  orm_grad_set_t term_r;
  logic          term_valid_r;
  logic          term_last_r;

  // Each sum of each tap word takes its own copy of the restart and data
  // flags, so that no flag fans out to thousands of pins. keep holds the
  // copies apart, because synthesis would merge them as equal.
  (* keep *) flag_copies_t term_first_r;
  (* keep *) flag_copies_t term_data_r;

  always_ff @(posedge i_clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int in_pol = 0; in_pol < NUM_POL; in_pol++) begin
        for (int tap = 0; tap < FIR_TAPS; tap++) begin
          term_r[pol][in_pol][tap].re <= GRAD_W'(rr_r[pol][in_pol][tap]) +
              GRAD_W'(ii_r[pol][in_pol][tap]);
          term_r[pol][in_pol][tap].im <= GRAD_W'(ir_r[pol][in_pol][tap]) -
              GRAD_W'(ri_r[pol][in_pol][tap]);
        end
      end
    end
    term_first_r <= {$bits(flag_copies_t){prod_first_r}};
    term_data_r  <= {$bits(flag_copies_t){prod_data_r}};
    term_last_r  <= prod_last_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      term_valid_r <= 1'b0;
    end else begin
      term_valid_r <= prod_valid_r;
    end
  end

  // ===========================================================================
  // Accumulators
  // ===========================================================================

  // The first position of a segment restarts both sums, so no clear is
  // needed between segments.
  orm_grad_set_t grad_pilot_r;
  orm_grad_set_t grad_data_r;
  logic          done_r;

  always_ff @(posedge i_clk) begin
    if (term_valid_r) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        for (int in_pol = 0; in_pol < NUM_POL; in_pol++) begin
          for (int tap = 0; tap < FIR_TAPS; tap++) begin
            orm_cgrad_t term;
            orm_cgrad_t pilot_base;
            orm_cgrad_t data_base;
            sum_flags_t first;
            sum_flags_t is_data;
            term       = term_r[pol][in_pol][tap];
            first      = term_first_r[pol][in_pol][tap];
            is_data    = term_data_r[pol][in_pol][tap];
            pilot_base = first.pilot ? '0 : grad_pilot_r[pol][in_pol][tap];
            data_base  = first.data ? '0 : grad_data_r[pol][in_pol][tap];

            if (is_data.pilot) begin
              grad_pilot_r[pol][in_pol][tap] <= pilot_base;
            end else begin
              grad_pilot_r[pol][in_pol][tap].re <= pilot_base.re + term.re;
              grad_pilot_r[pol][in_pol][tap].im <= pilot_base.im + term.im;
            end

            if (is_data.data) begin
              grad_data_r[pol][in_pol][tap].re <= data_base.re + term.re;
              grad_data_r[pol][in_pol][tap].im <= data_base.im + term.im;
            end else begin
              grad_data_r[pol][in_pol][tap] <= data_base;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      done_r <= 1'b0;
    end else begin
      done_r <= term_valid_r && term_last_r;
    end
  end

  assign o_valid      = done_r;
  assign o_grad_pilot = grad_pilot_r;
  assign o_grad_data  = grad_data_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the positions of a segment run from its first to its last, unbroken
  logic open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      open_r <= 1'b0;
    end else if (prod_valid_r) begin
      open_r <= !prod_last_r;
    end
  end

  ap_first_opens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
    prod_valid_r |-> prod_first_r == !open_r)
  else $error("orm_tap_grad: a position outside its segment's run");
`endif

endmodule
