module ok_fft_delay_reg #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter bit VARIABLE = 1'b1
) (
    input  logic             clk,
    input  logic             adv,
    input  logic             full_length,
    input  logic [WIDTH-1:0] wr_data,
    output logic [WIDTH-1:0] rd_data
);

  logic [WIDTH-1:0] line[DEPTH];

  always_ff @(posedge clk) begin
    if (adv) begin
      line[0] <= wr_data;
      for (int i = 1; i < DEPTH; i++) begin
        line[i] <= line[i-1];
      end
    end
  end

  // taps at DEPTH and DEPTH / 2
  if (VARIABLE) begin : g_variable
    assign rd_data = full_length ? line[DEPTH-1] : line[DEPTH/2-1];
  end else begin : g_fixed
    assign rd_data = line[DEPTH-1];
    // the length is fixed, so the select is unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_full_length;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_full_length = full_length;
  end

endmodule
