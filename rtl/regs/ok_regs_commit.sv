module ok_regs_commit
  import ok_pkg::*;
  import ok_regs_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  logic                     start_bank,
    // only the fields that the rules and reciprocals need are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  mode_t                    mode,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     busy,
    output logic                     bank,
    output logic                     done,
    output logic                     passed,
    output logic  [COMMIT_RULES-1:0] errors,
    output logic  [     RECIP_W-1:0] repeat_recip,
    output logic  [     RECIP_W-1:0] lts_used_recip
);

  // one step a quotient bit, then a step to register the results, then the apply step
  localparam int unsigned DIVIDE_STEPS = RECIP_W + 1;
  localparam int unsigned COMMIT_STEPS = DIVIDE_STEPS + 2;
  localparam int unsigned STEP_W = $clog2(COMMIT_STEPS);
  localparam logic [STEP_W-1:0] RESULT_STEP = STEP_W'(DIVIDE_STEPS);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(COMMIT_STEPS - 1);

  // N is formed at full width so that every rule is checked even with LOG2N out of range
  localparam int unsigned SIZE_W = (1 << LOG2N_W) + 1;

  logic [STEP_W-1:0] step;
  logic [COMMIT_RULES-1:0] broken;
  logic [RECIP_W-1:0] repeat_quotient;
  logic [RECIP_W-1:0] lts_used_quotient;
  logic [SIZE_W-1:0] size;
  logic sync_on;

  // sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      bank <= 1'b0;
      step <= '0;
    end else if (start && !busy) begin
      busy <= 1'b1;
      bank <= start_bank;
      step <= '0;
    end else if (busy) begin
      busy <= step != LAST_STEP;
      step <= step + 1'b1;
    end
  end

  assign done = busy && step == LAST_STEP;

  // reciprocals
  ok_regs_recip #(
      .DIVISOR_W(REPEAT_W)
  ) u_repeat_recip (
      .clk(clk),
      .load(start && !busy),
      .step(busy && step < RESULT_STEP),
      .divisor(mode.repeat_len),
      .recip(repeat_quotient)
  );

  ok_regs_recip #(
      .DIVISOR_W(NDATA_W)
  ) u_lts_used_recip (
      .clk(clk),
      .load(start && !busy),
      .step(busy && step < RESULT_STEP),
      .divisor(mode.lts_used),
      .recip(lts_used_quotient)
  );

  // mode rules
  assign size = SIZE_W'(1) << mode.log2n;
  assign sync_on = mode.sync_len != '0;

  always_comb begin
    broken = '0;
    broken[0] = mode.log2n < LOG2N_W'(LOG2N_MIN) || mode.log2n > LOG2N_W'(LOG2N_MAX);
    broken[1] = SIZE_W'({mode.guard, 2'b00}) > size;
    broken[2] = mode.repeat_len < REPEAT_W'(REPEAT_MIN) || mode.repeat_len > REPEAT_W'(REPEAT_MAX);
    broken[3] = SIZE_W'(mode.repeat_len) + SIZE_W'(mode.guard) >= size;
    broken[4] = mode.backoff > mode.guard;
    broken[5] = sync_on && mode.sync_len < SYNC_LEN_W'(SYNC_LEN_MIN);
    broken[6] = mode.sync_period > SYNC_PERIOD_W'(SYNC_PERIOD_MAX)
        || (sync_on && mode.sync_period == '0);
    broken[7] = sync_on && (mode.refresh_period == '0
        || mode.refresh_period > REFRESH_W'(REFRESH_MAX));
    broken[8] = mode.ndata == '0 || SIZE_W'(mode.ndata) > size;
    broken[9] = mode.npilot > NPILOT_W'(PILOT_MAX)
        || SIZE_W'(mode.ndata) + SIZE_W'(mode.npilot) > size;
    broken[10] = mode.constellation > CONST_QAM256;
    broken[11] = mode.nsym == '0;
    broken[12] = mode.avg_weight > AVG_WEIGHT_W'(AVG_WEIGHT_MAX);
    broken[13] = mode.lts_used == '0 || SIZE_W'(mode.lts_used) > size;
    broken[14] = mode.rise_dwell == '0 || mode.fall_dwell == '0 || mode.fall_timeout == '0;
    broken[15] = sync_on && (mode.first_path_ratio < 8'(SYNC_MIN_PATH_RATIO) ||
        mode.first_path_ratio > 8'(SYNC_MAX_PATH_RATIO));
    broken[16] = sync_on && !mode.time_loop_en && mode.backoff == '0;
  end

  // results, held until the next commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      errors <= '0;
      repeat_recip <= '0;
      lts_used_recip <= '0;
    end else if (busy && step == RESULT_STEP) begin
      errors <= broken;
      repeat_recip <= repeat_quotient;
      lts_used_recip <= lts_used_quotient;
    end
  end

  assign passed = errors == '0;

endmodule
