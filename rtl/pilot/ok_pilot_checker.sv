module ok_pilot_checker
  import ok_pkg::*;
#(
    parameter int UPDATE_DELAY = 7
) (
    input logic clk,
    input logic rst_n,
    input logic pilot_valid,
    input logic pilot_last,
    input logic pilot_none,
    input logic post_valid,
    input logic collecting,
    input logic update_valid,
    input logic first_pilot,
    input logic sums_clear,
    input logic recip_taken,
    input logic recip_busy,
    input logic den_taken,
    input logic den_negative,
    input logic signed [1:0] update_slip
);

  logic symbol_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      symbol_open <= 1'b0;
    end else if (pilot_valid && pilot_last) begin
      symbol_open <= 1'b1;
    end else if (post_valid) begin
      symbol_open <= 1'b0;
    end
  end

  // one post per symbol, and no pilots while a symbol is being worked on
  no_pilot_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) pilot_valid |-> collecting && !symbol_open);

  post_only_for_open_symbol :
  assert property (@(posedge clk) disable iff (!rst_n) post_valid |-> symbol_open);

  none_is_last :
  assert property (@(posedge clk) disable iff (!rst_n) pilot_valid && pilot_none |-> pilot_last);

  post_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(post_valid));

  // one loop update a fixed time after every post
  update_follows_post :
  assert property (@(posedge clk) disable iff (!rst_n) post_valid |-> ##UPDATE_DELAY update_valid);

  update_only_after_post :
  assert property (@(posedge clk) disable iff (!rst_n) update_valid |-> $past(
      post_valid, UPDATE_DELAY
  ));

  no_pilot_before_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      post_valid |-> ##1 !pilot_valid [* UPDATE_DELAY]);

  sums_clear_at_first_pilot :
  assert property (@(posedge clk) disable iff (!rst_n) first_pilot |-> sums_clear);

  // the fixed schedule takes each reciprocal after it is complete
  recip_ready :
  assert property (@(posedge clk) disable iff (!rst_n) recip_taken |-> !recip_busy);

  den_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) den_taken |-> !den_negative);

  slip_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) update_valid |-> update_slip != -2'sd2);

endmodule
