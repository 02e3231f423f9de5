module ok_cfo_coarse_checker
  import ok_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     detect,
    input logic                     fall,
    input logic                     corr_valid,
    input logic                     coarse_valid,
    input logic                     coarse_reject,
    input logic        [NSYM_W-1:0] symbol,
    input logic signed [       1:0] slip,
    input logic                     collecting,
    input logic                     take,
    input logic        [       6:0] terms,
    input logic                     release_due,
    input logic                     pop,
    input logic                     push,
    input logic                     pending_ready,
    input logic                     flush,
    input logic        [       6:0] pending_count
);

  logic owed;
  logic [6:0] released;
  logic term_owed;

  assign term_owed = {1'b0, released} + 8'd1 <= {1'b0, terms};

  // one estimate or one rejection per fall, never more
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= 1'b0;
    end else if (fall && collecting) begin
      owed <= 1'b1;
    end else if (coarse_valid || coarse_reject || detect) begin
      owed <= 1'b0;
    end
  end

  estimate_follows_fall :
  assert property (@(posedge clk) disable iff (!rst_n) coarse_valid |-> owed);

  estimate_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) coarse_valid |=> !coarse_valid);

  rejection_follows_fall :
  assert property (@(posedge clk) disable iff (!rst_n) coarse_reject |-> owed && !coarse_valid);

  coarse_fields :
  assert property (@(posedge clk) disable iff (!rst_n) coarse_valid |-> symbol == '0 && slip == '0);

  terms_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) terms <= 7'd64);

  take_with_corr :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> corr_valid);

  detect_with_corr :
  assert property (@(posedge clk) disable iff (!rst_n) detect |-> corr_valid);

  // release k finds term k - 1 at the head, k counted from 1
  always_ff @(posedge clk) begin
    if (!rst_n || detect) begin
      released <= '0;
    end else if (release_due && released != 7'd127) begin
      released <= released + 1'b1;
    end
  end

  term_waiting_at_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_due && term_owed |-> pending_count != '0)
  else $error("release %0d of %0d terms found no pending term", released + 1, terms);

  nothing_left_after_last_term :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_due && !term_owed |-> pending_count == '0);

  pop_only_at_release :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> release_due);

  // at most 64 terms wait in the 64 entries, so a push always finds room
  push_finds_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> pending_ready);

  push_only_while_collecting :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> collecting);

  empty_unless_collecting :
  assert property (@(posedge clk) disable iff (!rst_n) !collecting |-> pending_count == '0);

  flush_at_fall :
  assert property (@(posedge clk) disable iff (!rst_n) fall && collecting && corr_valid |-> flush);

endmodule
