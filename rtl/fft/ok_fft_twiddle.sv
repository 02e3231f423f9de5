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
  logic signed [TWIDDLE_W-1:0] twiddle_re;
  logic signed [TWIDDLE_W-1:0] twiddle_im;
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
    end
  end

  ok_fft_twiddle_rom u_rom (
      .addr  (rom_addr_q),
      .cosine(rom_cosine),
      .sine  (rom_sine)
  );

  // reflect into the octant, twiddle is cos - j sin
  always_ff @(posedge clk) begin
    if (adv) begin
      octant_twiddle <= octant_rom[1:0];
      case (octant_rom)
        3'd0: begin
          twiddle_re <= cosine_q;
          twiddle_im <= -sine_q;
        end
        3'd1: begin
          twiddle_re <= sine_q;
          twiddle_im <= -cosine_q;
        end
        3'd2: begin
          twiddle_re <= -sine_q;
          twiddle_im <= -cosine_q;
        end
        3'd3: begin
          twiddle_re <= -cosine_q;
          twiddle_im <= -sine_q;
        end
        3'd4: begin
          twiddle_re <= -cosine_q;
          twiddle_im <= sine_q;
        end
        3'd5: begin
          twiddle_re <= -sine_q;
          twiddle_im <= cosine_q;
        end
        3'd6: begin
          twiddle_re <= sine_q;
          twiddle_im <= cosine_q;
        end
        default: begin
          twiddle_re <= cosine_q;
          twiddle_im <= sine_q;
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
    assign unused_twiddle = ^{twiddle_re, twiddle_im};
  end else begin : g_general
    ok_fft_multiply #(
        .A_W  (WIDTH),
        .B_W  (TWIDDLE_W),
        .OUT_W(WIDTH),
        .SHIFT(TWIDDLE_FRAC)
    ) u_multiply (
        .clk (clk),
        .en  (adv),
        .a_re(data_re[DATA_STAGES-1]),
        .a_im(data_im[DATA_STAGES-1]),
        .b_re(twiddle_re),
        .b_im(twiddle_im),
        .p_re(out_re),
        .p_im(out_im)
    );

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_octant;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_octant = ^octant_twiddle;
  end

endmodule
