bind ok_cfo_coarse ok_cfo_coarse_checker u_ok_cfo_coarse_checker (
    .clk(clk),
    .rst_n(rst_n),
    .detect(acq.detect),
    .fall(acq.fall),
    .corr_valid(acq.corr_valid),
    .coarse_valid(coarse.valid),
    .coarse_reject(acq.coarse_reject),
    .symbol(coarse.symbol),
    .slip(coarse.slip),
    .collecting(state == COLLECT),
    .take(take),
    .terms(terms),
    .release_due(release_due),
    .pop(pop),
    .push(push),
    .flush(flush),
    .pending_count(pending_count)
);
