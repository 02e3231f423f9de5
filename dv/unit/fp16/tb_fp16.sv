module tb_fp16;

  localparam int CASES = 15;
  localparam int ADD_LATENCY = 5;
  localparam int MUL_LATENCY = 7;
  localparam int FROM_FIXED_LATENCY = 5;
  localparam int TO_FIXED_LATENCY = 3;
  localparam int COMPARE_LATENCY = 1;

  logic clk = 1'b0;
  logic [CASES-1:0] done;

  always #5 clk = !clk;

  tb_fp16_binary_case #(
      .NAME("add"),
      .LATENCY(ADD_LATENCY)
  ) u_add (
      .clk (clk),
      .done(done[0])
  );
  tb_fp16_binary_case #(
      .NAME("mul"),
      .LATENCY(MUL_LATENCY)
  ) u_mul (
      .clk (clk),
      .done(done[1])
  );
  tb_fp16_binary_case #(
      .NAME("compare"),
      .LATENCY(COMPARE_LATENCY)
  ) u_compare (
      .clk (clk),
      .done(done[2])
  );
  tb_fp16_from_fixed_case #(
      .IN_W(12),
      .LATENCY(FROM_FIXED_LATENCY)
  ) u_from_12 (
      .clk (clk),
      .done(done[3])
  );
  tb_fp16_from_fixed_case #(
      .IN_W(16),
      .LATENCY(FROM_FIXED_LATENCY)
  ) u_from_16 (
      .clk (clk),
      .done(done[4])
  );
  tb_fp16_from_fixed_case #(
      .IN_W(36),
      .LATENCY(FROM_FIXED_LATENCY)
  ) u_from_36 (
      .clk (clk),
      .done(done[5])
  );
  tb_fp16_from_fixed_case #(
      .IN_W(37),
      .LATENCY(FROM_FIXED_LATENCY),
      .ENABLE_PERCENT(100)
  ) u_from_37 (
      .clk (clk),
      .done(done[6])
  );
  tb_fp16_to_fixed_case #(
      .OUT_W(16),
      .FRAC(14),
      .LATENCY(TO_FIXED_LATENCY)
  ) u_to_16_14 (
      .clk (clk),
      .done(done[7])
  );
  tb_fp16_to_fixed_case #(
      .OUT_W(36),
      .FRAC(24),
      .LATENCY(TO_FIXED_LATENCY)
  ) u_to_36_24 (
      .clk (clk),
      .done(done[8])
  );
  tb_fp16_to_fixed_case #(
      .OUT_W(12),
      .FRAC(-2),
      .LATENCY(TO_FIXED_LATENCY)
  ) u_to_12_m2 (
      .clk (clk),
      .done(done[9])
  );
  tb_fp16_to_fixed_case #(
      .OUT_W(32),
      .FRAC(30),
      .LATENCY(TO_FIXED_LATENCY),
      .ENABLE_PERCENT(100)
  ) u_to_32_30 (
      .clk (clk),
      .done(done[10])
  );
  tb_fp16_to_fixed_case #(
      .OUT_W(18),
      .FRAC(0),
      .LATENCY(TO_FIXED_LATENCY)
  ) u_to_18_0 (
      .clk (clk),
      .done(done[11])
  );
  tb_fp16_binary_case #(
      .NAME("add"),
      .LATENCY(ADD_LATENCY),
      .ENABLE_PERCENT(100)
  ) u_add_streaming (
      .clk (clk),
      .done(done[12])
  );
  tb_fp16_binary_case #(
      .NAME("mul"),
      .LATENCY(MUL_LATENCY),
      .ENABLE_PERCENT(100)
  ) u_mul_streaming (
      .clk (clk),
      .done(done[13])
  );
  tb_fp16_binary_case #(
      .NAME("compare"),
      .LATENCY(COMPARE_LATENCY),
      .ENABLE_PERCENT(100)
  ) u_compare_streaming (
      .clk (clk),
      .done(done[14])
  );

  // the documented latencies are the package's
  initial begin
    if (ADD_LATENCY != ok_fp16_pkg::FP16_ADD_LATENCY
        || MUL_LATENCY != ok_fp16_pkg::FP16_MUL_LATENCY
        || FROM_FIXED_LATENCY != ok_fp16_pkg::FP16_FROM_FIXED_LATENCY
        || TO_FIXED_LATENCY != ok_fp16_pkg::FP16_TO_FIXED_LATENCY
        || COMPARE_LATENCY != ok_fp16_pkg::FP16_COMPARE_LATENCY)
      $fatal(1, "FAIL fp16: package latencies differ from the documented figures");
    wait (&done);
    $display("PASS fp16");
    $finish;
  end

  initial begin
    #100_000_000;
    $fatal(1, "FAIL fp16: watchdog");
  end

endmodule
