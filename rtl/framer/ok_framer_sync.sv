module ok_framer_sync
  import ok_pkg::*;
  import ok_framer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ok_timing_if.sink timing,
    ok_tap_if.sink cir,

    input burst_id_t burst,
    input logic open,
    input logic clear,

    input logic request,
    input job_header_t request_header,
    input index_t request_start,
    input logic [RING_COUNT_W-1:0] request_count,
    input logic [PHASE_W-1:0] request_phase,
    input logic signed [PHASE_W-1:0] request_freq,
    output logic pending,
    output logic result_owed,

    input index_t corr_written,
    output logic cmd_valid,
    input logic cmd_ready,
    output job_header_t cmd_header,
    output index_t cmd_start,
    output logic [RING_COUNT_W-1:0] cmd_count,
    output logic [PHASE_W-1:0] cmd_phase,
    output logic signed [PHASE_W-1:0] cmd_freq,

    output logic result_valid,
    output logic [NSYM_W-1:0] result_word,
    output logic result_found,
    output logic signed [7:0] result_shift,
    input logic result_pop,

    output logic set_valid,
    output burst_id_t set_burst,
    output logic [NSYM_W-1:0] set_word,
    input logic set_release,
    input logic tap_antenna,
    input logic [$clog2(CIR_TAPS)-1:0] tap_index,
    output dero_t tap_value
);

  localparam int RESULT_DEPTH = 4;
  localparam int TAP_W = $clog2(CIR_TAPS);

  typedef struct packed {
    logic [NSYM_W-1:0] word;
    logic found;
    logic signed [7:0] shift;
  } result_t;

  // correlation job waiting for its samples
  index_t request_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else if (clear) begin
      pending <= 1'b0;
    end else if (request) begin
      pending <= 1'b1;
    end else if (cmd_valid && cmd_ready) begin
      pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (request) begin
      cmd_header  <= request_header;
      cmd_start   <= request_start;
      cmd_count   <= request_count;
      cmd_phase   <= request_phase;
      cmd_freq    <= request_freq;
      request_end <= request_start + index_t'(request_count);
    end
  end

  assign cmd_valid = pending && arrived(corr_written, request_end);

  // the fine timing unit takes one job at a time, and a word's result can come after the burst has
  // closed, so no correlator job starts while one is owed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_owed <= 1'b0;
    end else if (cmd_valid && cmd_ready) begin
      result_owed <= 1'b1;
    end else if (timing.sync_valid) begin
      result_owed <= 1'b0;
    end
  end

  // word results, in word order
  result_t result_in;
  result_t result_head;
  logic result_push;
  /* verilator lint_off UNUSEDSIGNAL */
  logic result_in_ready;
  logic [$clog2(RESULT_DEPTH+1)-1:0] result_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign result_push = timing.sync_valid && timing.burst_id == burst && open;
  assign result_in = '{
          word: timing.sync_word,
          found: timing.sync_found,
          shift: timing.sync_shift
      };

  ok_fifo #(
      .WIDTH($bits(result_t)),
      .DEPTH(RESULT_DEPTH)
  ) u_results (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(result_push),
      .in_ready(result_in_ready),
      .in_data(result_in),
      .out_valid(result_valid),
      .out_ready(result_pop || (result_valid && !open)),
      .out_data(result_head),
      .count(result_count)
  );

  assign result_word  = result_head.word;
  assign result_found = result_head.found;
  assign result_shift = result_head.shift;

  // one CIR set at a time, dropped unless the open burst may want it
  logic signed [NANT-1:0][1:0][DERO_W-1:0] taps[CIR_TAPS];
  logic held;
  logic filling;
  logic taking;
  logic keep;
  logic cir_beat;
  // only the burst id and the word number of a set are checked
  /* verilator lint_off UNUSEDSIGNAL */
  job_header_t cir_header;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cir_header = cir.header;

  // no set is taken while in reset
  always_ff @(posedge clk) begin
    taking <= rst_n;
  end

  assign cir.ready = taking && rst_n && !held;
  assign cir_beat = cir.valid && cir.ready;
  assign keep = open && cir_header.burst_id == burst;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      filling <= 1'b0;
    end else if (!open || set_release) begin
      held <= 1'b0;
      filling <= 1'b0;
    end else if (cir_beat) begin
      if (cir.tap == '0) begin
        filling <= keep;
      end
      if (cir.last) begin
        held <= (cir.tap == '0 ? keep : filling) && cir.tap == TAP_W'(CIR_TAPS - 1);
        filling <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cir_beat) begin
      taps[cir.tap] <= cir.value;
      if (cir.tap == '0) begin
        set_burst <= cir_header.burst_id;
        set_word  <= cir_header.symbol;
      end
    end
  end

  assign set_valid = held;
  assign tap_value = '{re: taps[tap_index][tap_antenna][0], im: taps[tap_index][tap_antenna][1]};

endmodule
