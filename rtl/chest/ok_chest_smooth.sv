module ok_chest_smooth
  import ok_pkg::*;
  import ok_fp16_pkg::*;
  import ok_chest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  in_valid,
    input logic                  in_last,
    input logic                  in_used,
    input logic [ BIN_IDX_W-1:0] in_bin,
    input logic [PHASE_BITS-1:0] in_phase,
    input sum_t [      NANT-1:0] in_sum,

    input logic                               smooth_en,
    input logic [SMOOTH_TAPS-1:0][COEF_W-1:0] coef,

    output logic signed [SMOOTH_W-1:0] restored[CONVERT_PARTS],
    input  logic        [ STORE_W-1:0] half,

    output logic                 store_write,
    output logic [BIN_IDX_W-1:0] store_addr,
    output logic [  STORE_W-1:0] store_data,

    output logic busy
);

  localparam int CENTRE = SMOOTH_TAPS - 1;
  localparam int NEWEST = FIR_TAPS - 1;
  localparam int RAMP_STAGES = 4;
  localparam int FLUSH_W = $clog2(SMOOTH_TAPS);
  localparam int PAIR_W = FLAT_W + 1;
  localparam int DIGITS = COEF_W / 2 + 1;
  localparam int TERM_W = PAIR_W + 2 * DIGITS;
  localparam int FIR_W = TERM_W + 2;
  localparam int FIR_SHIFTED_W = FIR_W - COEF_W;
  localparam logic signed [FIR_W-1:0] FIR_HALF = FIR_W'(1 << (COEF_W - 1));
  localparam int FP16_PARTS = 2 * NANT;

  typedef struct packed {
    logic signed [SMOOTH_W-1:0] re;
    logic signed [SMOOTH_W-1:0] im;
  } smooth_t;

  typedef struct packed {
    logic signed [FLAT_W-1:0] re;
    logic signed [FLAT_W-1:0] im;
  } flat_t;

  typedef struct packed {
    logic [BIN_IDX_W-1:0] bin;
    logic [PHASE_BITS-1:0] phase;
    flat_t [NANT-1:0] value;
  } entry_t;

  typedef struct packed {
    logic last;
    logic used;
    logic [BIN_IDX_W-1:0] bin;
    logic [PHASE_BITS-1:0] phase;
  } control_t;

  typedef struct packed {
    logic zero;
    logic [BIN_IDX_W-1:0] bin;
    logic [PHASE_BITS-1:0] phase;
  } slot_t;

  // ramp removal
  logic        [RAMP_STAGES:1]          ramp_valid;
  control_t    [RAMP_STAGES:1]          ramp_control;
  logic signed [ PHASOR_W-1:0]          ramp_cos;
  logic signed [ PHASOR_W-1:0]          ramp_sum;
  logic signed [ PHASOR_W-1:0]          ramp_diff;
  sum_t        [     NANT-1:0]          sum_s1;
  logic signed [     NANT-1:0][SUM_W:0] both_s1;
  flat_t       [     NANT-1:0]          flat;

  // window over the used bins
  entry_t      [ FIR_TAPS-1:0]          window;
  logic        [ FIR_TAPS-1:0]          window_valid;
  logic                                 shift;
  logic                                 shifted;
  logic                                 zero_pending;
  logic        [BIN_IDX_W-1:0]          zero_bin;
  logic        [  FLUSH_W-1:0]          flush_count;
  logic                                 clear_pending;
  flat_t       [     NANT-1:0]          taps          [FIR_TAPS];

  // filter
  localparam int FILTER_STAGES = 4;
  logic        [FILTER_STAGES:1]             slot_valid;
  slot_t       [FILTER_STAGES:1]             slot;
  logic        [SMOOTH_TAPS-1:0][COEF_W-1:0] weight;
  logic signed [     PAIR_W-1:0]             pair_re       [NANT] [SMOOTH_TAPS];
  logic signed [     PAIR_W-1:0]             pair_im       [NANT] [SMOOTH_TAPS];
  logic signed [     TERM_W-1:0]             term_re       [NANT] [SMOOTH_TAPS];
  logic signed [     TERM_W-1:0]             term_im       [NANT] [SMOOTH_TAPS];
  logic signed [      FIR_W-1:0]             total_re      [NANT];
  logic signed [      FIR_W-1:0]             total_im      [NANT];
  smooth_t     [       NANT-1:0]             filtered;
  logic signed [       NANT-1:0][SMOOTH_W:0] filtered_both;

  // ramp restore and conversion
  localparam int RESTORE_STAGES = 3 + FP16_FROM_FIXED_LATENCY;
  logic        [RESTORE_STAGES:1] restore_valid;
  slot_t       [RESTORE_STAGES:1] restore_slot;
  logic signed [    PHASOR_W-1:0] restore_cos;
  logic signed [    PHASOR_W-1:0] restore_sum;
  logic signed [    PHASOR_W-1:0] restore_diff;
  smooth_t     [        NANT-1:0] rotated;

  function automatic logic [FP16_W-1:0] clamp_half(logic [FP16_W-1:0] value);
    if (value[14:10] == 5'h1f) begin
      return {value[15], 15'h7bff};
    end
    return value;
  endfunction

  function automatic logic signed [SMOOTH_W:0] add_parts(logic signed [SMOOTH_W-1:0] re,
                                                         logic signed [SMOOTH_W-1:0] im);
    return (SMOOTH_W + 1)'(re) + (SMOOTH_W + 1)'(im);
  endfunction

  // remove the window ramp
  ok_chest_phasor #(
      .PHASE_BITS(PHASE_BITS),
      .PHASOR_W  (PHASOR_W)
  ) u_ramp_phasor (
      .clk(clk),
      .phase(in_phase),
      .cos_out(ramp_cos),
      .sum_out(ramp_sum),
      .diff_out(ramp_diff)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ramp_valid <= '0;
    end else begin
      ramp_valid <= {ramp_valid[RAMP_STAGES-1:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    ramp_control[1] <= '{last: in_last, used: in_used, bin: in_bin, phase: in_phase};
    for (int s = 2; s <= RAMP_STAGES; s++) begin
      ramp_control[s] <= ramp_control[s-1];
    end
    sum_s1 <= in_sum;
    for (int a = 0; a < NANT; a++) begin
      both_s1[a] <= (SUM_W + 1)'(in_sum[a].re) + (SUM_W + 1)'(in_sum[a].im);
    end
  end

  for (genvar a = 0; a < NANT; a++) begin : g_flatten
    ok_chest_rotate #(
        .A_W(SUM_W),
        .B_W(PHASOR_W),
        .OUT_W(FLAT_W),
        .SHIFT(PHASOR_FRAC),
        .CONJ_B(1'b0)
    ) u_rotate (
        .clk(clk),
        .a_re(sum_s1[a].re),
        .a_im(sum_s1[a].im),
        .a_sum(both_s1[a]),
        .b_re(ramp_cos),
        .b_sum(ramp_sum),
        .b_diff(ramp_diff),
        .p_re(flat[a].re),
        .p_im(flat[a].im)
    );
  end

  // window shift and flush
  assign shift = (ramp_valid[RAMP_STAGES] && ramp_control[RAMP_STAGES].used) || flush_count != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_valid <= '0;
      shifted <= 1'b0;
      zero_pending <= 1'b0;
      flush_count <= '0;
      clear_pending <= 1'b0;
    end else begin
      shifted <= shift;
      zero_pending <= ramp_valid[RAMP_STAGES] && !ramp_control[RAMP_STAGES].used;
      clear_pending <= flush_count == FLUSH_W'(1);
      if (ramp_valid[RAMP_STAGES] && ramp_control[RAMP_STAGES].last) begin
        flush_count <= FLUSH_W'(SMOOTH_TAPS - 1);
      end else if (flush_count != '0) begin
        flush_count <= flush_count - 1'b1;
      end
      if (clear_pending) begin
        window_valid <= '0;
      end else if (shift) begin
        window_valid <= {
          ramp_valid[RAMP_STAGES] && ramp_control[RAMP_STAGES].used, window_valid[NEWEST:1]
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (shift) begin
      for (int t = 0; t < NEWEST; t++) begin
        window[t] <= window[t+1];
      end
      window[NEWEST] <= '{
          bin: ramp_control[RAMP_STAGES].bin,
          phase: ramp_control[RAMP_STAGES].phase,
          value: flat
      };
    end
    zero_bin <= ramp_control[RAMP_STAGES].bin;
  end

  // the band edges repeat the end values
  always_comb begin
    taps[CENTRE] = window[CENTRE].value;
    for (int t = CENTRE + 1; t < FIR_TAPS; t++) begin
      taps[t] = window_valid[t] ? window[t].value : taps[t-1];
    end
    for (int t = CENTRE - 1; t >= 0; t--) begin
      taps[t] = window_valid[t] ? window[t].value : taps[t+1];
    end
  end

  // a cleared SMOOTH_EN passes the centre tap through the filter as 128 (2 G) / 256
  always_comb begin
    weight = '0;
    weight[0] = COEF_W'(1 << (COEF_W - 1));
    if (smooth_en) begin
      weight = coef;
    end
  end

  // filter pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
    end else begin
      slot_valid <= {
        slot_valid[FILTER_STAGES-1:1], (shifted && window_valid[CENTRE]) || zero_pending
      };
    end
  end

  always_ff @(posedge clk) begin
    slot[1] <= '{
        zero: zero_pending,
        bin: zero_pending ? zero_bin : window[CENTRE].bin,
        phase: window[CENTRE].phase
    };
    for (int s = 2; s <= FILTER_STAGES; s++) begin
      slot[s] <= slot[s-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < NANT; a++) begin
      pair_re[a][0] <= PAIR_W'(taps[CENTRE][a].re) <<< !smooth_en;
      pair_im[a][0] <= PAIR_W'(taps[CENTRE][a].im) <<< !smooth_en;
      for (int i = 1; i < SMOOTH_TAPS; i++) begin
        pair_re[a][i] <= PAIR_W'(taps[CENTRE-i][a].re) + PAIR_W'(taps[CENTRE+i][a].re);
        pair_im[a][i] <= PAIR_W'(taps[CENTRE-i][a].im) + PAIR_W'(taps[CENTRE+i][a].im);
      end
    end
  end

  // radix-4 digits of the weights, each -2 .. 2, shared by both antennas and parts
  logic [SMOOTH_TAPS-1:0][DIGITS-1:0] weight_negative;
  logic [SMOOTH_TAPS-1:0][DIGITS-1:0] weight_one;
  logic [SMOOTH_TAPS-1:0][DIGITS-1:0] weight_two;

  always_comb begin
    logic [2*DIGITS:0] bits;
    logic [2:0] triple;
    for (int i = 0; i < SMOOTH_TAPS; i++) begin
      bits = {(2 * DIGITS)'(weight[i]), 1'b0};
      for (int d = 0; d < DIGITS; d++) begin
        triple = bits[2*d+:3];
        {weight_negative[i][d], weight_one[i][d], weight_two[i][d]} = booth_digit(triple);
      end
    end
  end

  for (genvar a = 0; a < NANT; a++) begin : g_term
    for (genvar i = 0; i < SMOOTH_TAPS; i++) begin : g_tap
      logic signed [TERM_W-1:0] product_re;
      logic signed [TERM_W-1:0] product_im;

      ok_booth_rows #(
          .X_W   (PAIR_W),
          .DIGITS(DIGITS)
      ) u_re (
          .x       (pair_re[a][i]),
          .negative(weight_negative[i]),
          .one     (weight_one[i]),
          .two     (weight_two[i]),
          .product (product_re)
      );

      ok_booth_rows #(
          .X_W   (PAIR_W),
          .DIGITS(DIGITS)
      ) u_im (
          .x       (pair_im[a][i]),
          .negative(weight_negative[i]),
          .one     (weight_one[i]),
          .two     (weight_two[i]),
          .product (product_im)
      );

      always_ff @(posedge clk) begin
        term_re[a][i] <= product_re;
        term_im[a][i] <= product_im;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < NANT; a++) begin
      total_re[a] <= FIR_W'(term_re[a][0]) + FIR_W'(term_re[a][1]) + FIR_W'(term_re[a][2])
          + FIR_W'(term_re[a][3]) + FIR_HALF;
      total_im[a] <= FIR_W'(term_im[a][0]) + FIR_W'(term_im[a][1]) + FIR_W'(term_im[a][2])
          + FIR_W'(term_im[a][3]) + FIR_HALF;
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < NANT; a++) begin
      logic signed [SMOOTH_W-1:0] filtered_re;
      logic signed [SMOOTH_W-1:0] filtered_im;
      filtered_re =
          SMOOTH_W'(saturate(SATURATE_W'(FIR_SHIFTED_W'(total_re[a] >>> COEF_W)), SMOOTH_W));
      filtered_im =
          SMOOTH_W'(saturate(SATURATE_W'(FIR_SHIFTED_W'(total_im[a] >>> COEF_W)), SMOOTH_W));
      filtered[a].re   <= filtered_re;
      filtered[a].im   <= filtered_im;
      filtered_both[a] <= add_parts(filtered_re, filtered_im);
    end
  end

  // restore the ramp
  ok_chest_phasor #(
      .PHASE_BITS(PHASE_BITS),
      .PHASOR_W  (PHASOR_W)
  ) u_restore_phasor (
      .clk(clk),
      .phase(slot[FILTER_STAGES-1].phase),
      .cos_out(restore_cos),
      .sum_out(restore_sum),
      .diff_out(restore_diff)
  );

  for (genvar a = 0; a < NANT; a++) begin : g_restore
    ok_chest_rotate #(
        .A_W(SMOOTH_W),
        .B_W(PHASOR_W),
        .OUT_W(SMOOTH_W),
        .SHIFT(PHASOR_FRAC),
        .CONJ_B(1'b1)
    ) u_rotate (
        .clk(clk),
        .a_re(filtered[a].re),
        .a_im(filtered[a].im),
        .a_sum(filtered_both[a]),
        .b_re(restore_cos),
        .b_sum(restore_sum),
        .b_diff(restore_diff),
        .p_re(rotated[a].re),
        .p_im(rotated[a].im)
    );

    assign restored[2*a+1] = rotated[a].re;
    assign restored[2*a]   = rotated[a].im;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restore_valid <= '0;
    end else begin
      restore_valid <= {restore_valid[RESTORE_STAGES-1:1], slot_valid[FILTER_STAGES]};
    end
  end

  always_ff @(posedge clk) begin
    restore_slot[1] <= slot[FILTER_STAGES];
    for (int s = 2; s <= RESTORE_STAGES; s++) begin
      restore_slot[s] <= restore_slot[s-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_write <= 1'b0;
    end else begin
      store_write <= restore_valid[RESTORE_STAGES];
    end
  end

  always_ff @(posedge clk) begin
    store_addr <= restore_slot[RESTORE_STAGES].bin;
    for (int part = 0; part < FP16_PARTS; part++) begin
      store_data[part*FP16_W+:FP16_W] <= restore_slot[RESTORE_STAGES].zero ? '0 :
          clamp_half(half[part*FP16_W+:FP16_W]);
    end
  end

  assign busy = |ramp_valid || shifted || zero_pending || flush_count != '0 || clear_pending
      || |slot_valid || |restore_valid || store_write;

endmodule
