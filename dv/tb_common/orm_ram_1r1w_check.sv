// =============================================================================
// orm_ram_1r1w_check.sv : one 1R1W RAM shape against an array model
// =============================================================================

module orm_ram_1r1w_check
  import orm_tb_common_pkg::*;
#(
    parameter int          WORDS        = 120,
    parameter int          WIDTH        = 384,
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
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;

  orm_ram_1r1w #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (rst_n),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data)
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

  // Inputs change on the falling edge. A third of the reads hit the address
  // written on the same clock, a fifth the one written on the clock before.
  initial begin
    logic [ADDR_W-1:0] previous_wr_addr;
    rng        = new(SEED);
    rst_n      = 1'b0;
    rd_en      = 1'b0;
    rd_addr    = '0;
    wr_en      = 1'b0;
    wr_addr    = '0;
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
          rd_en   = 1'b0;
          wr_en   = 1'b1;
          wr_addr = ADDR_W'(hot_addr[clock]);
          wr_data = random_word();
          @(negedge i_clk);
        end
        rst_n = 1'b1;
      end

      previous_wr_addr = wr_addr;
      wr_en            = rng.chance(60);
      wr_addr          = random_addr();
      wr_data          = random_word();
      rd_en            = rng.chance(70);
      case (rng.below(
          10
      ))
        0, 1, 2: rd_addr = wr_addr;
        3, 4:    rd_addr = previous_wr_addr;
        default: rd_addr = random_addr();
      endcase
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
  int                same_clock;
  int                next_clock;
  bit                wrote_last;
  logic [ADDR_W-1:0] last_write_addr;

  initial begin
    ops           = 0;
    read_due      = 1'b0;
    reads_checked = 0;
    same_clock    = 0;
    next_clock    = 0;
    wrote_last    = 1'b0;
    o_done        = 1'b0;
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

      // A read sees the words written before this clock, never this clock's
      read_due = 1'b0;
      if (rst_n && rd_en && known[rd_addr]) begin
        read_due    = 1'b1;
        read_expect = model[rd_addr];
        if (wr_en && wr_addr == rd_addr) same_clock = same_clock + 1;
        if (wrote_last && last_write_addr == rd_addr) next_clock = next_clock + 1;
      end
      if (rst_n && wr_en) begin
        model[wr_addr] = wr_data;
        known[wr_addr] = 1'b1;
      end
      if (rst_n && (rd_en || wr_en)) begin
        ops = ops + 1;
      end
      wrote_last      = rst_n && wr_en;
      last_write_addr = wr_addr;

      if (ops >= OPS && reset_done) begin
        if (reads_checked < OPS / 4 || same_clock == 0 || next_clock == 0) begin
          tb_fail(TEST, $sformatf(
                  "%0dx%0d not exercised (reads %0d, same clock %0d, next clock %0d)",
                  WORDS, WIDTH, reads_checked, same_clock, next_clock));
        end
        o_done = 1'b1;
      end
    end
  end

endmodule
