module ok_framer_sync_read
  import ok_pkg::*;
  import ok_framer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic cmd_valid,
    output logic cmd_ready,
    input job_header_t cmd_header,
    input index_t cmd_start,
    input logic [RING_COUNT_W-1:0] cmd_count,
    input logic [PHASE_W-1:0] cmd_phase,
    input logic signed [PHASE_W-1:0] cmd_freq,

    input index_t written,
    input logic room,
    output logic req_valid,
    input logic req_ready,
    output index_t req_start,
    output logic [RING_COUNT_W-1:0] req_count,
    output logic [NANT-1:0] req_antennas,
    output logic reading,

    input logic beat,
    input logic beat_last,
    input logic beat_overwritten,
    output logic first,
    output logic poison,
    output job_header_t header,
    output logic [PHASE_W-1:0] phase,
    output logic signed [PHASE_W-1:0] freq,
    output logic done
);

  localparam int CMUL_LATENCY = 3;

  typedef enum logic [2:0] {
    IDLE,
    PREPARE,
    REQUEST,
    WAIT,
    FINISH
  } state_e;

  state_e state;
  index_t start;
  logic [RING_COUNT_W-1:0] count;
  index_t limit;
  index_t margin;
  logic request;
  logic start_unsafe;
  logic restart;
  logic [CMUL_LATENCY+2:0] finish_delay;

  assign cmd_ready = state == IDLE;
  assign req_valid = state == REQUEST && room;
  assign req_start = start;
  assign req_count = count;
  assign req_antennas = header.two_ant ? 2'b11 : 2'b01;
  assign request = req_valid && req_ready;
  assign reading = state == WAIT;
  assign first = restart;

  always_ff @(posedge clk) begin
    if (state == IDLE && cmd_valid) begin
      header <= cmd_header;
      start  <= cmd_start;
      count  <= cmd_count;
      phase  <= cmd_phase;
      freq   <= cmd_freq;
    end
  end

  // start check at the request, against the first sample plus the span
  always_ff @(posedge clk) begin
    if (state == PREPARE) begin
      limit <= start + index_t'(RING_SPAN) - ((index_t'(count) + index_t'(START_SLACK)) >> 2);
    end
  end

  ok_framer_distance u_margin (
      .minuend(written),
      .subtrahend(limit),
      .addend('0),
      .distance(margin)
  );

  assign start_unsafe = !margin[INDEX_W-1] && margin != '0;

  // sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
    end else begin
      case (state)
        IDLE: begin
          if (cmd_valid) begin
            state <= PREPARE;
          end
        end
        PREPARE: begin
          state <= REQUEST;
        end
        REQUEST: begin
          if (request) begin
            state <= WAIT;
          end
        end
        WAIT: begin
          if (beat && beat_last) begin
            state <= FINISH;
          end
        end
        FINISH: begin
          if (finish_delay[CMUL_LATENCY+2]) begin
            state <= IDLE;
          end
        end
        default: begin
          state <= IDLE;
        end
      endcase
    end
  end

  // the job is done once its last beat has left the derotator and the output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish_delay <= '0;
    end else begin
      finish_delay <= {finish_delay[CMUL_LATENCY+1:0], state == FINISH && finish_delay == '0};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= state == FINISH && finish_delay[CMUL_LATENCY+2];
    end
  end

  // poison and the first beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poison  <= 1'b0;
      restart <= 1'b0;
    end else begin
      if (state == IDLE) begin
        poison <= 1'b0;
      end else if ((request && start_unsafe) || (beat && beat_overwritten)) begin
        poison <= 1'b1;
      end
      if (request) begin
        restart <= 1'b1;
      end else if (beat) begin
        restart <= 1'b0;
      end
    end
  end

endmodule
