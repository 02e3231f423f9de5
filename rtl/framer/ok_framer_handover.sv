module ok_framer_handover
  import ok_pkg::*;
  import ok_framer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic      in_valid,
    output logic      in_ready,
    input  handover_t in_burst,

    output logic      out_valid,
    input  logic      out_ready,
    output handover_t out_burst,
    output logic      out_rearmed,

    input  index_t written,
    output logic   rearm,
    output index_t rearm_index
);

  localparam int COUNT_W = $clog2(HANDOVER_DEPTH + 1);

  logic [COUNT_W-1:0] count;
  logic push_go;
  logic tracked;
  logic tracked_taken;
  logic rearm_due;

  ok_fifo #(
      .WIDTH($bits(handover_t)),
      .DEPTH(HANDOVER_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_burst),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_burst),
      .count(count)
  );

  // The detector holds from a detection to its re-arm, so only the newest accepted burst can
  // still be owed a re-arm, and nothing is pushed behind it until it has one.
  assign push_go = in_valid && in_ready && in_burst.outcome == OUTCOME_GO;
  assign tracked_taken = tracked && out_valid && out_ready && count == COUNT_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked <= 1'b0;
    end else if (push_go) begin
      tracked <= 1'b1;
    end else if (rearm_due || tracked_taken) begin
      tracked <= 1'b0;
    end
  end

  // plan end of the newest burst, with no correction decided before the plan half takes it
  /* verilator lint_off UNUSEDSIGNAL */
  burst_mode_t walk_mode;
  /* verilator lint_on UNUSEDSIGNAL */
  index_t symbol_step;
  index_t sync_step;
  index_t plan_end;
  logic plan_end_known;

  always_ff @(posedge clk) begin
    if (push_go) begin
      walk_mode <= in_burst.mode;
    end
    symbol_step <= length_of(walk_mode.log2n) + index_t'(walk_mode.guard);
    sync_step   <= symbol_step + index_t'(walk_mode.sync_len);
  end

  ok_framer_plan_end u_plan_end (
      .clk(clk),
      .rst_n(rst_n),
      .handoff(push_go),
      .outcome(in_burst.outcome),
      .acq_mode(in_burst.mode),
      .mode(walk_mode),
      .first_path(in_burst.first_path),
      .symbol_step(symbol_step),
      .sync_step(sync_step),
      .expected_correction('0),
      .idle(!tracked),
      .plan_end(plan_end),
      .plan_end_known(plan_end_known)
  );

  // a burst taken in the cycle of its re-arm goes to the plan half as re-armed
  assign rearm_due   = tracked && plan_end_known && arrived(written, plan_end);
  assign out_rearmed = rearm_due || !(tracked && count == COUNT_W'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rearm <= 1'b0;
    end else begin
      rearm <= rearm_due;
    end
  end

  always_ff @(posedge clk) begin
    if (rearm_due) begin
      rearm_index <= plan_end + index_t'(REARM_LEAD);
    end
  end

endmodule
