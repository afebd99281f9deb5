// Checker binding for the orbit sequencer, listed only by testbenches.
bind ulm_orbit_seq ulm_orbit_seq_checker #(
    .NUM_EV_SLOTS(NUM_EV_SLOTS)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .locked         (locked),
    .phase          (phase),
    .xing           (xing),
    .soft_reset     (ctx.soft_reset),
    .bunch          (count_q.bunch),
    .restart        (count_q.restart),
    .discard        (count_q.discard),
    .orbit_in_nibble(count_q.orbit_in_nibble),
    .nibble_last    (nibble_last),
    .run            (count_q.run),
    .orbit_len      (orbit_len),
    .nibble         (count_q.nibble),
    .orbit          (count_q.orbit),
    .open_push      (slot_push[SLOT_OPEN]),
    .open_ev        (slot_ev[SLOT_OPEN]),
    .strobe_push    (slot_push[SLOT_STROBE]),
    .strobe_ev      (slot_ev[SLOT_STROBE]),
    .jump_push      (slot_push[SLOT_JUMP]),
    .jump_ev        (slot_ev[SLOT_JUMP]),
    .slot_push      (slot_push),
    .slot_pop       (slot_pop),
    .slot_valid     (slot_valid),
    .err_valid      (err.valid)
);
