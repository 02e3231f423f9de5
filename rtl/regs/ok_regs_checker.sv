module ok_regs_checker
  import ok_pkg::*;
  import ok_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [PADDR_W-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic irq,
    input logic [IRQ_BITS-1:0] irq_status,
    input logic [IRQ_BITS-1:0] irq_enable,
    input logic [IRQ_BITS-1:0] irq_clear,
    input logic commit_applied,
    input logic commit_refused,
    input logic input_error,
    input logic sync_valid,
    input logic sync_found,
    input logic overrun,
    input end_kind_e burst_close_kind,

    input logic [WAIT_W-1:0] wait_count,
    input logic table_en,
    input logic table_bank,

    input bank_state_e [1:0] state,
    input logic [1:0][OPEN_COUNT_W-1:0] open_count,
    input logic active_bank,
    input logic active_valid,
    input logic bank_activate,
    input logic commit_busy,
    input logic soft_reset,

    input logic burst_open,
    input logic burst_open_bank,
    input logic burst_close,
    input logic burst_close_bank,

    input logic lts_rd_en,
    input logic lts_rd_bank,
    input logic list_rd_en,
    input logic list_rd_bank,
    input logic sync_rd_en,
    input logic sync_rd_bank
);

  localparam int unsigned COMMIT_LIMIT = 64;

  logic [1:0] read_bank;
  logic [1:0] opened;
  logic [1:0] closed;
  logic [1:0] locked;
  logic [PADDR_W+36:0] request;

  assign request = {paddr, pwrite, pwdata, pstrb};

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      read_bank[b] = lts_rd_en && lts_rd_bank == 1'(b)
          || list_rd_en && list_rd_bank == 1'(b)
          || sync_rd_en && sync_rd_bank == 1'(b);
      opened[b] = burst_open && burst_open_bank == 1'(b);
      closed[b] = burst_close && burst_close_bank == 1'(b);
      locked[b] = state[b] != BANK_FREE && state[b] != BANK_STAGED;
    end
  end

  // open bursts counted one bit wider than the design, a close on none open ignored
  logic [1:0][OPEN_COUNT_W:0] tracked;

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (!rst_n || soft_reset) begin
        tracked[b] <= '0;
      end else if (opened[b] && !closed[b]) begin
        tracked[b] <= tracked[b] + 1'b1;
      end else if (closed[b] && !opened[b] && tracked[b] != '0) begin
        tracked[b] <= tracked[b] - 1'b1;
      end
    end
  end

  // APB transfer rules
  apb_no_response_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr);

  apb_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  apb_hold_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      request
  ));

  apb_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |-> wait_count < WAIT_W'(TABLE_READ_WAIT));

  apb_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && pready && pslverr |-> prdata == '0);

  // interrupt sources as the interface chapter lists them
  logic [IRQ_BITS-1:0] source;

  always_comb begin
    source = '0;
    source[IRQ_COMMIT_APPLIED] = commit_applied;
    source[IRQ_COMMIT_REFUSED] = commit_refused;
    source[IRQ_BURST_DONE] = burst_close && burst_close_kind == END_DONE;
    source[IRQ_BURST_ABORTED] = burst_close && burst_close_kind == END_ABORT;
    source[IRQ_BURST_REJECTED] = burst_close && burst_close_kind == END_REJECT;
    source[IRQ_INPUT_ERROR] = input_error;
    source[IRQ_SYNC_MISSED] = sync_valid && !sync_found;
    source[IRQ_OVERRUN] = overrun;
  end

  for (genvar b = 0; b < IRQ_BITS; b++) begin : g_irq
    irq_event_wins :
    assert property (@(posedge clk) disable iff (!rst_n) source[b] |=> irq_status[b]);

    irq_held_until_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
        irq_status[b] && !irq_clear[b] |=> irq_status[b]);

    irq_set_only_by_its_source :
    assert property (@(posedge clk) disable iff (!rst_n)
        !irq_status[b] && !source[b] |=> !irq_status[b]);
  end

  // interrupt level
  irq_is_enabled_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

  // bank states
  for (genvar b = 0; b < 2; b++) begin : g_bank
    state_legal :
    assert property (@(posedge clk) disable iff (!rst_n) state[b] <= BANK_DRAINING);

    active_matches_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        (state[b] == BANK_ACTIVE) == (active_valid && active_bank == 1'(b)));

    open_count_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        closed[b] && !opened[b] && !soft_reset |-> open_count[b] != '0);

    open_count_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        opened[b] && !closed[b] |-> open_count[b] != '1);

    open_count_tracks_bursts :
    assert property (@(posedge clk) disable iff (!rst_n)
        tracked[b] <= (OPEN_COUNT_W + 1)'(OPEN_BURSTS_MAX)
        && open_count[b] == OPEN_COUNT_W'(tracked[b]));

    bursts_only_on_used_banks :
    assert property (@(posedge clk) disable iff (!rst_n)
        open_count[b] != '0 |-> state[b] == BANK_ACTIVE || state[b] == BANK_DRAINING);

    draining_has_bursts :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[b] == BANK_DRAINING |-> open_count[b] != '0);

    datapath_reads_locked_bank :
    assert property (@(posedge clk) disable iff (!rst_n) read_bank[b] && !soft_reset |-> locked[b]);

    table_port_not_shared :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(read_bank[b] && table_en && table_bank == 1'(b)));
  end

  detection_on_active_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_open |-> active_valid && burst_open_bank == active_bank);

  // previous bank states
  bank_state_e [1:0] state_before;

  always_ff @(posedge clk) begin
    state_before <= state;
  end

  activate_marks_new_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_activate |-> active_valid && state[active_bank] == BANK_ACTIVE
      && state_before[active_bank] != BANK_ACTIVE);

  commit_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      commit_busy
  ) |-> ##[1:COMMIT_LIMIT] !commit_busy);

endmodule
