// =============================================================================
// orm_ram_sp_check.sv : one single-port RAM shape against an array model
// =============================================================================

module orm_ram_sp_check
  import orm_tb_common_pkg::*;
#(
    parameter int          WORDS        = 48,
    parameter int          WIDTH        = 192,
    parameter int          EXPECT_MACRO = -1,
    parameter int unsigned SEED         = 1,
    parameter int          OPS          = 3000
) (
    input  logic i_clk,
    output logic o_done
);

  localparam string TEST = "common_ram";
  localparam int ADDR_W = $clog2(WORDS);
  localparam int HOT = 4;

  logic              rst_n;
  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] rd_data;

  orm_ram_sp #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (rst_n),
      .i_en     (en),
      .i_we     (we),
      .i_addr   (addr),
      .i_wr_data(wr_data),
      .o_rd_data(rd_data)
  );

  if (EXPECT_MACRO >= 0) begin : g_macro_check
    initial begin
      if (u_dut.g_macro.MACRO != EXPECT_MACRO) begin
        tb_fail(TEST, $sformatf(
                "%0dx%0d mapped to macro %0d, expected %0d",
                WORDS, WIDTH, u_dut.g_macro.MACRO, EXPECT_MACRO));
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  orm_tb_rng rng;
  int        ops;
  bit        reset_done;
  int        hot_addr   [HOT];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
      word = WIDTH'({word, rng.next()});
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    if (rng.chance(50)) begin
      return ADDR_W'(hot_addr[rng.below(HOT)]);
    end
    return ADDR_W'(rng.below(WORDS));
  endfunction

  // Inputs change on the falling edge
  initial begin
    rng        = new(SEED);
    rst_n      = 1'b0;
    en         = 1'b0;
    we         = 1'b0;
    addr       = '0;
    wr_data    = '0;
    reset_done = 1'b0;
    hot_addr   = '{0, WORDS - 1, WORDS / 2, int'(rng.below(WORDS))};
    repeat (3) @(negedge i_clk);
    rst_n = 1'b1;

    forever begin
      if (!reset_done && ops >= OPS / 2) begin
        // Writes during reset must be ignored
        reset_done = 1'b1;
        rst_n      = 1'b0;
        for (int clock = 0; clock < 3; clock++) begin
          en      = 1'b1;
          we      = 1'b1;
          addr    = ADDR_W'(hot_addr[clock]);
          wr_data = random_word();
          @(negedge i_clk);
        end
        rst_n = 1'b1;
      end

      en      = rng.chance(85);
      we      = rng.chance(45);
      addr    = random_addr();
      wr_data = random_word();
      @(negedge i_clk);
    end
  end

  // ===========================================================================
  // Model and checks
  // ===========================================================================

  logic [ WIDTH-1:0] model           [WORDS];
  bit                known           [WORDS];
  bit                read_due;
  logic [ WIDTH-1:0] read_expect;
  int                reads_checked;
  int                write_then_read;
  bit                wrote_last;
  logic [ADDR_W-1:0] last_write_addr;

  initial begin
    ops             = 0;
    read_due        = 1'b0;
    reads_checked   = 0;
    write_then_read = 0;
    wrote_last      = 1'b0;
    o_done          = 1'b0;
    foreach (known[word]) known[word] = 1'b0;

    forever begin
      @(posedge i_clk);

      if (read_due) begin
        if (rd_data !== read_expect) begin
          tb_fail(TEST, $sformatf("%0dx%0d read %h, expected %h", WORDS, WIDTH, rd_data, read_expect
                  ));
        end
        reads_checked = reads_checked + 1;
      end

      read_due = 1'b0;
      if (rst_n && en) begin
        if (we) begin
          model[addr] = wr_data;
          known[addr] = 1'b1;
        end else if (known[addr]) begin
          read_due    = 1'b1;
          read_expect = model[addr];
          if (wrote_last && last_write_addr == addr) begin
            write_then_read = write_then_read + 1;
          end
        end
        ops = ops + 1;
      end
      wrote_last      = rst_n && en && we;
      last_write_addr = addr;

      if (ops >= OPS && reset_done) begin
        if (reads_checked < OPS / 4 || write_then_read == 0) begin
          tb_fail(TEST, $sformatf(
                  "%0dx%0d not exercised (reads %0d, write then read %0d)",
                  WORDS, WIDTH, reads_checked, write_then_read));
        end
        o_done = 1'b1;
      end
    end
  end

endmodule
