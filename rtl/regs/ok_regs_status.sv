module ok_regs_status
  import ok_pkg::*;
  import ok_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ok_status_if.regs status,
    input logic commit_applied,
    input logic commit_refused,
    input logic counter_clear,
    input logic [IRQ_BITS-1:0] irq_clear,
    output logic [IRQ_BITS-1:0] irq_status,
    input logic [WORD_INDEX_W-1:0] read_word,
    output logic [31:0] read_data
);

  typedef enum logic [3:0] {
    COUNT_DETECT,
    COUNT_REJECT,
    COUNT_DONE,
    COUNT_ABORT,
    COUNT_INPUT_ERROR,
    COUNT_CLIP,
    COUNT_OVERRUN,
    COUNT_SLIP_LATE,
    COUNT_SLIP_EARLY,
    COUNT_SYNC_FOUND,
    COUNT_SYNC_MISSED,
    COUNT_TOTAL
  } counter_e;

  typedef enum logic [1:0] {
    BURST_SLIP_LATE,
    BURST_SLIP_EARLY,
    BURST_SYNC_FOUND,
    BURST_SYNC_MISSED
  } burst_counter_e;

  localparam int unsigned COUNTERS = int'(COUNT_TOTAL);
  localparam int unsigned BURST_COUNTERS = 4;

  logic closed_done;
  logic closed_abort;
  logic closed_reject;
  logic slip_late;
  logic slip_early;
  logic sync_found;
  logic sync_missed;
  logic [COUNTERS-1:0] counted;
  logic [BURST_COUNTERS-1:0] burst_counted;
  logic [IRQ_BITS-1:0] events;

  logic [COUNTERS-1:0][COUNTER_W-1:0] counter;
  logic [BURST_COUNTERS-1:0][BURST_COUNT_W-1:0] burst_counter;
  logic [PHASE_W-1:0] coarse_cfo;
  logic [PHASE_W-1:0] fine_cfo;
  index_t first_path;
  index_t peak_index;
  logic [31:0] peak_magnitude;
  logic [PHASE_W-1:0] loop_freq;
  logic [7:0] sync_shift;
  logic sync_last_found;
  logic [FP16_W-1:0] snr;
  logic [FP16_W-1:0] noise_var;
  logic [31:0] last_burst;
  logic [31:0] abort_info;
  logic [NANT-1:0][15:0] power;
  logic [31:0] gain;

  // rejections are counted from the end markers, and the burst id from the close
  logic unused_status;
  assign unused_status = ^{status.burst_open_id, status.reject};

  // events
  assign closed_done = status.burst_close && status.burst_close_kind == END_DONE;
  assign closed_abort = status.burst_close && status.burst_close_kind == END_ABORT;
  assign closed_reject = status.burst_close && status.burst_close_kind == END_REJECT;
  assign slip_late = status.slip == 2'sd1;
  assign slip_early = status.slip == -2'sd1;
  assign sync_found = status.sync_valid && status.sync_found;
  assign sync_missed = status.sync_valid && !status.sync_found;

  always_comb begin
    counted = '0;
    counted[COUNT_DETECT] = status.burst_open;
    counted[COUNT_REJECT] = closed_reject;
    counted[COUNT_DONE] = closed_done;
    counted[COUNT_ABORT] = closed_abort;
    counted[COUNT_INPUT_ERROR] = status.input_error;
    counted[COUNT_CLIP] = status.clip;
    counted[COUNT_OVERRUN] = status.overrun;
    counted[COUNT_SLIP_LATE] = slip_late;
    counted[COUNT_SLIP_EARLY] = slip_early;
    counted[COUNT_SYNC_FOUND] = sync_found;
    counted[COUNT_SYNC_MISSED] = sync_missed;
    burst_counted = '0;
    burst_counted[BURST_SLIP_LATE] = slip_late;
    burst_counted[BURST_SLIP_EARLY] = slip_early;
    burst_counted[BURST_SYNC_FOUND] = sync_found;
    burst_counted[BURST_SYNC_MISSED] = sync_missed;
  end

  // running counters, saturating, a clear in the cycle of an event keeps the event
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counter <= '0;
    end else begin
      for (int c = 0; c < COUNTERS; c++) begin
        if (counter_clear) begin
          counter[c] <= COUNTER_W'(counted[c]);
        end else if (counted[c] && counter[c] != '1) begin
          counter[c] <= counter[c] + 1'b1;
        end
      end
    end
  end

  // per-burst counts restart at the hand-over of an accepted burst
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_counter <= '0;
    end else begin
      for (int c = 0; c < BURST_COUNTERS; c++) begin
        if (status.timing_valid) begin
          burst_counter[c] <= BURST_COUNT_W'(burst_counted[c]);
        end else if (burst_counted[c] && burst_counter[c] != '1) begin
          burst_counter[c] <= burst_counter[c] + 1'b1;
        end
      end
    end
  end

  // last reported values
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coarse_cfo <= '0;
      fine_cfo <= '0;
      first_path <= '0;
      peak_index <= '0;
      peak_magnitude <= '0;
      loop_freq <= '0;
      sync_shift <= '0;
      sync_last_found <= 1'b0;
      snr <= '0;
      noise_var <= '0;
      last_burst <= '0;
      abort_info <= '0;
      power <= '0;
      gain <= '0;
    end else begin
      power <= status.power;
      gain  <= 32'({status.gain_freeze, 1'b0, status.gain_index});
      if (status.coarse_valid) begin
        coarse_cfo <= status.coarse_freq;
      end
      if (status.fine_valid) begin
        fine_cfo <= status.fine_freq;
      end
      if (status.timing_valid) begin
        first_path <= status.first_path;
        peak_index <= status.peak_index;
        peak_magnitude <= status.peak_magnitude;
      end
      if (status.loop_valid) begin
        loop_freq <= status.loop_freq;
      end
      if (status.sync_valid) begin
        sync_shift <= status.sync_found ? status.sync_shift : '0;
        sync_last_found <= status.sync_found;
      end
      if (status.snr_valid) begin
        snr <= status.snr;
        noise_var <= status.noise_var;
      end
      if (status.burst_close) begin
        last_burst <= {
          status.burst_close_symbols,
          5'd0,
          status.burst_close_bank,
          status.burst_close_kind,
          status.burst_close_id
        };
      end
      if (closed_abort) begin
        abort_info <= {status.burst_close_symbols, 8'd0, status.burst_close_id};
      end
    end
  end

  // interrupt status, an event beats a clearing write in the same cycle
  always_comb begin
    events = '0;
    events[IRQ_COMMIT_APPLIED] = commit_applied;
    events[IRQ_COMMIT_REFUSED] = commit_refused;
    events[IRQ_BURST_DONE] = closed_done;
    events[IRQ_BURST_ABORTED] = closed_abort;
    events[IRQ_BURST_REJECTED] = closed_reject;
    events[IRQ_INPUT_ERROR] = status.input_error;
    events[IRQ_SYNC_MISSED] = sync_missed;
    events[IRQ_OVERRUN] = status.overrun;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | events;
    end
  end

  // read-back
  always_comb begin
    case (read_word)
      G_IRQ_STATUS: read_data = 32'(irq_status);
      G_DETECT_COUNT: read_data = counter[COUNT_DETECT];
      G_REJECT_COUNT: read_data = counter[COUNT_REJECT];
      G_DONE_COUNT: read_data = counter[COUNT_DONE];
      G_ABORT_COUNT: read_data = counter[COUNT_ABORT];
      G_INPUT_ERROR_COUNT: read_data = counter[COUNT_INPUT_ERROR];
      G_CLIP_EVENTS: read_data = counter[COUNT_CLIP];
      G_OVERRUN_COUNT: read_data = counter[COUNT_OVERRUN];
      G_COARSE_CFO: read_data = coarse_cfo;
      G_FINE_CFO: read_data = fine_cfo;
      G_FIRST_PATH: read_data = first_path;
      G_SNR: read_data = 32'(snr);
      G_NOISE_VAR: read_data = 32'(noise_var);
      G_LAST_BURST: read_data = last_burst;
      G_ABORT_INFO: read_data = abort_info;
      G_GAIN: read_data = gain;
      G_POWER0: read_data = 32'(power[0]);
      G_POWER1: read_data = 32'(power[1]);
      G_PEAK_INDEX: read_data = peak_index;
      G_PEAK_MAGNITUDE: read_data = peak_magnitude;
      G_LOOP_FREQ: read_data = loop_freq;
      G_BURST_SLIPS: read_data = {burst_counter[BURST_SLIP_EARLY], burst_counter[BURST_SLIP_LATE]};
      G_BURST_SYNC: read_data = {burst_counter[BURST_SYNC_MISSED], burst_counter[BURST_SYNC_FOUND]};
      G_SYNC_LAST: read_data = {23'd0, sync_last_found, sync_shift};
      G_SLIP_LATE_COUNT: read_data = counter[COUNT_SLIP_LATE];
      G_SLIP_EARLY_COUNT: read_data = counter[COUNT_SLIP_EARLY];
      G_SYNC_FOUND_COUNT: read_data = counter[COUNT_SYNC_FOUND];
      G_SYNC_MISSED_COUNT: read_data = counter[COUNT_SYNC_MISSED];
      default: read_data = '0;
    endcase
  end

endmodule
