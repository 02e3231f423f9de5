module ok_chest_combine
  import ok_pkg::*;
  import ok_fp16_pkg::*;
  import ok_chest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 in_valid,
    input logic                 in_copy2,
    input logic                 in_start,
    input logic                 in_last,
    input logic [BIN_IDX_W-1:0] in_bin,
    input bin_t [     NANT-1:0] in_data,

    input logic        [      LOG2N_W-1:0] log2n,
    input logic        [      GUARD_W-1:0] backoff,
    input logic                            smooth_en,
    input logic        [              3:0] lts_code,
    input logic signed [REFRESH_FIX_W-1:0] copy_fixed[CONVERT_PARTS],
    input logic        [      STORE_W-1:0] copy_half,

    output v_t [NANT-1:0] copy_value,
    output logic signed [7:0] copy_exponent,

    output logic                 copy_write,
    output logic [BIN_IDX_W-1:0] copy_addr,
    output logic [  STORE_W-1:0] copy_data,

    output logic                  out_valid,
    output logic                  out_copy2,
    output logic                  out_start,
    output logic                  out_last,
    output logic                  out_used,
    output logic [           1:0] out_weight,
    output logic [ BIN_IDX_W-1:0] out_bin,
    output logic [PHASE_BITS-1:0] out_phase,
    output sum_t [      NANT-1:0] out_sum,
    output sum_t [      NANT-1:0] out_diff,

    output logic busy
);

  localparam int STAGES = 7;
  localparam int COPY_WRITE_STAGE = 3 + FP16_FROM_FIXED_LATENCY;
  localparam int PIPE_STAGES = COPY_WRITE_STAGE > STAGES ? COPY_WRITE_STAGE : STAGES;
  localparam int PRODUCT_W = BIN_IDX_W + GUARD_W;
  localparam int FP16_PARTS = 2 * NANT;
  localparam int COPY2_SHIFT = 6;

  typedef struct packed {
    logic copy2;
    logic start;
    logic last;
    logic [BIN_IDX_W-1:0] bin;
  } control_t;

  logic        [ PIPE_STAGES:1] valid;
  control_t    [ PIPE_STAGES:1] control;

  bin_t        [      NANT-1:0] data_s1;
  bin_t        [      NANT-1:0] data_s2;
  logic        [ PRODUCT_W-1:0] ramp_product;
  logic        [PHASE_BITS-1:0] phase_s3;
  logic        [PHASE_BITS-1:0] phase_s4;
  logic        [PHASE_BITS-1:0] phase_s5;
  logic        [PHASE_BITS-1:0] phase_s6;

  // least squares
  logic signed [           1:0] code_re;
  logic signed [           1:0] code_im;
  v_t          [      NANT-1:0] ls_s3;
  logic        [           1:0] weight_s3;
  logic        [           1:0] weight_s4;
  logic        [           1:0] weight_s5;
  logic        [           1:0] weight_s6;
  logic        [           1:0] weight_copy  [COPY_WRITE_STAGE:4];
  logic signed [    COPY_W-1:0] copy_s6      [        FP16_PARTS];

  // copy 2 on the same phase reference as copy 1
  sum_t        [      NANT-1:0] second;
  logic signed [     ROT_W-1:0] scaled_re    [               6:4] [NANT];
  logic signed [     ROT_W-1:0] scaled_im    [               6:4] [NANT];

  function automatic logic signed [1:0] decode(logic [1:0] code);
    case (code)
      2'b01:   return 2'sd1;
      2'b11:   return -2'sd1;
      default: return 2'sd0;
    endcase
  endfunction

  function automatic logic signed [V_W-1:0] scale(logic signed [BIN_W-1:0] value,
                                                  logic signed [1:0] code);
    case (code)
      2'sd1:   return V_W'(value);
      -2'sd1:  return -V_W'(value);
      default: return '0;
    endcase
  endfunction

  function automatic logic [FP16_W-1:0] clamp_half(logic [FP16_W-1:0] value);
    if (value[14:10] == 5'h1f) begin
      return {value[15], 15'h7bff};
    end
    return value;
  endfunction

  // stage control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[PIPE_STAGES-1:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    control[1] <= '{copy2: in_copy2, start: in_start, last: in_last, bin: in_bin};
    for (int s = 2; s <= PIPE_STAGES; s++) begin
      control[s] <= control[s-1];
    end
  end

  assign busy = |valid;

  // ramp index
  always_ff @(posedge clk) begin
    data_s1 <= in_data;
    data_s2 <= data_s1;
    ramp_product <= PRODUCT_W'(control[1].bin) * PRODUCT_W'(backoff);
    phase_s3 <= smooth_en ? PHASE_BITS'(ramp_product << (LOG2N_W'(LOG2N_MAX) - log2n)) : '0;
    phase_s4 <= phase_s3;
    phase_s5 <= phase_s4;
    phase_s6 <= phase_s5;
    out_phase <= phase_s6;
  end

  // least squares against the ternary LTS value
  assign code_re = decode(lts_code[1:0]);
  assign code_im = decode(lts_code[3:2]);

  always_ff @(posedge clk) begin
    for (int a = 0; a < NANT; a++) begin
      ls_s3[a].re <= scale(data_s2[a].re, code_re) + scale(data_s2[a].im, code_im);
      ls_s3[a].im <= scale(data_s2[a].im, code_re) - scale(data_s2[a].re, code_im);
    end
    weight_s3 <= {1'b0, code_re[0]} + {1'b0, code_im[0]};
  end

  // copy 1 to binary16 in the shared converters
  assign copy_value = ls_s3;
  assign copy_exponent = weight_s3 == 2'd2 ? -8'sd1 : 8'sd0;

  always_ff @(posedge clk) begin
    weight_copy[4] <= weight_s3;
    for (int s = 5; s <= COPY_WRITE_STAGE; s++) begin
      weight_copy[s] <= weight_copy[s-1];
    end
  end

  always_comb begin
    for (int part = 0; part < FP16_PARTS; part++) begin
      copy_data[part*FP16_W+:FP16_W] = weight_copy[COPY_WRITE_STAGE] == 2'd0 ? '0 :
          clamp_half(copy_half[part*FP16_W+:FP16_W]);
    end
  end

  assign copy_write = valid[COPY_WRITE_STAGE] && !control[COPY_WRITE_STAGE].copy2;
  assign copy_addr  = control[COPY_WRITE_STAGE].bin;

  // copy 2 scaled to the store's fraction bits, in step with copy 1's conversion
  always_ff @(posedge clk) begin
    for (int a = 0; a < NANT; a++) begin
      scaled_re[4][a] <= ROT_W'(ls_s3[a].re) <<< COPY2_SHIFT;
      scaled_im[4][a] <= ROT_W'(ls_s3[a].im) <<< COPY2_SHIFT;
      scaled_re[5][a] <= scaled_re[4][a];
      scaled_im[5][a] <= scaled_im[4][a];
      scaled_re[6][a] <= scaled_re[5][a];
      scaled_im[6][a] <= scaled_im[5][a];
    end
  end

  always_ff @(posedge clk) begin
    weight_s4 <= weight_s3;
    weight_s5 <= weight_s4;
    weight_s6 <= weight_s5;
    // copy values are multiples of 1/2, so dropping the eighth fraction bit is exact
    for (int part = 0; part < FP16_PARTS; part++) begin
      copy_s6[part] <= COPY_W'(copy_fixed[part] >>> (REFRESH_FRAC - COPY_FRAC));
    end
  end

  // sum and difference of the copies
  always_comb begin
    for (int a = 0; a < NANT; a++) begin
      if (weight_s6 == 2'd1) begin
        second[a].re = SUM_W'(scaled_re[6][a]) <<< 1;
        second[a].im = SUM_W'(scaled_im[6][a]) <<< 1;
      end else begin
        second[a].re = SUM_W'(scaled_re[6][a]);
        second[a].im = SUM_W'(scaled_im[6][a]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < NANT; a++) begin
      out_sum[a].re  <= SUM_W'(copy_s6[2*a+1]) + second[a].re;
      out_sum[a].im  <= SUM_W'(copy_s6[2*a]) + second[a].im;
      out_diff[a].re <= SUM_W'(copy_s6[2*a+1]) - second[a].re;
      out_diff[a].im <= SUM_W'(copy_s6[2*a]) - second[a].im;
    end
    out_weight <= weight_s6;
  end

  assign out_valid = valid[STAGES];
  assign out_copy2 = control[STAGES].copy2;
  assign out_start = control[STAGES].start;
  assign out_last  = control[STAGES].last;
  assign out_bin   = control[STAGES].bin;
  assign out_used  = out_weight != 2'd0;

endmodule
