module ok_chest_checker
  import ok_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        in_valid,
    input logic                        in_ready,
    input job_header_t                 in_header,
    input logic                        in_marker,
    input logic        [BIN_IDX_W-1:0] in_bin,
    input bin_t        [     NANT-1:0] in_data,
    input logic                        in_last,

    input logic                        out_valid,
    input logic                        out_ready,
    input job_header_t                 out_header,
    input logic                        out_marker,
    input bin_kind_e                   out_kind,
    input logic        [BIN_IDX_W-1:0] out_bin,
    input logic                        out_pilot_negative,
    input bin_t        [     NANT-1:0] out_data,
    input logic                        out_first,
    input logic                        out_last,

    input logic                                                     store_req,
    input logic                                                     store_rsp_valid,
    input logic                                                     snr_valid,
    input logic                                                     tap_valid,
    input logic                                                     tap_ready,
    input job_header_t                                              tap_header,
    input logic        [$clog2(CIR_TAPS)-1:0]                       tap_index,
    input logic signed [            NANT-1:0][1:0][SYNC_CORR_W-1:0] tap_value,
    input logic                                                     tap_last,

    input logic                                                cir_valid,
    input logic                                                cir_ready,
    input job_header_t                                         cir_header,
    input logic        [$clog2(CIR_TAPS)-1:0]                  cir_tap,
    input logic signed [            NANT-1:0][1:0][DERO_W-1:0] cir_value,
    input logic                                                cir_last,

    input logic [2:0] engine,
    input logic       update_busy,
    input logic       accept_lts,
    input logic       accept_refresh,
    input logic       head_copy2,
    input logic       fifo_push,
    input logic [1:0] fifo_count,
    input logic       copy_write,
    input logic       store_write,
    input logic       product_busy,
    input logic       matrix_read
);

  localparam logic [2:0] ENGINE_IDLE = 3'd0;
  localparam logic [2:0] ENGINE_COPY1 = 3'd1;
  localparam logic [2:0] ENGINE_COPY2 = 3'd2;
  localparam logic [2:0] ENGINE_REFRESH = 3'd3;
  localparam int BURST_IDS = 1 << $bits(burst_id_t);

  logic marker_pushed;
  logic word_counted;
  logic word_seen;
  burst_id_t word_burst;
  logic closed;
  logic [BURST_IDS-1:0] ended;

  assign marker_pushed = fifo_push && in_marker;
  assign word_counted  = tap_valid && tap_ready && tap_last;

  // the burst of the last counted word is closed by its end marker, and any word after that marker
  // starts another burst, whatever its id
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_seen <= 1'b0;
      word_burst <= '0;
      closed <= 1'b0;
    end else begin
      if (word_counted) begin
        word_seen  <= 1'b1;
        word_burst <= tap_header.burst_id;
        closed     <= 1'b0;
      end else if (marker_pushed && word_seen && in_header.burst_id == word_burst) begin
        closed <= 1'b1;
      end
    end
  end

  // bursts whose end marker has entered, by id. An id returns only after the markers of the 255
  // others, so the marker half the id range ahead clears it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ended <= '0;
    end else if (marker_pushed) begin
      ended[in_header.burst_id] <= 1'b1;
      ended[in_header.burst_id+burst_id_t'(BURST_IDS/2)] <= 1'b0;
    end
  end

  // input handshake
  input_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=>
      in_valid && $stable(
      in_header
  ) && $stable(
      in_marker
  ) && $stable(
      in_bin
  ) && $stable(
      in_data
  ) && $stable(
      in_last
  ));

  // output handshake
  output_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=>
      out_valid && $stable(
      out_header
  ) && $stable(
      out_marker
  ) && $stable(
      out_kind
  ) && $stable(
      out_bin
  ) && $stable(
      out_pilot_negative
  ) && $stable(
      out_data
  ) && $stable(
      out_first
  ) && $stable(
      out_last
  ));

  // data beats and end markers wait for the store update
  forward_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> engine == ENGINE_IDLE);

  no_write_while_forwarding :
  assert property (@(posedge clk) disable iff (!rst_n) store_write |-> fifo_count == '0);

  no_write_during_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(store_write && store_req));

  store_write_in_update :
  assert property (@(posedge clk) disable iff (!rst_n) store_write |-> update_busy);

  refresh_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n) accept_refresh |->
      !store_write && !store_req);

  refresh_beats :
  assert property (@(posedge clk) disable iff (!rst_n) accept_refresh |->
      (engine == ENGINE_IDLE || engine == ENGINE_REFRESH));

  // copy store port
  copy_port_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(copy_write && accept_lts && head_copy2));

  // job sequencing
  copy1_beats :
  assert property (@(posedge clk) disable iff (!rst_n) accept_lts && engine == ENGINE_COPY1 |->
      in_header.job_type == JOB_LTS1);

  copy2_beats :
  assert property (@(posedge clk) disable iff (!rst_n) accept_lts && engine == ENGINE_COPY2 |->
      in_header.job_type == JOB_LTS2);

  // store read latency
  read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) store_req |-> ##STORE_RD_LATENCY
      store_rsp_valid);

  // requests in flight, dropped by a reset so that no response is matched across it
  logic [STORE_RD_LATENCY:1] request_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_age <= '0;
    end else begin
      request_age <= {request_age[STORE_RD_LATENCY-1:1], store_req};
    end
  end

  response_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) store_rsp_valid |->
      request_age[STORE_RD_LATENCY]);

  snr_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) snr_valid |=> !snr_valid);

  // sync-word streams
  tap_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tap_valid && !tap_ready |=>
      tap_valid && $stable(
      tap_header
  ) && $stable(
      tap_index
  ) && $stable(
      tap_value
  ) && $stable(
      tap_last
  ));

  cir_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cir_valid && !cir_ready |=>
      cir_valid && $stable(
      cir_header
  ) && $stable(
      cir_tap
  ) && $stable(
      cir_value
  ) && $stable(
      cir_last
  ));

  // the product reads the taps and the levels that a change set writes, so neither overlaps it
  no_tap_in_product :
  assert property (@(posedge clk) disable iff (!rst_n) tap_valid && tap_ready |-> !product_busy);

  no_set_in_product :
  assert property (@(posedge clk) disable iff (!rst_n) cir_valid |-> !product_busy);

  // an end marker frees its bank downstream, so the matrix must not be read after it
  marker_waits_for_product :
  assert property (@(posedge clk) disable iff (!rst_n) marker_pushed |-> !product_busy);

  no_matrix_read_after_close :
  assert property (@(posedge clk) disable iff (!rst_n) matrix_read |-> !closed);

  // the framer sends a burst's end marker only after the result of its last word, so no tap of the
  // burst follows it, nor is taken in the cycle the marker enters
  no_tap_after_marker :
  assert property (@(posedge clk) disable iff (!rst_n) tap_valid && tap_ready |->
      !ended[tap_header.burst_id] && !(marker_pushed && in_header.burst_id == tap_header.burst_id));

endmodule
