module ok_cover_handover #(
    parameter int COUNT_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic push_go,
    input logic [COUNT_W-1:0] count,
    input logic rearm_due,
    input logic tracked_taken
);

  // accepted bursts waiting for the plan half
  accepted_behind_queued :
  cover property (@(posedge clk) disable iff (!rst_n) push_go && count != '0);

  rearm_while_queued :
  cover property (@(posedge clk) disable iff (!rst_n) rearm_due && !tracked_taken);

endmodule
