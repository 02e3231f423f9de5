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

    output logic                 store_write,
    output logic [BIN_IDX_W-1:0] store_addr,
    output logic [  STORE_W-1:0] store_data,

    output logic busy
);

  localparam int CENTRE = SMOOTH_TAPS - 1;
  localparam int NEWEST = FIR_TAPS - 1;
  localparam int RAMP_STAGES = 4;
  localparam int FLUSH_W = $clog2(SMOOTH_TAPS);
  localparam int PAIR_W = SMOOTH_W + 1;
  localparam int TERM_W = PAIR_W + COEF_W + 1;
  localparam int FIR_W = TERM_W + 2;
  localparam int FIR_SHIFTED_W = FIR_W - COEF_W;
  localparam logic signed [FIR_W-1:0] FIR_HALF = FIR_W'(1 << (COEF_W - 1));
  localparam logic signed [FIR_SHIFTED_W-1:0] SMOOTH_MAX =
      FIR_SHIFTED_W'((1 << (SMOOTH_W - 1)) - 1);
  localparam logic signed [FIR_SHIFTED_W-1:0] SMOOTH_MIN = -SMOOTH_MAX - 1;
  localparam int FP16_PARTS = 2 * NANT;

  typedef struct packed {
    logic signed [SMOOTH_W-1:0] re;
    logic signed [SMOOTH_W-1:0] im;
  } smooth_t;

  typedef struct packed {
    logic [BIN_IDX_W-1:0] bin;
    logic [PHASE_BITS-1:0] phase;
    smooth_t [NANT-1:0] value;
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
  logic     [RAMP_STAGES:1] ramp_valid;
  control_t [RAMP_STAGES:1] ramp_control;
  phasor_t                  ramp_phasor;
  sum_t     [     NANT-1:0] sum_s1;
  smooth_t  [     NANT-1:0] flat;

  // window over the used bins
  entry_t   [ FIR_TAPS-1:0] window;
  logic     [ FIR_TAPS-1:0] window_valid;
  logic                     shift;
  logic                     shifted;
  logic                     zero_pending;
  logic     [BIN_IDX_W-1:0] zero_bin;
  logic     [  FLUSH_W-1:0] flush_count;
  logic                     clear_pending;
  smooth_t  [     NANT-1:0] taps          [FIR_TAPS];

  // filter
  localparam int FILTER_STAGES = 4;
  logic        [FILTER_STAGES:1] slot_valid;
  slot_t       [FILTER_STAGES:1] slot;
  logic signed [     PAIR_W-1:0] pair_re    [NANT] [SMOOTH_TAPS];
  logic signed [     PAIR_W-1:0] pair_im    [NANT] [SMOOTH_TAPS];
  logic signed [     TERM_W-1:0] term_re    [NANT] [SMOOTH_TAPS];
  logic signed [     TERM_W-1:0] term_im    [NANT] [SMOOTH_TAPS];
  logic signed [      FIR_W-1:0] total_re   [NANT];
  logic signed [      FIR_W-1:0] total_im   [NANT];
  smooth_t     [       NANT-1:0] centre_s2;
  smooth_t     [       NANT-1:0] centre_s3;
  smooth_t     [       NANT-1:0] centre_s4;
  smooth_t     [       NANT-1:0] filtered;

  // ramp restore and conversion
  localparam int RESTORE_STAGES = 3 + FP16_FROM_FIXED_LATENCY;
  logic    [RESTORE_STAGES:1] restore_valid;
  slot_t   [RESTORE_STAGES:1] restore_slot;
  phasor_t                    restore_phasor;
  smooth_t [        NANT-1:0] restored;
  logic    [      FP16_W-1:0] half_value     [FP16_PARTS];

  function automatic logic [FP16_W-1:0] clamp_half(logic [FP16_W-1:0] value);
    if (value[14:10] == 5'h1f) begin
      return {value[15], 15'h7bff};
    end
    return value;
  endfunction

  function automatic logic signed [SMOOTH_W-1:0] saturate(logic signed [FIR_SHIFTED_W-1:0] value);
    if (value > SMOOTH_MAX) begin
      return SMOOTH_MAX[SMOOTH_W-1:0];
    end else if (value < SMOOTH_MIN) begin
      return SMOOTH_MIN[SMOOTH_W-1:0];
    end
    return value[SMOOTH_W-1:0];
  endfunction

  // remove the window ramp
  ok_chest_phasor #(
      .PHASE_BITS(PHASE_BITS),
      .PHASOR_W  (PHASOR_W)
  ) u_ramp_phasor (
      .clk(clk),
      .phase(in_phase),
      .cos_out(ramp_phasor.re),
      .sin_out(ramp_phasor.im)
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
  end

  for (genvar a = 0; a < NANT; a++) begin : g_flatten
    ok_cmul #(
        .A_W(SUM_W),
        .B_W(PHASOR_W),
        .OUT_W(SMOOTH_W),
        .SHIFT(PHASOR_FRAC),
        .CONJ_B(1'b0)
    ) u_cmul (
        .clk (clk),
        .en  (1'b1),
        .a_re(sum_s1[a].re),
        .a_im(sum_s1[a].im),
        .b_re(ramp_phasor.re),
        .b_im(ramp_phasor.im),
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
      pair_re[a][0] <= PAIR_W'(taps[CENTRE][a].re);
      pair_im[a][0] <= PAIR_W'(taps[CENTRE][a].im);
      for (int i = 1; i < SMOOTH_TAPS; i++) begin
        pair_re[a][i] <= PAIR_W'(taps[CENTRE-i][a].re) + PAIR_W'(taps[CENTRE+i][a].re);
        pair_im[a][i] <= PAIR_W'(taps[CENTRE-i][a].im) + PAIR_W'(taps[CENTRE+i][a].im);
      end
    end
    centre_s2 <= taps[CENTRE];
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < NANT; a++) begin
      for (int i = 0; i < SMOOTH_TAPS; i++) begin
        term_re[a][i] <= TERM_W'(pair_re[a][i]) * TERM_W'($signed({1'b0, coef[i]}));
        term_im[a][i] <= TERM_W'(pair_im[a][i]) * TERM_W'($signed({1'b0, coef[i]}));
      end
    end
    centre_s3 <= centre_s2;
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < NANT; a++) begin
      total_re[a] <= FIR_W'(term_re[a][0]) + FIR_W'(term_re[a][1]) + FIR_W'(term_re[a][2])
          + FIR_W'(term_re[a][3]) + FIR_HALF;
      total_im[a] <= FIR_W'(term_im[a][0]) + FIR_W'(term_im[a][1]) + FIR_W'(term_im[a][2])
          + FIR_W'(term_im[a][3]) + FIR_HALF;
    end
    centre_s4 <= centre_s3;
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < NANT; a++) begin
      if (smooth_en) begin
        filtered[a].re <= saturate(FIR_SHIFTED_W'(total_re[a] >>> COEF_W));
        filtered[a].im <= saturate(FIR_SHIFTED_W'(total_im[a] >>> COEF_W));
      end else begin
        filtered[a] <= centre_s4[a];
      end
    end
  end

  // restore the ramp
  ok_chest_phasor #(
      .PHASE_BITS(PHASE_BITS),
      .PHASOR_W  (PHASOR_W)
  ) u_restore_phasor (
      .clk(clk),
      .phase(slot[FILTER_STAGES-1].phase),
      .cos_out(restore_phasor.re),
      .sin_out(restore_phasor.im)
  );

  for (genvar a = 0; a < NANT; a++) begin : g_restore
    ok_cmul #(
        .A_W(SMOOTH_W),
        .B_W(PHASOR_W),
        .OUT_W(SMOOTH_W),
        .SHIFT(PHASOR_FRAC),
        .CONJ_B(1'b1)
    ) u_cmul (
        .clk (clk),
        .en  (1'b1),
        .a_re(filtered[a].re),
        .a_im(filtered[a].im),
        .b_re(restore_phasor.re),
        .b_im(restore_phasor.im),
        .p_re(restored[a].re),
        .p_im(restored[a].im)
    );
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

  // binary16 in bin LSB
  for (genvar a = 0; a < NANT; a++) begin : g_half
    ok_fp16_from_fixed_pipe #(
        .IN_W(SMOOTH_W)
    ) u_re (
        .clk(clk),
        .en(1'b1),
        .value(restored[a].re),
        .exponent(-8'(STORE_FRAC)),
        .y(half_value[2*a+1])
    );

    ok_fp16_from_fixed_pipe #(
        .IN_W(SMOOTH_W)
    ) u_im (
        .clk(clk),
        .en(1'b1),
        .value(restored[a].im),
        .exponent(-8'(STORE_FRAC)),
        .y(half_value[2*a])
    );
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
          clamp_half(half_value[part]);
    end
  end

  assign busy = |ramp_valid || shifted || zero_pending || flush_count != '0 || clear_pending
      || |slot_valid || |restore_valid || store_write;

endmodule
