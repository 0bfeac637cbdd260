// =============================================================================
// orm_bcjr_rec.sv : forward or backward recursion with metric store
// =============================================================================

module orm_bcjr_rec
  import orm_pkg::*;
  import orm_bcjr_pkg::*;
#(
    parameter bit BACKWARD = 1'b0
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_run,
    input  logic              [COUNT_W-1:0] i_count,
    input  orm_bcjr_samples_t               i_sample,
    input  orm_bcjr_setup_t                 i_setup,
    input  orm_bcjr_vtable_t                i_vconst,
    input  orm_bcjr_word_t                  i_other,     // other recursion, same step
    output orm_bcjr_word_t                  o_stored,    // this recursion, step of the other
    output logic                            o_wr_valid,
    output logic              [ STEP_W-1:0] o_wr_step,
    output orm_symm_t                       o_wr_symm
);

  // ===========================================================================
  // Schedule
  // ===========================================================================

  logic                          init;
  logic                          step_active;
  logic             [STEP_W-1:0] pass;
  logic             [STEP_W-1:0] step;
  logic                          second_half;
  logic             [STEP_W-1:0] next_step;
  orm_bcjr_levels_t              allowed_r;

  assign init = i_run && (i_count == COUNT_W'(ACS_OFFSET - 1));
  assign step_active = i_run && (i_count >= COUNT_W'(ACS_OFFSET))
                    && (i_count < COUNT_W'(ACS_OFFSET + SEG_SYM));
  assign pass = STEP_W'(i_count - COUNT_W'(ACS_OFFSET));
  assign step = BACKWARD ? STEP_W'(SEG_SYM - 1) - pass : pass;
  assign second_half = step_active && (pass >= STEP_W'(HALF_STEPS));

  // Pilot steps take only the known level. The mask is decoded a clock
  // ahead to keep it off the add-compare-select path.
  assign next_step = BACKWARD ? step - 1'b1 : step + 1'b1;

  always_ff @(posedge i_clk) begin
    allowed_r <= '1;
    for (int k = 0; k < PILOT_SYM; k++) begin
      if (next_step == STEP_W'(DATA_SYM + k)) begin
        allowed_r <= orm_bcjr_levels_t'(1) << i_setup.pilot[k];
      end
    end
  end

  // ===========================================================================
  // Branch metrics
  // ===========================================================================

  orm_bcjr_bm_vec_t bm;

  orm_bcjr_bm u_bm (
      .i_clk   (i_clk),
      .i_sample(i_sample),
      .i_sh    (i_setup.sh),
      .i_scale (i_setup.scale),
      .i_vconst(i_vconst),
      .o_bm    (bm)
  );

  // ===========================================================================
  // State metrics
  // ===========================================================================

  orm_bcjr_sm_vec_t               metric_r;
  orm_bcjr_mask_t                 valid_r;
  orm_bcjr_mask_t                 lowest_r;
  orm_bcjr_sm_vec_t               acs_metric;
  orm_bcjr_mask_t                 acs_valid;
  logic             [STATE_W-1:0] known_state;

  assign known_state = BACKWARD ? i_setup.end_state : i_setup.start_state;

  orm_bcjr_acs #(
      .BACKWARD(BACKWARD)
  ) u_acs (
      .i_metric (metric_r),
      .i_valid  (valid_r),
      .i_bm     (bm),
      .i_allowed(allowed_r),
      .o_metric (acs_metric),
      .o_valid  (acs_valid)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (init) begin
      valid_r <= orm_bcjr_mask_t'(1) << known_state;
    end else if (step_active) begin
      valid_r <= acs_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (init) begin
      metric_r <= '0;
      lowest_r <= orm_bcjr_mask_t'(1) << known_state;
    end else if (step_active) begin
      metric_r <= acs_metric;
      lowest_r <= orm_bcjr_lowest_mask(acs_valid);
    end
  end

  // ===========================================================================
  // Metric store
  // ===========================================================================

  // Steps 0 to 46 go to the RAM. Step 47 stays in a flop, because the
  // single port still writes when the other recursion needs its first word.
  // Reads go out two clocks ahead so that the macro output is registered.
  localparam int STORE_ADDR_W = $clog2(STORE_WORDS);

  logic                              ram_write;
  logic                              ram_read;
  logic           [STORE_ADDR_W-1:0] ram_addr;
  orm_bcjr_word_t                    ram_data;
  orm_bcjr_word_t                    ram_data_r;
  orm_bcjr_word_t                    last_word_r;
  orm_bcjr_word_t                    own_word;

  assign ram_write = step_active && (pass < STEP_W'(STORE_WORDS));
  assign ram_read  = step_active && (pass >= STEP_W'(HALF_STEPS - 1))
                  && (pass < STEP_W'(SEG_SYM - 2));
  assign ram_addr = ram_write ? STORE_ADDR_W'(pass) : STORE_ADDR_W'(STEP_W'(SEG_SYM - 3) - pass);
  assign own_word = '{lowest: lowest_r, valid: valid_r, metric: metric_r};

  orm_ram_sp #(
      .WORDS(STORE_WORDS),
      .WIDTH(WORD_W)
  ) u_store (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (ram_write || ram_read),
      .i_we     (ram_write),
      .i_addr   (ram_addr),
      .i_wr_data(own_word),
      .o_rd_data(ram_data)
  );

  always_ff @(posedge i_clk) begin
    if (step_active && (pass == STEP_W'(HALF_STEPS - 1))) begin
      last_word_r <= own_word;
    end
    ram_data_r <= ram_data;
  end

  // The choice of the flop word is decoded a clock ahead, in one copy for
  // each sixteenth of the word, because a single select drove every bit of
  // the other recursion's input and missed the clock.
  localparam int SELECT_COPIES = 16;

  (* keep *) logic [SELECT_COPIES-1:0] use_last_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      use_last_word_r <= '0;
    end else begin
      use_last_word_r <= {SELECT_COPIES{i_count == COUNT_W'(ACS_OFFSET + HALF_STEPS - 1)}};
    end
  end

  always_comb begin
    for (int b = 0; b < WORD_W; b++) begin
      o_stored[b] = use_last_word_r[b*SELECT_COPIES/WORD_W] ? last_word_r[b] : ram_data_r[b];
    end
  end

  // ===========================================================================
  // Symbol metrics of the second half
  // ===========================================================================

  orm_bcjr_sm_vec_t alpha;
  orm_bcjr_mask_t   alpha_valid;
  orm_bcjr_mask_t   alpha_lowest;
  orm_bcjr_sm_vec_t beta;
  orm_bcjr_mask_t   beta_valid;
  orm_bcjr_mask_t   beta_lowest;

  assign alpha        = BACKWARD ? i_other.metric : metric_r;
  assign alpha_valid  = BACKWARD ? i_other.valid : valid_r;
  assign alpha_lowest = BACKWARD ? i_other.lowest : lowest_r;
  assign beta         = BACKWARD ? metric_r : i_other.metric;
  assign beta_valid   = BACKWARD ? valid_r : i_other.valid;
  assign beta_lowest  = BACKWARD ? lowest_r : i_other.lowest;

  orm_bcjr_combine u_combine (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (second_half),
      .i_step        (step),
      .i_alpha       (alpha),
      .i_alpha_valid (alpha_valid),
      .i_alpha_lowest(alpha_lowest),
      .i_beta        (beta),
      .i_beta_valid  (beta_valid),
      .i_beta_lowest (beta_lowest),
      .i_bm          (bm),
      .i_allowed     (allowed_r),
      .o_valid       (o_wr_valid),
      .o_step        (o_wr_step),
      .o_symm        (o_wr_symm)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Exact metrics beside the modulo ones. A path of 96 steps stays below
  // 2^16, so 32-bit integers never wrap.
  int unsigned exact_r     [NUM_STATES];
  int unsigned exact_nxt   [NUM_STATES];
  int unsigned spread;
  logic        exact_match;
  logic        wrapped;

  always_comb begin
    spread      = 0;
    exact_match = 1'b1;
    wrapped     = 1'b0;
    for (int o = 0; o < NUM_STATES; o++) begin
      int unsigned low;
      int unsigned high;
      logic        any;
      low  = '1;
      high = 0;
      any  = 1'b0;
      for (int k = 0; k < PAM_LEVELS; k++) begin
        logic        [ STATE_W-1:0] source;
        logic        [BRANCH_W-1:0] branch;
        logic        [ LEVEL_W-1:0] level;
        int unsigned                value;
        source = STATE_W'(BACKWARD ? PAM_LEVELS * k + o / PAM_LEVELS
                                   : PAM_LEVELS * (o % PAM_LEVELS) + k);
        branch = BRANCH_W'(BACKWARD ? NUM_STATES * k + o : PAM_LEVELS * o + k);
        level = LEVEL_W'(BACKWARD ? k : o / PAM_LEVELS);
        value = exact_r[source] + int'(bm[branch]);
        if (valid_r[source] && allowed_r[level]) begin
          any  = 1'b1;
          low  = (value < low) ? value : low;
          high = (value > high) ? value : high;
        end
      end
      exact_nxt[o] = any ? low : 0;
      if (any && (high - low > spread)) begin
        spread = high - low;
      end
      if (valid_r[o] && (metric_r[o] != SM_W'(exact_r[o]))) begin
        exact_match = 1'b0;
      end
      if (valid_r[o] && (exact_r[o] >= (1 << SM_W))) begin
        wrapped = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (init) begin
      exact_r <= '{default: 0};
    end else if (step_active) begin
      exact_r <= exact_nxt;
    end
  end

  // The modulo compare is exact only while the candidates stay this close.
  ap_candidate_spread :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step_active |-> spread < (1 << (SM_W - 1)))
  else $error("orm_bcjr_rec: candidate spread %0d reaches 2^11", $sampled(spread));

  ap_modulo_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_active |-> exact_match)
  else $error("orm_bcjr_rec: modulo metric differs from the exact one");

  ap_state_reached :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_active |-> |valid_r)
  else $error("orm_bcjr_rec: no valid state");

  cp_metric_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) step_active && wrapped);
`endif

endmodule
