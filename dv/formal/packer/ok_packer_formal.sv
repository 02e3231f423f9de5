module ok_packer_formal
  import ok_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic datapath_rst_n,
    input logic llr_valid,
    input job_header_t llr_header,
    input logic llr_marker,
    input const_e llr_constellation,
    input logic [LLR_PER_BEAT-1:0][LLR_W-1:0] llr_data,
    input logic llr_last,
    input logic m_axis_tready,
    input logic pick_beat,
    input logic pick_marker
);

  logic m_axis_tvalid;
  logic [63:0] m_axis_tdata;
  logic [7:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic [31:0] m_axis_tuser;
  logic started = 1'b0;
  logic rst_n_before = 1'b0;

  ok_cfg_if cfg ();
  ok_llr_if llrs ();
  ok_status_if status ();

  // the proof starts in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
    rst_n_before <= rst_n;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // the top registers the soft reset behind rst_n, so the input side leaves reset a cycle later
  always_comb begin
    if (!rst_n_before) begin
      assume (!datapath_rst_n);
    end
  end

  assign cfg.mode = '0;
  assign llrs.valid = llr_valid;
  assign llrs.header = llr_header;
  assign llrs.marker = llr_marker;
  assign llrs.constellation = llr_constellation;
  assign llrs.llr = llr_data;
  assign llrs.last = llr_last;

  ok_packer dut (
      .clk(clk),
      .rst_n(rst_n),
      .datapath_rst_n(datapath_rst_n),
      .cfg(cfg.reader),
      .llrs(llrs.sink),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .status(status.packer)
  );

  ok_packer_stream stream (
      .clk(clk),
      .rst_n(rst_n),
      .datapath_rst_n(datapath_rst_n),
      .in_valid(llrs.valid),
      .in_ready(llrs.ready),
      .in_header(llrs.header),
      .in_marker(llrs.marker),
      .in_constellation(llrs.constellation),
      .in_llr(llrs.llr),
      .in_last(llrs.last),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .burst_close(status.burst_close),
      .burst_close_bank(status.burst_close_bank),
      .burst_close_id(status.burst_close_id),
      .burst_close_kind(status.burst_close_kind),
      .burst_close_symbols(status.burst_close_symbols),
      .pick_beat(pick_beat),
      .pick_marker(pick_marker)
  );

endmodule
