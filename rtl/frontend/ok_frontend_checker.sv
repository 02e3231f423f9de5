module ok_frontend_checker
  import ok_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      live_valid,
    input index_t                    live_index,
    input logic                      input_error,
    input logic                      counted_strobe,
    input logic                      accept,
    input logic   [      GAIN_W-1:0] gain_index,
    input logic                      agc_enable,
    input logic   [      GAIN_W-1:0] gain_min,
    input logic   [      GAIN_W-1:0] gain_max,
    input index_t                    wr_index,
    input logic                      hold_valid,
    input logic                      word_complete,
    input logic                      write,
    input logic   [             4:0] fetches,
    input logic                      tap_sample,
    input index_t                    lag_one_index,
    input index_t                    lag_two_index,
    input logic                      lag_one_resync,
    input logic                      lag_one_ready,
    input logic                      lag_two_resync,
    input logic                      lag_two_ready,
    input logic                      fft_req_valid,
    input logic                      fft_req_ready,
    input index_t                    fft_req_start,
    input logic   [RING_COUNT_W-1:0] fft_req_count,
    input logic   [        NANT-1:0] fft_req_antennas,
    input logic                      fft_rsp_valid,
    input logic                      fft_rsp_last,
    input index_t                    fft_rsp_index,
    input logic                      corr_req_valid,
    input logic                      corr_req_ready,
    input index_t                    corr_req_start,
    input logic   [RING_COUNT_W-1:0] corr_req_count,
    input logic   [        NANT-1:0] corr_req_antennas,
    input logic                      corr_rsp_valid,
    input logic                      corr_rsp_last,
    input index_t                    corr_rsp_index
);

  localparam int OUTSTANDING_W = RING_COUNT_W + 1;
  localparam int REFILL = 8;

  index_t expected_index;
  logic [OUTSTANDING_W-1:0] fft_outstanding;
  logic [OUTSTANDING_W-1:0] corr_outstanding;
  index_t fft_expected;
  index_t corr_expected;
  logic fft_expected_valid;
  logic corr_expected_valid;
  logic [3:0] lag_one_age;
  logic [3:0] lag_two_age;
  index_t lag_one_last;
  index_t lag_two_last;
  logic lag_one_restart;
  logic lag_two_restart;

  // live stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_index <= '0;
    end else if (live_valid) begin
      expected_index <= live_index + 1'b1;
    end
  end

  live_index_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) live_valid |-> live_index == expected_index);

  live_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_valid |=> !live_valid ##1 !live_valid ##1 !live_valid);

  error_per_dropped_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> input_error == $past(
      counted_strobe && !accept
  ));

  // Reset loads GAIN_INIT, which may lie outside the range. The range is the one of the sample whose
  // step changed the gain, a cycle before the change shows.
  gain_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && agc_enable && $past(
      gain_min <= gain_max
  ) && $changed(
      gain_index
  ) && $past(
      agc_enable
  ) |-> gain_index >= $past(
      gain_min
  ) && gain_index <= $past(
      gain_max
  ));

  // ring writes and slots
  no_lost_word :
  assert property (@(posedge clk) disable iff (!rst_n) word_complete && hold_valid |-> write);

  one_owner_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fetches));

  wr_index_steps :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> wr_index == $past(
      wr_index
  ) || wr_index == $past(
      wr_index
  ) + 32'd4);

  // A tap that does not step by exactly one sample starts a refill, which covers a change of D
  // that leaves the tap inside its window. The age counts the samples of the refill, so the
  // REFILL-th sample after the change is the first one checked.
  assign lag_one_restart = lag_one_resync || lag_one_index != lag_one_last + 1'b1;
  assign lag_two_restart = lag_two_resync || lag_two_index != lag_two_last + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lag_one_age  <= '0;
      lag_two_age  <= '0;
      lag_one_last <= '0;
      lag_two_last <= '0;
    end else if (tap_sample) begin
      lag_one_age  <= lag_one_restart ? 4'd1 : lag_one_age == '1 ? lag_one_age : lag_one_age + 1'b1;
      lag_two_age  <= lag_two_restart ? 4'd1 : lag_two_age == '1 ? lag_two_age : lag_two_age + 1'b1;
      lag_one_last <= lag_one_index;
      lag_two_last <= lag_two_index;
    end
  end

  lag_one_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_sample && !lag_one_restart && lag_one_age >= 4'(REFILL) |-> lag_one_ready);

  lag_two_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_sample && !lag_two_restart && lag_two_age >= 4'(REFILL) |-> lag_two_ready);

  // read ports
  fft_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_req_valid && !fft_req_ready |=> fft_req_valid && $stable(
      fft_req_start
  ) && $stable(
      fft_req_count
  ) && $stable(
      fft_req_antennas
  ));

  corr_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_req_valid && !corr_req_ready |=> corr_req_valid && $stable(
      corr_req_start
  ) && $stable(
      corr_req_count
  ) && $stable(
      corr_req_antennas
  ));

  fft_request_written :
  assert property (@(posedge clk) disable iff (!rst_n) fft_req_valid && fft_req_ready |-> $signed(
      wr_index - (fft_req_start + index_t'(fft_req_count))
  ) >= 0 && fft_req_count != '0 && fft_req_count <= RING_COUNT_W'(RING_SPAN));

  corr_request_written :
  assert property (@(posedge clk) disable iff (!rst_n) corr_req_valid && corr_req_ready |-> $signed(
      wr_index - (corr_req_start + index_t'(corr_req_count))
  ) >= 0 && corr_req_count != '0 && corr_req_count <= RING_COUNT_W'(RING_SPAN));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fft_outstanding <= '0;
      corr_outstanding <= '0;
      fft_expected_valid <= 1'b0;
      corr_expected_valid <= 1'b0;
    end else begin
      fft_outstanding <= fft_outstanding
          + (fft_req_valid && fft_req_ready ? OUTSTANDING_W'(fft_req_count) : '0)
          - OUTSTANDING_W'(fft_rsp_valid);
      corr_outstanding <= corr_outstanding
          + (corr_req_valid && corr_req_ready ? OUTSTANDING_W'(corr_req_count) : '0)
          - OUTSTANDING_W'(corr_rsp_valid);
      if (fft_rsp_valid) begin
        fft_expected_valid <= !fft_rsp_last;
        fft_expected <= fft_rsp_index + 1'b1;
      end
      if (corr_rsp_valid) begin
        corr_expected_valid <= !corr_rsp_last;
        corr_expected <= corr_rsp_index + 1'b1;
      end
    end
  end

  fft_no_extra_response :
  assert property (@(posedge clk) disable iff (!rst_n) fft_rsp_valid |-> fft_outstanding != '0);

  corr_no_extra_response :
  assert property (@(posedge clk) disable iff (!rst_n) corr_rsp_valid |-> corr_outstanding != '0);

  fft_responses_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_rsp_valid && fft_expected_valid |-> fft_rsp_index == fft_expected);

  corr_responses_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_rsp_valid && corr_expected_valid |-> corr_rsp_index == corr_expected);

  fft_ready_when_drained :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && fft_outstanding == '0 |-> fft_req_ready);

  corr_ready_when_drained :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && corr_outstanding == '0 |-> corr_req_ready);

endmodule
