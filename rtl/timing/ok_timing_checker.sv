module ok_timing_checker
  import ok_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic corr_valid,
    input logic corr_first,
    input logic search_idle,
    input logic lts_valid,
    input logic accept,
    input index_t first_path,
    input index_t peak_index,
    input logic [GUARD_W-1:0] span,
    input logic poisoned,
    input logic magnitude_valid,
    input logic [LOG2N_MAX:0] candidate,
    input logic [LOG2N_W-1:0] log2n,
    input logic scan_read,
    input logic [LOG2N_MAX:0] scan_address,
    input logic [LOG2N_MAX:0] peak_candidate,
    input logic sync_valid,
    input logic sync_taps_valid
);

  result_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) lts_valid |=> !lts_valid);

  one_search_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) corr_valid && corr_first |-> search_idle)
  else $error("search job started while the previous one is in progress");

  buffer_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      magnitude_valid |-> candidate < (LOG2N_MAX + 1)'(1) << log2n);

  scan_stays_before_peak :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_read |-> scan_address <= peak_candidate);

  first_path_within_span :
  assert property (@(posedge clk) disable iff (!rst_n) lts_valid |-> $signed(
      peak_index - first_path
  ) >= 0 && $signed(
      peak_index - first_path
  ) <= $signed(
      {22'b0, span}
  ));

  poisoned_never_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) lts_valid && poisoned |-> !accept);

  sync_outputs_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !sync_valid && !sync_taps_valid);

endmodule
