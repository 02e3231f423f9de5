module ok_coverage_dump (
    input logic clk
);

  import "DPI-C" function void ok_coverage_dump();

  // testbenches with their own main never write the coverage data, so it is written here
  final begin
    ok_coverage_dump();
  end

  logic unused_clk;
  assign unused_clk = clk;

endmodule
