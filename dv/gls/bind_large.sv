// X check bound into the chain test of the large build
bind tb_top_chain_large gls_xcheck u_xcheck (
    .clk(clk),
    .rst_n(rst_n),
    .awvalid(awvalid),
    .wvalid(wvalid),
    .bready(bready),
    .pready(apb.pready),
    .pslverr(apb.pslverr),
    .irq(irq),
    .dac_i(dac_i),
    .dac_q(dac_q)
);
