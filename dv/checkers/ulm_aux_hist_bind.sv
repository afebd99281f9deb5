// Checker binding of the auxiliary histogram.
bind ulm_aux_hist ulm_aux_hist_checker #(
    .READ_PHASE(READ_PHASE)
) u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .xing       (ctx.xing),
    .phase      (ctx.phase),
    .sec_aux    (cfg.cfg.sec_aux),
    .act_valid  (act.valid),
    .act_restart(act.restart),
    .act_discard(act.discard),
    .ram_ce     (ram_ce),
    .ram_we     (ram_we),
    .rdo_valid  (rdo.valid),
    .err_valid  (err.valid),
    .aux_idle   (stat.aux_idle)
);
