module tb_framer_angle;

  import "DPI-C" function void cordic_model(
    input int angle_w,
    input int iterations,
    input int xy_guard,
    input int angle_guard,
    input longint x_in,
    input longint y_in,
    output longint angle,
    output longint mag
  );

  localparam int IN_W = 18;
  localparam int ANGLE_W = 16;
  localparam int LATENCY = 18;
  localparam int RANDOM = 20000;
  localparam longint IN_MAX = (longint'(1) <<< (IN_W - 1)) - 1;
  localparam longint IN_MIN = -IN_MAX - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid;
  logic signed [IN_W-1:0] x;
  logic signed [IN_W-1:0] y;
  logic out_valid;
  logic signed [ANGLE_W-1:0] angle;

  ok_framer_angle #(
      .IN_W(IN_W),
      .ANGLE_W(ANGLE_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .x(x),
      .y(y),
      .out_valid(out_valid),
      .angle(angle)
  );

  always #5 clk = !clk;

  int errors = 0;
  int checked = 0;
  longint cycle = 0;
  longint valid_cycle;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string text);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, text);
    if (errors > 20) $fatal(1, "FAIL too many errors");
  endtask

  // one angle, checked against the model of ok_cordic for its latency and value
  task automatic check(longint xv, longint yv, int gap);
    longint want;
    longint unused_mag;
    cordic_model(ANGLE_W, 16, 4, 4, xv, yv, want, unused_mag);
    @(negedge clk);
    in_valid = 1'b1;
    x = IN_W'(xv);
    y = IN_W'(yv);
    valid_cycle = cycle;
    @(negedge clk);
    in_valid = 1'b0;
    x = 'x;
    y = 'x;
    for (int wait_cycles = 1; wait_cycles <= LATENCY + gap; wait_cycles++) begin
      if (out_valid) begin
        if (wait_cycles != LATENCY) begin
          fail($sformatf("angle after %0d cycles, expected %0d", wait_cycles, LATENCY));
        end
        if (longint'(angle) != want) begin
          fail($sformatf("angle of (%0d, %0d) is %0d, expected %0d", xv, yv, angle, want));
        end
        checked++;
      end
      @(negedge clk);
    end
  endtask

  initial begin
    longint xv;
    longint yv;
    in_valid = 1'b0;
    x = '0;
    y = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // axes, quadrants, the negative full scale and zero
    check(0, 0, 0);
    check(IN_MAX, 0, 0);
    check(IN_MIN, 0, 0);
    check(0, IN_MAX, 0);
    check(0, IN_MIN, 0);
    check(IN_MIN, IN_MIN, 0);
    check(IN_MAX, IN_MIN, 0);
    check(IN_MIN, 1, 0);
    check(IN_MIN, -1, 0);
    check(-1, 0, 0);
    check(1, 1, 0);

    // random magnitudes over every octave, then back to back, then with gaps
    for (int i = 0; i < RANDOM; i++) begin
      int bits;
      bits = $urandom_range(IN_W, 1);
      xv   = longint'($signed($urandom)) >>> (32 - bits);
      yv   = longint'($signed($urandom)) >>> (32 - bits);
      check(xv, yv, i % 3 == 0 ? 0 : int'($urandom_range(6, 0)));
    end

    // a reset in the middle of an angle leaves no result behind
    @(negedge clk);
    in_valid = 1'b1;
    x = IN_W'(1000);
    y = IN_W'(-3000);
    @(negedge clk);
    in_valid = 1'b0;
    repeat (7) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < 2 * LATENCY; i++) begin
      if (out_valid) fail("angle after a reset in its iterations");
      @(negedge clk);
    end
    check(-5000, 7000, 0);

    $display("angles checked %0d", checked);
    if (checked != RANDOM + 12) fail("angles missing");
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL %0d errors", errors);
    $finish;
  end

endmodule
