// Checker bindings of the formatter.
bind ulm_formatter ulm_formatter_checker #(
    .NUM_SLOTS(ulm_pkg::NUM_REC_SLOTS),
    .SLOT_W   ($clog2(ulm_pkg::NUM_REC_SLOTS)),
    .NTAG_W   (ulm_pkg::NTAG_W)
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
    .aux_read     (send_aux_rd_req),
    .aux_write    (aux_write),
    .bkg_write    (bkg_write),
    .send_slot    (send_slot),
    .job_start    (job.start),
    .word_events  ({slot_sbe || slot_dbe, integral_event, untrusted_event, bkg_event}),
    .fault        (rcv.fault),
    .reinit       (rcv.reinit),
    .soft_reset   (ctx.soft_reset),
    .xing         (ctx.xing),
    .xing_restart (ctx.ctx.restart),
    .xing_discard (ctx.ctx.discard),
    .xing_tag     (ctx.ctx.tag),
    .claim        (fill.claim),
    .ardo_valid   (ardo.valid),
    .ardo_tag     (ardo.tag),
    .brdo_valid   (brdo.valid),
    .brdo_tag     (brdo.tag)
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
    .aux_returns  (fetch.valid && (fetch.section == SEC_AUX) && (fetch.idx[2:0] == 3'd0)),
    .aux_rd_valid (aux_rd_valid),
    .bkg_select   (bkg_select),
    .bkg_fetch    (bkg_fetch),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast)
);
