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
    input index_t timeout_index,
    input logic coarse_reject,
    input burst_id_t coarse_reject_id,

    input index_t corr_written,
    output logic corr_cmd_valid,
    input logic corr_cmd_ready,
    output job_header_t corr_cmd_header,
    output index_t corr_cmd_start,
    output logic signed [PHASE_W-1:0] corr_cmd_freq,
    output logic pass_decide,
    output logic pass_go,
    output index_t window_first,
    output index_t window_last,
    input logic search_done,
    input logic search_poison,
    input logic corr_done,
    input logic corr_done_poison,
    input logic signed [SUM_W-1:0] lag_re,
    input logic signed [SUM_W-1:0] lag_im,

    output logic handoff_valid,
    input logic handoff,
    output handover_t handoff_burst,
    output logic rearm,
    output index_t rearm_index
);

  localparam int WAIT_W = $clog2(COARSE_WAIT + 1);

  // window offsets are below 2N
  localparam int OFFSET_W = LOG2N_MAX + 2;

  // the fine window leaves this much of the ring for copy 1 and the last sync job before it
  localparam int FINE_ROOM = RING_SPAN - 212;
  localparam int ROOM_W = 14;

  localparam int COARSE_REARM = 48;
  localparam int SEARCH_REARM = 95;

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
    A_PASS_WAIT,
    A_SEARCH,
    A_FINE_RUN,
    A_FINE_ANGLE,
    A_HANDOFF,
    A_LEAVE
  } acq_state_e;

  acq_state_e acq_state;
  burst_id_t burst;
  logic bank;
  burst_mode_t mode;
  outcome_e result;
  index_t search_start;
  index_t first_path;
  index_t peak_index;
  logic [31:0] peak_magnitude;
  logic signed [PHASE_W-1:0] coarse_freq;
  logic signed [PHASE_W-1:0] fine_freq;
  logic coarse_seen;
  logic fall_seen;
  logic search_finished;
  logic search_poisoned;
  logic result_seen;
  logic result_accept;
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
  logic fine_start;
  logic fine_angle_valid;
  logic signed [PHASE_W-1:0] fine_angle_freq;
  index_t fall_at;
  logic decided;
  outcome_e decision;

  // re-arm of a burst that ends here
  logic rearm_wait;
  logic rearm_at_once;
  logic rearm_fixed;
  index_t rearm_sample;
  logic rearm_reached;
  logic rearm_due;
  logic rearm_far;
  index_t rearm_distance;
  logic leave_at_once;
  logic leave_fixed;
  index_t leave_sample;
  logic leave;

  // a burst that ends here leaves once the hand-over queue takes its end marker
  assign leave = acq_state == A_LEAVE && handoff;

  // search decision, once the last search beat and the result are both in
  always_comb begin
    decision = OUTCOME_GO;
    if (search_poisoned) begin
      decision = OUTCOME_ABORT;
    end else if (!result_accept || path_late) begin
      decision = OUTCOME_REJECT;
    end
  end

  assign decided = acq_state == A_SEARCH && search_finished && result_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acq_state <= A_IDLE;
      coarse_seen <= 1'b0;
      fall_seen <= 1'b0;
      search_finished <= 1'b0;
      result_seen <= 1'b0;
      result <= OUTCOME_GO;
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
            result <= OUTCOME_REJECT;
            acq_state <= A_LEAVE;
          end else if (coarse_late) begin
            result <= OUTCOME_LATE;
            acq_state <= A_LEAVE;
          end else if (coarse_rejected) begin
            result <= OUTCOME_REJECT;
            acq_state <= A_LEAVE;
          end else if (fall_seen && coarse_seen) begin
            acq_state <= A_PASS_WAIT;
          end
        end
        A_PASS_WAIT: begin
          if (corr_cmd_valid && corr_cmd_ready) begin
            acq_state <= A_SEARCH;
          end
        end
        A_SEARCH: begin
          if (search_done) begin
            search_finished <= 1'b1;
          end
          if (timing.lts_valid && timing.burst_id == burst) begin
            result_seen <= 1'b1;
          end
          if (decided) begin
            result <= decision;
            acq_state <= decision == OUTCOME_GO ? A_FINE_RUN : A_LEAVE;
          end
        end
        A_FINE_RUN: begin
          if (corr_done) begin
            result <= corr_done_poison ? OUTCOME_ABORT : OUTCOME_GO;
            acq_state <= corr_done_poison ? A_LEAVE : A_FINE_ANGLE;
          end
        end
        A_FINE_ANGLE: begin
          if (fine_angle_valid) begin
            acq_state <= A_HANDOFF;
          end
        end
        A_HANDOFF: begin
          if (handoff) begin
            acq_state <= A_IDLE;
          end
        end
        A_LEAVE: begin
          if (leave) begin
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
      burst <= detect_burst;
      bank <= detect_bank;
      mode <= '{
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
    // the offset settles two cycles after the detection, and the fall can follow it at once
    if (acq_state == A_FALL && fall) begin
      fall_at <= fall_index;
    end
    if (acq_state == A_COARSE) begin
      search_start <= fall_at - index_t'(search_offset);
    end
    if ((acq_state == A_FALL || acq_state == A_COARSE) && coarse_match) begin
      coarse_freq <= coarse.freq;
    end
    if (acq_state == A_SEARCH && search_done) begin
      search_poisoned <= search_poison;
    end
    if (acq_state == A_SEARCH && timing.lts_valid && timing.burst_id == burst) begin
      result_accept <= timing.accept;
      first_path <= timing.first_path;
      peak_index <= timing.peak_index;
      peak_magnitude <= timing.peak_magnitude;
    end
  end

  // search window placement
  // The fall can come well after the short training ends, so the window starts a margin
  // before D + fall dwell, and a first path too late in it is taken as copy 2 and rejected.
  assign window_length = OFFSET_W'(length_of(mode.log2n));
  assign window_repeat = OFFSET_W'(cfg.mode[bank].repeat_len);
  assign window_guard  = OFFSET_W'(mode.guard);
  assign window_free   = window_length - window_repeat - window_guard;

  always_ff @(posedge clk) begin
    window_margin <= window_repeat < (window_free >> 2) ? window_repeat : window_free >> 2;
    search_offset <= window_repeat + OFFSET_W'(cfg.mode[bank].fall_dwell) + window_margin;
    path_limit <= (window_guard + window_repeat + window_margin + window_length) >> 1;
  end

  assign path_late = OFFSET_W'(first_path - search_start) > path_limit;

  assign coarse_match = coarse.valid && coarse.burst_id == burst;

  // a rejection for an earlier burst id is stale and ignored
  assign coarse_rejected = coarse_reject && coarse_reject_id == burst;

  // a coarse word that never comes must not hold the burst open
  assign coarse_late = acq_state == A_COARSE && coarse_wait == WAIT_W'(COARSE_WAIT) && !coarse_seen;

  always_ff @(posedge clk) begin
    if (acq_state != A_COARSE) begin
      coarse_wait <= WAIT_W'(1);
    end else if (coarse_wait != WAIT_W'(COARSE_WAIT)) begin
      coarse_wait <= coarse_wait + 1'b1;
    end
  end

  // fine window: W = N, or at 2,048 points what the ring leaves for copy 1
  logic [ROOM_W-1:0] window_size;
  logic [ROOM_W-1:0] copy_reads;
  logic signed [ROOM_W:0] room;
  logic [ROOM_W-1:0] fine_length;

  always_ff @(posedge clk) begin
    window_size <= ROOM_W'(length_of(mode.log2n));
    copy_reads <= mode.two_ant ? window_size << 1 : window_size;
    room <= (ROOM_W + 1)'(FINE_ROOM) - (ROOM_W + 1)'((copy_reads + ROOM_W'(64)) >> 2) -
        (ROOM_W + 1)'(window_size) - (ROOM_W + 1)'(mode.backoff);
    fine_length <= room >= $signed(
        {1'b0, window_size}
    ) ? window_size : ROOM_W'(room) & ~ROOM_W'(31);
  end

  // acquisition pass on the correlator feeder
  assign corr_cmd_valid = acq_state == A_PASS_WAIT;
  assign corr_cmd_start = search_start;
  assign corr_cmd_freq = coarse_freq;
  assign corr_cmd_header = '{
          burst_id: burst,
          bank: bank,
          job_type: JOB_LTS_SEARCH,
          symbol: '0,
          log2n: mode.log2n,
          two_ant: mode.two_ant,
          last: 1'b0,
          poison: 1'b0,
          end_kind: END_DONE
      };

  assign pass_decide = decided;
  assign pass_go = decision == OUTCOME_GO;

  // fine window ends from S1, with the size terms summed while the search runs
  localparam int SUM_SEGMENT_W = 8;

  index_t first_reach;
  index_t last_reach;

  always_ff @(posedge clk) begin
    first_reach <= index_t'(window_size) - 1'b1;
    last_reach  <= index_t'(window_size) + index_t'(fine_length) - 1'b1;
  end

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_window_first (
      .a(first_path),
      .b(first_reach),
      .carry_in(1'b0),
      .sum(window_first)
  );

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_window_last (
      .a(first_path),
      .b(last_reach),
      .carry_in(1'b0),
      .sum(window_last)
  );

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
      .in_log2n(mode.log2n),
      .out_valid(fine_angle_valid),
      .out_freq(fine_angle_freq)
  );

  always_ff @(posedge clk) begin
    if (acq_state == A_FINE_ANGLE && fine_angle_valid) begin
      fine_freq <= fine_angle_freq;
    end
  end

  // re-arm sample X of a burst that ends here; a timeout re-arms at once from the sample after it
  logic timed_out;
  logic rejected_after_fall;

  assign timed_out = timeout && acq_state == A_FALL;
  assign rejected_after_fall = coarse_rejected && (fall_seen || fall) && !coarse_late;

  always_ff @(posedge clk) begin
    if (acq_state == A_SEARCH && decided) begin
      leave_at_once <= 1'b0;
      leave_fixed   <= 1'b1;
      leave_sample  <= search_start + index_t'(window_size) + index_t'(SEARCH_REARM);
    end else if (acq_state == A_FALL || acq_state == A_COARSE) begin
      leave_at_once <= !rejected_after_fall;
      leave_fixed <= timed_out || rejected_after_fall;
      leave_sample  <= timed_out ? timeout_index + 1'b1
          : (fall_seen ? fall_at : fall_index) + index_t'(COARSE_REARM);
    end else if (acq_state == A_FINE_RUN) begin
      leave_at_once <= 1'b1;
      leave_fixed   <= 1'b0;
    end
  end

  // Arrival of X - 1 is kept once seen, from the decision on, so that a burst held past half
  // the index range still re-arms, and such a burst names a resume index from the ring instead.
  assign rearm_distance = corr_written - (rearm_sample + index_t'(REARM_LEAD));
  assign rearm_far = rearm_reached && rearm_distance[INDEX_W-1] != rearm_distance[INDEX_W-2];
  assign rearm_due = rearm_wait && (rearm_at_once || rearm_reached || arrived(
      corr_written, rearm_sample
  ));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rearm_reached <= 1'b0;
    end else if (acq_state != A_LEAVE && !rearm_wait) begin
      rearm_reached <= 1'b0;
    end else if (arrived(corr_written, rearm_wait ? rearm_sample : leave_sample)) begin
      rearm_reached <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rearm_wait <= 1'b0;
      rearm <= 1'b0;
    end else begin
      if (leave) begin
        rearm_wait <= 1'b1;
      end else if (rearm_due) begin
        rearm_wait <= 1'b0;
      end
      rearm <= rearm_due;
    end
  end

  always_ff @(posedge clk) begin
    if (rearm_due) begin
      rearm_index <= rearm_fixed && !rearm_far ? rearm_sample + index_t'(REARM_LEAD)
          : corr_written + index_t'(REARM_LEAD);
    end
  end

  always_ff @(posedge clk) begin
    if (leave) begin
      rearm_at_once <= leave_at_once;
      rearm_fixed   <= leave_fixed;
      rearm_sample  <= leave_sample;
    end
  end

  // hand-over of an accepted burst, or of the end marker of one that ends here
  assign handoff_valid = acq_state == A_HANDOFF || acq_state == A_LEAVE;

  assign handoff_burst = '{
          outcome: acq_state == A_HANDOFF ? OUTCOME_GO : result,
          burst: burst,
          bank: bank,
          mode: mode,
          search_start: search_start,
          first_path: first_path,
          peak_index: peak_index,
          peak_magnitude: peak_magnitude,
          coarse_freq: coarse_freq,
          fine_freq: fine_freq
      };

endmodule
