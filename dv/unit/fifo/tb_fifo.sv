module tb_fifo;

  localparam int CASES = 5;

  logic clk = 0;
  logic [CASES-1:0] done;

  always #5 clk = !clk;

  tb_fifo_case #(
      .WIDTH(8),
      .DEPTH(1)
  ) u_depth1 (
      .clk (clk),
      .done(done[0])
  );
  tb_fifo_case #(
      .WIDTH(16),
      .DEPTH(2)
  ) u_depth2 (
      .clk (clk),
      .done(done[1])
  );
  tb_fifo_case #(
      .WIDTH(32),
      .DEPTH(4)
  ) u_depth4 (
      .clk (clk),
      .done(done[2])
  );
  tb_fifo_case #(
      .WIDTH(12),
      .DEPTH(5)
  ) u_depth5 (
      .clk (clk),
      .done(done[3])
  );
  tb_fifo_case #(
      .WIDTH(64),
      .DEPTH(16)
  ) u_depth16 (
      .clk (clk),
      .done(done[4])
  );

  initial begin
    wait (&done);
    $display("PASS fifo");
    $finish;
  end

  initial begin
    #10_000_000;
    $fatal(1, "FAIL fifo: watchdog");
  end

endmodule
