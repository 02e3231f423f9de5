module ok_demap
  import ok_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ok_cfg_if.reader cfg,
    ok_symbol_if.sink symbols,
    ok_llr_if.source llrs
);

  localparam int AXES = 2;
  localparam int AXIS_BITS = LLR_PER_BEAT / AXES;
  localparam int LEVEL_W = 6;
  localparam int SCALE_W = 17;
  localparam int LEVEL_SQ_W = 29;
  localparam int PROJ_W = EQ_W + SCALE_W + 1;
  localparam int THRESHOLDS = 15;
  localparam int MIDDLE = THRESHOLDS / 2;
  localparam int THRESHOLD_W = LEVEL_SQ_W + 4;
  localparam int DIST_W = PROJ_W + 1;
  localparam int METRIC_W = DIST_W + LEVEL_W;
  localparam int METRIC_SHIFT = 16;
  // |e / 2^16| never exceeds 2^17, reached by BPSK at x = -8.0
  localparam int FINE_W = 19;
  localparam int WEIGHTED_W = FINE_W + WEIGHT_W + 1;
  localparam int LLR_SHIFT = 20;
  localparam int STAGES = 10;

  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [PROJ_W-1:0] proj_t;

  typedef struct packed {
    job_header_t header;
    logic marker;
    const_e constellation;
    logic last;
  } tag_t;

  typedef struct packed {
    level_t diff;
    level_t sum;
  } pair_t;

  // per-constellation geometry: axis bits, A * 2^16 and A^2 * 2^28
  function automatic int axis_bits(const_e constellation);
    case (constellation)
      CONST_BPSK, CONST_QPSK: return 1;
      CONST_QAM16: return 2;
      CONST_QAM64: return 3;
      default: return 4;
    endcase
  endfunction

  function automatic logic [SCALE_W-1:0] amplitude(const_e constellation);
    case (constellation)
      CONST_BPSK: return SCALE_W'(65536);
      CONST_QPSK: return SCALE_W'(46341);
      CONST_QAM16: return SCALE_W'(20724);
      CONST_QAM64: return SCALE_W'(10112);
      default: return SCALE_W'(5026);
    endcase
  endfunction

  function automatic logic [LEVEL_SQ_W-1:0] amplitude_sq(const_e constellation);
    case (constellation)
      CONST_BPSK: return LEVEL_SQ_W'(268435456);
      CONST_QPSK: return LEVEL_SQ_W'(134217728);
      CONST_QAM16: return LEVEL_SQ_W'(26843546);
      CONST_QAM64: return LEVEL_SQ_W'(6391320);
      default: return LEVEL_SQ_W'(1579032);
    endcase
  endfunction

  // nearest levels with the bit clear and set, on the odd-integer grid
  function automatic pair_t bit_pair(level_t nearest, int bits, int j,
                                     logic [THRESHOLDS-1:0] above);
    int levels;
    int width;
    int run;
    int left;
    int right;
    int opposite;
    int zero_level;
    int one_level;
    logic nearest_bit;
    logic go_right;
    pair_t pair;
    levels = 1 << bits;
    if (j == 0) begin
      nearest_bit = nearest > 0;
      opposite = nearest_bit ? -1 : 1;
    end else begin
      width = 1 << (bits - j);
      run = (int'(nearest) + width) >>> (bits - j + 1);
      nearest_bit = j == 1 ? !run[0] : run[0];
      left = (2 * run - 1) * width;
      right = (2 * run + 1) * width;
      if (left <= -levels) begin
        go_right = 1'b1;
      end else if (right >= levels) begin
        go_right = 1'b0;
      end else begin
        go_right = above[run*width+MIDDLE];
      end
      opposite = go_right ? right + 1 : left - 1;
    end
    zero_level = nearest_bit ? opposite : int'(nearest);
    one_level  = nearest_bit ? int'(nearest) : opposite;
    pair.diff  = LEVEL_W'(one_level - zero_level);
    pair.sum   = LEVEL_W'(one_level + zero_level);
    return pair;
  endfunction

  logic advance;
  logic [STAGES-1:0] valid;
  tag_t tag[STAGES];
  logic [WEIGHT_W-1:0] weight[STAGES-3];

  // burst settings
  logic settings_valid;
  burst_id_t settings_burst;
  const_e settings_constellation;
  logic new_burst;
  const_e beat_constellation;
  logic accept;

  assign advance = !valid[STAGES-1] || llrs.ready;
  assign symbols.ready = advance && rst_n;
  assign accept = symbols.valid && symbols.ready;
  assign new_burst = !settings_valid || symbols.header.burst_id != settings_burst;
  assign beat_constellation = new_burst ? cfg.mode[symbols.header.bank].constellation :
      settings_constellation;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settings_valid <= 1'b0;
      settings_burst <= '0;
      settings_constellation <= CONST_BPSK;
    end else if (accept) begin
      settings_valid <= !symbols.marker;
      settings_burst <= symbols.header.burst_id;
      settings_constellation <= beat_constellation;
    end
  end

  // stage valids and tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else if (advance) begin
      valid <= {valid[STAGES-2:0], accept};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      tag[0] <= '{
          header: symbols.header,
          marker: symbols.marker,
          constellation: beat_constellation,
          last: symbols.last
      };
      weight[0] <= symbols.weight;
      for (int s = 1; s < STAGES; s++) begin
        tag[s] <= tag[s-1];
      end
      for (int s = 1; s < STAGES - 3; s++) begin
        weight[s] <= weight[s-1];
      end
    end
  end

  // stage 0: input
  logic signed [EQ_W-1:0] axis_in[AXES];

  always_ff @(posedge clk) begin
    if (advance) begin
      axis_in[0] <= symbols.symbol.re;
      axis_in[1] <= symbols.symbol.im;
    end
  end

  // stage 1: projection p = 2 x A
  proj_t proj1[AXES];

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int a = 0; a < AXES; a++) begin
        proj1[a] <=
            (PROJ_W'(axis_in[a]) * PROJ_W'($signed({1'b0, amplitude(tag[0].constellation)}))) <<< 1;
      end
    end
  end

  // stage 2: compare against the decision boundaries 4 b A^2, b = -7 .. 7
  // a negative projection is folded to its one's complement, -p - 1, so that one comparison serves
  // the boundaries +-4 b A^2, against 4 b A^2 - 2 for the negative one
  function automatic logic [THRESHOLD_W-1:0] boundary(const_e constellation, int b, logic negative);
    return THRESHOLD_W'(4 * b) * THRESHOLD_W'(amplitude_sq(constellation)) -
        THRESHOLD_W'({negative, 1'b0});
  endfunction

  proj_t proj2[AXES];
  logic [THRESHOLDS-1:0] above2[AXES];

  always_ff @(posedge clk) begin
    logic negative;
    logic [PROJ_W-2:0] folded;
    logic [THRESHOLD_W-1:0] threshold;
    logic past;
    if (advance) begin
      for (int a = 0; a < AXES; a++) begin
        negative = proj1[a][PROJ_W-1];
        folded   = negative ? ~proj1[a][PROJ_W-2:0] : proj1[a][PROJ_W-2:0];
        proj2[a] <= proj1[a];
        above2[a][MIDDLE] <= !negative && proj1[a] != '0;
        for (int b = 1; b <= MIDDLE; b++) begin
          case (tag[1].constellation)
            CONST_BPSK: threshold = boundary(CONST_BPSK, b, negative);
            CONST_QPSK: threshold = boundary(CONST_QPSK, b, negative);
            CONST_QAM16: threshold = boundary(CONST_QAM16, b, negative);
            CONST_QAM64: threshold = boundary(CONST_QAM64, b, negative);
            default: threshold = boundary(CONST_QAM256, b, negative);
          endcase
          past = THRESHOLD_W'(folded) > threshold;
          above2[a][MIDDLE+b] <= !negative && past;
          above2[a][MIDDLE-b] <= !negative || !past;
        end
      end
    end
  end

  // stage 3: slice to the nearest level
  proj_t proj3[AXES];
  logic [THRESHOLDS-1:0] above3[AXES];
  level_t nearest3[AXES];

  always_ff @(posedge clk) begin
    int bits;
    int count;
    if (advance) begin
      bits = axis_bits(tag[2].constellation);
      for (int a = 0; a < AXES; a++) begin
        count = 0;
        for (int b = 0; b < THRESHOLDS; b++) begin
          if (b - MIDDLE > -(1 << (bits - 1)) && b - MIDDLE < (1 << (bits - 1))) begin
            count += int'(above2[a][b]);
          end
        end
        proj3[a] <= proj2[a];
        above3[a] <= above2[a];
        nearest3[a] <= LEVEL_W'(2 * count - (1 << bits) + 1);
      end
    end
  end

  // stage 4: level pair of every bit, worked out for each axis size and then selected
  proj_t proj4[AXES];
  pair_t pair4[AXES] [AXIS_BITS];

  always_ff @(posedge clk) begin
    pair_t pair;
    int bits;
    if (advance) begin
      bits = axis_bits(tag[3].constellation);
      for (int a = 0; a < AXES; a++) begin
        proj4[a] <= proj3[a];
        for (int j = 0; j < AXIS_BITS; j++) begin
          case (bits)
            1: pair = j < 1 ? bit_pair(nearest3[a], 1, j, above3[a]) : '0;
            2: pair = j < 2 ? bit_pair(nearest3[a], 2, j, above3[a]) : '0;
            3: pair = j < 3 ? bit_pair(nearest3[a], 3, j, above3[a]) : '0;
            default: pair = bit_pair(nearest3[a], 4, j, above3[a]);
          endcase
          pair4[a][j] <= pair;
        end
      end
    end
  end

  // stage 5: S A^2
  function automatic logic signed [DIST_W-1:0] sum_term(const_e constellation, level_t sum);
    return DIST_W'(sum) * DIST_W'($signed({1'b0, amplitude_sq(constellation)}));
  endfunction

  proj_t proj5[AXES];
  logic signed [DIST_W-1:0] offset5[AXES][AXIS_BITS];
  level_t diff5[AXES][AXIS_BITS];

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int a = 0; a < AXES; a++) begin
        proj5[a] <= proj4[a];
        for (int j = 0; j < AXIS_BITS; j++) begin
          case (tag[4].constellation)
            CONST_BPSK: offset5[a][j] <= sum_term(CONST_BPSK, pair4[a][j].sum);
            CONST_QPSK: offset5[a][j] <= sum_term(CONST_QPSK, pair4[a][j].sum);
            CONST_QAM16: offset5[a][j] <= sum_term(CONST_QAM16, pair4[a][j].sum);
            CONST_QAM64: offset5[a][j] <= sum_term(CONST_QAM64, pair4[a][j].sum);
            default: offset5[a][j] <= sum_term(CONST_QAM256, pair4[a][j].sum);
          endcase
          diff5[a][j] <= pair4[a][j].diff;
        end
      end
    end
  end

  // stage 6: distance term u = p - S A^2, and D as three digits
  localparam int DIFF_DIGITS = 3;
  localparam int WEIGHT_DIGITS = 9;

  logic signed [DIST_W-1:0] dist6[AXES][AXIS_BITS];
  logic [DIFF_DIGITS-1:0] diff_negative6[AXES][AXIS_BITS];
  logic [DIFF_DIGITS-1:0] diff_one6[AXES][AXIS_BITS];
  logic [DIFF_DIGITS-1:0] diff_two6[AXES][AXIS_BITS];

  always_ff @(posedge clk) begin
    logic [2*DIFF_DIGITS:0] bits;
    booth_digit_t digit;
    if (advance) begin
      for (int a = 0; a < AXES; a++) begin
        for (int j = 0; j < AXIS_BITS; j++) begin
          dist6[a][j] <= DIST_W'(proj5[a]) - offset5[a][j];
          bits = {diff5[a][j], 1'b0};
          for (int i = 0; i < DIFF_DIGITS; i++) begin
            digit = booth_digit(bits[2*i+:3]);
            diff_negative6[a][j][i] <= digit.negative;
            diff_one6[a][j][i] <= digit.one;
            diff_two6[a][j][i] <= digit.two;
          end
        end
      end
    end
  end

  // stage 7: metric e = D u, kept at 2^12, and the weight as nine digits
  logic signed [FINE_W-1:0] metric7[AXES][AXIS_BITS];
  logic signed [METRIC_W-1:0] metric[AXES][AXIS_BITS];
  logic [WEIGHT_DIGITS-1:0] weight_negative7;
  logic [WEIGHT_DIGITS-1:0] weight_one7;
  logic [WEIGHT_DIGITS-1:0] weight_two7;

  for (genvar a = 0; a < AXES; a++) begin : g_metric_axis
    for (genvar j = 0; j < AXIS_BITS; j++) begin : g_metric_bit
      ok_booth_rows #(
          .X_W   (DIST_W),
          .DIGITS(DIFF_DIGITS)
      ) u_metric (
          .x       (dist6[a][j]),
          .negative(diff_negative6[a][j]),
          .one     (diff_one6[a][j]),
          .two     (diff_two6[a][j]),
          .product (metric[a][j])
      );
    end
  end

  always_ff @(posedge clk) begin
    logic [2*WEIGHT_DIGITS:0] bits;
    booth_digit_t digit;
    if (advance) begin
      for (int a = 0; a < AXES; a++) begin
        for (int j = 0; j < AXIS_BITS; j++) begin
          metric7[a][j] <= FINE_W'(metric[a][j] >>> METRIC_SHIFT);
        end
      end
      bits = {2'b00, weight[STAGES-4], 1'b0};
      for (int i = 0; i < WEIGHT_DIGITS; i++) begin
        digit = booth_digit(bits[2*i+:3]);
        weight_negative7[i] <= digit.negative;
        weight_one7[i] <= digit.one;
        weight_two7[i] <= digit.two;
      end
    end
  end

  // stage 8: weight
  localparam int WEIGHT_ROWS_W = FINE_W + 2 * WEIGHT_DIGITS;

  logic signed [WEIGHTED_W-1:0] weighted8[AXES][AXIS_BITS];
  logic signed [WEIGHT_ROWS_W-1:0] weight_rows[AXES][AXIS_BITS];

  for (genvar a = 0; a < AXES; a++) begin : g_weight_axis
    for (genvar j = 0; j < AXIS_BITS; j++) begin : g_weight_bit
      ok_booth_rows #(
          .X_W   (FINE_W),
          .DIGITS(WEIGHT_DIGITS)
      ) u_weight (
          .x       (metric7[a][j]),
          .negative(weight_negative7),
          .one     (weight_one7),
          .two     (weight_two7),
          .product (weight_rows[a][j])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int a = 0; a < AXES; a++) begin
        for (int j = 0; j < AXIS_BITS; j++) begin
          weighted8[a][j] <= WEIGHTED_W'(weight_rows[a][j]);
        end
      end
    end
  end

  // stage 9: round, saturate and place the lanes
  function automatic logic signed [LLR_W-1:0] finish_llr(logic signed [WEIGHTED_W-1:0] value);
    logic signed [WEIGHTED_W-1:0] rounded;
    rounded = (value + WEIGHTED_W'(1 << (LLR_SHIFT - 1))) >>> LLR_SHIFT;
    if (rounded > WEIGHTED_W'(127)) begin
      return LLR_W'(127);
    end else if (rounded < -WEIGHTED_W'(128)) begin
      return LLR_W'(-128);
    end
    return rounded[LLR_W-1:0];
  endfunction

  logic signed [LLR_PER_BEAT-1:0][LLR_W-1:0] llr9;

  always_ff @(posedge clk) begin
    int bits;
    if (advance) begin
      bits = axis_bits(tag[8].constellation);
      llr9 <= '0;
      if (!tag[8].marker) begin
        for (int j = 0; j < AXIS_BITS; j++) begin
          if (j < bits) begin
            llr9[j] <= finish_llr(weighted8[0][j]);
            if (tag[8].constellation != CONST_BPSK) begin
              llr9[bits+j] <= finish_llr(weighted8[1][j]);
            end
          end
        end
      end
    end
  end

  assign llrs.valid = valid[STAGES-1];
  assign llrs.header = tag[STAGES-1].header;
  assign llrs.marker = tag[STAGES-1].marker;
  assign llrs.constellation = tag[STAGES-1].constellation;
  assign llrs.last = tag[STAGES-1].last;
  assign llrs.llr = llr9;

endmodule
