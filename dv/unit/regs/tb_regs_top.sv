module tb_regs_top
  import ok_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [PADDR_W-1:0] paddr,
    input  logic               psel,
    input  logic               penable,
    input  logic               pwrite,
    input  logic [       31:0] pwdata,
    input  logic [        3:0] pstrb,
    input  logic [        2:0] pprot,
    output logic [       31:0] prdata,
    output logic               pready,
    output logic               pslverr,
    output logic               irq,

    input logic input_error,
    input logic clip,
    input logic [15:0] power0,
    input logic [15:0] power1,
    input logic [6:0] gain_index,
    input logic gain_freeze,
    input logic burst_open,
    input logic burst_open_bank,
    input logic [7:0] burst_open_id,
    input logic detector_busy,
    input logic detector_deciding,
    input logic coarse_valid,
    input logic [31:0] coarse_freq,
    input logic fine_valid,
    input logic [31:0] fine_freq,
    input logic timing_valid,
    input logic [31:0] first_path,
    input logic [31:0] peak_index,
    input logic [31:0] peak_magnitude,
    input logic [1:0] slip,
    input logic sync_valid,
    input logic sync_found,
    input logic [7:0] sync_shift,
    input logic loop_valid,
    input logic [31:0] loop_freq,
    input logic reject,
    input logic overrun,
    input logic snr_valid,
    input logic [15:0] snr,
    input logic [15:0] noise_var,
    input logic burst_close,
    input logic burst_close_bank,
    input logic [7:0] burst_close_id,
    input logic [1:0] burst_close_kind,
    input logic [15:0] burst_close_symbols,

    output logic active_valid,
    output logic active_bank,
    output logic bank_activate,
    output logic active_full,
    output logic soft_reset,
    output logic [1:0][47:0][31:0] mode_words,
    output logic [4:0][31:0] global_words,

    input  logic        lts_rd_en,
    input  logic        lts_rd_bank,
    input  logic [10:0] lts_rd_addr,
    output logic [ 3:0] lts_rd_data,
    input  logic        list_rd_en,
    input  logic        list_rd_bank,
    input  logic        list_rd_pilot,
    input  logic [10:0] list_rd_addr,
    output logic [11:0] list_rd_data,
    input  logic        sync_rd_en,
    input  logic        sync_rd_bank,
    input  logic [ 7:0] sync_rd_addr,
    output logic [63:0] sync_rd_data
);

  ok_cfg_if cfg ();
  ok_status_if status ();

  ok_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .cfg(cfg.regs),
      .status(status.regs)
  );

  // status inputs
  assign status.input_error = input_error;
  assign status.clip = clip;
  assign status.power[0] = power0;
  assign status.power[1] = power1;
  assign status.gain_index = gain_index;
  assign status.gain_freeze = gain_freeze;
  assign status.burst_open = burst_open;
  assign status.burst_open_bank = burst_open_bank;
  assign status.burst_open_id = burst_open_id;
  assign status.detector_busy = detector_busy;
  assign status.detector_deciding = detector_deciding;
  assign status.coarse_valid = coarse_valid;
  assign status.coarse_freq = coarse_freq;
  assign status.fine_valid = fine_valid;
  assign status.fine_freq = fine_freq;
  assign status.timing_valid = timing_valid;
  assign status.first_path = first_path;
  assign status.peak_index = peak_index;
  assign status.peak_magnitude = peak_magnitude;
  assign status.slip = slip;
  assign status.sync_valid = sync_valid;
  assign status.sync_found = sync_found;
  assign status.sync_shift = sync_shift;
  assign status.loop_valid = loop_valid;
  assign status.loop_freq = loop_freq;
  assign status.reject = reject;
  assign status.overrun = overrun;
  assign status.snr_valid = snr_valid;
  assign status.snr = snr;
  assign status.noise_var = noise_var;
  assign status.burst_close = burst_close;
  assign status.burst_close_bank = burst_close_bank;
  assign status.burst_close_id = burst_close_id;
  assign status.burst_close_kind = end_kind_e'(burst_close_kind);
  assign status.burst_close_symbols = burst_close_symbols;

  // datapath read ports
  assign cfg.lts_rd_en = lts_rd_en;
  assign cfg.lts_rd_bank = lts_rd_bank;
  assign cfg.lts_rd_addr = lts_rd_addr;
  assign lts_rd_data = cfg.lts_rd_data;
  assign cfg.list_rd_en = list_rd_en;
  assign cfg.list_rd_bank = list_rd_bank;
  assign cfg.list_rd_pilot = list_rd_pilot;
  assign cfg.list_rd_addr = list_rd_addr;
  assign list_rd_data = cfg.list_rd_data;
  assign cfg.sync_rd_en = sync_rd_en;
  assign cfg.sync_rd_bank = sync_rd_bank;
  assign cfg.sync_rd_addr = sync_rd_addr;
  assign sync_rd_data = cfg.sync_rd_data;

  assign active_valid = cfg.active_valid;
  assign active_bank = cfg.active_bank;
  assign bank_activate = cfg.bank_activate;
  assign active_full = cfg.active_full;
  assign soft_reset = cfg.soft_reset;

  // settings rebuilt in register layout, so the C++ side compares them word by word
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      mode_t m;
      m = cfg.mode[b];
      mode_words[b] = '0;
      mode_words[b][0] = {
        17'd0,
        m.time_loop_en,
        m.freq_loop_en,
        m.smooth_en,
        1'b0,
        m.constellation,
        3'd0,
        m.two_ant,
        m.log2n
      };
      mode_words[b][1] = 32'(m.guard);
      mode_words[b][2] = 32'(m.repeat_len);
      mode_words[b][3] = 32'(m.nsym);
      mode_words[b][4] = 32'(m.ndata);
      mode_words[b][5] = 32'(m.npilot);
      mode_words[b][6] = 32'(m.lts_used);
      mode_words[b][7] = {11'd0, m.refresh_period, 1'b0, m.sync_period, m.sync_len};
      mode_words[b][8] = 32'(m.backoff);
      mode_words[b][9] = 32'(m.det_threshold);
      mode_words[b][10] = {6'd0, m.fall_dwell, 6'd0, m.rise_dwell};
      mode_words[b][11] = m.min_power;
      mode_words[b][12] = 32'(m.fall_timeout);
      mode_words[b][13] = 32'(m.peak_quality);
      mode_words[b][14] = {6'd0, m.first_path_span, 8'd0, m.first_path_ratio};
      mode_words[b][15] = m.smooth_coef;
      mode_words[b][16] = {24'd0, m.sync_change_shift, 1'b0, m.avg_weight};
      mode_words[b][17] = 32'(m.llr_scale);
      mode_words[b][18] = {
        16'd0, m.time_ki_shift, m.time_kp_shift, m.freq_ki_shift, m.freq_kp_shift
      };
      mode_words[b][19] = 32'(m.repeat_recip);
      mode_words[b][20] = 32'(m.lts_used_recip);
      mode_words[b][21] = 32'(m.sync_quality);
      for (int w = 0; w < 4; w++) begin
        mode_words[b][32+w] = m.lts_ref[w*16+:16];
      end
      for (int w = 0; w < 8; w++) begin
        for (int k = 0; k < 32; k++) begin
          if (w * 32 + k < SYNC_LEN_MAX) begin
            mode_words[b][40+w][k] = m.sync_chips[w*32+k];
          end
        end
      end
    end
  end

  always_comb begin
    global_t g;
    g = cfg.global_cfg;
    global_words[0] = {24'd0, g.dc_shift, 3'd0, g.dc_enable};
    global_words[1] = {
      g.agc_hysteresis,
      g.agc_settle,
      g.agc_step_max,
      g.agc_deadband,
      g.power_log2,
      3'd0,
      g.agc_enable
    };
    global_words[2] = 32'(g.agc_target);
    global_words[3] = {9'd0, g.gain_max, 1'b0, g.gain_min, 1'b0, g.gain_init};
    global_words[4] = {4'd0, g.clip_step, 4'd0, g.clip_count, 5'd0, g.clip_level};
  end

endmodule
