module ok_eq_checker
  import ok_pkg::*;
#(
    parameter int CREDIT_W = 7,
    parameter int COUNT_W = 6,
    parameter int FIFO_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input job_header_t in_header,
    input logic in_marker,
    input bin_kind_e in_kind,
    input logic [BIN_IDX_W-1:0] in_bin,
    input logic in_pilot_negative,
    input bin_t [NANT-1:0] in_data,
    input logic correction_ready,
    input logic send_none,
    input logic pipeline_pilot,
    input logic pilot_valid,
    input logic pilot_last,
    input logic post_valid,
    input logic store_req,
    input logic store_rsp_valid,
    input logic [CREDIT_W-1:0] in_flight,
    input logic [COUNT_W-1:0] fifo_count,
    input logic fifo_push,
    input logic fifo_in_ready,
    input logic out_valid,
    input logic out_ready,
    input job_header_t out_header,
    input logic out_marker,
    input eq_t out_symbol,
    input logic [WEIGHT_W-1:0] out_weight,
    input logic out_last
);

  logic in_data_beat;

  assign in_data_beat = in_valid && in_ready && !in_marker && !in_header.poison &&
      in_kind != BIN_PILOT;

  // bin input handshake
  in_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid);

  in_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> $stable(
      {in_header, in_marker, in_kind, in_bin, in_pilot_negative, in_data}
  ));

  no_transfer_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready);

  // data waits for the correction of its symbol
  data_after_post :
  assert property (@(posedge clk) disable iff (!rst_n) in_data_beat |-> correction_ready);

  no_post_while_ready :
  assert property (@(posedge clk) disable iff (!rst_n) post_valid |-> !correction_ready);

  one_pilot_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(send_none && pipeline_pilot));

  // every store read is answered three cycles later
  store_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_req |-> ##STORE_RD_LATENCY store_rsp_valid);

  // credits keep the output fifo from overflowing
  credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_flight + CREDIT_W'(fifo_count) <= CREDIT_W'(FIFO_DEPTH));

  push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_in_ready);

  // symbol output handshake
  out_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));

  out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);

  out_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      {out_header, out_marker, out_symbol, out_weight, out_last}
  ));

  poison_never_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_marker |-> !out_header.poison);

  pilot_last_known :
  assert property (@(posedge clk) disable iff (!rst_n) pilot_valid |-> !$isunknown(pilot_last));

endmodule
