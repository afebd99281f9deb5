// Checker bindings of the processing units for top-level testbenches.
bind ulm_mu ulm_mu_checker #(
    .INPUT_DEPTH(INPUT_DEPTH)
) u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (ctx.soft_reset),
    .rdo_start  (rdo.start),
    .rdo_valid  (rdo.valid),
    .rdo_bunch  (rdo.bunch),
    .rdo_done   (rdo.done),
    .fill_claim (fill.claim),
    .fill_avail (fill.avail),
    .fill_int_wr(fill.int_wr),
    .fill_done  (fill.done),
    .slot_req   (slot.req),
    .input_push (word_valid),
    .input_pop  (input_pop),
    .input_full (input_full),
    .input_level(input_level)
);

bind ulm_afterglow ulm_afterglow_checker u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .soft_reset     (ctx.soft_reset),
    .afterglow_k    (cfg.cfg.afterglow_k),
    .orbit_len      (cfg.cfg.orbit_len),
    .job_start      (job.start),
    .job_busy       (job.busy),
    .job_done       (job.done),
    .slot_req       (slot.req),
    .slot_we        (slot.we),
    .slot_addr      (slot.addr),
    .slot_rvalid    (slot.rvalid),
    .coef_req       (coef.req),
    .coef_addr      (coef.addr),
    .coef_ack       (coef.ack),
    .err_valid      (err.valid),
    .err_code       (err.ev.code),
    .step_end       (step_end),
    .result_pending (result_pending_q),
    .y_valid        (y_valid),
    .fill_consume   (fill_consume),
    .fill_next_valid(fill_next_valid_q),
    .result_bunch   (result_bunch_q),
    .slot_event     (slot_event),
    .coef_event     (coef_event),
    .coef_hold      (coef_hold_q)
);
