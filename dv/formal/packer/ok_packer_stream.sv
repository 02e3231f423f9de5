module ok_packer_stream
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
    input logic [63:0] in_llr,
    input logic in_last,

    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic [63:0] m_axis_tdata,
    input logic [7:0] m_axis_tkeep,
    input logic m_axis_tlast,
    input logic [31:0] m_axis_tuser,

    input logic burst_close,
    input logic burst_close_bank,
    input burst_id_t burst_close_id,
    input end_kind_e burst_close_kind,
    input logic [NSYM_W-1:0] burst_close_symbols,

    input logic pick_beat,
    input logic pick_marker
);

  logic choose_beat;
  logic choose_marker;

`ifdef FORMAL
  assign choose_beat   = pick_beat;
  assign choose_marker = pick_marker;
`else
  // a bound checker has no free input, so the choice is drawn at random
  always_ff @(posedge clk) begin
    choose_beat   <= 1'($urandom);
    choose_marker <= 1'($urandom);
  end
`endif

  localparam int ABORTED_BIT = 28;
  localparam int FLIGHT_W = 4;
  localparam int PAYLOAD_W = 64 + 8 + 1 + 32;

  logic accept;
  logic accept_beat;
  logic accept_marker;
  logic handshake;
  logic aborted;
  logic beat_sent;
  logic [PAYLOAD_W-1:0] payload;
  logic [PAYLOAD_W-1:0] expected_payload;
  logic [7:0] expected_keep;
  logic [31:0] expected_user;

  assign accept = in_valid && in_ready;
  assign accept_beat = accept && !in_marker;
  assign accept_marker = accept && in_marker;
  assign handshake = m_axis_tvalid && m_axis_tready;
  assign aborted = m_axis_tuser[ABORTED_BIT];
  assign beat_sent = handshake && !aborted;
  assign payload = {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser};

  // expected stream beat of an LLR beat
  always_comb begin
    case (in_constellation)
      CONST_BPSK: expected_keep = 8'h01;
      CONST_QPSK: expected_keep = 8'h03;
      CONST_QAM16: expected_keep = 8'h0F;
      CONST_QAM64: expected_keep = 8'h3F;
      default: expected_keep = 8'hFF;
    endcase
    expected_user = {
      3'b000, 1'b0, in_header.last, 3'(in_constellation), in_header.symbol, in_header.burst_id
    };
  end

  // beats accepted and not yet sent
  logic [FLIGHT_W-1:0] in_flight;
  logic [FLIGHT_W-1:0] ahead_on_accept;

  assign ahead_on_accept = in_flight - FLIGHT_W'(beat_sent);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else if (!datapath_rst_n) begin
      in_flight <= FLIGHT_W'(m_axis_tvalid && !aborted && !m_axis_tready);
    end else begin
      in_flight <= in_flight + FLIGHT_W'(accept_beat) - FLIGHT_W'(beat_sent);
    end
  end

  // chosen beat
  logic beat_tracking;
  logic [FLIGHT_W-1:0] beat_ahead;
  logic [PAYLOAD_W-1:0] beat_payload;
  logic beat_presented;

  assign beat_presented = beat_tracking && beat_ahead == '0 && m_axis_tvalid && !aborted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_tracking <= 1'b0;
      beat_ahead <= '0;
    end else if (!beat_tracking) begin
      if (accept_beat && choose_beat && datapath_rst_n) begin
        beat_tracking <= 1'b1;
        beat_ahead <= ahead_on_accept;
      end
    end else if (beat_sent && beat_ahead == '0) begin
      beat_tracking <= 1'b0;
    end else if (!datapath_rst_n && !beat_presented) begin
      beat_tracking <= 1'b0;
    end else if (beat_sent) begin
      beat_ahead <= beat_ahead - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!beat_tracking && accept_beat) begin
      beat_payload <= {in_llr, expected_keep, in_last, expected_user};
    end
  end

  assign expected_payload = beat_payload;

  // chosen end marker
  logic [FLIGHT_W-1:0] markers_in_flight;
  logic [NSYM_W-1:0] symbols_since_marker;
  logic marker_tracking;
  logic [FLIGHT_W-1:0] marker_beats_ahead;
  logic [FLIGHT_W-1:0] marker_markers_ahead;
  logic marker_bank;
  burst_id_t marker_id;
  end_kind_e marker_kind;
  logic [NSYM_W-1:0] marker_symbols;
  logic marker_closes;

  assign marker_closes = marker_tracking && marker_markers_ahead == '0 && burst_close;

  always_ff @(posedge clk) begin
    if (!rst_n || !datapath_rst_n) begin
      markers_in_flight <= '0;
      symbols_since_marker <= '0;
    end else begin
      markers_in_flight <= markers_in_flight + FLIGHT_W'(accept_marker) - FLIGHT_W'(burst_close);
      if (accept_marker) begin
        symbols_since_marker <= '0;
      end else if (accept_beat && in_last) begin
        symbols_since_marker <= symbols_since_marker + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !datapath_rst_n) begin
      marker_tracking <= 1'b0;
      marker_beats_ahead <= '0;
      marker_markers_ahead <= '0;
    end else if (!marker_tracking) begin
      if (accept_marker && choose_marker) begin
        marker_tracking <= 1'b1;
        marker_beats_ahead <= ahead_on_accept;
        marker_markers_ahead <= markers_in_flight - FLIGHT_W'(burst_close);
      end
    end else if (marker_closes) begin
      marker_tracking <= 1'b0;
    end else begin
      if (burst_close) begin
        marker_markers_ahead <= marker_markers_ahead - 1'b1;
      end
      if (beat_sent && marker_beats_ahead != '0) begin
        marker_beats_ahead <= marker_beats_ahead - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!marker_tracking && accept_marker) begin
      marker_bank <= in_header.bank;
      marker_id <= in_header.burst_id;
      marker_kind <= in_header.end_kind;
      marker_symbols <= symbols_since_marker;
    end
  end

  // stream history: open symbol, last accepted header, stall
  logic symbol_open;
  logic [31:0] open_user;
  logic stalled;
  logic [PAYLOAD_W-1:0] stalled_payload;
  logic in_reset;
  logic presented_before;

  always_ff @(posedge clk) begin
    in_reset <= !rst_n;
    stalled <= rst_n && m_axis_tvalid && !m_axis_tready;
    stalled_payload <= payload;
    presented_before <= m_axis_tvalid && !m_axis_tready;
    if (!rst_n) begin
      symbol_open <= 1'b0;
    end else if (handshake) begin
      symbol_open <= !m_axis_tlast;
    end
    if (handshake) begin
      open_user <= m_axis_tuser;
    end
  end

  // close-out owed after a soft reset
  logic flushing;
  logic owed_idle;
  logic owed_idle_before;

  assign owed_idle = flushing && symbol_open && !m_axis_tvalid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushing <= 1'b0;
      owed_idle_before <= 1'b0;
    end else begin
      if (!datapath_rst_n) begin
        flushing <= 1'b1;
      end else if (handshake && aborted) begin
        flushing <= 1'b0;
      end else if (!symbol_open && !m_axis_tvalid) begin
        flushing <= 1'b0;
      end
      owed_idle_before <= owed_idle;
    end
  end

`ifdef FORMAL
  initial in_reset = 1'b0;

