// =============================================================================
// orm_frm_pchk.sv : pilot checks held until their stream unit
// =============================================================================

module orm_frm_pchk
  import orm_pkg::*;
  import orm_frm_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_pilot_valid,
    input  logic                      i_pilot_fail,
    input  logic      [SEG_IDX_W-1:0] i_pilot_seg,
    input  logic      [  EPOCH_W-1:0] i_pilot_epoch,
    input  logic                      i_valid,
    input  orm_gate_t                 i_gate,
    output logic                      o_check_valid,
    output logic                      o_check_fail
);

  localparam int ADDR_W    = $clog2(PCHK_DEPTH);
  localparam int HALF_RING = UNIT_RING / 2;
  localparam int PRE_UNIT  = SF_UNITS - 1;

  typedef struct packed {
    orm_unit_idx_t unit;  // unit whose last beat applies the check
    logic          fail;
  } entry_t;

  // a + b modulo the unit ring, for a and b below it
  function automatic orm_unit_idx_t ring_add(input orm_unit_idx_t a, input orm_unit_idx_t b);
    logic [UNIT_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum >= (UNIT_W + 1)'(UNIT_RING)) ? UNIT_W'(sum - (UNIT_W + 1)'(UNIT_RING)) :
        UNIT_W'(sum);
  endfunction

  // 129 e, the ring index of segment 0 of epoch e
  function automatic orm_unit_idx_t sf_base(input logic [EPOCH_W-1:0] epoch);
    return UNIT_W'({epoch, SEG_IDX_W'(0)}) + UNIT_W'(epoch);
  endfunction

  // ===========================================================================
  // Report register
  // ===========================================================================

  // The check of segment k of epoch e takes effect at the last beat of unit
  // 129 e + k + PCHK_UNITS - 1, so the next unit is the first one it can stop.
  logic   report_r;
  entry_t report_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_r <= 1'b0;
    end else begin
      report_r <= i_pilot_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pilot_valid) begin
      report_entry_r <= '{
          unit: ring_add(sf_base(i_pilot_epoch), UNIT_W'(i_pilot_seg) + UNIT_W'(PCHK_UNITS - 1)),
          fail: i_pilot_fail
      };
    end
  end

  // ===========================================================================
  // Gate position
  // ===========================================================================

  // The first beat of a preamble still carries the previous epoch at the gate.
  orm_unit_idx_t gate_unit;
  logic          gate_last;
  logic          gate_first_pre;

  assign gate_first_pre = i_gate.pre && (i_gate.beat == '0);
  assign gate_last = i_gate.beat == BEAT_W'(i_gate.pre ? PRE_BEATS - 1 : SEG_BEATS - 1);

  always_comb begin
    if (!i_gate.pre) begin
      gate_unit = sf_base(i_gate.epoch) + UNIT_W'(i_gate.seg);
    end else if (gate_first_pre) begin
      gate_unit = sf_base(i_gate.epoch) + UNIT_W'(PRE_UNIT);
    end else begin
      gate_unit = ring_add(sf_base(i_gate.epoch), UNIT_W'(UNIT_RING - 1));
    end
  end

  // ===========================================================================
  // Queue of waiting checks
  // ===========================================================================

  entry_t                     queue_r       [PCHK_DEPTH];
  logic          [ADDR_W-1:0] queue_head_r;
  logic          [ADDR_W-1:0] queue_tail_r;
  logic          [  ADDR_W:0] queue_count_r;
  entry_t                     head;
  logic                       head_valid;
  orm_unit_idx_t              head_ahead;
  logic                       apply;
  logic                       stale;
  logic                       push;
  logic                       pop;

  assign head       = queue_r[queue_head_r];
  assign head_valid = (queue_count_r != '0);

  // units from the gate to the head's unit; half a ring or more is behind
  assign head_ahead = ring_add(head.unit, UNIT_W'(UNIT_RING) - gate_unit);

  assign apply      = head_valid && i_gate.active && i_valid && gate_last && (head_ahead == '0);
  assign stale      = head_valid && (head_ahead >= UNIT_W'(HALF_RING));

  // reports that reach a framer in hunt are dropped
  assign push       = report_r && i_gate.active;
  assign pop        = apply || stale;

  always_ff @(posedge i_clk) begin
    if (push) begin
      queue_r[queue_tail_r] <= report_entry_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_gate.active) begin
      queue_head_r  <= '0;
      queue_tail_r  <= '0;
      queue_count_r <= '0;
    end else begin
      if (push) begin
        queue_tail_r <= queue_tail_r + 1'b1;
      end
      if (pop) begin
        queue_head_r <= queue_head_r + 1'b1;
      end
      queue_count_r <= queue_count_r + (ADDR_W + 1)'(push) - (ADDR_W + 1)'(pop);
    end
  end

  assign o_check_valid = apply;
  assign o_check_fail  = head.fail;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  orm_unit_idx_t report_ahead;

  assign report_ahead = ring_add(report_entry_r.unit, UNIT_W'(UNIT_RING) - gate_unit);

  ap_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push |-> queue_count_r < (ADDR_W + 1)'(PCHK_DEPTH) || pop)
  else $error("orm_frm_pchk: more pilot checks waiting than the queue holds");

  // In lock and flywheel every report comes before the beat that applies it.
  ap_report_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push && i_gate.locked |->
        (report_ahead != '0 && report_ahead < UNIT_W'(HALF_RING)) ||
        (report_ahead == '0 && !(gate_last && i_valid)))
  else $error("orm_frm_pchk: pilot check reached the framer after its unit");

  // Reports come in the order of their segments, one a segment. Only a
  // report still waiting can tell the order, because the gap after one that
  // has taken effect can exceed half the ring.
  orm_unit_idx_t tail_unit;
  orm_unit_idx_t push_step;

  assign tail_unit = queue_r[queue_tail_r-1'b1].unit;
  assign push_step = ring_add(report_entry_r.unit, UNIT_W'(UNIT_RING) - tail_unit);

  ap_report_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push && head_valid && i_gate.locked |->
        push_step != '0 && push_step < UNIT_W'(HALF_RING))
  else $error("orm_frm_pchk: pilot check reports out of segment order");

  ap_no_stale_in_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stale |-> !i_gate.locked)
  else $error("orm_frm_pchk: a pilot check was passed over in lock");
`endif

endmodule
