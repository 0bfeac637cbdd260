// =============================================================================
// orm_pp_queue_check.sv : one ping-pong queue configuration against a model
// =============================================================================

module orm_pp_queue_check
  import orm_tb_common_pkg::*;
#(
    parameter int          WIDTH  = 12,
    parameter int          DEPTH  = 96,
    parameter int unsigned SEED   = 1,
    parameter int          BLOCKS = 60
) (
    input  logic i_clk,
    output logic o_done
);

  localparam string TEST = "common_pp_queue";
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int PHASE_CYCLES = 4 * DEPTH + 20;
  localparam int REFUSED_WRITES = 4;

  logic              rst_n;
  logic              wr_valid;
  logic [ WIDTH-1:0] wr_data;
  logic              wr_full;
  logic              rd_ready_block;
  logic [ADDR_W-1:0] rd_addr_a;
  logic [ WIDTH-1:0] rd_data_a;
  logic [ADDR_W-1:0] rd_addr_b;
  logic [ WIDTH-1:0] rd_data_b;
  logic              rd_release;

  orm_pp_queue #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_wr_valid      (wr_valid),
      .i_wr_data       (wr_data),
      .o_wr_full       (wr_full),
      .o_rd_ready_block(rd_ready_block),
      .i_rd_addr_a     (rd_addr_a),
      .o_rd_data_a     (rd_data_a),
      .i_rd_addr_b     (rd_addr_b),
      .o_rd_data_b     (rd_data_b),
      .i_rd_release    (rd_release)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  typedef enum int {
    READER_IDLE,
    READER_SWEEP,
    READER_WAIT
  } reader_state_e;

  orm_tb_rng     rng;
  reader_state_e reader_state;
  int            released;
  int            filling_size;
  bit            reset_done;
  bit            refused_done;
  bit            refusing;
  int            full_stalls;

  // Inputs change on the falling edge, where the flags of the coming edge
  // are already settled.
  initial begin
    int phase_left;
    int push_percent;
    int step_percent;
    bit reader_hold;
    int progress;
    int wait_left;
    int refuse_left;
    bit align;
    int align_left;
    rng          = new(SEED);
    rst_n        = 1'b0;
    wr_valid     = 1'b0;
    wr_data      = '0;
    rd_addr_a    = '0;
    rd_addr_b    = ADDR_W'(DEPTH - 1);
    rd_release   = 1'b0;
    reader_state = READER_IDLE;
    reset_done   = 1'b0;
    refused_done = 1'b0;
    refusing     = 1'b0;
    full_stalls  = 0;
    phase_left   = 0;
    push_percent = 50;
    step_percent = 50;
    reader_hold  = 1'b0;
    progress     = 0;
    wait_left    = 0;
    refuse_left  = 0;
    align        = 1'b0;
    align_left   = 0;
    repeat (4) @(negedge i_clk);
    rst_n = 1'b1;

    forever begin
      // One reset with a block part written and another being read
      if (!reset_done && released >= BLOCKS / 2 && (filling_size > 0 || DEPTH == 1) &&
          reader_state == READER_SWEEP) begin
        reset_done = 1'b1;
        rst_n      = 1'b0;
        wr_valid   = 1'b1;
        rd_release = rng.chance(50);
        repeat (1 + rng.below(4)) @(negedge i_clk);
        rst_n        = 1'b1;
        reader_state = READER_IDLE;
        progress     = 0;
      end

      if (phase_left == 0) begin
        push_percent = (rng.below(3) == 0) ? 100 : 20 + int'(rng.below(70));
        step_percent = (rng.below(3) == 0) ? 100 : 20 + int'(rng.below(70));
        reader_hold  = rng.chance(30);
        phase_left   = PHASE_CYCLES;
      end
      phase_left = phase_left - 1;

      // Directed refusal: words offered to a full queue with its check off
      if (!refused_done && !refusing && wr_full && rd_ready_block && rst_n &&
          reader_state != READER_SWEEP) begin
        refusing    = 1'b1;
        refuse_left = REFUSED_WRITES;
        $assertoff(0, u_dut.ap_no_write_when_full);
      end

      // Writer
      if (refusing) begin
        wr_valid = 1'b1;
        wr_data  = WIDTH'(rng.next());
        if (refuse_left == 0) begin
          wr_valid     = 1'b0;
          refusing     = 1'b0;
          refused_done = 1'b1;
          $asserton(0, u_dut.ap_no_write_when_full);
        end
        refuse_left = refuse_left - 1;
      end else if (rng.chance(push_percent)) begin
        if (wr_full) begin
          wr_valid    = 1'b0;
          full_stalls = full_stalls + 1;
        end else begin
          wr_valid = 1'b1;
          wr_data  = WIDTH'(rng.next());
        end
      end else begin
        wr_valid = 1'b0;
        wr_data  = WIDTH'(rng.next());
      end

      // Reader: a sweep reads every word forward on port a and backward on
      // port b, with stray random addresses in between
      rd_release = 1'b0;
      case (reader_state)
        READER_IDLE: begin
          if (rd_ready_block && rst_n) begin
            reader_state = READER_SWEEP;
            progress     = 0;
            rd_addr_a    = '0;
            rd_addr_b    = ADDR_W'(DEPTH - 1);
          end
        end
        READER_SWEEP: begin
          if (rng.chance(15)) begin
            rd_addr_a = ADDR_W'(rng.below(DEPTH));
            rd_addr_b = ADDR_W'(rng.below(DEPTH));
          end else if (rng.chance(step_percent)) begin
            progress = progress + 1;
            if (progress == DEPTH) begin
              reader_state = READER_WAIT;
              wait_left    = int'(rng.below(4));
              align        = rng.chance(30);
              align_left   = 2 * DEPTH;
            end else begin
              rd_addr_a = ADDR_W'(progress);
              rd_addr_b = ADDR_W'(DEPTH - 1 - progress);
            end
          end
        end
        default: begin
          if (wait_left > 0) begin
            wait_left = wait_left - 1;
          end else if (align && align_left > 0 && !(wr_valid && filling_size == DEPTH - 1)) begin
            // Wait to release on the clock that completes the next block
            align_left = align_left - 1;
          end else if (!reader_hold && !refusing) begin
            rd_release   = 1'b1;
            reader_state = READER_IDLE;
          end
        end
      endcase
      @(negedge i_clk);
    end
  end

  // ===========================================================================
  // Model and checks
  // ===========================================================================

  logic [WIDTH-1:0] held_words          [$];
  logic [WIDTH-1:0] filling_words       [$];
  bit               started;
  bit               rst_n_prev;
  int               clocks_out_of_reset;
  int               refused;
  int               swaps;

  initial begin
    released            = 0;
    filling_size        = 0;
    started             = 1'b0;
    rst_n_prev          = 1'b0;
    clocks_out_of_reset = 0;
    refused             = 0;
    swaps               = 0;
    o_done              = 1'b0;

    forever begin
      int held_blocks;
      bit block_done;
      @(posedge i_clk);
      held_blocks = held_words.size() / DEPTH;

      // Flags reflect the previous clock, which may have been in reset
      if (!started) begin
        started = 1'b1;
      end else if (!rst_n_prev) begin
        if (wr_full !== 1'b1 || rd_ready_block !== 1'b0) begin
          tb_fail(TEST, $sformatf("depth %0d flags wrong in the clock after reset", DEPTH));
        end
      end else if (rd_ready_block !== (held_blocks > 0) || wr_full !== (held_blocks == 2)) begin
        tb_fail(TEST, $sformatf(
                "depth %0d ready %0b full %0b with %0d blocks held",
                DEPTH, rd_ready_block, wr_full, held_blocks));
      end

      if (!rst_n) begin
        held_words.delete();
        filling_words.delete();
      end else begin
        if (rd_ready_block) begin
          if (rd_data_a !== held_words[rd_addr_a] || rd_data_b !== held_words[rd_addr_b]) begin
            tb_fail(TEST, $sformatf(
                    "depth %0d block %0d read %h at %0d and %h at %0d, expected %h and %h",
                    DEPTH, released, rd_data_a, rd_addr_a, rd_data_b, rd_addr_b,
                    held_words[rd_addr_a], held_words[rd_addr_b]));
          end
        end

        if (rd_release) begin
          if (!rd_ready_block) begin
            tb_fail(TEST, $sformatf("depth %0d bench released with no block held", DEPTH));
          end
          for (int word = 0; word < DEPTH; word++) begin
            void'(held_words.pop_front());
          end
          released = released + 1;
        end

        block_done = 1'b0;
        if (wr_valid && wr_full) begin
          if (!refusing) begin
            tb_fail(TEST, $sformatf("depth %0d bench wrote while full", DEPTH));
          end
          refused = refused + 1;
        end else if (wr_valid) begin
          filling_words.push_back(wr_data);
          if (filling_words.size() == DEPTH) begin
            held_words    = {held_words, filling_words};
            filling_words = {};
            block_done    = 1'b1;
          end
        end
        if (block_done && rd_release) begin
          swaps = swaps + 1;
        end

        if (clocks_out_of_reset == 1 && wr_full) begin
          tb_fail(TEST, $sformatf("depth %0d still full two clocks after reset", DEPTH));
        end
      end
      filling_size        = filling_words.size();
      clocks_out_of_reset = rst_n ? clocks_out_of_reset + 1 : 0;
      rst_n_prev          = rst_n;

      if (released >= BLOCKS && reset_done && refused_done) begin
        if (full_stalls == 0 || refused < REFUSED_WRITES || swaps == 0) begin
          tb_fail(TEST, $sformatf(
                  "depth %0d not exercised (stalls %0d, refused %0d, swaps %0d)",
                  DEPTH, full_stalls, refused, swaps));
        end
        o_done = 1'b1;
      end
    end
  end

endmodule
