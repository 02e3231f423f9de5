module ok_detect_checker
  import ok_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      live_valid,
    input logic      detect,
    input logic      fall,
    input logic      timeout,
    input logic      busy,
    input logic      waiting,
    input logic      rearm,
    input logic      corr_valid,
    input burst_id_t burst_id,
    input logic      burst_open,
    input logic      detector_busy,
    input logic      detector_deciding,
    input logic      active_bank,
    input logic      active_full
);

  // one decision per sample
  corr_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_valid |=> !corr_valid ##1 !corr_valid ##1 !corr_valid);

  live_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_valid |=> !live_valid ##1 !live_valid ##1 !live_valid);

  events_with_decision :
  assert property (@(posedge clk) disable iff (!rst_n) detect || fall || timeout |-> corr_valid);

  one_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({detect, fall, timeout}));

  // burst lifetime
  detect_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) detect |-> !$past(detector_busy));

  busy_rises_with_detect :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(busy) |-> detect);

  // a reset of one cycle also ends the burst, and its fall is seen in the cycle after it
  busy_falls_after_rearm :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      busy
  ) |-> $past(
      rearm
  ));

  wait_after_rearm :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(waiting) |-> $past(rearm));

  wait_not_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n) !(waiting && busy));

  end_only_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n) fall || timeout |-> $past(busy) && busy);

  burst_id_t last_id;
  logic seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen <= 1'b0;
    end else if (detect) begin
      seen <= 1'b1;
      last_id <= burst_id;
    end
  end

  first_burst_id :
  assert property (@(posedge clk) disable iff (!rst_n) detect && !seen |-> burst_id == '0);

  burst_id_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      detect && seen |-> burst_id == last_id + 1'b1);

  // the register file holds activation off in the deciding cycle
  deciding_then_detect :
  assert property (@(posedge clk) disable iff (!rst_n) detector_deciding |=> detect);

  detect_after_deciding :
  assert property (@(posedge clk) disable iff (!rst_n) detect |-> $past(detector_deciding));

  no_detection_at_open_limit :
  assert property (@(posedge clk) disable iff (!rst_n) detector_deciding |-> !active_full);

  settings_held_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      busy
  ) && busy |-> $stable(
      active_bank
  ));

  status_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_open == detect && detector_busy == (busy || waiting));

endmodule
