// Checker binding for the command receiver, listed only by testbenches.
bind ulm_cmd_rx ulm_cmd_rx_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .xing(ctx.xing),
    .fast(fast_voted),
    .step_last(step_last),
    .scan_step(fast.scan_step),
    .step_seen(reg_bus.step_seen),
    .step(fast.step),
    .flush(fast.flush),
    .wr(reg_bus.wr),
    .rd(reg_bus.rd),
    .rvalid(reg_bus.rvalid),
    .errors({
      reg_bus.err_opcode,
      reg_bus.err_parity,
      reg_bus.err_release,
      reg_bus.err_guard,
      reg_bus.err_busy
    }),
    .rdbk_out(rdbk_out),
    .rdbk_oe(rdbk_oe),
    .line_busy(line_busy),
    .surv(surv_q)
);
