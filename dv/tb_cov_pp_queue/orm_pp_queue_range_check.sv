// =============================================================================
// orm_pp_queue_range_check.sv : reads past DEPTH with no block held
// =============================================================================

module orm_pp_queue_range_check
  import orm_tb_common_pkg::*;
#(
    parameter int WIDTH = 12,
    parameter int DEPTH = 96
) (
    input  logic i_clk,
    output logic o_done
);

  localparam string TEST = "common_pp_queue_range";
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int ADDR_SPAN = 1 << ADDR_W;
  localparam int READY_WAIT = 8;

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
  // Expected words
  // ===========================================================================

  // Every word differs from zero, so a read of the held block can't pass for
  // a guarded read.
  function automatic logic [WIDTH-1:0] word_at(input int block, input int address);
    int unsigned value;
    value = (unsigned'(block) * 131 + unsigned'(address) * 37 + 5) % ((1 << WIDTH) - 1);
    return WIDTH'(value + 1);
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Both ports sweep every address past DEPTH while no block is held, and
  // each read must be zero.
  task automatic check_past_depth(input string when);
    for (int address = DEPTH; address < ADDR_SPAN; address++) begin
      rd_addr_a = ADDR_W'(address);
      rd_addr_b = ADDR_W'(ADDR_SPAN - 1 - (address - DEPTH));
      @(negedge i_clk);
      if (rd_ready_block) begin
        tb_fail(TEST, $sformatf("DEPTH %0d %s: a block is held", DEPTH, when));
      end
      if (rd_data_a !== '0 || rd_data_b !== '0) begin
        tb_fail(TEST, $sformatf("DEPTH %0d %s: port a %0d reads %0h, port b %0d reads %0h",
                                DEPTH, when, rd_addr_a, rd_data_a, rd_addr_b, rd_data_b));
      end
    end
    rd_addr_a = '0;
    rd_addr_b = '0;
  endtask

  task automatic write_block(input int block);
    for (int address = 0; address < DEPTH; address++) begin
      if (wr_full) begin
        tb_fail(TEST, $sformatf("DEPTH %0d block %0d: queue full at word %0d", DEPTH, block,
                                address));
      end
      wr_valid = 1'b1;
      wr_data  = word_at(block, address);
      @(negedge i_clk);
    end
    wr_valid = 1'b0;
    wr_data  = '0;
  endtask

  // Port a walks forward and port b backward, as an engine does.
  task automatic read_block(input int block);
    int wait_left;
    wait_left = READY_WAIT;
    while (!rd_ready_block && wait_left > 0) begin
      @(negedge i_clk);
      wait_left--;
    end
    if (!rd_ready_block) begin
      tb_fail(TEST, $sformatf("DEPTH %0d: block %0d never ready", DEPTH, block));
    end
    for (int address = 0; address < DEPTH; address++) begin
      rd_addr_a = ADDR_W'(address);
      rd_addr_b = ADDR_W'(DEPTH - 1 - address);
      #1;
      if (rd_data_a !== word_at(block, address)) begin
        tb_fail(TEST, $sformatf("DEPTH %0d block %0d: port a %0d reads %0h, expected %0h", DEPTH,
                                block, address, rd_data_a, word_at(block, address)));
      end
      if (rd_data_b !== word_at(block, DEPTH - 1 - address)) begin
        tb_fail(TEST, $sformatf("DEPTH %0d block %0d: port b %0d reads %0h, expected %0h", DEPTH,
                                block, DEPTH - 1 - address, rd_data_b,
                                word_at(block, DEPTH - 1 - address)));
      end
      @(negedge i_clk);
    end
    rd_release = 1'b1;
    @(negedge i_clk);
    rd_release = 1'b0;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    o_done     = 1'b0;
    rst_n      = 1'b0;
    wr_valid   = 1'b0;
    wr_data    = '0;
    rd_addr_a  = '0;
    rd_addr_b  = '0;
    rd_release = 1'b0;
    repeat (4) @(negedge i_clk);
    rst_n = 1'b1;
    @(negedge i_clk);

    check_past_depth("after reset");
    for (int block = 0; block < 3; block++) begin
      write_block(block);
      read_block(block);
      check_past_depth($sformatf("after block %0d", block));
    end

    o_done = 1'b1;
  end

endmodule
