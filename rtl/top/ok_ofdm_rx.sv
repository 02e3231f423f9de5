module ok_ofdm_rx
  import ok_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [SAMPLE_W-1:0] ant0_i,
    input logic [SAMPLE_W-1:0] ant0_q,
    input logic ant0_valid,
    input logic [SAMPLE_W-1:0] ant1_i,
    input logic [SAMPLE_W-1:0] ant1_q,
    input logic ant1_valid,

    output logic [GAIN_W-1:0] gain_index,
    output logic gain_freeze,

    input logic [PADDR_W-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,
    output logic irq,

    output logic m_axis_tvalid,
    input logic m_axis_tready,
    output logic [63:0] m_axis_tdata,
    output logic [7:0] m_axis_tkeep,
    output logic m_axis_tlast,
    output logic [31:0] m_axis_tuser
);

  ok_cfg_if cfg ();
  ok_status_if status ();
  ok_sample_if live ();
  ok_ring_rd_if fft_ring ();
  ok_ring_rd_if corr_ring ();
  ok_acq_if acq ();
  ok_phase_if coarse_phase ();
  ok_phase_if loop_phase ();
  ok_corr_if corr ();
  ok_timing_if timing ();
  ok_tap_if #(.WIDTH(SYNC_CORR_W)) sync_taps ();
  ok_tap_if #(.WIDTH(DERO_W)) cir_taps ();
  ok_job_if job ();
  ok_bin_if fft_bins ();
  ok_bin_if data_bins ();
  ok_store_rd_if store ();
  ok_pilot_if pilots ();
  ok_symbol_if symbols ();
  ok_llr_if llrs ();

  sample_t [NANT-1:0] adc_sample;
  logic [NANT-1:0] adc_valid;
  logic datapath_rst_n;

  // the soft reset holds every unit but the register file and the stream output stage; both
  // terms are register outputs, so the datapath leaves reset in the same cycle as rst_n
  assign datapath_rst_n = rst_n && !cfg.soft_reset;

  assign adc_sample[0] = '{re: ant0_i, im: ant0_q};
  assign adc_sample[1] = '{re: ant1_i, im: ant1_q};
  assign adc_valid = {ant1_valid, ant0_valid};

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

  ok_frontend u_frontend (
      .clk(clk),
      .rst_n(datapath_rst_n),
      .adc_sample(adc_sample),
      .adc_valid(adc_valid),
      .gain_index(gain_index),
      .gain_freeze(gain_freeze),
      .cfg(cfg.reader),
      .acq(acq.frontend),
      .live(live.source),
      .fft_ring(fft_ring.ring),
      .corr_ring(corr_ring.ring),
      .status(status.frontend)
  );

  ok_detect u_detect (
      .clk(clk),
      .rst_n(datapath_rst_n),
      .cfg(cfg.reader),
      .live(live.sink),
      .acq(acq.detector),
      .status(status.detector)
  );

  ok_cfo_coarse u_cfo_coarse (
      .clk(clk),
      .rst_n(datapath_rst_n),
      .cfg(cfg.reader),
      .acq(acq.coarse),
      .coarse(coarse_phase.source),
      .status(status.coarse)
  );

  ok_framer u_framer (
      .clk(clk),
      .rst_n(datapath_rst_n),
      .cfg(cfg.reader),
      .acq(acq.framer),
      .coarse(coarse_phase.sink),
      .loop_update(loop_phase.sink),
      .fft_ring(fft_ring.reader),
      .corr_ring(corr_ring.reader),
      .corr(corr.source),
      .timing(timing.sink),
      .cir(cir_taps.sink),
      .job(job.source),
      .status(status.framer)
  );

  ok_timing u_timing (
      .clk(clk),
      .rst_n(datapath_rst_n),
      .cfg(cfg.reader),
      .corr(corr.sink),
      .timing(timing.source),
      .sync_taps(sync_taps.source)
  );

  ok_fft u_fft (
      .clk(clk),
      .rst_n(datapath_rst_n),
      .cfg(cfg.fft),
      .job(job.sink),
      .bin_out(fft_bins.source)
  );

  ok_chest u_chest (
      .clk(clk),
      .rst_n(datapath_rst_n),
      .cfg(cfg.chest),
      .fft_bins(fft_bins.sink),
      .sync_taps(sync_taps.sink),
      .cir(cir_taps.source),
      .data_bins(data_bins.source),
      .store(store.store),
      .status(status.chest)
  );

  ok_pilot u_pilot (
      .clk(clk),
      .rst_n(datapath_rst_n),
      .cfg(cfg.reader),
      .pilots(pilots.tracker),
      .loop_update(loop_phase.source),
      .status(status.pilot)
  );

  ok_eq u_eq (
      .clk(clk),
      .rst_n(datapath_rst_n),
      .cfg(cfg.reader),
      .data_bins(data_bins.sink),
      .store(store.reader),
      .pilots(pilots.equalizer),
      .symbols(symbols.source)
  );

  ok_demap u_demap (
      .clk(clk),
      .rst_n(datapath_rst_n),
      .cfg(cfg.reader),
      .symbols(symbols.sink),
      .llrs(llrs.source)
  );

  ok_packer u_packer (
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

endmodule
