// Checker bindings of the mu unit.
bind ulm_mu ulm_mu_checker #(
    .INPUT_DEPTH(INPUT_DEPTH)
) u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (ctx.soft_reset),
    .fault      (rcv.fault),
    .reinit     (rcv.reinit),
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

bind ulm_mu ulm_mu_cls_checker u_cls_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (ctx.soft_reset),
    .fault     (rcv.fault),
    .reinit    (rcv.reinit),
    .rdo_start (rdo.start),
    .fill_claim(fill.claim),
    .fill_avail(fill.avail),
    .slot_req  (slot.req),
    .cls_start (cls.start),
    .cls_we    (cls.we)
);
