module ok_framer_feeder_checker (
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    input logic cmd_ready,
    input logic idle
);

  // a feeder takes a command only through the handshake, and only while idle
  command_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_ready |-> idle);

  leaves_idle_on_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) idle && !(cmd_valid && cmd_ready) |=> idle);

  leaves_idle_after_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_ready |=> !idle);

endmodule
