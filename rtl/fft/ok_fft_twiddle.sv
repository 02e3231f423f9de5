module ok_fft_twiddle #(
    parameter int SPAN  = 2048,
    parameter int WIDTH = 18
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic                    adv,
    input  logic                    odd,
    input  logic signed [WIDTH-1:0] in_re,
    input  logic signed [WIDTH-1:0] in_im,
    input  logic                    in_flag,
    output logic signed [WIDTH-1:0] out_re,
    output logic signed [WIDTH-1:0] out_im,
    output logic                    out_flag
);

  import ok_fft_pkg::*;

  localparam int LOG_SPAN = $clog2(SPAN);
  localparam int STEP_LOG = TWIDDLE_INDEX_W - LOG_SPAN;
  localparam int OCTANT_W = TWIDDLE_INDEX_W - 3;
  localparam int DATA_STAGES = 4;
  localparam int FLAG_STAGES = DATA_STAGES + 4;

  logic [POSITION_W-1:0] count;
  logic [POSITION_W-1:0] position;
  logic [TWIDDLE_INDEX_W-1:0] quarter_mask;
  logic [TWIDDLE_INDEX_W-1:0] offset;
  logic [1:0] group;
  logic [TWIDDLE_INDEX_W-1:0] exponent;
  logic [TWIDDLE_INDEX_W-1:0] index;
  logic [TWIDDLE_INDEX_W-1:0] index_q;
  logic [2:0] octant_q;
  logic [2:0] octant_rom;
  logic [1:0] octant_twiddle;
  logic [OCTANT_W:0] rom_addr_q;
  logic signed [TWIDDLE_W-1:0] rom_cosine;
  logic signed [TWIDDLE_W-1:0] rom_sine;
  logic signed [TWIDDLE_W-1:0] cosine_q;
  logic signed [TWIDDLE_W-1:0] sine_q;
  logic signed [TWIDDLE_W-1:0] plus_q;
  logic signed [TWIDDLE_W-1:0] minus_q;
  twiddle_digits_t twiddle_re;
  twiddle_digits_t twiddle_im;
  twiddle_digits_t twiddle_sum;
  logic signed [WIDTH-1:0] data_re[DATA_STAGES];
  logic signed [WIDTH-1:0] data_im[DATA_STAGES];
  logic [FLAG_STAGES-1:0] flags;

  assign position = in_flag ? '0 : count;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count <= POSITION_IDLE;
    end else if (adv) begin
      count <= position == POSITION_IDLE ? POSITION_IDLE : position + 1'b1;
    end
  end

  // exponent n3 (k1 + 2 k2) of the sub-transform, scaled to the 2,048-point table
  always_comb begin
    if (odd) begin
      quarter_mask = TWIDDLE_INDEX_W'((SPAN / 4) - 1);
      group = {position[LOG_SPAN-2], position[LOG_SPAN-1]};
    end else begin
      quarter_mask = TWIDDLE_INDEX_W'((SPAN / 8) - 1);
      group = {position[LOG_SPAN-3], position[LOG_SPAN-2]};
    end
    offset = TWIDDLE_INDEX_W'(position) & quarter_mask;
    case (group)
      2'd0: exponent = '0;
      2'd1: exponent = offset;
      2'd2: exponent = offset << 1;
      default: exponent = offset + (offset << 1);
    endcase
    index = odd ? exponent << STEP_LOG : exponent << (STEP_LOG + 1);
  end

  // table lookup
  always_ff @(posedge clk) begin
    if (adv) begin
      index_q  <= index;
      octant_q <= index_q[TWIDDLE_INDEX_W-1-:3];
      if (index_q[OCTANT_W]) begin
        rom_addr_q <= (OCTANT_W + 1)'(1 << OCTANT_W) - (OCTANT_W + 1)'(index_q[OCTANT_W-1:0]);
      end else begin
        rom_addr_q <= (OCTANT_W + 1)'(index_q[OCTANT_W-1:0]);
      end
      octant_rom <= octant_q;
      cosine_q <= rom_cosine;
      sine_q <= rom_sine;
      plus_q <= rom_cosine + rom_sine;
      minus_q <= rom_cosine - rom_sine;
    end
  end

  ok_fft_twiddle_rom u_rom (
      .addr  (rom_addr_q),
      .cosine(rom_cosine),
      .sine  (rom_sine)
  );

  // reflect into the octant, twiddle is cos - j sin, and the sum of its parts is +-(cos + sin) or
  // +-(cos - sin), which never exceeds 23,170
  twiddle_digits_t cosine_digits;
  twiddle_digits_t sine_digits;
  twiddle_digits_t plus_digits;
  twiddle_digits_t minus_digits;

  assign cosine_digits = booth_digits(cosine_q);
  assign sine_digits   = booth_digits(sine_q);
  assign plus_digits   = booth_digits(plus_q);
  assign minus_digits  = booth_digits(minus_q);

  always_ff @(posedge clk) begin
    if (adv) begin
      octant_twiddle <= octant_rom[1:0];
      case (octant_rom)
        3'd0, 3'd5: twiddle_sum <= minus_digits;
        3'd1, 3'd4: twiddle_sum <= negate_digits(minus_digits);
        3'd2, 3'd3: twiddle_sum <= negate_digits(plus_digits);
        default: twiddle_sum <= plus_digits;
      endcase
      case (octant_rom)
        3'd0: begin
          twiddle_re <= cosine_digits;
          twiddle_im <= negate_digits(sine_digits);
        end
        3'd1: begin
          twiddle_re <= sine_digits;
          twiddle_im <= negate_digits(cosine_digits);
        end
        3'd2: begin
          twiddle_re <= negate_digits(sine_digits);
          twiddle_im <= negate_digits(cosine_digits);
        end
        3'd3: begin
          twiddle_re <= negate_digits(cosine_digits);
          twiddle_im <= negate_digits(sine_digits);
        end
        3'd4: begin
          twiddle_re <= negate_digits(cosine_digits);
          twiddle_im <= sine_digits;
        end
        3'd5: begin
          twiddle_re <= negate_digits(sine_digits);
          twiddle_im <= cosine_digits;
        end
        3'd6: begin
          twiddle_re <= sine_digits;
          twiddle_im <= cosine_digits;
        end
        default: begin
          twiddle_re <= cosine_digits;
          twiddle_im <= sine_digits;
        end
      endcase
    end
  end

  // data waits for the twiddle
  always_ff @(posedge clk) begin
    if (adv) begin
      data_re[0] <= in_re;
      data_im[0] <= in_im;
      for (int i = 1; i < DATA_STAGES; i++) begin
        data_re[i] <= data_re[i-1];
        data_im[i] <= data_im[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      flags <= '0;
    end else if (adv) begin
      flags <= {flags[FLAG_STAGES-2:0], in_flag};
    end
  end

  assign out_flag = flags[FLAG_STAGES-1];

  // an eight-point sub-transform only turns by multiples of pi / 4
  if (SPAN == 8) begin : g_eighth
    ok_fft_eighth_multiply #(
        .WIDTH(WIDTH),
        .SHIFT(TWIDDLE_FRAC)
    ) u_multiply (
        .clk   (clk),
        .en    (adv),
        .a_re  (data_re[DATA_STAGES-1]),
        .a_im  (data_im[DATA_STAGES-1]),
        .octant(octant_twiddle),
        .p_re  (out_re),
        .p_im  (out_im)
    );

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_twiddle;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_twiddle = ^{twiddle_re, twiddle_im, twiddle_sum};
  end else begin : g_general
    logic [WIDTH:0] sum;
    logic [WIDTH:0] difference;
    logic signed [WIDTH:0] data_sum;
    logic signed [WIDTH:0] data_difference;

    // sum and difference of the parts, ready with the last data stage
    ok_segmented_adder #(
        .WIDTH(WIDTH + 1)
    ) u_sum (
        .a((WIDTH + 1)'(data_re[DATA_STAGES-2])),
        .b((WIDTH + 1)'(data_im[DATA_STAGES-2])),
        .carry_in(1'b0),
        .sum(sum)
    );

    ok_segmented_adder #(
        .WIDTH(WIDTH + 1)
    ) u_difference (
        .a((WIDTH + 1)'(data_im[DATA_STAGES-2])),
        .b(~(WIDTH + 1)'(data_re[DATA_STAGES-2])),
        .carry_in(1'b1),
        .sum(difference)
    );

    always_ff @(posedge clk) begin
      if (adv) begin
        data_sum <= $signed(sum);
        data_difference <= $signed(difference);
      end
    end

    ok_fft_multiply #(
        .A_W  (WIDTH),
        .OUT_W(WIDTH),
        .SHIFT(TWIDDLE_FRAC)
    ) u_multiply (
        .clk   (clk),
        .en    (adv),
        .a_re  (data_re[DATA_STAGES-1]),
        .a_sum (data_sum),
        .a_diff(data_difference),
        .b_re  (twiddle_re),
        .b_im  (twiddle_im),
        .b_sum (twiddle_sum),
        .p_re  (out_re),
        .p_im  (out_im)
    );

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_octant;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_octant = ^{octant_twiddle, data_im[DATA_STAGES-1]};
  end

endmodule
