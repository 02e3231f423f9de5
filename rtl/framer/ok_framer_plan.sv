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

  localparam int UPDATE_DEPTH = 4;
  localparam int REFERENCE_W = 3;
  localparam int SUM_SEGMENT_W = 8;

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

  typedef struct packed {
    logic [NSYM_W-1:0] symbol;
    logic signed [PHASE_W-1:0] step;
    logic signed [1:0] slip;
  } update_t;

  plan_state_e plan_state;

  // the outcome, search start and peak are read from the queue head at the hand-over only
  /* verilator lint_off UNUSEDSIGNAL */
  handover_t burst;
  /* verilator lint_on UNUSEDSIGNAL */
  job_kind_e kind;
  logic [NSYM_W-1:0] symbol;
  index_t window;
  index_t window_end;
  index_t symbol_step;
  index_t sync_step;
  logic [SYNC_PERIOD_W-1:0] group_count;
  logic sync_due;
  logic [1:0] arrive_hold;
  index_t anchor_index;
  logic [PHASE_W-1:0] anchor_phase;
  logic signed [PHASE_W-1:0] anchor_freq;
  logic [PHASE_W-1:0] job_phase;
  logic [PHASE_W-1:0] reference_phase;
  end_kind_e end_kind;
  index_t plan_end;
  logic plan_end_known;
  logic rearm_done;
  logic loops;
  logic needs_update;
  logic eval_busy;
  logic eval_start;
  logic eval_valid;
  logic [PHASE_W-1:0] eval_base;
  logic signed [PHASE_W-1:0] eval_freq;
  index_t eval_distance;
  logic [PHASE_W-1:0] eval_phase;
  logic rearm_event;
  logic rearm_closed;
  logic close_ready;
  logic fine_sent;
  logic fine_take;
  logic signed [PHASE_W-1:0] pending_step;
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
  logic correction_apply;
  logic signed [1:0] loop_slip;
  index_t window_corrected;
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

  assign handoff = handoff_valid && plan_state == P_IDLE;

  assign open = plan_state != P_IDLE;
  assign open_burst = burst.burst;
  assign sync_clear = plan_state == P_IDLE || aborting;
  assign loops = burst.mode.freq_loop || burst.mode.time_loop;
  assign needs_update = kind == KIND_DATA && loops && symbol >= NSYM_W'(2);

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
  logic [NSYM_W-1:0] wanted;
  logic update_match;

  assign update_push = loop_update.valid && plan_state != P_IDLE && loop_update.burst_id == burst.burst &&
      loops;
  assign update_in = '{
          symbol: loop_update.symbol,
          step: burst.mode.freq_loop ? loop_update.freq : '0,
          slip: burst.mode.time_loop ? loop_update.slip : '0
      };
  assign update_match = update_valid && update_head.symbol == wanted;
  assign update_pop = update_valid && (plan_state == P_IDLE || (plan_state == P_UPDATE && needs_update));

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
    case (plan_state)
      P_EVAL_REFERENCE: begin
        distance_to = burst.first_path;
      end
      P_EVAL_FINE: begin
        eval_base = reference_phase;
        eval_freq = fine_total;
        distance_from = burst.first_path;
      end
      P_RUN: begin
        distance_to = word_start;
      end
      default: begin
      end
    endcase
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

  assign eval_start = !eval_busy && (plan_state == P_EVAL_REFERENCE || plan_state == P_EVAL_FINE ||
      plan_state == P_EVAL_LOOP || plan_state == P_EVAL_JOB || sync_eval);

  // the correlation job of a word starts from the anchor of the data symbol before it
  assign sync_eval = plan_state == P_RUN && kind == KIND_DATA && word_due && !sync_eval_done &&
      !sync_pending && !aborting;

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
  logic   job_arrived;
  logic   last_symbol;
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

  // timing corrections of the windows: loop slips and sync words
  assign correction_apply = plan_state == P_UPDATE && !aborting && (!needs_update || update_match);
  assign loop_slip = needs_update && update_match ? update_head.slip : '0;

  ok_framer_correction #(
      .REFERENCE_W(REFERENCE_W)
  ) u_correction (
      .clk(clk),
      .rst_n(rst_n),
      .clear(handoff),
      .time_loop(burst.mode.time_loop),
      .place(sync_eval && eval_valid),
      .place_slot(word_count[REFERENCE_W-1:0]),
      .word_valid(word_match),
      .word_slot(wait_word[REFERENCE_W-1:0]),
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
    if (kind == KIND_COPY1) begin
      advance <= symbol_length;
    end else if (kind == KIND_DATA && sync_due) begin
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

  // burst state, windows and the anchor
  always_ff @(posedge clk) begin
    if (handoff) begin
      burst <= handoff_burst;
    end
    if (handoff && handoff_burst.outcome == OUTCOME_GO) begin
      anchor_index <= handoff_burst.search_start;
      anchor_phase <= '0;
      anchor_freq <= handoff_burst.coarse_freq;
      window <= window_first;
    end
    if (correction_apply) begin
      window <= window_corrected;
    end
    if (run_finish && kind != KIND_REFRESH) begin
      window <= window_advanced;
    end
    if (plan_state == P_EVAL_REFERENCE && eval_valid) begin
      reference_phase <= eval_phase;
    end
    // the fine frequency takes over at copy 1, continuous in phase at S1
    if (plan_state == P_EVAL_FINE && eval_valid) begin
      anchor_index <= window;
      anchor_phase <= eval_phase;
      anchor_freq  <= fine_total;
    end
    if (plan_state == P_EVAL_LOOP && eval_valid) begin
      anchor_index <= window;
      anchor_phase <= eval_phase;
      anchor_freq  <= loop_freq;
    end
    if ((plan_state == P_EVAL_JOB || plan_state == P_EVAL_FINE) && eval_valid) begin
      job_phase <= eval_phase;
    end
  end

  always_ff @(posedge clk) begin
    if (plan_state == P_UPDATE && needs_update && update_match) begin
      pending_step <= update_head.step;
    end
  end

  // a sync word follows every K-th data symbol
  assign sync_due = burst.mode.sync_len != '0 && burst.mode.sync_period != '0 &&
      group_count == burst.mode.sync_period - 1'b1;

  always_ff @(posedge clk) begin
    if (plan_state == P_IDLE) begin
      group_count <= '0;
    end else if (run_finish && kind == KIND_DATA) begin
      group_count <= sync_due ? '0 : group_count + 1'b1;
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

  // plan end
  ok_framer_plan_end u_plan_end (
      .clk(clk),
      .rst_n(rst_n),
      .handoff(handoff),
      .outcome(handoff_burst.outcome),
      .acq_mode(handoff_burst.mode),
      .mode(burst.mode),
      .first_path(handoff_burst.first_path),
      .symbol_step(symbol_step),
      .sync_step(sync_step),
      .expected_correction(expected_correction),
      .idle(plan_state == P_IDLE),
      .plan_end(plan_end),
      .plan_end_known(plan_end_known)
  );

  // re-arm at plan end even with jobs still queued, or once an aborted burst is closed; a burst
  // that ended in the acquisition half, or waited for the plan half past its plan end, has been
  // re-armed before the hand-over
  assign close_ready = !sync_running;
  assign rearm_closed = plan_state == P_CLOSE && end_kind != END_DONE && close_ready;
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
      rearm_done <= handoff_burst.outcome != OUTCOME_GO || handoff_rearmed;
    end else if (plan_state == P_IDLE) begin
      rearm_done <= 1'b0;
    end else if (rearm_event) begin
      rearm_done <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rearm <= 1'b0;
      status.reject <= 1'b0;
      status.overrun <= 1'b0;
      status.timing_valid <= 1'b0;
    end else begin
      rearm <= rearm_event;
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
