module ok_ofdm_rx_checker
  import ok_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_reset,
    input mode_t [1:0] mode,

    input logic burst_open,
    input logic burst_open_bank,
    input burst_id_t burst_open_id,
    input logic burst_close,
    input burst_id_t burst_close_id,
    input logic timing_valid,
    input index_t first_path,

    input logic sync_valid,
    input burst_id_t sync_burst,
    input logic [NSYM_W-1:0] sync_word,
    input logic sync_found,
    input logic signed [7:0] sync_shift,

    input logic job_valid,
    input logic job_ready,
    // only the fields that the plan rules name are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input job_header_t job_header,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic job_bubble,
    input logic job_marker,
    input logic job_antenna,
    input index_t job_index,
    input logic job_first,

    // FFT bins, data bins and equalized symbols, in that order
    input logic [2:0] stage_take,
    /* verilator lint_off UNUSEDSIGNAL */
    input job_header_t [2:0] stage_header,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic llr_valid,
    input logic llr_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input job_header_t llr_header,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic llr_marker,
    input logic llr_last
);

  localparam int unsigned BURSTS = 1 << BURST_ID_W;
  // an ACTIVE and a DRAINING bank can each hold OPEN_BURSTS_MAX bursts
  localparam int unsigned FIFO_W = OPEN_COUNT_W + 1;
  localparam int unsigned FIFO_DEPTH = 1 << FIFO_W;

  logic   running;
  logic   job_take;
  logic   job_start;
  logic   llr_take;
  /* verilator lint_off UNUSEDSIGNAL */
  mode_t  job_mode;
  mode_t  llr_mode;
  /* verilator lint_on UNUSEDSIGNAL */
  index_t size;
  index_t symbol_span;

  assign running = rst_n && !soft_reset;
  assign job_take = job_valid && job_ready && !job_bubble;
  assign job_start = job_take && !job_marker && job_first && !job_antenna;
  assign llr_take = llr_valid && llr_ready;
  assign job_mode = mode[job_header.bank];
  assign llr_mode = mode[llr_header.bank];
  assign size = index_t'(1) << job_mode.log2n;
  assign symbol_span = size + index_t'(job_mode.guard);

  // open bursts, their banks and their order, as seen at the detector and the packer
  logic [BURSTS-1:0] open;
  logic [BURSTS-1:0] burst_bank;
  burst_id_t [FIFO_DEPTH-1:0] order;
  logic [FIFO_W-1:0] order_head;
  logic [FIFO_W:0] order_count;
  logic [1:0][OPEN_COUNT_W:0] bank_open;
  mode_t [1:0] bank_mode;

  logic [1:0] bank_opened;
  logic [1:0] bank_closed;
  logic [FIFO_W-1:0] order_tail;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_opened[b] = burst_open && burst_open_bank == 1'(b);
      bank_closed[b] = burst_close && burst_bank[burst_close_id] == 1'(b);
    end
  end

  assign order_tail = order_head + order_count[FIFO_W-1:0];

  always_ff @(posedge clk) begin
    if (!running) begin
      open <= '0;
      burst_bank <= '0;
      order_head <= '0;
      order_count <= '0;
      bank_open <= '0;
    end else begin
      if (burst_close) begin
        open[burst_close_id] <= 1'b0;
        order_head <= order_head + 1'b1;
      end
      if (burst_open) begin
        open[burst_open_id] <= 1'b1;
        burst_bank[burst_open_id] <= burst_open_bank;
        order[order_tail] <= burst_open_id;
      end
      order_count <= order_count + (FIFO_W + 1)'(burst_open) - (FIFO_W + 1)'(burst_close);
      for (int b = 0; b < 2; b++) begin
        bank_open[b] <= bank_open[b] + (OPEN_COUNT_W + 1)'(bank_opened[b])
            - (OPEN_COUNT_W + 1)'(bank_closed[b]);
        if (bank_opened[b] && bank_open[b] == '0 && !bank_closed[b]) begin
          bank_mode[b] <= mode[b];
        end
      end
    end
  end

  // exactly one end marker per burst, in the order the bursts were opened
  end_marker_closes_open_burst :
  assert property (@(posedge clk) disable iff (!running) burst_close |-> open[burst_close_id]);

  end_markers_in_burst_order :
  assert property (@(posedge clk) disable iff (!running)
      burst_close |-> order_count != '0 && order[order_head] == burst_close_id);

  burst_opens_once :
  assert property (@(posedge clk) disable iff (!running) burst_open |-> !open[burst_open_id]);

  // settings of a bank hold from the opening of its first burst to the close of its last, so a
  // unit that latches them at the first job of a burst sees the values of the whole burst
  for (genvar b = 0; b < 2; b++) begin : g_bank
    settings_fixed_while_bursts_open :
    assert property (@(posedge clk) disable iff (!running)
        bank_open[b] != '0 |-> mode[b] == bank_mode[b]);

    open_bursts_bounded :
    assert property (@(posedge clk) disable iff (!running)
        bank_open[b] <= (OPEN_COUNT_W + 1)'(OPEN_BURSTS_MAX));
  end

  job_on_its_burst_bank :
  assert property (@(posedge clk) disable iff (!running)
      job_take |-> open[job_header.burst_id] && job_header.bank == burst_bank[job_header.burst_id]);

  for (genvar stage = 0; stage < 3; stage++) begin : g_stage
    stage_on_its_burst_bank :
    assert property (@(posedge clk) disable iff (!running)
        stage_take[stage] |-> open[stage_header[stage].burst_id]
        && stage_header[stage].bank == burst_bank[stage_header[stage].burst_id]);
  end

  llr_on_its_burst_bank :
  assert property (@(posedge clk) disable iff (!running)
      llr_take |-> open[llr_header.burst_id] && llr_header.bank == burst_bank[llr_header.burst_id]);

  // window starts: copy 1 at S1 - B, copy 2 one symbol of N later, data symbol 0 at N + G after
  // copy 2, and each further data symbol N + G later, plus L after every K-th symbol, plus a
  // slip of at most one sample when the timing loop is on. A found sync word with a nonzero shift
  // sets the correction of data symbol m + J after it to the one it was placed with plus its
  // shift, or leaves that symbol to the timing loop.
  index_t anchor;
  index_t previous_start;
  burst_id_t previous_burst;
  job_type_e previous_type;
  logic [NSYM_W-1:0] previous_symbol;
  logic [SYNC_PERIOD_W-1:0] group_count;
  logic window_known;
  index_t expected_start;
  logic sync_gap;
  index_t slip;

  always_ff @(posedge clk) begin
    if (!running) begin
      anchor <= '0;
      window_known <= 1'b0;
      previous_start <= '0;
      previous_burst <= '0;
      previous_type <= JOB_END;
      previous_symbol <= '0;
      group_count <= '0;
    end else begin
      if (timing_valid) begin
        anchor <= first_path;
      end
      if (job_start && job_header.job_type inside {JOB_LTS1, JOB_LTS2, JOB_DATA}) begin
        window_known <= 1'b1;
        previous_start <= job_index;
        previous_burst <= job_header.burst_id;
        previous_type <= job_header.job_type;
        previous_symbol <= job_header.symbol;
        if (job_header.job_type == JOB_DATA) begin
          group_count <= sync_gap || job_header.symbol == '0 ? SYNC_PERIOD_W'(1)
              : group_count + 1'b1;
        end
      end
    end
  end

  assign sync_gap = job_mode.sync_len != '0 && job_mode.sync_period != '0
      && job_header.symbol != '0 && group_count == job_mode.sync_period;

  always_comb begin
    expected_start = previous_start + symbol_span;
    if (sync_gap) begin
      expected_start = expected_start + index_t'(job_mode.sync_len);
    end
  end

  assign slip = job_index - expected_start;

  // sync-word results by word number modulo eight, enough for the J words a burst can have
  // between a word and the data job it moves
  localparam int WORD_SLOTS = 8;
  localparam int SLOT_W = $clog2(WORD_SLOTS);
  localparam int HISTORY = 8;

  // J: the smallest j >= 2 whose data symbol m + j ends T_R samples or more after the word
  function automatic int word_slot(logic [LOG2N_W-1:0] log2n, logic two_ant,
                                   logic [GUARD_W-1:0] guard, logic [SYNC_LEN_W-1:0] sync_len,
                                   logic [SYNC_PERIOD_W-1:0] sync_period);
    int length;
    int needed;
    int reach;
    length = 1 << log2n;
    needed = int'(SYNC_SLOT_BASE) + int'(sync_len) / 4 + (two_ant ? 2 * length : length) / 4;
    reach  = 2 * (length + int'(guard)) + (sync_period == SYNC_PERIOD_W'(1) ? int'(sync_len) : 0);
    for (int j = 2; j < HISTORY; j++) begin
      if (reach >= needed) return j;
      reach += length + int'(guard) + (j % int'(sync_period) == 0 ? int'(sync_len) : 0);
    end
    return HISTORY;
  endfunction

  logic [WORD_SLOTS-1:0] word_known;
  logic [WORD_SLOTS-1:0] word_found;
  burst_id_t [WORD_SLOTS-1:0] word_burst;
  logic [WORD_SLOTS-1:0][NSYM_W-1:0] word_number;
  logic signed [WORD_SLOTS-1:0][7:0] word_shift;
  logic [NSYM_W-1:0] words_passed;
  logic [HISTORY-1:0] gap_history;
  logic [HISTORY-1:0][NSYM_W-1:0] word_history;
  int slot;
  logic [NSYM_W-1:0] last_word;
  logic [SLOT_W-1:0] applied_slot;
  logic word_applies;
  logic word_result_known;
  index_t correction_seen;
  index_t [WORD_SLOTS-1:0] word_reference;
  logic [SYNC_PERIOD_W:0] next_group;
  logic word_follows;
  logic [SLOT_W-1:0] next_word;
  index_t word_step;
  logic loop_step;
  logic step_in_rule;

  always_ff @(posedge clk) begin
    if (!running) begin
      word_known   <= '0;
      words_passed <= '0;
      gap_history  <= '0;
    end else begin
      if (sync_valid) begin
        word_known[SLOT_W'(sync_word)]  <= 1'b1;
        word_found[SLOT_W'(sync_word)]  <= sync_found;
        word_burst[SLOT_W'(sync_word)]  <= sync_burst;
        word_number[SLOT_W'(sync_word)] <= sync_word;
        word_shift[SLOT_W'(sync_word)]  <= sync_shift;
      end
      if (job_start && job_header.job_type == JOB_DATA) begin
        gap_history <= job_header.symbol == '0 ? '0 : {gap_history[HISTORY-2:0], sync_gap};
        word_history <= {word_history[HISTORY-2:0], words_passed};
        correction_seen <= job_header.symbol == '0 ? '0 : correction_seen + slip;
        if (word_follows) begin
          word_reference[next_word] <= job_header.symbol == '0 ? '0 : correction_seen + slip;
        end
        if (job_header.symbol == '0) begin
          words_passed <= '0;
        end else if (sync_gap) begin
          words_passed <= words_passed + 1'b1;
        end
      end
    end
  end

  // data job m + J carries the shift of the word that followed data symbol m, whose gap came
  // before data job m + 1
  assign slot = job_mode.sync_len != '0 && job_mode.sync_period != '0 ? word_slot(
      job_mode.log2n, job_mode.two_ant, job_mode.guard, job_mode.sync_len, job_mode.sync_period
  ) : 2;
  assign word_applies = job_header.symbol != '0 && gap_history[slot-2];
  assign last_word = word_history[slot-2];
  assign applied_slot = SLOT_W'(last_word);
  assign word_result_known = word_known[applied_slot] &&
      word_burst[applied_slot] == job_header.burst_id && word_number[applied_slot] == last_word;
  // a word follows the K-th data job of each group but the last data job
  assign next_group = sync_gap || job_header.symbol == '0 ? (SYNC_PERIOD_W + 1)'(1) :
      (SYNC_PERIOD_W + 1)'(group_count) + 1'b1;
  assign word_follows = job_mode.sync_len != '0 && job_mode.sync_period != '0 &&
      next_group == (SYNC_PERIOD_W + 1)'(job_mode.sync_period) &&
      job_header.symbol != job_mode.nsym - 1'b1;
  assign next_word = job_header.symbol == '0 ? '0 : SLOT_W'(words_passed) + SLOT_W'(sync_gap);

  assign word_step = word_reference[applied_slot] + index_t'(signed'(word_shift[applied_slot])) -
      correction_seen;
  assign loop_step = slip == '0 || job_mode.time_loop_en && (slip == index_t'(1) || slip == '1);
  assign step_in_rule = word_applies && word_found[applied_slot] && word_shift[applied_slot] != '0 ?
      slip == word_step || job_mode.time_loop_en && loop_step : loop_step;

  lts1_window_at_first_path :
  assert property (@(posedge clk) disable iff (!running)
      job_start && job_header.job_type == JOB_LTS1
      |-> job_index == anchor - index_t'(job_mode.backoff));

  lts2_window_after_copy_1 :
  assert property (@(posedge clk) disable iff (!running)
      job_start && job_header.job_type == JOB_LTS2
      |-> window_known && previous_type == JOB_LTS1 && previous_burst == job_header.burst_id
      && job_index == previous_start + size);

  first_data_window_after_copy_2 :
  assert property (@(posedge clk) disable iff (!running)
      job_start && job_header.job_type == JOB_DATA && job_header.symbol == '0
      |-> window_known && previous_type == JOB_LTS2 && previous_burst == job_header.burst_id
      && job_index == previous_start + symbol_span);

  data_windows_in_step :
  assert property (@(posedge clk) disable iff (!running)
      job_start && job_header.job_type == JOB_DATA && job_header.symbol != '0
      |-> window_known && previous_type == JOB_DATA && previous_burst == job_header.burst_id
      && job_header.symbol == previous_symbol + 1'b1
      && step_in_rule);

  word_result_before_its_shift :
  assert property (@(posedge clk) disable iff (!running)
      job_start && job_header.job_type == JOB_DATA && word_applies |-> word_result_known);

  // one LLR set per data-list entry per data symbol, symbols in order, and every symbol of a
  // completed burst
  logic [NDATA_W-1:0] beats;
  logic [NSYM_W-1:0] symbols;
  burst_id_t llr_burst;

  always_ff @(posedge clk) begin
    if (!running) begin
      beats <= '0;
      symbols <= '0;
      llr_burst <= '0;
    end else if (llr_take) begin
      if (llr_marker) begin
        beats   <= '0;
        symbols <= '0;
      end else begin
        llr_burst <= llr_header.burst_id;
        beats <= llr_last ? '0 : beats + 1'b1;
        if (llr_last) begin
          symbols <= symbols + 1'b1;
        end
      end
    end
  end

  llr_set_per_data_entry :
  assert property (@(posedge clk) disable iff (!running)
      llr_take && !llr_marker && llr_last |-> beats + 1'b1 == llr_mode.ndata);

  llr_symbol_in_order :
  assert property (@(posedge clk) disable iff (!running)
      llr_take && !llr_marker && beats == '0 |-> llr_header.symbol == symbols);

  llr_set_within_one_burst :
  assert property (@(posedge clk) disable iff (!running)
      llr_take && beats != '0 |-> !llr_marker && llr_header.burst_id == llr_burst);

  completed_burst_has_every_symbol :
  assert property (@(posedge clk) disable iff (!running)
      llr_take && llr_marker && llr_header.end_kind == END_DONE
      |-> beats == '0 && symbols == llr_mode.nsym);

  // the rules above must be exercised, not only hold
  window_checked_for_data :
  cover property (@(posedge clk) disable iff (!running)
      job_start && job_header.job_type == JOB_DATA && job_header.symbol != '0);

  window_checked_after_sync_gap :
  cover property (@(posedge clk) disable iff (!running)
      job_start && job_header.job_type == JOB_DATA && sync_gap);

  window_checked_with_word_shift :
  cover property (@(posedge clk) disable iff (!running)
      job_start && job_header.job_type == JOB_DATA && word_applies && word_found[applied_slot] &&
      slip == word_step && slip != '0);

  window_checked_with_slip :
  cover property (@(posedge clk) disable iff (!running)
      job_start && job_header.job_type == JOB_DATA && job_header.symbol != '0 && slip != '0);

  llr_set_checked :
  cover property (@(posedge clk) disable iff (!running) llr_take && !llr_marker && llr_last);

  completed_burst_checked :
  cover property (@(posedge clk) disable iff (!running)
      llr_take && llr_marker && llr_header.end_kind == END_DONE);

  end_marker_behind_open_burst :
  cover property (@(posedge clk) disable iff (!running) burst_close && order_count > 1);

endmodule
