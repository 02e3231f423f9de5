module ok_framer_phase_eval
  import ok_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic [PHASE_W-1:0] in_base,
    input logic signed [PHASE_W-1:0] in_freq,
    input index_t in_distance,

    output logic out_valid,
    output logic [PHASE_W-1:0] out_phase
);

  localparam int HALF_W = PHASE_W / 2;

  logic [PHASE_W-1:0] base_held;
  logic [PHASE_W-1:0] freq_held;
  index_t distance_held;
  logic [PHASE_W-1:0] base_delayed;
  logic [PHASE_W-1:0] low_product;
  logic [HALF_W-1:0] cross_freq;
  logic [HALF_W-1:0] cross_distance;
  logic [1:0] stage_valid;

  // base + freq * distance modulo 2^32 from three 16 x 16 products
  always_ff @(posedge clk) begin
    base_held <= in_base;
    freq_held <= in_freq;
    distance_held <= in_distance;
    low_product <= freq_held[HALF_W-1:0] * distance_held[HALF_W-1:0];
    cross_freq <= HALF_W'(freq_held[PHASE_W-1:HALF_W] * distance_held[HALF_W-1:0]);
    cross_distance <= HALF_W'(freq_held[HALF_W-1:0] * distance_held[PHASE_W-1:HALF_W]);
    base_delayed <= base_held;
    out_phase <= base_delayed + low_product + {cross_freq + cross_distance, HALF_W'(0)};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      out_valid   <= 1'b0;
    end else begin
      stage_valid <= {stage_valid[0], in_valid};
      out_valid   <= stage_valid[1];
    end
  end

endmodule
