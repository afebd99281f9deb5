// Checker bindings of the port receiver and the group reducer.
bind ulm_port_rx ulm_port_rx_checker #(
    .NUM_STAGES (NUM_STAGES),
    .STAGE_STATE(STAGE_STATE)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .xing             (ctx.xing),
    .stage            (stage),
    .tag_event_pending(report.tag_pending),
    .late_fail        (late_fail),
    .out_valid        (out.valid),
    .out_port_err     (out.port_err),
    .out_hits         (out.hits)
);

bind ulm_group_reduce ulm_group_reduce_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in.valid),
    .out_valid    (out.valid),
    .out_hits     (out.hits),
    .out_zero     (out.zero),
    .aux_valid    (aux.valid),
    .aux_le_count (aux.le_count),
    .aux_coinc    (aux.coinc),
    .aux_oot_count(aux.oot_count),
    .aux_check    (aux.check),
    .bkg_valid    (bkg.valid),
    .bkg_oot      (bkg.oot),
    .bkg_check    (bkg.check)
);
