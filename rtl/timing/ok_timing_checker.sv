module ok_timing_checker
  import ok_pkg::*;
#(
    parameter int unsigned PATH_CYCLES = 12
) (
    input logic clk,
    input logic rst_n,
    input logic corr_valid,
    input logic corr_first,
    input logic corr_last,
    input logic corr_sync,
    input logic [LOG2N_MAX+1:0] chip_index,
    input logic [SYNC_LEN_W-1:0] sync_len,
    input logic unit_idle,
    input logic lts_valid,
    input logic accept,
    input index_t first_path,
    input index_t peak_index,
    input logic [GUARD_W-1:0] span,
    input logic poisoned,
    input logic magnitude_valid,
    input logic buffer_write,
    input logic [LOG2N_MAX:0] candidate,
    input logic [LOG2N_W-1:0] log2n,
    input logic path_start,
    input logic path_done,
    input logic path_hit,
    input logic path_decision,
    input logic path_read,
    input logic path_write,
    input logic sending,
    input logic sync_valid,
    input logic sync_found,
    input logic signed [7:0] sync_shift,
    input logic taps_valid,
    input logic taps_ready,
    input logic taps_last,
    input logic [$clog2(CIR_TAPS)-1:0] taps_tap,
    input logic signed [NANT-1:0][1:0][SYNC_CORR_W-1:0] taps_value,
    input job_header_t taps_header
);

  result_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) lts_valid |=> !lts_valid);

  one_job_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) corr_valid && corr_first |-> unit_idle)
  else $error("correlator job started while the previous one is in progress");

  buffer_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_write |-> magnitude_valid && candidate < (LOG2N_MAX + 1)'(1) << log2n);

  sync_job_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_valid && corr_last && corr_sync |-> chip_index == (LOG2N_MAX + 2)'(sync_len) + 62)
  else $error("sync job is not L + 63 beats long");

  // first-path search
  logic [PATH_CYCLES-1:0] start_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_history <= '0;
    end else begin
      start_history <= {start_history[PATH_CYCLES-2:0], path_start};
    end
  end

  path_time_is_fixed :
  assert property (@(posedge clk) disable iff (!rst_n) path_done == start_history[PATH_CYCLES-1]);

  path_reads_never_meet_writes :
  assert property (@(posedge clk) disable iff (!rst_n) !(path_read && path_write));

  accepted_search_finds_a_path :
  assert property (@(posedge clk) disable iff (!rst_n) path_done && path_decision |-> path_hit);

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

  // sync result and taps
  sync_result_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sync_valid |=> !sync_valid);

  taps_hold_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
      taps_valid && !taps_ready |=> taps_valid && $stable(
      taps_tap
  ) && $stable(
      taps_value
  ) && $stable(
      taps_header
  ) && $stable(
      taps_last
  ));

  taps_last_on_final_tap :
  assert property (@(posedge clk) disable iff (!rst_n)
      taps_valid |-> taps_last == (taps_tap == $clog2(
      CIR_TAPS
  )'(CIR_TAPS - 1)));

  taps_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      taps_valid && taps_ready && !taps_last |=> taps_valid && taps_tap == $past(
      taps_tap
  ) + 1'b1);

  taps_only_for_found_words :
  assert property (@(posedge clk) disable iff (!rst_n) taps_valid |-> sending);

  found_after_last_tap :
  assert property (@(posedge clk) disable iff (!rst_n) sync_valid |-> sync_found == $past(
      taps_valid && taps_ready && taps_last
  ));

  shift_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_valid |-> (sync_found ? sync_shift >= -16 && sync_shift <= 47 : sync_shift == 0));

endmodule
