module ok_regs_status_formal
  import ok_pkg::*;
  import ok_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic commit_applied,
    input logic commit_refused,
    input logic counter_clear,
    input logic [IRQ_BITS-1:0] irq_clear,
    input logic [WORD_INDEX_W-1:0] read_word,
    input logic input_error,
    input logic clip,
    input logic burst_open,
    input logic overrun,
    input logic signed [1:0] slip,
    input logic sync_valid,
    input logic sync_found,
    input logic timing_valid,
    input logic burst_close,
    input end_kind_e burst_close_kind
);

  logic [IRQ_BITS-1:0] irq_status;
  logic [31:0] read_data;
  logic started = 1'b0;

  ok_status_if status ();

  assign status.input_error = input_error;
  assign status.clip = clip;
  assign status.power = '0;
  assign status.gain_index = '0;
  assign status.gain_freeze = 1'b0;
  assign status.burst_open = burst_open;
  assign status.burst_open_bank = 1'b0;
  assign status.burst_open_id = '0;
  assign status.detector_busy = 1'b0;
  assign status.detector_deciding = 1'b0;
  assign status.coarse_valid = 1'b0;
  assign status.coarse_freq = '0;
  assign status.fine_valid = 1'b0;
  assign status.fine_freq = '0;
  assign status.timing_valid = timing_valid;
  assign status.first_path = '0;
  assign status.reject = 1'b0;
  assign status.overrun = overrun;
  assign status.peak_index = '0;
  assign status.peak_magnitude = '0;
  assign status.slip = slip;
  assign status.sync_valid = sync_valid;
  assign status.sync_found = sync_found;
  assign status.sync_shift = '0;
  assign status.loop_valid = 1'b0;
  assign status.loop_freq = '0;
  assign status.snr_valid = 1'b0;
  assign status.snr = '0;
  assign status.noise_var = '0;
  assign status.burst_close = burst_close;
  assign status.burst_close_bank = 1'b0;
  assign status.burst_close_id = '0;
  assign status.burst_close_kind = burst_close_kind;
  assign status.burst_close_symbols = '0;

  ok_regs_status dut (
      .clk(clk),
      .rst_n(rst_n),
      .status(status.regs),
      .commit_applied(commit_applied),
      .commit_refused(commit_refused),
      .counter_clear(counter_clear),
      .irq_clear(irq_clear),
      .irq_status(irq_status),
      .read_word(read_word),
      .read_data(read_data)
  );

  // the proof starts in reset, and one register address is watched for the whole trace
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  always_ff @(posedge clk) begin
    if (started) begin
      assume (read_word == $past(read_word));
    end
  end

  // interrupt sources and counted events, as the interface chapter lists them
  logic [IRQ_BITS-1:0] source;
  logic counted;
  logic running_counter;
  logic burst_field;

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

  always_comb begin
    running_counter = 1'b1;
    counted = 1'b0;
    case (read_word)
      G_DETECT_COUNT: counted = burst_open;
      G_REJECT_COUNT: counted = source[IRQ_BURST_REJECTED];
      G_DONE_COUNT: counted = source[IRQ_BURST_DONE];
      G_ABORT_COUNT: counted = source[IRQ_BURST_ABORTED];
      G_INPUT_ERROR_COUNT: counted = input_error;
      G_CLIP_EVENTS: counted = clip;
      G_OVERRUN_COUNT: counted = overrun;
      G_SLIP_LATE_COUNT: counted = slip == 2'sd1;
      G_SLIP_EARLY_COUNT: counted = slip == -2'sd1;
      G_SYNC_FOUND_COUNT: counted = sync_valid && sync_found;
      G_SYNC_MISSED_COUNT: counted = source[IRQ_SYNC_MISSED];
      default: running_counter = 1'b0;
    endcase
  end

  assign burst_field = read_word == G_BURST_SLIPS || read_word == G_BURST_SYNC;

  always_ff @(posedge clk) begin
    if (started && $past(rst_n)) begin
      // an event sets its bit even in the cycle of a clear, and only a clear or a reset removes it
      for (int b = 0; b < IRQ_BITS; b++) begin
        if ($past(source[b])) begin
          assert (irq_status[b]);
        end
        if ($past(irq_status[b]) && !$past(irq_clear[b])) begin
          assert (irq_status[b]);
        end
        if (!$past(irq_status[b]) && !$past(source[b])) begin
          assert (!irq_status[b]);
        end
      end

      // a running counter adds its event, stops at the top and restarts from the event on a clear
      if (running_counter) begin
        if ($past(counter_clear)) begin
          assert (read_data == 32'($past(counted)));
        end else if ($past(counted) && $past(read_data) != '1) begin
          assert (read_data == $past(read_data) + 1'b1);
        end else begin
          assert (read_data == $past(read_data));
        end
      end

      // per-burst fields never wrap and restart only at the hand-over
      if (burst_field && !$past(timing_valid)) begin
        assert (read_data[15:0] >= $past(read_data[15:0]));
        assert (read_data[31:16] >= $past(read_data[31:16]));
      end
    end
  end

endmodule
