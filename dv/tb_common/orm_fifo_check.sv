// =============================================================================
// orm_fifo_check.sv : one FIFO configuration against a queue model
// =============================================================================

module orm_fifo_check
  import orm_tb_common_pkg::*;
#(
    parameter int          WIDTH     = 8,
    parameter int          DEPTH     = 4,
    parameter int unsigned SEED      = 1,
    parameter int          TRANSFERS = 4000
) (
    input  logic i_clk,
    output logic o_done
);

  localparam string TEST = "common_fifo";
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int PHASE_CYCLES = 150;

  logic               rst_n;
  logic               wr_valid;
  logic               wr_ready;
  logic [  WIDTH-1:0] wr_data;
  logic               rd_valid;
  logic               rd_ready;
  logic [  WIDTH-1:0] rd_data;
  logic [COUNT_W-1:0] count;

  orm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n),
      .i_wr_valid(wr_valid),
      .o_wr_ready(wr_ready),
      .i_wr_data (wr_data),
      .o_rd_valid(rd_valid),
      .i_rd_ready(rd_ready),
      .o_rd_data (rd_data),
      .o_count   (count)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  orm_tb_rng rng;
  int        popped;
  bit        reset_done;
  bit        wr_taken;
  int        push_percent;
  int        pop_percent;

  // Inputs change on the falling edge. A word offered stays until taken.
  initial begin
    int phase_left;
    bit first_after_reset;
    rng          = new(SEED);
    rst_n        = 1'b0;
    wr_valid     = 1'b0;
    wr_data      = '0;
    rd_ready     = 1'b0;
    reset_done   = 1'b0;
    push_percent = 50;
    pop_percent  = 50;
    phase_left   = 0;
    repeat (4) @(negedge i_clk);
    rst_n             = 1'b1;
    first_after_reset = 1'b1;

    forever begin
      if (!reset_done && popped >= TRANSFERS / 2 && wr_valid && count != '0) begin
        // One reset with words stored and a word offered
        reset_done = 1'b1;
        rst_n      = 1'b0;
        rd_ready   = rng.chance(50);
        repeat (1 + rng.below(4)) @(negedge i_clk);
        rst_n             = 1'b1;
        first_after_reset = 1'b1;
      end

      if (phase_left == 0) begin
        // Fill-heavy, drain-heavy, balanced and streaming phases
        case (rng.below(
            4
        ))
          0: begin
            push_percent = 90;
            pop_percent  = 15;
          end
          1: begin
            push_percent = 15;
            pop_percent  = 90;
          end
          2: begin
            push_percent = 50;
            pop_percent  = 50;
          end
          default: begin
            push_percent = 100;
            pop_percent  = 100;
          end
        endcase
        phase_left = PHASE_CYCLES;
      end
      phase_left = phase_left - 1;

      if (first_after_reset) begin
        wr_valid = 1'b1;
        wr_data  = WIDTH'(rng.next());
      end else if (!wr_valid || wr_taken) begin
        wr_valid = rng.chance(push_percent);
        wr_data  = WIDTH'(rng.next());
      end
      rd_ready          = rng.chance(pop_percent);
      first_after_reset = 1'b0;
      @(negedge i_clk);
    end
  end

  // ===========================================================================
  // Model and checks
  // ===========================================================================

  logic [WIDTH-1:0] model               [$];
  bit               started;
  bit               rst_n_prev;
  int               clocks_out_of_reset;
  int               full_stalls;
  int               empty_waits;
  int               both_moves;

  initial begin
    popped              = 0;
    started             = 1'b0;
    rst_n_prev          = 1'b0;
    clocks_out_of_reset = 0;
    full_stalls         = 0;
    empty_waits         = 0;
    both_moves          = 0;
    wr_taken            = 1'b0;
    o_done              = 1'b0;

    forever begin
      @(posedge i_clk);

      // Flags reflect the previous clock, which may have been in reset
      if (!started) begin
        started = 1'b1;
      end else if (!rst_n_prev) begin
        if (wr_ready !== 1'b0 || rd_valid !== 1'b0 || count !== '0) begin
          tb_fail(TEST, $sformatf("depth %0d flags set in the clock after reset", DEPTH));
        end
      end else begin
        if (count !== COUNT_W'(model.size())) begin
          tb_fail(TEST, $sformatf("depth %0d count %0d, model holds %0d", DEPTH, count, model.size()
                  ));
        end
        if (wr_ready !== (model.size() < DEPTH) || rd_valid !== (model.size() > 0)) begin
          tb_fail(TEST, $sformatf(
                  "depth %0d ready %0b valid %0b with %0d words held",
                  DEPTH, wr_ready, rd_valid, model.size()));
        end
      end

      wr_taken = 1'b0;
      if (!rst_n) begin
        model.delete();
      end else begin
        if (rd_valid && rd_ready) begin
          if (rd_data !== model[0]) begin
            tb_fail(TEST, $sformatf("depth %0d read %h, expected %h", DEPTH, rd_data, model[0]));
          end
          void'(model.pop_front());
          popped = popped + 1;
        end
        if (wr_valid && wr_ready) begin
          model.push_back(wr_data);
          wr_taken = 1'b1;
        end
        if (clocks_out_of_reset == 1 && !wr_taken) begin
          tb_fail(TEST, $sformatf("depth %0d word offered at reset release not taken", DEPTH));
        end
        if (wr_valid && !wr_ready && rst_n_prev) full_stalls = full_stalls + 1;
        if (rd_ready && !rd_valid && rst_n_prev) empty_waits = empty_waits + 1;
        if (wr_valid && wr_ready && rd_valid && rd_ready) both_moves = both_moves + 1;
      end
      clocks_out_of_reset = rst_n ? clocks_out_of_reset + 1 : 0;
      rst_n_prev          = rst_n;

      if (popped >= TRANSFERS && reset_done) begin
        if (full_stalls == 0 || empty_waits == 0 || (DEPTH > 1 && both_moves == 0)) begin
          tb_fail(TEST, $sformatf(
                  "depth %0d not exercised (full %0d, empty %0d, both %0d)",
                  DEPTH, full_stalls, empty_waits, both_moves));
        end
        o_done = 1'b1;
      end
    end
  end

endmodule
