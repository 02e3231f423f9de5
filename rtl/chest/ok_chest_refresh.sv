module ok_chest_refresh
  import ok_pkg::*;
  import ok_fp16_pkg::*;
  import ok_chest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 in_valid,
    input logic [BIN_IDX_W-1:0] in_bin,
    input bin_t [     NANT-1:0] in_data,

    output logic signed [REFRESH_FIX_W-1:0] updated[CONVERT_PARTS],
    input  logic signed [REFRESH_FIX_W-1:0] stored [CONVERT_PARTS],
    input  logic        [      STORE_W-1:0] half,

    output logic                 store_write,
    output logic [BIN_IDX_W-1:0] store_addr,
    output logic [  STORE_W-1:0] store_data,

    output logic busy
);

  // the store word arrives two cycles after the read, and the sum is formed one cycle after it
  localparam int READ_STAGE = 2;
  localparam int SUM_STAGE = READ_STAGE + FP16_TO_FIXED_LATENCY;
  localparam int STAGES = SUM_STAGE + 1 + FP16_FROM_FIXED_LATENCY;
  localparam int PARTS = 2 * NANT;

  logic        [     STAGES:1] valid;
  logic        [BIN_IDX_W-1:0] bin     [   STAGES:1];
  logic signed [    BIN_W-1:0] change  [      PARTS];
  logic signed [    BIN_W-1:0] change_d[SUM_STAGE:1] [PARTS];

  function automatic logic [FP16_W-1:0] clamp_half(logic [FP16_W-1:0] value);
    if (value[14:10] == 5'h1f) begin
      return {value[15], 15'h7bff};
    end
    return value;
  endfunction

  always_comb begin
    for (int a = 0; a < NANT; a++) begin
      change[2*a+1] = in_data[a].re;
      change[2*a]   = in_data[a].im;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[STAGES-1:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    bin[1] <= in_bin;
    for (int s = 2; s <= STAGES; s++) begin
      bin[s] <= bin[s-1];
    end
    change_d[1] <= change;
    for (int s = 2; s <= SUM_STAGE; s++) begin
      change_d[s] <= change_d[s-1];
    end
  end

  // store value plus the refresh bin, converted in the shared pipes
  always_ff @(posedge clk) begin
    for (int part = 0; part < PARTS; part++) begin
      updated[part] <= stored[part] + (REFRESH_FIX_W'(change_d[SUM_STAGE][part]) <<< REFRESH_FRAC);
    end
  end

  // the write lands on an odd cycle after the read, between the half-rate reads
  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      store_data[part*FP16_W+:FP16_W] = clamp_half(half[part*FP16_W+:FP16_W]);
    end
  end

  assign store_write = valid[STAGES];
  assign store_addr  = bin[STAGES];
  assign busy        = |valid;

endmodule
