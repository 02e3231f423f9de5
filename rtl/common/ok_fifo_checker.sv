module ok_fifo_checker #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       flush,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic [          WIDTH-1:0] in_data,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // occupancy
  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("fifo count %0d above depth %0d", count, DEPTH);

  ready_when_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (count != COUNT_W'(DEPTH)));

  valid_when_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0));

  no_write_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) count == COUNT_W'(DEPTH) |-> !push);

  no_read_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !pop);

  count_follows_transfers :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      flush
  ) |-> count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )));

  // output handshake
  out_data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_data
  ));

  // flush and reset
  empty_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> count == '0);

  empty_after_reset :
  assert property (@(posedge clk) !rst_n |=> count == '0);

  // in_data is the writer's to hold, so only its width is used here
  logic unused_in_data;
  assign unused_in_data = ^in_data;

endmodule
