module ok_pilot_bands
  import ok_pkg::*;
#(
    parameter int BANDS = 8,
    parameter int SUM_W = 25,
    parameter int TURNED_W = 30,
    parameter int SLOPE_W = 20
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic add,
    input logic [$clog2(BANDS)-1:0] band,
    input eq_t value,
    input logic start,
    input logic signed [SLOPE_W-1:0] slope,
    input logic [LOG2N_W-1:0] log2n,
    output logic done,
    output logic signed [TURNED_W-1:0] turned_re,
    output logic signed [TURNED_W-1:0] turned_im
);

  localparam int BAND_W = $clog2(BANDS);
  localparam int PAIRS = BANDS / 2;
  localparam int PAIR_W = $clog2(PAIRS);
  localparam int CENTRE_W = PAIR_W + 2;
  localparam int TURN_W = 24;
  localparam int TABLE_BITS = 10;
  localparam int TABLE_W = 16;
  localparam int TABLE_FRAC = 14;
  localparam int FOLD_W = SUM_W + 1;
  localparam int PRODUCT_W = FOLD_W + TABLE_W;
  localparam int PAIR_SUM_W = PRODUCT_W + 1;
  localparam int ROTATED_W = SUM_W + 2;
  localparam int STAGES = 4;
  localparam logic [TURN_W-1:0] TABLE_HALF = TURN_W'(1) << (TURN_W - TABLE_BITS - 1);
  localparam logic signed [PAIR_SUM_W-1:0] PRODUCT_HALF = PAIR_SUM_W'(1) <<< (TABLE_FRAC - 1);

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [FOLD_W-1:0] fold_t;

  // band sums
  sum_t band_re[BANDS];
  sum_t band_im[BANDS];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int b = 0; b < BANDS; b++) begin
        band_re[b] <= '0;
        band_im[b] <= '0;
      end
    end else if (add) begin
      band_re[band] <= band_re[band] + SUM_W'(value.re);
      band_im[band] <= band_im[band] + SUM_W'(value.im);
    end
  end

  // bands BANDS/2 + p and BANDS/2 - 1 - p share one turn of opposite sign, pair 0 in the start cycle
  logic issuing;
  logic [PAIR_W-1:0] next_pair;
  logic issue;
  logic [PAIR_W-1:0] issue_pair;
  logic [STAGES-1:0] stage_valid;
  logic [PAIR_W-1:0] stage_pair[STAGES];

  assign issue = start || issuing;
  assign issue_pair = start ? '0 : next_pair;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing <= 1'b0;
      next_pair <= '0;
      stage_valid <= '0;
    end else begin
      if (issue) begin
        next_pair <= issue_pair + 1'b1;
        issuing   <= issue_pair != PAIR_W'(PAIRS - 1);
      end
      stage_valid <= {stage_valid[STAGES-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    stage_pair[0] <= issue_pair;
    for (int s = 1; s < STAGES; s++) begin
      stage_pair[s] <= stage_pair[s-1];
    end
  end

  // turn of the upper band: slope (2p + 1) N / 16, 2^24 per turn, rounded to the table's phase
  logic signed [CENTRE_W-1:0] centre;
  logic [TURN_W-1:0] centre_turn;
  // the bits below the table's phase only carry the rounding
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TURN_W-1:0] band_turn;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TABLE_BITS-1:0] table_phase;

  assign centre = CENTRE_W'({1'b0, issue_pair, 1'b1});
  assign centre_turn = TURN_W'(slope) * TURN_W'(centre);
  assign band_turn = (centre_turn << (log2n - LOG2N_W'(4))) + TABLE_HALF;

  always_ff @(posedge clk) begin
    table_phase <= band_turn[TURN_W-1-:TABLE_BITS];
  end

  logic signed [TABLE_W-1:0] cosine;
  logic signed [TABLE_W-1:0] sine;

  ok_sincos #(
      .PHASE_BITS(TABLE_BITS),
      .OUT_W(TABLE_W),
      .FRAC(TABLE_FRAC)
  ) u_table (
      .clk(clk),
      .phase(table_phase),
      .cosine(cosine),
      .sine(sine)
  );

  // sum and difference of the pair, taken with the table
  logic [BAND_W-1:0] upper;
  logic [BAND_W-1:0] lower;
  fold_t sum_re;
  fold_t sum_im;
  fold_t difference_re;
  fold_t difference_im;

  assign upper = BAND_W'(PAIRS) + BAND_W'(stage_pair[0]);
  assign lower = BAND_W'(PAIRS - 1) - BAND_W'(stage_pair[0]);

  always_ff @(posedge clk) begin
    sum_re <= FOLD_W'(band_re[upper]) + FOLD_W'(band_re[lower]);
    sum_im <= FOLD_W'(band_im[upper]) + FOLD_W'(band_im[lower]);
    difference_re <= FOLD_W'(band_re[upper]) - FOLD_W'(band_re[lower]);
    difference_im <= FOLD_W'(band_im[upper]) - FOLD_W'(band_im[lower]);
  end

  // upper e^-j(turn) + lower e^+j(turn), products then rounded sums
  logic signed [ PRODUCT_W-1:0] sum_re_cosine;
  logic signed [ PRODUCT_W-1:0] sum_im_cosine;
  logic signed [ PRODUCT_W-1:0] difference_re_sine;
  logic signed [ PRODUCT_W-1:0] difference_im_sine;
  logic signed [PAIR_SUM_W-1:0] pair_re;
  logic signed [PAIR_SUM_W-1:0] pair_im;
  logic signed [ ROTATED_W-1:0] rotated_re;
  logic signed [ ROTATED_W-1:0] rotated_im;

  always_ff @(posedge clk) begin
    sum_re_cosine <= sum_re * cosine;
    sum_im_cosine <= sum_im * cosine;
    difference_re_sine <= difference_re * sine;
    difference_im_sine <= difference_im * sine;
  end

  assign pair_re = PAIR_SUM_W'(sum_re_cosine) + PAIR_SUM_W'(difference_im_sine) + PRODUCT_HALF;
  assign pair_im = PAIR_SUM_W'(sum_im_cosine) - PAIR_SUM_W'(difference_re_sine) + PRODUCT_HALF;

  always_ff @(posedge clk) begin
    rotated_re <= ROTATED_W'(pair_re >>> TABLE_FRAC);
    rotated_im <= ROTATED_W'(pair_im >>> TABLE_FRAC);
  end

  // turned sum
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      turned_re <= '0;
      turned_im <= '0;
      done <= 1'b0;
    end else begin
      done <= stage_valid[STAGES-1] && stage_pair[STAGES-1] == PAIR_W'(PAIRS - 1);
      if (stage_valid[STAGES-1]) begin
        turned_re <= turned_re + TURNED_W'(rotated_re);
        turned_im <= turned_im + TURNED_W'(rotated_im);
      end
    end
  end

endmodule
