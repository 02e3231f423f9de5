module ok_regs_banks
  import ok_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                soft_reset,
    input logic                                commit_done,
    input logic                                commit_bank,
    input logic                                commit_passed,
    input logic                                burst_open,
    input logic                                burst_open_bank,
    input logic                                burst_close,
    input logic                                burst_close_bank,
    input logic                                detector_busy,
    input bank_state_e [1:0]                   state,
    input logic        [1:0][OPEN_COUNT_W-1:0] open_count,
    input logic                                active_bank,
    input logic                                active_valid,
    input logic                                active_full
);

  localparam int OUTSTANDING_W = OPEN_COUNT_W + 1;

  logic [1:0] opened;
  logic [1:0] closed;
  logic [1:0] passed;
  logic boundary;
  logic [1:0][OUTSTANDING_W-1:0] outstanding;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      opened[b] = burst_open && burst_open_bank == 1'(b);
      closed[b] = burst_close && burst_close_bank == 1'(b);
      passed[b] = commit_done && commit_passed && commit_bank == 1'(b);
    end
  end

  assign boundary = soft_reset || (!detector_busy && !burst_open);

  // bursts that the datapath holds open, per bank, where a close on none open is ignored
  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (!rst_n || soft_reset) begin
        outstanding[b] <= '0;
      end else if (opened[b] && !closed[b]) begin
        outstanding[b] <= outstanding[b] + 1'b1;
      end else if (closed[b] && !opened[b] && outstanding[b] != '0) begin
        outstanding[b] <= outstanding[b] - 1'b1;
      end
    end
  end

  // the previous cycle
  logic rst_n_before;
  logic soft_reset_before;
  logic boundary_before;
  logic active_valid_before;
  bank_state_e [1:0] state_before;
  logic [1:0] passed_before;

  always_ff @(posedge clk) begin
    rst_n_before <= rst_n;
    soft_reset_before <= soft_reset;
    boundary_before <= boundary;
    active_valid_before <= active_valid;
    state_before <= state;
    passed_before <= passed;
  end

  logic [1:0] is_active;
  logic [1:0] became_active;
  logic [1:0] was_committed;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      is_active[b] = state[b] == BANK_ACTIVE;
      became_active[b] = is_active[b] && state_before[b] != BANK_ACTIVE;
      was_committed[b] = state_before[b] == BANK_COMMITTED || passed_before[b];
    end
  end

`ifdef FORMAL
  // detections on the ACTIVE bank and none while it is full
  always_comb begin
    if (rst_n && !soft_reset) begin
      assume (!burst_open || (active_valid && burst_open_bank == active_bank));
      assume (!burst_open || !active_full);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && rst_n_before) begin
      for (int b = 0; b < 2; b++) begin
        assert (state[b] <= BANK_DRAINING);
        assert (OUTSTANDING_W'(open_count[b]) == outstanding[b]);
        assert (open_count[b] == '0 || state[b] == BANK_ACTIVE || state[b] == BANK_DRAINING);
        assert (state[b] != BANK_DRAINING || open_count[b] != '0);
        assert (is_active[b] == (active_valid && active_bank == 1'(b)));
        assert (!became_active[b] || (boundary_before && was_committed[b]));
        assert (!soft_reset_before || (open_count[b] == '0
                && (state[b] == BANK_ACTIVE || state[b] == BANK_FREE)));
      end
      assert (!(is_active[0] && is_active[1]));
      assert (!active_valid_before || active_valid);
      cover (state_before[1] == BANK_DRAINING && state[1] == BANK_FREE && is_active[0]);
      cover (became_active[0] && state_before[1] == BANK_ACTIVE && open_count[1] > 4'd1);
      cover (active_full);
    end
  end
`else
  detection_on_active_bank :
  assume property (@(posedge clk) disable iff (!rst_n || soft_reset)
      burst_open |-> active_valid && burst_open_bank == active_bank);

  one_active_bank :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_before)
      !(is_active[0] && is_active[1]));

  active_stays :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_n_before)
      active_valid_before |-> active_valid);

  detection_held_when_full :
  assume property (@(posedge clk) disable iff (!rst_n || soft_reset) burst_open |-> !active_full);

  for (genvar b = 0; b < 2; b++) begin : g_bank
    state_legal :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_before)
        state[b] <= BANK_DRAINING);

    count_tracks_bursts :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_before)
        OUTSTANDING_W'(open_count[b]) == outstanding[b]);

    open_bank_in_use :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_before)
        open_count[b] != '0 |-> state[b] == BANK_ACTIVE || state[b] == BANK_DRAINING);

    draining_holds_bursts :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_before)
        state[b] == BANK_DRAINING |-> open_count[b] != '0);

    active_flag_matches :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_before)
        is_active[b] == (active_valid && active_bank == 1'(b)));

    activation_at_boundary :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_before)
        became_active[b] |-> boundary_before && was_committed[b]);

    soft_reset_frees :
    assert property (@(posedge clk) disable iff (!rst_n || !rst_n_before)
        soft_reset_before |-> open_count[b] == '0
        && (state[b] == BANK_ACTIVE || state[b] == BANK_FREE));
  end
`endif

endmodule
