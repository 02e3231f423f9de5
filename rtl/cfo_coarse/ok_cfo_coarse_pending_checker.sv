module ok_cfo_coarse_pending_checker #(
    parameter int DEPTH = 64
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       flush,
    input logic                       push,
    input logic                       pop,
    input logic [$clog2(DEPTH+1)-1:0] count,
    input logic [  $clog2(DEPTH)-1:0] write_pointer,
    input logic [  $clog2(DEPTH)-1:0] read_pointer
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int POINTER_W = $clog2(DEPTH);

  // occupancy
  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("pending count %0d, at most %0d terms can wait", count, DEPTH);

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) count == COUNT_W'(DEPTH) |-> !push);

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !pop);

  pointers_match_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      POINTER_W'(write_pointer - read_pointer) == POINTER_W'(count));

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

  // flush and reset
  empty_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> count == '0);

  empty_after_reset :
  assert property (@(posedge clk) !rst_n |=> count == '0);

endmodule
