module ok_framer_lag_sum
  import ok_pkg::*;
#(
    parameter int SUM_W = 40
) (
    input logic   clk,
    input logic   rst_n,
    input logic   clear,
    input logic   two_ant,
    input index_t length,

    input index_t index,
    input sample_t [NANT-1:0] sample,
    input logic late_write,
    input logic product_start,

    output logic busy,
    output logic sum_valid,
    output index_t sum_at,
    output logic signed [SUM_W-1:0] sum_re,
    output logic signed [SUM_W-1:0] sum_im
);

  localparam int WORD = 4;
  localparam int PRODUCT_W = 2 * SAMPLE_W + 1;
  localparam int CMUL_LATENCY = 3;
  localparam int SUM_SEGMENT_W = 8;

  // lag-N products on raw samples
  sample_t [NANT-1:0] late[WORD];
  logic [CMUL_LATENCY-1:0] product_valid;
  index_t product_index[CMUL_LATENCY];
  logic signed [NANT-1:0][PRODUCT_W-1:0] product_re;
  logic signed [NANT-1:0][PRODUCT_W-1:0] product_im;
  index_t sum_index;

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_sum_index (
      .a(index),
      .b(length),
      .carry_in(1'b0),
      .sum(sum_index)
  );

  always_ff @(posedge clk) begin
    if (late_write) begin
      late[index[1:0]] <= sample;
    end
  end

  for (genvar a = 0; a < NANT; a++) begin : g_lag
    ok_cmul #(
        .A_W(SAMPLE_W),
        .B_W(SAMPLE_W),
        .OUT_W(PRODUCT_W),
        .SHIFT(0),
        .CONJ_B(1'b1)
    ) u_product (
        .clk (clk),
        .en  (1'b1),
        .a_re(late[index[1:0]][a].re),
        .a_im(late[index[1:0]][a].im),
        .b_re(sample[a].re),
        .b_im(sample[a].im),
        .p_re(product_re[a]),
        .p_im(product_im[a])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= '0;
    end else begin
      product_valid <= {product_valid[CMUL_LATENCY-2:0], product_start};
    end
    product_index[0] <= sum_index;
    for (int stage = 1; stage < CMUL_LATENCY; stage++) begin
      product_index[stage] <= product_index[stage-1];
    end
  end

  // running sum Q, modulo 2^SUM_W
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= product_valid[CMUL_LATENCY-1];
    end
  end

  assign busy = product_valid != '0 || sum_valid;

  // both antennas added in one carry-save row ahead of a carry-select sum
  logic [SUM_W-1:0] term_re[2];
  logic [SUM_W-1:0] term_im[2];
  logic [SUM_W-1:0] save_sum_re;
  logic [SUM_W-1:0] save_carry_re;
  logic [SUM_W-1:0] save_sum_im;
  logic [SUM_W-1:0] save_carry_im;
  logic [SUM_W-1:0] next_re;
  logic [SUM_W-1:0] next_im;

  assign term_re[0] = SUM_W'($signed(product_re[0]));
  assign term_im[0] = SUM_W'($signed(product_im[0]));
  assign term_re[1] = two_ant ? SUM_W'($signed(product_re[1])) : '0;
  assign term_im[1] = two_ant ? SUM_W'($signed(product_im[1])) : '0;
  assign save_sum_re = sum_re ^ term_re[0] ^ term_re[1];
  assign save_sum_im = sum_im ^ term_im[0] ^ term_im[1];
  assign save_carry_re = ((sum_re & term_re[0]) | (sum_re & term_re[1]) |
                          (term_re[0] & term_re[1])) << 1;
  assign save_carry_im = ((sum_im & term_im[0]) | (sum_im & term_im[1]) |
                          (term_im[0] & term_im[1])) << 1;

  ok_segmented_adder #(
      .WIDTH(SUM_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_next_re (
      .a(save_sum_re),
      .b(save_carry_re),
      .carry_in(1'b0),
      .sum(next_re)
  );

  ok_segmented_adder #(
      .WIDTH(SUM_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_next_im (
      .a(save_sum_im),
      .b(save_carry_im),
      .carry_in(1'b0),
      .sum(next_im)
  );

  always_ff @(posedge clk) begin
    if (clear) begin
      sum_re <= '0;
      sum_im <= '0;
    end else if (product_valid[CMUL_LATENCY-1]) begin
      sum_re <= $signed(next_re);
      sum_im <= $signed(next_im);
      sum_at <= product_index[CMUL_LATENCY-1];
    end
  end

endmodule
