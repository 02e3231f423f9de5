module ok_fft_eighth_multiply #(
    parameter int WIDTH = 27,
    parameter int SHIFT = 14
) (
    input  logic                    clk,
    input  logic                    en,
    input  logic signed [WIDTH-1:0] a_re,
    input  logic signed [WIDTH-1:0] a_im,
    input  logic        [      1:0] octant,
    output logic signed [WIDTH-1:0] p_re,
    output logic signed [WIDTH-1:0] p_im
);

  localparam int X_W = WIDTH + 1;
  localparam int FIVE_W = X_W + 3;
  localparam int PRODUCT_W = X_W + SHIFT;

  // sum and difference of the parts
  logic [X_W-1:0] sum0;
  logic [X_W-1:0] difference0;
  logic signed [X_W-1:0] x_re1;
  logic signed [X_W-1:0] x_im1;
  logic diagonal1;
  logic negate1;

  ok_segmented_adder #(
      .WIDTH(X_W)
  ) u_sum (
      .a(X_W'(a_re)),
      .b(X_W'(a_im)),
      .carry_in(1'b0),
      .sum(sum0)
  );

  ok_segmented_adder #(
      .WIDTH(X_W)
  ) u_difference (
      .a(X_W'(a_im)),
      .b(~X_W'(a_re)),
      .carry_in(1'b1),
      .sum(difference0)
  );

  // operands of W^0, W^256, W^512 and W^768, where the imaginary part of the last two is negated
  always_ff @(posedge clk) begin
    if (en) begin
      case (octant)
        2'd0: begin
          x_re1 <= X_W'(a_re);
          x_im1 <= X_W'(a_im);
        end
        2'd1: begin
          x_re1 <= $signed(sum0);
          x_im1 <= $signed(difference0);
        end
        2'd2: begin
          x_re1 <= X_W'(a_im);
          x_im1 <= X_W'(a_re);
        end
        default: begin
          x_re1 <= $signed(difference0);
          x_im1 <= $signed(sum0);
        end
      endcase
      diagonal1 <= octant[0];
      negate1   <= octant[1];
    end
  end

  // table entry 256 (cos and sin of pi / 4) is 11585 = 5 (2^11 + 2^8) + 65, so a diagonal twiddle
  // takes 5 x and 65 x, and W^0 or W^512 takes 2^14 x alone
  logic [FIVE_W-1:0] five_re1;
  logic [FIVE_W-1:0] five_im1;
  logic [PRODUCT_W-1:0] sixty_five_re1;
  logic [PRODUCT_W-1:0] sixty_five_im1;
  logic signed [FIVE_W-1:0] five_re2;
  logic signed [FIVE_W-1:0] five_im2;
  logic signed [PRODUCT_W-1:0] rest_re2;
  logic signed [PRODUCT_W-1:0] rest_im2;
  logic negate2;

  ok_segmented_adder #(
      .WIDTH(FIVE_W)
  ) u_five_re (
      .a(FIVE_W'(x_re1)),
      .b(FIVE_W'(x_re1) <<< 2),
      .carry_in(1'b0),
      .sum(five_re1)
  );

  ok_segmented_adder #(
      .WIDTH(FIVE_W)
  ) u_five_im (
      .a(FIVE_W'(x_im1)),
      .b(FIVE_W'(x_im1) <<< 2),
      .carry_in(1'b0),
      .sum(five_im1)
  );

  ok_segmented_adder #(
      .WIDTH(PRODUCT_W)
  ) u_sixty_five_re (
      .a(PRODUCT_W'(x_re1)),
      .b(PRODUCT_W'(x_re1) <<< 6),
      .carry_in(1'b0),
      .sum(sixty_five_re1)
  );

  ok_segmented_adder #(
      .WIDTH(PRODUCT_W)
  ) u_sixty_five_im (
      .a(PRODUCT_W'(x_im1)),
      .b(PRODUCT_W'(x_im1) <<< 6),
      .carry_in(1'b0),
      .sum(sixty_five_im1)
  );

  always_ff @(posedge clk) begin
    if (en) begin
      if (diagonal1) begin
        five_re2 <= $signed(five_re1);
        five_im2 <= $signed(five_im1);
        rest_re2 <= $signed(sixty_five_re1);
        rest_im2 <= $signed(sixty_five_im1);
      end else begin
        five_re2 <= '0;
        five_im2 <= '0;
        rest_re2 <= PRODUCT_W'(x_re1) <<< SHIFT;
        rest_im2 <= PRODUCT_W'(x_im1) <<< SHIFT;
      end
      negate2 <= negate1;
    end
  end

  // exact products, the three terms reduced to two by a carry-save step
  function automatic logic [2*PRODUCT_W-1:0] carry_save(
      logic [PRODUCT_W-1:0] a, logic [PRODUCT_W-1:0] b, logic [PRODUCT_W-1:0] c);
    logic [PRODUCT_W-1:0] sum;
    logic [PRODUCT_W-1:0] carry;
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
    return {sum, carry};
  endfunction

  logic [2*PRODUCT_W-1:0] saved_re;
  logic [2*PRODUCT_W-1:0] saved_im;
  logic [PRODUCT_W-1:0] joined_re;
  logic [PRODUCT_W-1:0] joined_im;
  logic signed [PRODUCT_W-1:0] product_re3;
  logic signed [PRODUCT_W-1:0] product_im3;
  logic negate3;

  assign saved_re = carry_save(PRODUCT_W'(five_re2) <<< 11, PRODUCT_W'(five_re2) <<< 8, rest_re2);
  assign saved_im = carry_save(PRODUCT_W'(five_im2) <<< 11, PRODUCT_W'(five_im2) <<< 8, rest_im2);

  ok_segmented_adder #(
      .WIDTH(PRODUCT_W)
  ) u_join_re (
      .a(saved_re[2*PRODUCT_W-1:PRODUCT_W]),
      .b(saved_re[PRODUCT_W-1:0]),
      .carry_in(1'b0),
      .sum(joined_re)
  );

  ok_segmented_adder #(
      .WIDTH(PRODUCT_W)
  ) u_join_im (
      .a(saved_im[2*PRODUCT_W-1:PRODUCT_W]),
      .b(saved_im[PRODUCT_W-1:0]),
      .carry_in(1'b0),
      .sum(joined_im)
  );

  always_ff @(posedge clk) begin
    if (en) begin
      product_re3 <= $signed(joined_re);
      product_im3 <= $signed(joined_im);
      negate3 <= negate2;
    end
  end

  // round half up and saturate
  ok_fft_round #(
      .IN_W (PRODUCT_W),
      .OUT_W(WIDTH),
      .SHIFT(SHIFT)
  ) u_round (
      .clk(clk),
      .en(en),
      .in_re(product_re3),
      .in_im(product_im3),
      .negate_im(negate3),
      .p_re(p_re),
      .p_im(p_im)
  );

endmodule
