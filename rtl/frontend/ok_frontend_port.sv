module ok_frontend_port
  import ok_pkg::*;
#(
    parameter int WORD_W = RING_PACK * 2 * SAMPLE_W,
    parameter int WORD_INDEX_W = INDEX_W - 2
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
           ok_ring_rd_if.ring                                port,
    input  index_t                                           wr_index,
    input  index_t                                           wr_index_next,
    input  logic                                             slot,
    output logic                                             fetch,
    output logic              [        NANT-1:0]             fetch_antennas,
    output logic              [WORD_INDEX_W-1:0]             fetch_word,
    input  logic              [        NANT-1:0][WORD_W-1:0] read_data
);

  localparam int READ_LATENCY = 2;
  localparam int BUFFER_DEPTH = 2;
  localparam int COUNT_W = $clog2(BUFFER_DEPTH + 1);

  typedef struct packed {
    logic [WORD_INDEX_W-1:0] word;
    logic [1:0] first;
    logic [1:0] last;
    logic final_word;
  } word_tag_t;

  typedef struct packed {
    word_tag_t tag;
    logic [NANT-1:0][WORD_W-1:0] data;
  } buffered_t;

  localparam int BUFFERED_W = $bits(buffered_t);

  logic running;
  logic issuing;
  logic [WORD_INDEX_W-1:0] next_word;
  logic [WORD_INDEX_W-1:0] last_word;
  logic [1:0] first_position;
  logic [1:0] last_position;
  logic first_pending;
  logic [NANT-1:0] antennas;
  index_t request_end;
  word_tag_t fetch_tag;

  logic [READ_LATENCY-1:0] pending;
  word_tag_t [READ_LATENCY-1:0] pending_tag;
  logic [COUNT_W-1:0] buffered;
  logic credit;

  buffered_t incoming;
  buffered_t head;
  logic head_valid;
  logic head_done;
  logic [1:0] position;
  logic head_started;
  logic [1:0] emit_position;
  index_t emit_index;

  // request
  assign request_end = port.req_start + index_t'(port.req_count) - 1'b1;
  assign port.req_ready = running && !issuing;

  // no request is taken while in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing <= 1'b0;
    end else if (port.req_valid && port.req_ready) begin
      issuing <= port.req_count != '0;
    end else if (fetch && next_word == last_word) begin
      issuing <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (port.req_valid && port.req_ready) begin
      next_word <= port.req_start[INDEX_W-1:2];
      last_word <= request_end[INDEX_W-1:2];
      first_position <= port.req_start[1:0];
      last_position <= request_end[1:0];
      first_pending <= 1'b1;
      antennas <= port.req_antennas;
    end else if (fetch) begin
      next_word <= next_word + 1'b1;
      first_pending <= 1'b0;
    end
  end

  // word reads in this port's slots, limited by buffer space
  assign credit = COUNT_W'(buffered) + COUNT_W'(pending != '0) < COUNT_W'(BUFFER_DEPTH);
  assign fetch = slot && issuing && credit;
  assign fetch_antennas = antennas;
  assign fetch_word = next_word;
  assign fetch_tag = '{
          word: next_word,
          first: first_pending ? first_position : 2'd0,
          last: next_word == last_word ? last_position : 2'd3,
          final_word: next_word == last_word
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      pending <= {pending[READ_LATENCY-2:0], fetch};
    end
  end

  always_ff @(posedge clk) begin
    pending_tag <= {pending_tag[READ_LATENCY-2:0], fetch_tag};
  end

  assign incoming = '{tag: pending_tag[READ_LATENCY-1], data: read_data};

  // the read credit keeps the buffer from overflowing, so in_ready is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  ok_fifo #(
      .WIDTH(BUFFERED_W),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(pending[READ_LATENCY-1]),
      .in_ready(),
      .in_data(incoming),
      .out_valid(head_valid),
      .out_ready(head_done),
      .out_data(head),
      .count(buffered)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // one sample a cycle from the head word
  assign emit_position = head_started ? position : head.tag.first;
  assign head_done = head_valid && emit_position == head.tag.last;
  assign emit_index = {head.tag.word, emit_position};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_started <= 1'b0;
    end else if (head_valid) begin
      head_started <= !head_done;
      position <= emit_position + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port.rsp_valid <= 1'b0;
    end else begin
      port.rsp_valid <= head_valid;
    end
  end

  assign port.wr_index = wr_index;

  // the overwrite test uses wr_index as it will read in the response cycle
  always_ff @(posedge clk) begin
    if (head_valid) begin
      port.rsp_index <= emit_index;
      port.rsp_last <= head.tag.final_word && head_done;
      port.rsp_overwritten <= $signed(wr_index_next - emit_index) > $signed(INDEX_W'(RING_SPAN));
      for (int antenna = 0; antenna < NANT; antenna++) begin
        port.rsp_sample[antenna] <= head.data[antenna][emit_position*2*SAMPLE_W+:2*SAMPLE_W];
      end
    end
  end

endmodule
