module ok_chest_sync_phase
  import ok_pkg::*;
  import ok_chest_pkg::*;
#(
    parameter int LANES = 1
) (
    input logic clk,
    input logic rst_n,

    input logic first_word,

    input logic                                          row_valid,
    input logic        [$clog2(CIR_TAPS)-1:0]            row,
    input logic signed [          2*NANT-1:0][CIR_W-1:0] row_value,
    input logic signed [          2*NANT-1:0][CIR_W-1:0] sent_value,

    output logic                                          stored_rd_en,
    output logic        [$clog2(CIR_TAPS)-1:0]            stored_rd_row,
    input  logic signed [          2*NANT-1:0][CIR_W-1:0] stored_value,

    output logic                                          turned_valid,
    output logic        [$clog2(CIR_TAPS)-1:0]            turned_row,
    output logic signed [          2*NANT-1:0][CIR_W-1:0] turned_value
);

  localparam int TAP_W = $clog2(CIR_TAPS);
  localparam int PARTS = 2 * NANT;
  localparam int REDUCED_W = 16;
  localparam int PRODUCT_W = 2 * REDUCED_W;
  localparam int REFERENCE_W = 39;
  localparam int ENERGY_W = 38;
  localparam int TEST_W = REFERENCE_W + 3;
  localparam int CORDIC_W = 18;
  localparam int ANGLE_W = 12;
  localparam int ROTATION_W = 11;
  localparam int SHIFT_W = 5;
  localparam int SHIFT_MAX = REFERENCE_W - CORDIC_W;
  localparam int TRIG_W = 16;
  localparam int TRIG_FRAC = 14;
  localparam int ROTATE_W = CIR_W + TRIG_W + 1;
  localparam int TRIG_DIGITS = TRIG_W / 2;
  localparam int READ_LATENCY = 2;
  localparam int TURN_STAGES = READ_LATENCY + 2;
  localparam logic signed [CIR_W-1:0] TURN_MAX = CIR_W'((64'(1) << (CIR_W - 1)) - 1);
  localparam logic signed [CIR_W-1:0] TURN_MIN = -TURN_MAX - 1;

  typedef logic signed [REDUCED_W-1:0] reduced_t;

  // a row takes two cycles in the sums, one antenna each
  if (1024 / LANES / CIR_TAPS < 2) begin : g_lanes_check
    $error("rows of the matrix product must be at least two cycles apart");
  end

  // the fraction bits are dropped, a floor
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic reduced_t reduce(logic signed [CIR_W-1:0] value);
    logic signed [CIR_W-CIR_FRAC-1:0] whole;
    whole = value[CIR_W-1:CIR_FRAC];
    if (whole > (CIR_W - CIR_FRAC)'(32767)) begin
      return reduced_t'(32767);
    end else if (whole < -(CIR_W - CIR_FRAC)'(32768)) begin
      return reduced_t'(-32768);
    end
    return whole[REDUCED_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic fits(logic signed [REFERENCE_W-1:0] value, int shift);
    logic signed [REFERENCE_W-1:0] shifted;
    shifted = value >>> shift;
    return shifted >= -(REFERENCE_W'(1) <<< (CORDIC_W - 1)) && shifted < (REFERENCE_W'(1) <<< (CORDIC_W - 1));
  endfunction

  function automatic logic signed [CIR_W-1:0] clamp_turn(logic signed [ROTATE_W-1:0] value);
    logic signed [ROTATE_W-1:0] rounded;
    rounded = (value + ROTATE_W'(1 << (TRIG_FRAC - 1))) >>> TRIG_FRAC;
    if (rounded > ROTATE_W'(TURN_MAX)) begin
      return TURN_MAX;
    end else if (rounded < ROTATE_W'(TURN_MIN)) begin
      return TURN_MIN;
    end
    return rounded[CIR_W-1:0];
  endfunction

  // rows of h for the second pass, read from the tap store of the word
  logic read_en;
  logic read_active;
  logic [TAP_W-1:0] read_addr;
  logic [TAP_W-1:0] read_row;
  logic [PARTS*CIR_W-1:0] stored;

  assign stored_rd_en = read_en;
  assign stored_rd_row = read_addr;
  assign stored = stored_value;

  // reference sums against the level sent
  reduced_t word_part[PARTS];
  reduced_t level_part[PARTS];
  logic [1:0] term_valid;
  logic term_first;
  logic term_last;
  reduced_t h_re;
  reduced_t h_im;
  reduced_t p_re;
  reduced_t p_im;
  logic signed [PRODUCT_W-1:0] product_rr;
  logic signed [PRODUCT_W-1:0] product_ii;
  logic signed [PRODUCT_W-1:0] product_ir;
  logic signed [PRODUCT_W-1:0] product_ri;
  logic [PRODUCT_W-1:0] square_re;
  logic [PRODUCT_W-1:0] square_im;
  logic product_valid;
  logic product_first;
  logic product_last;
  logic signed [REFERENCE_W-1:0] sum_re;
  logic signed [REFERENCE_W-1:0] sum_im;
  logic [ENERGY_W-1:0] energy;
  logic sums_done;

  always_ff @(posedge clk) begin
    if (row_valid) begin
      for (int p = 0; p < PARTS; p++) begin
        word_part[p]  <= reduce(row_value[p]);
        level_part[p] <= reduce(sent_value[p]);
      end
      term_first <= row == '0;
      term_last  <= row == '1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      term_valid <= '0;
    end else begin
      term_valid <= {term_valid[0], row_valid};
    end
  end

  always_comb begin
    h_re = term_valid[0] ? word_part[0] : word_part[2];
    h_im = term_valid[0] ? word_part[1] : word_part[3];
    p_re = term_valid[0] ? level_part[0] : level_part[2];
    p_im = term_valid[0] ? level_part[1] : level_part[3];
  end

  always_ff @(posedge clk) begin
    product_rr <= h_re * p_re;
    product_ii <= h_im * p_im;
    product_ir <= h_im * p_re;
    product_ri <= h_re * p_im;
    square_re <= PRODUCT_W'(p_re * p_re);
    square_im <= PRODUCT_W'(p_im * p_im);
    product_first <= term_valid[0] && term_first;
    product_last <= term_valid[1] && term_last;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
      sums_done <= 1'b0;
    end else begin
      product_valid <= term_valid != '0;
      sums_done <= product_valid && product_last;
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid) begin
      sum_re <= (product_first ? '0 : sum_re) + REFERENCE_W'(product_rr) + REFERENCE_W'(product_ii);
      sum_im <= (product_first ? '0 : sum_im) + REFERENCE_W'(product_ir) - REFERENCE_W'(product_ri);
      energy <= (product_first ? '0 : energy) + ENERGY_W'(square_re) + ENERGY_W'(square_im);
    end
  end

  // the angle is measured only when the word resembles the reference
  logic test_done;
  logic [TEST_W-1:0] spread;
  logic [ENERGY_W-1:0] reference_energy;
  logic measured;
  logic [SHIFT_W-1:0] shift;
  logic signed [CORDIC_W-1:0] vector_re;
  logic signed [CORDIC_W-1:0] vector_im;
  logic vector_valid;

  always_ff @(posedge clk) begin
    if (sums_done) begin
      logic signed [TEST_W-1:0] wide_re;
      logic signed [TEST_W-1:0] wide_im;
      wide_re = TEST_W'(sum_re);
      wide_im = TEST_W'(sum_im);
      spread <= (wide_re < 0 ? -wide_re : wide_re) + (wide_im < 0 ? -wide_im : wide_im);
      reference_energy <= energy;
      shift <= SHIFT_W'(SHIFT_MAX);
      for (int s = SHIFT_MAX - 1; s >= 0; s--) begin
        if (fits(sum_re, s) && fits(sum_im, s)) begin
          shift <= SHIFT_W'(s);
        end
      end
    end
  end

  // the decision is needed only when the angle leaves, so it takes a stage of its own
  always_ff @(posedge clk) begin
    if (test_done) begin
      measured <= !first_word && reference_energy != '0 &&
          (spread << 2) >= TEST_W'(reference_energy);
    end
  end

  always_ff @(posedge clk) begin
    vector_re <= CORDIC_W'(sum_re >>> shift);
    vector_im <= CORDIC_W'(sum_im >>> shift);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      test_done <= 1'b0;
      vector_valid <= 1'b0;
    end else begin
      test_done <= sums_done;
      vector_valid <= test_done;
    end
  end

  logic angle_valid;
  logic signed [ANGLE_W-1:0] angle;
  // the angle alone is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CORDIC_W:0] magnitude;
  /* verilator lint_on UNUSEDSIGNAL */

  ok_cordic #(
      .IN_W(CORDIC_W),
      .ANGLE_W(ANGLE_W),
      .ITERATIONS(12),
      .XY_GUARD(2),
      .ANGLE_GUARD(3)
  ) u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .in_valid(vector_valid),
      .x(vector_re),
      .y(vector_im),
      .out_valid(angle_valid),
      .angle(angle),
      .mag(magnitude)
  );

  // rotation index, kept from the previous channel word when the word is not measured
  logic [ROTATION_W-1:0] index;
  logic signed [TRIG_W-1:0] cosine;
  logic signed [TRIG_W-1:0] cosine_sum;
  logic signed [TRIG_W-1:0] cosine_difference;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index <= '0;
    end else if (angle_valid) begin
      if (first_word) begin
        index <= '0;
      end else if (measured) begin
        index <= ROTATION_W'((ANGLE_W + 1)'(13'd4097 - (ANGLE_W + 1)'(angle)) >> 1);
      end
    end
  end

  // the quarter-wave table gives exactly the values of a sine table of the same index
  ok_chest_phasor #(
      .PHASE_BITS(ROTATION_W),
      .PHASOR_W  (TRIG_W)
  ) u_phasor (
      .clk(clk),
      .phase(index),
      .cos_out(cosine),
      .sum_out(cosine_sum),
      .diff_out(cosine_difference)
  );

  // radix-4 digits of c, c + s and c - s
  logic [2:0][TRIG_DIGITS-1:0] digit_negative;
  logic [2:0][TRIG_DIGITS-1:0] digit_one;
  logic [2:0][TRIG_DIGITS-1:0] digit_two;

  always_comb begin
    logic [2:0][TRIG_W:0] bits;
    bits[0] = {cosine, 1'b0};
    bits[1] = {cosine_sum, 1'b0};
    bits[2] = {cosine_difference, 1'b0};
    for (int operand = 0; operand < 3; operand++) begin
      for (int d = 0; d < TRIG_DIGITS; d++) begin
        {digit_negative[operand][d], digit_one[operand][d], digit_two[operand][d]} =
            ok_pkg::booth_digit(bits[operand][2*d+:3]);
      end
    end
  end

  // second pass, one row a cycle from the cycle the angle leaves
  logic [TURN_STAGES:1] turn_valid;
  logic [TAP_W-1:0] turn_row[TURN_STAGES:1];
  logic signed [CIR_W+TRIG_W:0] common[NANT];
  logic signed [CIR_W+TRIG_W-1:0] cross_term[PARTS];

  // row 0 is read in the cycle the angle leaves, while the index is registered
  assign read_en   = angle_valid || read_active;
  assign read_addr = read_active ? read_row : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_active <= 1'b0;
      read_row <= '0;
    end else if (angle_valid) begin
      read_active <= 1'b1;
      read_row <= TAP_W'(1);
    end else if (read_active) begin
      read_active <= read_row != '1;
      read_row <= read_row + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_valid <= '0;
    end else begin
      turn_valid <= {turn_valid[TURN_STAGES-1:1], read_en};
    end
  end

  always_ff @(posedge clk) begin
    turn_row[1] <= read_addr;
    for (int s = 2; s <= TURN_STAGES; s++) begin
      turn_row[s] <= turn_row[s-1];
    end
  end

  // each antenna is turned by (c, s) in three products, c (re + im), im (c + s) and re (c - s),
  // and each part is the first less one of the others, with one rounding
  for (genvar a = 0; a < NANT; a++) begin : g_turn
    logic signed [CIR_W-1:0] re;
    logic signed [CIR_W-1:0] im;
    logic signed [CIR_W:0] both;
    logic signed [CIR_W+TRIG_W:0] common_product;
    logic signed [CIR_W+TRIG_W-1:0] cross_re_product;
    logic signed [CIR_W+TRIG_W-1:0] cross_im_product;

    assign re   = stored[2*a*CIR_W+:CIR_W];
    assign im   = stored[(2*a+1)*CIR_W+:CIR_W];
    assign both = (CIR_W + 1)'(re) + (CIR_W + 1)'(im);

    ok_booth_rows #(
        .X_W   (CIR_W + 1),
        .DIGITS(TRIG_DIGITS)
    ) u_common (
        .x       (both),
        .negative(digit_negative[0]),
        .one     (digit_one[0]),
        .two     (digit_two[0]),
        .product (common_product)
    );

    ok_booth_rows #(
        .X_W   (CIR_W),
        .DIGITS(TRIG_DIGITS)
    ) u_cross_re (
        .x       (im),
        .negative(digit_negative[1]),
        .one     (digit_one[1]),
        .two     (digit_two[1]),
        .product (cross_re_product)
    );

    ok_booth_rows #(
        .X_W   (CIR_W),
        .DIGITS(TRIG_DIGITS)
    ) u_cross_im (
        .x       (re),
        .negative(digit_negative[2]),
        .one     (digit_one[2]),
        .two     (digit_two[2]),
        .product (cross_im_product)
    );

    always_ff @(posedge clk) begin
      common[a] <= common_product;
      cross_term[2*a] <= cross_re_product;
      cross_term[2*a+1] <= cross_im_product;
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < NANT; a++) begin
      turned_value[2*a]   <= clamp_turn(ROTATE_W'(common[a]) - ROTATE_W'(cross_term[2*a]));
      turned_value[2*a+1] <= clamp_turn(ROTATE_W'(common[a]) - ROTATE_W'(cross_term[2*a+1]));
    end
  end

  assign turned_valid = turn_valid[TURN_STAGES];
  assign turned_row   = turn_row[TURN_STAGES];

endmodule
