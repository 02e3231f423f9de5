module ok_cover_banks
  import ok_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input bank_state_e [1:0] state,
    input bank_state_e [1:0] state_next
);

  // one label a bank, because the coverage data merges the instances of a generate loop
  bank0_drained_to_free :
  cover property (@(posedge clk) disable iff (!rst_n)
      state[0] == BANK_DRAINING && state_next[0] == BANK_FREE);

  bank1_drained_to_free :
  cover property (@(posedge clk) disable iff (!rst_n)
      state[1] == BANK_DRAINING && state_next[1] == BANK_FREE);

endmodule
