module ok_pilot
  import ok_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ok_cfg_if.reader cfg,
    ok_pilot_if.tracker pilots,
    ok_phase_if.source loop_update,
    ok_status_if.pilot status
);

  localparam int SLOPE_W = 20;
  localparam int ANGLE_W = 16;
  localparam int FREQ_W = BIN_IDX_W + 1;
  localparam int COUNT_W = 9;
  localparam int FREQ_SUM_W = 20;
  localparam int SQUARE_W = 2 * FREQ_W;
  localparam int SQUARE_SUM_W = 29;
  localparam int PHASE_SUM_W = 32;
  localparam int MOMENT_W = 42;
  localparam int DEN_W = 37;
  localparam int NUM_W = 51;
  localparam int RECIPROCAL_W = 26;
  localparam int A_W = 51;
  localparam int B_W = 27;
  localparam int PRODUCT_W = A_W + B_W;
  localparam int SHIFT_W = 6;
  localparam int CENTRE_W = 67;
  localparam int SLOPE_K_W = FREQ_SUM_W + RECIPROCAL_W;
  localparam int SLOPE_SHIFT = 53;
  localparam int CPE_SHIFT = 69;
  localparam int STEP_W = 6;
  localparam logic signed [PRODUCT_W-1:0] SLOPE_MAX = PRODUCT_W'((1 << (SLOPE_W - 1)) - 1);

  // steps after the last pilot, counted from its cycle in the input register
  localparam logic [STEP_W-1:0] ISSUE_SQUARE = 1;
  localparam logic [STEP_W-1:0] START_COUNT = 2;
  localparam logic [STEP_W-1:0] ISSUE_DEN = 4;
  localparam logic [STEP_W-1:0] TAKE_SQUARE = 4;
  localparam logic [STEP_W-1:0] TAKE_DEN = 7;
  localparam logic [STEP_W-1:0] START_DEN = 9;
  localparam logic [STEP_W-1:0] ISSUE_SLOPE_K = 16;
  localparam logic [STEP_W-1:0] TAKE_SLOPE_K = 19;
  localparam logic [STEP_W-1:0] ISSUE_PHASE = 21;
  localparam logic [STEP_W-1:0] ISSUE_CROSS = 22;
  localparam logic [STEP_W-1:0] ISSUE_MOMENT = 24;
  localparam logic [STEP_W-1:0] TAKE_PHASE = 24;
  localparam logic [STEP_W-1:0] TAKE_CROSS = 25;
  localparam logic [STEP_W-1:0] TAKE_MOMENT = 27;
  localparam logic [STEP_W-1:0] ISSUE_SLOPE = 28;
  localparam logic [STEP_W-1:0] TAKE_SLOPE = 31;
  localparam logic [STEP_W-1:0] ISSUE_CENTRE = 32;
  localparam logic [STEP_W-1:0] TAKE_CENTRE = 35;
  localparam logic [STEP_W-1:0] TAKE_CPE = 36;

  // pilot beat, registered at the port
  logic in_valid;
  logic in_last;
  logic in_none;
  job_header_t in_header;
  logic signed [FREQ_W-1:0] in_freq;
  eq_t in_value;
  logic in_add;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= pilots.pilot_valid;
    end
  end

  always_ff @(posedge clk) begin
    in_last   <= pilots.pilot_last;
    in_none   <= pilots.pilot_none;
    in_header <= pilots.header;
    in_freq   <= pilots.pilot_freq;
    in_value  <= pilots.pilot_value;
  end

  assign in_add = in_valid && !in_none && (in_value.re != '0 || in_value.im != '0);

  // sequence of one symbol
  logic running;
  logic [STEP_W-1:0] step;
  logic post;
  logic seen;
  logic first_beat;

  assign first_beat = in_valid && !seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      step <= '0;
      post <= 1'b0;
      seen <= 1'b0;
    end else begin
      post <= 1'b0;
      if (in_valid) begin
        seen <= 1'b1;
      end
      if (in_valid && in_last && in_none) begin
        post <= 1'b1;
      end else if (in_valid && in_last) begin
        running <= 1'b1;
        step <= STEP_W'(1);
      end else if (running) begin
        step <= step + 1'b1;
        if (step == TAKE_CPE) begin
          running <= 1'b0;
          post <= 1'b1;
        end
      end
      if (post) begin
        seen <= 1'b0;
      end
    end
  end

  // sums of the frequency indices
  localparam int SQUARE_LATENCY = 3;

  logic [COUNT_W-1:0] count;
  logic signed [FREQ_SUM_W-1:0] freq_sum;
  logic signed [FREQ_SUM_W-1:0] freq_sum_next;
  logic [SQUARE_LATENCY-1:0] square_valid;
  logic signed [SQUARE_W-1:0] square;
  logic [SQUARE_SUM_W-1:0] square_sum;
  logic [SQUARE_SUM_W-1:0] square_sum_next;

  ok_pilot_product #(
      .A_W(FREQ_W),
      .B_W(FREQ_W)
  ) u_square (
      .clk(clk),
      .a(in_freq),
      .b(in_freq),
      .product(square)
  );

  ok_segmented_adder #(
      .WIDTH(FREQ_SUM_W)
  ) u_freq_sum (
      .a(freq_sum),
      .b(FREQ_SUM_W'(in_freq)),
      .carry_in(1'b0),
      .sum(freq_sum_next)
  );

  ok_segmented_adder #(
      .WIDTH(SQUARE_SUM_W)
  ) u_square_sum (
      .a(square_sum),
      .b(SQUARE_SUM_W'(square)),
      .carry_in(1'b0),
      .sum(square_sum_next)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || post) begin
      count <= '0;
      freq_sum <= '0;
      square_valid <= '0;
      square_sum <= '0;
    end else begin
      square_valid <= {square_valid[SQUARE_LATENCY-2:0], in_add};
      if (in_add) begin
        count <= count + 1'b1;
        freq_sum <= freq_sum_next;
      end
      if (square_valid[SQUARE_LATENCY-1]) begin
        square_sum <= square_sum_next;
      end
    end
  end

  // phase sums
  logic signed [ANGLE_W-1:0] first_angle;
  logic signed [PHASE_SUM_W-1:0] phase_sum;
  logic signed [MOMENT_W-1:0] moment;
  logic doubtful;
  logic [LOG2N_W-1:0] symbol_log2n;

  always_ff @(posedge clk) begin
    if (first_beat) begin
      symbol_log2n <= in_header.log2n;
    end
  end

  ok_pilot_phase #(
      .FREQ_W(FREQ_W),
      .ANGLE_W(ANGLE_W),
      .PHASE_SUM_W(PHASE_SUM_W),
      .MOMENT_W(MOMENT_W)
  ) u_phase (
      .clk(clk),
      .rst_n(rst_n),
      .clear(post),
      .add(in_add),
      .log2n(first_beat ? in_header.log2n : symbol_log2n),
      .freq(in_freq),
      .value(in_value),
      .first_angle(first_angle),
      .phase_sum(phase_sum),
      .moment(moment),
      .doubtful(doubtful)
  );

  // normalized count and den, and their reciprocals
  logic [DEN_W-1:0] count_normal;
  logic [SHIFT_W-1:0] count_shift;
  logic [DEN_W-1:0] den;
  logic [DEN_W-1:0] den_normal;
  logic [SHIFT_W-1:0] den_shift;
  logic den_zero;
  // the fixed schedule takes each reciprocal after it is complete, and the bound checker asserts that
  /* verilator lint_off UNUSEDSIGNAL */
  logic count_busy;
  logic den_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RECIPROCAL_W-1:0] count_recip;
  logic [RECIPROCAL_W-1:0] den_recip;

  function automatic logic [SHIFT_W-1:0] leading_shift(input logic [DEN_W-1:0] value);
    leading_shift = '0;
    for (int i = 0; i < DEN_W; i++) begin
      if (value[i]) leading_shift = SHIFT_W'(DEN_W - 1 - i);
    end
  endfunction

  always_ff @(posedge clk) begin
    if (step == ISSUE_SQUARE) begin
      count_shift  <= leading_shift(DEN_W'(count));
      count_normal <= DEN_W'(count) << leading_shift(DEN_W'(count));
    end
    if (step == START_DEN - 1'b1) begin
      den_shift  <= leading_shift(den);
      den_normal <= den << leading_shift(den);
      den_zero   <= den == '0;
    end
  end

  ok_pilot_recip #(
      .VALUE_W(DEN_W),
      .RECIPROCAL_W(RECIPROCAL_W)
  ) u_count_recip (
      .clk  (clk),
      .rst_n(rst_n),
      .start(running && step == START_COUNT),
      .value(count_normal),
      .busy (count_busy),
      .recip(count_recip)
  );

  ok_pilot_recip #(
      .VALUE_W(DEN_W),
      .RECIPROCAL_W(RECIPROCAL_W)
  ) u_den_recip (
      .clk  (clk),
      .rst_n(rst_n),
      .start(running && step == START_DEN),
      .value(den_normal),
      .busy (den_busy),
      .recip(den_recip)
  );

  // one multiplier for every product of the symbol, each in its own step
  logic signed [A_W-1:0] operand_a;
  logic signed [B_W-1:0] operand_b;
  logic signed [PRODUCT_W-1:0] product;
  logic signed [DEN_W:0] square_product;
  logic signed [SLOPE_K_W-1:0] slope_k;
  logic signed [PRODUCT_W-1:0] phase_term;
  logic signed [NUM_W:0] cross_term;
  logic signed [NUM_W-1:0] num;
  logic signed [PRODUCT_W-1:0] slope_wide;
  logic signed [CENTRE_W-1:0] centre;
  logic signed [SLOPE_W-1:0] slope;
  logic signed [ANGLE_W-1:0] cpe;
  logic signed [ANGLE_W-1:0] offset;

  always_comb begin
    operand_a = '0;
    operand_b = '0;
    case (step)
      ISSUE_SQUARE: begin
        operand_a = A_W'(freq_sum);
        operand_b = B_W'(freq_sum);
      end
      ISSUE_DEN: begin
        operand_a = A_W'($signed({1'b0, square_sum}));
        operand_b = B_W'($signed({1'b0, count}));
      end
      ISSUE_SLOPE_K: begin
        operand_a = A_W'(freq_sum);
        operand_b = B_W'($signed({1'b0, count_recip}));
      end
      ISSUE_PHASE: begin
        operand_a = A_W'(phase_sum);
        operand_b = B_W'($signed({1'b0, count_recip}));
      end
      ISSUE_MOMENT: begin
        operand_a = A_W'(moment);
        operand_b = B_W'($signed({1'b0, count}));
      end
      ISSUE_CROSS: begin
        operand_a = A_W'(phase_sum);
        operand_b = B_W'(freq_sum);
      end
      ISSUE_SLOPE: begin
        operand_a = A_W'(num);
        operand_b = B_W'($signed({1'b0, den_recip}));
      end
      ISSUE_CENTRE: begin
        operand_a = A_W'(slope_k);
        operand_b = B_W'(slope);
      end
      default: begin
      end
    endcase
  end

  ok_pilot_product #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_product (
      .clk(clk),
      .a(operand_a),
      .b(operand_b),
      .product(product)
  );

  // slope = clamp((num R(den)) >> (53 - z)), cpe = a_0 + ((S 2^8 R(P) - slope K R(P)) >> (69 - z(P)))
  assign slope_wide = product >>> (SLOPE_SHIFT - int'(den_shift));
  assign offset = ANGLE_W'(centre >>> (CPE_SHIFT - int'(count_shift)));

  // den, num and the centre each take the product of their step from a held product
  logic signed [CENTRE_W-1:0] minuend;
  logic signed [CENTRE_W-1:0] difference;

  always_comb begin
    case (step)
      TAKE_DEN: minuend = CENTRE_W'(product);
      TAKE_MOMENT: minuend = CENTRE_W'(product);
      default: minuend = CENTRE_W'(phase_term <<< 8);
    endcase
  end

  ok_segmented_adder #(
      .WIDTH(CENTRE_W)
  ) u_difference (
      .a(minuend),
      .b(~(step == TAKE_DEN ? CENTRE_W'(square_product) :
           step == TAKE_MOMENT ? CENTRE_W'(cross_term) : CENTRE_W'(product))),
      .carry_in(1'b1),
      .sum(difference)
  );

  always_ff @(posedge clk) begin
    case (step)
      TAKE_SQUARE: square_product <= (DEN_W + 1)'(product);
      TAKE_DEN: den <= DEN_W'(difference);
      TAKE_SLOPE_K: slope_k <= SLOPE_K_W'(product);
      TAKE_PHASE: phase_term <= product;
      TAKE_CROSS: cross_term <= (NUM_W + 1)'(product);
      TAKE_MOMENT: num <= NUM_W'(difference);
      TAKE_CENTRE: centre <= difference;
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slope <= '0;
      cpe   <= '0;
    end else if (in_valid && in_last && in_none) begin
      slope <= '0;
      cpe   <= '0;
    end else if (running && step == TAKE_SLOPE) begin
      if (den_zero) begin
        slope <= '0;
      end else if (slope_wide > SLOPE_MAX) begin
        slope <= SLOPE_W'(SLOPE_MAX);
      end else if (slope_wide < -SLOPE_MAX) begin
        slope <= SLOPE_W'(-SLOPE_MAX);
      end else begin
        slope <= SLOPE_W'(slope_wide);
      end
    end else if (running && step == TAKE_CPE) begin
      cpe <= count == '0 ? '0 : first_angle + offset;
    end
  end

  // correction to the equalizer
  assign pilots.post_valid = post;
  assign pilots.cpe = cpe;
  assign pilots.slope = slope;

  // loop settings of the burst, taken at its first data symbol
  logic clear;
  logic freq_enable;
  logic time_enable;
  logic [3:0] freq_kp_shift;
  logic [3:0] freq_ki_shift;
  logic [3:0] time_kp_shift;
  logic [3:0] time_ki_shift;
  logic [LOG2N_W-1:0] log2n;
  logic reliable;
  burst_id_t burst_id;
  logic [NSYM_W-1:0] symbol;
  burst_id_t update_burst_id;
  logic [NSYM_W-1:0] update_symbol;

  assign clear = first_beat && in_header.symbol == '0;

  // the job type and the flags of a pilot's header carry nothing for the loops
  /* verilator lint_off UNUSEDSIGNAL */
  job_header_t unused_header;
  assign unused_header = in_header;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freq_enable <= 1'b0;
      time_enable <= 1'b0;
      freq_kp_shift <= '0;
      freq_ki_shift <= '0;
      time_kp_shift <= '0;
      time_ki_shift <= '0;
      log2n <= '0;
    end else if (clear) begin
      freq_enable <= cfg.mode[in_header.bank].freq_loop_en;
      time_enable <= cfg.mode[in_header.bank].time_loop_en;
      freq_kp_shift <= cfg.mode[in_header.bank].freq_kp_shift;
      freq_ki_shift <= cfg.mode[in_header.bank].freq_ki_shift;
      time_kp_shift <= cfg.mode[in_header.bank].time_kp_shift;
      time_ki_shift <= cfg.mode[in_header.bank].time_ki_shift;
      log2n <= in_header.log2n;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_last) begin
      burst_id <= in_header.burst_id;
      symbol   <= in_header.symbol;
    end
  end

  assign reliable = !den_zero && !doubtful && count != '0;

  // loop update to the framer
  logic signed [PHASE_W-1:0] loop_freq;

  ok_pilot_loop #(
      .ANGLE_W(ANGLE_W),
      .SLOPE_W(SLOPE_W)
  ) u_loop (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .freq_enable(freq_enable),
      .time_enable(time_enable),
      .freq_kp_shift(freq_kp_shift),
      .freq_ki_shift(freq_ki_shift),
      .time_kp_shift(time_kp_shift),
      .time_ki_shift(time_ki_shift),
      .log2n(log2n),
      .start(post),
      .reliable(reliable),
      .cpe(cpe),
      .slope(slope),
      .update_valid(loop_update.valid),
      .update_step(loop_update.freq),
      .update_slip(loop_update.slip),
      .freq(loop_freq)
  );

  always_ff @(posedge clk) begin
    if (post) begin
      update_burst_id <= burst_id;
      update_symbol   <= symbol;
    end
  end

  assign loop_update.burst_id = update_burst_id;
  assign loop_update.symbol = update_symbol;

  assign status.loop_valid = loop_update.valid;
  assign status.loop_freq = loop_freq;

endmodule
