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

bind ulm_mu_fifo ulm_mu_fifo_checker u_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(flush),
    .push (push),
    .pop  (pop),
    .full (full),
    .empty(empty)
);

bind ulm_mu_events ulm_mu_events_checker #(
    .DEPTH(DEPTH)
) u_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .flush (flush),
    .level (level),
    .pushes(pushes),
    .pop   (pop)
);

bind ulm_mu_integ ulm_mu_integ_checker u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .lane_counts(counts),
    .lane_result(in_result)
);

bind ulm_mu_bunch ulm_mu_bunch_checker u_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .closes(closes)
);

bind ulm_port_rx ulm_port_rx_checker #(
    .NUM_STAGES (NUM_STAGES),
    .STAGE_STATE(STAGE_STATE)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .xing             (ctx.xing),
    .stage            (stage),
    .tag_event_pending(tag_event_pending),
    .out_valid        (out.valid),
    .out_port_err     (out.port_err),
    .out_hits         (out.hits)
);

bind ulm_group_reduce ulm_group_reduce_checker u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in.valid),
    .out_valid(out.valid),
    .out_hits (out.hits),
    .out_zero (out.zero)
);

bind ulm_formatter ulm_formatter_checker #(
    .NUM_SLOTS(ulm_pkg::NUM_REC_SLOTS),
    .SLOT_W   ($clog2(ulm_pkg::NUM_REC_SLOTS))
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tdata (m_axis_tdata),
    .slot_state   (slot_state),
    .mu_req       (slot_mu.req),
    .mu_slot      (slot_mu.slot),
    .ag_req       (slot_ag.req),
    .ag_slot      (slot_ag.slot),
    .send_req     (send_rd_req),
    .send_slot    (send_slot),
    .job_start    (job.start)
);

bind ulm_fmt_sender ulm_fmt_sender_checker #(
    .FIFO_DEPTH(FIFO_DEPTH)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (start),
    .busy         (busy),
    .push         (push),
    .load         (load),
    .fifo_count   (fifo_count),
    .reserved     (reserved),
    .bunch_arrives(arrive.valid && (arrive.section == SEC_BUNCH)),
    .rd_valid     (rd_valid),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast)
);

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
