module ok_framer_fft_feeder
  import ok_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic cmd_valid,
    output logic cmd_ready,
    input logic cmd_marker,
    input job_header_t cmd_header,
    input index_t cmd_start,
    input logic [PHASE_W-1:0] cmd_phase,
    input logic signed [PHASE_W-1:0] cmd_freq,

    output logic done,
    output logic done_poison,

    ok_ring_rd_if.reader ring,
    ok_job_if.source job
);

  localparam int HEAD = 8;
  localparam int DRAIN_EXTRA = 64;
  localparam int START_SLACK = 64;
  localparam int LENGTH_W = LOG2N_MAX + 2;

  typedef enum logic [3:0] {
    IDLE,
    DRAIN,
    PREPARE,
    HEAD_REQUEST,
    HEAD_WAIT,
    REST_REQUEST,
    REST_WAIT,
    SECOND_REQUEST,
    SECOND_WAIT,
    FINISH,
    MARKER
  } state_e;

  typedef struct packed {
    dero_t sample;
    index_t index;
    logic antenna;
    logic first;
    logic last;
    logic overwritten;
  } beat_t;

  typedef struct packed {
    index_t index;
    logic   antenna;
    logic   first;
    logic   last;
    logic   overwritten;
  } tag_t;

  state_e state;
  job_header_t header;
  index_t start;
  logic [PHASE_W-1:0] phase;
  logic signed [PHASE_W-1:0] freq;
  logic [LOG2N_W-1:0] previous_log2n;
  logic previous_valid;
  logic [LENGTH_W-1:0] drain_left;
  logic [LENGTH_W-1:0] length;
  logic [LENGTH_W:0] reads;
  logic poison;
  logic first_sent;
  logic last_sent;
  logic marker_sent;
  logic read_antenna;
  logic read_restart;
  logic read_final;
  logic request;
  logic accepted;

  assign length = LENGTH_W'(1) << header.log2n;
  assign reads = header.two_ant ? {length, 1'b0} : {1'b0, length};
  assign cmd_ready = state == IDLE;
  assign request = ring.req_valid && ring.req_ready;
  assign accepted = job.valid && job.ready;

  // ring requests
  always_comb begin
    ring.req_valid = 1'b0;
    ring.req_start = start;
    ring.req_count = RING_COUNT_W'(HEAD);
    ring.req_antennas = 2'b01;
    case (state)
      HEAD_REQUEST: begin
        ring.req_valid = 1'b1;
      end
      REST_REQUEST: begin
        ring.req_valid = 1'b1;
        ring.req_start = start + index_t'(HEAD);
        ring.req_count = RING_COUNT_W'(length - LENGTH_W'(HEAD));
      end
      SECOND_REQUEST: begin
        ring.req_valid = 1'b1;
        ring.req_count = RING_COUNT_W'(length);
        ring.req_antennas = 2'b10;
      end
      default: begin
      end
    endcase
  end

  // overrun check at job start covers the whole read time at the highest input rate
  index_t limit;
  logic   start_unsafe;

  always_ff @(posedge clk) begin
    if (state == PREPARE) begin
      limit <= start + index_t'(RING_SPAN) - ((index_t'(reads) + index_t'(START_SLACK)) >> 2);
    end
  end

  assign start_unsafe = $signed(ring.wr_index - limit) > 0;

  // job sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      previous_valid <= 1'b0;
      previous_log2n <= '0;
      drain_left <= '0;
    end else begin
      case (state)
        IDLE: begin
          if (cmd_valid) begin
            if (cmd_marker) begin
              state <= MARKER;
            end else if (previous_valid && cmd_header.log2n != previous_log2n) begin
              state <= DRAIN;
              drain_left <= (LENGTH_W'(1) << previous_log2n) + LENGTH_W'(DRAIN_EXTRA);
            end else begin
              state <= PREPARE;
            end
          end
        end
        DRAIN: begin
          if (accepted && job.bubble) begin
            drain_left <= drain_left - 1'b1;
            if (drain_left == LENGTH_W'(1)) begin
              state <= PREPARE;
            end
          end
        end
        PREPARE: begin
          state <= HEAD_REQUEST;
        end
        HEAD_REQUEST: begin
          if (request) begin
            state <= HEAD_WAIT;
            previous_valid <= 1'b1;
            previous_log2n <= header.log2n;
          end
        end
        HEAD_WAIT: begin
          if (read_final && first_sent) begin
            state <= REST_REQUEST;
          end
        end
        REST_REQUEST: begin
          if (request) begin
            state <= REST_WAIT;
          end
        end
        REST_WAIT: begin
          if (ring.rsp_valid && ring.rsp_last) begin
            state <= header.two_ant ? SECOND_REQUEST : FINISH;
          end
        end
        SECOND_REQUEST: begin
          if (request) begin
            state <= SECOND_WAIT;
          end
        end
        SECOND_WAIT: begin
          if (ring.rsp_valid && ring.rsp_last) begin
            state <= FINISH;
          end
        end
        FINISH: begin
          if (last_sent) begin
            state <= IDLE;
          end
        end
        MARKER: begin
          if (marker_sent) begin
            state <= IDLE;
          end
        end
        default: begin
          state <= IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == IDLE && cmd_valid) begin
      header <= cmd_header;
      start  <= cmd_start;
      phase  <= cmd_phase;
      freq   <= cmd_freq;
    end
  end

  // head responses done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_final <= 1'b0;
    end else if (state == HEAD_REQUEST) begin
      read_final <= 1'b0;
    end else if (state == HEAD_WAIT && ring.rsp_valid && ring.rsp_last) begin
      read_final <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_antenna <= 1'b0;
      read_restart <= 1'b0;
    end else if (request) begin
      read_antenna <= state == SECOND_REQUEST;
      read_restart <= state != REST_REQUEST;
    end else if (ring.rsp_valid) begin
      read_restart <= 1'b0;
    end
  end

  // derotation
  sample_t [0:0] read_sample;
  tag_t read_tag;
  logic rotated_valid;
  dero_t [0:0] rotated_sample;
  tag_t rotated_tag;

  assign read_sample[0] = ring.rsp_sample[read_antenna];
  assign read_tag = '{
          index: ring.rsp_index,
          antenna: read_antenna,
          first: read_restart && !read_antenna,
          last: ring.rsp_last && (state == SECOND_WAIT || (state == REST_WAIT && !header.two_ant)),
          overwritten: ring.rsp_overwritten
      };

  ok_framer_derotator #(
      .LANES(1),
      .TAG_W($bits(tag_t))
  ) u_derotator (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ring.rsp_valid),
      .in_restart(read_restart),
      .in_phase(phase),
      .in_freq(freq),
      .in_sample(read_sample),
      .in_tag(read_tag),
      .out_valid(rotated_valid),
      .out_sample(rotated_sample),
      .out_tag(rotated_tag)
  );

  // the head waits here while the FFT has no reorder bank
  beat_t fifo_in;
  beat_t fifo_out;
  logic fifo_out_valid;
  logic fifo_pop;
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_in_ready;
  logic [$clog2(HEAD+1)-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fifo_in = '{
          sample : rotated_sample[0],
          index: rotated_tag.index,
          antenna: rotated_tag.antenna,
          first: rotated_tag.first,
          last: rotated_tag.last,
          overwritten: rotated_tag.overwritten
      };

  ok_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(HEAD)
  ) u_head (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rotated_valid),
      .in_ready(fifo_in_ready),
      .in_data(fifo_in),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_pop),
      .out_data(fifo_out),
      .count(fifo_count)
  );

  // output beat
  logic load;
  logic opening;
  logic in_job;
  logic send_marker;
  logic send_bubble;

  // first_sent rises only after the first beat is taken, so that beat counts as inside the job
  // too, or a bubble slips in behind it while the head read is still arriving
  assign load = !job.valid || job.ready;
  assign opening = job.valid && job.first;
  assign in_job = (first_sent || opening) && !last_sent;
  assign fifo_pop = load && fifo_out_valid && state != IDLE && state != DRAIN;
  assign send_marker = load && !fifo_pop && state == MARKER && !marker_sent;
  assign send_bubble = load && !fifo_pop && !send_marker && !in_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job.valid  <= 1'b0;
      job.bubble <= 1'b0;
      job.marker <= 1'b0;
    end else if (load) begin
      job.valid  <= fifo_pop || send_marker || send_bubble;
      job.bubble <= send_bubble;
      job.marker <= send_marker;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      job.header <= header;
      job.header.poison <= fifo_pop && (poison || fifo_out.overwritten);
      job.first <= fifo_pop && fifo_out.first;
      job.last <= fifo_pop && fifo_out.last;
      if (fifo_pop) begin
        job.antenna <= fifo_out.antenna;
        job.index   <= fifo_out.index;
        job.sample  <= fifo_out.sample;
      end
    end
  end

  // job progress and poison
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poison <= 1'b0;
      first_sent <= 1'b0;
      last_sent <= 1'b0;
      marker_sent <= 1'b0;
    end else begin
      if (state == IDLE) begin
        poison <= 1'b0;
        first_sent <= 1'b0;
        last_sent <= 1'b0;
        marker_sent <= 1'b0;
      end else begin
        if (state == HEAD_REQUEST && request && start_unsafe) begin
          poison <= 1'b1;
        end
        if (fifo_pop && fifo_out.overwritten) begin
          poison <= 1'b1;
        end
        if (accepted && job.first && !job.bubble && !job.marker) begin
          first_sent <= 1'b1;
        end
        if (accepted && job.last && !job.bubble && !job.marker) begin
          last_sent <= 1'b1;
        end
        if (send_marker) begin
          marker_sent <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
      done_poison <= 1'b0;
    end else begin
      done <= (state == FINISH && last_sent) || (state == MARKER && marker_sent);
      done_poison <= poison;
    end
  end

endmodule
