module ok_detect_accumulator #(
    parameter int VALUE_W   = 25,
    parameter int SUM_W     = 36,
    parameter int SEGMENT_W = 12
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic                      clear,
    input  logic                      subtract,
    input  logic signed [VALUE_W-1:0] value,
    output logic        [  SUM_W-1:0] sum
);

  localparam int SEGMENTS = (SUM_W + SEGMENT_W - 1) / SEGMENT_W;
  localparam int WIDE_W = SEGMENTS * SEGMENT_W;

  logic [  WIDE_W-1:0] addend;
  logic [SEGMENTS-1:0] stage_valid;
  logic [SEGMENTS-1:0] stage_clear;
  logic [SEGMENTS-1:0] carry_in;
  logic [  WIDE_W-1:0] wide_sum;

  // a subtraction adds the inverted value, and its final increment enters as the lowest carry
  assign addend = WIDE_W'(value) ^ {WIDE_W{subtract}};
  assign stage_valid[0] = in_valid;
  assign stage_clear[0] = clear;
  assign carry_in[0] = subtract;

  // each segment takes the operation one cycle after the segment below it
  for (genvar index = 0; index < SEGMENTS; index++) begin : g_segment
    logic [index:0][SEGMENT_W-1:0] part;
    logic [SEGMENT_W-1:0] segment;
    logic [SEGMENTS-1-index:0][SEGMENT_W-1:0] delayed;
    // the top segment drops its carry
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SEGMENT_W:0] total;
    /* verilator lint_on UNUSEDSIGNAL */

    assign part[0] = addend[index*SEGMENT_W+:SEGMENT_W];
    for (genvar step = 1; step <= index; step++) begin : g_part
      always_ff @(posedge clk) begin
        part[step] <= part[step-1];
      end
    end

    assign total = (SEGMENT_W + 1)'(stage_clear[index] ? '0 : segment)
        + (SEGMENT_W + 1)'(part[index]) + (SEGMENT_W + 1)'(carry_in[index]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        segment <= '0;
      end else if (stage_valid[index]) begin
        segment <= total[SEGMENT_W-1:0];
      end
    end

    if (index < SEGMENTS - 1) begin : g_pass
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          stage_valid[index+1] <= 1'b0;
        end else begin
          stage_valid[index+1] <= stage_valid[index];
        end
      end

      always_ff @(posedge clk) begin
        stage_clear[index+1] <= stage_clear[index];
        carry_in[index+1] <= total[SEGMENT_W];
      end
    end

    // lower segments are delayed to line up with the top one
    assign delayed[0] = segment;
    for (genvar step = 1; step < SEGMENTS - index; step++) begin : g_delay
      always_ff @(posedge clk) begin
        delayed[step] <= delayed[step-1];
      end
    end
    assign wide_sum[index*SEGMENT_W+:SEGMENT_W] = delayed[SEGMENTS-1-index];
  end

  assign sum = wide_sum[SUM_W-1:0];

endmodule
