module tb_sincos;

  logic clk = 1'b0;
  logic [1:0] done;

  always #5 clk = !clk;

  tb_sincos_case #(
      .PHASE_BITS(10),
      .OUT_W(16),
      .FRAC(14)
  ) u_equalizer (
      .clk (clk),
      .done(done[0])
  );

  tb_sincos_case #(
      .PHASE_BITS(8),
      .OUT_W(12),
      .FRAC(10)
  ) u_narrow (
      .clk (clk),
      .done(done[1])
  );

  initial begin
    wait (&done);
    $display("PASS sincos: every phase of both configurations and random phases");
    $finish;
  end

endmodule
