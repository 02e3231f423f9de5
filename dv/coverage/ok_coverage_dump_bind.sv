bind ok_regs ok_coverage_dump u_ok_coverage_dump (.clk(clk));
