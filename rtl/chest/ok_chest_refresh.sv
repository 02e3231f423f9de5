module ok_chest_refresh
  import ok_pkg::*;
  import ok_chest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 in_valid,
    input logic [BIN_IDX_W-1:0] in_bin,
    input bin_t [     NANT-1:0] in_data,

    input logic [STORE_W-1:0] store_word,

    output logic                 store_write,
    output logic [BIN_IDX_W-1:0] store_addr,
    output logic [  STORE_W-1:0] store_data,

    output logic busy
);

  localparam int STAGES = 6;
  localparam int PARTS = 2 * NANT;

  logic        [         STAGES:1] valid;
  logic        [    BIN_IDX_W-1:0] bin          [STAGES:1];
  logic signed [        BIN_W-1:0] change       [   PARTS];
  logic signed [        BIN_W-1:0] change_s1    [   PARTS];
  logic signed [        BIN_W-1:0] change_s2    [   PARTS];
  logic signed [        BIN_W-1:0] change_s3    [   PARTS];
  logic signed [REFRESH_FIX_W-1:0] stored_s3    [   PARTS];
  logic        [      STORE_W-1:0] converted_s6;
  logic signed [REFRESH_FIX_W-1:0] stored       [   PARTS];
  logic signed [REFRESH_FIX_W-1:0] updated      [   PARTS];
  logic        [       FP16_W-1:0] half_value   [   PARTS];
  logic        [      STORE_W-1:0] converted;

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
    change_s1 <= change;
    change_s2 <= change_s1;
    change_s3 <= change_s2;
    stored_s3 <= stored;
  end

  // store value plus the refresh bin, data read two cycles after the request
  for (genvar part = 0; part < PARTS; part++) begin : g_part
    ok_fp16_to_fixed #(
        .OUT_W(REFRESH_FIX_W),
        .FRAC (REFRESH_FRAC)
    ) u_to_fixed (
        .a(store_word[part*FP16_W+:FP16_W]),
        .y(stored[part])
    );

    ok_fp16_from_fixed #(
        .IN_W(REFRESH_FIX_W)
    ) u_from_fixed (
        .value(updated[part]),
        .exponent(-8'(REFRESH_FRAC)),
        .y(half_value[part])
    );
  end

  always_ff @(posedge clk) begin
    for (int part = 0; part < PARTS; part++) begin
      updated[part] <= stored_s3[part] + (REFRESH_FIX_W'(change_s3[part]) <<< REFRESH_FRAC);
    end
  end

  always_ff @(posedge clk) begin
    for (int part = 0; part < PARTS; part++) begin
      converted[part*FP16_W+:FP16_W] <= clamp_half(half_value[part]);
    end
    converted_s6 <= converted;
  end

  // the write lands on an odd cycle after the read, between the half-rate reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_write <= 1'b0;
    end else begin
      store_write <= valid[STAGES];
    end
  end

  always_ff @(posedge clk) begin
    store_addr <= bin[STAGES];
    store_data <= converted_s6;
  end

  assign busy = |valid || store_write;

endmodule
