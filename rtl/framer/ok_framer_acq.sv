module ok_framer_acq
  import ok_pkg::*;
  import ok_framer_pkg::*;
#(
    parameter int SUM_W = 40
) (
    input logic clk,
    input logic rst_n,

    ok_cfg_if.reader  cfg,
    ok_phase_if.sink  coarse,
    ok_timing_if.sink timing,

    input logic detect,
    input index_t detect_index,
    input burst_id_t detect_burst,
    input logic detect_bank,
    input logic fall,
    input index_t fall_index,
    input logic timeout,
    input logic coarse_reject,
    input burst_id_t coarse_reject_id,

    input index_t corr_written,
    output logic corr_cmd_valid,
    input logic corr_cmd_ready,
    output logic corr_cmd_fine,
    output job_header_t corr_cmd_header,
    output index_t corr_cmd_start,
    output logic [RING_COUNT_W-1:0] corr_cmd_count,
    output logic [PHASE_W-1:0] corr_cmd_phase,
    output logic signed [PHASE_W-1:0] corr_cmd_freq,
    input logic corr_done,
    input logic corr_done_poison,
    input logic signed [SUM_W-1:0] lag_re,
    input logic signed [SUM_W-1:0] lag_im,

    output logic handoff_valid,
    input logic handoff,
    output outcome_e outcome,
    output burst_id_t acq_burst,
    output logic acq_bank,
    output burst_mode_t acq_mode,
    output index_t search_start,
    output index_t first_path,
    output index_t peak_index,
    output logic [31:0] peak_magnitude,
    output logic signed [PHASE_W-1:0] coarse_freq,
    output logic fine_busy,
    output logic fine_ready,
    output logic fine_poison,
    output logic signed [PHASE_W-1:0] fine_freq,
    output logic [PHASE_W-1:0] fine_copy_phase
);

  localparam int TAIL = LTS_REF_TAPS - 1;

  localparam int WAIT_W = $clog2(COARSE_WAIT + 1);

  // window offsets are below 2N
  localparam int OFFSET_W = LOG2N_MAX + 2;

  // sync-word results go to the plan half
  /* verilator lint_off UNUSEDSIGNAL */
  logic sync_result;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sync_result = timing.sync_valid || timing.sync_found || |timing.sync_word ||
      |timing.sync_shift;

  typedef enum logic [3:0] {
    A_IDLE,
    A_FALL,
    A_COARSE,
    A_SEARCH_WAIT,
    A_SEARCH,
    A_HANDOFF,
    A_FINE_WAIT,
    A_FINE_RUN,
    A_FINE_ANGLE
  } acq_state_e;

  acq_state_e acq_state;
  index_t search_end;
  logic coarse_seen;
  logic fall_seen;
  logic search_finished;
  logic search_poison;
  logic result_seen;
  logic result_accept;
  logic fine_start;
  logic [WAIT_W-1:0] coarse_wait;
  logic coarse_late;
  logic coarse_match;
  logic coarse_rejected;
  logic [OFFSET_W-1:0] window_length;
  logic [OFFSET_W-1:0] window_repeat;
  logic [OFFSET_W-1:0] window_guard;
  logic [OFFSET_W-1:0] window_free;
  logic [OFFSET_W-1:0] window_margin;
  logic [OFFSET_W-1:0] search_offset;
  logic [OFFSET_W-1:0] path_limit;
  logic path_late;
  logic fine_angle_valid;
  logic signed [PHASE_W-1:0] fine_angle_freq;
  logic [PHASE_W-1:0] fine_angle_copy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acq_state <= A_IDLE;
      coarse_seen <= 1'b0;
      fall_seen <= 1'b0;
      search_finished <= 1'b0;
      result_seen <= 1'b0;
      outcome <= OUTCOME_GO;
    end else begin
      case (acq_state)
        A_IDLE: begin
          coarse_seen <= 1'b0;
          fall_seen <= 1'b0;
          search_finished <= 1'b0;
          result_seen <= 1'b0;
          if (detect) begin
            acq_state <= A_FALL;
          end
        end
        A_FALL, A_COARSE: begin
          if (fall && acq_state == A_FALL) begin
            fall_seen <= 1'b1;
            acq_state <= A_COARSE;
          end
          if (coarse_match) begin
            coarse_seen <= 1'b1;
          end
          if (timeout && acq_state == A_FALL) begin
            outcome   <= OUTCOME_REJECT;
            acq_state <= A_HANDOFF;
          end else if (coarse_late) begin
            outcome   <= OUTCOME_LATE;
            acq_state <= A_HANDOFF;
          end else if (coarse_rejected) begin
            outcome   <= OUTCOME_REJECT;
            acq_state <= A_HANDOFF;
          end else if (fall_seen && coarse_seen) begin
            acq_state <= A_SEARCH_WAIT;
          end
        end
        A_SEARCH_WAIT: begin
          if (corr_cmd_valid && corr_cmd_ready) begin
            acq_state <= A_SEARCH;
          end
        end
        A_SEARCH: begin
          if (corr_done) begin
            search_finished <= 1'b1;
          end
          if (timing.lts_valid && timing.burst_id == acq_burst) begin
            result_seen <= 1'b1;
          end
          if (search_finished && result_seen) begin
            outcome <= search_poison ? OUTCOME_ABORT :
                result_accept && !path_late ? OUTCOME_GO : OUTCOME_REJECT;
            acq_state <= A_HANDOFF;
          end
        end
        A_HANDOFF: begin
          if (handoff) begin
            acq_state <= outcome == OUTCOME_GO ? A_FINE_WAIT : A_IDLE;
          end
        end
        A_FINE_WAIT: begin
          if (corr_cmd_valid && corr_cmd_ready) begin
            acq_state <= A_FINE_RUN;
          end
        end
        A_FINE_RUN: begin
          if (corr_done) begin
            acq_state <= corr_done_poison ? A_IDLE : A_FINE_ANGLE;
          end
        end
        A_FINE_ANGLE: begin
          if (fine_angle_valid) begin
            acq_state <= A_IDLE;
          end
        end
        default: begin
          acq_state <= A_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (acq_state == A_IDLE && detect) begin
      acq_burst <= detect_burst;
      acq_bank <= detect_bank;
      acq_mode <= '{
          log2n: cfg.mode[detect_bank].log2n,
          two_ant: cfg.mode[detect_bank].two_ant,
          guard: cfg.mode[detect_bank].guard,
          backoff: cfg.mode[detect_bank].backoff,
          nsym: cfg.mode[detect_bank].nsym,
          freq_loop: cfg.mode[detect_bank].freq_loop_en,
          time_loop: cfg.mode[detect_bank].time_loop_en,
          sync_len: cfg.mode[detect_bank].sync_len,
          sync_period: cfg.mode[detect_bank].sync_period,
          refresh_period: cfg.mode[detect_bank].refresh_period
      };
      search_start <= detect_index;
    end
    if (acq_state == A_FALL && fall) begin
      search_start <= fall_index - index_t'(search_offset);
    end
    if ((acq_state == A_FALL || acq_state == A_COARSE) && coarse_match) begin
      coarse_freq <= coarse.freq;
    end
    if (acq_state == A_SEARCH && corr_done) begin
      search_poison <= corr_done_poison;
    end
    if (acq_state == A_SEARCH && timing.lts_valid && timing.burst_id == acq_burst) begin
      result_accept <= timing.accept;
      first_path <= timing.first_path;
      peak_index <= timing.peak_index;
      peak_magnitude <= timing.peak_magnitude;
    end
  end

  // search window placement
  // The fall can come well after the short training ends, so the window starts a margin
  // before D + fall dwell, and a first path too late in it is taken as copy 2 and rejected.
  assign window_length = OFFSET_W'(length_of(acq_mode.log2n));
  assign window_repeat = OFFSET_W'(cfg.mode[acq_bank].repeat_len);
  assign window_guard  = OFFSET_W'(acq_mode.guard);
  assign window_free   = window_length - window_repeat - window_guard;

  always_ff @(posedge clk) begin
    window_margin <= window_repeat < (window_free >> 2) ? window_repeat : window_free >> 2;
    search_offset <= window_repeat + OFFSET_W'(cfg.mode[acq_bank].fall_dwell) + window_margin;
    path_limit <= (window_guard + window_repeat + window_margin + window_length) >> 1;
  end

  assign path_late = OFFSET_W'(first_path - search_start) > path_limit;

  assign coarse_match = coarse.valid && coarse.burst_id == acq_burst;

  // a rejection for an earlier burst id is stale and ignored
  assign coarse_rejected = coarse_reject && coarse_reject_id == acq_burst;

  // a coarse word that never comes must not hold the burst open
  assign coarse_late = acq_state == A_COARSE && coarse_wait == WAIT_W'(COARSE_WAIT) && !coarse_seen;

  always_ff @(posedge clk) begin
    if (acq_state != A_COARSE) begin
      coarse_wait <= WAIT_W'(1);
    end else if (coarse_wait != WAIT_W'(COARSE_WAIT)) begin
      coarse_wait <= coarse_wait + 1'b1;
    end
  end

  // correlator feeder commands
  always_ff @(posedge clk) begin
    search_end <= search_start + length_of(acq_mode.log2n) + index_t'(TAIL);
  end

  // the fine pass paces itself chunk by chunk behind copy 2
  assign corr_cmd_valid = (acq_state == A_SEARCH_WAIT && arrived(
      corr_written, search_end
  )) || acq_state == A_FINE_WAIT;
  assign corr_cmd_fine = acq_state == A_FINE_WAIT;
  assign corr_cmd_start = acq_state == A_FINE_WAIT ? first_path : search_start;
  assign corr_cmd_count = RING_COUNT_W'(length_of(acq_mode.log2n)) + RING_COUNT_W'(TAIL);
  assign corr_cmd_phase = '0;
  assign corr_cmd_freq = coarse_freq;
  assign corr_cmd_header = '{
          burst_id: acq_burst,
          bank: acq_bank,
          job_type: JOB_LTS_SEARCH,
          symbol: '0,
          log2n: acq_mode.log2n,
          two_ant: acq_mode.two_ant,
          last: 1'b0,
          poison: 1'b0,
          end_kind: END_DONE
      };

  // fine frequency from the lag-N sum
  assign fine_start = acq_state == A_FINE_RUN && corr_done && !corr_done_poison;

  ok_framer_fine #(
      .SUM_W(SUM_W)
  ) u_fine (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fine_start),
      .in_re(lag_re),
      .in_im(lag_im),
      .in_coarse(coarse_freq),
      .in_log2n(acq_mode.log2n),
      .out_valid(fine_angle_valid),
      .out_freq(fine_angle_freq),
      .out_copy_phase(fine_angle_copy)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fine_ready  <= 1'b0;
      fine_poison <= 1'b0;
    end else if (handoff) begin
      fine_ready  <= 1'b0;
      fine_poison <= 1'b0;
    end else if (acq_state == A_FINE_RUN && corr_done && corr_done_poison) begin
      fine_ready  <= 1'b1;
      fine_poison <= 1'b1;
    end else if (acq_state == A_FINE_ANGLE && fine_angle_valid) begin
      fine_ready <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (acq_state == A_FINE_ANGLE && fine_angle_valid) begin
      fine_freq <= fine_angle_freq;
      fine_copy_phase <= fine_angle_copy;
    end
  end

  assign handoff_valid = acq_state == A_HANDOFF;
  assign fine_busy = acq_state == A_FINE_WAIT || acq_state == A_FINE_RUN ||
      acq_state == A_FINE_ANGLE;

endmodule
