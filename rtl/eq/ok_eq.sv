module ok_eq
  import ok_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ok_cfg_if.reader cfg,
    ok_bin_if.sink data_bins,
    ok_store_rd_if.reader store,
    ok_pilot_if.equalizer pilots,
    ok_symbol_if.source symbols
);

  localparam int H_W = 16;
  localparam int MANT_W = 11;
  localparam int H_SHIFT_W = 3;
  localparam int H_DIGITS = (MANT_W + 1) / 2;
  localparam int M_W = 16;
  localparam int PRODUCT_W = 35;
  localparam int ENERGY_SQ_W = 33;
  localparam int NUM_W = 36;
  localparam int DEN_W = 32;
  localparam int HALF_W = NUM_W / 2;
  localparam int FULL_W = NUM_W + M_W + 1;
  localparam int WIDE_W = FULL_W + 16;
  localparam int CLAMP_W = 20;
  localparam int SHIFT_W = 7;
  localparam int SHIFT_OFFSET = 26;
  localparam int SLOPE_W = 20;
  localparam int THETA_W = 24;
  localparam int PHASE_BITS = 10;
  localparam int ROTATE_FRAC = 14;
  localparam int STAGES = 23;
  localparam int FIFO_DEPTH = 32;
  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int CREDIT_W = COUNT_W + 1;

  // pipeline positions, tag[i] is seen in cycle i + 1 after the beat is taken
  localparam int AT_THETA = 2;
  localparam int AT_CHANNEL = 2;
  localparam int AT_EXPONENT = 5;
  localparam int AT_SHIFT = 10;
  localparam int AT_EQUALIZED = 18;
  localparam int WEIGHT_DELAY = 9;

  typedef logic signed [BIN_IDX_W:0] freq_t;

  typedef struct packed {
    job_header_t header;
    logic marker;
    logic pilot;
    logic pilot_negative;
    logic pilot_last;
    logic last;
    freq_t freq;
    logic [PHASE_BITS-1:0] theta;
    logic [4:0] exponent;
    logic signed [SHIFT_W-1:0] shift;
  } tag_t;

  typedef struct packed {
    job_header_t header;
    logic marker;
    eq_t symbol;
    logic [WEIGHT_W-1:0] weight;
    logic last;
  } entry_t;

  function automatic freq_t frequency_index(logic [BIN_IDX_W-1:0] bin, logic [LOG2N_W-1:0] log2n);
    logic [BIN_IDX_W:0] size;
    size = (BIN_IDX_W + 1)'(1) << log2n;
    if ({1'b0, bin} >= (size >> 1)) begin
      return freq_t'({1'b0, bin} - size);
    end
    return freq_t'({1'b0, bin});
  endfunction

  // burst settings, latched when the first beat of a burst reaches the head
  logic settings_valid;
  burst_id_t settings_burst;
  logic [NPILOT_W-1:0] npilot;
  logic [NDATA_W-1:0] ndata;
  logic [CREDIT_W-1:0] in_flight;
  logic new_burst;
  logic hold_new;
  logic latch_now;
  logic weight_ready;
  logic weight_busy;
  logic awaiting_post;

  assign new_burst = !settings_valid || data_bins.header.burst_id != settings_burst;
  assign hold_new  = data_bins.valid && !data_bins.marker && new_burst;

  // a new burst waits for the last one to leave, since its weight factor replaces the old one, for
  // a weight factor still being formed, and for any post still owed, so a burst cut short by a
  // reset leaves no correction behind
  assign latch_now = hold_new && in_flight == '0 && !awaiting_post && !weight_busy && rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settings_valid <= 1'b0;
      settings_burst <= '0;
      npilot <= '0;
      ndata <= '0;
    end else if (latch_now) begin
      settings_valid <= 1'b1;
      settings_burst <= data_bins.header.burst_id;
      npilot <= cfg.mode[data_bins.header.bank].npilot;
      ndata <= cfg.mode[data_bins.header.bank].ndata;
    end else if (data_bins.valid && data_bins.ready && data_bins.marker) begin
      settings_valid <= 1'b0;
    end
  end

  // head of the bin stream
  logic head_marker;
  logic head_poison;
  logic head_pilot;
  logic head_data;
  logic room;
  logic correction_ready;
  logic accept;
  logic enter;
  logic enter_fifo;
  logic pilot_seen;
  logic none_sent;
  logic send_none;
  logic [NPILOT_W-1:0] pilot_count;
  logic [NDATA_W-1:0] data_count;
  logic pilot_last;
  logic data_last;
  logic [COUNT_W-1:0] fifo_count;
  logic fifo_push;

  assign head_marker = data_bins.marker;
  assign head_poison = !data_bins.marker && data_bins.header.poison;
  assign head_pilot = !head_marker && !head_poison && data_bins.kind == BIN_PILOT;
  assign head_data = !head_marker && !head_poison && data_bins.kind != BIN_PILOT;
  assign room = in_flight + CREDIT_W'(fifo_count) < CREDIT_W'(FIFO_DEPTH);
  assign pilot_last = pilot_count == npilot - 1'b1;
  assign data_last = data_count == ndata - 1'b1;

  // data waits for the symbol's correction and the burst's weight factor
  always_comb begin
    data_bins.ready = 1'b0;
    if (rst_n && !hold_new) begin
      if (head_marker) begin
        data_bins.ready = room;
      end else if (head_poison || head_pilot) begin
        data_bins.ready = 1'b1;
      end else begin
        data_bins.ready = correction_ready && weight_ready && room;
      end
    end
  end

  assign accept = data_bins.valid && data_bins.ready;
  assign enter = accept && !head_poison;
  assign enter_fifo = accept && (head_marker || head_data);
  assign send_none = data_bins.valid && head_data && !hold_new && !correction_ready &&
      !pilot_seen && !none_sent && rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      correction_ready <= 1'b0;
      pilot_seen <= 1'b0;
      none_sent <= 1'b0;
      pilot_count <= '0;
      data_count <= '0;
    end else begin
      if (latch_now || (accept && (head_marker || (head_data && data_last)))) begin
        correction_ready <= 1'b0;
        pilot_seen <= 1'b0;
        none_sent <= 1'b0;
        pilot_count <= '0;
        data_count <= '0;
      end else begin
        if (pilots.post_valid) begin
          correction_ready <= 1'b1;
        end
        if (send_none) begin
          none_sent <= 1'b1;
        end
        if (accept && head_pilot) begin
          pilot_seen  <= 1'b1;
          pilot_count <= pilot_count + 1'b1;
        end
        if (accept && head_data) begin
          data_count <= data_count + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awaiting_post <= 1'b0;
    end else if ((accept && head_pilot && pilot_last) || send_none) begin
      awaiting_post <= 1'b1;
    end else if (pilots.post_valid) begin
      awaiting_post <= 1'b0;
    end
  end

  // beats that will land in the output fifo
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + CREDIT_W'(enter_fifo) - CREDIT_W'(fifo_push);
    end
  end

  // store read
  assign store.req = enter && !head_marker;
  assign store.bin = data_bins.bin;

  // tags
  logic [STAGES-1:0] valid;
  tag_t tag[STAGES];
  tag_t head_tag;
  logic [PHASE_BITS-1:0] theta2;
  logic [4:0] exponent5;
  logic signed [SHIFT_W-1:0] shift10;

  always_comb begin
    head_tag = '0;
    head_tag.header = data_bins.header;
    head_tag.marker = head_marker;
    head_tag.pilot = head_pilot;
    head_tag.pilot_negative = data_bins.pilot_negative;
    head_tag.pilot_last = head_pilot && pilot_last;
    head_tag.last = head_data && data_last;
    head_tag.freq = frequency_index(data_bins.bin, data_bins.header.log2n);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-2:0], enter};
    end
  end

  always_ff @(posedge clk) begin
    tag[0] <= head_tag;
    for (int s = 1; s < STAGES; s++) begin
      tag[s] <= tag[s-1];
    end
    tag[AT_THETA].theta <= theta2;
    tag[AT_EXPONENT].exponent <= exponent5;
    tag[AT_SHIFT].shift <= shift10;
  end

  // correction angle (cpe + k slope) in 2^-24 turns, rounded to 2^-10
  logic signed [15:0] cpe;
  logic signed [SLOPE_W-1:0] slope;
  freq_t freq1;
  logic signed [15:0] cpe1;
  logic signed [SLOPE_W-1:0] slope1;
  logic signed [15:0] cpe2;
  logic [THETA_W-1:0] ramp2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpe   <= '0;
      slope <= '0;
    end else if (pilots.post_valid) begin
      cpe   <= pilots.cpe;
      slope <= pilots.slope;
    end
  end

  always_ff @(posedge clk) begin
    freq1  <= head_tag.freq;
    cpe1   <= cpe;
    slope1 <= slope;
  end

  always_ff @(posedge clk) begin
    ramp2 <= THETA_W'(freq1) * THETA_W'(slope1);
    cpe2  <= cpe1;
  end

  // the low bits of the angle only carry into the rounded phase
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    logic [THETA_W-1:0] angle;
    angle  = {cpe2, 8'b0} + ramp2 + THETA_W'(1 << (THETA_W - PHASE_BITS - 1));
    theta2 = angle[THETA_W-1-:PHASE_BITS];
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // received bins, antenna 1 zero in one-antenna bursts
  bin_t [NANT-1:0] received[5];

  always_ff @(posedge clk) begin
    received[0] <= data_bins.data;
    if (!data_bins.header.two_ant) begin
      received[0][1] <= '0;
    end
    for (int s = 1; s < 5; s++) begin
      received[s] <= received[s-1];
    end
  end

  // channel from binary16 to a shared exponent
  logic [NANT-1:0][1:0][H_DIGITS-1:0] h_negative5;
  logic [NANT-1:0][1:0][H_DIGITS-1:0] h_one5;
  logic [NANT-1:0][1:0][H_DIGITS-1:0] h_two5;
  logic [NANT-1:0][1:0][MANT_W-1:0] magnitude5;
  logic [NANT-1:0][1:0][H_SHIFT_W-1:0] h_shift5;

  ok_eq_unpack #(
      .MANT_W (MANT_W),
      .SHIFT_W(H_SHIFT_W)
  ) u_unpack (
      .clk(clk),
      .channel(store.channel),
      .two_ant(tag[AT_CHANNEL].header.two_ant),
      .negative(h_negative5),
      .one(h_one5),
      .two(h_two5),
      .magnitude(magnitude5),
      .shift(h_shift5),
      .exponent(exponent5)
  );

  // conj(h) y and |h|^2 per antenna
  logic signed [PRODUCT_W-1:0] num8_re[NANT];
  logic signed [PRODUCT_W-1:0] num8_im[NANT];
  logic [2*MANT_W-1:0] square_re6[NANT];
  logic [2*MANT_W-1:0] square_im6[NANT];
  logic [H_SHIFT_W:0] square_shift_re6[NANT];
  logic [H_SHIFT_W:0] square_shift_im6[NANT];
  logic [2*H_W-1:0] scaled_re7[NANT];
  logic [2*H_W-1:0] scaled_im7[NANT];
  logic [2*H_W-1:0] energy_sum[NANT];
  logic signed [ENERGY_SQ_W-1:0] energy8[NANT];

  for (genvar a = 0; a < NANT; a++) begin : g_antenna
    ok_eq_numerator #(
        .Y_W(BIN_W),
        .DIGITS(H_DIGITS),
        .SHIFT_W(H_SHIFT_W),
        .OUT_W(PRODUCT_W)
    ) u_numerator (
        .clk(clk),
        .y_re(received[4][a].re),
        .y_im(received[4][a].im),
        .re_negative(h_negative5[a][0]),
        .re_one(h_one5[a][0]),
        .re_two(h_two5[a][0]),
        .im_negative(h_negative5[a][1]),
        .im_one(h_one5[a][1]),
        .im_two(h_two5[a][1]),
        .shift_re(h_shift5[a][0]),
        .shift_im(h_shift5[a][1]),
        .p_re(num8_re[a]),
        .p_im(num8_im[a])
    );

    // squares of the mantissas, scaled by twice the part exponents
    always_ff @(posedge clk) begin
      square_re6[a] <= (2 * MANT_W)'(magnitude5[a][0]) * (2 * MANT_W)'(magnitude5[a][0]);
      square_im6[a] <= (2 * MANT_W)'(magnitude5[a][1]) * (2 * MANT_W)'(magnitude5[a][1]);
      square_shift_re6[a] <= {h_shift5[a][0], 1'b0};
      square_shift_im6[a] <= {h_shift5[a][1], 1'b0};
    end

    always_ff @(posedge clk) begin
      scaled_re7[a] <= (2 * H_W)'(square_re6[a]) << square_shift_re6[a];
      scaled_im7[a] <= (2 * H_W)'(square_im6[a]) << square_shift_im6[a];
    end

    ok_segmented_adder #(
        .WIDTH(2 * H_W)
    ) u_energy (
        .a(scaled_re7[a]),
        .b(scaled_im7[a]),
        .carry_in(1'b0),
        .sum(energy_sum[a])
    );

    always_ff @(posedge clk) begin
      energy8[a] <= ENERGY_SQ_W'(energy_sum[a]);
    end
  end

  // combine the antennas
  logic signed [NUM_W-1:0] num9[2];
  logic [DEN_W-1:0] den9;
  logic [NUM_W-1:0] num_sum_re;
  logic [NUM_W-1:0] num_sum_im;
  logic [DEN_W-1:0] den_sum;

  ok_segmented_adder #(
      .WIDTH(NUM_W)
  ) u_num_re (
      .a(NUM_W'(num8_re[0])),
      .b(NUM_W'(num8_re[1])),
      .carry_in(1'b0),
      .sum(num_sum_re)
  );

  ok_segmented_adder #(
      .WIDTH(NUM_W)
  ) u_num_im (
      .a(NUM_W'(num8_im[0])),
      .b(NUM_W'(num8_im[1])),
      .carry_in(1'b0),
      .sum(num_sum_im)
  );

  ok_segmented_adder #(
      .WIDTH(DEN_W)
  ) u_den (
      .a(DEN_W'(energy8[0])),
      .b(DEN_W'(energy8[1])),
      .carry_in(1'b0),
      .sum(den_sum)
  );

  always_ff @(posedge clk) begin
    num9[0] <= $signed(num_sum_re);
    num9[1] <= $signed(num_sum_im);
    den9 <= den_sum;
  end

  // normalize the denominator to [1, 2) with 15 fraction bits
  logic signed [NUM_W-1:0] num_delay[2][10:15];
  logic [DEN_W-1:0] den10;
  logic [5:0] msb10;
  logic [M_W-1:0] energy11;
  logic [5:0] msb11;

  always_ff @(posedge clk) begin
    logic [5:0] position;
    position = '0;
    for (int i = 0; i < DEN_W; i++) begin
      if (den9[i]) begin
        position = 6'(i);
      end
    end
    msb10 <= position;
    den10 <= den9;
  end

  always_ff @(posedge clk) begin
    energy11 <= M_W'((den10 << (DEN_W - 1 - int'(msb10))) >> (DEN_W - M_W));
    msb11 <= msb10;
  end

  assign shift10 = SHIFT_W'(msb10) + SHIFT_W'(tag[AT_SHIFT-1].exponent) - SHIFT_W'(SHIFT_OFFSET);

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      num_delay[c][10] <= num9[c];
      for (int s = 11; s <= 15; s++) begin
        num_delay[c][s] <= num_delay[c][s-1];
      end
    end
  end

  // reciprocal of the combined channel energy, or of the noise variance in the burst's own slot
  logic [M_W-1:0] recip15;
  logic [M_W-1:0] recip_in;
  logic weight_inject;
  logic [M_W-1:0] noise_mantissa;

  assign recip_in = weight_inject ? noise_mantissa : energy11;

  ok_eq_recip #(
      .W(M_W)
  ) u_recip (
      .clk  (clk),
      .value(recip_in),
      .recip(recip15)
  );

  // channel-state weight
  logic [WEIGHT_W-1:0] weight14;
  logic [WEIGHT_W-1:0] weight_delay[WEIGHT_DELAY];

  ok_eq_weight u_weight (
      .clk(clk),
      .rst_n(rst_n),
      .start(latch_now),
      .noise_var(store.noise_var),
      .llr_scale(cfg.mode[data_bins.header.bank].llr_scale),
      .ready(weight_ready),
      .busy(weight_busy),
      .inject(weight_inject),
      .noise_mantissa(noise_mantissa),
      .recip(recip15),
      .energy(energy11),
      .energy_msb(msb11),
      .exponent(tag[AT_SHIFT].exponent),
      .weight(weight14)
  );

  always_ff @(posedge clk) begin
    weight_delay[0] <= weight14;
    for (int s = 1; s < WEIGHT_DELAY; s++) begin
      weight_delay[s] <= weight_delay[s-1];
    end
  end

  // equalized symbol n r 2^-s, in two partial products
  logic signed [NUM_W:0] high16[2];
  logic [NUM_W:0] low16[2];
  logic signed [FULL_W-1:0] full17[2];
  logic signed [CLAMP_W-1:0] scaled18[2];
  logic zero18[2];
  eq_t equalized19;

  // the reciprocal as nine radix-4 digits, shared by the four products
  localparam int RECIP_DIGITS = (M_W + 2) / 2;

  logic [RECIP_DIGITS-1:0] recip_negative;
  logic [RECIP_DIGITS-1:0] recip_one;
  logic [RECIP_DIGITS-1:0] recip_two;
  logic signed [HALF_W+2*RECIP_DIGITS-1:0] high_rows[2];
  logic signed [HALF_W+2*RECIP_DIGITS:0] low_rows[2];

  always_comb begin
    logic [2*RECIP_DIGITS:0] bits;
    logic [2:0] triple;
    bits = {2'b00, recip15, 1'b0};
    for (int i = 0; i < RECIP_DIGITS; i++) begin
      triple = bits[2*i+:3];
      {recip_negative[i], recip_one[i], recip_two[i]} = booth_digit(triple);
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_product
    ok_booth_rows #(
        .X_W   (HALF_W),
        .DIGITS(RECIP_DIGITS)
    ) u_high (
        .x       (num_delay[c][15][NUM_W-1:HALF_W]),
        .negative(recip_negative),
        .one     (recip_one),
        .two     (recip_two),
        .product (high_rows[c])
    );

    ok_booth_rows #(
        .X_W   (HALF_W + 1),
        .DIGITS(RECIP_DIGITS)
    ) u_low (
        .x       ({1'b0, num_delay[c][15][HALF_W-1:0]}),
        .negative(recip_negative),
        .one     (recip_one),
        .two     (recip_two),
        .product (low_rows[c])
    );
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      high16[c] <= (NUM_W + 1)'(high_rows[c]);
      low16[c]  <= (NUM_W + 1)'(low_rows[c]);
    end
  end

  logic [FULL_W-1:0] joined[2];

  for (genvar c = 0; c < 2; c++) begin : g_join
    ok_segmented_adder #(
        .WIDTH(FULL_W)
    ) u_join (
        .a(FULL_W'(high16[c]) <<< HALF_W),
        .b(FULL_W'(low16[c])),
        .carry_in(1'b0),
        .sum(joined[c])
    );
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      full17[c] <= $signed(joined[c]);
    end
  end

  // shift right by s with one guard bit, clamped to a width that still saturates
  always_ff @(posedge clk) begin
    logic signed [WIDE_W-1:0] wide;
    logic signed [WIDE_W-1:0] shifted;
    int right;
    for (int c = 0; c < 2; c++) begin
      wide  = WIDE_W'(full17[c]) <<< 16;
      right = int'(tag[16].shift) + 15;
      zero18[c] <= full17[c] == '0;
      if (right < 0) begin
        shifted = full17[c] < 0 ? -(WIDE_W'(1) <<< CLAMP_W) : WIDE_W'(1) <<< CLAMP_W;
      end else begin
        if (right > WIDE_W - 1) begin
          right = WIDE_W - 1;
        end
        shifted = wide >>> right;
      end
      if (shifted > WIDE_W'((1 << (CLAMP_W - 1)) - 1)) begin
        scaled18[c] <= CLAMP_W'((1 << (CLAMP_W - 1)) - 1);
      end else if (shifted < -WIDE_W'(1 << (CLAMP_W - 1))) begin
        scaled18[c] <= CLAMP_W'(-(1 << (CLAMP_W - 1)));
      end else begin
        scaled18[c] <= shifted[CLAMP_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    logic signed [CLAMP_W:0] rounded;
    for (int c = 0; c < 2; c++) begin
      rounded = ((CLAMP_W + 1)'(scaled18[c]) + (CLAMP_W + 1)'(1)) >>> 1;
      if (zero18[c]) begin
        rounded = '0;
      end
      if (c == 0) begin
        equalized19.re <= EQ_W'(saturate(SATURATE_W'(rounded), EQ_W));
      end else begin
        equalized19.im <= EQ_W'(saturate(SATURATE_W'(rounded), EQ_W));
      end
    end
  end

  // pilots to the tracker, times their sign
  function automatic logic signed [EQ_W-1:0] negate(logic signed [EQ_W-1:0] value);
    return value == EQ_W'(-32768) ? EQ_W'(32767) : -value;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pilots.pilot_valid <= 1'b0;
    end else begin
      pilots.pilot_valid <= (valid[AT_EQUALIZED] && tag[AT_EQUALIZED].pilot) || send_none;
    end
  end

  always_ff @(posedge clk) begin
    if (send_none) begin
      pilots.header <= data_bins.header;
      pilots.pilot_freq <= '0;
      pilots.pilot_value <= '0;
      pilots.pilot_last <= 1'b1;
      pilots.pilot_none <= 1'b1;
    end else begin
      pilots.header <= tag[AT_EQUALIZED].header;
      pilots.pilot_freq <= tag[AT_EQUALIZED].freq;
      pilots.pilot_value.re <= tag[AT_EQUALIZED].pilot_negative ? negate(
          equalized19.re
      ) : equalized19.re;
      pilots.pilot_value.im <= tag[AT_EQUALIZED].pilot_negative ? negate(
          equalized19.im
      ) : equalized19.im;
      pilots.pilot_last <= tag[AT_EQUALIZED].pilot_last;
      pilots.pilot_none <= 1'b0;
    end
  end

  // phase correction of data subcarriers
  logic signed [EQ_W-1:0] cosine20;
  logic signed [EQ_W-1:0] sine20;
  eq_t equalized20;
  eq_t rotated23;

  ok_sincos #(
      .PHASE_BITS(PHASE_BITS),
      .OUT_W(EQ_W),
      .FRAC(ROTATE_FRAC)
  ) u_sincos (
      .clk(clk),
      .phase(tag[AT_EQUALIZED].theta),
      .cosine(cosine20),
      .sine(sine20)
  );

  always_ff @(posedge clk) begin
    equalized20 <= equalized19;
  end

  ok_eq_rotate #(
      .W(EQ_W),
      .SHIFT(ROTATE_FRAC)
  ) u_rotate (
      .clk(clk),
      .x_re(equalized20.re),
      .x_im(equalized20.im),
      .cosine(cosine20),
      .sine(sine20),
      .p_re(rotated23.re),
      .p_im(rotated23.im)
  );

  // output fifo, credited at the input so that it never overflows
  entry_t fifo_in;
  entry_t fifo_out;
  logic   fifo_in_ready;

  assign fifo_push = valid[STAGES-1] && !tag[STAGES-1].pilot;

  always_comb begin
    fifo_in = '0;
    fifo_in.header = tag[STAGES-1].header;
    fifo_in.marker = tag[STAGES-1].marker;
    fifo_in.last = tag[STAGES-1].last;
    if (!tag[STAGES-1].marker) begin
      fifo_in.symbol = rotated23;
      fifo_in.weight = weight_delay[WEIGHT_DELAY-1];
    end
  end

  ok_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(fifo_push),
      .in_ready(fifo_in_ready),
      .in_data(fifo_in),
      .out_valid(symbols.valid),
      .out_ready(symbols.ready),
      .out_data(fifo_out),
      .count(fifo_count)
  );

  assign symbols.header = fifo_out.header;
  assign symbols.marker = fifo_out.marker;
  assign symbols.symbol = fifo_out.symbol;
  assign symbols.weight = fifo_out.weight;
  assign symbols.last   = fifo_out.last;

  // the credits keep the fifo from filling, symbol ends come from the latched counts and the
  // store answers at a fixed latency, so these are left to the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{
      fifo_in_ready, data_bins.first, data_bins.last, store.rsp_valid, store.burst_id
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
