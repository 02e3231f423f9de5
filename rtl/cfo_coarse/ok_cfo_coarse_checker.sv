module ok_cfo_coarse_checker
  import ok_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     detect,
    input logic                     fall,
    input logic                     corr_valid,
    input logic                     coarse_valid,
    input logic        [NSYM_W-1:0] symbol,
    input logic signed [       1:0] slip,
    input logic                     collecting,
    input logic                     take,
    input logic        [       6:0] terms
);

  logic owed;

  // one estimate per fall, never more
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= 1'b0;
    end else if (fall && collecting) begin
      owed <= 1'b1;
    end else if (coarse_valid || detect) begin
      owed <= 1'b0;
    end
  end

  estimate_follows_fall :
  assert property (@(posedge clk) disable iff (!rst_n) coarse_valid |-> owed);

  estimate_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) coarse_valid |=> !coarse_valid);

  coarse_fields :
  assert property (@(posedge clk) disable iff (!rst_n) coarse_valid |-> symbol == '0 && slip == '0);

  terms_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) terms <= 7'd64);

  take_with_corr :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> corr_valid);

  detect_with_corr :
  assert property (@(posedge clk) disable iff (!rst_n) detect |-> corr_valid);

endmodule
