module tb_fp16;

  localparam int CASES = 8;

  logic [15:0] add_a;
  logic [15:0] add_b;
  logic [15:0] add_y;
  logic [15:0] mul_a;
  logic [15:0] mul_b;
  logic [15:0] mul_y;
  logic start = 0;
  logic [CASES-1:0] done;
  logic binary_done = 0;

  ok_fp16_add u_add (
      .a(add_a),
      .b(add_b),
      .y(add_y)
  );

  ok_fp16_mul u_mul (
      .a(mul_a),
      .b(mul_b),
      .y(mul_y)
  );

  tb_fp16_from_fixed_case #(
      .IN_W(12)
  ) u_from_12 (
      .start(start),
      .done (done[0])
  );
  tb_fp16_from_fixed_case #(
      .IN_W(16)
  ) u_from_16 (
      .start(start),
      .done (done[1])
  );
  tb_fp16_from_fixed_case #(
      .IN_W(36)
  ) u_from_36 (
      .start(start),
      .done (done[2])
  );
  tb_fp16_to_fixed_case #(
      .OUT_W(16),
      .FRAC (14)
  ) u_to_16_14 (
      .start(start),
      .done (done[3])
  );
  tb_fp16_to_fixed_case #(
      .OUT_W(36),
      .FRAC (24)
  ) u_to_36_24 (
      .start(start),
      .done (done[4])
  );
  tb_fp16_to_fixed_case #(
      .OUT_W(12),
      .FRAC (-2)
  ) u_to_12_m2 (
      .start(start),
      .done (done[5])
  );
  tb_fp16_to_fixed_case #(
      .OUT_W(32),
      .FRAC (30)
  ) u_to_32_30 (
      .start(start),
      .done (done[6])
  );
  tb_fp16_to_fixed_case #(
      .OUT_W(18),
      .FRAC (0)
  ) u_to_18_0 (
      .start(start),
      .done (done[7])
  );

  function automatic bit is_nan(logic [15:0] bits);
    return bits[14:10] == 5'h1f && bits[9:0] != 0;
  endfunction

  // NaN results must be NaN and, as documented, exactly the one quiet NaN
  task automatic run_binary(string name);
    int file;
    int count;
    int nans;
    logic [15:0] a;
    logic [15:0] b;
    logic [15:0] expected;
    logic [15:0] y;
    file = $fopen({name, ".hex"}, "r");
    if (file == 0) $fatal(1, "FAIL fp16: no %s.hex", name);
    count = 0;
    nans  = 0;
    while ($fscanf(
        file, "%h %h %h\n", a, b, expected
    ) == 3) begin
      add_a = a;
      add_b = b;
      mul_a = a;
      mul_b = b;
      #1;
      y = name == "add" ? add_y : mul_y;
      if (is_nan(expected)) begin
        nans++;
        if (!is_nan(y)) $fatal(1, "FAIL fp16 %s: %h, %h gave %h, expected NaN", name, a, b, y);
      end
      if (y !== expected) begin
        $fatal(1, "FAIL fp16 %s: %h, %h gave %h, expected %h", name, a, b, y, expected);
      end
      count++;
    end
    $fclose(file);
    if (count < 100000 || nans == 0) $fatal(1, "FAIL fp16 %s: %0d vectors", name, count);
    $display("%s: %0d vectors, %0d NaN results", name, count, nans);
  endtask

  initial begin
    run_binary("add");
    run_binary("mul");
    start = 1;
    wait (&done);
    $display("PASS fp16");
    $finish;
  end

  initial begin
    #100_000_000;
    $fatal(1, "FAIL fp16: watchdog");
  end

endmodule
