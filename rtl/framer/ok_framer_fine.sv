module ok_framer_fine
  import ok_pkg::*;
#(
    parameter int SUM_W = 40
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic signed [SUM_W-1:0] in_re,
    input logic signed [SUM_W-1:0] in_im,
    input logic signed [PHASE_W-1:0] in_coarse,
    input logic [LOG2N_W-1:0] in_log2n,

    output logic out_valid,
    output logic signed [PHASE_W-1:0] out_freq
);

  localparam int CORDIC_W = 18;
  localparam int ANGLE_W = 16;
  localparam int KEEP_W = CORDIC_W - 3;
  localparam int SHIFT_W = $clog2(SUM_W);

  // normalize so that the larger part has its leading one at bit KEEP_W - 1
  logic [SUM_W-1:0] spread;
  logic signed [SUM_W-1:0] held_re;
  logic signed [SUM_W-1:0] held_im;
  logic [SHIFT_W-1:0] shift;
  logic signed [CORDIC_W-1:0] cordic_x;
  logic signed [CORDIC_W-1:0] cordic_y;
  logic [2:0] stage_valid;

  function automatic logic [SHIFT_W-1:0] shift_for(logic [SUM_W-1:0] bits);
    logic [SHIFT_W-1:0] result;
    result = '0;
    for (int position = KEEP_W; position < SUM_W; position++) begin
      if (bits[position]) begin
        result = SHIFT_W'(position - KEEP_W + 1);
      end
    end
    return result;
  endfunction

  always_ff @(posedge clk) begin
    if (in_valid) begin
      spread  <= (in_re < 0 ? ~in_re : in_re) | (in_im < 0 ? ~in_im : in_im);
      held_re <= in_re;
      held_im <= in_im;
    end
    shift <= shift_for(spread);
    cordic_x <= CORDIC_W'(held_re >>> shift);
    cordic_y <= CORDIC_W'(held_im >>> shift);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[1:0], in_valid};
    end
  end

  // angle in turns
  logic angle_valid;
  logic signed [ANGLE_W-1:0] angle;

  ok_framer_angle #(
      .IN_W(CORDIC_W),
      .ANGLE_W(ANGLE_W)
  ) u_angle (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(stage_valid[2]),
      .x(cordic_x),
      .y(cordic_y),
      .out_valid(angle_valid),
      .angle(angle)
  );

  // lag-N phase less the coarse rotation over N samples
  localparam int SUM_SEGMENT_W = 8;

  logic signed [PHASE_W-1:0] residual;
  logic residual_valid;
  logic signed [PHASE_W-1:0] rounding;
  logic signed [PHASE_W-1:0] coarse_turn;
  logic [PHASE_W-1:0] residual_next;
  logic [PHASE_W-1:0] rounded;

  // the coarse word and the size hold for the whole angle, so their terms are registered
  always_ff @(posedge clk) begin
    coarse_turn <= in_coarse <<< in_log2n;
    rounding <= PHASE_W'(1) <<< (in_log2n - 1'b1);
  end

  ok_segmented_adder #(
      .WIDTH(PHASE_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_residual (
      .a({angle, (PHASE_W - ANGLE_W)'(0)}),
      .b(~coarse_turn),
      .carry_in(1'b1),
      .sum(residual_next)
  );

  always_ff @(posedge clk) begin
    if (angle_valid) begin
      residual <= $signed(residual_next);
    end
  end

  ok_segmented_adder #(
      .WIDTH(PHASE_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_rounded (
      .a(residual),
      .b(rounding),
      .carry_in(1'b0),
      .sum(rounded)
  );

  always_ff @(posedge clk) begin
    if (residual_valid) begin
      out_freq <= $signed(rounded) >>> in_log2n;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      residual_valid <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      residual_valid <= angle_valid;
      out_valid <= residual_valid;
    end
  end

endmodule
