module tb_cmul;

  localparam int CASES = 6;

  logic clk = 0;
  logic [CASES-1:0] done;

  always #5 clk = !clk;

  tb_cmul_case #(
      .A_W(16),
      .B_W(16),
      .OUT_W(16),
      .SHIFT(15),
      .CONJ_B(0)
  ) u_q15 (
      .clk (clk),
      .done(done[0])
  );
  tb_cmul_case #(
      .A_W(18),
      .B_W(16),
      .OUT_W(18),
      .SHIFT(14),
      .CONJ_B(1)
  ) u_conj (
      .clk (clk),
      .done(done[1])
  );
  tb_cmul_case #(
      .A_W(12),
      .B_W(12),
      .OUT_W(25),
      .SHIFT(0),
      .CONJ_B(0)
  ) u_exact (
      .clk (clk),
      .done(done[2])
  );
  tb_cmul_case #(
      .A_W(16),
      .B_W(16),
      .OUT_W(12),
      .SHIFT(8),
      .CONJ_B(1)
  ) u_saturate (
      .clk (clk),
      .done(done[3])
  );
  tb_cmul_case #(
      .A_W(18),
      .B_W(18),
      .OUT_W(40),
      .SHIFT(1),
      .CONJ_B(0)
  ) u_wide (
      .clk (clk),
      .done(done[4])
  );
  tb_cmul_case #(
      .A_W(16),
      .B_W(12),
      .OUT_W(16),
      .SHIFT(11),
      .CONJ_B(1)
  ) u_mixed (
      .clk (clk),
      .done(done[5])
  );

  initial begin
    wait (&done);
    $display("PASS cmul");
    $finish;
  end

  initial begin
    #10_000_000;
    $fatal(1, "FAIL cmul: watchdog");
  end

endmodule
