// Checker bindings of the histogram accumulator and its banks.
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
    .event_sources(bank_event),
    .take         (take),
    .pend_valid   (pend.valid),
    .word_sources (bank_readout),
    .readout_open (readout_open)
);

bind ulm_hist_bank ulm_hist_bank_checker #(
    .READ_PHASE(READ_PHASE)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .phase       (phase),
    .xing_valid  (xing_valid),
    .xing_discard(xing_discard),
    .xing_bunch  (xing_bunch),
    .write_slot  (write_slot),
    .ram_ce      (ram_ce),
    .ram_we      (ram_we),
    .ram_addr    (ram_addr),
    .word_readout(word_readout),
    .word_event  (word_event)
);
