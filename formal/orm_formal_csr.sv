// =============================================================================
// orm_formal_csr.sv : commit boundary proof of orm_csr
// =============================================================================

module orm_formal_csr
  import orm_pkg::*;
  import orm_mon_pkg::*;
  import orm_csr_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_psel,
    input logic                             i_penable,
    input logic                             i_pwrite,
    input orm_csr_addr_t                    i_paddr,
    input orm_csr_data_t                    i_pwdata,
    input logic            [APB_STRB_W-1:0] i_pstrb,
    input logic            [           2:0] i_pprot,
    input logic                             i_sf_start,
    input logic                             i_chain_empty,
    input logic            [   EPOCH_W-1:0] i_epoch,
    input orm_sync_state_e                  i_sync_state,
    input logic                             i_los,
    input logic                             i_blank,
    input logic                             i_acquired,
    input logic                             i_retraining,
    input logic            [          15:0] i_pwr_x,
    input logic            [          15:0] i_pwr_y,
    input orm_mon_event_t                   i_event,
    input orm_mon_count_t                   i_count
);

  orm_cfg_t cfg;

  orm_csr u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_prdata     (),
      .o_pready     (),
      .o_pslverr    (),
      .o_cfg        (cfg),
      .o_ctrl_enable(),
      .o_retrain_req(),
      .o_cnt_clear  (),
      .o_irq        (),
      .i_sf_start   (i_sf_start),
      .i_chain_empty(i_chain_empty),
      .i_epoch      (i_epoch),
      .i_sync_state (i_sync_state),
      .i_los        (i_los),
      .i_blank      (i_blank),
      .i_acquired   (i_acquired),
      .i_retraining (i_retraining),
      .i_pwr_x      (i_pwr_x),
      .i_pwr_y      (i_pwr_y),
      .i_event      (i_event),
      .i_count      (i_count)
  );

  // ===========================================================================
  // Boundary history
  // ===========================================================================

  // The chain reports empty one clock before a commit may use it, because
  // the flag is registered on its way in.
  orm_cfg_t cfg_prev_r;
  logic     running_r;
  logic     sf_start_r;
  logic     empty_r;
  logic     empty_before_r;

  always_ff @(posedge i_clk) begin
    cfg_prev_r     <= cfg;
    running_r      <= i_rst_n;
    sf_start_r     <= i_sf_start;
    empty_r        <= i_chain_empty;
    empty_before_r <= empty_r;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (i_rst_n && running_r && (cfg != cfg_prev_r)) begin
      assert (sf_start_r || empty_before_r);
    end
  end

endmodule
