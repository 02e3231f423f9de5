module ok_detect_sums
  import ok_pkg::*;
#(
    parameter int PRODUCT_W   = 2 * SAMPLE_W + 1,
    parameter int CORR_SUM_W  = CORR_W - 1,
    parameter int POWER_SUM_W = CORR_W - 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          sample_valid,
    input  logic                          restart,
    input  logic                          use_lag_one,
    input  logic                          use_lag_two,
    input  sample_t                       current,
    input  sample_t                       lag_one,
    input  sample_t                       lag_two,
    output logic signed [ CORR_SUM_W-1:0] corr_re,
    output logic signed [ CORR_SUM_W-1:0] corr_im,
    output logic        [POWER_SUM_W-1:0] power
);

  localparam int CMUL_LATENCY = 3;
  localparam int SQUARE_W = 2 * SAMPLE_W - 1;
  localparam int ENERGY_W = 2 * SAMPLE_W;

  typedef struct packed {
    logic restart;
    logic add_corr;
    logic subtract;
  } step_t;

  logic second;
  sample_t held_lag_one;
  sample_t held_lag_two;
  logic held_use_lag_two;
  sample_t multiplicand;
  sample_t multiplier;
  sample_t squared;
  logic signed [PRODUCT_W-1:0] product_re;
  logic signed [PRODUCT_W-1:0] product_im;
  logic [SQUARE_W-1:0] square_re;
  logic [SQUARE_W-1:0] square_im;
  logic [ENERGY_W-1:0] energy;
  logic [ENERGY_W-1:0] energy_q;
  logic [CMUL_LATENCY-1:0] first_valid;
  logic [CMUL_LATENCY-1:0] second_valid;
  step_t [CMUL_LATENCY-1:0] step;

  // the multiplier takes the new term, then the term leaving the window, in back-to-back cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second <= 1'b0;
    end else begin
      second <= sample_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_valid) begin
      held_lag_one <= lag_one;
      held_lag_two <= lag_two;
      held_use_lag_two <= use_lag_two;
    end
  end

  assign multiplicand = second ? held_lag_one : current;
  assign multiplier = second ? held_lag_two : lag_one;
  assign squared = second ? held_lag_two : current;

  ok_cmul #(
      .A_W(SAMPLE_W),
      .B_W(SAMPLE_W),
      .OUT_W(PRODUCT_W),
      .SHIFT(0),
      .CONJ_B(1'b1)
  ) u_product (
      .clk (clk),
      .en  (1'b1),
      .a_re(multiplicand.re),
      .a_im(multiplicand.im),
      .b_re(multiplier.re),
      .b_im(multiplier.im),
      .p_re(product_re),
      .p_im(product_im)
  );

  // energy, matched to the multiplier latency
  always_ff @(posedge clk) begin
    square_re <= SQUARE_W'(squared.re * squared.re);
    square_im <= SQUARE_W'(squared.im * squared.im);
    energy <= ENERGY_W'(square_re) + ENERGY_W'(square_im);
    energy_q <= energy;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_valid  <= '0;
      second_valid <= '0;
    end else begin
      first_valid  <= {first_valid[CMUL_LATENCY-2:0], sample_valid};
      second_valid <= {second_valid[CMUL_LATENCY-2:0], second};
    end
  end

  always_ff @(posedge clk) begin
    step <= {
      step[CMUL_LATENCY-2:0],
      sample_valid ? step_t
'{restart: restart, add_corr: use_lag_one, subtract: use_lag_two}
      : step_t
'{restart: 1'b0, add_corr: 1'b0, subtract: held_use_lag_two}
    };
  end

  // moving sums, exact
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_re <= '0;
      corr_im <= '0;
      power   <= '0;
    end else if (first_valid[CMUL_LATENCY-1]) begin
      if (step[CMUL_LATENCY-1].restart) begin
        corr_re <= '0;
        corr_im <= '0;
        power   <= POWER_SUM_W'(energy_q);
      end else begin
        if (step[CMUL_LATENCY-1].add_corr) begin
          corr_re <= corr_re + CORR_SUM_W'(product_re);
          corr_im <= corr_im + CORR_SUM_W'(product_im);
        end
        power <= power + POWER_SUM_W'(energy_q);
      end
    end else if (second_valid[CMUL_LATENCY-1] && step[CMUL_LATENCY-1].subtract) begin
      corr_re <= corr_re - CORR_SUM_W'(product_re);
      corr_im <= corr_im - CORR_SUM_W'(product_im);
      power   <= power - POWER_SUM_W'(energy_q);
    end
  end

endmodule