`ifdef CHECK_STREAM
  always_ff @(posedge clk) begin
    assert (!in_reset || !m_axis_tvalid);
    if (rst_n) begin
      assert (!stalled || (m_axis_tvalid && payload == stalled_payload));
      assert (datapath_rst_n || !in_ready);
      assert (!(m_axis_tvalid && aborted) || (m_axis_tlast && m_axis_tkeep == '0
              && m_axis_tdata == '0 && m_axis_tuser == (open_user | 32'(1 << ABORTED_BIT))));
      assert (!(m_axis_tvalid && aborted) || (flushing && symbol_open));
      assert (!(m_axis_tvalid && !presented_before && flushing && symbol_open) || aborted);
      assert (!(owed_idle && owed_idle_before));
    end
  end
`endif

`ifdef CHECK_ORDER
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!beat_presented || payload == expected_payload);
      assert (!(marker_tracking && marker_beats_ahead == '0 && marker_markers_ahead == '0)
              || !beat_sent);
      assert (!marker_closes || (marker_beats_ahead == '0 && burst_close_bank == marker_bank
              && burst_close_id == marker_id && burst_close_kind == marker_kind
              && burst_close_symbols == marker_symbols));
    end
  end
`endif

`ifdef CHECK_REACH
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (beat_presented && m_axis_tready && beat_ahead == '0 && in_flight > 4'd1);
      cover (marker_closes && marker_symbols != '0);
      cover (handshake && aborted);
    end
  end
`endif

`ifdef CHECK_CLOSE
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (datapath_rst_n || !burst_close);
    end
  end
`endif
`else
  tvalid_low_after_reset :
  assert property (@(posedge clk) $past(!rst_n) |-> !m_axis_tvalid);

  held_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
      stalled |-> m_axis_tvalid && payload == stalled_payload);

  no_input_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !datapath_rst_n |-> !in_ready);

  beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) beat_presented |-> payload == expected_payload);

  no_beat_overtakes_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      marker_tracking && marker_beats_ahead == '0 && marker_markers_ahead == '0 |-> !beat_sent);

  marker_closes_behind_its_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      marker_closes |-> marker_beats_ahead == '0 && burst_close_bank == marker_bank
      && burst_close_id == marker_id && burst_close_kind == marker_kind
      && burst_close_symbols == marker_symbols);

  no_close_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !datapath_rst_n |-> !burst_close);

  close_out_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && aborted |-> m_axis_tlast && m_axis_tkeep == '0 && m_axis_tdata == '0
      && m_axis_tuser == (open_user | 32'(1 << ABORTED_BIT)));

  close_out_only_when_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && aborted |-> flushing && symbol_open);

  close_out_before_new_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !presented_before && flushing && symbol_open |-> aborted);

  close_out_within_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) owed_idle |=> !owed_idle);
`endif

endmodule
