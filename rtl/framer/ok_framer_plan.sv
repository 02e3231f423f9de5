module ok_framer_plan
  import ok_pkg::*;
  import ok_framer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ok_phase_if.sink loop_update,
    ok_status_if.framer status,
    output logic rearm,
    output index_t rearm_index,

    input logic handoff_valid,
    output logic handoff,
    input handover_t handoff_burst,
    input logic handoff_rearmed,

    input index_t fft_written,
    output logic fft_cmd_valid,
    input logic fft_cmd_ready,
    output logic fft_cmd_marker,
    output logic fft_cmd_refresh,
    output job_header_t fft_cmd_header,
    output index_t fft_cmd_start,
    output logic [PHASE_W-1:0] fft_cmd_phase,
    output logic signed [PHASE_W-1:0] fft_cmd_freq,
    input logic fft_done,
    input logic fft_poisoned,

    output logic open,
    output burst_id_t open_burst,
    output logic sync_clear,
    output logic sync_request,
    output job_header_t sync_header,
    output index_t sync_start,
    output logic [RING_COUNT_W-1:0] sync_count,
    output logic [PHASE_W-1:0] sync_phase,
    output logic signed [PHASE_W-1:0] sync_freq,
    input logic sync_pending,
    input logic sync_running,
    input logic sync_owed,
    input logic result_valid,
    input logic [NSYM_W-1:0] result_word,
    input logic result_found,
    input logic signed [7:0] result_shift,
    output logic result_pop,
    input logic set_valid,
    input burst_id_t set_burst,
    input logic [NSYM_W-1:0] set_word,
    output logic set_release
);

  localparam int REFERENCE_W = 3;

  // the update that a data symbol waits for is the one of two symbols before it
  localparam logic [NSYM_W-1:0] WANTED_FIRST = NSYM_W'(-2);

  typedef enum logic [3:0] {
    P_IDLE,
    P_UPDATE,
    P_ARRIVE,
    P_EVAL_REFERENCE,
    P_EVAL_FINE,
    P_EVAL_LOOP,
    P_EVAL_JOB,
    P_RUN,
    P_WORD,
    P_REFRESH,
    P_MARKER,
    P_MARKER_RUN,
    P_CLOSE
  } plan_state_e;

  typedef enum logic [1:0] {
    KIND_COPY1,
    KIND_COPY2,
    KIND_DATA,
    KIND_REFRESH
  } job_kind_e;

  plan_state_e plan_state;

  // the outcome, search start and peak are read from the queue head at the hand-over only
  /* verilator lint_off UNUSEDSIGNAL */
  handover_t burst;
  /* verilator lint_on UNUSEDSIGNAL */
  job_kind_e kind;
  logic [NSYM_W-1:0] symbol;
  index_t window;
  index_t symbol_step;
  index_t sync_step;
  logic sync_due;
  logic [1:0] arrive_hold;
  logic signed [PHASE_W-1:0] anchor_freq;
  logic [PHASE_W-1:0] job_phase;
  end_kind_e end_kind;
  logic rearm_done;
  logic loops;
  logic needs_update;
  logic eval_valid;
  logic [PHASE_W-1:0] eval_phase;
  logic rearm_event;
  logic close_ready;
  logic fine_sent;
  logic fine_take;
  logic aborting;
  logic job_issued;
  logic run_done;
  logic word_due;
  logic [NSYM_W-1:0] word_count;
  logic [NSYM_W-1:0] wait_word;
  logic words_open;
  logic slot_due;
  logic more_words;
  logic [NSYM_W-1:0] needed_word;
  logic finished;
  index_t expected_correction;
  logic signed [1:0] slip_applied;
  logic report_valid;
  logic report_found;
  logic signed [7:0] report_shift;
  logic refresh_due;
  logic word_match;
  logic set_match;
  logic set_drop;
  logic sync_eval_done;
  logic run_finish;
  logic sync_eval;
  logic abort_event;
  index_t word_start;
  logic [NSYM_W-1:0] wanted;
  logic update_match;
  logic job_arrived;
  logic last_symbol;

  assign handoff = handoff_valid && plan_state == P_IDLE;

  assign open = plan_state != P_IDLE;
  assign open_burst = burst.burst;
  assign sync_clear = plan_state == P_IDLE || aborting;
  assign loops = burst.mode.freq_loop || burst.mode.time_loop;
  assign needs_update = kind == KIND_DATA && loops && symbol >= NSYM_W'(2);

  always_ff @(posedge clk) begin
    if (handoff) begin
      burst <= handoff_burst;
    end
  end

  // the correlation job of a word starts from the anchor of the data symbol before it
  assign sync_eval = plan_state == P_RUN && kind == KIND_DATA && word_due && !sync_eval_done &&
      !sync_pending && !aborting;

  // job windows, loop updates and the anchor
  ok_framer_window #(
      .REFERENCE_W(REFERENCE_W)
  ) u_window (
      .clk(clk),
      .rst_n(rst_n),
      .loop_update(loop_update),
      .handoff(handoff),
      .handoff_burst(handoff_burst),
      .burst(burst),
      .idle(plan_state == P_IDLE),
      .updating(plan_state == P_UPDATE),
      .running(plan_state == P_RUN),
      .eval_reference(plan_state == P_EVAL_REFERENCE),
      .eval_fine(plan_state == P_EVAL_FINE),
      .eval_loop(plan_state == P_EVAL_LOOP),
      .eval_job(plan_state == P_EVAL_JOB),
      .sync_eval(sync_eval),
      .copy1_job(kind == KIND_COPY1),
      .data_job(kind == KIND_DATA),
      .refresh_job(kind == KIND_REFRESH),
      .needs_update(needs_update),
      .wanted(wanted),
      .aborting(aborting),
      .run_finish(run_finish),
      .fft_written(fft_written),
      .place_slot(word_count[REFERENCE_W-1:0]),
      .word_match(word_match),
      .word_slot(wait_word[REFERENCE_W-1:0]),
      .result_found(result_found),
      .result_shift(result_shift),
      .finished(finished),
      .update_match(update_match),
      .eval_valid(eval_valid),
      .eval_phase(eval_phase),
      .window(window),
      .word_start(word_start),
      .job_arrived(job_arrived),
      .anchor_freq(anchor_freq),
      .job_phase(job_phase),
      .sync_due(sync_due),
      .symbol_step(symbol_step),
      .sync_step(sync_step),
      .expected_correction(expected_correction),
      .slip_applied(slip_applied),
      .report_valid(report_valid),
      .report_found(report_found),
      .report_shift(report_shift)
  );

  always_ff @(posedge clk) begin
    if (plan_state != P_ARRIVE) begin
      arrive_hold <= 2'd2;
    end else if (arrive_hold != '0) begin
      arrive_hold <= arrive_hold - 1'b1;
    end
  end

  assign last_symbol = kind == KIND_DATA && symbol == burst.mode.nsym - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_state <= P_IDLE;
      kind <= KIND_COPY1;
      symbol <= '0;
      wanted <= WANTED_FIRST;
      end_kind <= END_DONE;
    end else begin
      case (plan_state)
        P_IDLE: begin
          kind   <= KIND_COPY1;
          symbol <= '0;
          wanted <= WANTED_FIRST;
          if (handoff) begin
            if (handoff_burst.outcome == OUTCOME_GO) begin
              plan_state <= P_ARRIVE;
            end else begin
              end_kind   <= handoff_burst.outcome == OUTCOME_REJECT ? END_REJECT : END_ABORT;
              plan_state <= P_MARKER;
            end
          end
        end
        P_UPDATE: begin
          if (aborting) begin
            end_kind   <= END_ABORT;
            plan_state <= P_MARKER;
          end else if (!needs_update) begin
            plan_state <= P_ARRIVE;
          end else if (update_match) begin
            plan_state <= P_ARRIVE;
          end
        end
        P_ARRIVE: begin
          if (aborting) begin
            end_kind   <= END_ABORT;
            plan_state <= P_MARKER;
          end else if (fine_take) begin
            plan_state <= P_EVAL_REFERENCE;
          end else if (arrive_hold == '0 && job_arrived) begin
            if (needs_update) begin
              plan_state <= P_EVAL_LOOP;
            end else begin
              plan_state <= P_EVAL_JOB;
            end
          end
        end
        P_EVAL_REFERENCE: begin
          if (eval_valid) begin
            plan_state <= P_EVAL_FINE;
          end
        end
        // copy 1 starts at the new anchor, so its phase is the anchor's
        P_EVAL_FINE: begin
          if (eval_valid) begin
            plan_state <= P_RUN;
          end
        end
        P_EVAL_LOOP: begin
          if (eval_valid) begin
            plan_state <= P_EVAL_JOB;
          end
        end
        P_EVAL_JOB: begin
          if (eval_valid) begin
            plan_state <= P_RUN;
          end
        end
        P_RUN: begin
          if (aborting && !job_issued) begin
            end_kind   <= END_ABORT;
            plan_state <= P_MARKER;
          end else if (run_done && aborting) begin
            end_kind   <= END_ABORT;
            plan_state <= P_MARKER;
          end else if (run_finish) begin
            case (kind)
              KIND_COPY1: begin
                kind <= KIND_COPY2;
                plan_state <= P_ARRIVE;
              end
              KIND_COPY2: begin
                if (burst.mode.nsym != '0) begin
                  kind <= KIND_DATA;
                  plan_state <= P_ARRIVE;
                end else begin
                  end_kind   <= END_DONE;
                  plan_state <= P_MARKER;
                end
              end
              KIND_REFRESH: begin
                kind <= KIND_DATA;
                end_kind <= END_DONE;
                plan_state <= P_UPDATE;
              end
              default: begin
                if (!last_symbol) begin
                  symbol <= symbol + 1'b1;
                  wanted <= wanted + 1'b1;
                end
                end_kind <= END_DONE;
                if (last_symbol) begin
                  plan_state <= words_open ? P_WORD : P_MARKER;
                end else begin
                  plan_state <= slot_due ? P_WORD : P_UPDATE;
                end
              end
            endcase
          end
        end
        P_WORD: begin
          if (aborting) begin
            end_kind   <= END_ABORT;
            plan_state <= P_MARKER;
          end else if (word_match) begin
            if (finished) begin
              plan_state <= more_words ? P_WORD : P_MARKER;
            end else if (refresh_due) begin
              plan_state <= P_REFRESH;
            end else begin
              plan_state <= P_UPDATE;
            end
          end
        end
        P_REFRESH: begin
          if (aborting) begin
            end_kind   <= END_ABORT;
            plan_state <= P_MARKER;
          end else if (set_match) begin
            kind <= KIND_REFRESH;
            plan_state <= P_RUN;
          end
        end
        P_MARKER: begin
          if (fft_cmd_ready && !sync_owed) begin
            plan_state <= P_MARKER_RUN;
          end
        end
        P_MARKER_RUN: begin
          if (fft_done) begin
            plan_state <= P_CLOSE;
          end
        end
        P_CLOSE: begin
          if (close_ready && (rearm_done || rearm_event)) begin
            plan_state <= P_IDLE;
          end
        end
        default: begin
          plan_state <= P_IDLE;
        end
      endcase
    end
  end

  // job progress and the abort
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_done <= 1'b0;
      aborting <= 1'b0;
      sync_eval_done <= 1'b0;
    end else begin
      if (plan_state != P_RUN) begin
        run_done <= 1'b0;
      end else if (fft_done) begin
        run_done <= 1'b1;
      end
      if (plan_state == P_IDLE) begin
        aborting <= 1'b0;
      end else if (abort_event) begin
        aborting <= 1'b1;
      end
      if (plan_state != P_RUN) begin
        sync_eval_done <= 1'b0;
      end else if (sync_eval && eval_valid) begin
        sync_eval_done <= 1'b1;
      end
    end
  end

  // a poisoned sync job is answered as a missed word and never aborts the burst
  assign abort_event = plan_state != P_IDLE && !aborting && fft_poisoned;

  assign run_finish = plan_state == P_RUN && run_done && !aborting &&
      (kind != KIND_DATA || !word_due || sync_eval_done);

  // sync words: a word follows every K-th data symbol but the last
  assign word_due = sync_due && !last_symbol;

  // the slot J and the words awaited in order
  ok_framer_slot u_slot (
      .clk(clk),
      .rst_n(rst_n),
      .handoff(handoff),
      .outcome(handoff_burst.outcome),
      .acq_mode(handoff_burst.mode),
      .mode(burst.mode),
      .idle(plan_state == P_IDLE),
      .symbol(symbol),
      .data_finish(run_finish && kind == KIND_DATA),
      .last_symbol(last_symbol),
      .word_due(word_due),
      .word_match(word_match),
      .result_found(result_found),
      .word_count(word_count),
      .wait_word(wait_word),
      .needed_word(needed_word),
      .finished(finished),
      .words_open(words_open),
      .more_words(more_words),
      .slot_due(slot_due),
      .refresh_due(refresh_due)
  );

  assign word_match = plan_state == P_WORD && result_valid && result_word == wait_word;
  assign result_pop = plan_state == P_WORD && result_valid && !aborting;
  assign set_match = set_valid && set_burst == burst.burst && set_word == needed_word;

  // a set is dropped when its slot lies past the last data symbol or the burst is ending, but
  // never while a refresh job still reads it
  assign set_drop = set_valid && ((plan_state == P_WORD && finished) || plan_state == P_MARKER ||
      plan_state == P_MARKER_RUN || plan_state == P_CLOSE ||
      (aborting && !(plan_state == P_RUN && kind == KIND_REFRESH)));
  assign set_release = (plan_state == P_REFRESH && set_valid && !set_match) ||
      (run_finish && kind == KIND_REFRESH) || set_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_request <= 1'b0;
    end else begin
      sync_request <= sync_eval && eval_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sync_eval && eval_valid) begin
      sync_start <= word_start;
      sync_phase <= eval_phase;
      sync_freq <= anchor_freq;
      sync_count <= RING_COUNT_W'(burst.mode.sync_len) + RING_COUNT_W'(SYNC_TAIL);
      sync_header <= '{
          burst_id: burst.burst,
          bank: burst.bank,
          job_type: JOB_SYNC_CORR,
          symbol: word_count,
          log2n: burst.mode.log2n,
          two_ant: burst.mode.two_ant,
          last: 1'b0,
          poison: 1'b0,
          end_kind: END_DONE
      };
    end
  end

  // fine result reported once, ahead of copy 1, whose window has arrived with the fine window
  assign fine_take = plan_state == P_ARRIVE && !aborting && kind == KIND_COPY1 && !fine_sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fine_sent <= 1'b0;
    end else if (plan_state == P_IDLE) begin
      fine_sent <= 1'b0;
    end else if (fine_take) begin
      fine_sent <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status.fine_valid <= 1'b0;
    end else begin
      status.fine_valid <= fine_take;
    end
  end

  always_ff @(posedge clk) begin
    if (fine_take) begin
      status.fine_freq <= burst.fine_freq;
    end
  end

  // FFT feeder commands

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_issued <= 1'b0;
    end else if (plan_state != P_RUN) begin
      job_issued <= 1'b0;
    end else if (fft_cmd_valid && fft_cmd_ready) begin
      job_issued <= 1'b1;
    end
  end

  // the marker waits for a word still in the fine timing unit, so that its taps reach the
  // channel estimator ahead of the marker and its bank stays claimed while the unit reads it
  assign fft_cmd_valid = (plan_state == P_RUN && !job_issued && !aborting) ||
      plan_state == P_MARKER && !sync_owed;
  assign fft_cmd_marker = plan_state == P_MARKER;
  assign fft_cmd_refresh = kind == KIND_REFRESH;
  assign fft_cmd_start = kind == KIND_REFRESH ?
      index_t'(burst.mode.backoff) - index_t'(SYNC_PRE_TAPS) : window;
  assign fft_cmd_phase = job_phase;
  assign fft_cmd_freq = anchor_freq;

  always_comb begin
    fft_cmd_header = '{
        burst_id: burst.burst,
        bank: burst.bank,
        job_type: JOB_DATA,
        symbol: symbol,
        log2n: burst.mode.log2n,
        two_ant: burst.mode.two_ant,
        last: last_symbol,
        poison: 1'b0,
        end_kind: END_DONE
    };
    if (plan_state == P_MARKER) begin
      fft_cmd_header.job_type = JOB_END;
      fft_cmd_header.symbol = '0;
      fft_cmd_header.last = 1'b0;
      fft_cmd_header.end_kind = end_kind;
    end else if (kind == KIND_COPY1) begin
      fft_cmd_header.job_type = JOB_LTS1;
      fft_cmd_header.symbol   = '0;
    end else if (kind == KIND_COPY2) begin
      fft_cmd_header.job_type = JOB_LTS2;
      fft_cmd_header.symbol   = '0;
    end else if (kind == KIND_REFRESH) begin
      fft_cmd_header.job_type = JOB_SYNC_REFRESH;
      fft_cmd_header.symbol   = needed_word;
      fft_cmd_header.last     = 1'b0;
    end
  end

  // the back-off cancels out of the plan end
  /* verilator lint_off UNUSEDSIGNAL */
  logic backoff_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign backoff_unused = |burst.mode.backoff;

  // plan end and re-arm
  ok_framer_rearm u_rearm (
      .clk(clk),
      .rst_n(rst_n),
      .handoff(handoff),
      .outcome(handoff_burst.outcome),
      .handoff_rearmed(handoff_rearmed),
      .acq_mode(handoff_burst.mode),
      .mode(burst.mode),
      .first_path(handoff_burst.first_path),
      .symbol_step(symbol_step),
      .sync_step(sync_step),
      .expected_correction(expected_correction),
      .idle(plan_state == P_IDLE),
      .closing(plan_state == P_CLOSE),
      .end_done(end_kind == END_DONE),
      .sync_running(sync_running),
      .fft_written(fft_written),
      .close_ready(close_ready),
      .rearm_event(rearm_event),
      .rearm_done(rearm_done),
      .rearm(rearm),
      .rearm_index(rearm_index)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status.reject <= 1'b0;
      status.overrun <= 1'b0;
      status.timing_valid <= 1'b0;
    end else begin
      status.reject <= handoff && handoff_burst.outcome == OUTCOME_REJECT;
      status.overrun <= (handoff && handoff_burst.outcome == OUTCOME_ABORT) || abort_event;
      status.timing_valid <= handoff && handoff_burst.outcome == OUTCOME_GO;
    end
  end

  always_ff @(posedge clk) begin
    if (handoff && handoff_burst.outcome == OUTCOME_GO) begin
      status.first_path <= handoff_burst.first_path;
    end
  end

  always_ff @(posedge clk) begin
    if (handoff && handoff_burst.outcome == OUTCOME_GO) begin
      status.peak_index <= handoff_burst.peak_index;
      status.peak_magnitude <= handoff_burst.peak_magnitude;
    end
  end

  // slips and word results as they happen
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status.slip <= '0;
      status.sync_valid <= 1'b0;
      status.sync_found <= 1'b0;
      status.sync_shift <= '0;
    end else begin
      status.slip <= slip_applied;
      status.sync_valid <= report_valid;
      status.sync_found <= report_found;
      status.sync_shift <= report_shift;
    end
  end

endmodule
