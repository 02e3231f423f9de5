module ok_chest_convert
  import ok_pkg::*;
  import ok_chest_pkg::*;
(
    input logic clk,

    input  logic signed [CONVERT_W-1:0] value   [CONVERT_PARTS],
    input  logic signed [          7:0] exponent,
    output logic        [  STORE_W-1:0] half,

    input  logic        [      STORE_W-1:0] word,
    output logic signed [REFRESH_FIX_W-1:0] fixed[CONVERT_PARTS]
);

  for (genvar part = 0; part < CONVERT_PARTS; part++) begin : g_part
    ok_fp16_from_fixed_pipe #(
        .IN_W(CONVERT_W)
    ) u_from_fixed (
        .clk(clk),
        .en(1'b1),
        .value(value[part]),
        .exponent(exponent),
        .y(half[part*FP16_W+:FP16_W])
    );

    ok_fp16_to_fixed_pipe #(
        .OUT_W(REFRESH_FIX_W),
        .FRAC (REFRESH_FRAC)
    ) u_to_fixed (
        .clk(clk),
        .en (1'b1),
        .a  (word[part*FP16_W+:FP16_W]),
        .y  (fixed[part])
    );
  end

endmodule
