module ok_framer_corr_feeder
  import ok_pkg::*;
  import ok_framer_pkg::*;
#(
    parameter int SUM_W = 40
) (
    input logic clk,
    input logic rst_n,

    input logic cmd_valid,
    output logic cmd_ready,
    input job_header_t cmd_header,
    input index_t cmd_start,
    input logic signed [PHASE_W-1:0] cmd_freq,

    input  logic   decide,
    input  logic   decide_go,
    input  index_t window_first,
    input  index_t window_last,
    output logic   pass_decided,

    output logic search_done,
    output logic search_poison,
    output logic done,
    output logic done_poison,
    output logic signed [SUM_W-1:0] lag_re,
    output logic signed [SUM_W-1:0] lag_im,

    input logic sync_valid,
    output logic sync_ready,
    input job_header_t sync_header,
    input index_t sync_start,
    input logic [RING_COUNT_W-1:0] sync_count,
    input logic [PHASE_W-1:0] sync_phase,
    input logic signed [PHASE_W-1:0] sync_freq,
    output logic sync_done,

    ok_ring_rd_if.reader ring,
    ok_corr_if.source corr
);

  localparam int WORD = 4;
  localparam int TAG_DEPTH = 4;
  localparam int TAG_COUNT_W = $clog2(TAG_DEPTH + 1);
  localparam int SUM_SEGMENT_W = 8;

  typedef enum logic [1:0] {
    IDLE,
    PREPARE,
    PASS
  } state_e;

  typedef struct packed {
    index_t index;
    logic   first;
    logic   last;
    logic   overwritten;
    logic   search;
  } tag_t;

  typedef struct packed {
    logic sync;
    logic lag;
  } read_t;

  state_e state;
  job_header_t header;
  index_t start;
  logic signed [PHASE_W-1:0] freq;
  index_t length;
  logic [NANT-1:0] antennas;
  logic request;
  logic pass_request;
  logic poison;
  logic start_unsafe;

  assign length = length_of(header.log2n);
  assign antennas = header.two_ant ? 2'b11 : 2'b01;
  assign cmd_ready = state == IDLE;

  // pass positions, registered from the command
  index_t word;
  index_t search_last;
  index_t lag_start;
  index_t history_start;
  index_t history_end;
  index_t hold_word;
  index_t stop_word;
  logic lag_due;
  logic lag_needed;
  logic word_ready;
  logic held;
  logic window_waiting;
  logic stopped;
  logic decided;
  logic go;
  index_t first_position;
  index_t last_position;
  logic [TAG_COUNT_W-1:0] tag_count;

  // N and the tap count hold for the job, so each position is one sum from the start
  index_t start_ahead;
  index_t search_end;
  index_t hold_end;

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_start_ahead (
      .a(start),
      .b(length),
      .carry_in(1'b0),
      .sum(start_ahead)
  );

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_search_end (
      .a(start),
      .b(length + index_t'(LTS_REF_TAPS - 2)),
      .carry_in(1'b0),
      .sum(search_end)
  );

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_hold_end (
      .a(start),
      .b(length + index_t'(LTS_REF_TAPS - 1)),
      .carry_in(1'b0),
      .sum(hold_end)
  );

  always_ff @(posedge clk) begin
    if (state == PREPARE) begin
      search_last <= search_end;
      lag_start <= start_ahead;
      history_start <= start_ahead;
      hold_word <= hold_end & ~index_t'(WORD - 1);
    end
    history_end <= hold_word + index_t'(WORD - 1);
    stop_word   <= last_position & ~index_t'(WORD - 1);
  end

  // each word read by the pass is checked on its own, against its read start plus the span
  localparam int WORD_SPAN = RING_SPAN - (WORD + START_SLACK) / 4;

  index_t read_start;
  index_t lag_word;
  index_t word_margin;

  ok_framer_distance u_lag_word (
      .minuend(word),
      .subtrahend(length),
      .addend('0),
      .distance(lag_word)
  );

  ok_framer_distance #(
      .OFFSET(-WORD_SPAN)
  ) u_word_margin (
      .minuend(ring.wr_index),
      .subtrahend(word),
      .addend(lag_due ? length : '0),
      .distance(word_margin)
  );

  assign read_start   = lag_due ? lag_word : word;
  assign start_unsafe = !word_margin[INDEX_W-1] && word_margin != '0;

  // word requests of the pass
  index_t lag_distance;
  index_t ready_distance;
  index_t hold_distance;
  index_t stop_distance;
  logic   past_hold;

  ok_framer_distance #(
      .OFFSET(WORD - 1)
  ) u_lag_distance (
      .minuend(word),
      .subtrahend(lag_start),
      .addend('0),
      .distance(lag_distance)
  );

  ok_framer_distance #(
      .OFFSET(-WORD)
  ) u_ready_distance (
      .minuend(ring.wr_index),
      .subtrahend(word),
      .addend('0),
      .distance(ready_distance)
  );

  ok_framer_distance u_hold_distance (
      .minuend(word),
      .subtrahend(hold_word),
      .addend('0),
      .distance(hold_distance)
  );

  ok_framer_distance u_stop_distance (
      .minuend(word),
      .subtrahend(stop_word),
      .addend('0),
      .distance(stop_distance)
  );

  assign lag_needed = !lag_distance[INDEX_W-1];
  assign word_ready = !ready_distance[INDEX_W-1];
  assign past_hold = !hold_distance[INDEX_W-1] && word != hold_word;
  assign held = window_waiting && past_hold;
  assign stopped = decided && (!go || (!stop_distance[INDEX_W-1] && word != stop_word));

  // A sync read goes in between the pass's word reads, never between a word and its lag word. A
  // word request already offered is taken first, because a request must hold until it is taken.
  logic pass_valid;
  logic pass_offered;
  logic sync_held;
  logic sync_turn;
  logic sync_room;
  logic sync_req_valid;
  logic sync_req_ready;
  index_t sync_req_start;
  logic [RING_COUNT_W-1:0] sync_req_count;
  logic [NANT-1:0] sync_req_antennas;

  assign sync_room = tag_count < TAG_COUNT_W'(TAG_DEPTH - 1);
  assign pass_valid = state == PASS && sync_room && (lag_due || (word_ready && !held && !stopped));
  assign sync_held = pass_offered || (state == PASS && lag_due);
  assign sync_turn = sync_req_valid && !sync_held;
  assign sync_req_ready = ring.req_ready && !sync_held;

  always_comb begin
    ring.req_valid = sync_turn || pass_valid;
    ring.req_start = read_start;
    ring.req_count = RING_COUNT_W'(WORD);
    ring.req_antennas = antennas;
    if (sync_turn) begin
      ring.req_start = sync_req_start;
      ring.req_count = sync_req_count;
      ring.req_antennas = sync_req_antennas;
    end
  end

  assign request = ring.req_valid && ring.req_ready;
  assign pass_request = request && !sync_turn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_offered <= 1'b0;
    end else begin
      pass_offered <= pass_valid && !sync_turn && !ring.req_ready;
    end
  end

  index_t next_word;

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_next_word (
      .a(word),
      .b(index_t'(WORD)),
      .carry_in(1'b0),
      .sum(next_word)
  );

  always_ff @(posedge clk) begin
    if (state == IDLE && cmd_valid) begin
      word <= cmd_start & ~index_t'(WORD - 1);
      lag_due <= 1'b0;
    end else if (state == PASS && pass_request) begin
      if (lag_due || !lag_needed) begin
        word <= next_word;
      end
      lag_due <= !lag_due && lag_needed;
    end
  end

  // response tags in request order, so a sync read's samples leave the pass alone
  logic  tag_pop;
  read_t tag_in;
  read_t tag_head;
  logic  tag_sync;
  logic  tag_lag;
  // the head flags are all the responses need
  /* verilator lint_off UNUSEDSIGNAL */
  logic  tag_in_ready;
  logic  tag_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tag_in   = '{sync: sync_turn, lag: lag_due && !sync_turn};
  assign tag_pop  = ring.rsp_valid && ring.rsp_last;
  assign tag_sync = tag_head.sync;
  assign tag_lag  = tag_head.lag;

  ok_fifo #(
      .WIDTH($bits(read_t)),
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(request),
      .in_ready(tag_in_ready),
      .in_data(tag_in),
      .out_valid(tag_valid),
      .out_ready(tag_pop),
      .out_data(tag_head),
      .count(tag_count)
  );

  // decision of the acquisition half
  always_ff @(posedge clk) begin
    if (state == IDLE) begin
      decided <= 1'b0;
    end else if (decide && state == PASS) begin
      decided <= 1'b1;
      go <= decide_go;
      first_position <= window_first;
      last_position <= window_last;
    end
  end

  assign pass_decided = state == PASS && decided;

  // sequence
  logic pass_finished;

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
          state <= PASS;
        end
        PASS: begin
          if (pass_finished) begin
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
      freq   <= cmd_freq;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poison <= 1'b0;
    end else if (state == IDLE) begin
      poison <= 1'b0;
    end else if ((pass_request && start_unsafe) ||
                 (ring.rsp_valid && !tag_sync && ring.rsp_overwritten)) begin
      poison <= 1'b1;
    end
  end

  // sync job, alone or between the pass's reads once the pass has decided
  logic sync_beat;
  logic sync_reading;
  logic sync_first;
  logic sync_poison;
  job_header_t sync_job_header;
  logic [PHASE_W-1:0] sync_job_phase;
  logic signed [PHASE_W-1:0] sync_job_freq;

  assign sync_beat = ring.rsp_valid && tag_sync;

  ok_framer_sync_read u_sync_read (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(sync_valid),
      .cmd_ready(sync_ready),
      .cmd_header(sync_header),
      .cmd_start(sync_start),
      .cmd_count(sync_count),
      .cmd_phase(sync_phase),
      .cmd_freq(sync_freq),
      .written(ring.wr_index),
      .room(sync_room),
      .req_valid(sync_req_valid),
      .req_ready(sync_req_ready),
      .req_start(sync_req_start),
      .req_count(sync_req_count),
      .req_antennas(sync_req_antennas),
      .reading(sync_reading),
      .beat(sync_beat),
      .beat_last(ring.rsp_last),
      .beat_overwritten(ring.rsp_overwritten),
      .first(sync_first),
      .poison(sync_poison),
      .header(sync_job_header),
      .phase(sync_job_phase),
      .freq(sync_job_freq),
      .done(sync_done)
  );

  // derotated samples to the correlator
  logic rsp_lag;
  logic rsp_search;
  logic rotate_valid;
  tag_t rotate_tag;
  logic rotated_valid;
  dero_t [NANT-1:0] rotated_sample;
  tag_t rotated_tag;
  index_t search_offset;
  index_t search_remaining;
  logic search_begun;
  logic search_open;

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_search_offset (
      .a(ring.rsp_index),
      .b(~start),
      .carry_in(1'b1),
      .sum(search_offset)
  );

  ok_segmented_adder #(
      .WIDTH(INDEX_W),
      .SEGMENT_W(SUM_SEGMENT_W)
  ) u_search_remaining (
      .a(search_last),
      .b(~ring.rsp_index),
      .carry_in(1'b1),
      .sum(search_remaining)
  );

  assign search_begun = !search_offset[INDEX_W-1];
  assign search_open = !search_remaining[INDEX_W-1];
  assign rsp_lag = state == PASS && !tag_sync && tag_lag;
  assign rsp_search = state == PASS && !tag_sync && !tag_lag && search_begun && search_open;
  assign rotate_valid = ring.rsp_valid && (tag_sync || rsp_search);
  assign rotate_tag = '{
          index: ring.rsp_index,
          first: tag_sync ? sync_first : ring.rsp_index == start,
          last: tag_sync ? ring.rsp_last : ring.rsp_index == search_last,
          overwritten: ring.rsp_overwritten || (tag_sync ? sync_poison : poison),
          search: !tag_sync
      };

  ok_framer_derotator #(
      .LANES(NANT),
      .TAG_W($bits(tag_t))
  ) u_derotator (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rotate_valid),
      .in_restart(rotate_tag.first),
      .in_phase(tag_sync ? sync_job_phase : '0),
      .in_freq(tag_sync ? sync_job_freq : freq),
      .in_sample(ring.rsp_sample),
      .in_tag(rotate_tag),
      .out_valid(rotated_valid),
      .out_sample(rotated_sample),
      .out_tag(rotated_tag)
  );

  logic beat_poison;
  logic job_poison;
  job_header_t beat_header;

  assign beat_poison = (job_poison && !rotated_tag.first) || rotated_tag.overwritten;
  assign beat_header = rotated_tag.search ? header : sync_job_header;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_poison <= 1'b0;
    end else if (rotated_valid) begin
      job_poison <= beat_poison;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr.valid  <= 1'b0;
      search_done <= 1'b0;
    end else begin
      corr.valid  <= rotated_valid;
      search_done <= rotated_valid && rotated_tag.search && rotated_tag.last;
    end
  end

  always_ff @(posedge clk) begin
    if (rotated_valid) begin
      corr.header <= beat_header;
      corr.header.poison <= beat_poison;
      corr.index <= rotated_tag.index;
      corr.sample <= beat_header.two_ant ? rotated_sample :
          {DERO_W'(0), DERO_W'(0), rotated_sample[0]};
      corr.first <= rotated_tag.first;
      corr.last <= rotated_tag.last;
      corr.poison <= beat_poison;
    end
    if (rotated_valid && rotated_tag.search) begin
      search_poison <= beat_poison;
    end
  end

  // lag-N products of the pass and their running sum Q
  logic lag_busy;
  logic sum_valid;
  index_t sum_at;
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;

  // the lag start is the job start plus N, so a lag product counts once its search offset is
  // not negative
  ok_framer_lag_sum #(
      .SUM_W(SUM_W)
  ) u_lag_sum (
      .clk(clk),
      .rst_n(rst_n),
      .clear(state == IDLE),
      .two_ant(header.two_ant),
      .length(length),
      .index(ring.rsp_index),
      .sample(ring.rsp_sample),
      .late_write(ring.rsp_valid && state == PASS && !tag_sync && !tag_lag),
      .product_start(ring.rsp_valid && rsp_lag && search_begun),
      .busy(lag_busy),
      .sum_valid(sum_valid),
      .sum_at(sum_at),
      .sum_re(sum_re),
      .sum_im(sum_im)
  );

  // window sums and their difference
  logic drained;
  logic window_resolved;

  // a sync read in flight is not the pass's to wait for
  assign drained = tag_count == TAG_COUNT_W'(sync_reading) && !lag_busy;

  ok_framer_window_sum #(
      .SUM_W(SUM_W)
  ) u_window_sum (
      .clk(clk),
      .rst_n(rst_n),
      .active(state == PASS),
      .decided(decided),
      .go(go),
      .past_hold(past_hold),
      .lag_due(lag_due),
      .drained(drained),
      .finish(state == PASS && pass_finished),
      .waiting(window_waiting),
      .resolved(window_resolved),
      .first_position(first_position),
      .last_position(last_position),
      .history_start(history_start),
      .history_end(history_end),
      .sum_valid(sum_valid),
      .sum_at(sum_at),
      .sum_re(sum_re),
      .sum_im(sum_im),
      .lag_re(lag_re),
      .lag_im(lag_im)
  );

  // the pass ends once its reads have drained and the window is summed or not wanted, and after a
  // sync job inside it, so that its done belongs to the pass alone
  assign pass_finished = window_resolved && stopped && !lag_due && drained && sync_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
      done_poison <= 1'b0;
    end else begin
      done <= state == PASS && pass_finished;
      done_poison <= poison;
    end
  end

endmodule
