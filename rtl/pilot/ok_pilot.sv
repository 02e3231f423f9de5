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
  localparam int PRODUCT_W = 21;
  localparam int CROSS_W = 30;
  localparam int CORDIC_W = 30;
  localparam int FREQ_SUM_W = 20;
  localparam int COUNT_W = 9;
  localparam int CMUL_LATENCY = 3;
  localparam int NUM_W = 40;
  localparam int QUOTIENT_BITS = 4;
  localparam int DEN_W = 18;
  localparam int CORDIC_ITERATIONS = 16;
  localparam logic signed [NUM_W-1:0] SLOPE_MAX = NUM_W'((1 << (SLOPE_W - 1)) - 1);

  typedef logic signed [BIN_IDX_W:0] freq_t;

  typedef enum logic [2:0] {
    COLLECT,
    DRAIN,
    ANGLES,
    SLOPE,
    SCALE,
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
  logic signed [FREQ_SUM_W-1:0] freq_sum;
  logic signed [2*SLOPE_W-1:0] moment;
  logic [COUNT_W-1:0] count;
  freq_t first_freq;
  freq_t last_freq;
  burst_id_t burst_id;
  logic [NSYM_W-1:0] symbol;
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

  // sums over the symbol's pilots
  always_ff @(posedge clk) begin
    if (!rst_n || state == POST) begin
      has_previous <= 1'b0;
      sum_re <= '0;
      sum_im <= '0;
      cross_re <= '0;
      cross_im <= '0;
      freq_sum <= '0;
      count <= '0;
    end else begin
      if (beat) begin
        has_previous <= 1'b1;
        sum_re <= sum_re + SUM_W'(pilots.pilot_value.re);
        sum_im <= sum_im + SUM_W'(pilots.pilot_value.im);
        freq_sum <= freq_sum + FREQ_SUM_W'(pilots.pilot_freq);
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
      symbol   <= pilots.header.symbol;
    end
  end

  // angles of the pilot sum and the neighbour sum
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
  logic have_sum_angle;
  logic signed [ANGLE_W-1:0] sum_angle;

  assign feed_sum = state == DRAIN && drain == (CMUL_LATENCY + 1)'(CMUL_LATENCY);
  assign feed_cross = state == DRAIN && drain == '0;
  assign cordic_in_valid = feed_sum || feed_cross;
  assign cordic_x = feed_cross ? CORDIC_W'(cross_re) : CORDIC_W'(sum_re);
  assign cordic_y = feed_cross ? CORDIC_W'(cross_im) : CORDIC_W'(sum_im);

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

  // slope = trunc(a_C (P - 1) 2^8 / D), cpe = a_A - trunc(slope S_k / (2^8 P))
  logic divide_start;
  logic signed [NUM_W-1:0] dividend;
  logic signed [DEN_W-1:0] divisor;
  logic divide_done;
  logic signed [NUM_W-1:0] quotient;
  logic signed [SLOPE_W-1:0] slope;
  logic signed [ANGLE_W-1:0] cpe;
  freq_t span;

  assign span   = last_freq - first_freq;
  assign moment = slope * freq_sum;

  ok_pilot_divide #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W),
      .BITS (QUOTIENT_BITS)
  ) u_divide (
      .clk(clk),
      .rst_n(rst_n),
      .start(divide_start),
      .dividend(dividend),
      .divisor(divisor),
      .done(divide_done),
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
        DRAIN: begin
          drain <= drain - 1'b1;
          have_sum_angle <= 1'b0;
          if (drain == '0) begin
            state <= ANGLES;
          end
        end
        ANGLES: begin
          if (cordic_out_valid) begin
            have_sum_angle <= 1'b1;
            if (!have_sum_angle) begin
              sum_angle <= cordic_angle;
            end else begin
              if (count >= COUNT_W'(2) && span != '0) begin
                dividend <= NUM_W'(cordic_angle) * NUM_W'(count - 1'b1) * NUM_W'(256);
                divisor <= DEN_W'(span);
                divide_start <= 1'b1;
                state <= SLOPE;
              end else begin
                slope <= '0;
                cpe   <= sum_angle;
                state <= POST;
              end
            end
          end
        end
        SLOPE: begin
          if (divide_done) begin
            if (quotient > SLOPE_MAX) begin
              slope <= SLOPE_W'(SLOPE_MAX);
            end else if (quotient < -SLOPE_MAX) begin
              slope <= SLOPE_W'(-SLOPE_MAX);
            end else begin
              slope <= SLOPE_W'(quotient);
            end
            // a symmetric pilot list needs no move to k = 0
            if (freq_sum == '0) begin
              cpe   <= sum_angle;
              state <= POST;
            end else begin
              state <= SCALE;
            end
          end
        end
        SCALE: begin
          dividend <= NUM_W'(moment);
          divisor <= DEN_W'({count, 8'b0});
          divide_start <= 1'b1;
          state <= PHASE;
        end
        PHASE: begin
          if (divide_done) begin
            cpe   <= sum_angle - ANGLE_W'(quotient);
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

  assign reliable = count >= COUNT_W'(2) && span != '0 && (sum_re != '0 || sum_im != '0)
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
