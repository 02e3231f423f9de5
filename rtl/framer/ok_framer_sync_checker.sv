module ok_framer_sync_checker (
    input logic clk,
    input logic rst_n,
    input logic result_push,
    input logic result_in_ready
);

  // a result dropped at a full queue would apply the next word's shift at this word's slot
  result_never_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) result_push |-> result_in_ready)
  else $error("sync word result pushed into a full result queue");

endmodule
