module ok_packer
  import ok_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic datapath_rst_n,
    ok_cfg_if.reader cfg,
    ok_llr_if.sink llrs,

    output logic m_axis_tvalid,
    input logic m_axis_tready,
    output logic [63:0] m_axis_tdata,
    output logic [7:0] m_axis_tkeep,
    output logic m_axis_tlast,
    output logic [31:0] m_axis_tuser,

    ok_status_if.packer status
);

  localparam int DATA_W = 64;
  localparam int KEEP_W = DATA_W / 8;
  localparam int FIFO_DEPTH = 4;
  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    logic [2:0] reserved;
    logic aborted;
    logic last_symbol;
    const_e constellation;
    logic [NSYM_W-1:0] symbol;
    burst_id_t burst_id;
  } user_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic last;
    user_t user;
  } beat_t;

  typedef struct packed {
    logic marker;
    logic bank;
    end_kind_e end_kind;
    beat_t beat;
  } entry_t;

  // settings come with every LLR beat, and only part of the header reaches the stream
  /* verilator lint_off UNUSEDSIGNAL */
  mode_t [1:0] unused_mode;
  job_header_t unused_header;
  assign unused_mode   = cfg.mode;
  assign unused_header = llrs.header;
  /* verilator lint_on UNUSEDSIGNAL */

  entry_t in_entry;
  entry_t head;
  logic fifo_in_ready;
  logic fifo_out_valid;
  logic fifo_out_ready;
  // the stages behind stall on ready, so the fill level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // input side, on the soft reset
  always_comb begin
    in_entry = '0;
    in_entry.marker = llrs.marker;
    in_entry.bank = llrs.header.bank;
    in_entry.end_kind = llrs.header.end_kind;
    in_entry.beat.data = llrs.llr;
    in_entry.beat.keep = KEEP_W'((1 << const_bits(llrs.constellation)) - 1);
    in_entry.beat.last = llrs.last;
    in_entry.beat.user.last_symbol = llrs.header.last;
    in_entry.beat.user.constellation = llrs.constellation;
    in_entry.beat.user.symbol = llrs.header.symbol;
    in_entry.beat.user.burst_id = llrs.header.burst_id;
  end

  assign llrs.ready = fifo_in_ready && datapath_rst_n;

  // four entries cut the path from m_axis_tready back into the demapper stall and keep one
  // beat a cycle, the pipelines behind it stall in place so more depth would buy nothing
  ok_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(datapath_rst_n),
      .flush(1'b0),
      .in_valid(llrs.valid && datapath_rst_n),
      .in_ready(fifo_in_ready),
      .in_data(in_entry),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data(head),
      .count(fifo_count)
  );

  // output stage, on rst_n only
  logic  out_valid;
  beat_t out_beat;
  logic  symbol_open;
  user_t open_user;
  logic  flush;
  logic  beat_done;
  logic  open_after;
  logic  take_beat;
  logic  take_marker;
  logic  close_out;

  assign beat_done = out_valid && m_axis_tready;
  assign open_after = beat_done ? !out_beat.last : symbol_open;
  assign take_beat = fifo_out_valid && !head.marker && datapath_rst_n && !flush &&
      (!out_valid || m_axis_tready);
  assign take_marker = fifo_out_valid && head.marker && datapath_rst_n && !flush && !out_valid;
  assign close_out = flush && (!out_valid || m_axis_tready) && open_after;
  assign fifo_out_ready = take_beat || take_marker;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      symbol_open <= 1'b0;
      flush <= 1'b0;
    end else begin
      if (beat_done) begin
        symbol_open <= !out_beat.last;
      end

      if (close_out) begin
        out_valid <= 1'b1;
      end else if (take_beat) begin
        out_valid <= 1'b1;
      end else if (beat_done) begin
        out_valid <= 1'b0;
      end

      // a soft reset closes a partly sent symbol once the waiting beat has gone
      if (!datapath_rst_n) begin
        flush <= 1'b1;
      end else if (flush && (!out_valid || m_axis_tready)) begin
        flush <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (close_out) begin
      out_beat <= '0;
      out_beat.last <= 1'b1;
      out_beat.user <= beat_done ? out_beat.user : open_user;
      out_beat.user.aborted <= 1'b1;
    end else if (take_beat) begin
      out_beat <= head.beat;
    end
    if (beat_done) begin
      open_user <= out_beat.user;
    end
  end

  // gated by rst_n so that no beat is taken in the first cycle of a hard reset
  assign m_axis_tvalid = out_valid && rst_n;
  assign m_axis_tdata  = out_beat.data;
  assign m_axis_tkeep  = out_beat.keep;
  assign m_axis_tlast  = out_beat.last;
  assign m_axis_tuser  = out_beat.user;

  // burst close, in stream order behind the burst's last beat
  logic [NSYM_W-1:0] symbol_count;
  logic close_pulse;

  always_ff @(posedge clk) begin
    if (!datapath_rst_n) begin
      symbol_count <= '0;
      close_pulse <= 1'b0;
      status.burst_close_bank <= 1'b0;
      status.burst_close_id <= '0;
      status.burst_close_kind <= END_DONE;
      status.burst_close_symbols <= '0;
    end else begin
      close_pulse <= take_marker;
      if (take_marker) begin
        status.burst_close_bank <= head.bank;
        status.burst_close_id <= head.beat.user.burst_id;
        status.burst_close_kind <= head.end_kind;
        status.burst_close_symbols <= symbol_count;
        symbol_count <= '0;
      end else if (take_beat && head.beat.last) begin
        symbol_count <= symbol_count + 1'b1;
      end
    end
  end

  // a marker taken in the cycle before a soft reset must not close its burst during the reset,
  // because the register file has already dropped the burst's count
  assign status.burst_close = close_pulse && datapath_rst_n;

endmodule
