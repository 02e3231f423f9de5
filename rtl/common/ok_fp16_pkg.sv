package ok_fp16_pkg;

  // cycles from an enabled input to its result. Each build reads only the figures of the
  // operators it uses, so the rest are waived.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned FP16_ADD_LATENCY = 5;
  localparam int unsigned FP16_MUL_LATENCY = 7;
  localparam int unsigned FP16_FROM_FIXED_LATENCY = 5;
  localparam int unsigned FP16_TO_FIXED_LATENCY = 3;
  localparam int unsigned FP16_COMPARE_LATENCY = 1;
  /* verilator lint_on UNUSEDPARAM */

  // class of a result, ahead of the shared rounding stages
  typedef enum logic [1:0] {
    FP16_FINITE,
    FP16_NOT_A_NUMBER,
    FP16_INFINITE,
    FP16_ZERO
  } fp16_kind_e;

  localparam int unsigned PREFIX_W = 64;

  // bit k is the OR of bits k-1 to 0, formed in log-depth steps
  function automatic logic [PREFIX_W-1:0] below_any(logic [PREFIX_W-1:0] word);
    logic [PREFIX_W-1:0] prefix;
    prefix = word << 1;
    for (int span = 1; span < PREFIX_W; span = span * 2) begin
      prefix = prefix | (prefix << span);
    end
    return prefix;
  endfunction

  // bit k is the AND of bits k-1 to 0, and bit 0 is set
  function automatic logic [PREFIX_W-1:0] below_all(logic [PREFIX_W-1:0] word);
    logic [PREFIX_W-1:0] prefix;
    prefix = (word << 1) | PREFIX_W'(1);
    for (int span = 1; span < PREFIX_W; span = span * 2) begin
      prefix = prefix & ((prefix << span) | ((PREFIX_W'(1) << span) - 1'b1));
    end
    return prefix;
  endfunction

endpackage
