module tb_cordic_case #(
    parameter int IN_W = 16,
    parameter int ANGLE_W = 16,
    parameter int ITERATIONS = 16,
    parameter int XY_GUARD = 4,
    parameter int ANGLE_GUARD = 4,
    parameter int SWEEP = 65536,
    parameter int RANDOM = 40000,
    parameter real ANGLE_BOUND = 1.5
) (
    input  logic clk,
    input  logic rst_n,
    output logic done
);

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

  localparam int LATENCY = ITERATIONS + 2;
  localparam real PI = 3.14159265358979323846;
  localparam longint IN_MAX = (longint'(1) <<< (IN_W - 1)) - 1;
  localparam longint IN_MIN = -IN_MAX - 1;

  logic                      en;
  logic                      in_valid;
  logic signed [   IN_W-1:0] x;
  logic signed [   IN_W-1:0] y;
  logic                      out_valid;
  logic signed [ANGLE_W-1:0] angle;
  logic        [     IN_W:0] mag;

  ok_cordic #(
      .IN_W       (IN_W),
      .ANGLE_W    (ANGLE_W),
      .ITERATIONS (ITERATIONS),
      .XY_GUARD   (XY_GUARD),
      .ANGLE_GUARD(ANGLE_GUARD)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (en),
      .in_valid (in_valid),
      .x        (x),
      .y        (y),
      .out_valid(out_valid),
      .angle    (angle),
      .mag      (mag)
  );

  longint queue_x[$];
  longint queue_y[$];
  longint queue_edge[$];
  longint enabled_edges;
  int checked;
  real worst_angle;
  real worst_small_angle;
  real worst_mag;
  real gain;

  function automatic longint clip(longint value);
    return value > IN_MAX ? IN_MAX : (value < IN_MIN ? IN_MIN : value);
  endfunction

  // ideal angle in output LSBs, wrapped into one turn around the design's answer
  function automatic real angle_error(longint xv, longint yv, longint got);
    real ideal;
    real error;
    real turn;
    turn  = 2.0 ** ANGLE_W;
    ideal = $atan2(real'(yv), real'(xv)) / (2.0 * PI) * turn;
    error = real'(got) - ideal;
    while (error > turn / 2) error -= turn;
    while (error < -turn / 2) error += turn;
    return error;
  endfunction

  task automatic check_output();
    longint xv, yv, model_angle, model_mag, edge_in;
    real error;
    real radius;
    xv = queue_x.pop_front();
    yv = queue_y.pop_front();
    edge_in = queue_edge.pop_front();
    if (enabled_edges - edge_in != LATENCY) begin
      $fatal(1, "FAIL cordic %0d/%0d: latency %0d, expected %0d", IN_W, ANGLE_W,
             enabled_edges - edge_in, LATENCY);
    end
    cordic_model(ANGLE_W, ITERATIONS, XY_GUARD, ANGLE_GUARD, xv, yv, model_angle, model_mag);
    if (longint'(angle) != model_angle || longint'(mag) != model_mag) begin
      $fatal(1, "FAIL cordic %0d/%0d: (%0d, %0d) gave angle %0d mag %0d, model %0d %0d", IN_W,
             ANGLE_W, xv, yv, angle, mag, model_angle, model_mag);
    end
    radius = $sqrt(real'(xv) * real'(xv) + real'(yv) * real'(yv));
    if (radius >= 2.0 ** (IN_W - 4)) begin
      error = angle_error(xv, yv, longint'(angle));
      if (error < 0) error = -error;
      if (error > worst_angle) worst_angle = error;
      if (error > ANGLE_BOUND) begin
        $fatal(1, "FAIL cordic %0d/%0d: (%0d, %0d) angle %0d is %f LSB from atan2", IN_W, ANGLE_W,
               xv, yv, angle, error);
      end
      error = real'(mag) - gain * radius;
      if (error < 0) error = -error;
      if (error > worst_mag) worst_mag = error;
      if (error > 2.0 + ITERATIONS * 2.0 ** (-XY_GUARD)) begin
        $fatal(1, "FAIL cordic %0d/%0d: (%0d, %0d) mag %0d, expected %f", IN_W, ANGLE_W, xv, yv,
               mag, gain * radius);
      end
    end else if (radius >= 2.0 ** (IN_W - 8)) begin
      error = angle_error(xv, yv, longint'(angle));
      if (error < 0) error = -error;
      if (error > worst_small_angle) worst_small_angle = error;
    end else if (xv == 0 && yv == 0 && angle != 0) begin
      $fatal(1, "FAIL cordic %0d/%0d: zero input gave angle %0d", IN_W, ANGLE_W, angle);
    end
    checked++;
  endtask

  // one vector per call, with random stalls between
  task automatic send(longint xv, longint yv);
    forever begin
      @(negedge clk);
      en = ($urandom % 5) != 0;
      in_valid = ($urandom % 8) != 0;
      x = IN_W'(xv);
      y = IN_W'(yv);
      if (en && in_valid) begin
        queue_x.push_back(xv);
        queue_y.push_back(yv);
        queue_edge.push_back(enabled_edges);
      end
      @(posedge clk);
      if (en) enabled_edges++;
      #1;
      if (en && out_valid) check_output();
      if (en && in_valid) break;
    end
  endtask

  initial begin
    longint radius;
    real phase;
    done = 0;
    en = 0;
    in_valid = 0;
    x = '0;
    y = '0;
    enabled_edges = 0;
    checked = 0;
    worst_angle = 0;
    worst_small_angle = 0;
    worst_mag = 0;
    gain = 1.0;
    for (int i = 0; i < ITERATIONS; i++) gain = gain * $sqrt(1.0 + 2.0 ** (-2 * i));
    wait (rst_n);

    // axes, the half-turn wrap and extremes
    send(IN_MAX, 0);
    send(0, IN_MAX);
    send(IN_MIN, 0);
    send(0, IN_MIN);
    send(IN_MIN, 1);
    send(IN_MIN, -1);
    send(IN_MIN, IN_MIN);
    send(IN_MAX, IN_MIN);
    send(IN_MIN, IN_MAX);
    send(IN_MAX, IN_MAX);
    send(0, 0);
    send(1, 0);
    send(-1, 0);
    send(0, -1);
    send(-1, -1);

    // every output angle code once, near full scale
    for (int k = 0; k < SWEEP; k++) begin
      phase  = 2.0 * PI * (real'(k) + 0.25) / real'(SWEEP);
      radius = IN_MAX - ($urandom % (IN_MAX / 4));
      send(clip(longint'($cos(phase) * radius)), clip(longint'($sin(phase) * radius)));
    end

    // random vectors at random magnitudes
    for (int k = 0; k < RANDOM; k++) begin
      int shift;
      shift = $urandom % IN_W;
      send(longint'({$urandom, $urandom}) >>> (64 - IN_W + shift),
           longint'({$urandom, $urandom}) >>> (64 - IN_W + shift));
    end

    // drain
    while (queue_x.size() > 0) begin
      @(negedge clk);
      en = ($urandom % 5) != 0;
      in_valid = 0;
      @(posedge clk);
      if (en) enabled_edges++;
      #1;
      if (en && out_valid) check_output();
    end
    $display("cordic %0d/%0d/%0d: %0d checked, worst angle error %f LSB, worst mag error %f", IN_W,
             ANGLE_W, ITERATIONS, checked, worst_angle, worst_mag);
    $display("cordic %0d/%0d/%0d: worst angle error %f LSB for magnitudes from 2^%0d to 2^%0d",
             IN_W, ANGLE_W, ITERATIONS, worst_small_angle, IN_W - 8, IN_W - 4);
    done = 1;
  end

endmodule
