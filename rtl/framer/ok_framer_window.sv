module ok_framer_window
  import ok_pkg::*;
  import ok_framer_pkg::*;
#(
    parameter int REFERENCE_W = 3
) (
    input logic clk,
    input logic rst_n,

    ok_phase_if.sink loop_update,

    input logic handoff,
    // only the fields of the windows, the anchor and the loops are read
    /* verilator lint_off UNUSEDSIGNAL */
    input handover_t handoff_burst,
    input handover_t burst,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic idle,
    input logic updating,
    input logic running,
    input logic eval_reference,
    input logic eval_fine,
    input logic eval_loop,
    input logic eval_job,
    input logic sync_eval,
    input logic copy1_job,
    input logic data_job,
    input logic refresh_job,
    input logic needs_update,
    input logic [NSYM_W-1:0] wanted,
    input logic aborting,
    input logic run_finish,
    input index_t fft_written,

    input logic [REFERENCE_W-1:0] place_slot,
    input logic word_match,
    input logic [REFERENCE_W-1:0] word_slot,
    input logic result_found,
    input logic signed [7:0] result_shift,
    input logic finished,

    output logic update_match,
    output logic eval_valid,
    output logic [PHASE_W-1:0] eval_phase,
    output index_t window,
    output index_t word_start,
    output logic job_arrived,
    output logic signed [PHASE_W-1:0] anchor_freq,
    output logic [PHASE_W-1:0] job_phase,
    output logic sync_due,
    output index_t symbol_step,
    output index_t sync_step,
    output index_t expected_correction,

    output logic signed [1:0] slip_applied,
    output logic report_valid,
    output logic report_found,
    output logic signed [7:0] report_shift
);

  localparam int UPDATE_DEPTH = 4;
  localparam int SUM_SEGMENT_W = 8;

  typedef struct packed {
    logic [NSYM_W-1:0] symbol;
    logic signed [PHASE_W-1:0] step;
    logic signed [1:0] slip;
  } update_t;

  logic loops;
  logic [SYNC_PERIOD_W-1:0] group_count;
  index_t window_end;
  index_t anchor_index;
  logic [PHASE_W-1:0] anchor_phase;
  logic [PHASE_W-1:0] reference_phase;
  logic signed [PHASE_W-1:0] pending_step;
  logic correction_apply;
  logic signed [1:0] loop_slip;
  index_t window_corrected;

  assign loops = burst.mode.freq_loop || burst.mode.time_loop;

  // loop updates wait here until their data symbol is planned
  logic update_push;
  logic update_pop;
  logic update_valid;
  update_t update_in;
  update_t update_head;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic update_in_ready;
  logic [$clog2(UPDATE_DEPTH+1)-1:0] update_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign update_push = loop_update.valid && !idle && loop_update.burst_id == burst.burst && loops;
  assign update_in = '{
          symbol: loop_update.symbol,
          step: burst.mode.freq_loop ? loop_update.freq : '0,
          slip: burst.mode.time_loop ? loop_update.slip : '0
      };
  assign update_match = update_valid && update_head.symbol == wanted;
  assign update_pop = update_valid && (idle || (updating && needs_update));

  ok_fifo #(
      .WIDTH($bits(update_t)),
      .DEPTH(UPDATE_DEPTH)
  ) u_updates (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(update_push),
      .in_ready(update_in_ready),
      .in_data(update_in),
      .out_valid(update_valid),
      .out_ready(update_pop),
      .out_data(update_head),
      .count(update_count)
  );

  // phase function evaluation
  logic eval_busy;
  logic eval_start;
  logic [PHASE_W-1:0] eval_base;
  logic signed [PHASE_W-1:0] eval_freq;
  index_t eval_distance;
  index_t distance_from;
  index_t distance_to;
  logic signed [PHASE_W-1:0] fine_total;

  ok_segmented_adder #(
      .WIDTH(PHASE_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_fine_total (
      .a(burst.coarse_freq),
      .b(burst.fine_freq),
      .carry_in(1'b0),
      .sum(fine_total)
  );

  always_comb begin
    eval_base = anchor_phase;
    eval_freq = anchor_freq;
    distance_from = anchor_index;
    distance_to = window;
    if (eval_reference) begin
      distance_to = burst.first_path;
    end else if (eval_fine) begin
      eval_base = reference_phase;
      eval_freq = fine_total;
      distance_from = burst.first_path;
    end else if (running) begin
      distance_to = word_start;
    end
  end

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_distance (
      .a(distance_to),
      .b(~distance_from),
      .carry_in(1'b1),
      .sum(eval_distance)
  );

  assign eval_start = !eval_busy && (eval_reference || eval_fine || eval_loop || eval_job ||
      sync_eval);

  ok_framer_phase_eval u_eval (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(eval_start),
      .in_base(eval_base),
      .in_freq(eval_freq),
      .in_distance(eval_distance),
      .out_valid(eval_valid),
      .out_phase(eval_phase)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eval_busy <= 1'b0;
    end else if (eval_start) begin
      eval_busy <= 1'b1;
    end else if (eval_valid) begin
      eval_busy <= 1'b0;
    end
  end

  // job windows, registered twice before use
  index_t symbol_length;
  index_t symbol_lead;
  index_t word_lead;
  index_t window_ahead;
  index_t word_ahead;

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_window_ahead (
      .a(window),
      .b(symbol_length),
      .carry_in(1'b0),
      .sum(window_ahead)
  );

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_word_ahead (
      .a(window),
      .b(word_lead),
      .carry_in(1'b0),
      .sum(word_ahead)
  );

  // the mode is taken at the hand-over and its sums are ready before the first window moves
  always_ff @(posedge clk) begin
    symbol_length <= length_of(burst.mode.log2n);
    symbol_lead <= length_of(burst.mode.log2n) - index_t'(SYNC_LEAD);
    word_lead <= symbol_lead + index_t'(burst.mode.backoff);
    window_end <= window_ahead;
    word_start <= word_ahead;
    symbol_step <= length_of(burst.mode.log2n) + index_t'(burst.mode.guard);
    sync_step <= symbol_step + index_t'(burst.mode.sync_len);
    job_arrived <= arrived(fft_written, window_end);
  end

  // timing corrections of the windows: loop slips and sync words
  assign correction_apply = updating && !aborting && (!needs_update || update_match);
  assign loop_slip = needs_update && update_match ? update_head.slip : '0;

  ok_framer_correction #(
      .REFERENCE_W(REFERENCE_W)
  ) u_correction (
      .clk(clk),
      .rst_n(rst_n),
      .clear(handoff),
      .time_loop(burst.mode.time_loop),
      .place(sync_eval && eval_valid),
      .place_slot(place_slot),
      .word_valid(word_match),
      .word_slot(word_slot),
      .word_found(result_found),
      .word_shift(result_shift),
      .word_final(finished),
      .apply(correction_apply),
      .loop_slip(loop_slip),
      .position(window),
      .corrected(window_corrected),
      .expected(expected_correction),
      .slip_applied(slip_applied),
      .report_valid(report_valid),
      .report_found(report_found),
      .report_shift(report_shift)
  );

  // window moves, summed ahead of their conditions
  index_t window_first;
  index_t window_advanced;
  index_t advance;
  logic signed [PHASE_W-1:0] loop_freq;

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_window_first (
      .a(handoff_burst.first_path),
      .b(~index_t'(handoff_burst.mode.backoff)),
      .carry_in(1'b1),
      .sum(window_first)
  );

  // kind and group count hold for a whole job, and a job never finishes in its first cycle
  always_ff @(posedge clk) begin
    if (copy1_job) begin
      advance <= symbol_length;
    end else if (data_job && sync_due) begin
      advance <= sync_step;
    end else begin
      advance <= symbol_step;
    end
  end

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_window_advanced (
      .a(window),
      .b(advance),
      .carry_in(1'b0),
      .sum(window_advanced)
  );

  ok_segmented_adder #(
      .WIDTH(PHASE_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_loop_freq (
      .a(anchor_freq),
      .b(pending_step),
      .carry_in(1'b0),
      .sum(loop_freq)
  );

  // windows and the anchor
  always_ff @(posedge clk) begin
    if (handoff && handoff_burst.outcome == OUTCOME_GO) begin
      anchor_index <= handoff_burst.search_start;
      anchor_phase <= '0;
      anchor_freq <= handoff_burst.coarse_freq;
      window <= window_first;
    end
    if (correction_apply) begin
      window <= window_corrected;
    end
    if (run_finish && !refresh_job) begin
      window <= window_advanced;
    end
    if (eval_reference && eval_valid) begin
      reference_phase <= eval_phase;
    end
    // the fine frequency takes over at copy 1, continuous in phase at S1
    if (eval_fine && eval_valid) begin
      anchor_index <= window;
      anchor_phase <= eval_phase;
      anchor_freq  <= fine_total;
    end
    if (eval_loop && eval_valid) begin
      anchor_index <= window;
      anchor_phase <= eval_phase;
      anchor_freq  <= loop_freq;
    end
    if ((eval_job || eval_fine) && eval_valid) begin
      job_phase <= eval_phase;
    end
  end

  always_ff @(posedge clk) begin
    if (updating && needs_update && update_match) begin
      pending_step <= update_head.step;
    end
  end

  // a sync word follows every K-th data symbol
  assign sync_due = burst.mode.sync_len != '0 && burst.mode.sync_period != '0 &&
      group_count == burst.mode.sync_period - 1'b1;

  always_ff @(posedge clk) begin
    if (idle) begin
      group_count <= '0;
    end else if (run_finish && data_job) begin
      group_count <= sync_due ? '0 : group_count + 1'b1;
    end
  end

endmodule
