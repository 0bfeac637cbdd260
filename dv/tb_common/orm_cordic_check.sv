// =============================================================================
// orm_cordic_check.sv : one CORDIC configuration against reference files
// =============================================================================

module orm_cordic_check
  import orm_tb_common_pkg::*;
#(
    parameter string       NAME      = "vec16",
    parameter bit          ROTATE    = 1'b0,
    parameter int          IN_W      = 16,
    parameter int          OUT_W     = IN_W + 2,
    parameter int          OUT_FRAC  = 0,
    parameter int          PHASE_W   = 16,
    parameter int          STEPS     = 16,
    parameter int          GUARD     = 4,
    parameter bit          GAIN_COMP = 1'b0,
    parameter int unsigned SEED      = 1
) (
    input  logic i_clk,
    output logic o_done
);

  localparam string TEST = "common_cordic";
  localparam int LATENCY = STEPS + 2 + (GAIN_COMP ? 1 : 0);
  localparam int RESET_CYCLES = 3;

  logic                      rst_n;
  logic                      in_valid;
  logic signed [   IN_W-1:0] in_x;
  logic signed [   IN_W-1:0] in_y;
  logic        [PHASE_W-1:0] in_phase;
  logic                      out_valid;
  logic signed [  OUT_W-1:0] out_x;
  logic signed [  OUT_W-1:0] out_y;
  logic        [PHASE_W-1:0] out_phase;

  orm_cordic #(
      .ROTATE   (ROTATE),
      .IN_W     (IN_W),
      .OUT_W    (OUT_W),
      .OUT_FRAC (OUT_FRAC),
      .PHASE_W  (PHASE_W),
      .STEPS    (STEPS),
      .GUARD    (GUARD),
      .GAIN_COMP(GAIN_COMP)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .i_x    (in_x),
      .i_y    (in_y),
      .i_phase(in_phase),
      .o_valid(out_valid),
      .o_x    (out_x),
      .o_y    (out_y),
      .o_phase(out_phase)
  );

  // ===========================================================================
  // Reference files
  // ===========================================================================

  int vec_x[];
  int vec_y[];
  int vec_phase[];
  int exp_x[];
  int exp_y[];
  int exp_phase[];
  int count;

  task automatic read_header(input int fd, input string path);
    string name;
    int    fields[8];
    int    expected[8];
    int    items;
    items = $fscanf(
        fd,
        "%s %d %d %d %d %d %d %d %d %d\n",
        name,
        fields[0],
        fields[1],
        fields[2],
        fields[3],
        fields[4],
        fields[5],
        fields[6],
        fields[7],
        count
    );
    expected = '{int'(ROTATE), IN_W, OUT_W, OUT_FRAC, PHASE_W, STEPS, GUARD, int'(GAIN_COMP)};
    if (items != 10 || name != NAME || fields != expected) begin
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

    file = {"cordic_", NAME, "_in.txt"};
    path = {dir, "/", file};
    tb_open(TEST, dir, file, fd);
    read_header(fd, path);
    vec_x     = new[count];
    vec_y     = new[count];
    vec_phase = new[count];
    for (int n = 0; n < count; n++) begin
      tb_read_int(TEST, fd, path, vec_x[n]);
      tb_read_int(TEST, fd, path, vec_y[n]);
      tb_read_int(TEST, fd, path, vec_phase[n]);
    end
    $fclose(fd);

    file = {"cordic_", NAME, "_exp.txt"};
    path = {dir, "/", file};
    tb_open(TEST, dir, file, fd);
    read_header(fd, path);
    exp_x     = new[count];
    exp_y     = new[count];
    exp_phase = new[count];
    for (int n = 0; n < count; n++) begin
      tb_read_int(TEST, fd, path, exp_x[n]);
      tb_read_int(TEST, fd, path, exp_y[n]);
      tb_read_int(TEST, fd, path, exp_phase[n]);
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
    in_x       = '0;
    in_y       = '0;
    in_phase   = '0;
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
        in_x     = IN_W'(vec_x[send_index]);
        in_y     = IN_W'(vec_y[send_index]);
        in_phase = PHASE_W'(vec_phase[send_index]);
      end else begin
        in_valid = 1'b0;
        in_x     = IN_W'(rng.next());
        in_y     = IN_W'(rng.next());
        in_phase = PHASE_W'(rng.next());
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
                  "%s vector %0d took %0d clocks, expected %0d", NAME, index, cycle - taken, LATENCY
                  ));
        end
        if (out_x !== OUT_W'(exp_x[index]) || out_y !== OUT_W'(exp_y[index]) ||
            out_phase !== PHASE_W'(exp_phase[index])) begin
          tb_fail(TEST, $sformatf(
                  "%s vector %0d (%0d, %0d, %0d) gave (%0d, %0d, %0d), expected (%0d, %0d, %0d)",
                  NAME, index, vec_x[index], vec_y[index], vec_phase[index], out_x, out_y,
                  out_phase, exp_x[index], exp_y[index], exp_phase[index]));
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
