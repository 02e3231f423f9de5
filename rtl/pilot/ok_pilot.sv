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
  localparam int SUM_W = 25;
  localparam int BANDS = 8;
  localparam int BAND_W = $clog2(BANDS);
  localparam int PRODUCT_W = 21;
  localparam int CROSS_W = 30;
  localparam int CORDIC_W = 30;
  localparam int FREQ_SUM_W = 20;
  localparam int COUNT_W = 9;
  localparam int CMUL_LATENCY = 3;
  localparam int NUM_W = 40;
  localparam int QUOTIENT_BITS = 2;
  localparam int DEN_W = 18;
  localparam int CORDIC_ITERATIONS = 16;
  localparam int GAIN_FRAC = 24;
  localparam int GAIN_SHIFT = 16;
  localparam int GAIN_PRODUCT_W = ANGLE_W + NUM_W;
  localparam logic signed [GAIN_PRODUCT_W-1:0] SLOPE_MAX = GAIN_PRODUCT_W'((1 << (SLOPE_W - 1)) - 1);
  localparam logic signed [GAIN_PRODUCT_W-1:0] GAIN_ROUND = GAIN_PRODUCT_W'((1 << GAIN_SHIFT) - 1);

  typedef logic signed [BIN_IDX_W:0] freq_t;

  typedef enum logic [2:0] {
    COLLECT,
    DRAIN,
    ANGLES,
    SLOPE,
    SCALE,
    TURN,
    PHASE,
    POST
  } state_e;

  state_e state;
  logic [CMUL_LATENCY:0] drain;
  logic beat;
  logic first_beat;
  logic has_previous;
  eq_t previous;

  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;
  logic signed [CROSS_W-1:0] cross_re;
  logic signed [CROSS_W-1:0] cross_im;
  logic signed [FREQ_SUM_W-1:0] offset_sum;
  logic signed [2*SLOPE_W-1:0] moment;
  logic [COUNT_W-1:0] count;
  freq_t first_freq;
  freq_t last_freq;
  burst_id_t burst_id;
  logic [NSYM_W-1:0] symbol;
  logic [LOG2N_W-1:0] symbol_log2n;
  logic signed [SLOPE_W-1:0] slope;
  logic signed [ANGLE_W-1:0] cpe;
  burst_id_t update_burst_id;
  logic [NSYM_W-1:0] update_symbol;

  assign beat = pilots.pilot_valid && !pilots.pilot_none;
  assign first_beat = pilots.pilot_valid && !has_previous;

  // products of neighbouring pilots, v(p) conj(v(p-1))
  logic [CMUL_LATENCY-1:0] product_valid;
  logic signed [PRODUCT_W-1:0] product_re;
  logic signed [PRODUCT_W-1:0] product_im;

  ok_cmul #(
      .A_W(EQ_W),
      .B_W(EQ_W),
      .OUT_W(PRODUCT_W),
      .SHIFT(EQ_FRAC),
      .CONJ_B(1'b1)
  ) u_neighbour (
      .clk (clk),
      .en  (1'b1),
      .a_re(pilots.pilot_value.re),
      .a_im(pilots.pilot_value.im),
      .b_re(previous.re),
      .b_im(previous.im),
      .p_re(product_re),
      .p_im(product_im)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= '0;
    end else begin
      product_valid <= {product_valid[CMUL_LATENCY-2:0], beat && has_previous};
    end
  end

  // band of the pilot, the top bits of k + N/2, and its offset from the band centre
  logic [BIN_IDX_W-1:0] pilot_bin;
  logic [BIN_IDX_W-1:0] band_shift;
  logic [BAND_W-1:0] pilot_band;
  logic [BIN_IDX_W-1:0] band_low_mask;
  logic signed [BIN_IDX_W:0] pilot_offset;

  assign pilot_bin = BIN_IDX_W'(pilots.pilot_freq) + (BIN_IDX_W'(1) << (pilots.header.log2n - 1'b1));
  assign band_shift = BIN_IDX_W'(pilots.header.log2n - LOG2N_W'(BAND_W));
  assign pilot_band = BAND_W'(pilot_bin >> band_shift);
  assign band_low_mask = (BIN_IDX_W'(1) << band_shift) - 1'b1;
  assign pilot_offset = (BIN_IDX_W + 1)'(pilot_bin & band_low_mask)
      - (BIN_IDX_W + 1)'(BIN_IDX_W'(1) << (band_shift - 1'b1));

  // sums over the symbol's pilots
  always_ff @(posedge clk) begin
    if (!rst_n || state == POST) begin
      has_previous <= 1'b0;
      sum_re <= '0;
      sum_im <= '0;
      cross_re <= '0;
      cross_im <= '0;
      offset_sum <= '0;
      count <= '0;
    end else begin
      if (beat) begin
        has_previous <= 1'b1;
        sum_re <= sum_re + SUM_W'(pilots.pilot_value.re);
        sum_im <= sum_im + SUM_W'(pilots.pilot_value.im);
        offset_sum <= offset_sum + FREQ_SUM_W'(pilot_offset);
        count <= count + 1'b1;
      end
      if (product_valid[CMUL_LATENCY-1]) begin
        cross_re <= cross_re + CROSS_W'(product_re);
        cross_im <= cross_im + CROSS_W'(product_im);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      previous  <= pilots.pilot_value;
      last_freq <= pilots.pilot_freq;
      if (!has_previous) begin
        first_freq <= pilots.pilot_freq;
      end
    end
    if (pilots.pilot_valid && pilots.pilot_last) begin
      burst_id <= pilots.header.burst_id;
      symbol <= pilots.header.symbol;
      symbol_log2n <= pilots.header.log2n;
    end
  end

  // band sums, turned to k = 0 by the slope once it is known
  logic turn_start;
  logic turn_done;
  logic signed [CORDIC_W-1:0] turned_re;
  logic signed [CORDIC_W-1:0] turned_im;

  assign turn_start = state == SCALE;

  ok_pilot_bands #(
      .BANDS(BANDS),
      .SUM_W(SUM_W),
      .TURNED_W(CORDIC_W),
      .SLOPE_W(SLOPE_W)
  ) u_bands (
      .clk(clk),
      .rst_n(rst_n),
      .clear(state == POST),
      .add(beat),
      .band(pilot_band),
      .value(pilots.pilot_value),
      .start(turn_start),
      .slope(slope),
      .log2n(symbol_log2n),
      .done(turn_done),
      .turned_re(turned_re),
      .turned_im(turned_im)
  );

  // angles of the pilot sum, the neighbour sum and the turned sum
  logic cordic_in_valid;
  logic signed [CORDIC_W-1:0] cordic_x;
  logic signed [CORDIC_W-1:0] cordic_y;
  logic cordic_out_valid;
  logic signed [ANGLE_W-1:0] cordic_angle;
  // the angles alone are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CORDIC_W:0] cordic_mag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic feed_sum;
  logic feed_cross;
  logic feed_turned;
  logic have_sum_angle;
  logic signed [ANGLE_W-1:0] sum_angle;

  assign feed_sum = state == DRAIN && drain == (CMUL_LATENCY + 1)'(CMUL_LATENCY);
  assign feed_cross = state == DRAIN && drain == '0;
  assign feed_turned = state == TURN && turn_done;
  assign cordic_in_valid = feed_sum || feed_cross || feed_turned;

  always_comb begin
    if (feed_sum) begin
      cordic_x = CORDIC_W'(sum_re);
      cordic_y = CORDIC_W'(sum_im);
    end else if (feed_cross) begin
      cordic_x = CORDIC_W'(cross_re);
      cordic_y = CORDIC_W'(cross_im);
    end else begin
      cordic_x = turned_re;
      cordic_y = turned_im;
    end
  end

  ok_cordic #(
      .IN_W(CORDIC_W),
      .ANGLE_W(ANGLE_W),
      .ITERATIONS(CORDIC_ITERATIONS)
  ) u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .in_valid(cordic_in_valid),
      .x(cordic_x),
      .y(cordic_y),
      .out_valid(cordic_out_valid),
      .angle(cordic_angle),
      .mag(cordic_mag)
  );

  // gain = trunc((P - 1) 2^24 / D), slope = trunc(a_C gain / 2^16), cpe = a_T - trunc(slope U / (2^8 P))
  logic divide_start;
  logic divide_narrow;
  logic signed [NUM_W-1:0] dividend;
  logic signed [DEN_W-1:0] divisor;
  // the quotient is always ready when it is used, and the bound checker asserts that
  /* verilator lint_off UNUSEDSIGNAL */
  logic divide_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [NUM_W-1:0] quotient;
  freq_t span;
  logic sloped;
  logic signed [GAIN_PRODUCT_W-1:0] gain_product;
  logic signed [GAIN_PRODUCT_W-1:0] slope_wide;

  assign span = last_freq - first_freq;
  assign sloped = count >= COUNT_W'(2) && span != '0;
  assign slope_wide = (gain_product + (gain_product < 0 ? GAIN_ROUND : GAIN_PRODUCT_W'(0))) >>> GAIN_SHIFT;
  assign moment = slope * offset_sum;

  ok_pilot_divide #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W),
      .BITS (QUOTIENT_BITS)
  ) u_divide (
      .clk(clk),
      .rst_n(rst_n),
      .start(divide_start),
      .narrow(divide_narrow),
      .dividend(dividend),
      .divisor(divisor),
      .busy(divide_busy),
      .quotient(quotient)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= COLLECT;
      drain <= '0;
      have_sum_angle <= 1'b0;
      divide_start <= 1'b0;
      slope <= '0;
      cpe <= '0;
    end else begin
      divide_start <= 1'b0;
      case (state)
        COLLECT: begin
          if (pilots.pilot_valid && pilots.pilot_last) begin
            if (pilots.pilot_none) begin
              slope <= '0;
              cpe   <= '0;
              state <= POST;
            end else begin
              drain <= (CMUL_LATENCY + 1)'(CMUL_LATENCY);
              state <= DRAIN;
            end
          end
        end
        // the slope gain depends on P and D alone, so it is divided out while the angles are taken
        DRAIN: begin
          drain <= drain - 1'b1;
          have_sum_angle <= 1'b0;
          if (drain == (CMUL_LATENCY + 1)'(CMUL_LATENCY) && sloped) begin
            dividend <= NUM_W'(count - 1'b1) <<< GAIN_FRAC;
            divisor <= DEN_W'(span);
            divide_narrow <= 1'b1;
            divide_start <= 1'b1;
          end
          if (drain == '0) begin
            state <= ANGLES;
          end
        end
        ANGLES: begin
          if (cordic_out_valid) begin
            have_sum_angle <= 1'b1;
            if (!have_sum_angle) begin
              sum_angle <= cordic_angle;
            end else if (sloped) begin
              gain_product <= GAIN_PRODUCT_W'(cordic_angle) * GAIN_PRODUCT_W'(quotient);
              state <= SLOPE;
            end else begin
              slope <= '0;
              cpe   <= sum_angle;
              state <= POST;
            end
          end
        end
        SLOPE: begin
          if (slope_wide > SLOPE_MAX) begin
            slope <= SLOPE_W'(SLOPE_MAX);
          end else if (slope_wide < -SLOPE_MAX) begin
            slope <= SLOPE_W'(-SLOPE_MAX);
          end else begin
            slope <= SLOPE_W'(slope_wide);
          end
          state <= SCALE;
        end
        // the moment division ends before the angle of the turned sum
        SCALE: begin
          dividend <= NUM_W'(moment);
          divisor <= DEN_W'({count, 8'b0});
          divide_narrow <= 1'b0;
          divide_start <= 1'b1;
          state <= TURN;
        end
        TURN: begin
          if (turn_done) begin
            state <= PHASE;
          end
        end
        PHASE: begin
          if (cordic_out_valid) begin
            cpe   <= cordic_angle - ANGLE_W'(quotient);
            state <= POST;
          end
        end
        default: begin
          state <= COLLECT;
        end
      endcase
    end
  end

  // correction to the equalizer
  assign pilots.post_valid = state == POST;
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

  assign clear = first_beat && pilots.header.symbol == '0;

  // the job type and the flags of a pilot's header carry nothing for the loops
  /* verilator lint_off UNUSEDSIGNAL */
  job_header_t unused_header;
  assign unused_header = pilots.header;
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
      freq_enable <= cfg.mode[pilots.header.bank].freq_loop_en;
      time_enable <= cfg.mode[pilots.header.bank].time_loop_en;
      freq_kp_shift <= cfg.mode[pilots.header.bank].freq_kp_shift;
      freq_ki_shift <= cfg.mode[pilots.header.bank].freq_ki_shift;
      time_kp_shift <= cfg.mode[pilots.header.bank].time_kp_shift;
      time_ki_shift <= cfg.mode[pilots.header.bank].time_ki_shift;
      log2n <= pilots.header.log2n;
    end
  end

  assign reliable = count >= COUNT_W'(2) && span != '0 && (turned_re != '0 || turned_im != '0)
      && (cross_re != '0 || cross_im != '0);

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
      .start(state == POST),
      .reliable(reliable),
      .cpe(cpe),
      .slope(slope),
      .update_valid(loop_update.valid),
      .update_step(loop_update.freq),
      .update_slip(loop_update.slip),
      .freq(loop_freq)
  );

  always_ff @(posedge clk) begin
    if (pilots.post_valid) begin
      update_burst_id <= burst_id;
      update_symbol   <= symbol;
    end
  end

  assign loop_update.burst_id = update_burst_id;
  assign loop_update.symbol = update_symbol;

  assign status.loop_valid = loop_update.valid;
  assign status.loop_freq = loop_freq;

endmodule
