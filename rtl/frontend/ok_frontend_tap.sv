module ok_frontend_tap
  import ok_pkg::*;
#(
    parameter int WORD_W = RING_PACK * 2 * SAMPLE_W,
    parameter int WORD_INDEX_W = INDEX_W - 2
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   sample_valid,
    input  index_t                                 tap_index,
    output sample_t [        NANT-1:0]             tap,
    input  logic                                   slot,
    output logic                                   fetch,
    output logic    [WORD_INDEX_W-1:0]             fetch_word,
    input  logic    [        NANT-1:0][WORD_W-1:0] read_data
);

  localparam int READ_LATENCY = 2;

  logic [WORD_INDEX_W-1:0] word;
  logic [1:0] position;
  logic [WORD_INDEX_W-1:0] base;
  logic [NANT-1:0][WORD_W-1:0] current;
  logic [NANT-1:0][WORD_W-1:0] upcoming;
  logic current_valid;
  logic upcoming_valid;
  logic hit_current;
  logic hit_upcoming;
  logic [NANT-1:0][WORD_W-1:0] selected;

  logic [WORD_INDEX_W-1:0] shifted_base;
  logic [NANT-1:0][WORD_W-1:0] shifted_current;
  logic [NANT-1:0][WORD_W-1:0] shifted_upcoming;
  logic shifted_current_valid;
  logic shifted_upcoming_valid;

  logic [READ_LATENCY-1:0] pending;
  logic [READ_LATENCY-1:0][WORD_INDEX_W-1:0] pending_word;
  logic returned;
  logic [WORD_INDEX_W-1:0] returned_word;

  assign word = tap_index[INDEX_W-1:2];
  assign position = tap_index[1:0];
  assign hit_current = word == base;
  assign hit_upcoming = word == base + 1'b1;

  // tap for this sample
  assign selected = hit_upcoming ? upcoming : current;

  always_comb begin
    for (int antenna = 0; antenna < NANT; antenna++) begin
      tap[antenna] = selected[antenna][position*2*SAMPLE_W+:2*SAMPLE_W];
    end
  end

  // window moves with the sample, or restarts when the lag jumps
  always_comb begin
    shifted_base = base;
    shifted_current = current;
    shifted_upcoming = upcoming;
    shifted_current_valid = current_valid;
    shifted_upcoming_valid = upcoming_valid;
    if (sample_valid && !hit_current) begin
      if (hit_upcoming) begin
        shifted_base = base + 1'b1;
        shifted_current = upcoming;
        shifted_current_valid = upcoming_valid;
        shifted_upcoming_valid = 1'b0;
      end else begin
        shifted_base = word;
        shifted_current_valid = 1'b0;
        shifted_upcoming_valid = 1'b0;
      end
    end
  end

  // fetch the missing word in this tap's slot
  assign fetch = slot && !(current_valid && upcoming_valid) && pending == '0;
  assign fetch_word = current_valid ? base + 1'b1 : base;
  assign returned = pending[READ_LATENCY-1];
  assign returned_word = pending_word[READ_LATENCY-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      pending <= {pending[READ_LATENCY-2:0], fetch};
    end
  end

  always_ff @(posedge clk) begin
    pending_word <= {pending_word[READ_LATENCY-2:0], fetch_word};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_valid <= 1'b0;
      upcoming_valid <= 1'b0;
      base <= '0;
    end else begin
      base <= shifted_base;
      current_valid <= shifted_current_valid || (returned && returned_word == shifted_base);
      upcoming_valid <= shifted_upcoming_valid
          || (returned && returned_word == shifted_base + 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    current  <= returned && returned_word == shifted_base ? read_data : shifted_current;
    upcoming <= returned && returned_word == shifted_base + 1'b1 ? read_data : shifted_upcoming;
  end

endmodule
