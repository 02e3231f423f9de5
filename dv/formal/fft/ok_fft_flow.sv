module ok_fft_flow
  import ok_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               job_valid,
    input logic               job_ready,
    input logic [LOG2N_W-1:0] job_log2n,
    input logic               job_two_ant,
    input logic               job_bubble,
    input logic               job_marker,
    input logic               job_first,
    input logic               job_last
);

  localparam int COUNT_W = BIN_IDX_W + 2;

  logic sample_beat;
  logic accepted;
  logic job_open;
  logic [COUNT_W-1:0] beat_count;
  logic [LOG2N_W-1:0] open_log2n;
  logic open_two_ant;
  logic [COUNT_W-1:0] presented_length;
  logic [COUNT_W-1:0] presented_position;

  assign sample_beat = job_valid && !job_marker && !job_bubble;
  assign accepted = job_valid && job_ready;
  assign presented_length = COUNT_W'(1) << (job_log2n + LOG2N_W'(job_two_ant));
  assign presented_position = job_open ? beat_count : '0;

  // the job that the FFT feeder is sending
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open   <= 1'b0;
      beat_count <= '0;
    end else if (accepted && sample_beat) begin
      job_open   <= !job_last;
      beat_count <= presented_position + 1'b1;
      if (!job_open) begin
        open_log2n   <= job_log2n;
        open_two_ant <= job_two_ant;
      end
    end
  end

`ifdef FORMAL
  // feeder rules: a job opens with first, runs 2N samples (N in one-antenna mode) with bubbles
  // only, and closes with last
  always_comb begin
    if (rst_n && job_valid) begin
      assume (job_open || !sample_beat || job_first);
      assume (!job_open || (!job_marker && !job_first));
      assume (!job_open || !sample_beat || (job_log2n == open_log2n
              && job_two_ant == open_two_ant));
      assume (!sample_beat || job_last == (presented_position == presented_length - 1'b1));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!(job_open && job_valid) || job_ready);
      cover (job_open && job_valid && beat_count > COUNT_W'(24));
    end
  end
`else
  opens_with_first :
  assume property (@(posedge clk) disable iff (!rst_n)
      job_valid && sample_beat && !job_open |-> job_first);

  nothing_else_in_job :
  assume property (@(posedge clk) disable iff (!rst_n)
      job_valid && job_open |-> !job_marker && !job_first);

  one_size_per_job :
  assume property (@(posedge clk) disable iff (!rst_n)
      job_valid && sample_beat && job_open |-> job_log2n == open_log2n
      && job_two_ant == open_two_ant);

  last_closes_job :
  assume property (@(posedge clk) disable iff (!rst_n)
      job_valid && sample_beat |-> job_last == (presented_position == presented_length - 1'b1));

  ready_through_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_open && job_valid |-> job_ready);
`endif

endmodule
