module ok_framer_slot
  import ok_pkg::*;
  import ok_framer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic handoff,
    input outcome_e outcome,
    // only the sync fields and the sizes of either mode are read
    /* verilator lint_off UNUSEDSIGNAL */
    input burst_mode_t acq_mode,
    input burst_mode_t mode,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic idle,
    input logic [NSYM_W-1:0] symbol,
    input logic data_finish,
    input logic last_symbol,
    input logic word_due,
    input logic word_match,
    input logic result_found,

    output logic [NSYM_W-1:0] word_count,
    output logic [NSYM_W-1:0] wait_word,
    output logic [NSYM_W-1:0] needed_word,
    output logic finished,
    output logic words_open,
    output logic more_words,
    output logic slot_due,
    output logic refresh_due
);

  localparam int REACH_W = 16;
  localparam int SLOT_W = 3;
  localparam int SLOT_MIN = 2;

  // the slot J of the burst, stepped up from 2 at the hand-over
  logic [SLOT_W-1:0] slot;
  logic slot_busy;
  logic slot_reached;
  logic [REACH_W-1:0] slot_reach;
  logic [REACH_W-1:0] slot_need;
  logic [SYNC_PERIOD_W-1:0] slot_phase;
  logic [REACH_W-1:0] slot_size;
  logic [REACH_W-1:0] slot_step;
  logic slot_sync;

  assign slot_sync = acq_mode.sync_len != '0 && acq_mode.sync_period != '0;
  assign slot_size = REACH_W'(length_of(acq_mode.log2n));
  assign slot_reached = slot_reach >= slot_need;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy <= 1'b0;
    end else if (handoff) begin
      slot_busy <= outcome == OUTCOME_GO && slot_sync;
    end else if (slot_busy && slot_reached) begin
      slot_busy <= 1'b0;
    end
  end

  // floor((j - 1) / K) steps up by one after every j that is a multiple of K
  always_ff @(posedge clk) begin
    if (handoff) begin
      slot <= SLOT_W'(SLOT_MIN);
      slot_step <= slot_size + REACH_W'(acq_mode.guard);
      slot_phase <= acq_mode.sync_period <= SYNC_PERIOD_W'(SLOT_MIN) ? '0 : SYNC_PERIOD_W'(SLOT_MIN);
      slot_reach <= ((slot_size + REACH_W'(acq_mode.guard)) << 1) +
          (acq_mode.sync_period == SYNC_PERIOD_W'(1) ? REACH_W'(acq_mode.sync_len) : '0);
      slot_need <= REACH_W'(SYNC_SLOT_BASE) + REACH_W'(acq_mode.sync_len >> 2) +
          ((slot_size << acq_mode.two_ant) >> 2);
    end else if (slot_busy && !slot_reached) begin
      slot <= slot + 1'b1;
      slot_phase <= slot_phase == mode.sync_period - 1'b1 ? '0 : slot_phase + 1'b1;
      slot_reach <= slot_reach + slot_step + (slot_phase == '0 ? REACH_W'(mode.sync_len) : '0);
    end
  end

  // words wait in order: word w decides data symbol m_w + J and is awaited after data job m_w + J - 1
  logic [NSYM_W:0] wait_base;
  logic [NSYM_W:0] wait_symbol;
  logic found_any;
  logic [REFRESH_W-1:0] refresh_count;
  logic [REFRESH_W-1:0] refresh_last;

  assign wait_symbol = wait_base + (NSYM_W + 1)'(slot);
  assign words_open = wait_word != word_count;
  assign slot_due = words_open && wait_symbol == {1'b0, symbol} + 1'b1;
  assign more_words = wait_word + 1'b1 != word_count;
  assign refresh_last = mode.refresh_period == '0 ? '0 : mode.refresh_period - 1'b1;
  assign refresh_due = result_found && found_any && refresh_count == refresh_last;

  always_ff @(posedge clk) begin
    if (idle) begin
      word_count <= '0;
      wait_word <= '0;
      wait_base <= (NSYM_W + 1)'(acq_mode.sync_period) - 1'b1;
      found_any <= 1'b0;
      refresh_count <= '0;
      finished <= 1'b0;
    end else begin
      if (data_finish) begin
        finished <= last_symbol;
        if (word_due) begin
          word_count <= word_count + 1'b1;
        end
      end
      if (word_match) begin
        needed_word <= wait_word;
        wait_word   <= wait_word + 1'b1;
        wait_base   <= wait_base + (NSYM_W + 1)'(mode.sync_period);
      end
      if (word_match && result_found) begin
        found_any <= 1'b1;
        refresh_count <= !found_any || refresh_count == refresh_last ? '0 : refresh_count + 1'b1;
      end
    end
  end

endmodule
