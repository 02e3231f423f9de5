module ok_regs_status
  import ok_pkg::*;
  import ok_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ok_status_if.regs status,
    input logic commit_applied,
    input logic commit_refused,
    input logic [IRQ_BITS-1:0] irq_clear,
    output logic [IRQ_BITS-1:0] irq_status,
    output logic [COUNTER_W-1:0] detect_count,
    output logic [COUNTER_W-1:0] reject_count,
    output logic [COUNTER_W-1:0] done_count,
    output logic [COUNTER_W-1:0] abort_count,
    output logic [COUNTER_W-1:0] input_error_count,
    output logic [COUNTER_W-1:0] clip_events,
    output logic [PHASE_W-1:0] coarse_cfo,
    output logic [PHASE_W-1:0] fine_cfo,
    output index_t first_path,
    output logic [FP16_W-1:0] snr,
    output logic [FP16_W-1:0] noise_var,
    output logic [31:0] last_burst,
    output logic [31:0] abort_info,
    output logic [NANT-1:0][15:0] power,
    output logic [31:0] gain
);

  logic closed_done;
  logic closed_abort;
  logic closed_reject;
  logic [IRQ_BITS-1:0] events;

  // rejections and aborts are counted from the end markers, and the burst id from the close
  logic unused_status;
  logic unused_pending;
  assign unused_status = ^{status.burst_open_id, status.reject, status.overrun};

  // peak, slip, sync and loop reports have no register yet
  assign unused_pending = ^{
    status.peak_index,
    status.peak_magnitude,
    status.slip,
    status.sync_valid,
    status.sync_found,
    status.sync_shift,
    status.loop_valid,
    status.loop_freq
  };

  assign closed_done = status.burst_close && status.burst_close_kind == END_DONE;
  assign closed_abort = status.burst_close && status.burst_close_kind == END_ABORT;
  assign closed_reject = status.burst_close && status.burst_close_kind == END_REJECT;

  // counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      detect_count <= '0;
      reject_count <= '0;
      done_count <= '0;
      abort_count <= '0;
      input_error_count <= '0;
      clip_events <= '0;
    end else begin
      detect_count <= detect_count + COUNTER_W'(status.burst_open);
      reject_count <= reject_count + COUNTER_W'(closed_reject);
      done_count <= done_count + COUNTER_W'(closed_done);
      abort_count <= abort_count + COUNTER_W'(closed_abort);
      input_error_count <= input_error_count + COUNTER_W'(status.input_error);
      clip_events <= clip_events + COUNTER_W'(status.clip);
    end
  end

  // last reported values
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coarse_cfo <= '0;
      fine_cfo <= '0;
      first_path <= '0;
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
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | events;
    end
  end

endmodule
