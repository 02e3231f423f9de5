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
  localparam int QUARTER_W = PHASE_W / 4;
  localparam int SUM_SEGMENT_W = 8;

  typedef logic [PHASE_W-1:0] word_t;

  function automatic word_t carry_save_sum(word_t a, word_t b, word_t c);
    return a ^ b ^ c;
  endfunction

  function automatic word_t carry_save_carry(word_t a, word_t b, word_t c);
    return ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  logic [PHASE_W-1:0] base_held;
  logic [PHASE_W-1:0] freq_held;
  index_t distance_held;
  logic [PHASE_W-1:0] base_delayed;
  logic [HALF_W-1:0] low_low;
  logic [HALF_W-1:0] low_high;
  logic [HALF_W-1:0] high_low;
  logic [HALF_W-1:0] high_high;
  logic [HALF_W-1:0] cross_freq;
  logic [HALF_W-1:0] cross_distance;
  logic [1:0] stage_valid;

  // base + freq * distance modulo 2^32, with the low 16 x 16 product taken as four 8 x 8 products
  // so that no stage holds a whole multiplier and its carry chain
  always_ff @(posedge clk) begin
    base_held <= in_base;
    freq_held <= in_freq;
    distance_held <= in_distance;
    low_low <= freq_held[QUARTER_W-1:0] * distance_held[QUARTER_W-1:0];
    low_high <= freq_held[QUARTER_W-1:0] * distance_held[HALF_W-1:QUARTER_W];
    high_low <= freq_held[HALF_W-1:QUARTER_W] * distance_held[QUARTER_W-1:0];
    high_high <= freq_held[HALF_W-1:QUARTER_W] * distance_held[HALF_W-1:QUARTER_W];
    cross_freq <= HALF_W'(freq_held[PHASE_W-1:HALF_W] * distance_held[HALF_W-1:0]);
    cross_distance <= HALF_W'(freq_held[HALF_W-1:0] * distance_held[PHASE_W-1:HALF_W]);
    base_delayed <= base_held;
  end

  // seven terms in four carry-save rows and one carry-select sum
  word_t term[7];
  word_t row_sum[4];
  word_t row_carry[4];
  word_t phase_sum;

  assign term[0] = base_delayed;
  assign term[1] = word_t'(low_low);
  assign term[2] = word_t'(low_high) << QUARTER_W;
  assign term[3] = word_t'(high_low) << QUARTER_W;
  assign term[4] = word_t'(high_high) << HALF_W;
  assign term[5] = word_t'(cross_freq) << HALF_W;
  assign term[6] = word_t'(cross_distance) << HALF_W;

  assign row_sum[0] = carry_save_sum(term[0], term[1], term[2]);
  assign row_carry[0] = carry_save_carry(term[0], term[1], term[2]);
  assign row_sum[1] = carry_save_sum(term[3], term[4], term[5]);
  assign row_carry[1] = carry_save_carry(term[3], term[4], term[5]);
  assign row_sum[2] = carry_save_sum(row_sum[0], row_carry[0], row_sum[1]);
  assign row_carry[2] = carry_save_carry(row_sum[0], row_carry[0], row_sum[1]);
  assign row_sum[3] = carry_save_sum(row_sum[2], row_carry[2], row_carry[1]);
  assign row_carry[3] = carry_save_carry(row_sum[2], row_carry[2], row_carry[1]);

  word_t last_sum;
  word_t last_carry;

  assign last_sum   = carry_save_sum(row_sum[3], row_carry[3], term[6]);
  assign last_carry = carry_save_carry(row_sum[3], row_carry[3], term[6]);

  ok_segmented_adder #(
      .WIDTH(PHASE_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_phase (
      .a(last_sum),
      .b(last_carry),
      .carry_in(1'b0),
      .sum(phase_sum)
  );

  always_ff @(posedge clk) begin
    out_phase <= phase_sum;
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
