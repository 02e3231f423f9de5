module ok_pilot_phase
  import ok_pkg::*;
#(
    parameter int FREQ_W = 12,
    parameter int ANGLE_W = 16,
    parameter int UNWRAP_W = 24,
    parameter int PHASE_SUM_W = 32,
    parameter int MOMENT_W = 42
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic add,
    input logic [LOG2N_W-1:0] log2n,
    input logic signed [FREQ_W-1:0] freq,
    input eq_t value,
    output logic signed [ANGLE_W-1:0] first_angle,
    output logic signed [PHASE_SUM_W-1:0] phase_sum,
    output logic signed [MOMENT_W-1:0] moment,
    output logic doubtful
);

  localparam int CORDIC_ITERATIONS = 16;
  localparam int CORDIC_LATENCY = CORDIC_ITERATIONS + 2;
  localparam int TERM_W = FREQ_W + UNWRAP_W;
  localparam int SMALL_LOG2N = 7;
  localparam logic signed [ANGLE_W-1:0] DOUBT = ANGLE_W'(3 << (ANGLE_W - 3));

  // angle of every pilot, its frequency index alongside
  logic angle_valid;
  logic signed [ANGLE_W-1:0] angle;
  // the angles alone are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [EQ_W:0] magnitude;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [FREQ_W-1:0] freq_delay[CORDIC_LATENCY];

  ok_cordic #(
      .IN_W(EQ_W),
      .ANGLE_W(ANGLE_W),
      .ITERATIONS(CORDIC_ITERATIONS)
  ) u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .in_valid(add),
      .x(value.re),
      .y(value.im),
      .out_valid(angle_valid),
      .angle(angle),
      .mag(magnitude)
  );

  always_ff @(posedge clk) begin
    freq_delay[0] <= freq;
    for (int i = 1; i < CORDIC_LATENCY; i++) begin
      freq_delay[i] <= freq_delay[i-1];
    end
  end

  // angle against the first pilot
  logic have_first;
  logic offset_valid;
  logic signed [ANGLE_W-1:0] offset;
  logic signed [FREQ_W-1:0] offset_freq;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      have_first   <= 1'b0;
      offset_valid <= 1'b0;
    end else begin
      offset_valid <= angle_valid;
      if (angle_valid) begin
        have_first <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (angle_valid) begin
      offset <= have_first ? angle - first_angle : '0;
      offset_freq <= freq_delay[CORDIC_LATENCY-1];
      if (!have_first) begin
        first_angle <= angle;
      end
    end
  end

  // unwrap against the reference, which takes half of each error from N = 256 on
  logic signed [ANGLE_W-1:0] error;
  logic signed [UNWRAP_W-1:0] error_wide;
  logic signed [UNWRAP_W-1:0] reference;
  logic unwrapped_valid;
  logic signed [UNWRAP_W-1:0] unwrapped;
  logic signed [FREQ_W-1:0] unwrapped_freq;

  assign error = offset - reference[ANGLE_W-1:0];
  assign error_wide = UNWRAP_W'(error);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      reference <= '0;
      unwrapped_valid <= 1'b0;
      doubtful <= 1'b0;
    end else begin
      unwrapped_valid <= offset_valid;
      if (offset_valid) begin
        if (log2n > LOG2N_W'(SMALL_LOG2N)) begin
          reference <= reference + (error_wide >>> 1);
        end else begin
          reference <= reference + error_wide;
        end
        if (error >= DOUBT || error <= -DOUBT) begin
          doubtful <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (offset_valid) begin
      unwrapped <= reference + error_wide;
      unwrapped_freq <= offset_freq;
    end
  end

  // phase sum, and the moment sum of the products k f
  localparam int TERM_LATENCY = 3;

  logic [TERM_LATENCY-1:0] term_valid;
  logic signed [TERM_W-1:0] term;
  logic signed [PHASE_SUM_W-1:0] phase_sum_next;
  logic signed [MOMENT_W-1:0] moment_next;

  ok_pilot_product #(
      .A_W(UNWRAP_W),
      .B_W(FREQ_W)
  ) u_term (
      .clk(clk),
      .a(unwrapped),
      .b(unwrapped_freq),
      .product(term)
  );

  ok_segmented_adder #(
      .WIDTH(PHASE_SUM_W)
  ) u_phase_sum (
      .a(phase_sum),
      .b(PHASE_SUM_W'(unwrapped)),
      .carry_in(1'b0),
      .sum(phase_sum_next)
  );

  ok_segmented_adder #(
      .WIDTH(MOMENT_W)
  ) u_moment (
      .a(moment),
      .b(MOMENT_W'(term)),
      .carry_in(1'b0),
      .sum(moment_next)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      term_valid <= '0;
      phase_sum <= '0;
      moment <= '0;
    end else begin
      term_valid <= {term_valid[TERM_LATENCY-2:0], unwrapped_valid};
      if (unwrapped_valid) begin
        phase_sum <= phase_sum_next;
      end
      if (term_valid[TERM_LATENCY-1]) begin
        moment <= moment_next;
      end
    end
  end

endmodule
