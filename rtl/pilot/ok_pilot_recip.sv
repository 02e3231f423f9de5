module ok_pilot_recip #(
    parameter int VALUE_W = 37,
    parameter int RECIPROCAL_W = 26
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [VALUE_W-1:0] value,
    output logic busy,
    output logic [RECIPROCAL_W-1:0] recip
);

  localparam int STEPS = RECIPROCAL_W / 2;
  localparam int STEP_W = $clog2(STEPS + 1);
  localparam int REMAINDER_W = VALUE_W;
  localparam int TRIAL_W = VALUE_W + 3;

  logic [STEP_W-1:0] steps;
  logic [VALUE_W-1:0] divisor;
  logic [VALUE_W+1:0] triple;
  logic [VALUE_W+1:0] triple_next;
  logic [REMAINDER_W-1:0] remainder;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy  <= 1'b0;
      steps <= '0;
    end else if (start) begin
      busy  <= 1'b1;
      steps <= STEP_W'(STEPS);
    end else if (busy) begin
      steps <= steps - 1'b1;
      busy  <= steps != STEP_W'(1);
    end
  end

  ok_segmented_adder #(
      .WIDTH(VALUE_W + 2)
  ) u_triple (
      .a({2'b0, value}),
      .b({1'b0, value, 1'b0}),
      .carry_in(1'b0),
      .sum(triple_next)
  );

  // radix-4 restoring division of 2^(VALUE_W + RECIPROCAL_W - 2) by a value in
  // [2^(VALUE_W-1), 2^VALUE_W), with the three trial differences formed side by side
  logic [TRIAL_W-1:0] shifted;
  logic [TRIAL_W-1:0] trial[1:3];

  assign shifted = TRIAL_W'({remainder, 2'b00});

  ok_segmented_adder #(
      .WIDTH(TRIAL_W)
  ) u_once (
      .a(shifted),
      .b(~TRIAL_W'(divisor)),
      .carry_in(1'b1),
      .sum(trial[1])
  );

  ok_segmented_adder #(
      .WIDTH(TRIAL_W)
  ) u_twice (
      .a(shifted),
      .b(~TRIAL_W'({divisor, 1'b0})),
      .carry_in(1'b1),
      .sum(trial[2])
  );

  ok_segmented_adder #(
      .WIDTH(TRIAL_W)
  ) u_thrice (
      .a(shifted),
      .b(~TRIAL_W'(triple)),
      .carry_in(1'b1),
      .sum(trial[3])
  );

  always_ff @(posedge clk) begin
    if (start) begin
      divisor <= value;
      triple <= triple_next;
      remainder <= REMAINDER_W'(1) << (VALUE_W - 2);
      recip <= '0;
    end else if (busy) begin
      if (!trial[3][TRIAL_W-1]) begin
        remainder <= REMAINDER_W'(trial[3]);
        recip <= {recip[RECIPROCAL_W-3:0], 2'd3};
      end else if (!trial[2][TRIAL_W-1]) begin
        remainder <= REMAINDER_W'(trial[2]);
        recip <= {recip[RECIPROCAL_W-3:0], 2'd2};
      end else if (!trial[1][TRIAL_W-1]) begin
        remainder <= REMAINDER_W'(trial[1]);
        recip <= {recip[RECIPROCAL_W-3:0], 2'd1};
      end else begin
        remainder <= REMAINDER_W'(shifted);
        recip <= {recip[RECIPROCAL_W-3:0], 2'd0};
      end
    end
  end

endmodule
