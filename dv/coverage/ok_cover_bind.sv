bind ok_regs ok_cover_regs u_ok_cover_regs (
    .clk(clk),
    .rst_n(rst_n),
    .reject(status.reject),
    .overrun(status.overrun),
    .burst_close(status.burst_close),
    .burst_close_kind(status.burst_close_kind),
    .commit_done(commit_done),
    .commit_passed(commit_passed)
);

bind ok_regs_state ok_cover_banks u_ok_cover_banks (
    .clk(clk),
    .rst_n(rst_n),
    .state(state),
    .state_next(state_next)
);

bind ok_fft ok_cover_fft u_ok_cover_fft (
    .clk  (clk),
    .rst_n(rst_n),
    .clear(clear)
);

bind ok_packer ok_cover_packer u_ok_cover_packer (
    .clk(clk),
    .rst_n(rst_n),
    .datapath_rst_n(datapath_rst_n),
    .symbol_open(symbol_open),
    .close_out(close_out)
);

bind ok_ofdm_rx ok_cover_top u_ok_cover_top (
    .clk(clk),
    .rst_n(rst_n),
    .ant0_i(ant0_i),
    .ant0_q(ant0_q),
    .ant0_valid(ant0_valid),
    .ant1_i(ant1_i),
    .ant1_q(ant1_q),
    .ant1_valid(ant1_valid),
    .gain_index(gain_index),
    .gain_freeze(gain_freeze),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast(m_axis_tlast),
    .m_axis_tuser(m_axis_tuser)
);

bind ok_framer_handover ok_cover_handover #(
    .COUNT_W(COUNT_W)
) u_ok_cover_handover (
    .clk(clk),
    .rst_n(rst_n),
    .push_go(push_go),
    .count(count),
    .rearm_due(rearm_due),
    .tracked_taken(tracked_taken)
);
