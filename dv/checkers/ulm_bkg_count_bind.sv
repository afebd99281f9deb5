// Checker binding of the background counters.
bind ulm_bkg_count ulm_bkg_count_checker #(
    .ADD_PHASE     (ADD_PHASE),
    .HANDOVER_PHASE(HANDOVER_PHASE)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .xing           (ctx.xing),
    .phase          (ctx.phase),
    .sec_bkg        (cfg.cfg.sec_bkg),
    .handover_active(handover.active),
    .rdo_valid      (rdo.valid),
    .rdo_group      (rdo.group),
    .rdo_sum        (rdo.sum),
    .rdo_parity     (rdo.parity),
    .err_valid      (err.valid),
    .bkg_idle       (stat.bkg_idle)
);
