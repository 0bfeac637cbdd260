// =============================================================================
// orm_mon_thr.sv : snapshot threshold and SNR floor compares
// =============================================================================

module orm_mon_thr
  import orm_pkg::*;
  import orm_mon_pkg::*;
(
    input  logic                          i_valid,
    input  orm_mon_cfg_t                  i_cfg,
    input  orm_mon_sf_cnt_t [NUM_CNT-1:0] i_count,
    input  orm_mon_snr_t    [NUM_POL-1:0] i_snr,
    input  logic            [NUM_POL-1:0] i_snr_valid,
    output orm_mon_irq_t                  o_irq
);

  always_comb begin
    o_irq      = '0;
    o_irq.snap = i_valid;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      o_irq.snr_low[pol] = i_valid && i_snr_valid[pol] &&
          (signed'(i_snr[pol]) < signed'(i_cfg.snr_floor[pol]));
    end
    for (int index = 0; index < NUM_CNT; index++) begin
      o_irq.thr[index] = i_valid && (i_count[index] > i_cfg.thr[index]);
    end
  end

endmodule
