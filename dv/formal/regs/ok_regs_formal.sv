module ok_regs_formal
  import ok_pkg::*;
  import ok_regs_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        soft_reset,
    input logic  [1:0] stage,
    input logic        commit_request,
    input logic        commit_target,
    input mode_t       mode,
    input logic        burst_open,
    input logic        burst_close,
    input logic        burst_close_bank,
    input logic        detector_busy
);

  logic commit_busy;
  logic commit_bank;
  logic commit_done;
  logic commit_passed;
  logic [COMMIT_RULES-1:0] commit_errors;
  logic [RECIP_W-1:0] repeat_recip;
  logic [RECIP_W-1:0] lts_used_recip;
  bank_state_e [1:0] state;
  logic [1:0][OPEN_COUNT_W-1:0] open_count;
  logic active_bank;
  logic active_valid;
  logic bank_activate;
  logic activate;
  logic active_full;
  logic commit_start;
  logic started = 1'b0;

  // the proof starts in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // the register file refuses a COMMIT while one runs or when the bank is in use
  assign commit_start = commit_request && !commit_busy && bank_stageable(state[commit_target]);

  ok_regs_commit u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .start(commit_start),
      .start_bank(commit_target),
      .mode(mode),
      .busy(commit_busy),
      .bank(commit_bank),
      .done(commit_done),
      .passed(commit_passed),
      .errors(commit_errors),
      .repeat_recip(repeat_recip),
      .lts_used_recip(lts_used_recip)
  );

  ok_regs_state u_state (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(soft_reset),
      .stage(stage),
      .commit_done(commit_done),
      .commit_bank(commit_bank),
      .commit_passed(commit_passed),
      .burst_open(burst_open),
      .burst_open_bank(active_bank),
      .burst_close(burst_close),
      .burst_close_bank(burst_close_bank),
      .detector_busy(detector_busy),
      .state(state),
      .open_count(open_count),
      .active_bank(active_bank),
      .active_valid(active_valid),
      .bank_activate(bank_activate),
      .activate(activate),
      .active_full(active_full)
  );

  ok_regs_banks banks (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(soft_reset),
      .commit_done(commit_done),
      .commit_bank(commit_bank),
      .commit_passed(commit_passed),
      .burst_open(burst_open),
      .burst_open_bank(active_bank),
      .burst_close(burst_close),
      .burst_close_bank(burst_close_bank),
      .detector_busy(detector_busy),
      .state(state),
      .open_count(open_count),
      .active_bank(active_bank),
      .active_valid(active_valid),
      .active_full(active_full)
  );

endmodule
