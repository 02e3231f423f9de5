module tb_packer;
  import ok_pkg::*;

  localparam int BURSTS = 80;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int ABORTED_BIT = 28;

  typedef struct {
    logic marker;
    job_header_t header;
    const_e constellation;
    logic [63:0] llr;
    logic last;
  } llr_beat_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0] keep;
    logic last;
    logic [31:0] user;
  } axi_beat_t;

  typedef struct {
    logic bank;
    burst_id_t id;
    end_kind_e kind;
    int symbols;
  } close_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic datapath_rst_n = 1'b0;

  always #5 clk = !clk;

  ok_cfg_if cfg ();
  ok_llr_if llrs ();
  ok_status_if status ();

  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [63:0] m_axis_tdata;
  logic [7:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic [31:0] m_axis_tuser;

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

  int seed;
  bit soft_resets;
  llr_beat_t pending[$];
  axi_beat_t expected[$];
  close_t closes[$];
  int burst_count;
  int beats_checked;
  int closes_checked;
  int close_outs;
  int soft_reset_count;
  int hard_reset_count;
  int first_cycle_takes;
  logic datapath_low_before;
  int symbols_in_burst;
  logic symbol_open;
  logic [31:0] open_user;
  logic datapath_was_low;
  logic done;

  function automatic logic [7:0] keep_of(const_e constellation);
    return 8'((1 << const_bits(constellation)) - 1);
  endfunction

  // one burst of symbols and its end marker
  task automatic make_burst();
    const_e constellation;
    job_header_t header;
    int symbols;
    int length;
    constellation = const_e'($urandom_range(0, 4));
    symbols = $urandom_range(1, 6);
    header = '0;
    header.burst_id = burst_id_t'(burst_count);
    header.bank = burst_count[0];
    header.job_type = JOB_DATA;
    header.two_ant = 1'(($urandom_range(0, 1)));
    for (int s = 0; s < symbols; s++) begin
      length = $urandom_range(1, 40);
      header.symbol = NSYM_W'(s + $urandom_range(0, 1) * 1000);
      header.last = s == symbols - 1;
      for (int i = 0; i < length; i++) begin
        llr_beat_t beat;
        beat.marker = 1'b0;
        beat.header = header;
        beat.constellation = constellation;
        beat.llr = {$urandom(), $urandom()};
        for (int lane = const_bits(constellation); lane < 8; lane++) beat.llr[8*lane+:8] = '0;
        beat.last = i == length - 1;
        pending.push_back(beat);
      end
    end
    header.job_type = JOB_END;
    header.end_kind = end_kind_e'($urandom_range(0, 2));
    header.symbol = '0;
    header.last = 1'b0;
    pending.push_back('{marker: 1'b1, header: header, constellation: constellation, llr: '0,
                      last: 1'b0});
    burst_count++;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    soft_resets = $test$plusargs("soft_resets");
    void'($urandom(seed));
    cfg.mode = '0;
    llrs.valid = 1'b0;
    llrs.header = '0;
    llrs.marker = 1'b0;
    llrs.constellation = CONST_BPSK;
    llrs.llr = '0;
    llrs.last = 1'b0;
    m_axis_tready = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    datapath_rst_n <= 1'b1;
  end

  // llr source; in reset it may already offer the first beat of a new burst, which must not be
  // taken before the first cycle after the reset
  always @(posedge clk) begin
    if (!datapath_rst_n) begin
      llrs.valid <= 1'b0;
      pending.delete();
      if (burst_count < BURSTS && $urandom_range(0, 1) == 0) begin
        make_burst();
        llrs.valid <= 1'b1;
        llrs.header <= pending[0].header;
        llrs.marker <= pending[0].marker;
        llrs.constellation <= pending[0].constellation;
        llrs.llr <= pending[0].llr;
        llrs.last <= pending[0].last;
        void'(pending.pop_front());
      end
    end else if (!llrs.valid || llrs.ready) begin
      if (pending.size() == 0 && burst_count < BURSTS) make_burst();
      if (pending.size() != 0 && $urandom_range(0, 4) != 0) begin
        llrs.valid <= 1'b1;
        llrs.header <= pending[0].header;
        llrs.marker <= pending[0].marker;
        llrs.constellation <= pending[0].constellation;
        llrs.llr <= pending[0].llr;
        llrs.last <= pending[0].last;
        void'(pending.pop_front());
      end else begin
        llrs.valid <= 1'b0;
      end
    end
  end

  // stream sink with long holds
  always @(posedge clk) begin
    int choice;
    choice = $urandom_range(0, 99);
    if (choice < 2) begin
      m_axis_tready <= 1'b0;
      repeat ($urandom_range(50, 400)) @(posedge clk);
    end else begin
      m_axis_tready <= choice < 60;
    end
  end

  // resets in mid-traffic
  initial begin
    wait (datapath_rst_n);
    if (soft_resets) begin
      while (!done) begin
        repeat ($urandom_range(100, 1500)) @(posedge clk);
        if ($urandom_range(0, 9) == 0) begin
          // the top level releases both resets in one cycle, a one-cycle gap is also tried
          hard_reset_count++;
          rst_n <= 1'b0;
          datapath_rst_n <= 1'b0;
          repeat ($urandom_range(1, 3)) @(posedge clk);
          rst_n <= 1'b1;
          if ($urandom_range(0, 1) == 0) @(posedge clk);
          datapath_rst_n <= 1'b1;
        end else begin
          datapath_rst_n <= 1'b0;
          repeat ($urandom_range(1, 4)) @(posedge clk);
          datapath_rst_n <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) datapath_low_before <= !datapath_rst_n;

  // scoreboard
  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
      closes.delete();
      symbol_open <= 1'b0;
      symbols_in_burst = 0;
      datapath_was_low <= 1'b1;
      if (m_axis_tvalid) $fatal(1, "FAIL packer: tvalid high in reset");
      if (llrs.ready) $fatal(1, "FAIL packer: llr beat taken in reset");
    end else begin
      // a soft reset drops what has not reached the output register
      if (!datapath_rst_n && !datapath_was_low) begin
        logic open_after;
        soft_reset_count++;
        if (m_axis_tvalid) begin
          while (expected.size() > 1) void'(expected.pop_back());
          open_after = !expected[0].last;
          if (open_after) open_user = expected[0].user;
        end else begin
          expected.delete();
          open_after = symbol_open;
        end
        if (open_after) begin
          expected.push_back('{data: '0, keep: '0, last: 1'b1,
                             user: open_user | (32'd1 << ABORTED_BIT)});
        end
        closes.delete();
        symbols_in_burst = 0;
      end
      datapath_was_low <= !datapath_rst_n;

      // accepted llr beats become expected stream beats or closes
      if (!datapath_rst_n && llrs.ready) $fatal(1, "FAIL packer: llr beat taken in soft reset");
      if (datapath_rst_n && llrs.valid && llrs.ready && datapath_low_before) first_cycle_takes++;
      if (datapath_rst_n && llrs.valid && llrs.ready) begin
        if (llrs.marker) begin
          closes.push_back('{bank: llrs.header.bank, id: llrs.header.burst_id,
                           kind: llrs.header.end_kind, symbols: symbols_in_burst});
          symbols_in_burst = 0;
        end else begin
          expected.push_back('{data: llrs.llr, keep: keep_of(llrs.constellation),
                             last: llrs.last,
                             user: {
                               3'b0,
                               1'b0,
                               llrs.header.last,
                               llrs.constellation,
                               llrs.header.symbol,
                               llrs.header.burst_id
                             }
                             });
          if (llrs.last) symbols_in_burst++;
        end
      end

      // stream beats
      if (m_axis_tvalid && m_axis_tready) begin
        axi_beat_t want;
        if (expected.size() == 0) $fatal(1, "FAIL packer: unexpected beat user %h", m_axis_tuser);
        want = expected.pop_front();
        if (m_axis_tdata !== want.data || m_axis_tkeep !== want.keep ||
            m_axis_tlast !== want.last || m_axis_tuser !== want.user) begin
          $fatal(1, "FAIL packer: beat %0d got %h %h %b %h want %h %h %b %h", beats_checked,
                 m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser, want.data, want.keep,
                 want.last, want.user);
        end
        if (m_axis_tuser[ABORTED_BIT]) close_outs++;
        symbol_open <= !m_axis_tlast;
        open_user = m_axis_tuser;
        beats_checked++;
      end

      // burst closes, in order and behind every beat of their burst
      if (status.burst_close) begin
        close_t want;
        if (closes.size() == 0) $fatal(1, "FAIL packer: unexpected burst close");
        want = closes.pop_front();
        if (status.burst_close_bank !== want.bank || status.burst_close_id !== want.id ||
            status.burst_close_kind !== want.kind ||
            status.burst_close_symbols !== NSYM_W'(want.symbols)) begin
          $fatal(1, "FAIL packer: close of burst %0d got %0d symbols, want %0d", want.id,
                 status.burst_close_symbols, want.symbols);
        end
        if (expected.size() != 0 && expected[0].user[7:0] == want.id) begin
          $fatal(1, "FAIL packer: burst %0d closed before its last beat", want.id);
        end
        closes_checked++;
      end
    end
  end

  // finish when every burst has been sent and drained
  initial begin
    done = 1'b0;
    wait (burst_count == BURSTS);
    forever begin
      repeat (2000) @(posedge clk);
      if (pending.size() == 0 && expected.size() == 0 && closes.size() == 0 && !llrs.valid) break;
    end
    done = 1'b1;
    if (beats_checked == 0 || closes_checked == 0) $fatal(1, "FAIL packer: nothing checked");
    if (soft_resets && close_outs == 0) $fatal(1, "FAIL packer: no close-out beat was seen");
    if (soft_resets && (first_cycle_takes == 0 || hard_reset_count == 0))
      $fatal(1, "FAIL packer: no hard reset, or no beat taken in the first cycle after a reset");
    $display("PASS packer: %0d beats, %0d closes, %0d soft resets, %0d hard resets, %s",
             beats_checked, closes_checked, soft_reset_count, hard_reset_count,
             $sformatf("%0d close-outs, %0d beats taken in the first cycle after a reset",
                       close_outs, first_cycle_takes));
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL packer: watchdog, %0d beats checked", beats_checked);
  end

endmodule
