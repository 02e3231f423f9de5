module ok_packer_checker
  import ok_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic datapath_rst_n,
    input logic in_valid,
    input logic in_ready,
    input job_header_t in_header,
    input logic in_marker,
    input const_e in_constellation,
    input logic signed [LLR_PER_BEAT-1:0][LLR_W-1:0] in_llr,
    input logic in_last,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic [63:0] m_axis_tdata,
    input logic [7:0] m_axis_tkeep,
    input logic m_axis_tlast,
    input logic [31:0] m_axis_tuser,
    input logic burst_close
);

  localparam int ABORTED_BIT = 28;

  logic [7:0] keep_expected;
  logic [63:0] data_mask;
  logic aborted;

  assign aborted = m_axis_tuser[ABORTED_BIT];
  assign keep_expected = 8'((1 << const_bits(const_e'(m_axis_tuser[26:24]))) - 1);

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      data_mask[8*i+:8] = {8{m_axis_tkeep[i]}};
    end
  end

  // llr input handshake
  in_valid_held :
  assert property (@(posedge clk) disable iff (!datapath_rst_n) in_valid && !in_ready |=> in_valid);

  in_payload_held :
  assert property (@(posedge clk) disable iff (!datapath_rst_n) in_valid && !in_ready |=> $stable(
      {in_header, in_marker, in_constellation, in_llr, in_last}
  ));

  no_transfer_in_reset :
  assert property (@(posedge clk) !datapath_rst_n |-> !in_ready);

  // AXI4-Stream rules
  tvalid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_axis_tvalid));

  tvalid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid);

  tvalid_low_after_reset :
  assert property (@(posedge clk) $past(!rst_n) |-> !m_axis_tvalid);

  tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);

  payload_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser}
  ));

  payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser}
  ));

  // beat contents
  reserved_user_zero :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_tuser[31:29] == '0);

  keep_by_constellation :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !aborted |-> m_axis_tkeep == keep_expected);

  unkept_bytes_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> (m_axis_tdata & ~data_mask) == '0);

  close_out_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && aborted |-> m_axis_tlast && m_axis_tkeep == '0 && m_axis_tdata == '0);

  // one header per symbol
  logic symbol_open;
  logic [31:0] symbol_user;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      symbol_open <= 1'b0;
      symbol_user <= '0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      symbol_open <= !m_axis_tlast;
      symbol_user <= m_axis_tuser;
    end
  end

  user_fixed_in_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && symbol_open && !aborted |-> m_axis_tuser == symbol_user);

  close_out_only_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && aborted |-> symbol_open);

  // a burst closes only behind its last beat
  close_behind_stream :
  assert property (@(posedge clk) disable iff (!rst_n || !datapath_rst_n) burst_close |-> $past(
      !m_axis_tvalid
  ));

endmodule
