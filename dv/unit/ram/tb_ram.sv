module tb_ram;

  localparam int CASES = 15;

  logic clk = 0;
  logic [CASES-1:0] done;

  always #5 clk = !clk;

  tb_ram_sp_case #(
      .DEPTH(64),
      .WIDTH(16)
  ) u_sp_64x16 (
      .clk (clk),
      .done(done[0])
  );
  tb_ram_sp_case #(
      .DEPTH(100),
      .WIDTH(100)
  ) u_sp_100x100 (
      .clk (clk),
      .done(done[1])
  );
  tb_ram_sp_case #(
      .DEPTH(2048),
      .WIDTH(36)
  ) u_sp_2048x36 (
      .clk (clk),
      .done(done[2])
  );
  tb_ram_sp_case #(
      .DEPTH(4096),
      .WIDTH(24)
  ) u_sp_4096x24 (
      .clk (clk),
      .done(done[3])
  );
  tb_ram_sp_case #(
      .DEPTH(8192),
      .WIDTH(32)
  ) u_sp_8192x32 (
      .clk (clk),
      .done(done[4])
  );
  tb_ram_sp_case #(
      .DEPTH(1000),
      .WIDTH(64)
  ) u_sp_1000x64 (
      .clk (clk),
      .done(done[5])
  );
  tb_ram_2p_case #(
      .DEPTH(64),
      .WIDTH(16)
  ) u_2p_64x16 (
      .clk (clk),
      .done(done[6])
  );
  tb_ram_2p_case #(
      .DEPTH(300),
      .WIDTH(20)
  ) u_2p_300x20 (
      .clk (clk),
      .done(done[7])
  );
  tb_ram_2p_case #(
      .DEPTH(2048),
      .WIDTH(36)
  ) u_2p_2048x36 (
      .clk (clk),
      .done(done[8])
  );
  tb_ram_2p_case #(
      .DEPTH(1024),
      .WIDTH(96)
  ) u_2p_1024x96 (
      .clk (clk),
      .done(done[9])
  );
  tb_ram_2p_case #(
      .DEPTH(2048),
      .WIDTH(16)
  ) u_2p_2048x16 (
      .clk (clk),
      .done(done[10])
  );

  tb_ram_sp_case #(
      .DEPTH(256),
      .WIDTH(64),
      .LANES(4)
  ) u_sp_256x64_lanes (
      .clk (clk),
      .done(done[11])
  );
  tb_ram_sp_case #(
      .DEPTH(1000),
      .WIDTH(64),
      .LANES(4)
  ) u_sp_1000x64_lanes (
      .clk (clk),
      .done(done[12])
  );
  tb_ram_sp_case #(
      .DEPTH(8192),
      .WIDTH(32),
      .LANES(2)
  ) u_sp_8192x32_lanes (
      .clk (clk),
      .done(done[13])
  );
  tb_ram_sp_case #(
      .DEPTH(100),
      .WIDTH(100),
      .LANES(4)
  ) u_sp_100x100_lanes (
      .clk (clk),
      .done(done[14])
  );

  initial begin
    wait (&done);
    $display("PASS ram");
    $finish;
  end

  initial begin
    #2_000_000;
    $fatal(1, "FAIL ram: watchdog");
  end

endmodule
