module ok_regs_state
  import ok_pkg::*;
  import ok_regs_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                soft_reset,
    input  logic        [1:0]                   stage,
    input  logic                                commit_done,
    input  logic                                commit_bank,
    input  logic                                commit_passed,
    input  logic                                burst_open,
    input  logic                                burst_open_bank,
    input  logic                                burst_close,
    input  logic                                burst_close_bank,
    input  logic                                detector_busy,
    input  logic                                detector_deciding,
    output bank_state_e [1:0]                   state,
    output logic        [1:0][OPEN_COUNT_W-1:0] open_count,
    output logic                                active_bank,
    output logic                                active_valid,
    output logic                                bank_activate,
    output logic                                activate,
    output logic                                active_full
);

  bank_state_e [1:0] resolved;
  bank_state_e [1:0] state_next;
  logic [1:0][OPEN_COUNT_W-1:0] count_next;
  logic [1:0] committed;
  logic boundary;
  logic activate_bank;

  // open-burst counts, a close on an empty count is dropped
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      logic opened;
      logic closed;
      opened = burst_open && burst_open_bank == 1'(b);
      closed = burst_close && burst_close_bank == 1'(b);
      count_next[b] = open_count[b];
      if (soft_reset) begin
        count_next[b] = '0;
      end else if (opened && !closed) begin
        count_next[b] = open_count[b] + 1'b1;
      end else if (closed && !opened && open_count[b] != '0) begin
        count_next[b] = open_count[b] - 1'b1;
      end
    end
  end

  // commit results and staging writes
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      resolved[b] = state[b];
      if (commit_done && commit_bank == 1'(b)) begin
        resolved[b] = commit_passed ? BANK_COMMITTED : BANK_STAGED;
      end else if (stage[b] && state[b] == BANK_FREE) begin
        resolved[b] = BANK_STAGED;
      end
      committed[b] = resolved[b] == BANK_COMMITTED;
    end
  end

  // the detector latches the active bank in its deciding cycle, one cycle ahead of
  // burst_open and busy, so activation must also wait in that cycle
  assign boundary = soft_reset || (!detector_busy && !detector_deciding && !burst_open);
  assign activate = boundary && committed != 2'b00;
  assign activate_bank = !committed[0];

  // activation, draining and soft reset, in that order
  always_comb begin
    state_next = resolved;
    if (activate) begin
      state_next[activate_bank] = BANK_ACTIVE;
      if (active_valid && active_bank != activate_bank) begin
        state_next[active_bank] = BANK_DRAINING;
      end
    end
    for (int b = 0; b < 2; b++) begin
      if (state_next[b] == BANK_DRAINING && count_next[b] == '0) begin
        state_next[b] = BANK_FREE;
      end
      if (soft_reset && state_next[b] != BANK_ACTIVE) begin
        state_next[b] = BANK_FREE;
      end
    end
  end

  // The detector decides no detection while this is high, so a count never passes
  // OPEN_BURSTS_MAX. The registered count is early enough, because a detection reaches it two
  // cycles after its deciding cycle and the detector is in PLATEAU until then.
  assign active_full = active_valid && open_count[active_bank] == OPEN_COUNT_W'(OPEN_BURSTS_MAX);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= {BANK_FREE, BANK_FREE};
      open_count <= '0;
      active_bank <= 1'b0;
      active_valid <= 1'b0;
      bank_activate <= 1'b0;
    end else begin
      state <= state_next;
      open_count <= count_next;
      bank_activate <= activate;
      if (activate) begin
        active_bank  <= activate_bank;
        active_valid <= 1'b1;
      end
    end
  end

endmodule
