module ok_cover_top
  import ok_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic [SAMPLE_W-1:0] ant0_i,
    input logic [SAMPLE_W-1:0] ant0_q,
    input logic                ant0_valid,
    input logic [SAMPLE_W-1:0] ant1_i,
    input logic [SAMPLE_W-1:0] ant1_q,
    input logic                ant1_valid,
    input logic [  GAIN_W-1:0] gain_index,
    input logic                gain_freeze,
    input logic [ PADDR_W-1:0] paddr,
    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [        31:0] pwdata,
    input logic [         3:0] pstrb,
    input logic [        31:0] prdata,
    input logic                pready,
    input logic                pslverr,
    input logic                irq,
    input logic                m_axis_tvalid,
    input logic                m_axis_tready,
    input logic                m_axis_tlast,
    input logic [        31:0] m_axis_tuser
);

  localparam int BankRegs = 17;
  localparam logic [14:0] TableBase = 15'h2000;
  localparam logic [14:0] LastGlobal = 15'h0AC;

  typedef struct packed {
    logic [3:0] log2n;
    logic       two_ant;
    logic [2:0] constellation;
    logic       smooth;
    logic       freq_loop;
    logic       time_loop;
    logic [9:0] guard;
    logic [9:0] repeat_len;
    logic [7:0] sync_len;
    logic [6:0] sync_period;
    logic [4:0] refresh;
    logic [9:0] backoff;
    logic [2:0] weight;
  } mode_t;

  // apb transfers
  logic access_done;
  logic write_done;
  logic read_done;
  logic [1:0] region;
  logic [14:0] offset;

  assign access_done = psel && penable && pready;
  assign write_done = access_done && pwrite && !pslverr;
  assign read_done = access_done && !pwrite && !pslverr;
  assign region = paddr[16:15];
  assign offset = {paddr[14:2], 2'b00};

  // bank registers as staged and as last committed
  logic [31:0] staged[2][BankRegs];
  mode_t committed[2];

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] value, logic [3:0] strobe);
    logic [31:0] result = old;
    for (int i = 0; i < 4; i++) if (strobe[i]) result[8*i+:8] = value[8*i+:8];
    return result;
  endfunction

  function automatic mode_t unpack(logic [31:0] regs[BankRegs]);
    mode_t mode;
    mode.log2n = regs[0][3:0];
    mode.two_ant = regs[0][4];
    mode.constellation = regs[0][10:8];
    mode.smooth = regs[0][12];
    mode.freq_loop = regs[0][13];
    mode.time_loop = regs[0][14];
    mode.guard = regs[1][9:0];
    mode.repeat_len = regs[2][9:0];
    mode.sync_len = regs[7][7:0];
    mode.sync_period = regs[7][14:8];
    mode.refresh = regs[7][20:16];
    mode.backoff = regs[8][9:0];
    mode.weight = regs[16][2:0];
    return mode;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < 2; b++) for (int r = 0; r < BankRegs; r++) staged[b][r] <= '0;
      committed <= '{default: '0};
    end else if (write_done) begin
      if ((region == 2'd1 || region == 2'd2) && offset < 15'(4 * BankRegs))
        staged[region-1][offset[6:2]] <= merge(staged[region-1][offset[6:2]], pwdata, pstrb);
      if (region == 2'd0 && offset == 15'h008) committed[pwdata[0]] <= unpack(staged[pwdata[0]]);
    end
  end

  // burst results as software reads them
  logic detected;
  logic reported_valid;
  logic [7:0] reported_id;
  logic burst_report;
  logic [1:0] end_kind;
  mode_t burst;

  assign burst_report = read_done && region == 2'd0 && offset == 15'h074 && detected
      && (!reported_valid || prdata[7:0] != reported_id);

  // the testbench checks aborts through ABORT_INFO, which changes only at an abort
  logic [31:0] abort_info_last;
  logic abort_report;

  assign abort_report = read_done && region == 2'd0 && offset == 15'h078 && prdata != abort_info_last;
  assign end_kind = prdata[9:8];
  assign burst = committed[prdata[10]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      detected <= 1'b0;
      reported_valid <= 1'b0;
      reported_id <= '0;
      abort_info_last <= '0;
    end else begin
      if (gain_freeze) detected <= 1'b1;
      if (burst_report) begin
        reported_valid <= 1'b1;
        reported_id <= prdata[7:0];
      end
      if (abort_report) abort_info_last <= prdata;
    end
  end

  logic done;
  logic [2:0] size;
  logic [1:0] guard_class;
  logic [1:0] repeat_class;
  logic words;
  logic [1:0] length_class;
  logic [1:0] period_class;
  logic [1:0] refresh_class;

  assign done = burst_report && end_kind == 2'd0 && prdata[31:16] != 0;
  assign size = 3'(burst.log2n - 4'd6);
  assign guard_class = burst.guard == 0 ? 2'd0 :
      32'(burst.guard) == (32'd1 << burst.log2n) / 4 ? 2'd2 : 2'd1;
  assign repeat_class = burst.repeat_len == 10'd16 ? 2'd0 : burst.repeat_len == 10'd512 ? 2'd2 : 2'd1;
  assign words = burst.sync_len != 0 && burst.sync_period != 0;
  assign length_class = burst.sync_len == 8'd31 ? 2'd0 : burst.sync_len == 8'd255 ? 2'd2 : 2'd1;
  assign period_class = burst.sync_period == 7'd1 ? 2'd0 : burst.sync_period == 7'd64 ? 2'd2 : 2'd1;
  assign refresh_class = burst.refresh == 5'd1 ? 2'd0 : burst.refresh == 5'd16 ? 2'd2 : 2'd1;

  // completed bursts by mode
  covergroup burst_done_modes;
    size: coverpoint size {
      bins n64 = {0};
      bins n128 = {1};
      bins n256 = {2};
      bins n512 = {3};
      bins n1024 = {4};
      bins n2048 = {5};
    }
    antennas: coverpoint burst.two_ant {bins one = {0}; bins two = {1};}
    constellation: coverpoint burst.constellation {
      bins bpsk = {0}; bins qpsk = {1}; bins qam16 = {2}; bins qam64 = {3}; bins qam256 = {4};
    }
    guard: coverpoint guard_class {bins none = {0}; bins between = {1}; bins quarter = {2};}
    repeat_length: coverpoint repeat_class {bins d16 = {0}; bins between = {1}; bins d512 = {2};}
    backoff: coverpoint burst.backoff != 0 {bins none = {0}; bins some = {1};}
    smoothing: coverpoint burst.smooth {bins off = {0}; bins on = {1};}
    loops: coverpoint {
      burst.time_loop, burst.freq_loop
    } {
      bins off = {0}; bins frequency = {1}; bins timing = {2}; bins both = {3};
    }
    sync_words: coverpoint words {bins off = {0}; bins on = {1};}
    size_antennas: cross size, antennas;
    size_constellation: cross size, constellation;
    size_guard: cross size, guard;
  endgroup

  covergroup burst_done_words;
    word_length: coverpoint length_class {bins l31 = {0}; bins between = {1}; bins l255 = {2};}
    word_period: coverpoint period_class {bins k1 = {0}; bins between = {1}; bins k64 = {2};}
    refresh: coverpoint refresh_class {bins r1 = {0}; bins between = {1}; bins r16 = {2};}
    weight: coverpoint burst.weight {
      bins w0 = {0}; bins w1 = {1}; bins w2 = {2}; bins w3 = {3}; bins w4 = {4}; bins w5 = {5};
    }
    antennas: coverpoint burst.two_ant {bins one = {0}; bins two = {1};}
    size: coverpoint size {bins n64 = {0}; bins n2048 = {5};}
    length_period: cross word_length, word_period;
  endgroup

  covergroup burst_ends;
    end_kind: coverpoint abort_report ? 2'd1 : end_kind {
      bins done = {0}; bins aborted = {1}; bins rejected = {2};
    }
  endgroup

  // interrupt sources as software reads them
  covergroup irq_status_read;
    commit_applied: coverpoint prdata[0] {bins set = {1};}
    commit_refused: coverpoint prdata[1] {bins set = {1};}
    burst_done: coverpoint prdata[2] {bins set = {1};}
    burst_aborted: coverpoint prdata[3] {bins set = {1};}
    burst_rejected: coverpoint prdata[4] {bins set = {1};}
    input_error: coverpoint prdata[5] {bins set = {1};}
    sync_missed: coverpoint prdata[6] {bins set = {1};}
    overrun: coverpoint prdata[7] {bins set = {1};}
  endgroup

  covergroup stream_last_symbol;
    constellation: coverpoint m_axis_tuser[26:24] {
      bins bpsk = {0}; bins qpsk = {1}; bins qam16 = {2}; bins qam64 = {3}; bins qam256 = {4};
    }
  endgroup

  burst_done_modes modes = new;
  burst_done_words sync_settings = new;
  burst_ends ends = new;
  irq_status_read irq_reads = new;
  stream_last_symbol last_symbols = new;

  always @(posedge clk) begin
    if (rst_n && done) modes.sample();
    if (rst_n && done && words) sync_settings.sample();
    if (rst_n && (burst_report || abort_report)) ends.sample();
    if (rst_n && read_done && region == 2'd0 && offset == 15'h014) irq_reads.sample();
    if (rst_n && m_axis_tvalid && m_axis_tready && m_axis_tlast && m_axis_tuser[27])
      last_symbols.sample();
  end

  irq_pin :
  cover property (@(posedge clk) disable iff (!rst_n) irq);

  // refused transfers
  logic refused;
  assign refused = access_done && pslverr;

  refused_bank_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      refused && pwrite && (region == 2'd1 || region == 2'd2) && offset < TableBase);

  refused_table_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      refused && pwrite && (region == 2'd1 || region == 2'd2) && offset >= TableBase && pstrb == 4'hf);

  refused_table_strobes :
  cover property (@(posedge clk) disable iff (!rst_n)
      refused && pwrite && (region == 2'd1 || region == 2'd2) && offset >= TableBase && pstrb != 4'hf);

  refused_table_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      refused && !pwrite && (region == 2'd1 || region == 2'd2) && offset >= TableBase);

  refused_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
      refused && pwrite && region == 2'd0 && offset == 15'h008);

  refused_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n)
      refused && (region == 2'd3 || (region == 2'd0 && offset > LastGlobal)));

  commit_in_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_done && region == 2'd0 && offset == 15'h008 && gain_freeze);

  // sample strobes
  logic [7:0] since_strobe;
  logic strobe;
  assign strobe = ant0_valid || ant1_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) since_strobe <= '1;
    else if (strobe) since_strobe <= 8'd1;
    else if (since_strobe != '1) since_strobe <= since_strobe + 8'd1;
  end

  strobes_out_of_step :
  cover property (@(posedge clk) disable iff (!rst_n) ant0_valid != ant1_valid);

  strobe_too_close :
  cover property (@(posedge clk) disable iff (!rst_n) strobe && since_strobe < 8'd4);

  rate_20msps_in_burst :
  cover property (@(posedge clk) disable iff (!rst_n) strobe && since_strobe == 8'd4 && gain_freeze);

  rate_1m25_in_burst :
  cover property (@(posedge clk) disable iff (!rst_n) strobe && since_strobe >= 8'd64 && gain_freeze);

  // adc clipping while the agc settles, then a detection
  logic clipped;
  logic attacked;
  logic [GAIN_W-1:0] gain_last;
  logic full_scale;

  function automatic logic at_rail(logic [SAMPLE_W-1:0] value);
    return value == {1'b0, {(SAMPLE_W - 1) {1'b1}}} || value == {1'b1, {(SAMPLE_W - 1) {1'b0}}};
  endfunction

  assign full_scale = ant0_valid && (at_rail(
      ant0_i
  ) || at_rail(
      ant0_q
  ) || at_rail(
      ant1_i
  ) || at_rail(
      ant1_q
  ));

  always_ff @(posedge clk) begin
    gain_last <= gain_index;
    if (!rst_n || gain_freeze) begin
      clipped  <= 1'b0;
      attacked <= 1'b0;
    end else begin
      if (full_scale) clipped <= 1'b1;
      if (clipped && gain_index < gain_last) attacked <= 1'b1;
    end
  end

  clip_attack_then_detection :
  cover property (@(posedge clk) disable iff (!rst_n) attacked && gain_freeze);

  // stream
  logic [8:0] stall_length;

  always_ff @(posedge clk) begin
    if (!rst_n || !m_axis_tvalid || m_axis_tready) stall_length <= '0;
    else if (stall_length != '1) stall_length <= stall_length + 9'd1;
  end

  stream_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);

  stream_stalled_long :
  cover property (@(posedge clk) disable iff (!rst_n) stall_length == '1);

  // resets in traffic and the cycle after each
  logic rst_n_last;
  logic stalled_last;
  logic soft_reset;
  logic soft_reset_ended;

  always_ff @(posedge clk) begin
    rst_n_last   <= rst_n;
    stalled_last <= m_axis_tvalid && !m_axis_tready;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_reset <= 1'b0;
      soft_reset_ended <= 1'b0;
    end else begin
      soft_reset_ended <= 1'b0;
      if (write_done && region == 2'd0 && offset == 15'h004 && pstrb[0]) begin
        soft_reset <= pwdata[0];
        soft_reset_ended <= soft_reset && !pwdata[0];
      end
    end
  end

  hard_reset_in_burst :
  cover property (@(posedge clk) !rst_n && rst_n_last && gain_freeze);

  hard_reset_beat_stalled :
  cover property (@(posedge clk) !rst_n && rst_n_last && stalled_last);

  hard_reset_apb_access :
  cover property (@(posedge clk) !rst_n && psel && penable);

  apb_after_hard_reset :
  cover property (@(posedge clk) rst_n && !rst_n_last && psel);

  strobe_after_hard_reset :
  cover property (@(posedge clk) rst_n && !rst_n_last && ant0_valid);

  soft_reset_in_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_done && region == 2'd0 && offset == 15'h004 && pstrb[0] && pwdata[0] && gain_freeze);

  soft_reset_beat_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_done && region == 2'd0 && offset == 15'h004 && pstrb[0] && pwdata[0]
      && m_axis_tvalid && !m_axis_tready);

  close_out_beat :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tready && m_axis_tuser[28]);

  apb_after_soft_reset :
  cover property (@(posedge clk) disable iff (!rst_n) soft_reset_ended && psel);

  strobe_after_soft_reset :
  cover property (@(posedge clk) disable iff (!rst_n) soft_reset_ended && ant0_valid);

endmodule
