module ok_cfo_coarse
  import ok_pkg::*;
  import ok_fp16_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          ok_cfg_if.reader    cfg,
          ok_acq_if.coarse    acq,
          ok_phase_if.source  coarse,
          ok_status_if.coarse status
);

  localparam int TERMS_MAX = 64;
  localparam int TERMS_W = $clog2(TERMS_MAX + 1);
  localparam int PENDING_DEPTH = TERMS_MAX;
  localparam int PENDING_COUNT_W = $clog2(PENDING_DEPTH + 1);
  localparam int TERM_INDEX_W = $clog2(TERMS_MAX);
  localparam int DWELL_W = 10;
  localparam int RELEASE_W = REPEAT_W + 2;
  localparam int MAGNITUDE_W = CORR_W + 1;
  localparam int LEAD_W = $clog2(MAGNITUDE_W);
  localparam int GROUP_W = 6;
  localparam int GROUPS = (MAGNITUDE_W + GROUP_W - 1) / GROUP_W;
  localparam int GROUP_LEAD_W = $clog2(GROUP_W);
  localparam int NORM_LEAD = 6;
  localparam int EXP_W = 8;
  localparam int FP16_EXP_W = 5;
  localparam int FP16_FRAC_W = 10;
  localparam int ALIGN_W = 20;
  localparam int ALIGN_GUARD = ALIGN_W - FP16_FRAC_W - 2;
  localparam int ANGLE_W = 18;
  localparam int CORDIC_ITERATIONS = 18;
  localparam int PRODUCT_W = ANGLE_W + RECIP_W + 1;
  localparam int FREQ_SHIFT = ANGLE_W + 24 - PHASE_W;
  localparam logic signed [PRODUCT_W-1:0] FREQ_HALF = PRODUCT_W'(1) <<< (FREQ_SHIFT - 1);
  localparam int STEP_W = $clog2(RECIP_W);
  localparam int SEGMENT_W = 11;
  localparam int SEGMENTS = PRODUCT_W / SEGMENT_W;
  localparam int SEGMENT_COUNT_W = $clog2(SEGMENTS);
  // the last term reaches the accumulator this many cycles after the fall
  localparam int DRAIN = 6 + FP16_FROM_FIXED_LATENCY + FP16_ADD_LATENCY;
  localparam int CONVERT_DELAY = FP16_FROM_FIXED_LATENCY;
  localparam int SUM_DELAY = FP16_ADD_LATENCY;

  typedef enum logic [1:0] {
    IDLE,
    COLLECT,
    DRAINING
  } state_e;

  state_e state;
  logic [REPEAT_W-1:0] repeat_len;
  logic [RECIP_W-1:0] recip;
  burst_id_t burst_id;
  logic [REPEAT_W-1:0] countdown;
  logic [TERMS_W-1:0] terms;
  logic [DRAIN-1:0] drain;
  logic due;
  logic take;
  logic finish;
  logic [RELEASE_W-1:0] release_countdown;
  logic [RELEASE_W-1:0] release_start;
  logic [DWELL_W-1:0] fall_dwell;
  logic release_due;
  logic pop;
  logic push;
  logic flush;
  logic pending_ready;
  logic pending_valid;
  logic [2*FP16_W-1:0] pending_head;
  logic [PENDING_COUNT_W-1:0] pending_count;
  logic check_due;
  logic [TERMS_W-1:0] check_count;
  logic [TERMS_MAX-1:0] check;
  logic [TERM_INDEX_W-1:0] release_index;
  logic keep;
  logic kept_any;

  corr_t term;
  logic term_valid;
  logic term_first;
  logic [MAGNITUDE_W-1:0] magnitude_re;
  logic [MAGNITUDE_W-1:0] magnitude_im;
  logic either_valid;
  logic [GROUPS*GROUP_W-1:0] either;
  corr_t either_term;
  logic either_first;
  logic [GROUPS-1:0] group_any;
  logic [GROUPS-1:0][GROUP_LEAD_W-1:0] group_lead;
  logic grouped_valid;
  corr_t grouped;
  logic grouped_first;
  logic [GROUPS-1:0] grouped_any;
  logic [GROUPS-1:0][GROUP_LEAD_W-1:0] grouped_lead;
  logic [LEAD_W-1:0] lead;
  logic signed [EXP_W-1:0] first_exponent;
  logic signed [EXP_W-1:0] scale_exponent;
  logic scaled_valid;
  corr_t scaled;
  logic signed [EXP_W-1:0] scaled_exponent;
  logic [FP16_W-1:0] term_re;
  logic [FP16_W-1:0] term_im;
  logic [FP16_W-1:0] half_re;
  logic [FP16_W-1:0] half_im;
  logic [CONVERT_DELAY-1:0] convert_delay;
  logic pending_done;
  logic half_valid;
  logic [SUM_DELAY-1:0] sum_delay;
  logic [FP16_W-1:0] sum_re;
  logic [FP16_W-1:0] sum_im;
  logic [FP16_W-1:0] acc_re;
  logic [FP16_W-1:0] acc_im;

  logic [FP16_EXP_W-1:0] exponent_re;
  logic [FP16_EXP_W-1:0] exponent_im;
  logic [FP16_EXP_W-1:0] top_exponent;
  logic shift_valid;
  logic [ALIGN_W-1:0] shift_re;
  logic [ALIGN_W-1:0] shift_im;
  logic shift_negative_re;
  logic shift_negative_im;
  logic align_valid;
  logic signed [ALIGN_W-1:0] align_re;
  logic signed [ALIGN_W-1:0] align_im;
  burst_id_t align_id;
  logic [RECIP_W-1:0] align_recip;
  logic align_reject;
  logic angle_valid;
  logic signed [ANGLE_W-1:0] angle;
  logic multiplying;
  logic adding;
  logic [STEP_W-1:0] step;
  logic [SEGMENT_COUNT_W-1:0] segment;
  logic [PRODUCT_W-1:0] multiplicand;
  logic [RECIP_W-1:0] multiplier;
  logic [PRODUCT_W-1:0] addend;
  logic [PRODUCT_W-1:0] partial_sum;
  logic [PRODUCT_W-1:0] partial_carry;
  logic segment_carry;
  logic segment_carry_next;
  logic [SEGMENT_W-1:0] segment_sum;
  logic product_valid;
  logic [PRODUCT_W-1:0] product;
  burst_id_t product_id;
  logic product_reject;

  // one term every D samples from detection to fall
  assign finish = state == COLLECT && acq.corr_valid && acq.fall;
  assign due = acq.detect || (state == COLLECT && countdown == '0 && !acq.fall);
  assign take = acq.corr_valid && due && (acq.detect || terms != TERMS_W'(TERMS_MAX));

  // term k is safe at age kD + F + D, and is dropped if the fall comes earlier
  assign fall_dwell = cfg.mode[acq.bank].fall_dwell == '0 ? DWELL_W'(1)
      : cfg.mode[acq.bank].fall_dwell;
  assign release_start = RELEASE_W'(fall_dwell) + RELEASE_W'(cfg.mode[acq.bank].repeat_len) - 1'b1;
  assign release_due = state == COLLECT && acq.corr_valid && !acq.detect && release_countdown == '0;
  assign pop = release_due && pending_valid;
  assign push = pending_done && state == COLLECT;

  // term k is kept only if the plateau test passed D samples after it, which is also where
  // term k + 1 is taken
  assign check_due = state == COLLECT && acq.corr_valid && !acq.detect && countdown == '0
      && check_count != TERMS_W'(TERMS_MAX);
  assign keep = pop && check[release_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_count <= '0;
      release_index <= '0;
      kept_any <= 1'b0;
    end else if (acq.detect) begin
      check_count <= '0;
      release_index <= '0;
      kept_any <= 1'b0;
    end else begin
      if (check_due) begin
        check_count <= check_count + 1'b1;
      end
      if (pop) begin
        release_index <= release_index + 1'b1;
      end
      if (keep) begin
        kept_any <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (check_due) begin
      check[TERM_INDEX_W'(check_count)] <= acq.corr_pass;
    end
  end
  assign flush = acq.detect || (state == COLLECT && (acq.timeout || acq.rearm || finish));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      terms <= '0;
      drain <= '0;
    end else begin
      drain <= {drain[DRAIN-2:0], finish};
      if (acq.detect) begin
        state <= COLLECT;
        terms <= TERMS_W'(1);
      end else if (state == COLLECT && (acq.timeout || acq.rearm)) begin
        state <= IDLE;
      end else if (finish) begin
        state <= DRAINING;
      end else if (state == DRAINING && drain[DRAIN-1]) begin
        state <= IDLE;
      end else if (take) begin
        terms <= terms + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (acq.detect) begin
      repeat_len <= cfg.mode[acq.bank].repeat_len;
      recip <= cfg.mode[acq.bank].repeat_recip;
      burst_id <= acq.burst_id;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      countdown <= '0;
      release_countdown <= '0;
    end else if (acq.detect) begin
      countdown <= cfg.mode[acq.bank].repeat_len - 1'b1;
      release_countdown <= release_start;
    end else if (acq.corr_valid) begin
      countdown <= countdown == '0 ? repeat_len - 1'b1 : countdown - 1'b1;
      release_countdown <= release_countdown == '0 ? RELEASE_W'(repeat_len) - 1'b1
          : release_countdown - 1'b1;
    end
  end

  // block exponent from the first term
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      term_valid <= 1'b0;
    end else begin
      term_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      term <= acq.corr;
      term_first <= acq.detect;
    end
  end

  // the leading one of the larger part is the leading one of the OR of both magnitudes,
  // found within groups and then across them
  assign magnitude_re = MAGNITUDE_W'(term.re) ^ ({MAGNITUDE_W{term.re[CORR_W-1]}}
      & MAGNITUDE_W'(below_any(
      PREFIX_W'(term.re)
  )));
  assign magnitude_im = MAGNITUDE_W'(term.im) ^ ({MAGNITUDE_W{term.im[CORR_W-1]}}
      & MAGNITUDE_W'(below_any(
      PREFIX_W'(term.im)
  )));
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      either_valid <= 1'b0;
    end else begin
      either_valid <= term_valid && !acq.detect;
    end
  end

  always_ff @(posedge clk) begin
    if (term_valid) begin
      either <= (GROUPS * GROUP_W)'(magnitude_re | magnitude_im);
      either_term <= term;
      either_first <= term_first;
    end
  end

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group]  = either[group*GROUP_W+:GROUP_W] != '0;
      group_lead[group] = '0;
      for (int bit_index = 0; bit_index < GROUP_W; bit_index++) begin
        if (either[group*GROUP_W+bit_index]) begin
          group_lead[group] = GROUP_LEAD_W'(bit_index);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grouped_valid <= 1'b0;
    end else begin
      grouped_valid <= either_valid && !acq.detect;
    end
  end

  always_ff @(posedge clk) begin
    if (either_valid) begin
      grouped <= either_term;
      grouped_first <= either_first;
      grouped_any <= group_any;
      grouped_lead <= group_lead;
    end
  end

  always_comb begin
    lead = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (grouped_any[group]) begin
        lead = LEAD_W'(group * GROUP_W) + LEAD_W'(grouped_lead[group]);
      end
    end
  end

  assign first_exponent = grouped_any == '0 ? '0 : EXP_W'(NORM_LEAD) - EXP_W'(lead);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scaled_valid <= 1'b0;
    end else begin
      scaled_valid <= grouped_valid && !acq.detect;
    end
  end

  always_ff @(posedge clk) begin
    if (grouped_valid) begin
      scaled <= grouped;
      scaled_exponent <= grouped_first ? first_exponent : scale_exponent;
      if (grouped_first) begin
        scale_exponent <= first_exponent;
      end
    end
  end

  // conversions and sums take a few cycles each, far less than the D samples between terms
  ok_fp16_from_fixed_pipe #(
      .IN_W(CORR_W)
  ) u_term_re (
      .clk(clk),
      .en(1'b1),
      .value(scaled.re),
      .exponent(scaled_exponent),
      .y(term_re)
  );

  ok_fp16_from_fixed_pipe #(
      .IN_W(CORR_W)
  ) u_term_im (
      .clk(clk),
      .en(1'b1),
      .value(scaled.im),
      .exponent(scaled_exponent),
      .y(term_im)
  );

  // a detection drops the terms of the old burst still in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      convert_delay <= '0;
      half_valid <= 1'b0;
      sum_delay <= '0;
    end else if (acq.detect) begin
      convert_delay <= '0;
      half_valid <= 1'b0;
      sum_delay <= '0;
    end else begin
      convert_delay <= {convert_delay[CONVERT_DELAY-2:0], scaled_valid};
      half_valid <= keep;
      sum_delay <= {sum_delay[SUM_DELAY-2:0], half_valid};
    end
  end

  assign pending_done = convert_delay[CONVERT_DELAY-1];

  // every term waits until it is safe
  ok_fifo #(
      .WIDTH(2 * FP16_W),
      .DEPTH(PENDING_DEPTH)
  ) u_pending (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(push),
      .in_ready(pending_ready),
      .in_data({term_re, term_im}),
      .out_valid(pending_valid),
      .out_ready(release_due),
      .out_data(pending_head),
      .count(pending_count)
  );

  // room and fill level are read by the checker only
  logic unused_pending;
  assign unused_pending = ^{pending_ready, pending_count};

  always_ff @(posedge clk) begin
    if (pop) begin
      {half_re, half_im} <= pending_head;
    end
  end

  // binary16 accumulation, restarted at the detection
  ok_fp16_add_pipe u_sum_re (
      .clk(clk),
      .en (1'b1),
      .a  (acc_re),
      .b  (half_re),
      .y  (sum_re)
  );

  ok_fp16_add_pipe u_sum_im (
      .clk(clk),
      .en (1'b1),
      .a  (acc_im),
      .b  (half_im),
      .y  (sum_im)
  );

  always_ff @(posedge clk) begin
    if (acq.detect) begin
      acc_re <= '0;
      acc_im <= '0;
    end else if (sum_delay[SUM_DELAY-1]) begin
      acc_re <= sum_re;
      acc_im <= sum_im;
    end
  end

  // both parts to one fixed-point scale for the CORDIC, the magnitude shifted first and the
  // sign applied a cycle later
  function automatic logic [ALIGN_W-1:0] shifted(logic [FP16_W-2:0] value,
                                                 logic [FP16_EXP_W-1:0] top);
    logic [FP16_EXP_W-1:0] exponent;
    logic [ALIGN_W-1:0] significand;
    exponent = value[FP16_W-2-:FP16_EXP_W] == '0 ? FP16_EXP_W'(1) : value[FP16_W-2-:FP16_EXP_W];
    significand = ALIGN_W'({value[FP16_W-2-:FP16_EXP_W] != '0, value[FP16_FRAC_W-1:0]})
        << ALIGN_GUARD;
    return significand >> (top - exponent);
  endfunction

  function automatic logic signed [ALIGN_W-1:0] signed_part(logic [ALIGN_W-1:0] magnitude,
                                                            logic negative);
    return magnitude ^ ({ALIGN_W{negative}} & ALIGN_W'(below_any(PREFIX_W'(magnitude))));
  endfunction

  function automatic logic [FP16_EXP_W-1:0] biased(logic [FP16_EXP_W-1:0] field);
    return field == '0 ? FP16_EXP_W'(1) : field;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shift_valid <= 1'b0;
      align_valid <= 1'b0;
    end else begin
      shift_valid <= state == DRAINING && drain[DRAIN-1];
      align_valid <= shift_valid;
    end
  end

  assign exponent_re  = biased(acc_re[FP16_W-2-:FP16_EXP_W]);
  assign exponent_im  = biased(acc_im[FP16_W-2-:FP16_EXP_W]);
  assign top_exponent = exponent_re > exponent_im ? exponent_re : exponent_im;

  always_ff @(posedge clk) begin
    shift_re <= shifted(acc_re[FP16_W-2:0], top_exponent);
    shift_im <= shifted(acc_im[FP16_W-2:0], top_exponent);
    shift_negative_re <= acc_re[FP16_W-1];
    shift_negative_im <= acc_im[FP16_W-1];
    align_re <= signed_part(shift_re, shift_negative_re);
    align_im <= signed_part(shift_im, shift_negative_im);
  end

  // held for the CORDIC run, as one estimate is in flight at a time
  always_ff @(posedge clk) begin
    if (state == DRAINING && drain[DRAIN-1]) begin
      align_id <= burst_id;
      align_recip <= recip;
      align_reject <= !kept_any;
    end
  end

  // only the angle is used
  /* verilator lint_off PINCONNECTEMPTY */
  ok_cordic #(
      .IN_W(ALIGN_W),
      .ANGLE_W(ANGLE_W),
      .ITERATIONS(CORDIC_ITERATIONS)
  ) u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .in_valid(align_valid),
      .x(align_re),
      .y(align_im),
      .out_valid(angle_valid),
      .angle(angle),
      .mag()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // angle times 1/D into the frequency word, one multiplier bit a cycle into a carry-save pair
  // that starts from the rounding constant, then the pair added in segments from the bottom
  assign addend = multiplier[0] ? multiplicand : '0;
  assign {segment_carry_next, segment_sum} = (SEGMENT_W + 1)'(partial_sum[SEGMENT_W-1:0])
      + (SEGMENT_W + 1)'(partial_carry[SEGMENT_W-1:0]) + (SEGMENT_W + 1)'(segment_carry);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      multiplying <= 1'b0;
      adding <= 1'b0;
      step <= '0;
      segment <= '0;
      product_valid <= 1'b0;
    end else begin
      product_valid <= adding && segment == SEGMENT_COUNT_W'(SEGMENTS - 1);
      if (angle_valid) begin
        multiplying <= 1'b1;
        adding <= 1'b0;
        step <= '0;
      end else if (multiplying && step == STEP_W'(RECIP_W - 1)) begin
        multiplying <= 1'b0;
        adding <= 1'b1;
        segment <= '0;
      end else if (multiplying) begin
        step <= step + 1'b1;
      end else if (adding && segment == SEGMENT_COUNT_W'(SEGMENTS - 1)) begin
        adding <= 1'b0;
      end else if (adding) begin
        segment <= segment + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (angle_valid) begin
      multiplicand <= PRODUCT_W'(angle);
      multiplier <= align_recip;
      partial_sum <= FREQ_HALF;
      partial_carry <= '0;
      segment_carry <= 1'b0;
      product_id <= align_id;
      product_reject <= align_reject;
    end else if (multiplying) begin
      multiplicand <= multiplicand << 1;
      multiplier <= multiplier >> 1;
      partial_sum <= partial_sum ^ partial_carry ^ addend;
      partial_carry <= ((partial_sum & partial_carry) | (partial_sum & addend)
          | (partial_carry & addend)) << 1;
    end else if (adding) begin
      partial_sum <= partial_sum >> SEGMENT_W;
      partial_carry <= partial_carry >> SEGMENT_W;
      segment_carry <= segment_carry_next;
      product <= {segment_sum, product[PRODUCT_W-1:SEGMENT_W]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coarse.valid <= 1'b0;
      acq.coarse_reject <= 1'b0;
    end else begin
      coarse.valid <= product_valid && !product_reject;
      acq.coarse_reject <= product_valid && product_reject;
    end
  end

  // a burst with no kept term has no estimate, and the word is left as it was
  always_ff @(posedge clk) begin
    if (product_valid && !product_reject) begin
      coarse.freq <= PHASE_W'(product >> FREQ_SHIFT);
      coarse.burst_id <= product_id;
    end
    if (product_valid) begin
      acq.coarse_reject_id <= product_id;
    end
  end

  assign coarse.symbol = '0;
  assign coarse.slip = '0;
  assign status.coarse_valid = coarse.valid;
  assign status.coarse_freq = coarse.freq;

endmodule
