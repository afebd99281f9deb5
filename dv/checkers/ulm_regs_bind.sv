// Checker binds for the register file, the error manager and its maps.
bind ulm_regfile ulm_regfile_checker u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .rd            (reg_bus.rd),
    .rvalid        (reg_bus.rvalid),
    .write_idle    (write_idle),
    .test_active   (bist.cmd.active),
    .coef_init     (coef_init),
    .mu_req        (coef_mu.req),
    .mu_addr       (coef_mu.addr),
    .mu_ack        (coef_mu.ack),
    .ag_req        (coef_ag.req),
    .ag_addr       (coef_ag.addr),
    .ag_ack        (coef_ag.ack),
    .cfg           (cfg.cfg),
    .run_enable    (cfg.ctrl.run_enable),
    .selftest_start(cfg.ctrl.selftest_start),
    .selftest_busy (stat.em_selftest_busy)
);

bind ulm_coef_store ulm_coef_store_checker u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .clearing       (clearing),
    .clear_addr     (clear_q.addr),
    .ram_ce         (ram_ce),
    .ram_we         (ram_we),
    .ram_addr       (ram_addr),
    .ram_wdata      (ram_wdata),
    .client_grant   (grant_mu || grant_ag),
    .scrub_grant    (grant_scrub_read || grant_scrub_write),
    .read_valid     (read_valid),
    .read_void      (read_void),
    .result_valid   (result_valid),
    .result_data    (result_data),
    .result_disagree(result_disagree)
);

bind ulm_err_mgr ulm_err_mgr_checker #(
    .MARCH_DEPTH(MARCH_DEPTH)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .map_req       (map.req),
    .map_ack       (map.ack),
    .bist_active   (march_cmd.active),
    .bist_ce       (march_cmd.ce),
    .bist_we       (march_cmd.we),
    .bist_addr     (march_cmd.addr),
    .selftest_start(cfg.ctrl.selftest_start),
    .selftest_busy (march_busy),
    .selftest_done (march_done),
    .run_enable    (cfg.ctrl.run_enable),
    .reinit        (reinit_q),
    .pending       (pending),
    .fault         (rcv_fault != '0)
);

bind ulm_err_map ulm_err_map_checker #(
    .NUM_SOURCES(NUM_SOURCES)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .ev            (ev),
    .open_candidate(is_open),
    .open_pick     (open_pick),
    .jump_candidate(is_jump | is_strobe),
    .jump_pick     (jump_pick),
    .hist_candidate(is_hist_dbe),
    .hist_pick     (hist_pick),
    .excl_candidate(is_excluded),
    .excl_pick     (excl_pick),
    .slot_candidate(is_slot_dbe),
    .slot_pick     (slot_pick),
    .aux_candidate (is_aux_dbe),
    .aux_pick      (aux_pick),
    .scan_candidate(is_scan_open),
    .scan_pick     (scan_pick),
    .reopen_waiting(reopen_q),
    .release_now   (release_now),
    .flush         (flush),
    .map_scan      (map_q.scan)
);
