module ok_framer_rearm
  import ok_pkg::*;
  import ok_framer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic handoff,
    input outcome_e outcome,
    input logic handoff_rearmed,
    input burst_mode_t acq_mode,
    input burst_mode_t mode,
    input index_t first_path,
    input index_t symbol_step,
    input index_t sync_step,
    input index_t expected_correction,

    input logic   idle,
    input logic   closing,
    input logic   end_done,
    input logic   sync_running,
    input index_t fft_written,

    output logic   close_ready,
    output logic   rearm_event,
    output logic   rearm_done,
    output logic   rearm,
    output index_t rearm_index
);

  index_t plan_end;
  logic   plan_end_known;
  logic   rearm_closed;

  // plan end
  ok_framer_plan_end u_plan_end (
      .clk(clk),
      .rst_n(rst_n),
      .handoff(handoff),
      .outcome(outcome),
      .acq_mode(acq_mode),
      .mode(mode),
      .first_path(first_path),
      .symbol_step(symbol_step),
      .sync_step(sync_step),
      .expected_correction(expected_correction),
      .idle(idle),
      .plan_end(plan_end),
      .plan_end_known(plan_end_known)
  );

  // re-arm at plan end even with jobs still queued, or once an aborted burst is closed; a burst
  // that ended in the acquisition half, or waited for the plan half past its plan end, has been
  // re-armed before the hand-over
  assign close_ready = !sync_running;
  assign rearm_closed = closing && !end_done && close_ready;
  assign rearm_event = !rearm_done && ((plan_end_known && arrived(
      fft_written, plan_end
  )) || rearm_closed);

  // an aborted burst names a resume index from the ring, a plan end 16 samples past E
  always_ff @(posedge clk) begin
    if (rearm_event) begin
      rearm_index <= (rearm_closed ? fft_written : plan_end) + index_t'(REARM_LEAD);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rearm_done <= 1'b0;
    end else if (handoff) begin
      rearm_done <= outcome != OUTCOME_GO || handoff_rearmed;
    end else if (idle) begin
      rearm_done <= 1'b0;
    end else if (rearm_event) begin
      rearm_done <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rearm <= 1'b0;
    end else begin
      rearm <= rearm_event;
    end
  end

endmodule
