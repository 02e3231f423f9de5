module ok_demap_checker
  import ok_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input job_header_t in_header,
    input logic in_marker,
    input eq_t in_symbol,
    input logic [WEIGHT_W-1:0] in_weight,
    input logic in_last,
    input logic out_valid,
    input logic out_ready,
    input job_header_t out_header,
    input logic out_marker,
    input const_e out_constellation,
    input logic signed [LLR_PER_BEAT-1:0][LLR_W-1:0] out_llr,
    input logic out_last
);

  logic [LLR_PER_BEAT-1:0][LLR_W-1:0] lane_mask;

  always_comb begin
    for (int i = 0; i < LLR_PER_BEAT; i++) begin
      lane_mask[i] = i < const_bits(out_constellation) ? '1 : '0;
    end
  end

  // input handshake
  in_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid);

  in_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> $stable(
      {in_header, in_marker, in_symbol, in_weight, in_last}
  ));

  // output handshake
  out_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));

  out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);

  out_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      {out_header, out_marker, out_constellation, out_llr, out_last}
  ));

  no_transfer_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready);

  // lanes above the label are zero, markers carry none
  unused_lanes_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_marker |-> (out_llr & ~lane_mask) == '0);

  marker_lanes_zero :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_marker |-> out_llr == '0);

  // one constellation per burst
  logic burst_seen;
  burst_id_t burst_id;
  const_e burst_constellation;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_seen <= 1'b0;
      burst_id <= '0;
      burst_constellation <= CONST_BPSK;
    end else if (out_valid && out_ready) begin
      burst_seen <= !out_marker;
      burst_id <= out_header.burst_id;
      burst_constellation <= out_constellation;
    end
  end

  constellation_fixed_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_marker && burst_seen && out_header.burst_id == burst_id
      |-> out_constellation == burst_constellation);

endmodule
