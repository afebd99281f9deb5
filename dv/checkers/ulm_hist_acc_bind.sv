// Checker binding of the histogram accumulator.
bind ulm_hist_acc ulm_hist_acc_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .soft_reset   (ctx.soft_reset),
    .nibble_size  (cfg.cfg.nibble_size),
    .in_valid     (in.valid),
    .in_run       (in.ctx.run),
    .in_restart   (in.ctx.restart),
    .in_discard   (in.ctx.discard),
    .in_tag       (in.ctx.tag),
    .in_bunch     (in.ctx.bunch),
    .in_zero      (in.zero),
    .rdo_start    (rdo.start),
    .rdo_nib_bad  (rdo.nib_bad),
    .rdo_tag      (rdo.tag),
    .rdo_valid    (rdo.valid),
    .rdo_bunch    (rdo.bunch),
    .rdo_port     (rdo.port),
    .rdo_word     (rdo.word),
    .rdo_ecc      (rdo.ecc),
    .rdo_done     (rdo.done),
    .event_sources(bank_event)
);
