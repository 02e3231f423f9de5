module ok_cover_banks
  import ok_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input bank_state_e [1:0] state,
    input bank_state_e [1:0] state_next
);

  for (genvar b = 0; b < 2; b++) begin : g_bank
    bank_drained_to_free :
    cover property (@(posedge clk) disable iff (!rst_n)
        state[b] == BANK_DRAINING && state_next[b] == BANK_FREE);
  end

endmodule
