// =============================================================================
// orm_recip_check.sv : one reciprocal configuration against reference files
// =============================================================================

module orm_recip_check
  import orm_tb_common_pkg::*;
#(
    parameter string       NAME       = "r32",
    parameter int          IN_W       = 32,
    parameter int          MANT_W     = 16,
    parameter int          TABLE_BITS = 8,
    parameter int          STEPS      = 1,
    parameter int unsigned SEED       = 1
) (
    input  logic i_clk,
    output logic o_done
);

  localparam string TEST = "common_recip";
  localparam int EXP_W = $clog2(IN_W);
  localparam int LATENCY = 2 + 3 * STEPS;
  localparam int RESET_CYCLES = 3;

  logic              rst_n;
  logic              in_valid;
  logic [  IN_W-1:0] in_value;
  logic              out_valid;
  logic [MANT_W-1:0] out_mant;
  logic [ EXP_W-1:0] out_exp;
  logic              out_zero;

  orm_recip #(
      .IN_W      (IN_W),
      .MANT_W    (MANT_W),
      .TABLE_BITS(TABLE_BITS),
      .STEPS     (STEPS)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_value(in_value),
      .o_valid(out_valid),
      .o_mant (out_mant),
      .o_exp  (out_exp),
      .o_zero (out_zero)
  );

  // ===========================================================================
  // Reference files
  // ===========================================================================

  logic [  IN_W-1:0] vec_value[];
  logic [MANT_W-1:0] exp_mant [];
  int                exp_exp  [];
  int                exp_zero [];
  int                count;

  task automatic read_header(input int fd, input string path);
    string name;
    int    fields[4];
    int    expected[4];
    int    items;
    items =
        $fscanf(fd, "%s %d %d %d %d %d\n", name, fields[0], fields[1], fields[2], fields[3], count);
    expected = '{IN_W, MANT_W, TABLE_BITS, STEPS};
    if (items != 6 || name != NAME || fields != expected) begin
      tb_fail(TEST, $sformatf("%s does not match configuration %s", path, NAME));
    end
  endtask

  initial begin
    string dir;
    string file;
    string path;
    int    fd;
    if (!$value$plusargs("dir=%s", dir)) begin
      tb_fail(TEST, "+dir=<folder> not given");
    end

    file = {"recip_", NAME, "_in.txt"};
    path = {dir, "/", file};
    tb_open(TEST, dir, file, fd);
    read_header(fd, path);
    vec_value = new[count];
    for (int n = 0; n < count; n++) begin
      if ($fscanf(fd, "%h\n", vec_value[n]) != 1) begin
        tb_fail(TEST, $sformatf("%s ends early", path));
      end
    end
    $fclose(fd);

    file = {"recip_", NAME, "_exp.txt"};
    path = {dir, "/", file};
    tb_open(TEST, dir, file, fd);
    read_header(fd, path);
    exp_mant = new[count];
    exp_exp  = new[count];
    exp_zero = new[count];
    for (int n = 0; n < count; n++) begin
      if ($fscanf(fd, "%h %d %d\n", exp_mant[n], exp_exp[n], exp_zero[n]) != 3) begin
        tb_fail(TEST, $sformatf("%s ends early", path));
      end
    end
    $fclose(fd);
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  orm_tb_rng   rng;
  int          send_index;
  int          checked;
  int unsigned cycle;
  int          in_flight_index[$];
  int unsigned in_flight_cycle[$];
  bit          reset_done;
  bit          reset_seen;

  // Inputs change on the falling edge, so the rising edge sees them settled.
  initial begin
    bit first_after_reset;
    rng        = new(SEED);
    rst_n      = 1'b0;
    in_valid   = 1'b0;
    in_value   = '0;
    send_index = 0;
    reset_done = 1'b0;
    repeat (RESET_CYCLES) @(negedge i_clk);
    rst_n             = 1'b1;
    first_after_reset = 1'b1;

    forever begin
      if (!reset_done && send_index >= count / 2) begin
        // One reset with results in flight
        reset_done = 1'b1;
        rst_n      = 1'b0;
        in_valid   = 1'b1;
        repeat (RESET_CYCLES) @(negedge i_clk);
        rst_n             = 1'b1;
        first_after_reset = 1'b1;
      end

      if (send_index < count && (first_after_reset || rng.chance(80))) begin
        in_valid = 1'b1;
        in_value = vec_value[send_index];
      end else begin
        in_valid = 1'b0;
        in_value = IN_W'({rng.next(), rng.next()});
      end
      first_after_reset = 1'b0;
      @(negedge i_clk);
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  initial begin
    checked    = 0;
    cycle      = 0;
    reset_seen = 1'b0;
    o_done     = 1'b0;

    forever begin
      @(posedge i_clk);
      cycle = cycle + 1;

      // Outputs mean nothing until a clock in reset has passed
      if (reset_seen && $isunknown(out_valid)) begin
        tb_fail(TEST, $sformatf("%s valid unknown after reset", NAME));
      end
      if (out_valid && reset_seen) begin
        int          index;
        int unsigned taken;
        if (in_flight_index.size() == 0) begin
          tb_fail(TEST, $sformatf("%s result with no input in flight", NAME));
        end
        index = in_flight_index.pop_front();
        taken = in_flight_cycle.pop_front();
        if (cycle - taken != LATENCY) begin
          tb_fail(TEST, $sformatf(
                  "%s value %0d took %0d clocks, expected %0d", NAME, index, cycle - taken, LATENCY
                  ));
        end
        if (out_mant !== exp_mant[index] || out_exp !== EXP_W'(exp_exp[index]) ||
            out_zero !== exp_zero[index][0]) begin
          tb_fail(TEST, $sformatf(
                  "%s value %0d (%h) gave mant %h exp %0d zero %0d, expected %h %0d %0d",
                  NAME, index, vec_value[index], out_mant, out_exp, out_zero, exp_mant[index],
                  exp_exp[index], exp_zero[index]));
        end
        checked = checked + 1;
      end

      if (!rst_n) begin
        reset_seen = 1'b1;
        // Results in flight are lost, so they are sent again after reset
        if (in_flight_index.size() != 0) begin
          send_index = in_flight_index[0];
        end
        in_flight_index.delete();
        in_flight_cycle.delete();
      end else if (in_valid) begin
        in_flight_index.push_back(send_index);
        in_flight_cycle.push_back(cycle);
        send_index = send_index + 1;
      end

      if (checked == count && count > 0 && reset_done) begin
        o_done = 1'b1;
      end
    end
  end

endmodule
