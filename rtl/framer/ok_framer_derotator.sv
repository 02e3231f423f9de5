module ok_framer_derotator
  import ok_pkg::*;
#(
    parameter int LANES = 1,
    parameter int TAG_W = 1
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic in_restart,
    input logic [PHASE_W-1:0] in_phase,
    input logic signed [PHASE_W-1:0] in_freq,
    input sample_t [LANES-1:0] in_sample,
    input logic [TAG_W-1:0] in_tag,

    output logic out_valid,
    output dero_t [LANES-1:0] out_sample,
    output logic [TAG_W-1:0] out_tag
);

  localparam int STEP_W = 10;
  localparam int OFFSET_W = STEP_W - 2;
  localparam int TABLE_AW = OFFSET_W + 1;
  localparam int COEF_W = 16;
  localparam int ROTATE_SHIFT = 12;
  localparam int CMUL_LATENCY = 3;
  localparam int LATENCY = 3 + CMUL_LATENCY;
  localparam int SUM_SEGMENT_W = 8;

  // phase accumulator, with both the restart and the running value summed ahead of the restart
  // flag, which arrives late from the response compares
  logic [PHASE_W-1:0] phase_next;
  logic [PHASE_W-1:0] restart_sum;
  logic [PHASE_W-1:0] running_sum;
  logic [ STEP_W-1:0] restart_index;
  logic [ STEP_W-1:0] running_index;
  logic [ STEP_W-1:0] table_index_q;

  ok_segmented_adder #(
      .WIDTH(PHASE_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_restart_sum (
      .a(in_phase),
      .b(in_freq),
      .carry_in(1'b0),
      .sum(restart_sum)
  );

  ok_segmented_adder #(
      .WIDTH(PHASE_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_running_sum (
      .a(phase_next),
      .b(in_freq),
      .carry_in(1'b0),
      .sum(running_sum)
  );

  // round the phase to 1/1024 turn, half up
  assign restart_index = in_phase[PHASE_W-1-:STEP_W] + STEP_W'(in_phase[PHASE_W-1-STEP_W]);
  assign running_index = phase_next[PHASE_W-1-:STEP_W] + STEP_W'(phase_next[PHASE_W-1-STEP_W]);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      phase_next <= in_restart ? restart_sum : running_sum;
    end
    table_index_q <= in_restart ? restart_index : running_index;
  end

  // quarter-wave lookup
  logic [1:0] quadrant;
  logic [1:0] quadrant_q;
  logic [OFFSET_W-1:0] offset;
  logic [TABLE_AW-1:0] sine_address;
  logic [TABLE_AW-1:0] cosine_address;
  logic [COEF_W-1:0] sine_entry;
  logic [COEF_W-1:0] cosine_entry;
  logic signed [COEF_W-1:0] sine_magnitude;
  logic signed [COEF_W-1:0] cosine_magnitude;
  logic signed [COEF_W-1:0] cosine;
  logic signed [COEF_W-1:0] sine;

  assign quadrant = table_index_q[STEP_W-1-:2];
  assign offset = table_index_q[OFFSET_W-1:0];
  assign sine_address = TABLE_AW'(offset);
  assign cosine_address = TABLE_AW'(1 << OFFSET_W) - TABLE_AW'(offset);

  ok_framer_sincos_table u_sine (
      .address(sine_address),
      .value  (sine_entry)
  );

  ok_framer_sincos_table u_cosine (
      .address(cosine_address),
      .value  (cosine_entry)
  );

  always_ff @(posedge clk) begin
    sine_magnitude <= sine_entry;
    cosine_magnitude <= cosine_entry;
    quadrant_q <= quadrant;
  end

  always_ff @(posedge clk) begin
    case (quadrant_q)
      2'd0: begin
        cosine <= cosine_magnitude;
        sine   <= sine_magnitude;
      end
      2'd1: begin
        cosine <= -sine_magnitude;
        sine   <= cosine_magnitude;
      end
      2'd2: begin
        cosine <= -cosine_magnitude;
        sine   <= -sine_magnitude;
      end
      default: begin
        cosine <= sine_magnitude;
        sine   <= -cosine_magnitude;
      end
    endcase
  end

  // sample and tag follow the coefficient
  sample_t [LANES-1:0] sample_delay[3];
  logic [LATENCY-1:0] valid_delay;
  logic [TAG_W-1:0] tag_delay[LATENCY];

  always_ff @(posedge clk) begin
    sample_delay[0] <= in_sample;
    sample_delay[1] <= sample_delay[0];
    sample_delay[2] <= sample_delay[1];
    tag_delay[0] <= in_tag;
    for (int stage = 1; stage < LATENCY; stage++) begin
      tag_delay[stage] <= tag_delay[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_delay <= '0;
    end else begin
      valid_delay <= {valid_delay[LATENCY-2:0], in_valid};
    end
  end

  // x e^-j theta, scaled by 8
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    ok_cmul #(
        .A_W(SAMPLE_W),
        .B_W(COEF_W),
        .OUT_W(DERO_W),
        .SHIFT(ROTATE_SHIFT),
        .CONJ_B(1'b1)
    ) u_rotate (
        .clk (clk),
        .en  (1'b1),
        .a_re(sample_delay[2][lane].re),
        .a_im(sample_delay[2][lane].im),
        .b_re(cosine),
        .b_im(sine),
        .p_re(out_sample[lane].re),
        .p_im(out_sample[lane].im)
    );
  end

  assign out_valid = valid_delay[LATENCY-1];
  assign out_tag   = tag_delay[LATENCY-1];

endmodule
