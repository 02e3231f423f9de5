module ok_detect_sums
  import ok_pkg::*;
#(
    parameter int PRODUCT_W = 2 * SAMPLE_W + 1,
    parameter int SUM_W     = CORR_W,
    parameter int SEGMENT_W = 12
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    sample_valid,
    input  logic                    restart,
    input  logic                    use_lag_one,
    input  logic                    use_lag_two,
    input  logic                    two_antennas,
    input  sample_t     [ NANT-1:0] current,
    input  sample_t     [ NANT-1:0] lag_one,
    input  sample_t     [ NANT-1:0] lag_two,
    output logic signed [SUM_W-1:0] corr_re,
    output logic signed [SUM_W-1:0] corr_im,
    output logic        [SUM_W-1:0] power
);

  localparam int SLOTS = 4;
  localparam int CMUL_LATENCY = 3;

  // Four multiplier slots per sample, so the sums of both antennas go through one accumulator
  // each. Antenna 1 runs its slots half a sample behind antenna 0 to keep the two from feeding an
  // accumulator in the same cycle.
  typedef enum logic [1:0] {
    SLOT_CORR_ADD,
    SLOT_CORR_DROP,
    SLOT_POWER_ADD,
    SLOT_POWER_DROP
  } slot_e;

  typedef struct packed {
    logic restart;
    logic use_lag_one;
    logic use_lag_two;
    logic two;
  } flags_t;

  typedef struct packed {
    logic clear;
    logic subtract;
    logic first_half;
  } step_t;

  logic [SLOTS-1:1] slot_valid;
  sample_t [NANT-1:0] held_current;
  sample_t [NANT-1:0] held_lag_one;
  sample_t [NANT-1:0] held_lag_two;
  flags_t held_flags;
  flags_t flags;
  flags_t slot_flags;
  sample_t [NANT-1:0] now_current;
  sample_t [NANT-1:0] now_lag_one;
  sample_t [NANT-1:0] now_lag_two;
  logic [1:0] slot_index;
  logic slot_active;
  slot_e [NANT-1:0] slot;
  logic [NANT-1:0] enabled;
  sample_t [NANT-1:0] multiplicand;
  sample_t [NANT-1:0] multiplier;
  sample_t [NANT-1:0] operand_a;
  sample_t [NANT-1:0] operand_b;
  step_t step;
  step_t [CMUL_LATENCY:0] step_delay;
  logic [CMUL_LATENCY:0] step_valid;
  logic signed [NANT-1:0][PRODUCT_W-1:0] product_re;
  logic signed [NANT-1:0][PRODUCT_W-1:0] product_im;
  step_t arriving;
  logic signed [PRODUCT_W-1:0] corr_in_re;
  logic signed [PRODUCT_W-1:0] corr_in_im;
  logic signed [PRODUCT_W-1:0] power_in;
  logic [SUM_W-1:0] corr_sum_re;
  logic [SUM_W-1:0] corr_sum_im;

  // slot 0 takes the live beat, slots 1 to 3 the held copy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
    end else begin
      slot_valid <= {slot_valid[SLOTS-2:1], sample_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (sample_valid) begin
      held_current <= current;
      held_lag_one <= lag_one;
      held_lag_two <= lag_two;
      held_flags   <= flags;
    end
  end

  assign flags = '{
          restart: restart,
          use_lag_one: use_lag_one,
          use_lag_two: use_lag_two,
          two: two_antennas
      };

  always_comb begin
    slot_index = '0;
    for (int index = 1; index < SLOTS; index++) begin
      if (slot_valid[index]) begin
        slot_index = 2'(index);
      end
    end
  end

  assign slot_active = sample_valid || slot_valid != '0;
  assign now_current = sample_valid ? current : held_current;
  assign now_lag_one = sample_valid ? lag_one : held_lag_one;
  assign now_lag_two = sample_valid ? lag_two : held_lag_two;
  assign slot_flags  = sample_valid ? flags : held_flags;

  // operands, registered ahead of the multipliers
  for (genvar antenna = 0; antenna < NANT; antenna++) begin : g_operand
    assign slot[antenna] = slot_e'(antenna == 0 ? slot_index : slot_index ^ 2'b10);

    always_comb begin
      unique case (slot[antenna])
        SLOT_CORR_ADD: begin
          multiplicand[antenna] = now_current[antenna];
          multiplier[antenna] = now_lag_one[antenna];
          enabled[antenna] = slot_flags.use_lag_one;
        end
        SLOT_CORR_DROP: begin
          multiplicand[antenna] = now_lag_one[antenna];
          multiplier[antenna] = now_lag_two[antenna];
          enabled[antenna] = slot_flags.use_lag_two;
        end
        SLOT_POWER_ADD: begin
          multiplicand[antenna] = now_current[antenna];
          multiplier[antenna] = now_current[antenna];
          enabled[antenna] = 1'b1;
        end
        default: begin
          multiplicand[antenna] = now_lag_two[antenna];
          multiplier[antenna] = now_lag_two[antenna];
          enabled[antenna] = slot_flags.use_lag_two;
        end
      endcase
      if (antenna != 0 && !slot_flags.two) begin
        enabled[antenna] = 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      operand_a[antenna] <= enabled[antenna] ? multiplicand[antenna] : '0;
      operand_b[antenna] <= enabled[antenna] ? multiplier[antenna] : '0;
    end

    ok_cmul #(
        .A_W(SAMPLE_W),
        .B_W(SAMPLE_W),
        .OUT_W(PRODUCT_W),
        .SHIFT(0),
        .CONJ_B(1'b1)
    ) u_product (
        .clk (clk),
        .en  (1'b1),
        .a_re(operand_a[antenna].re),
        .a_im(operand_a[antenna].im),
        .b_re(operand_b[antenna].re),
        .b_im(operand_b[antenna].im),
        .p_re(product_re[antenna]),
        .p_im(product_im[antenna])
    );
  end

  // accumulator steps, carried along with the products
  // the products that leave a window come in the odd slots
  assign step = '{
          clear: sample_valid && slot_flags.restart,
          subtract: slot_index[0],
          first_half: !slot_index[1]
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_valid <= '0;
    end else begin
      step_valid <= {step_valid[CMUL_LATENCY-1:0], slot_active};
    end
  end

  always_ff @(posedge clk) begin
    step_delay <= {step_delay[CMUL_LATENCY-1:0], step};
  end

  assign arriving   = step_delay[CMUL_LATENCY];
  assign corr_in_re = arriving.first_half ? product_re[0] : product_re[NANT-1];
  assign corr_in_im = arriving.first_half ? product_im[0] : product_im[NANT-1];
  assign power_in   = arriving.first_half ? product_re[NANT-1] : product_re[0];

  ok_detect_accumulator #(
      .VALUE_W  (PRODUCT_W),
      .SUM_W    (SUM_W),
      .SEGMENT_W(SEGMENT_W)
  ) u_corr_re (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(step_valid[CMUL_LATENCY]),
      .clear(arriving.clear),
      .subtract(arriving.subtract),
      .value(corr_in_re),
      .sum(corr_sum_re)
  );

  ok_detect_accumulator #(
      .VALUE_W  (PRODUCT_W),
      .SUM_W    (SUM_W),
      .SEGMENT_W(SEGMENT_W)
  ) u_corr_im (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(step_valid[CMUL_LATENCY]),
      .clear(arriving.clear),
      .subtract(arriving.subtract),
      .value(corr_in_im),
      .sum(corr_sum_im)
  );

  ok_detect_accumulator #(
      .VALUE_W  (PRODUCT_W),
      .SUM_W    (SUM_W),
      .SEGMENT_W(SEGMENT_W)
  ) u_power (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(step_valid[CMUL_LATENCY]),
      .clear(arriving.clear),
      .subtract(arriving.subtract),
      .value(power_in),
      .sum(power)
  );

  assign corr_re = $signed(corr_sum_re);
  assign corr_im = $signed(corr_sum_im);

endmodule
