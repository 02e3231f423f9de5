module tb_cordic;

  localparam int CASES = 5;

  logic clk = 0;
  logic rst_n = 0;
  logic [CASES-1:0] done;

  always #5 clk = !clk;

  tb_cordic_case #(
      .IN_W(16),
      .ANGLE_W(16),
      .ITERATIONS(16),
      .SWEEP(65536),
      .RANDOM(40000)
  ) u_default (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[0])
  );

  tb_cordic_case #(
      .IN_W(36),
      .ANGLE_W(24),
      .ITERATIONS(24),
      .SWEEP(65536),
      .RANDOM(40000)
  ) u_wide (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[1])
  );

  tb_cordic_case #(
      .IN_W(18),
      .ANGLE_W(12),
      .ITERATIONS(12),
      .XY_GUARD(2),
      .ANGLE_GUARD(3),
      .SWEEP(4096),
      .RANDOM(40000)
  ) u_narrow (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[2])
  );

  // the coarse frequency and pilot configurations
  tb_cordic_case #(
      .IN_W(20),
      .ANGLE_W(18),
      .ITERATIONS(18),
      .SWEEP(262144),
      .RANDOM(40000)
  ) u_coarse (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[3])
  );

  tb_cordic_case #(
      .IN_W(30),
      .ANGLE_W(16),
      .ITERATIONS(16),
      .SWEEP(65536),
      .RANDOM(40000)
  ) u_pilot (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[4])
  );

  initial begin
    repeat (4) @(posedge clk);
    rst_n = 1;
    wait (&done);
    $display("PASS cordic");
    $finish;
  end

  initial begin
    #100_000_000;
    $fatal(1, "FAIL cordic: watchdog");
  end

endmodule
